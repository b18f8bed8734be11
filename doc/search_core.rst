Search datapath
===============

``sx_search_core`` runs one search job at a time for the search control. It
stores the snapshot, runs the grid as passes of 64 code phases at one Doppler
bin, tests the grid maximum against the threshold, refines a detection along
code phase and Doppler, and with fine frequency on emits the 64 sub-block
correlations for the FFT. The arithmetic below is bit-exact, and the model in
the unit bench follows it step by step.

Job sequence
------------

A job goes through the stages below in order. A stage that does not apply is
skipped, so a job without a detection ends after the threshold test.

==============  ==============================================================
stage           work
==============  ==============================================================
capture         81,840 tap samples into the snapshot store (only if asked)
grid            one pass per bin and block of 64 phases, bins outer
threshold       two iterative multiplies and a compare
refinement      three passes around the peak, at its bin and both neighbours
quadratic       vertex along code phase, then along Doppler, then the clamps
fine            one pass at the refined point that emits 64 sub-blocks
result          ``done_valid_o`` for one cycle
==============  ==============================================================

Passes
------

A pass correlates the 64 phases ``P + k * step`` (``k`` = 0 to 63, in
decimated samples) at one frequency over snapshot samples 0 to ``N - 1``.
``N`` is ``10,230 * (noncoh_m1 + 1)`` for grid and refinement passes and
81,840 for the fine pass. The coherent sums restart every 10,230 samples
(1 ms), and the fine pass restarts them at every sub-block boundary.

The grid pass of bin ``b`` and block ``j`` has ``P = start + 64 j step`` and
the frequency ``centre + (b - floor(bins_m1 / 2)) * spacing``. Phase index
``i = 64 j + k`` is searched when ``i <= phases_m1``, so the last block can be
partial. A refinement pass has ``P = start + (i* - 32) step``, which puts the
peak phase ``i*`` on tap 32, and runs at bins ``b* - 1``, ``b*`` and
``b* + 1``. These may lie outside the searched bins, which is what lets the
clamp below act at the window edge.

One pass takes about 40 cycles of set-up, the code memory latency for the
first word, ``63 * step`` cycles to fill the replica delay line, ``N`` cycles
of one sample each and one drain cycle. A pass stalls whenever the replica has
no code word, so a busy code memory stretches it without changing any result.
After the last grid pass the drain and the threshold test take about 175
cycles, and after the last refinement pass the drain and the quadratic take
86 to 253 (the dividers are skipped for a flat or one-sided peak). At a step
of 255 the fill adds 16,065 cycles to every pass. The job price of
:doc:`search` is built from these counts, with 100 cycles per pass for the
set-up and the first code word.

The datapath reports on ``stage_valid_o`` and ``stage_o`` the start of every
grid pass, of the first refinement pass and of the fine pass, one cycle after
the pass is launched. A launch that meets a cancel does not start and is not
reported.

Snapshot store
--------------

The store is ten 256 x 256 one-port macros behind ``sx_ram_1p`` (2,560 words).
Each decimated tap sample is requantized to 4-bit I and Q with
``(x + 2) >>> 2``, which maps the range -32 to 28 onto -8 to 7 without
clipping. Sample ``n`` is byte ``n mod 32`` of word ``floor(n / 32)``, with I
in bits 3:0 of the byte and Q in bits 7:4, so 2,558 words are used.

A capture takes the first tap sample that arrives after the job is accepted,
and ``snap_start`` is that sample's raw index. A ``snap_cut_i`` after the first
sample ends the job with ``invalid_snap`` set, and a cut before it is ignored
because nothing has been stored yet. A cancel during a capture sets both
``cancelled`` and ``invalid_snap``, since the store then holds parts of two
snapshots. The capture number counts captures modulo 256 and is reported with
every result.

During a pass the store streams one sample per advance. The word in use sits in
a register and the next word waits on the macro output, so a read is needed
only once every 32 samples.

Code replica
------------

Codes are read from the code memory as the engine stores them, chip ``j`` of
the code at bit ``j mod 32`` of word ``code_base + floor(j / 32)``. With
``R = 4 * code_rate`` (chips per decimated sample times 2^32) and a phase
``P8`` in 2^-8 decimated samples, the replica position of sample ``n`` is

``pos(n) = ceil((256 n + 96 - P8) * R / 256)``

and the replica chip is ``floor(pos / 2^32) mod L``. The replica value is
``(-1)^(c xor v)`` with ``c`` the stored chip and ``v = boc and pos[31]``, so a
chip stored as 0 reads as +1 and the BOC(1,1) subcarrier is positive in the
first half chip, as in the tracking engine.

The 96 places the replica at the centre of each decimated sample, which is
1.5 raw samples after its first one. A code phase ``p`` thus means that the
code period starts at raw sample ``snap_start + 4 p``, and the hand-over can
project it on the raw time base directly. Note that at the nominal rate a chip
is exactly 40 raw samples, so every chip edge of the signal lands on the same
raw sample position. The correlation is then flat between raw samples, and the
refined phase reads up to a quarter of a decimated sample late (an edge at raw
sample 149.2 is seen at 150).

At the start of a pass we compute ``pos`` for the first sample with one
iterative multiply and reduce the chip count modulo ``L`` with a 22-step
restoring loop. After that the chip NCO adds ``R`` once per sample. The code is
fetched word by word in order, wrapping to word 0 after chip ``L - 1``, into a
four-word buffer. A word lasts at least 256 samples, because the code rate is
below 2^27, so the lowest priority on the code memory is enough in normal
operation. Responses still in flight when a pass restarts or a job is
cancelled are counted and dropped.

The 64 correlators take the replica from a tapped delay line. Tap ``k`` of
sample ``n`` is the replica bit of sample ``n - k * step``, which is the
replica of phase ``P + k * step``. The tap vector of sample ``n`` is kept in a
256 x 63 register file at address ``n mod step`` and read back ``step``
samples later, shifted by one tap and completed with the new bit. Steps of 1
and 2 take the vector from flops, because the read and the write would meet on
one address. The replica starts ``63 * step`` samples before sample 0 so that
every tap is filled when the correlation begins.

Carrier
-------

The bin frequency ``F`` is carried in 2^-8 Hz. The phase step per decimated
sample is ``S = sign(F) * floor(|F| * 27,514,660 / 2^24) mod 2^32``, where
27,514,660 is ``round(2^48 / 10.23e6)``. The phase of sample ``n`` is
``n * S mod 2^32`` in every pass, so all passes share one phase reference at
the snapshot's first sample. The wipe-off uses the tracking engine's 32-entry
table on the top five phase bits: ``Iw = I cos + Q sin`` and
``Qw = Q cos - I sin``, at most 112 in magnitude.

Sums and grid
-------------

Every correlator adds ``+Iw`` and ``+Qw`` for a replica of +1 and subtracts
them for -1, into 22-bit coherent sums that cannot overflow in 10,230 samples.
At the end of an interval the 64 sums move to a holding bank and the next
interval starts in the following sample. We then walk the holding bank one tap
per cycle (64 cycles of the next interval's 10,230):

1. ``x = floor(sum / 32)``, clamped to -32,767 to 32,767, for I and Q.
2. ``power = xI^2 + xQ^2``.
3. The tap's non-coherent sum becomes ``power`` in the first millisecond and
   ``min(sum + power, 2^32 - 1)`` after it.

After the last millisecond the value of each searched cell goes to the grid
maximum and the grid sum (48 bits). The maximum keeps the first of equal values
in the order bins, then phase index, so ``peak_phase`` and ``peak_bin`` are
unambiguous. A refinement pass keeps taps 31, 32 and 33 of the centre bin and
tap 32 of the two side bins instead.

Threshold
---------

A job detects when ``peak != 0`` and ``16 * peak * cells >= threshold *
grid_sum``, with ``cells = (phases_m1 + 1) * (bins_m1 + 1)``. Both products
come from the iterative multiplier and are compared in two 32-bit halves. The
condition on a zero peak keeps a snapshot of zeros (a front end that is off)
from passing a threshold below 1.0.

Refinement
----------

Along one axis we have the three values ``G-``, ``G0`` and ``G+`` at spacing
``d`` (the step in samples, or the bin spacing in Hz). The vertex of the
parabola through them lies ``(G+ - G-) / (2 (2 G0 - G- - G+)) * d`` from the
centre point, as in equation 6 of Joint Estimation of Doppler Frequency Shift
and Doppler Frequency Rate Based on Interpolation (section 3). With
``diff = G+ - G-`` and ``den = 2 G0 - G- - G+`` the offset in 2^-8 units is:

==================================  =========================================
case                                offset
==================================  =========================================
``diff = 0``                        0
``den <= 0``                        ``256 d``, with the sign of ``diff``
otherwise                           ``floor(|diff| * d * 128 / den)``, with
                                    the sign of ``diff``, but ``256 d`` when
                                    ``|diff| >= 2 den``
==================================  =========================================

Before the divide, ``den`` and ``|diff|`` are halved together until ``den`` is
below 2^24, so the numerator fits the 48-bit divider. The divide goes
through our own instance of the iterative divider ``sx_div``.

Inside the searched window the centre is the largest of the three values, so
``|diff| <= den`` and the offset stays within half a step. The limit of one
whole step only matters at the window edge, where a neighbour outside the
window can be larger. The moved point is then clamped to the window, which is
the clamp of equation 7 of that paper with the searched window as the range:

=========  ====================================  ============================================
axis       low end                               high end
=========  ====================================  ============================================
code       ``256 start``                         ``256 (start + phases_m1 step)``
Doppler    ``256 (centre - h spacing)``          ``256 (centre + (bins_m1 - h) spacing)``
=========  ====================================  ============================================

Here ``h = floor(bins_m1 / 2)``. For example, a peak at the last searched phase
with a larger neighbour beyond it returns exactly the window end. Without a
detection, ``code_phase`` and ``doppler`` are the grid point of the peak.

Fine-frequency sub-blocks
-------------------------

When ``job.fine`` is set and the job detects, a last pass runs at ``P8 =
code_phase`` and ``F = doppler`` and uses tap 0 only. Sub-block ``k`` covers
samples ``floor(k * 5115 / 4)`` to ``floor((k + 1) * 5115 / 4) - 1``, that is
1,278 or 1,279 samples of about 125 us. Its coherent I and Q sums go out on
``sub_i_o`` and ``sub_q_o`` (sign-extended to 24 bits) with ``sub_index_o = k``,
one per sub-block in order, and the last one two cycles before
``done_valid_o``.

Cancel
------

``cancel_i`` stops a job in any stage. All sequencers return to idle at once,
the result (with ``cancelled`` set) follows within three cycles and
``job_ready_o`` rises with it. A cancel while the core is idle or while the
result is going out is ignored.

Ports
-----

==================================  =========  ====================================
port                                direction  meaning
==================================  =========  ====================================
``job_valid_i``, ``job_ready_o``    in, out    one job, taken while idle
``job_i``                           in         ``srch_job_t`` with global code base
``job_client_i``                    in         owner of the job
``job_capture_i``                   in         capture a new snapshot first
``cancel_i``                        in         stop the running job
``done_valid_o``, ``done_o``        out        one ``core_result_t`` per job
``stage_valid_o``, ``stage_o``      out        a stage started (``stage_e``), for the refund
``sub_valid_o``, ``sub_index_o``    out        fine-frequency sub-block
``sub_i_o``, ``sub_q_o``            out        its coherent sums, signed 24-bit
``snap_valid_i``, ``snap_i``        in         decimated tap from the ingest
``snap_cut_i``                      in         gap, break or restart in the tap
``code_req_*``                      out, in    code word request, held until taken
``code_rsp_*``                      in         code word, in request order
==================================  =========  ====================================

A reuse job (``job_capture_i`` low) must name the client whose snapshot is
stored and valid. The search control guarantees this with its tags, and the
core asserts it.

Result
------

================  ============================================================
field             value
================  ============================================================
``cancelled``     the job was stopped by ``cancel_i``
``invalid_snap``  a cut (or a cancel) hit the capture
``detected``      the threshold test passed
``peak``          largest cell value (non-coherent sum of powers)
``grid_sum``      sum of all searched cells
``peak_phase``    phase index ``i*`` of the peak
``peak_bin``      bin index ``b*`` of the peak
``code_phase``    refined phase in 2^-8 decimated samples, clamped (0 when
                  the job ended before the threshold test)
``doppler``       refined frequency in 2^-8 Hz, clamped (0 likewise)
``snap_start``    raw index of the snapshot's first sample
``capture``       capture number of the snapshot searched
================  ============================================================

Implementation
--------------

Synthesized alone with the project's flow and timing script (``sx_search_core``
as the top, slow corner, before placement), the datapath takes 76,600 standard
cells and 39,130 um^2 with ten ``fakeram7_256x256`` macros for the snapshot and
two ``fakeregfile_128x64`` macros for the delay line. The worst setup slack is
+270 ps. Most of the cells are the 64
correlators with their holding bank and the 64 non-coherent sums.

Verification
------------

The unit bench (``dv/tb/search_core``) generates a satellite in real
arithmetic at the raw rate and feeds the decimated sums as the tap. The first
one is BPSK with a random code starting at raw sample 149.2 at 1,130 Hz, and
the second is BOC(1,1) starting at raw sample 0.5 at -2,345 Hz. Both have an
amplitude of 1.5 and noise of 2.0 per component before 4-bit quantization. Its integer model holds the
requantized snapshot and computes every cell, the threshold, the three-point
refinement and the sub-blocks from the formulas above. The code memory answers
in order after a random wait and now and then stays busy for 3,000 cycles, so
passes stall during priming and during the run.

Each job is compared with the model exactly: detection, peak, grid sum, peak
place, refined code phase and Doppler, and all 64 sub-blocks. Every job that
is neither cancelled nor cut is also timed from its acceptance (or the end of
its capture) to its result, less the cycles its passes stalled on the code
memory, and must take no more than the price of :doc:`search` plus 50
cycles, and no less than the price minus 65 cycles per pass and 200. Its
stage reports must be one per grid cell, one refinement for a detection and
one fine pass for a detection that asks for it. In ``search_core_unit`` the
worst job took 555 cycles less than its price (nine passes). Jobs whose window
holds the signal are also compared with the truth. The bound is the bias of
the three-point fit on the ideal shapes, plus a quarter sample for the raw
edge placement above, plus four standard deviations of noise. The bias is
0.20 sample at a step of 2 and 0.09 at a step of 1 (squared triangle of one
chip), 0.11 sample at a step of 1 for the BOC(1,1) peak, and 4.1 Hz at 250 Hz bins and 0.25 Hz at 100 Hz bins (``sinc^2`` over
1 ms). The noise term is 0.10 sample, 24 Hz at 250 Hz bins and 33 Hz at 100 Hz
bins with three sums.

=====================  ======================================================
case                   what it covers
=====================  ======================================================
capture_grid_fine      capture, 5 bins, step 2, sub-blocks, truth bounds
edge_clamp             peak beyond the window end in code and in Doppler,
                       two sums, partial block
boc_two_blocks         BOC replica, step 5 through the register file, two
                       blocks, no detection
step_one_noncoh        step 1, three sums, truth bounds
eight_sums             eight sums over the whole snapshot
step_255               largest step, 16,065 samples of delay line fill
random_N               random window, step, bins, sums, threshold, BOC, fine
                       flag and sign of the centre frequency
cancel_*               cancel during grid priming and run, threshold,
                       refinement, quadratic, fine pass and capture, each
                       with its result within 64 cycles
after_cancels          a full job after the cancels, so nothing leaks
after_reset            core reset during a pass, then a capture job taken in
                       the first cycle after the reset
boc_negative_doppler   second satellite, BOC(1,1) at -2,345 Hz with its code
                       starting at the first sample, so the fine pass starts
                       the replica ahead of the code phase
snapshot_cut           cut during capture gives an invalid snapshot
=====================  ======================================================

``search_core_unit`` feeds the tap every second cycle to keep the run short,
and ``search_core_tap56`` feeds it at the real rate of one sample every 56
cycles.
