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

=================  =======================  ==================================
store              written by               holds
=================  =======================  ==================================
configuration      command port             the channel page's structural and
                                            live registers (``cfg_t``)
control            command port             commanded words and command
                                            numbers (``ctl_t``)
NCO state          engine writeback only    ``nco_t``: phases, frequency,
                                            counts, accumulators, flags
masks (flops)      scheduler                enabled, owner, decimated, phase,
                                            draining, in engine, first visit
generation (flops) scheduler                four bits per channel
phase counts       scheduler                enabled decimated channels per
(flops)                                     client and phase, held charge
=================  =======================  ==================================

A write to FREQ_HI increments the channel's carrier command number and a
write to SLEW its slew command number, both modulo 16. The engine applies
each once, when the number differs from the one it applied last (see
:doc:`engine`). No other write changes a command number.

Rounds and visits
-----------------

The round of block ``b`` walks the mask ``enabled and (full rate or phase ==
b mod 4)`` with a priority encoder and issues one visit per set bit. A visit
carries the channel, client, generation, block ``b``, the first-visit flag,
an optional tick, and the channel's configuration, control words and NCO
state, read when the visit is issued. The engine takes a visit every 36
cycles.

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
2. channel enabled or draining, or the owner's phases being rebalanced: busy;
3. configuration outside the limits of :doc:`engine` (checked on the stored
   configuration): refused;
4. owner's cost plus the channel's cost above the owner's quota: over quota;
5. total cost plus the channel's cost above 376: over total.

A full-rate channel costs 4 quarter units and a decimated one 1. An accepted
enable charges the cost, increments the generation, sets the first-visit flag
and, for a decimated channel, puts it in the least loaded of its client's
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
for a full-rate one. After a move it shows the new phase.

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
works only on that client's counts and channels. It runs these steps, one per
cycle:

1. *Plan.* Find the fullest and the emptiest phase of the client (the lowest
   phase number on a tie). If they differ by less than two, release the held
   charge and stop.
2. *Pick.* Priority encoders over groups of eight channels find, in each
   group, the lowest enabled decimated channel of the client in the fullest
   phase.
3. *Select.* A second encoder picks the lowest group.
4. *Move.* The chosen channel's phase becomes the emptiest phase, the two
   counts are updated, and we go back to step 1.

While a client's rebalance runs, its enables return busy and its disables
wait in the executor. Every disable therefore starts from phases within one
and needs at most one move. The Plan step runs in the cycle in which the
disable's response is valid. A disable that needs no move releases its unit
in that cycle. With a move, the rebalance also takes the four cycles after
it, and an enable of the same client that starts executing in any of these
five cycles returns busy. The other client's commands go ahead. Because held
units still count against the owner's quota and the 376 total, no enable can
spend them while the phases are apart.

With the phases within one and at most 376 quarter units charged, each client
adds at most ``ceil(D/4)`` decimated visits to a round, where ``D`` is its
number of decimated channels, so a round never has more than 95 visits. An
assertion counts the visits of every round against 95.

Moves and the engine
--------------------

A move takes effect in the phase mask at once. A round that had already
started keeps the channel as a member, so the channel finishes the group it
was in. From then on it is visited only in rounds of its new phase.

The engine visits a decimated channel only in whole groups ``b1-3 .. b1``
that end on its phase, so no visit can cover the blocks between the last
group of the old phase and the first group of the new one. A move from phase
``p`` to phase ``q`` therefore costs the channel ``d = (q - p) mod 4`` blocks
(1 to 3). Say the last old-phase visit was for block ``b``, which leaves
``nb = b + 1``. The new phase's round of block ``b + d`` (if it starts after
the move) covers ``b + d - 3 .. b + d``, which begins before ``nb``, so that
visit is a no-op. The round of block ``b + d + 4`` covers ``b + d + 1 ..
b + d + 4``, so the engine first advances the channel across the ``d``
blocks ``b + 1 .. b + d`` as a span. The epoch in progress is dumped with the
invalid and span flags, and the epoch after the span is invalid unless the
span ended on its boundary. No sample is correlated twice and no epoch is
shortened without a flag, but the samples of those ``d`` blocks enter no
epoch. Apart from an ingest gap, a move is the only case in which samples of
an enabled channel enter no epoch. For a channel still waiting for its start
block, the move only changes which group its first visit is, as at enable.

An exact hand-over would need a visit of ``d`` blocks, ``nb .. nb + d - 1``,
which the engine does not have, because a decimated visit always covers four.

For example, a channel moved from phase 3 to phase 0 after its visit for
block 103 skips block 104. The round of block 104 (if it starts after the
move) is a no-op for it, and its visit for block 108 first spans block 104 and
then correlates blocks 105 to 108.

Command port
------------

Host, loop and search commands enter one port. It serves the sources round
robin, one command per cycle at most, and commands to one channel complete in
arrival order. Each command gets one response with a status and, for reads,
the data. A loop or search command whose generation differs from the channel's
current generation is dropped with status stale. Writes to structural
registers of an enabled or draining channel are refused with busy.

A write that completes before a visit's context is read is seen by that
visit, and a later one by the next visit. So a channel reconfigured while its
block is in the engine keeps the old values for that block, and its next
visit uses the new ones.

Each source has a one-command holding register, and one executor runs the
commands one at a time. A register write or a disable occupies the executor
for two cycles, a register read for three and an enable for about 20. A
disable that meets its client's rebalance waits for it, at most five cycles. A command never
overtakes an older command to the same channel from another source, and
commands that arrive in the same cycle are taken host first, then loop, then
search. Visit context reads have priority on the configuration and control
stores, which delays a command by at most one cycle per visit.

Two checks come before the rules of any command, in this order:

1. a command whose client does not own the channel is refused;
2. a loop or search command with a stale generation is dropped with stale.

A register command that names a word of the other store (a control word in a
configuration write, for example), a word without storage or an unknown
operation is refused. The ports never send these, but the scheduler does not
rely on it.

Reset
-----

The core reset clears every mask, count, lane and queue. The scheduler then
writes zero to every channel page, one channel per cycle, which takes 128
cycles. Commands are accepted into their holding registers from the second
cycle after reset and executed once the pages are clear. So every page
register reads zero and both command numbers are zero until written. The NCO
state is not cleared, because the first visit after an enable rebuilds it.
