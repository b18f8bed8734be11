Code and carrier discriminators
===============================

The discriminator (``sx_disc``) turns the engine's dumps into one code, phase
and frequency error per coherent interval of each channel. It works in two
stages. The intake adds every dump into the channel's coherent sums at the
engine's pace. When an interval of ``K`` dumps is complete, the channel joins
a queue for the update stage, which computes the tap envelopes and the prompt
phase with a pipelined CORDIC, runs the correlator-array code discriminator,
forms the cross and dot products with the previous prompt, and hands one
result to the loop engine. The unit also holds the iterative divider that it
shares with the loop engine.

Ports
-----

=================  ===  ==================  ===================================================
port               dir  type or width       description
=================  ===  ==================  ===================================================
clk_i              in   1                   core clock
rst_ni             in   1                   active-low asynchronous reset
dump_valid_i       in   1                   ``dump_i`` holds a dump (no backpressure)
dump_i             in   ``dump_t``          one closed epoch from the engine
enabled_i          in   128                 channel enables from the scheduler
out_valid_o        out  1                   ``out_o`` holds a result
out_ready_i        in   1                   the loop engine takes the result
out_o              out  ``disc_out_t``      one finished coherent interval
div_req_valid_i    in   1                   the loop engine asks for a divide
div_req_ready_o    out  1                   the divide request is taken
div_req_i          in   ``div_req_t``       48-bit numerator, 32-bit divisor, unsigned
div_rsp_valid_o    out  1                   one-cycle strobe with the loop engine's quotient
div_rsp_quot_o     out  32                  quotient, valid with ``div_rsp_valid_o``
lost_valid_o       out  1                   one-cycle strobe for each lost interval
lost_client_o      out  1                   owner of the channel that lost it
=================  ===  ==================  ===================================================

All ports belong to ``clk_i``. The result port follows the usual valid and
ready rules: ``out_o`` holds still while ``out_valid_o`` is high and
``out_ready_i`` is low. ``out_valid_o``, ``div_req_ready_o``,
``div_rsp_valid_o`` and ``lost_valid_o`` are low during reset. A dump during
reset is ignored, and a dump in the first cycle after it is taken. The loop
engine must take ``div_rsp_valid_o`` whenever it comes, since the response
has no ready. It gets exactly one response per accepted request, in request
order, and never has more than one request in flight.

Intake
------

Each channel has two coherent-sum entries in a one-read one-write RAM (256 x
the ten correlators' I and Q sums plus the interval's bookkeeping). One entry
accumulates while the other may hold a finished interval that waits for the
update stage. Per-channel flops say which entry accumulates, whether an
interval is open, whether a finished one is pending and whether the
channel's last dump finished an interval and queued it.

Dumps enter two slots and are taken one at a time. The intake spends 14
cycles on a dump: eight to reduce the epoch count modulo ``K``, then a read,
a cycle that registers the stored entry, two cycles to decide, and the ten
additions with the write. So it keeps up
with one dump per visit (34 cycles back to back) with room to spare, and the slots absorb
dumps that come closer together.

Interval rules
~~~~~~~~~~~~~~

``K`` is ``trk.coh_k`` (a value of 0 counts as 1) and ``o`` is
``trk.coh_offset``. ``K`` and ``o`` are those of the dump being handled. A
dump of channel ``c`` with epoch count ``e`` and generation ``g`` is handled as
follows:

#. A dump of a channel whose ``enabled_i`` bit is low is dropped.
#. If an interval is open with generation ``g`` and ``e - s < K`` (32-bit
   unsigned difference, ``s`` being the epoch count of the interval's first
   dump), the dump is added to the sums. If ``e - s = K - 1`` the interval is
   finished.
#. Otherwise any open interval is dropped, and the dump starts a new interval
   when ``e mod K = o``, with ``e`` read as a signed 32-bit number and the
   remainder from 0 to ``K - 1``, because a backward slew can take the epoch
   count below zero. For ``K = 1`` that
   interval is finished at once. A dump that does not start an interval is
   dropped.

An offset of ``K`` or more never matches, so such a channel never produces a
result. A falling ``enabled_i`` bit closes the channel's open interval and
forgets its previous prompt, so the first result of the new generation has
``first`` set.

An interval is invalid when any of its dumps has ``invalid`` set, when
``taps_n`` differs between its dumps, or when one of its dumps was dropped
because both intake slots were taken. ``saturated`` is the OR of the dumps'
flags. The sums are 29 bits wide, which holds 20 dumps of 24 bits without
overflow. ``trk``, ``carr_freq``,
``code_rate`` and ``client`` in the result come from the interval's last dump,
``taps_n`` from its first, and ``epoch`` is the epoch count of its first dump.

Lost intervals
~~~~~~~~~~~~~~

A finished interval is queued for the update stage unless the channel's
other entry still holds a finished interval that the update stage has not
yet taken from the queue. In that case both entries of the channel are full.
The new interval is dropped, the older one is kept, and this is what we call
a lost interval. It is the only drop that counts as one. For each lost
interval the intake

#. pulses ``lost_valid_o`` for one cycle with ``lost_client_o`` set to the
   ``client`` of the interval's last dump, 15 cycles after that dump
   arrives at an idle intake, and
#. sets the channel's lost flag. The next interval of the channel that is
   queued carries the flag in its result (``lost``), and queuing it clears
   the flag. Several losses in a row therefore give one flagged result.

The rising edge of a channel's ``enabled_i`` bit starts it afresh. The lost
flag, which is also cleared while the bit is low, cannot reach the new
generation, and a finished interval of the channel that still waits in the
queue no longer holds the second entry. The update stage discards such an
interval without a result when it reaches it, so both entries are free for
the new generation and its first intervals are never lost for the old one.

Two other drops are not lost intervals. A dump of a disabled channel, or one
that starts no interval, is dropped by the rules above. A dump that finds
both intake slots taken is dropped too, and the channel's next dump that
gets a slot carries the drop. The open interval becomes invalid if that dump
continues it, and an interval that it starts does not directly follow its
predecessor. That is the dump-slot overrun, which the engine's pace rules
out: at most one dump arrives per 34-cycle visit and the intake takes 14
cycles per dump. It is reported only through the invalid flag of the
interval. If the dropped dump would have opened or closed its interval,
that interval never finishes and leaves no trace.

Waiting intervals of one channel
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The queue tells a channel's intervals apart by a count of the intervals that
the channel has queued (``turn``, ``TurnW`` bits), whose low bit is the entry.
The head of the queue is current when its count is one behind the channel's,
and stale otherwise. A stale interval looks current when ``2^TurnW`` newer
intervals of its channel wait behind it. The update stage would then hand the
new generation's sums to the loop engine with the old interval's lost flag,
and discard the real current interval later. So the count must be wider than
the number of intervals of one channel that can wait at once.

A channel queues at most one interval per enable, because queuing needs the
channel's pending flag clear, and only the update stage taking the current
interval or a new enable clears it. Each of these intervals needs a dump of
its own enable, because the intake drops dumps while the enable bit is low,
so the next disable comes after that dump. The scheduler then keeps the dumps
at least a round apart:

* A disable leaves the channel draining until its visit in the engine has
  written back, and an enable returns busy meanwhile. Once the visit has
  written back, the shortest cycle is the disable's two executor cycles and
  the enable's 20 or so. A decimated disable also holds its owner's enables
  busy until the phases are rebalanced, which only makes the cycle longer.
* A channel enabled during a round waits for the next round, and a round
  visits each member once. So ``w`` waiting intervals of one channel come
  from visits in ``w`` different rounds.
* A round starts no earlier than the post of its block, and blocks are posted
  3,584 cycles apart (256 samples of 14 cycles). Within the budget of 95
  visits, counted at the budget's 36 cycles each, the last dump of a round
  reaches the intake by 95 x 36 + 150 = 3,570 cycles after the post, and is
  queued 15 cycles later.

When the ``w``-th interval is queued, the first has therefore waited at least
``(w - 1) x 3,584 - 3,585`` cycles, which is 21,503 cycles for ``w = 8`` and
25,087 cycles for ``w = 9``.

The update stage takes intervals in queue order, and the queue holds 128, so
an interval waits for at most 128 updates (the one in progress and 127
ahead of it). At the pace measured today (73 cycles per update, 106 when the
loop engine's divide comes first, with the loop engine at about 90) that is
at most 13,568 cycles, and five intervals of one channel can wait at once.
The loop engine is allowed 1,000 cycles per update, though, and then an
interval can wait 128,000 cycles and 37 intervals of one channel can wait at
once (36 x 3,584 - 3,585 = 125,439 cycles). A three-bit count covers eight,
so a host that re-enables a channel every round while the loop engine runs
slowly could have reached a ninth.

The count is therefore as wide as the queue is deep (seven bits). A stale
interval could look current only with 128 newer intervals of its channel
behind it, which the 128-entry queue cannot hold, whatever the pace of the
loop engine. ``sx_disc_intake`` keeps a count of each channel's waiting
intervals in simulation and asserts that it stays below 128 and that the
interval taken as current is the only one of its channel in the queue. The
unit bench queues 37 intervals of one channel, one per enable, behind a held
result port, and checks that only the last gives a result.

Update stage
------------

The update stage takes one queued interval at a time, oldest first. It needs
73 cycles per interval when the divider is free and 33 more when it has to
wait for a divide of the loop engine, so a burst of 95 intervals in one round
clears in 7,000 to 10,000 cycles while the loop engine keeps up. The queue
holds all 128 channels, and the sums stay in their RAM entry until the update
stage has read them. A slow loop engine therefore delays results, and loses
one only when a channel's next interval finishes before its previous one has
been taken. The update stage and the stale test see a registered copy of the
queue's head, so an interval that finds the queue empty waits one cycle
longer, and each stale interval takes one cycle more to discard.

Tap envelopes and prompt phase
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For ``N = taps_n`` the taps ``j = 4 - N .. 4 + N`` are used, tap ``j`` being
at ``(j - 4) / 4`` chip. A ``taps_n`` outside 2 to 4 is treated as the nearer
of the two limits. ``U_j`` is the CORDIC magnitude of tap ``j``'s sums.
It carries the CORDIC gain ``G = 1.6467602581`` and is 30 bits wide. Because
every use of ``U_j`` below is a ratio, the gain cancels, and only the output
``peak_env`` is corrected:

``peak_env = floor(U_max * 39797 / 65536)``

where 39797 is ``round(65536 / G)``.

``phase_err`` is the CORDIC angle of the prompt (tap 4) in 2^-16 cycle. Pilot
channels (``trk.pilot`` set) use the four-quadrant arctangent, range
``[-0.5, 0.5)`` cycle. Data channels use the two-quadrant one, range
``[-0.25, 0.25]`` cycle, which ignores a data bit.

Code discriminator
~~~~~~~~~~~~~~~~~~

The code discriminator follows the correlator-array method of *Code Phase
Estimate and Discrimination Method for BOC Modulated Signal Based on Partial
Correlation Function Interpolation* (sections 2.2 and 3.2), generalized from
five taps to ``2N + 1``. We write ``L = 4 - N`` and ``R = 4 + N`` for the edge
taps, ``U_max`` for the largest envelope and ``m`` for its tap, the lowest
such tap on a tie. ``eps`` is ``trk.loop.eps`` (LOOP[13:8]), a fraction of
``U_max`` in 1/64.

The ε test reads the tap one chip inside the edge that the peak is near:
tap ``R - 4`` for a peak on the right and tap ``L + 4`` for a peak on the
left. At ``N = 2`` these are the paper's ``x1`` and ``x5``. The test tap
*fails* when ``64 * U_t < eps * U_max``, in exact integer arithmetic, so an
envelope that meets ε exactly passes. With the literal edge tap, a peak
inside ``±N/4`` would fall into case 1 or 10 for ``N = 3`` and 4.

====  ==========================  ====================================  =================  =======================
case  largest tap                 condition                             interval           nodes
====  ==========================  ====================================  =================  =======================
1     ``m = R - 1`` or ``R``      tap ``R - 4`` fails                   none               see below
2     ``m = R``                   tap ``R - 4`` passes                  ``R - 1, R``       ``R-2, R-1, R, vR``
3     ``m = R - 1``               passes, ``U_R > U_(R-2)``             ``R - 1, R``       ``R-2, R-1, R, vR``
4     ``m = R - 1``               passes, ``U_R <= U_(R-2)``            ``R - 2, R - 1``   ``R-3 .. R``
5     ``L + 2 <= m <= R - 2``     right neighbour wins                  ``m, m + 1``       ``m-1 .. m+2``
6     ``L + 2 <= m <= R - 2``     left neighbour wins                   ``m - 1, m``       ``m-2 .. m+1``
7     ``m = L + 1``               passes, ``U_L <= U_(L+2)``            ``L + 1, L + 2``   ``L .. L+3``
8     ``m = L + 1``               passes, ``U_L > U_(L+2)``             ``L, L + 1``       ``vL, L, L+1, L+2``
9     ``m = L``                   tap ``L + 4`` passes                  ``L, L + 1``       ``vL, L, L+1, L+2``
10    ``m = L`` or ``L + 1``      tap ``L + 4`` fails                   none               see below
====  ==========================  ====================================  =================  =======================

In cases 5 and 6 the right neighbour wins when ``U_(m+1) > U_(m-1)``. On a
tie it wins for ``m < 4``, so a tie always picks the interval nearer the
centre, and at the centre tap the left one. The paper's table lists the
conditions of cases 7 and 8 the other way round, which is not the mirror of
cases 3 and 4 and would put the interval on the side of the smaller
neighbour. We use the mirror.

The virtual correlators sit a quarter chip outside the edge taps and continue
the line through the two taps next to the edge:

``U_vR = U_(R-2) + U_R - U_(R-1)`` at ``(N + 1) / 4`` chip

``U_vL = U_(L+2) + U_L - U_(L+1)`` at ``-(N + 1) / 4`` chip

The paper's ``U(x3) + U(x5) - U(x4)`` is ``U_vR`` at ``N = 2``. A virtual node
can be negative, and the arithmetic keeps its sign.

Constrained quadratic fit
~~~~~~~~~~~~~~~~~~~~~~~~~

Cases 2 to 9 fit a parabola to four nodes ``V0 .. V3`` at a quarter-chip
spacing ``h``, where ``V1`` and ``V2`` bound the interval. The fit passes
exactly through ``V1`` and ``V2`` and minimizes the squared error at ``V0``
and ``V3``, as in equations (5) to (11) of the paper. Because the node spacing
is fixed, the Lagrange system has a closed form. In the local coordinate
``t = (x - x1) / h`` the nodes sit at ``t = -1, 0, 1, 2``, and every parabola
through the two constraints is

``P(t) = V1 + (V2 - V1) t + c t (t - 1)``

with one free coefficient ``c``. At ``t = -1`` and ``t = 2`` the term
``t (t - 1)`` equals 2, so the residuals are

``r0 = 2 V1 - V2 + 2c - V0`` and ``r3 = 2 V2 - V1 + 2c - V3``.

Setting the derivative of ``r0² + r3²`` to zero gives ``r0 + r3 = 0``, that is
``c = -(V1 + V2 - V0 - V3) / 4``. The vertex of ``P`` is at
``t = 1/2 - (V2 - V1) / (2c)``, so its offset from the middle of the interval,
in chips, is

``f = (V2 - V1) / (2 D)`` with ``D = V1 + V2 - V0 - V3``.

The weights are therefore constant: ``(0, -1, 1, 0)`` in the numerator and
``(-1, 1, 1, -1)`` in the denominator, and one divide gives the vertex. We
clamp ``f`` to ``c = 1/8 - 2^-12`` chip, one output LSB inside the interval,
and a parabola that opens upwards (``D <= 0``) gives ``|f| = c``. The
estimate is

``tau = (2k - 7) / 8 + sign(V2 - V1) * min(|V2 - V1| / (2D), c)``

where ``[k, k + 1]`` is the interval and ``sign(0) = 0``.

The fit overshoots on the cusp of a BOC correlation peak (on a straight-sided
peak its vertex moves twice as fast as the peak), and the clamp then holds the
estimate next to the nearer tap. So for a peak within about a third of a tap
spacing of a tap the estimate sits one LSB from that tap's position, on the
side of the chosen interval. Around zero this band is ±0.083 chip for
BOC(1,1), ±0.071 chip for CBOC(6,1,1/11) and ±0.067 chip for
TMBOC(6,1,4/33), and ``code_err`` is +1 or -1 there. The interval is chosen
by comparing the neighbours of the largest tap, which tells on which side of
the tap the peak lies, so the sign stays correct inside the band. This is why
the clamp stops one LSB short of the tap. Across ``±(N + 1)/4`` the sign of
``code_err`` is then correct for the three shapes. A peak exactly on the
prompt gives -1, because the tie between its neighbours picks the left
interval.

Cases 1 and 10
~~~~~~~~~~~~~~

The paper gives ``N (U(x1) - U(x2))`` for case 1 in its table and
``N (U(x1) - U(x3))`` in its text. We take the table's reading, on the same
re-indexed taps as the ε test, as a magnitude normalized by ``U_max`` and
with the sign of the side that holds the peak:

``tau = +N |U_(R-4) - U_(R-3)| / U_max`` (case 1)

``tau = -N |U_(L+4) - U_(L+3)| / U_max`` (case 10)

The table's reading joins the linear range continuously. At a BOC(1,1) peak
exactly on the edge tap, ``U_(R-4)`` is one chip from the peak (0) and
``U_(R-3)`` three quarters of a chip (a quarter of the peak), so case 1 gives
``N/4``, which is the edge position. As the peak moves a further quarter chip
out, ``U_(R-3)`` falls to 0 and so does the estimate, which the paper asks of
the curve outside the pull-in range. The text's reading would jump to ``N/2``
at the edge and still give ``N/4`` a quarter chip further out. The raw
difference ``U(x1) - U(x2)`` is negative for a peak on the right, which is why
the magnitude and the side's sign are used.

Peaks outside the array and special inputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A peak between the two edge taps on the right (``x(R-1) < p < x(R)``) gives
case 2 or 3 while tap ``R - 4`` passes and case 1 once it fails. A peak beyond
the edge tap gives case 2 until the ε test fails and then case 1, whose
estimate falls to 0 as the peak leaves the array, because every tap that it
reads is then more than a chip from the peak. The left side is the mirror.
When every envelope is 0 the result has ``code_case = 0`` and
``code_err = 0``.

Fixed point
~~~~~~~~~~~

The envelope arithmetic is exact integer arithmetic up to the divide. For the
fit, the shared divider computes ``q = floor(|V2 - V1| * 2^15 / D)`` when
``D > 0``, and ``f = min(q, 8176)`` in 2^-16 chip (``f = 8176`` when
``D <= 0``, and 0 when ``V1 = V2``). For cases 1 and 10 it computes
``q = floor(|U_a - U_b| * 2^16 / U_max)``, at most 2^16, and
``tau = ±N q`` in 2^-16 chip. The estimate is rounded to ``code_err`` in
2^-12 chip by ``floor((tau + 8) / 16)``, so rounding and the divide add less
than 0.0002 chip. The CORDIC magnitude is within 6 units plus 10^-5 of
``G`` times the exact magnitude. With peak sums of 2^20, a model that uses
exact magnitudes agrees with ``code_err`` to 0.0002 chip, except for a peak
that sits within about 10^-5 chip of a decision boundary of the table, where
either decision is correct and a bit-exact check needs the CORDIC below.

Frequency discriminator
~~~~~~~~~~~~~~~~~~~~~~~

The frequency error uses the prompt of the previous interval of the same
channel. Both prompts are first normalized to 16-bit mantissas, since the
angle does not depend on their lengths. With ``a = max(|I|, |Q|)`` and
``b`` the bit length of ``a``, the shift is ``s = max(0, b - 15)`` and the
mantissas are ``I >>> s`` and ``Q >>> s`` (arithmetic shift). Then

``cross = Ip * Qc - Qp * Ic``, ``dot = Ip * Ic + Qp * Qc``

and ``freq_err`` is the CORDIC angle of ``(dot, cross)`` in 2^-16 cycle per
interval, four-quadrant for pilots and two-quadrant for data channels. It is
the phase advance from the previous interval's prompt to this one.
``freq_valid`` is set when this interval is valid and directly follows a
valid interval of the same generation that started exactly ``K`` epochs
before it (on the low 16 bits of the epoch count, ``K`` of this interval's
last dump). Otherwise ``freq_err`` is 0. An interval directly follows the
previous one when the channel's dump that the intake handled just before its
first dump finished an interval that was queued rather than lost, and no
dump of the channel was dropped for full slots in between.

Direct succession matters after a slew back, because the replica then runs
through epochs again and the counts repeat. A rerun dump that opens no
interval is dropped, so is an open interval that a rerun dump does not
continue, and an interval of rerun dumps can be lost while the one before it
waits. The next interval then does not directly follow. For example, with
``K = 2``, offset 0 and the interval of epochs 6 and 7 finished, a slew of
one epoch back during epoch 8 takes the count back to 7. The rerun epoch 7
is dropped, and the interval of epochs 8 and 9 starts ``K`` epochs after the
previous one by count but three epochs after it in time, so its
``freq_valid`` is clear. The interval of epochs 10 and 11 directly follows
it again.

``first`` is set when, at the time the update stage takes the interval, no
earlier interval of its generation has been processed since the channel's
enable last rose.

Results
-------

=============  ===============  ========================================================
field          format           meaning
=============  ===============  ========================================================
chan           7 bits           global channel
client         1 bit            owning client, from the last dump
gen            4 bits           generation of the interval's dumps
epoch          32 bits          epoch count of the interval's first dump
invalid        1 bit            see the intake rules
saturated      1 bit            an accumulator saturated in one of the dumps
first          1 bit            no previous interval of this generation
lost           1 bit            an earlier interval of the channel was lost
trk            ``trk_cfg_t``    tracking settings of the last dump
carr_freq      48 bits          engine's running carrier frequency at the last dump
code_rate      32 bits          code rate at the last dump
taps_n         3 bits           ``N`` of the interval
prompt_i/q     29 bits signed   coherent sums of tap 4
data_i/q       29 bits signed   coherent sums of the data arm
peak_env       29 bits          ``U_max`` with the CORDIC gain removed
code_case      4 bits           1 to 10, or 0 for an all-zero interval
code_err       16 bits signed   2^-12 chip, positive when the peak lies at positive tap offsets
phase_err      16 bits signed   2^-16 cycle
freq_valid     1 bit            ``freq_err`` is meaningful
freq_err       16 bits signed   2^-16 cycle per interval
=============  ===============  ========================================================

A positive ``code_err`` means the correlation peak lies at a positive tap
offset, and the code loop advances the replica for it. The code, phase and
frequency results are computed for an invalid interval as well, and the loop
engine decides what to do with them.

CORDIC
------

``sx_cordic`` is a fully pipelined vectoring CORDIC that takes one vector per
cycle and returns its magnitude and angle 20 cycles later. The inputs are
33-bit signed. The arithmetic is defined bit-exactly so that a model can
reproduce the case decisions:

#. ``X = 16 x``, ``Y = 16 y``, ``Z = 0`` (four guard bits, 39-bit registers,
   24-bit angle in 2^-24 cycle, wrapping).
#. If ``X < 0`` the vector is turned by half a cycle: ``X = -X``, ``Y = -Y``,
   and in four-quadrant mode ``Z = 2^23`` (half a cycle). In two-quadrant mode
   ``Z`` stays 0.
#. For ``i = 0 .. 17``: if ``Y >= 0`` then ``X += Y >>> i``,
   ``Y -= X >>> i``, ``Z += A_i``; otherwise ``X -= Y >>> i``,
   ``Y += X >>> i``, ``Z -= A_i``. Both updates use the old ``X`` and ``Y``.
   ``A_i = round(2^24 atan(2^-i) / 2π)``.
#. The magnitude is ``X >>> 4`` and the angle ``(Z + 128) >>> 8`` as 16 bits.

The table is 2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
10430, 5215, 2608, 1304, 652, 326, 163, 81, 41, 20.

Divider
-------

``sx_div`` divides a 48-bit unsigned numerator by a 32-bit unsigned divisor
and returns ``floor(num / den)`` as 32 bits. A divisor of 0, or a quotient of
2^32 or more, returns all ones. It is a restoring divider with one quotient
bit per cycle. It takes one request at a time and answers 33 cycles after the
cycle that accepts it. Its ready is low during reset and rises at the first
clock edge after it. ``sx_disc`` puts an arbiter in front of it that
alternates between the update stage and the loop engine's port when both are
waiting, so a request waits for at most one divide of the other side. Each
response goes to the requester that owns it.

Synthesis
---------

The multiplies are split so that no stage holds more than a byte product or
one wide add. Each of the four products in ``cross`` and ``dot`` is built
from four byte products. The two middle ones are added in the next stage, and
the sum is added to the two outer ones, which do not overlap, in the stage
after. The gain correction of ``peak_env`` takes three stages in the same
way. Both results settle long before they are read, so the update still takes
73 cycles.

``make synth SYNTH_UNIT=sx_disc`` synthesizes the unit alone and times it at
the slow corner before placement. The README lists the results.

Timing
------

======================================  ===============================
item                                    cycles
======================================  ===============================
intake, per dump                        14
update, per interval, divider free      73
update, waiting for one loop divide     106
divide                                  33 after acceptance
CORDIC latency                          20, one vector per cycle
======================================  ===============================
