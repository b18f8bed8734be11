Search control
==============

``sx_search`` is the top of the search engine. It keeps an eight-entry job
queue for each client, picks the next job by weighted deficit round robin
whenever the datapath (``sx_search_core``, see :doc:`search_core`) is free, and
decides whether that job captures a new snapshot or reuses the stored one.
After the datapath has finished, a detection may go through the fine-frequency
FFT and the hand-over to a tracking channel, and then one result record goes
to the client's ring. Only one job is in service at a time.

The port checks every job against the client's partition and converts the
code base and the hand-over channel to global numbers before it sends the job
(see :doc:`interface`). Search control takes what it is given.

Ports
-----

=========================  ====  =====================  =========================================
port                       dir   type                   use
=========================  ====  =====================  =========================================
``part_i``                 in    ``part_t``             channel split, for client-relative channels in records
``search_weight_i``        in    8 bits per client      locked PART_SEARCH_W
``req_*``                  in    ``srch_req_t``         submit or cancel from the port
``rsp_valid_o/rsp_o``      out   ``srch_rsp_t``         one answer per request, the cycle after it is taken
``queued_o``               out   8 bits per client      slots holding a queued, running or cancelled job
``snap_*``, ``count_i``    in    ingest tap             snapshot samples, cuts and the sample counter
``code_req_*/rsp_*``       both  code memory            datapath replica reads, lowest priority
``cmd_*``, ``rsp_*``       both  command lane 2         hand-over commands to ``sx_sched``
``rec_*``                  out   ``record_t``           result records (type 4) to the port
=========================  ====  =====================  =========================================

``req_ready_o`` is low in reset and high otherwise, so a request is always
answered in the next cycle.

Job queues
----------

A submit takes the lowest free slot of its client and is answered
``accepted`` with that slot, or ``queue full`` when all eight slots are
occupied. Within a client, jobs start in submission order. A slot stays
occupied while its job is queued or running, and until the job's record has
entered the output register. The slot is freed in the same cycle as that
record is first presented (``rec_valid_o`` rises), so software that sees the
interrupt can always submit again.

A cancel names a slot of the requesting client.

=======================  =================  ==================================================
slot holds               answer             effect
=======================  =================  ==================================================
a queued job             ``accepted``       removed, and a record with only the cancelled flag goes out
the running job          ``accepted``       the stage holding it stops, and its record says cancelled
nothing, or a removed    ``no such job``    none
job whose record is
still pending
=======================  =================  ==================================================

Requests meet dispatch and completion in a fixed order. A cancel in the cycle
in which its job is dispatched finds the job running. A cancel in the cycle in
which the running job's record is loaded finds the slot free and gets ``no
such job``. A removed job's record leaves once the output register is free,
after the running job's record when both are ready, lowest client and slot
first.

Job cost and round robin
------------------------

The round robin shares the datapath in core cycles. Every job is priced by
its stages when it is queued, charged that price when it is dispatched, and
refunded at its end for the stages that did not start. Each client's deficit
therefore follows the cycles that its jobs held the engine, whatever their
size and whether they detect.

A stage is priced at the cycles that the datapath spends on it (see
:doc:`search_core`). With ``M`` sums, a step of ``s`` decimated samples and
``cells = bins * ceil(phases / 64)``:

===============  ==================================  ==========================================
stage            price in cycles                     work
===============  ==================================  ==========================================
job              ``J = 200``                         issue, grid drain, threshold test, result
capture          ``C = 4,583,040``                   81,840 tap samples at one per 56 cycles
grid pass        ``P = 10,230 M + 63 s + 100``       ``M`` ms, the delay-line fill and set-up
grid             ``cells * P``                       one pass per bin and block
refinement       ``R = 3 P + 250``                   three passes, drain and quadratic
fine frequency   ``F = 83,140``                      8 ms pass, set-up, FFT and interpolation
===============  ==================================  ==========================================

The queue stores ``cells * P + R``, plus ``F`` when the fine-frequency flag is
set, and the pick adds ``J``, and ``C`` when the job captures. The fine pass
correlates at tap 0 only, so it has no delay-line fill. Its 100 cycles of
set-up and the 1,200 cycles of the FFT stage make up ``F = 81,840 + 1,300``.
The hand-over is not priced, because it runs only for a detection that asks
for it and its commands take a few hundred cycles.

For example, a job of 5 bins, 256 phases and 2 sums at a step of 2 that
reuses the snapshot has 20 cells and ``P = 20,460 + 126 + 100 = 20,686``. Its
grid is 413,720 cycles and its refinement 62,308, so it is charged 476,228
cycles at dispatch. A maximal job (41 bins, 2,048 phases, 8 sums, step 255,
fine frequency and a capture) has ``P = 98,005`` and costs 128,582,560 +
294,265 + 83,140 + 200 + 4,583,040 = 133,543,205 cycles (233 ms). A
client's quantum is its weight times 133,543,205, with a weight of zero taken
as one, so every quantum covers a maximal job. The product is formed in
three register stages, so a new weight takes effect three cycles after it
is written.

The datapath tells the round robin when each grid pass, the refinement and
the fine pass start. At the job's end the client gets back the price of every
stage that did not start:

* a job without a detection gets back ``R``, and ``F`` if it asked for fine
  frequency;
* a cancelled job gets back every grid pass that had not started, and
  ``R`` and ``F`` unless they had started;
* a snapshot cut during the capture ends the job before its first pass, so
  everything but ``J`` and ``C`` comes back.

A stage that has started is charged in full, even when a cancel stops it
early. ``J`` and ``C`` are never refunded. A queued job that is cancelled is
never charged. The 476,228-cycle job above keeps its whole charge when it
detects, and gets 62,308 cycles back when it does not. A maximal job without
a detection is charged 133,165,800 cycles in the end.

The queue prices a new job in a pipeline of six cycles after the submit and
stores the price with the job. The job cannot become its client's head before
then, so for the round robin a job counts as queued six cycles after its
submit is accepted.

The pick's add of ``J`` and ``C`` starts from registers, because the age
matrix that finds the head leaves no time for it in the grant cycle. The
queue loads each client's head price and reuse flag every cycle with those of
the next cycle's head. That is the second-oldest priced job when the head is
cancelled, and the job whose price is being stored when the client has no
priced job. The registers do not follow a dispatch, which is safe because a
dispatch is never followed by a pick in the next cycle, and they are current
again one cycle later.

Each client has a signed deficit, zero after reset. The rules are:

* At a pick, the client that was not served last is offered the turn first.
  The first backlogged client whose deficit is not negative is served.
* If no backlogged client qualifies, every backlogged client gains its
  quantum, and the pick is tried again in the next cycle.
* In the cycle after the pick, the job's whole price is taken off the
  client's deficit. A client whose queue empties with that dispatch keeps a
  negative deficit but loses a positive one.
* In the cycle in which the job ends (its record is taken into the output
  register), its refund is added to its client's deficit.
* In the next cycle, each client with nothing queued pays off one quantum of
  debt and loses any credit, so its deficit becomes ``min(0, deficit +
  quantum)``. If a client pays off debt there while no backlogged client
  qualifies, every backlogged client gains its quantum in the same cycle.
* The next pick is made in the cycle after that.

No pick is made in the cycle of a job end or in the cycle after it, so every
pick sees the refund and the pay-off of the job before it. This matters when
the turn goes to the other client. Say client 0's job of 476,228 cycles ends
without a detection while client 0 is at -40,000 after its charge and client
1 at -5,000, both with jobs queued. The refund lifts client 0 to 22,308 first.
Client 1 is offered the turn but is in debt, so client 0 is served again and
nobody gains a quantum. Had the pick come before the refund, both clients
would have gained their quantum and client 1 would have been served.

A flooder that resubmits after each dispatch is never idle at a job end, so
it never sheds its debt. A client that queues a job while it has nothing else
queued or running has paid its debt at the last job end, so its job starts as
soon as the job in service ends, that is within one maximal job.

The quantum round at a pay-off keeps the pay-off from favouring the idle
client. Say client 0 is backlogged and in debt, and client 1 ends a job with
nothing else queued and has its next job counted just in time for the next
pick. The pay-off clears client 1's debt, so without the round client 1 would
be served again while client 0 stayed in debt, and client 1 could repeat this
at every job end and hold client 0 off for good. With the round, client 0
gains its quantum in the pay-off cycle and is offered the turn first, so it
is served next.

A backlogged client waits for a bounded amount of the other client's work.
While client ``c`` waits, the other client ``o`` is served only while its
deficit is not negative. Any quantum round lifts ``c`` out of debt, because
a debt is at most one maximal job and a quantum covers one, and from then on
``o`` is served at most once more before ``c``. Until that round, ``o``'s
deficit, which is at most its quantum when ``c`` starts to wait, falls by each
charge and rises only by the refunds, since a pay-off of ``o``'s debt comes
with the round. So ``c``'s job starts before ``o`` has been charged, less its
refunds, ``(w_o + 1) x 133,543,205`` cycles from the time ``c`` started to
wait, ``w_o`` being ``o``'s weight. In time this adds to the job in service
when the wait began, and each of ``o``'s jobs adds its unpriced hand-over and
record. At weights 3:1 the weight-1 client therefore waits for at most four
maximal jobs of the other client's work after the job in service, and the
weight-3 client for at most two.

The weights hold over whole rounds, a round being the span between two
times that the backlogged clients gain their quantum. Within a round, while
both clients are in credit, they take turns job by job, so over a shorter
span the shares follow the lengths of the jobs. At weights 1:1 a round holds
about two quanta of work (267 M cycles), while 200 detecting one-bin jobs of 64 phases and
one sum at a step of 1 (42,022 cycles each) take 8.4 M cycles, so a share
measured over them alone says little about the weights.

For example, with weights 1 and 1 and both clients backlogged with jobs
charged 60,000,000 cycles that detect, client 0 is served (deficit
-60,000,000), then client 1 (-60,000,000). Both now gain 133,543,205
(73,543,205 each), client 0 is served (13,543,205), then client 1, and so on.
If client 1's jobs find nothing and each gets 10,000,000 back, its deficit
falls by 50,000,000 per job instead of 60,000,000, so in the long run it runs
six jobs for every five of client 0's and both use the same number of cycles.

The deficits are 36 bits wide and never leave ``[-133,543,205, 255 *
133,543,205]``. A deficit gets at most one add of 36 bits per cycle. The
charge, the refund and the pay-off come in cycles of their own, and the
quantum round of a pay-off cycle goes only to the clients that are not paying
off, each on its own adder. The adds are
carry-select adders of three 12-bit blocks, so an add and the credit test
after it fit in the cycle, and a pick always reads deficits that no update
of the same cycle is still changing.

Snapshot tags
-------------

The stored snapshot is tagged with a valid bit and the client that captured
it. A job captures anew unless it asks to reuse and the tag is valid and its
own, so a reuse never searches another client's capture. The tag is cleared
when a capture job is dispatched and set again when that job ends with a
complete snapshot. A snapshot cut during capture (``invalid snapshot`` in the
result) leaves the tag cleared. We also clear it for any cancelled capture
job, even one cancelled after its capture had completed, to avoid trusting a
snapshot whose completion we cannot see. The datapath keeps the capture
number and reports it with every result.

Cancel of the running job
-------------------------

A cancel reaches whichever stage holds the running job. The datapath gets
``cancel_i`` for one cycle and is idle within 64 cycles, the fine-frequency
stage stops in the next cycle, and the result record then follows at the
record path's pace. A job cancelled after its datapath result has arrived
still reports that result, with the cancelled flag set. Fine frequency and
hand-over never start for a cancelled job.

In the hand-over, a cancel before the first command simply stops. Once
commands are out, it stops after the command in flight and the saved words
are written back, as for a refusal. A cancel that arrives after the enable
was sent cannot take it back, so that record carries both the cancelled flag
and the enable's outcome.

Fine frequency
--------------

When the job asks for it and the datapath detects, the 64 sub-block
correlations at the refined peak (24-bit I and Q, 125 us each) are taken into
a 128-word RAM in bit-reversed order. The odd words are the zero padding of
the 128-point transform and are read as zero, so they never need writing.
All 64 inputs are then shifted together so that the largest magnitude bit of
any I or Q lands on bit 14.

The FFT is radix 2, decimation in time, seven stages of 64 butterflies, in
place, one butterfly every two cycles (one read and one write port). Data are
18-bit signed. The twiddle factors ``cos(2 pi t/128) - j sin(2 pi t/128)``
for ``t`` = 0 to 63 are a constant table in 2^-14, rounded to the nearest
integer. Each butterfly forms ``t = b * w`` rounded to the nearest 2^-14 and
writes ``(a + t) >> 1`` and ``(a - t) >> 1``, so the output is the transform
divided by 128. A stage waits for the previous one to be written back. Every
RAM word is registered before use and every multiply is split into four
products of ``b`` with a 4-bit piece of ``w``, which are summed in two
steps, so a butterfly takes nine cycles from its first read to its last
write. The scan forms its squares the same way. The transform with the scan
and the two neighbours takes 1,105 cycles (``search_fft_unit``, longest of
221 transforms).

A scan then finds the bin ``k`` with the largest ``I^2 + Q^2`` (the lowest
bin on a tie) and reads its neighbours ``k - 1`` and ``k + 1`` modulo 128.
Their amplitudes come from two iterative square roots (rounded down), and the
three-line amplitude interpolation of "A Quick and Accurate Union Carrier
Parameter Estimation Algorithm Based on FFT" (sections 2 and 3) gives the
fraction of a bin

``delta = (|X(k+1)| - |X(k-1)|) / (|X(k+1)| + |X(k-1)|)``

from an iterative divider as ``q = |delta|`` in 2^-16 (zero when both
amplitudes are zero). With ``k`` taken as signed (-64 to 63) and 62.5 Hz per
bin, the fine frequency in 2^-8 Hz is ``k * 16000 + ((q * 125 + 256) >> 9)``,
with the sign of ``delta`` applied to the second term. It is the residual after the datapath's wipe at the refined
Doppler, so the carrier used by the hand-over is ``doppler + fine``.

Hand-over
---------

A job with the hand-over flag whose datapath result is a detection, neither
cut nor cancelled, is handed to its channel once the fine-frequency step (if
any) has finished. We first project the estimate, then issue the commands.

The start block is ``B = floor(count / 256) + 16``, read when the hand-over
begins. Sixteen blocks (4,096 samples, about 100 us) cover the projection
(under 400 cycles) and the commands with a wide margin. If the enable lands
late anyway, the engine advances the channel across the missed blocks as a
span, so the phase stays right and only the first epoch is invalid.

With ``f`` the carrier in 2^-8 Hz (``doppler``, plus ``fine`` when valid),
``f0`` the job centre in Hz, ``C`` the job code rate and ``L`` the code
length, the projection is:

=================  ==========================================================
value              computation (all divisions are shifts, rounding down)
=================  ==========================================================
code Doppler       ``r = sign * ((|f - 256 f0| * 178667) >> 24)``, the ratio
                   ``(f/256 - f0) / 1575.42 MHz`` in 2^-32
code rate          ``C' = C + sign(r) * ((C * |r|) >> 32)``, held to 0 .. 2^27 - 1
carrier word       ``F = sign(f) * ((|f| * 1760938271) >> 16)``, that is
                   ``f / 40.92 MHz`` in 2^-48 cycle per sample
elapsed time       ``D = 256 * ((256 B - snap_start) mod 2^40) - 4 * code_phase``
                   in 2^-8 raw samples
code phase         ``X = ((|D| * C') >> 8) mod (L * 2^32)``, taken as
                   ``L * 2^32 - X`` when ``D`` is negative and ``X`` is not zero
=================  ==========================================================

The datapath reports ``code_phase`` so that a code period starts at raw sample
``snap_start + 4 * code_phase / 256``. The initial chip is ``X >> 32`` and the
initial fraction ``X mod 2^32``. The secondary index and the carrier phase are
unknown and written as zero. The products use one shift-and-add multiplier
(48 by 32 bits, one bit every two cycles) and the modulo uses an iterative
divider (68 by 47 bits). Every sum, difference and magnitude goes through one
50-bit adder that takes three cycles, 17 bits at a time.

The commands go out one at a time on lane 2, each waiting for its response.
They carry ``src = SrcSearch``, the job's client, the global channel and the
channel's generation from step 0. The scheduler checks that generation on
the search lane's control writes only. The search owns the control words of
a disabled channel like the host, whatever its LOOP word says (see
:doc:`scheduler`), so a channel is handed over the same way in open and in
closed loop.

======  ======================  ==================================================
step    command                 data
======  ======================  ==================================================
0       ``OpStateRead``         STATE, for the generation in bits 5:2
1-4     ``OpCfgRead``           INIT_CODE, INIT_FRAC, INIT_CARR, START
5-8     ``OpCtlRead``           FREQ_LO, FREQ_HI, RATE, CODE_RATE
9-12    ``OpCfgWrite``          INIT_CODE (chip, secondary 0), INIT_FRAC, INIT_CARR = 0, START = B
13-16   ``OpCtlWrite``          FREQ_LO = F[31:0], FREQ_HI = F[47:32], RATE = 0, CODE_RATE = C'
17      ``OpEnable``            none
======  ======================  ==================================================

RATE is cleared because a ramp left over from the channel's last use in open
loop would otherwise be added to the new satellite's frequency at every
visit. The enable sets both pending bits, and the first visit rebuilds the
NCO state from these words (see :doc:`engine`): carrier phase 0, frequency
``F``, code phase ``X`` in 2^-32 chip with secondary index 0 and epoch count 0,
and block ``B`` as the first block. The rate stays zero and the code rate is
``C'`` until another owner writes them. The SLEW word is left as it was, and
the first visit does not apply it. In closed loop the loop takes over from
these words at the first interval (see :doc:`loop`), so a detection pulls in
without going through open loop.

The first response other than ``accepted`` ends the sequence. Every word
written so far is then written back with the value read in steps 1 to 8,
newest first, and the undo responses are not checked. So a refused write or
enable leaves the channel's words as they were and the channel disabled. The
record gives the refused step and its status.

==============================================  ====  ================  ===========
case                                            step  outcome           undo writes
==============================================  ====  ================  ===========
channel enabled or draining                     9     3 (busy)          0
host enabled and disabled it after step 0       13    6 (stale)         4
owner's phases being rebalanced                 17    3 (busy)          8
enable over quota                               17    1 (over quota)    8
enable over the total                           17    2 (over total)    8
configuration outside the limits                17    5 (refused)       8
==============================================  ====  ================  ===========

The host's own commands to the channel meet the hand-over's in the order the
executor runs them, so a host enable between two steps shows up as busy at
the next configuration write, as stale at the next control write, or as busy
at step 17. The undo writes then meet an enabled channel and are refused as
well, so in that race the words stay as the hand-over left them.

Result record
-------------

Every job gives one type 4 record, 512 bits, sent to the job's client. Bits
not listed are zero.

==========  ====================================================================
bits        field
==========  ====================================================================
3:0         4 (search result)
4           gap flag, set by the port
5           detected
6           cancelled
7           invalid snapshot (cut during capture)
10:8        queue slot
11          hand-over requested
12          hand-over attempted (commands were issued)
13          fine frequency valid
14          the job captured a new snapshot
22:16       hand-over channel, relative to the client, zero when bit 11 is clear
26:24       outcome (``admit_e``) of the refused step, 0 when none was refused
31:27       refused or first step not issued (0 to 17), 31 when the hand-over completed or was not attempted
63:32       grid peak
111:64      grid sum
138:128     peak phase index
149:144     peak bin index
191:160     refined code phase, 2^-8 decimated samples, signed
223:192     refined Doppler, 2^-8 Hz, signed
255:224     fine frequency, 2^-8 Hz, signed (zero unless bit 13)
295:256     raw sample index of the snapshot's first sample
303:296     capture number
351:320     start block ``B``
365:352     initial chip
415:384     initial code fraction
463:416     carrier word ``F``, signed
511:480     code rate ``C'``
==========  ====================================================================

Bits 320 to 511 are zero unless bit 12 is set. A record of a queued job that
was cancelled has only bits 3:0, 6, 10:8, 11, 22:16 and 31:27 (31) set. An
accepted hand-over has bit 12 set, outcome 0 and step 31. A cancel that
stopped the hand-over has outcome 0 and names the first step that was not issued.

Verification
------------

The unit bench (``dv/tb/search``) drives the real ``sx_search`` with a
behavioural stand-in for the datapath, which returns a result that is a fixed
function of the job and sends the sub-blocks of a tone. The datapath has its
own bench, and the two run together only in the top-level tests. Our bench
keeps an independent model of the slots, the tags, the round robin with its
charges and refunds, and the scheduler's lane 2, and checks:

* every answer, the slot taken, queue full and no such job, and that each slot
  is freed exactly when its record is presented;
* that jobs start oldest first per client, and the capture decision;
* every record field against the stand-in's result and the job;
* the fine frequency against a double-precision DFT of the same sub-blocks
  and the interpolation formula above, within 0.1 Hz, and the fine stage
  within the 1,200 cycles that its price allows;
* the projected start block, code rate (2 units), carrier word (16 units)
  and code phase (1e-5 chip) against a real-valued calculation, and the
  command sequence, the undo writes and the channel words left behind,
  with hand-overs into closed-loop channels accepted and, by a host enable
  and disable modelled after the state read, stale control writes undone;
* cancels of queued jobs, of the running job and during the FFT (the stage
  stops within 64 cycles), and a cut snapshot that clears the tag;
* in the flood, share and pay-off runs, every pick and both deficits after
  every charge and every job end against the model, which counts a job for
  the round robin six clock edges after the edge that accepted its submit.

The stand-in runs the stages of the real datapath with their cycle counts
from :doc:`search_core`: the capture at one tap sample per 56 cycles, each
pass with its sums, its fill and a set-up of 75 to 110 cycles, the grid drain
and threshold test, and for a detection the refinement passes, the quadratic
(86 to 253 cycles) and, when asked, the fine pass. It reports the stage starts
as the datapath does, and its timing does not come from the price. A quantum
is 133.5 M cycles, and the bench runs at about 150,000 cycles a second, so
the stand-in counts its stages on a virtual clock and lets one bench cycle
stand for up to 4,096 of its virtual cycles. Everything else, the FFT stage
included, counts one virtual cycle per bench cycle, and every time and share
below is in virtual cycles. A job's time runs from its dispatch to its end.

``search_unit`` has three flood runs that keep both clients backlogged with
large jobs for 200 jobs while client 0 also cancels and resubmits. The third
gives client 0 a phase step of 255 and client 1 a step of 1, so most of
client 0's time is delay-line fill. A last run has client 0 flood with large
jobs while client 1 now and then submits a maximal job from idle, so a debt
that was not paid off shows as a late start.

The pay-off run plays the case of the quantum round at a pay-off over 40 jobs
of client 1 at weights 1:1. Client 0 keeps four large jobs queued, and client
1 runs one small job at a time. The bench holds the record sink, so a job
can end only when the bench takes the record before it, and it times that so
client 1's job ends five cycles after the cycle in which client 1's next
submit is accepted.
That job is counted in the cycle of the next pick, and client 1 is idle at
the pay-off. The run checks every pick against the model, that client 0 runs
a job after every job of client 1, and that client 0 starts before client 1
has been charged, less refunds, its quantum and one maximal job since client
0's last job end, and within that many cycles plus 4,000.

The share tests put client 1's small jobs against client 0's flood. Client 1
keeps three jobs queued: one bin of up to 64 phases with one sum at a step of
1 to 4, and every fourth a job of 5 bins, 256 phases and 2 sums at a step of
2. In the detecting runs they all detect, and one in 16 asks for fine
frequency. In the other runs none detects. Client 0 keeps four jobs of 5 to
20 bins of 512 to 1,024 phases (medium) or 15 to 30 bins of 1,024 to 2,048
phases (large), 1 to 4 sums and a step of 1 to 32, which find nothing except
every fourth, which hands over to one of two channels whose enables the bench
cycles. The share is taken between the second and the last time that both
clients gained a quantum, so it covers whole rounds of the round robin and at
least 200 jobs of client 1, and every job of client 1 must start within one
maximal job of being queued. Results of ``make test``, with the seeds of the
test list:

==================================================  ===================  ===================
measure                                             result               target
==================================================  ===================  ===================
client 1 share, ``search_unit`` flood runs          0.502, 0.252, 0.496  0.5, 0.25, 0.5 +- 5%
client 1 share, ``search_share_w1``                 0.501, 0.500         0.5 +- 5%
client 1 share, ``search_share_w3``                 0.250, 0.252         0.25 +- 5%
client 1 share, ``search_share_w3_wait``            0.250, 0.250         0.25 +- 5%
idle client's start delay, ``search_unit``          87,749,035 cycles    133,547,205 cycles
client 0 start delay, ``search_unit`` pay-off run   5,132,879 cycles     267,090,410 cycles
client 1 start delay, ``search_share_w1``           48,447,853 cycles    133,543,205 cycles
client 1 start delay, ``search_share_w3``           116,315,492 cycles   133,543,205 cycles
client 1 start delay, ``search_share_w3_wait``      220,948,861 cycles   133,543,205 cycles
fine-frequency error, ``search_unit``               0.028 Hz             0.1 Hz
longest fine stage, ``search_unit``                 1,166 cycles         1,200 cycles
==================================================  ===================  ===================

The flood runs are at 1:1, 3:1, and 1:1 with steps of 255 and 1, and the
share tests give the detecting run first. The idle client's bound is one
maximal job plus 4,000 cycles for the fine stage, hand-over and record of the
job in service. The pay-off run's delay runs from client 0's job end, and its
bound is client 1's quantum and one maximal job, plus the same 4,000 cycles.
In that run 16 of client 1's 41 job ends brought a quantum round at the
pay-off, and client 0 ran 44 jobs. On the RTL without that round, client 0
ran 5 jobs beside client 1's 41 and the run failed its pick and deficit
checks. A trial build without the refund gave client 1 0.464 in
the non-detecting run at 1:1 and failed the deficit checks from the first job
end.

At 3:1 with medium jobs, client 1 spends its quantum in the first part of
each round, alternating with client 0, and then waits while client 0 spends
the rest of its three quanta alone. Its jobs then start up to 221 M cycles after
being queued, more than one maximal job. The rules bound to one maximal job
only the start of a job queued by a client with nothing else queued or
running, so ``search_share_w3_wait`` is a known issue.
