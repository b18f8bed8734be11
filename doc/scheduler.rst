Scheduler and channel contexts
==============================

The scheduler (``sx_sched``) holds the 128 channel contexts, decides which
channel the engine visits next, and is the only way into a context. Each
completed block starts a round, rounds run in block order, and a round visits
every enabled full-rate channel and every enabled decimated channel whose
phase equals the block number modulo four, in channel order.

Contexts
--------

Contexts are split by writer, so no two agents read-modify-write one word.

==================  =======================  =================================
store               written by               holds
==================  =======================  =================================
configuration       command port             the channel page's structural and
                                             live registers (``cfg_t``)
control             command port             commanded words (``ctl_t``)
NCO state           engine writeback only    ``nco_t``: phases, frequency,
                                             counts, accumulators, flags
masks (flops)       scheduler                enabled, owner, decimated, phase,
                                             closed loop, draining, in engine,
                                             first visit, pending bits
generation (flops)  scheduler                four bits per channel
phase counts        scheduler                enabled decimated channels per
(flops)                                      client and phase, held charge
==================  =======================  =================================

The configuration and control stores are eight 64-bit words per channel, each
word in its own 128 x 64 one-read one-write register file placed side by
side, so a visit reads the whole context in one cycle. Every register lies in
one word:

====  ==========================================
word  registers
====  ==========================================
0     MODE, PRIM, SEC
1     DATA, DUMP, INIT_CODE
2     INIT_FRAC, INIT_CARR
3     START, LOOP
4     TRACK, LOOP_BW
5     FREQ_LO, RATE
6     FREQ_HI, SLEW
7     CODE_RATE
====  ==========================================

Only the defined fields are stored, and reserved bits read as zero. LOOP and
LOOP_BW are live and drive the tracking settings that travel with every dump.
The closed-loop bit LOOP[0] is also kept in a flop mask, so the executor can
check the loop mode without a read.

Each channel has a carrier pending bit and a slew pending bit in flops. A
write to FREQ_HI sets the carrier bit and a write to SLEW the slew bit, in the
cycle in which the word is written. A visit's context read clears both bits of
its channel and hands their old values to the engine, which loads the
frequency or applies the slew only when its bit was set (see :doc:`engine`).
A set in the cycle of the clear wins, and an accepted enable sets both bits.
So a command is applied exactly once however many writes fall between two
visits: sixteen slews between two visits of a decimated channel act once,
with the last slew word, and a FREQ_HI write after a slew does not repeat the
slew. FREQ_LO, RATE and CODE_RATE set no bit. The rates are live words that
every visit reads.

Rounds and visits
-----------------

The round of block ``b`` walks the mask ``enabled and (full rate or phase ==
b mod 4)`` with a priority encoder and issues one visit per set bit. A visit
carries the channel, client, generation, block ``b``, the first-visit and
short flags, the two pending bits, an optional tick (see below), and the
channel's configuration, control words and NCO state, read when the visit is
issued. The engine takes a visit every 34 cycles when visits run back to back.

Lost posts
~~~~~~~~~~

Within the specification's load the post queue never fills, because a round
of at most 95 visits ends well inside the 3,584 cycles of a block. A front end
run faster than specified can fill it, and the ingest cannot be stalled, so a
post that finds the queue full is lost. A lost span post changes nothing,
because a span starts no round. A lost block post means that the round of
that block never starts, while the ingest, its sample counter, the ring and
the tick logic, which takes the posts directly, go on as before.

The next round then finds every full-rate member one block short of its
round block, and a decimated member of the lost block's phase four blocks
short. The engine advances those channels across the missing blocks as a
span, exactly as across a gap (see :doc:`engine`). An epoch that ends
inside them is dropped and counted in the skipped count, the channel's next
dump carries the invalid and span flags, and the epoch count and the code
and carrier phases come out where ordinary visits would have left them.
Decimated channels of the other three phases lose nothing, because their
groups still read the block from the ring. A channel that skips the block
of a tick latches the tick at its next visit at offset 0, marked invalid.
No dump is built from the wrong samples, no record carries a wrong sample
index, no epoch is shortened and nothing waits for the lost round. Without
a report the loss would be silent, though, because no block is overwritten
and the ingest saw no gap.

We therefore report every lost block post as a ring overrun. The round
registers the post's block (``lost_valid_o`` and ``lost_block_o``), and the
engine sends it out as a ring overrun event to both clients (kind 4, see
:doc:`interface`) in the slot of its next visit, or of the visit after that
when the next one reports an overwritten block. Lost blocks come at least
1,024 cycles apart, since the ingest takes at most one sample every four
cycles, and a full queue keeps the engine busy, so one report never waits
for another. A report waits as long as no visit comes, which happens only
when every channel has been disabled.

A channel's visit is not issued while its previous visit is still in the
engine (between issue and writeback). This only stalls when one channel is
enabled alone or the engine catches up on queued rounds. The round then waits
for that channel and never skips ahead, so visits keep channel order. Posted
blocks queue in a four-entry FIFO, and a span post starts no round.

A visit counts as issued when its context is read. From then until its
writeback the channel is in the engine. The members of a round are fixed when
the round starts, and a round starts only after the previous one has issued
all its visits. A channel enabled during a round waits for the next round,
and a channel disabled during a round is skipped unless its visit has already
been issued.

The selection is pipelined. A priority encoder over groups of eight channels
feeds a second one over the sixteen groups, and the chosen channel is checked
against the pending and in-engine masks before its context is read. We read
the next visit's context as soon as the engine takes the previous visit, and
it is offered four cycles later. The first visit of a round is offered seven
cycles after its post when the engine is waiting. The NCO state goes to the engine straight from
its RAM, which is read only for visits and holds its output until the next
visit read.

Enable, disable and drain
-------------------------

Enable and disable commands come from the host (and later from the search
engine's hand-over). An enable of channel ``c`` is checked in this order and
the first failing rule gives the status:

1. partition not locked: not locked;
2. channel enabled or draining, or the owner's phases being rebalanced
   (from the disable that starts it until the held charge is released): busy;
3. configuration outside the limits of :doc:`engine` (checked on the stored
   configuration): refused;
4. owner's cost plus the channel's cost above the owner's quota: over quota;
5. total cost plus the channel's cost above 376: over total.

A full-rate channel costs 4 quarter units and a decimated one 1. An accepted
enable charges the cost, increments the generation, sets the first-visit flag
and both pending bits and, for a decimated channel, puts it in the least loaded of its client's
four phases (the lowest phase number on a tie). A refusal changes nothing.

A disable clears the enable bit at once, so no new visit is issued, and
returns accepted (or busy when the channel is not enabled). The channel stays
draining until its visit in the engine has written back. A visit issued
before the disable still goes to the engine with the old generation. The cost
of a full-rate channel is released when the disable is accepted. The quarter
unit of a decimated channel stays charged until the owner's phases have been
rebalanced, as described below.

The limit check reads the stored configuration once and then tests that
``D`` divides ``L`` with a restoring divider, one quotient bit per cycle, so an
enable takes about 20 cycles. The busy and draining states are sampled in
the cycle the command executes. An enable that meets the writeback of its
channel's last visit can therefore see the channel either way.

The STATE register shows the decimation phase of a decimated channel and zero
for a full-rate one.

Phase rebalancing
-----------------

Enables keep each client's four phase counts within one of each other, but a
disable can leave them two apart. Left alone, a client could empty three
phases by disables and spend the freed units on full-rate channels, and the
rounds of the fourth phase would then exceed the engine's block time. For
example, a client with 11 decimated channels in every phase that disables the
33 of phases 0 to 2 and enables 8 full-rate channels would give phase 3
rounds 7 visits more than admission allowed for (102 instead of 95 at 94
units).

So every accepted disable of a decimated channel starts a rebalance of its
owner, and each client has its own rebalancer (``sx_sched_balance``) that
works only on that client's counts and channels. The disable takes the
channel out of its phase count at once and adds its quarter unit to the
client's held charge. The rebalancer then runs these steps:

1. *Plan.* Find the fullest and the emptiest phase of the client (the lowest
   phase number on a tie). If they differ by less than two, release the held
   charge and stop.
2. *Pick.* Priority encoders over groups of eight channels find, in each
   group, the lowest enabled decimated channel of the client in the fullest
   phase.
3. *Select.* A second encoder picks the lowest group.
4. *Switch.* Wait for the next round whose block lies in the chosen channel's
   old phase. When that round starts, with the channel among its members, the
   channel's phase becomes the emptiest phase and the two counts change. So a
   count changes when the membership of later rounds really changes.
5. *Short visit.* The channel's next visit in its new phase is marked short.
   When it has written back, we go back to step 1.

Plan, Pick and Select take one cycle each, and Plan reads the count compare
that was registered in the cycle before it. The held charge is released only
in a Plan step that finds the phases within one, which comes after the last
short visit has completed. While the rebalance runs, every enable of the
client returns busy. A decimated disable of the client waits in the executor
during the four planning cycles and goes ahead during the waits of steps 4
and 5, because it only removes a channel and adds to the held charge. If it
removes the channel being moved before its short visit has been issued, the
rebalancer drops the move and plans again. Full-rate disables never wait. The
other client's commands go ahead.

Because the held units still count against the owner's quota and the 376
total, no enable can spend them while the phases are apart, and a move only
adds to a phase below the fullest. With the phases within one and at most 376
quarter units charged, each client adds at most ``ceil(D/4)`` decimated visits
to a round, where ``D`` is its number of decimated channels, so a round never
has more than 95 visits. An assertion counts the visits of every round against
95.

Moves and the engine
--------------------

The engine visits a decimated channel in whole groups ``b1-3 .. b1`` that end
on its phase, except for the short visit. A channel moved from phase ``p`` to
phase ``q`` is last visited in phase ``p`` for the block ``b`` of the round in
which its phase changed, which leaves ``nb = b + 1``. The rounds of blocks
``b + 1 .. b + d - 1``, with ``d = (q - p) mod 4``, are of neither phase. The
round of block ``b + d`` is the first of phase ``q``, and its visit of the
channel is short and covers blocks ``b + 1 .. b + d``. So no sample is skipped
or correlated twice, and the channel's epochs stay valid across the move.

For example, a channel moved from phase 3 to phase 0 changes phase when the
round of block 103 starts. Its visit for block 103 covers blocks 100 to 103,
its short visit in the round of block 104 covers block 104 alone, and its
visit for block 108 covers blocks 105 to 108.

The STATE register shows the phase in force for round membership, so after a
move it shows the new phase from the round start at which it changed. For a
channel still waiting for its start block, the short visit is a no-op and the
move only changes which group its first visit is, as at enable.

Command port
------------

Host, loop and search commands enter one port. It serves the sources round
robin, one command per cycle at most, and commands to one channel complete in
arrival order. Each command gets one response with a status and, for reads,
the data. Writes to structural registers of an enabled or draining channel
are refused with busy. LOOP and LOOP_BW are live configuration words, and a
write to either with a reserved bit set is refused.

A write that completes before a visit's context is read is seen by that
visit, and a later one by the next visit. So a channel reconfigured while its
block is in the engine keeps the old values for that block, and its next
visit uses the new ones.

Each source has a one-command holding register, and one executor runs the
commands one at a time. A command never overtakes an older command to the
same channel from another source, and commands that arrive in the same cycle
are taken host first, then loop, then search. Visit context reads have
priority on the stores' read port, which delays a command by at most one
cycle per visit.

The stores have no write mask, so a register write is a read-modify-write of
its 64-bit word. The executor reads the channel's context in a cycle in which
no visit reads, merges the register's fields into the word in the next cycle,
and writes the word in the cycle after that. When a visit reads the same
channel in that cycle, the write waits one cycle, because a register file
read and write of one address in one cycle is undefined. A visit read that
falls between the executor's read and write sees the old word and the old
pending bits. The write completes first, so back-to-back writes to two
registers of one word both take effect. A register write therefore occupies
the executor for four cycles or more, a disable for two, a register read for
three and an enable for about 20.

These checks come before the rules of any command, in this order:

1. a command whose client does not own the channel is refused;
2. a loop command with a stale generation, or a search control write with a
   stale generation, is dropped with stale (search configuration writes and
   enables carry no generation).

A register command that names a word of the other store (a control word in a
configuration write, for example), a word without storage or an unknown
operation is refused. The ports never send these, but the scheduler does not
rely on it.

Control words
~~~~~~~~~~~~~

The control words (FREQ_LO, FREQ_HI, RATE, CODE_RATE and SLEW) have one owner
at a time. The loop owns them while the channel is enabled and LOOP[0] is set,
and the host and the search own them otherwise. A control write from a source
that does not own the words is dropped with stale. It changes no word and sets
no pending bit. The executor decides this when the write executes, from the
channel's enable bit and the LOOP[0] mask, after the owner, generation, word
and reserved-bit checks:

=========  =======  ==========  =====================
channel    LOOP[0]  loop write  host or search write
=========  =======  ==========  =====================
enabled    1        taken       stale
enabled    0        stale       taken
draining   0 or 1   stale       taken
disabled   0 or 1   stale       taken
=========  =======  ==========  =====================

The host and the search may therefore prepare the control words of a disabled
closed-loop channel, RATE included, and the enable hands them to the loop. A
loop update that was queued before the host switched the channel to open loop
is dropped, and a host write cannot disturb a running closed loop.

The loop's writes to a disabled or draining channel are dropped as well. The
generation changes only at an enable, so a loop update queued before a disable
still carries the current generation and would otherwise land in the words
that the next enable loads for a new satellite. For example, channel 12 is
disabled while its last interval is still in the discriminator. Its three loop
writes reach the executor after the disable and are answered stale, a search
hand-over then writes the new satellite's words, and the first visit after the
enable loads exactly those.

Only the executor changes the enable bit and LOOP[0], and it runs one command
at a time, so the outcome of a control write depends only on the order in
which the commands execute. A draining channel counts as disabled here, so the
writeback that ends the drain does not change an outcome.

Measurement ticks
-----------------

Each client has its own tick sequence. Tick ``k`` (counted from 0 at every
rising TICK_CTRL enable) falls on sample index ``T_k = start + k * period``,
where the start and the period are multiples of four and come from the
client's tick registers (see :doc:`interface`). The tick logic sits in
``sx_sched_tick``. It issues one tick at a time per client, marks the visits
that must latch it, collects the engine's latches in the tick store, and
hands each finished tick to the port as a batch.

Issue and skip
~~~~~~~~~~~~~~

A tick is issued as late as is safe, when its block ``T_k >> 8`` is the
next block the ingest will post. No round of that block has started then, so
no visit of the client has passed ``T_k``, and every channel enabled up to
that moment is in the mask. For example, with ``T_k = 1,024,100`` the tick
block is 4,000, and the tick is issued two cycles after block 3,999 is
posted, about 3,584 core cycles before block 4,000 is posted and its round
begins. The post is registered before the next block is formed from it, and
issue and skip decisions wait out the cycle in which that block is not yet
known. Until then a tick that lies ahead only waits. If a span post jumps
over the tick block while the tick waits, the tick is still issued, and its
channels latch as late (see below).

When a tick comes up with its block posted already (a start in the past,
or the previous batch still being written when the tick block went by), it is
skipped: ``k`` advances by one and ``T`` by one period, one step per
cycle, until a tick lies ahead. We keep ``T + period`` in a register beside
``T``, so each step is a single 40-bit add. The start is expected within
2^31 blocks (about 3.7 hours) of the time base, because blocks are compared
modulo 2^32. The next tick is never issued before the port has returned
``tick_batch_done_i`` for the previous batch of that client.

Wait mask
~~~~~~~~~

At issue the client's enabled channels are copied into its wait mask (128
flops per client). A channel enabled later, by the host or by a search
hand-over, is not in the mask and gets no tick visit. A disable clears the
channel's mask bit at once, whether or not it has latched, so it gets no
record and never holds up the batch.

Tick visits
~~~~~~~~~~~

A visit carries the tick when its channel is in the mask, has not carried
this tick yet, and its round block ``b`` is at or after the tick block.
Because rounds run in block order and the channel was enabled before the
issue, this is the first visit of the channel that reaches ``T_k``. Its
offset is counted from the first raw sample that the engine processes:

=======================  ==================================================
visit                    first block ``f``
=======================  ==================================================
full rate                ``b``
decimated group          ``b - 3``
short visit of a move    the channel's next block, when that lies one to
                         three blocks into the group (the engine's rule)
=======================  ==================================================

When ``T_k`` lies in blocks ``f .. b``, the visit gets ``tick = 1`` and
``tick_offset = T_k - 256 f``, at most 255 for a full-rate visit and at most
1,020 for a group. When the channel's samples passed ``T_k`` before ``f``
(the tick fell in a span the channel skipped, or the channel's start block
lies after the tick), the visit carries the tick at offset 0 and the
latch is stored with its invalid flag set. The engine also sets the flag for
a span visit, a no-op visit and a void visit. So every channel of the mask
latches exactly once, at the latest at its first visit past the tick.

The next block of a channel is only known once its NCO state has been read.
So a tick candidate registers the next block with its context and spends two
extra cycles before the visit output, one for the two subtractions against
the round block and the tick block, and one to form the offset. Other visits
go out as before. The delay falls once per masked channel and tick, well
inside the 34 cycles of the engine's previous visit, and it keeps the visit
issue path as it was.

Latch and store
~~~~~~~~~~~~~~~

The engine returns ``tick_valid_i`` with ``tick_latch_t`` two cycles after
the writeback of a tick visit. The scheduler registers the latch as it
arrives, and in the next cycle it writes the channel's ``tick_entry_t`` into
the tick store and sets its latched bit. The register is there for timing,
because the latch's channel number selects from the wait mask, the flags and
the generations before the store write. The entry takes the generation from
the scheduler and ORs the scheduler's late flag into the engine's invalid
flag. A latch of a channel that has left the mask by then, or one from a
tick that was abandoned, is dropped. The store is 128 entries of 175 bits
in ``sx_ram_1r1w``, which maps to three 128 x 64 register files side by
side. Its read port belongs to the port, and data comes one cycle after
``tick_rd_en_i``. A store write only goes to a masked channel that has not
latched, and the port reads only channels of a finished batch, so a read and
a write never meet on one entry.

Batch
~~~~~

The all-latched test is a registered reduction of mask and latched bits. Once
every channel of the mask has latched and the tick block has been posted,
``tick_batch_valid_o[c]`` rises with ``tick_batch_o[c]`` (``T_k`` and ``k``)
and ``tick_batch_mask_o[c]`` (absolute channel numbers). All three hold until
``tick_batch_done_i[c]``. An empty mask still gives a batch. It waits for the
post of the tick block like any other, so a client without channels sees its
batches at tick time.

======================  ===  ============================================
signal                  dir  meaning
======================  ===  ============================================
``tick_cfg_i[c]``       in   enable, start and period of client ``c``
``tick_valid_i``        in   engine latch strobe, with ``tick_i``
``tick_batch_valid_o``  out  batch of client ``c`` finished, held to done
``tick_batch_o``        out  ``T_k`` and ``k``
``tick_batch_mask_o``   out  channels with a record, absolute numbers
``tick_batch_done_i``   in   one-cycle pulse after the last record
``tick_rd_en_i``        in   store read of ``tick_rd_chan_i``
``tick_rd_data_o``      out  ``tick_entry_t``, one cycle after the read
======================  ===  ============================================

Clearing the enable stops the sequence. A tick still waiting for latches is
abandoned, and a batch already raised stays until done. A rising enable
starts again at ``k = 0``, after the done of a batch that is still held.

Example
~~~~~~~

Client 0 sets the start to 2,560,020 (block 10,000, sample 20) and the
period to 40,920, and enables the tick when the last posted block is 10,050.
Tick 0 is skipped, because block 10,000 has been posted, and tick 1 at
2,600,940 (block 10,159, sample 236) is issued in the next cycle. The client
has channel 3 at full rate, channel 5 decimated in phase 3 and channel 6
decimated in phase 1.

=======  ============  =============  ====================================
channel  tick visit    first sample   offset
=======  ============  =============  ====================================
3        round 10,159  2,600,704      236
5        round 10,159  2,599,936      1,004 (group 10,156 to 10,159)
6        round 10,161  2,600,448      492 (group 10,158 to 10,161)
=======  ============  =============  ====================================

A channel just moved from phase 2 to phase 3 would end its last group at
block 10,158, and its short visit in round 10,159 would cover block 10,159
alone, with offset 236. A channel enabled after the issue, such as a
hand-over in round 10,100, is not in the mask. A channel disabled in round
10,120 leaves the mask. The batch rises once channel 6 has latched after
round 10,161, carrying 2,600,940 and ``k = 1``.

Reset
-----

The core reset clears every mask, count, lane and queue, and every tick
sequence goes back to idle. The scheduler then
writes zero to every channel's context, one channel per cycle, which takes
128 cycles. Commands are accepted into their holding registers from the
second cycle after reset and executed once the contexts are clear. So every
channel register reads zero and both pending bits are clear until written.
The NCO state is not cleared, because the first visit after an enable
rebuilds it.
