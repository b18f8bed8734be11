Replica and correlator engine
=============================

The engine (``sx_corr``) correlates one channel over one block per visit. A
full-rate visit takes the 256 raw samples of one block, and a decimated visit
takes the 256 decimated samples of four consecutive blocks (a group). Each
visit runs 32 compute cycles of eight lanes, one channel sample per lane, and
two more cycles for the context swap, so back to back the engine accepts a
new visit every 34 cycles. The budgets count 36 cycles per visit and keep
the other two as margin. A decimated channel that has just moved to another
phase makes one short visit of one to three blocks, with 8, 16 or 24 compute
cycles. The next visit's preparation (span advance, commands, code windows)
runs while the current visit computes, and the current visit's writeback runs
after its last compute cycle.

This page defines the arithmetic bit-exactly. The reference model follows it
step by step, and every formula below is the one the RTL implements.

Notation
--------

``m`` is the channel sample spacing in raw samples: 1 for a full-rate channel
and 4 for a decimated one. ``L`` is the primary code length in chips
(``prim_len_m1 + 1``), ``Ls`` the secondary length (``sec_len_m1 + 1``) and
``D`` the dump length in chips (``dump_len_m1 + 1``). Arithmetic on
unbounded integers is written with ``floor`` and ``mod``. ``x[a:b]`` is a bit
field of the two's complement value ``x``.

Configuration limits
--------------------

The limits below are checked at enable (a violating enable returns
``refused``). Inside them the engine never needs more than one dump boundary
per visit.

======================  =====================================================
quantity                limit
======================  =====================================================
``L``                   64 to 16,384 chips
``D``                   at least 32 chips, at most ``L``, and ``D`` divides ``L``
``Ls``                  1 to 4,096 chips
code rate ``C``         below 2^27 (0.03125 chip per raw sample)
``N`` (``taps_n``)      2, 3 or 4
start chip and index    ``init_chip < L`` and ``init_sec < Ls``
======================  =====================================================

Samples
-------

A raw sample has 4-bit two's complement I and Q. A decimated sample is the sum
of four raw samples whose indices ``4j .. 4j+3`` are aligned on the sample
counter, so its I and Q are 6-bit values from -32 to 28. Visit sample ``n``
(0 to 255) is lane ``n mod 8`` of compute cycle ``floor(n/8)``. For a
full-rate visit of block ``b`` it is raw sample ``256 b + n``. For a decimated
visit of blocks ``b0 .. b1`` it is decimated sample ``64 b0 + n``.

A visit covers ``K`` blocks and ``M = 256 K / m`` channel samples: ``K = 1`` and
``M = 256`` at full rate, ``K = 4`` and ``M = 256`` for a decimated group, and
``K = k`` and ``M = 64 k`` for a short visit of ``k`` blocks.

Carrier NCO
-----------

The NCO state holds a 32-bit phase ``phi`` (cycles times 2^32) and a signed
48-bit running frequency ``F`` (cycles per raw sample times 2^48). The
control word ``R`` (signed 32-bit) is the frequency change per 256 raw
samples in the same units as ``F``.

The phase step per channel sample is ``S = floor(F * m / 2^16) mod 2^32``,
that is bits 47 to 16 of the product. Within a visit the frequency is
constant and the phase of sample ``n`` is ``phi_n = (phi + n * S) mod 2^32``.
At writeback the phase becomes ``(phi + M * S) mod 2^32`` and the frequency
``F + K * R``, wrapped to 48 bits. So the rate is added once per visit, and
in raw time a decimated channel ramps at the same rate as a full-rate one. A
short visit of ``k`` blocks adds ``k/4`` of the decimated step ``4 R``, because
a whole step would overshoot by ``(4 - k) R``.

The carrier replica is read from a 32-entry table indexed by
``k = phi_n[31:27]``. Entry ``k`` is ``cos`` and ``sin`` of
``2 pi (k + 0.5) / 32`` scaled by 7 and rounded to the nearest integer:

======  =================================================================
table   entries for k = 0 to 31
======  =================================================================
cos     7 7 6 5 4 3 2 1 -1 -2 -3 -4 -5 -6 -7 -7 -7 -7 -6 -5 -4 -3 -2 -1 1 2 3 4 5 6 7 7
sin     1 2 3 4 5 6 7 7 7 7 6 5 4 3 2 1 -1 -2 -3 -4 -5 -6 -7 -7 -7 -7 -6 -5 -4 -3 -2 -1
======  =================================================================

The wiped sample is the sample times ``cos - j sin``:
``Iw = I cos + Q sin`` and ``Qw = Q cos - I sin``. Raw samples give at most
112 in magnitude and decimated ones 448.

Code NCO
--------

The code phase is a chip index ``c0`` (below ``L``) and a 32-bit fraction
``f0``, together with the secondary index ``s0`` and the epoch count ``e0``.
The code rate ``C`` is in chips per raw sample times 2^32, and the step per
channel sample is ``Cs = C * m``.

For visit sample ``n`` we define the running fraction
``r_n = f0 + n * Cs`` (an unbounded integer) and the prompt's quarter-chip
offset ``q_n = floor(r_n / 2^30)``. Tap ``i`` (0 to 8) sits ``(i - 4)/4``
chip from the prompt, so its quarter index is ``t = q_n + i - 4``, its chip
offset is ``u = floor(t / 4)`` (from -1 to 33) and its quarter within the
chip is ``h = t mod 4``. The unwrapped chip ``a = c0 + u`` belongs to the
code period ``p = -1`` if ``a < 0``, ``p = +1`` if ``a >= L`` and ``p = 0``
otherwise, and reads primary chip ``a - p L``.

The replica of tap ``i`` is ``(-1)^(b xor z xor v)`` where ``b`` is that
primary chip, ``z`` is secondary chip ``(s0 + p) mod Ls`` and ``v`` is
``boc and h >= 2``. So the BOC(1,1) subcarrier is sine-phased and positive in
the first half chip. A code chip stored as 0 reads as +1.

The data arm uses the data code at the prompt (tap 4's ``u``, ``h`` and
``p``) with no secondary chip: ``(-1)^(d xor v)``.

Codes are stored 32 chips per 32-bit code memory word, chip ``j`` of a code
with base ``B`` at bit ``j mod 32`` of word ``B + floor(j/32)``. The
configured bases are word addresses relative to the owner's code partition
(client 0 owns words 0 to ``code_split - 1`` and client 1 the rest), and the
engine adds the partition base. A read that falls outside the owner's
partition returns zero, so a channel can never read the other client's codes.

Code windows
------------

The compute lanes never touch the code memory. During preparation the engine
reads a 40-chip window of the primary code and one of the data code, both
starting one chip before the visit's first prompt chip (chip ``c0 - 1``,
modulo ``L``), and the three secondary chips of periods ``s0 - 1``, ``s0`` and
``s0 + 1`` (modulo ``Ls``). Within a visit the prompt moves less than 32 chips
and the taps reach one chip either side, so tap ``i`` of sample ``n`` always
finds its chip at window position ``u + 1``. A window that crosses the end of
the code continues from chip 0, which takes at most four word reads per code.
Windows are read only for visits that compute.

Correlation and accumulators
----------------------------

The engine always computes the nine taps and the data arm. Each compute cycle
it sums ``replica * Iw`` and ``replica * Qw`` over the lanes of one epoch and
adds the sum to a 24-bit accumulator with saturation:
``acc = clamp(acc + sum, -2^23, 2^23 - 1)``. A clamp sets the epoch's
saturated flag, which stays set until the epoch is dumped. Only the taps
``4 - N .. 4 + N`` of the epoch's ``N`` are reported, and the others read as
zero in the dump.

Epochs and dumps
----------------

An epoch is the run of samples whose unwrapped prompt chip
``c0 + floor(r_n / 2^32)`` lies in one interval ``[kD, (k+1)D)``. Because
``D`` divides ``L``, every code period end is an epoch boundary. A boundary
lies before sample ``n`` (``n`` from 1 to ``M``, where ``M`` is the first sample
of the next visit) when ``floor((c0 + floor(r_n/2^32)) / D)`` is larger than
the same expression for ``n - 1``. Samples before the boundary close the old
epoch, and samples from ``n`` on open the new one. When ``n`` is ``M`` the whole
visit belongs to the old epoch, which is still closed and dumped by this
visit. So an epoch whose last sample is the last sample of a block is dumped
at once, without waiting for the next visit.

A closed epoch leaves the engine as a dump with the channel, client,
generation, the full 32-bit epoch count ``e0``, its ``N``, its flags, its
skipped count and the ten correlator pairs. The epoch count then becomes
``e0 + 1``, and the new epoch starts with cleared accumulators, flags and
skipped count and takes ``N`` from the visit's configuration.
A live change of ``N`` therefore takes effect at the first boundary of a visit
that starts after the write, and the dump says which ``N`` it holds.

At writeback the code phase becomes ``T = c0 + floor(r_M / 2^32)``,
``c = T mod L``, ``f = r_M mod 2^32``, and the secondary index advances by
one (modulo ``Ls``) when ``T >= L``.

Only compute visits dump, and at most once each, so the discriminator and the
record path never see more than one dump per visit. The engine asserts this
on its dump output.

Epoch flags
-----------

======================  =====================================================
flag                    set when
======================  =====================================================
invalid                 the epoch overlaps a span or a slew, or it is the
                        first epoch after an enable and the initial phase is
                        not on a boundary (``init_chip mod D = 0`` and
                        ``init_frac = 0``)
span                    the epoch overlaps a span
saturated               an accumulator clamped
======================  =====================================================

The skipped count (16 bits, saturating at 65,535) is the number of epochs
that ended without a dump since the channel's previous dump. A nonzero count
follows a span across a boundary or a forward slew across one (step 4 below),
so the dump that carries it always has the invalid flag set, and the span
flag too when a span dropped epochs. With the full epoch count it tells the
owner which epochs are missing: a dump of epoch 1,000 with a skipped count of
3 follows the dump of epoch 996.

Visit steps
-----------

Each visit names its channel, the last block ``b1`` it covers and whether it
may be short. The NCO state holds ``nb``, the first block the channel has not
yet consumed. The first block ``b0`` is ``b1`` at full rate and ``b1 - 3`` for a
decimated group. A short visit uses ``b0 = nb`` instead when ``nb`` lies in
``b1 - 2 .. b1``, and is an ordinary group otherwise. Block numbers wrap at
2^32, so every comparison of blocks below is a signed 32-bit difference. The
engine takes these steps in order.

1. *Init.* When the scheduler marks the visit as the first after an enable,
   the incoming NCO state is ignored and rebuilt from the configuration and
   control words: phase ``init_carr``, frequency ``carr_freq``, code phase
   ``init_chip`` and ``init_frac``, secondary index ``init_sec``, epoch count
   0, skipped count 0, ``nb = start_block``, ``N = taps_n`` and cleared
   accumulators. The invalid flag follows the table above. Both pending bits
   count as consumed, and the slew word is not applied.
2. *No-op check.* If ``b0 < nb`` the visit correlates nothing. A channel is
   visited before its start block this way, and a decimated channel whose
   start block falls inside a group waits for the next group.
3. *Span.* If ``b0 > nb`` the channel missed ``b0 - nb`` blocks and is
   advanced across them (below).
4. *Commands.* Except on the init visit, if the carrier pending bit read with
   the context is set, ``F`` is loaded from ``carr_freq``, and if the slew
   pending bit is set, the code phase moves by the signed slew word ``S``
   (2^-16 chip). This step runs after the span advance of step 3, on the
   state it left, and before the void check of step 5, so a void visit's span
   starts from the slewed state. It runs on no-op visits as well, because the
   visit's context read has already cleared the pending bits. The slew moves the code position as if
   the replica had run there, so it carries the secondary index and epoch
   count along. With the unwrapped position ``P = c0 * 2^32 + f0 + S * 2^16``
   and ``T = floor(P / 2^32)``:

   * ``c = T mod L``, ``f = P mod 2^32``
   * secondary index ``(s0 + floor(T / L)) mod Ls``
   * boundaries crossed ``X = floor(T / D) - floor(c0 / D)``, epoch count
     ``(e0 + X) mod 2^32``

   When ``X = 0`` the epoch in progress continues and is marked invalid.
   Otherwise it is dropped and a new epoch starts with cleared accumulators
   and saturated flag, ``N`` from the configuration and the invalid flag set.
   A forward slew (``X >= 1``) also drops the ``X - 1`` epochs it jumped over
   and adds ``X`` to the skipped count (saturating). A backward slew
   (``X <= -1``) leaves the skipped count as it was, because the replica will
   run through those epochs again. A slew leaves the span flag as it was.

   For example, with ``L = D = 64`` and ``Ls = 8``, a slew of +8.5 chips
   (``S = 0x00088000``) from chip 60, fraction 0, index 3 and epoch 100 gives
   ``T = 68``: chip 4, fraction 2^31, index 4, epoch 101 and one more skipped
   epoch. A slew of -8.5 chips from there gives ``T = -4``: chip 60, fraction
   0, index 3 and epoch 100, with the skipped count unchanged.
5. *Void check.* For a visit that is not a no-op, every block ``b`` from
   ``b0`` to ``b1`` must be readable: its ring slot holds tag ``b[11:4]``, is
   not void, and ``b`` lies 1 to 14 blocks behind the block being filled. The
   14 rather than 15 keeps one block of margin, because the ingest starts
   overwriting a slot as soon as it enters it and the compute reads the block
   some cycles after this check. The block being filled is taken as the
   ingest reported it one cycle before the check, which the same margin
   covers. Otherwise the visit computes nothing and
   advances the channel across ``b0`` to ``b1`` as a span.

   When ``b0`` lies more than 14 blocks behind the block being filled (and
   less than 2^31, in the unsigned 32-bit difference), the engine came too
   late and the ring has overwritten the block, or is about to. The
   preparation then reports ``b0`` to the client ports (``overrun_valid_o``
   and ``overrun_block_o`` of ``sx_corr``), which post a ring overrun event
   to both clients. Every visit of a late round finds its blocks overwritten,
   so ``b0`` is not reported when the last block reported lies 0 to 15 blocks
   after it (unsigned 32-bit difference). A late full-rate round therefore
   reports its block once, and a decimated group whose ``b0`` lies three
   blocks before a block already reported adds no report. After a reset no
   block counts as reported. A ``b0`` whose slot still holds it (tag
   ``b0[11:4]``) with the void flag set is not reported, because a gap or
   restart took that block and the ingest has posted its own event. Each
   report comes from one visit's preparation, so two reports are at least 10
   cycles apart.

   Block numbers wrap after 2^32 blocks, about 7.5 hours, so the same number
   can come round again in a later late episode. The preparation therefore
   forgets the last report once the block being filled is 2^31 or more blocks
   after it. While the fill is 2^31 to 2^32 - 1 blocks after the last
   report, none of the 16 blocks that the report covers lies 15 to 2^31 - 1
   blocks behind the fill, so forgetting it there changes no other decision.
   For example, after a report of block 1,000, a visit of block
   ``1,000 + 2^32`` (block 1,000 again) made while block ``1,015 + 2^32`` is
   filled is reported.

   The scheduler also hands over the block of every post that it lost to a
   full post queue (``lost_valid_i`` and ``lost_block_i``, see
   :doc:`scheduler`). The preparation holds it and reports it in the step 5
   of the next visit, no-op visits included, unless that visit reports a
   block of its own, in which case the one after it does. Such a report does
   not change the last block reported.
6. *Compute.* Otherwise the ``M`` samples are correlated as above.
7. *Writeback.* Unless the visit was a no-op, ``nb = b1 + 1``. The phase and
   frequency are advanced for a computed visit, and the state is written
   back.

Span advance
------------

A span of ``K`` blocks (taken modulo 2^24) holds ``M = 256 K / m`` channel
samples. The advance uses the state before the span:

* ``r = f0 + M * Cs``, ``T = c0 + floor(r / 2^32)``, ``f = r mod 2^32``
* ``c = T mod L``, secondary index ``(s0 + floor(T / L)) mod Ls``
* boundaries crossed ``X = floor(T / D) - floor(c0 / D)``
* phase ``(phi + M * S) mod 2^32`` and frequency ``F + K * R`` wrapped to 48 bits

A span advance dumps nothing. When ``X = 0`` the epoch in progress simply
continues with the invalid and span flags set. When ``X >= 1`` the epoch in
progress and the ``X - 1`` epochs that lay wholly inside the span are
dropped: the skipped count grows by ``X`` (saturating), the epoch count
becomes ``e0 + X``, and the new epoch starts with cleared accumulators and
saturated flag and takes ``N`` from the configuration. Either way the epoch
in progress after the span has the invalid and span flags set, even when the
span ended exactly on its boundary, so the next dump of the channel carries
the skipped count with both flags.

For example, a gap of three blocks that begins in epoch 40 of a channel and
ends in its epoch 41 gives ``X = 1``. The channel dumps nothing for epoch 40,
and its next dump is epoch 41 with the invalid and span flags and a skipped
count of 1.

A void visit is advanced the same way across its own blocks. The advance uses
multiplies and a modulo reducer in the preparation stage, so a span of any
length adds no engine cycles.

Short visit
-----------

A decimated channel moved from phase ``p`` to phase ``q`` finishes the group
it was in. Say that group ended with block ``b``, which leaves ``nb = b + 1``.
Its next visit is in the round of block ``b + d`` with ``d = (q - p) mod 4``,
and the scheduler marks that visit as short. The visit covers blocks
``b + 1 .. b + d``, that is ``k = d`` blocks, ``M = 64 k`` decimated samples
in ``8 k`` compute cycles. Every arithmetic rule above holds with this ``M``
and ``K = k``. From then on the channel's groups end on phase ``q`` again and
are four blocks long, so every sample enters the channel's epochs exactly
once across the move.

For example, a channel moved from phase 3 to phase 0 after its visit for
block 103 makes a short visit of block 104 alone in the round of block 104,
and its next visit covers blocks 105 to 108. If the round of block ``b + d``
is void, the next round of phase ``q`` finds ``nb <= b1 - 3`` and makes an
ordinary group that first spans the missing blocks.

Measurement tick
----------------

A visit may carry a tick at raw offset ``o`` from the first sample of ``b0``
(a multiple of four for a decimated visit). The engine latches the state of
channel sample ``n = o / m``. A decimated sample is centred 1.5 raw samples
after its first, so a decimated channel pulls its latched code and carrier
phases back by 3/8 of one step. We take the corrected, unwrapped code position
``Pn = c0 * 2^32 + r_n - d`` with ``d = floor(3 Cs / 8)`` for a decimated
channel and ``d = 0`` at full rate, and ``Tn = floor(Pn / 2^32)``. Here
``c0``, ``s0`` and ``e0`` are the state at the visit's first sample, after
steps 1 to 4.

==================  ===========================================================
field               latched value
==================  ===========================================================
code chip           ``Tn mod L``
code fraction       ``Pn mod 2^32``
secondary index     ``(s0 + floor(Tn / L)) mod Ls``
epoch count         ``e0 + floor(Tn / D) - floor(c0 / D)``, modulo 2^32
carrier phase       ``phi_n - floor(3 S / 8)`` (``S`` signed) when decimated,
                    ``phi_n`` at full rate, modulo 2^32
carrier frequency   ``F``
==================  ===========================================================

The secondary index and epoch count are those of the corrected position, so
a full-rate and a decimated channel on the same signal latch the same chip,
index and count at one sample index. The correction is less than one step,
so it moves them back by one at most. A correction that borrows across a
period start steps the secondary index back by one (modulo ``Ls``) and the
epoch count back by one, and one that crosses back over an epoch boundary
inside a period steps only the epoch count back. This holds as well when the
correction reaches back before the visit's first sample (``Tn = c0 - 1``).

For example, take ``L = 64``, ``D = 32``, ``Ls = 5`` and ``Cs = 2^27`` (1/32
chip per decimated sample) on a channel that started at chip 40 with index 2
and count 0. At the tick its decimated sample reaches chip 64.0 exactly, the
first sample of a new period and epoch. The corrected position is
``64 - 3/256`` chip, so the latch holds chip 63, fraction 4,244,635,648,
index 2 and count 0, those of the period and epoch before the boundary, and
not index 3 and count 1.

A visit that did not compute (no-op or void), or that began with a span
advance, latches with the invalid flag. The epoch flags do not affect the
latch, because a slew or the first epoch after an enable leaves the NCO state
exact. The tick offset of a short visit is counted from the first sample of
its ``b0``.

Visit pipeline
--------------

===========  ==================================================================
stage        work
===========  ==================================================================
prepare      init, no-op check, span advance, commands, code window reads,
             lane constants; overlaps the previous visit's compute
compute      32 cycles (8 ``k`` for a short visit), one ring word per cycle,
             eight lanes, ten correlators
swap         four cycles, the next visit's lane state is loaded
writeback    dumps, tick latch and the NCO state written back to the scheduler
===========  ==================================================================

The scheduler never issues a visit for a channel whose previous visit has not
written back, so the NCO state a visit reads is always the latest.

Span pipeline
~~~~~~~~~~~~~

The span advance (``sx_corr_span``) is pipelined so that no multiply shares a
cycle with anything else. At the slow corner a 16 x 16 multiply takes most of
a cycle, so every product with the low 16 bits of ``K`` is formed from the two
bytes of ``K``. The byte products are registered, and the next stage adds
them. The dividers take ``T`` straight from the last add and retire three
quotient bits a cycle. The secondary index is reduced as the quotient digits
of ``T / L`` come out, and its last digit lands a cycle after the divider's,
so the results are registered a cycle after the done flags.

=======  ============================================================
cycle    work
=======  ============================================================
0        start: operands and their copies registered, small
         reductions (``c0 mod D``, slew over ``L`` and ``D``) start
1        byte products of ``K`` with ``Cs``, ``S`` and ``R``
2        byte products added
3        partial sums of the code position, phase and frequency
4        code position, phase and frequency; the dividers load ``T``
5 to 13  eight divider steps, then the done flags
14       results registered
15       done, the preparation takes the results
=======  ============================================================

Without a span only the small reductions run, and the results are ready 7
cycles after the start. The span takes its 15 cycles whatever ``K`` is, so a
decimated group after a gap costs no more than one block.

The small reductions divide the slew's whole chips ``w`` by ``L`` and ``D``.
A negative ``w`` is divided as ``-w - 1``, so ``floor(w / L)`` is the ones'
complement of the quotient and ``w mod L`` is ``L - 1`` minus the remainder,
with no add in front of the dividers. The quotient digits of the slew over
``L`` are reduced modulo ``Ls`` as they come out, like those of ``T / L``.

The preparation applies the slew in the two command cycles every visit has, so
a slew adds no cycles. The first adds the slew's remainders modulo ``L`` and
``D`` to the chip and its place in the epoch, its periods modulo ``Ls`` to the
secondary index and ``floor(w / D)`` to the epoch and skipped counts, and
compares the place in the epoch with ``D`` and ``D - 1``. The second adds the
fraction carry, picks the result for a wrap modulo ``L`` or ``D`` (one more
period or boundary), and clears the epoch when the slew crossed a boundary.
The choice between the two wraps modulo ``D`` comes straight from registers,
because it fans out to the accumulator clear.

In the worst case a visit with a span reaches the preparation's output
register 21 cycles after it was accepted (24 for a void visit), and its code
windows take at most 18 cycles more. The window reads of one visit overlap
the arithmetic of the next, so the preparation needs about 22 cycles per
visit, against the 34 cycles of full visits back to back. These counts are
held by assertions (``SpanDoneBound`` in ``sx_corr_span``, ``PrepInBound``
and ``WindowsInBound`` in ``sx_corr_prep``). The ``corr_prep`` bench takes a
prepared visit every 34 cycles, half of them decimated groups after a span,
and checks that the compute side never waits.
