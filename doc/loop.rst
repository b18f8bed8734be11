Loop engine
===========

The loop engine (``sx_loop``) closes the carrier and code loops of all 128
channels with one time-shared datapath. Every finished coherent interval from
the discriminator (``disc_out_t``) is one update. We read the channel's loop
state from a register-file RAM, derive the filter coefficients from the
channel's bandwidths and coherent time, run the carrier filter and the
carrier-aided code filter, update the lock detector, the loss-of-lock count
and the C/N0 estimate, and write the state back. In closed loop the engine
then writes the new carrier frequency and code rate through command lane 1 of
the scheduler, and it sends the records that are due to the owner's port.

Ports
-----

==================  =====  ==============================================================
port                dir    description
==================  =====  ==============================================================
part_i              in     partition, for channel numbers relative to the client
count_i             in     sample counter, copied into event and tracking records
in_valid_i          in     a finished interval is offered
in_ready_o          out    the intake queue has room
in_i                in     ``disc_out_t``
div_req_valid_o     out    request to the shared divider in ``sx_disc``
div_req_ready_i     in     the divider takes the request
div_req_o           out    48-bit numerator, 32-bit denominator
div_rsp_valid_i     in     quotient valid, one cycle
div_rsp_quot_i      in     32-bit quotient, all ones for a zero divisor or an overflow
cmd_valid_o         out    control write on command lane 1
cmd_ready_i         in     the scheduler takes the command
cmd_o               out    ``cmd_t``, source loop, op control write
rsp_valid_i         in     response to one of our commands
rsp_i               in     ``rsp_t``
rec_valid_o         out    a record is offered to the port
rec_ready_i         in     the port takes the record
rec_o               out    ``record_t``, 512 bits and the client
==================  =====  ==============================================================

Every handshake is valid/ready, and valid never drops and the payload never
changes before ready.

Operation
---------

Intervals wait in a four-entry queue and are served one at a time, in arrival
order. An update goes through these steps:

1. Read the channel's state word (one cycle).
2. Seed the state if needed (see below).
3. Run the coefficient and filter program on the shared multiplier.
4. Add up the integrators and form the frequency and code rate.
5. Every C/N0 period, normalize the sums, divide and take the logarithm.
6. Update the lock detector and the loss-of-lock count, and write the state.
7. In closed loop, send FREQ_LO, FREQ_HI and CODE_RATE.
8. Send the loss-of-lock event, then the tracking record, when due.

The state is seeded when ``first`` is set, when the stored generation differs
from the interval's, or when the channel has not been served since reset. A
seed clears everything and loads the frequency integrator with the engine's
running frequency ``carr_freq``, so a newly enabled channel starts exactly
where the engine is. In open loop the frequency integrator is reloaded from
``carr_freq`` at every interval and the third-order integrator is cleared, so
closing the loop later starts without a jump.

Seeding at an enable
~~~~~~~~~~~~~~~~~~~~

An enable changes the channel's generation, so the first interval of the new
satellite always seeds, whether it is valid or not. The engine's first visit
loads its frequency from FREQ_LO and FREQ_HI as written before the enable,
and each visit adds RATE, so the interval's ``carr_freq`` is the written
frequency plus RATE times the blocks visited. A search hand-over writes RATE =
0 (see :doc:`search`), so there the seed is exactly the handed-over carrier
word ``F``. The seeded state is:

==========================  ===================================================
state                       value after the seed
==========================  ===================================================
frequency integrator ``v``  ``carr_freq`` of the interval, fraction zero
third-order ``a``           0
lock filters                the interval's ``|I|`` and ``|Q|``, 0 if it is invalid
intervals out of lock       0
C/N0 sums and estimate      0, estimate not valid
record count                0 before the interval is counted
==========================  ===================================================

In closed loop a valid first interval then runs the filters from this state
as any other, with ``d = 0`` because ``freq_valid`` is clear on a first
interval, and sends its three writes. These are the first words the loop
owns, and the scheduler takes them because the channel is now enabled. An
invalid first interval (for example after a late enable that the engine
advanced as a span) only seeds, and the next valid interval runs from the
seeded ``v``. So a detection handed over to a closed-loop channel pulls in
from the search's estimate with no step through open loop, and the first
commanded frequency is ``F + c_op p + c_vp p`` (plus ``c_ap p`` in third
order) of the first valid interval.

Loop updates still in the queue for the channel's previous satellite carry
the old generation. Any of their writes that reach the scheduler before the
enable are dropped because the channel is disabled, and any later ones
because the generation is stale, so they never touch the new words.

An invalid interval leaves the filters, the lock detector, the loss-of-lock
count and the C/N0 sums unchanged and sends no commands. It still counts
towards the record period, and a tracking record that falls on it carries the
invalid flag.

The channel's state also holds a lost flag. An interval whose result has
``lost`` set (the discriminator dropped an earlier interval of the channel)
sets it, a seed clears it before the interval's own ``lost`` is added, and a
tracking record sends it in bit 30 and clears it. The first tracking record
sent for an interval that finished after a lost one therefore carries the
flag, whether or not the interval that brought it was due for a record, and
no record of a new generation carries a loss of the previous one.

Modules
-------

==================  ===========================================================
module              contents
==================  ===========================================================
``sx_loop``         intake queue, state RAM, seed, lock detector, loss-of-lock
                    count, control writes and records
``sx_loop_calc``    update sequence, coefficient and filter program,
                    multiplier issue, product scaling and the result store
``sx_loop_mul``     pipelined 48 x 32 multiplier
``sx_loop_sum``     two-cycle saturating adder, filter integrators, commanded
                    frequency and the aided code rate
``sx_loop_cn0``     C/N0 sums, normalization, divider request, logarithms and
                    the estimate in dB-Hz
``sx_loop_log``     base-2 logarithm from a 64-entry table
==================  ===========================================================

The sequence in ``sx_loop_calc`` drives ``sx_loop_sum`` and ``sx_loop_cn0``
with its state and step count, and both read the result store directly. The
split therefore adds no register and no cycle to an update.

Carrier loop
------------

We use the digital loop filters of Kaplan and Hegarty (Understanding GPS/GNSS,
loop filter chapter) with rectangular integrators. Phase errors ``p`` are in
cycles (``phase_err`` / 2^16) and FLL errors ``d`` are the phase change over
the interval in cycles (``freq_err`` / 2^16, taken as zero when FLL assist is
off or ``freq_valid`` is clear). With ``v`` the frequency integrator (Hz) and
``a`` the third-order integrator (Hz per interval), one update is

.. code-block:: text

   a' = a + c_ap * p + c_af * d          (third order only, else a' = 0)
   v' = v + a' + c_vp * p + c_vf * d
   f  = v' + c_op * p

and ``f`` is the commanded carrier frequency. With ``T`` the coherent time:

===================  ==========================  ==================================
coefficient          second order, FLL 1st       third order, FLL 2nd
===================  ==========================  ==================================
natural frequency    w = B_p / 0.53              w = B_p / 0.7845
FLL frequency        w_f = 4 B_f                 w_f = B_f / 0.53
``c_op``             1.414 w                     2.4 w
``c_vp``             T w^2                       1.1 T w^2
``c_ap``             0                           T^2 w^3
``c_vf``             w_f                         1.414 w_f
``c_af``             0                           T w_f^2
===================  ==========================  ==================================

The FLL terms need no ``1/T``, because the FLL error in Hz times ``T`` is
exactly ``d``. A PLL bandwidth of zero gives a pure FLL, and an FLL bandwidth of
zero a pure PLL.

The coherent time is ``T = K D / 1.023e6`` s with ``K = coh_k`` and ``D =
dump_len_m1 + 1`` chips. The bandwidths are LOOP_BW fields: ``B_p`` and ``B_f``
in 1/8 Hz and ``B_d`` in 1/64 Hz.

Code loop
---------

The code loop is a first-order DLL aided by the carrier loop:

.. code-block:: text

   rate = 2^32 / 40 + f / 1540 * (2^32 / 40.92e6) + 4 B_d * e * (2^32 / 40.92e6)

in 2^-32 chip per raw sample, with ``e = code_err / 2^12`` chip. The nominal
rate is 1.023 MHz, and ``f / 1540`` is the code Doppler of an L1 carrier
Doppler ``f``. The result is clamped to 0 .. 2^27 - 1, the range of CODE_RATE.
In the hardware the aiding term is ``F * 2788940 / 2^48`` of the carrier word
``F``, which does not depend on the sample rate.

Fixed-point derivation
----------------------

All products go through one unsigned 48 x 32 multiplier. It registers the
operands, forms twelve 16 x 8 partial products, compresses them to a sum and a
carry word and adds those in three chunks for both carry-in values. The
product then comes out of a carry select on the last registers. Each step
multiplies, shifts right by a constant and saturates to 32, 48 or 63 bits.
Signs are carried beside the magnitudes. The program issues one step per cycle
and waits for the pipeline to drain only before a step that needs an earlier
result, which gives six waves:

=====  ========================================  ==================================
wave   steps                                     format of the results
=====  ========================================  ==================================
1      ``K D``, ``w``, ``w_f``, ``w G``,         ``w`` in 2^-20 rad/s, ``w G`` in
       ``w_f G``, DLL gain, ``I^2``, ``Q^2``     2^-16 word LSB per cycle
2      ``T``, ``c_op``, ``c_vf``                 ``T`` in 2^-32 s, coefficients in
                                                 2^-16 word LSB per cycle
3      ``x = w T``, ``x_f = w_f T``              2^-28, saturated at 16
4      ``1.1 x`` (or ``x``), ``x^2``, ``c_af``
5      ``c_vp``, ``c_ap``
6      the six error products                    2^-16 word LSB
=====  ========================================  ==================================

``G = 2^48 / 40.92e6`` turns Hz into carrier frequency word LSBs, and it is
folded into the per-code constants, for example ``w G = B_p * 106320801251``
for the second-order loop. Every coefficient is ``w G`` (or ``w_f G``) times a
dimensionless factor (``1.414``, ``x``, ``1.1 x``, ``x^2``), so the wide
dynamic range of ``w`` never meets a narrow operand. The integrators are
64-bit signed values in 2^-16 of a carrier word LSB, so ``f`` is their upper 48
bits.

The saturation of ``x`` at 16 and of the coefficients at 2^48 only bites far
outside the stable region (``B T`` well above 1).

Lock detector and loss of lock
------------------------------

The phase lock detector low-pass filters ``|I|`` and ``|Q|`` of the prompt
with a gain of 1/16 per interval (four fraction bits) and declares lock while
the filtered ``|I|`` is larger than 1.5 times the filtered ``|Q|``. A seed
loads the filters with the interval's own values.

Every valid interval out of lock increments a 32-bit saturating count, and an
interval in lock clears it. When the count reaches LOOP[27:20] (``lol_limit``,
non-zero) the engine sends one loss-of-lock event, so a channel that stays
out of lock reports once until it locks again. The port raises the owner's
interrupt from the event.

C/N0
----

We use the signal and noise variance estimator over ``M = cn0_len_m1 + 1``
valid intervals of the prompt:

.. code-block:: text

   S1 = sum |I|,  S2 = sum (I^2 + Q^2)
   C/N0 = 10 log10( S1^2 / (M S2 - S1^2) / T )

Both sums are kept in the state. At the end of each period we shift ``S2``
right by an even amount ``2s`` until it fits in 46 bits and ``S1`` by ``s``,
form ``S1^2`` and ``M S2`` on the multiplier, and reduce the denominator to 16
significant bits. The divider returns the ratio with 16 fraction bits, and the
engine takes ``log2`` of it and of ``K D`` from a 64-entry table (error below
0.012 octave). The result is in 2^-8 dB-Hz, clamped to 0 .. 255.996. The
ratio saturates at 2^16, so the estimate reads at most ``10 log10(65535 /
T)`` (78.2 dB-Hz at 1 ms). The estimate holds until the next period ends,
and its valid bit is clear from a seed to the first estimate.

Control writes
--------------

In closed loop (LOOP[0]) each valid interval sends three ``OpCtlWrite``
commands with source loop, the interval's client, channel and generation:

=========  ===========  ==========================================
order      word         data
=========  ===========  ==========================================
1          RegFreqLo    carrier frequency bits 31:0
2          RegFreqHi    carrier frequency bits 47:32 in [15:0]
3          RegCodeRate  code rate, [26:0]
=========  ===========  ==========================================

The FREQ_HI write sets the engine's carrier pending bit, so the frequency is
written low word first. The engine does not wait for the responses. A
response with ``AdmitStale`` means the scheduler dropped the write because the
generation is stale, the channel is disabled or draining, or it is no longer
in closed loop, and nothing needs to be done about it.

Records
-------

A tracking record (type 2) is sent every ``rec_every_m1 + 1`` intervals when
LOOP[3] is set. The count runs whether or not LOOP[3] is set. It restarts at
a seed, so the first record comes with the ``rec_every_m1 + 1``-th interval.
Channel numbers are relative to the client (``chan - chan_split`` for client
1). Signed values are sign-extended to their field.

==========  ==================================================================
bits        field
==========  ==================================================================
3:0         type, 2
4           gap, set by the port
5           invalid interval
6           saturated
7           phase lock
8           closed loop
11:9        ``N``
18:12       channel, relative to the client
22:19       generation
26:23       code discriminator case, 1 to 10
27          ``freq_valid``
28          first interval after a seed
29          C/N0 valid
30          lost interval, see `Operation`_
63:32       ``epoch`` of the interval
95:64       prompt I
127:96      prompt Q
159:128     data-arm I
191:160     data-arm Q
207:192     ``code_err``, 2^-12 chip
223:208     ``phase_err``, 2^-16 cycle
239:224     ``freq_err``, 2^-16 cycle per interval
255:240     C/N0, 2^-8 dB-Hz
287:256     ``peak_env``
319:288     intervals out of lock
367:320     carrier frequency word, commanded (engine's for an invalid interval)
415:384     code rate, commanded (engine's for an invalid interval)
455:416     sample counter when the update finished
==========  ==================================================================

The loss-of-lock event (type 5, kind 5) carries the type in [3:0], the kind in
[11:8], the relative channel in [18:12], the generation in [22:19], the count
of intervals out of lock in [63:32] and the sample counter in [103:64]. An
event is sent before the tracking record of the same interval.

Budget
------

A product is written back five cycles after its step issues, so a step that
needs it can issue in the sixth cycle. The integrator sums and the two
code-rate sums are 64-bit saturating adds of two cycles each. The low halves
and both versions of the high halves are added in the first cycle, and the
carry selects and saturates in the second. With the command lane free and no
C/N0 estimate due, an interval taken into an empty queue offers its FREQ_LO
write 84 cycles after its handshake:

===========  ======  ======================================================
cycles       count   work
===========  ======  ======================================================
1 - 3        3       queue to the engine, state read, seed
4 - 52       49      six waves of 8, 3, 2, 3, 2 and 6 steps, five-cycle waits
53 - 58      6       pipeline drain
59 - 70      12      integrator sums
71 - 80      10      carrier aiding and the code rate
81 - 83      3       done, state update, state write
84                   FREQ_LO offered
===========  ======  ======================================================

A C/N0 estimate adds about 25 cycles and the divider's latency (34 cycles
once it takes the request), and every wait on the command lane, the divider
or the port adds its own length. The unit bench measures about 90 cycles per
interval over a burst of 95 intervals, well under the 1,000 cycles allowed,
so the discriminator's queue and our own four entries absorb a burst of 95
intervals in one round.

Synthesis
---------

``make synth SYNTH_UNIT=sx_loop`` synthesizes the engine alone and times it
at the slow corner before placement. The README lists the results.

Verification
------------

The unit bench (``dv/tb/loop``, test ``loop_unit``) drives the engine with a
simulated signal and compares every command and record with a
double-precision model of the equations above. It covers a second-order step
response, a third-order loop with FLL assist on a frequency ramp, a
second-order loop with FLL assist pulling in 40 Hz, a pure second-order FLL
on a ramp, C/N0 at 30, 40 and 45 dB-Hz with 1, 4 and 20 ms (each once with
prompts so large that ``S2`` passes 46 bits and the normalization shifts it by
4 to 12 bits), two losses of lock (the second in open loop) with an invalid
interval between them, the exact update latency, a restart with a new
generation, a hand-over into closed loop whose first interval is invalid on a
channel that still holds third-order state, bursts of 95 random intervals and
a reset in mid-burst. The divider, command lane and port are
bench models with random stalls, and the command model answers some writes
with ``AdmitStale``. A second test (``loop_cn0_log``) compares noise-free
estimates at ``K D`` from 31 to 20,460 chips, even values among them, with the
formula. Its bound adds the two table errors (0.0723 dB), the output step and
the quotient's rounding.

===================================  ============================================
check                                limit
===================================  ============================================
commanded frequency                  0.002 Hz + 1e-7 of the frequency
commanded code rate                  3 LSB
C/N0 against the model               0.076 dB, more when ``S2`` is shifted
C/N0 against the simulated signal    1.5 dB
settled phase error, step and ramp   0.002 and 0.01 cycle
first control write, free lane       exactly 84 cycles after the handshake
cycles per interval in a burst       1,000
===================================  ============================================
