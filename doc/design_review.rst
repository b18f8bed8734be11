Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults they could show. A second reading of the plan later added the cases
R1 to R5, and a review of the later changes added 15 to 23. The changes for
release 1.0 were reviewed the same way, together with four changes made
during design (the tick issued when its block is next to be posted, tick
records entering only an empty record FIFO, the delay-line fill in the search
job cost, and two coherent-sum entries per channel), and that review added 24
to 31. A review of the record path at two records per visit added 32 to 36.
A review of the ring overrun event and its event queue, the scheduler's
registered tick latch, the search queue's registered head price and the load
on the post queue added 37 and 38. The table keeps each fault, the fix now in
the design and the test that covers it. A run marked *not yet run* has not been made.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - failing case
     - severity
     - fix
     - covering test
   * - 1
     - A client with 11 decimated channels in each phase disables the 33 in
       phases 0 to 2 and spends the freed units on 8 full-rate channels.
       Phase-3 rounds reach 101 to 106 visits and the other client's dumps
       land after 7,200 cycles.
     - serious
     - Per-client phase counts in flops, rebalancing moves planned one at a
       time, freed quarter units stay charged (enable returns busy) until the
       client's phases are within one, so a round never exceeds 95 visits.
       A moved channel makes one short visit of the blocks between its old
       and new groups (see 22).
     - ``sched_unit`` (the churn case, round size asserted at 95) and
       ``churn`` (latency checked on every dump of both clients).
   * - 2
     - N = 4 with the peak at +0.75 chip sends the discriminator to case 1,
       which outputs 0. N = 2 at +0.6 chip gives the wrong sign.
     - serious
     - The epsilon test reads the tap one chip inside the near edge, and cases
       1 and 10 use those taps, normalized and signed by the peak's side.
     - ``disc_sweep`` (0.002 chip of the double-precision method over
       ±N/4, bit-exact fields) and ``disc_sign`` (sign over ±(N+1)/4, a known
       issue because the clamp gives 0 within about 0.08 chip of a tap).
       ``trk_pullin`` in closed loop.
   * - 3
     - An open-loop channel with a rate stays at its commanded frequency,
       because every visit reloads it, and a pending slew is applied at every
       visit.
     - serious
     - The running frequency lives in the engine's NCO state. The carrier
       frequency and the slew each carry a command number and act once.
     - ``corr_unit`` (rate ramp, slew once), ``rate_ramp_slew`` and
       ``mode_slew_once``.
   * - 4
     - A disabled channel is re-enabled for a new satellite and then receives
       the loop's late frequency write for the old one.
     - serious
     - Generation count per channel, bumped at each enable and carried by
       dumps and commands; stale commands are dropped.
     - ``sched_unit`` (stale command dropped) and ``trk_reenable``
       (closed-loop cycling, the new generation's dumps against the model).
   * - 5
     - A decimated channel latches its tick 0.0375 chip away from a full-rate
       channel on the same satellite.
     - serious
     - A decimated channel subtracts 3/8 of its per-sample code and carrier
       steps when it latches.
     - ``corr_unit`` (tick latch of a decimated visit) and ``sys_tick_decim``
       (one satellite on a full-rate and a decimated channel, tick code
       phases within 0.002 chip). The decimated channel starts 1.5 raw
       samples later, where its loop settles. A pair with literally equal
       settings differs by exactly the correction, which the test also
       checks.
   * - 6
     - With 32-chip epochs, the 18th channel of an aligned burst receives its
       next dump before its slot is read.
     - serious
     - Two-stage discriminator: intake at visit pace, update per finished
       interval.
     - ``trk_burst`` (95 visits per round, 32-chip dumps, every dump
       against the model and every interval accounted for).
   * - 7
     - A flooder that resubmits after each dispatch resets its debt and keeps
       the victim from its turn.
     - serious
     - An emptied queue keeps debt and drops only credit; each idle job
       boundary pays off one quantum, and the quantum covers a maximal job.
     - ``search_unit`` (200 jobs at weights 1:1 and 3:1 with a stand-in
       datapath, the idle client's start delay) and ``sys_search_fairness``
       (one job of each client at the top level).
   * - 8
     - At full load one advance-only round per void block leaves dumps late,
       and a gap over 148 blocks overwrites valid blocks.
     - serious
     - A gap is one span. Each channel's next visit advances across it in the
       preparation stage and dumps one invalid epoch with the skipped count.
     - ``corr_unit`` (spans), ``overflow_short`` and ``overflow_long``.
   * - 9
     - Client B's reuse job searches the snapshot that client A captured in
       between.
     - serious
     - The snapshot is tagged with client and capture number, and a reuse
       with another tag captures anew.
     - ``search_unit`` (tags of interleaved capture and reuse jobs of both
       clients, with a stand-in datapath). No top-level test interleaves
       them.
   * - 10
     - A channel enabled after a tick gets a record with its old satellite's
       latch, or a disabled channel stalls the tick.
     - serious
     - Wait mask frozen at tick issue, records exactly for the mask, disable
       removes the channel, span visits latch as invalid.
     - ``sched_unit`` (enables, disables and hand-overs around ticks of
       both clients: mask, one tick visit per channel with its offset,
       store entries with the invalid flag), ``sys_tick_churn`` (disables
       and enables around a tick's issue and latch, a re-enable and a search
       hand-over), ``sys_tick_span`` (a gap across a tick) and the tick
       invariant in every top-level test.
   * - 11
     - A core reset in mid-burst leaves the interconnect waiting for the rest
       of the burst.
     - serious
     - No change. The core reset is the ARESETn of all three bus interfaces,
       and :doc:`interface` states the integration rule.
     - ``reset_core``.
   * - 12
     - A Galileo E1 pilot cannot have 1 ms coherent time when dumps come only
       at code period ends.
     - serious
     - A run-time dump length that divides the primary length.
     - ``e1_l1c_1ms``.
   * - 13
     - N changed from 2 to 4 mid-epoch moves the tap offsets inside one
       accumulation, unflagged.
     - minor
     - The engine computes all nine taps. A new N takes effect at the next
       dump boundary and the dump carries it, so the discriminator can drop
       the interval that contains the change.
     - ``corr_unit`` (N change) and ``mode_n_change``.
   * - 14
     - Quotas adding up to more than 94 units let one client's enables turn
       the other's into over total.
     - minor
     - The lock write gets SLVERR unless the quotas add up to 376 quarter
       units or less.
     - ``port_unit`` (lock refusal).
   * - R1
     - After lock, client 1 points its ring at client 0's ring. The shared
       manager overwrites client 0's records and gets OKAY.
     - serious
     - A system-memory window per client among the locked partition
       registers. The lock is refused when the windows overlap, and a ring
       that does not lie inside its client's window gets SLVERR.
     - ``port_unit`` (window rules and boundaries) and ``ring_window``.
   * - R2
     - With one command number for all control words, a slew reloads the
       carrier frequency and rewinds a ramp, and a later code-rate write
       applies the slew again.
     - serious
     - Separate command numbers for the carrier frequency and for the slew.
       Rate and code rate are live words without a command number.
     - ``rate_ramp_slew`` and ``corr_unit``.
   * - R3
     - Coherent intervals start at enable, so a data channel's interval
       straddles a symbol edge and the sums cancel.
     - serious
     - An interval starts only at a dump whose epoch count modulo K equals
       the channel's interval offset (TRACK[13:9]). Dumps before the first
       such boundary are discarded.
     - ``disc_corners`` (K = 2 to 6 with offsets, intervals against the
       intake rules bit for bit).
   * - R4
     - The front end drops valid for 1,000 cycles mid-epoch. Nothing is
       counted, so the time base falls 1,000 samples behind.
     - serious
     - Once sampling has started, every cycle with valid low counts as a
       missing sample and is reported through the gap path.
     - ``ingest_unit`` and ``valid_low_gap``.
   * - R5
     - A FIFO overflow during a snapshot capture shifts the rest of the
       snapshot, and the search reports a false detection.
     - serious
     - The snapshot tap carries a cut strobe. A capture that sees a gap or a
       restart ends the job with an invalid-snapshot result, no hand-over,
       and clears the snapshot tag.
     - ``search_core_unit`` (a cut during capture gives an invalid
       snapshot) and ``search_unit`` (the tag is cleared and no hand-over
       is made).
   * - 15
     - After a span the preparation dumps the epoch in progress and the same
       visit's compute dumps again, so a gap gives up to 190 dumps in one
       round against an intake of one per visit.
     - serious
     - A span advance dumps nothing. The epoch in progress and those wholly
       inside the span count as skipped, and the next boundary dump carries
       the invalid and span flags, the skipped count and the full epoch count.
       The engine asserts one dump per visit.
     - ``corr_prep_unit`` (skipped counts), ``corr_unit`` (no two-dump
       visit), ``overflow_short`` and ``overflow_long``.
   * - 16
     - Client 1 puts its ring in memory that answers after 2,000 cycles. With
       one pool of 16 credits its bursts hold most of them, and a peak round
       of client 0 drops about 34 of 60 records.
     - serious
     - Credits per client with one AWID each (16 then, 40 since finding
       35), and round robin only among clients that hold a free credit. The
       interconnect must not stall the shared W channel for one client's
       target.
     - ``port_unit`` (slow client 1 beside client 0 at peak load) and
       ``sys_slow_client``.
   * - 17
     - One command number gates the frequency and the slew, so a frequency
       write after a slew repeats the slew, and 2^w writes between two visits
       look like none.
     - serious
     - A carrier and a slew pending bit per channel, set in the write cycle
       and cleared by the visit's context read, with set winning. An enable
       sets both. This replaces the command numbers of R2.
     - ``sched_unit`` (pending bits judged on every visit), ``corr_unit``
       (commands), ``corr_prep_unit``.
   * - 18
     - The host switches a channel to open loop and writes a frequency while a
       loop update is queued, and the loop write lands afterwards.
     - serious
     - The executor drops a control write whose source does not own the
       channel's control words when it executes, with status stale. The loop
       owns them while the channel is enabled in closed loop.
     - ``sched_unit`` (drops in both modes, and each ownership rule directed).
   * - 19
     - A ring of 16 records has 10 committed and 6 in flight. Judged on the
       committed pointer, 6 slots look free and the next burst overwrites an
       unread record.
     - serious
     - Ring full is judged on an issue pointer that counts bursts in flight.
       A restart after a halt waits for the last response and rewinds the
       issue pointer to the committed one.
     - ``port_unit`` (no unread record overwritten), ``sys_ring_last_slot``
       and ``sys_error_outstanding``.
   * - 20
     - Phase counts change when a move is issued, so an enable joins the phase
       that the moved channel still visits and a round reaches 97 visits.
     - minor
     - A moved channel changes phase at the next round start of its old phase,
       the counts change then, and the held units are released only after
       its short visit. Enables of the client return busy meanwhile.
     - ``sched_unit`` (churn with retried enables, at most 95 visits a round)
       and ``churn``.
   * - 21
     - A visit read in the write cycle of a read-modify-write of the same
       channel is undefined on a one-read one-write register file.
     - minor
     - The executor's write waits one cycle while a visit reads the same
       channel. An assertion forbids a read and a write of one address.
     - ``sched_unit`` (writes held by a visit, two registers of one word back
       to back).
   * - 22
     - A moved channel skips the blocks between its old and new groups, and a
       short visit adding a whole rate step would overshoot the frequency.
     - minor
     - One short visit of one to three blocks in the new phase, which adds
       k/4 of the decimated rate step.
     - ``corr_unit`` (short case), ``corr_prep_unit``, ``sched_unit``.
   * - 23
     - A tick's batch of up to 94 records on top of peak dump traffic would
       need a record FIFO of that depth.
     - minor
     - Tick records are built from the tick latch store at the pace the bus
       allows.
     - ``port_unit`` (batches of both clients beside one dump per visit
       interval, with 500-cycle write responses; no record dropped) and
       ``sys_tick_peak`` (ticks of both clients in the round where every
       channel dumps, at 94 units with a 500-cycle write response).
   * - 24
     - Every search job is priced with a fixed 32 steps for refinement and
       fine frequency. Small detecting jobs against a flooder of
       non-detecting maximal jobs get 43% of the engine at weights 1:1, and
       one-bin jobs about 11%.
     - serious
     - A job is priced by its stages in core cycles (grid passes with their
       fills, refinement as three passes, fine frequency only with its flag,
       the capture) and charged at dispatch. At its end the round robin
       refunds the stages that did not start.
     - ``search_unit`` (every pick and both deficits after each charge and
       job end), ``search_share_w1`` and ``search_share_w3`` (small detecting
       and non-detecting jobs against a flooder that cycles its enables, over
       whole rounds with at least 200 victim jobs), ``search_core_unit``
       (every real job within its price) and ``sys_search_detect`` (one job
       of each client at the top level).
   * - 25
     - A closed-loop channel is disabled with a loop update still queued.
       The generation changes only at the enable, so the old satellite's
       writes pass between the disable and the hand-over's enable.
     - serious
     - The loop owns the control words only while the channel is enabled
       with LOOP[0] set. Its writes to a disabled or draining channel are
       answered stale and change nothing.
     - ``sched_unit`` (loop writes to disabled and draining channels) and
       ``rel_handover_late_loop`` (late loop writes around a hand-over, every
       control write against the model).
   * - 26
     - The engine and the search engine routed only as sub-blocks leave the
       nets between the sub-blocks unrouted and untimed.
     - serious
     - Both are to be routed whole at a reduced size set by their
       parameters, from the one config and SDC, with their full size timed
       in synthesis. ``make pnr`` has no parameter override yet, so neither
       has been laid out.
     - ``make pnr`` of ``sx_corr`` and ``sx_search`` at reduced size,
       *not yet run*.
   * - 27
     - Replicated token or direction registers share D, clock and reset, so
       synthesis merges them and one flop drives about 100 selects again.
     - serious
     - Replicas are named ``*_rep_q`` and marked keep. The synthesis report
       counts them.
     - ``make synth-units`` (replica flop count in each unit's report).
   * - 28
     - A hand-over into closed loop leaves RATE from open-loop use, so a
       rate ramp saws the new satellite's NCO, and the host cannot clear it
       while the loop owns the words.
     - serious
     - The hand-over writes RATE = 0 with its undo, and the host owns the
       control words while the channel is disabled.
     - ``search_unit`` (RATE left at 0), ``loop_unit`` (seed behind an invalid
       first interval), ``rel_handover_ramp`` and ``rel_handover_closed``
       (control words and first NCO state against the model, pull-in).
   * - 29
     - A pilot raw dump at N = 4 is written as two records through one dump
       slot shared by both clients. A one-block short visit can dump 10
       cycles later, and that dump is lost while the slot still holds the
       second record. A round of such dumps is two records per visit.
     - minor
     - Each client has a queue of two dumps, and its records move into its
       own FIFO in arrival order, so dumps are taken at the engine's tightest
       spacing whatever their record count. The budget counts two records per
       such dump. With 16 credits that held for 16 such dumps of a client
       in a round, and findings 32 to 36 carry a whole round of them.
     - ``port_unit`` (two-record dumps of both clients at the tightest
       spacing, 500-cycle responses, every record in order),
       ``sys_rec_pace`` (N = 4 pilots with short visits at 94 units, no dump
       lost) and ``sys_rec_pace_all`` (every channel an N = 4 pilot, no
       record dropped).
   * - 30
     - The lost-interval flag of a channel survives a disable, and a quick
       re-enable finds the old waiting interval and counts a loss that did
       not happen.
     - minor
     - Both the flag and the waiting interval are cleared at the enable.
     - ``disc_unit`` (re-enable with an interval waiting), ``rel_lost_reenable``
       and ``rel_lost_overrun`` (owner's counter, cause and record flag, the
       other client untouched).
   * - 31
     - The timing rule named setup only.
     - minor
     - Hold is met at the fast corner after placement.
     - ``make pnr`` and ``make pnr-report`` at both corners. ``sx_ingest``
       and ``sx_loop`` meet hold at the slow and fast corners after detailed
       routing. ``sx_sched`` has not finished a layout and the other units
       have not been laid out (see the README).
   * - 32
     - With more credits the two clients can ask more of the manager than it
       gives at about 12 cycles per burst. Client 0's 56-record tick batch
       lands while client 1's 38 pilots dump (76 records in 1,292 cycles), so
       client 1 misses its latency at weights 1:1 and drops records at 2:1,
       and one client's tick changes the other's records.
     - serious
     - The next burst's address goes out while the current beats do, so
       bursts follow each other every eight cycles. Records of the engine,
       the loop, the search and events go ahead of tick records of either
       client, and the weighted share applies within a class.
     - ``sys_rec_pilot_ticks_w11``, ``sys_rec_pilot_ticks_w31`` and
       ``sys_rec_pilot_ticks_w13`` (every channel an N = 4 pilot, both
       clients' ticks in the dumping round, 500-cycle responses, no drop,
       latency at the last write beat) and ``port_unit`` (dumps ahead of a
       tick record).
   * - 33
     - An interconnect that accepts fewer writes than the credits holds the
       manager on an address it cannot withdraw, for a whole response latency
       of the slow client, and the other client's FIFO overflows.
     - serious
     - The interconnect must accept both clients' credits with their data,
       and a ring sits in one target. :doc:`interface` gives the latency
       that a credit count covers. The count is a package parameter.
     - The budget in :doc:`interface`, ``sys_slow_client`` (client 1 holds
       all 40 credits at a 2,000-cycle response, client 0 drops nothing) and
       ``sys_rec_halt_restart`` (an error with every credit outstanding,
       nothing committed after it, the lost slots rewritten after the
       restart).
   * - 34
     - A ring of 16 or 32 records caps the bursts in flight at its free
       slots, so the extra credits do nothing there and records still drop.
     - serious
     - The budget holds for rings of at least the credits plus the interrupt
       threshold plus the software's read slack. A smaller ring works and
       counts its drops.
     - ``sys_rec_ring16`` and ``sys_rec_ring32`` (pilot load, full judged on
       the issue pointer, every drop counted and gap-flagged).
   * - 35
     - One client owns 90 N = 4 pilots with tracking records on. Raw dumps
       and tracking records need about 36 credits per 513 cycles, so 32 would
       leave about 13 records queued at the round's end.
     - serious
     - At least 40 credits per client, budgeted with tracking and event
       records included.
     - ``sys_rec_pilot90_trk`` (no drop, latency met).
   * - 36
     - Each response held its client's next take for two cycles, so 32
       responses back to back idled that client for 34 cycles.
     - minor
     - An OKAY response moves only the write pointer, which the take does not
       read, so it holds no take back.
     - ``port_unit`` (a sustained run of two-record dumps of one client and
       then of both, bursts every eight cycles while credits last) and
       ``sys_rec_pace_all``.
   * - 37
     - Overrun reports come every 10 cycles from cycle 0 while the FIFO is
       busy until cycle 48 with a record, an ingest event and two dumps of
       two records, and a new ingest event enters in the cycle after each one
       leaves. The queue moves the report of cycle 0 and the second ingest
       event in cycles 48 and 56, so in cycle 60 it holds the reports of
       cycles 10 to 60 and the third ingest event. That is seven entries,
       where :doc:`interface` gives six at most and two to spare. Eight
       entries still hold the case, with one to spare.
     - minor
     - The derivation holds, and no phase of the reports against the FIFO's
       takes gives more than seven. :doc:`interface` now gives seven entries
       at most and one to spare, and the queue keeps eight.
     - ``port_unit`` (12 reports 10 cycles apart behind two pilot dumps and
       an ingest event, with a new ingest event in the cycle after the last
       one has left both event queues, every record read in order at both
       clients, no drop, and each queue's count at seven at most). The
       bench's first report finds less ahead of it than the worst case, so
       the queues peak at five and three entries (``make test``,
       ``port_unit``).
   * - 38
     - The engine reports block 1,000 as overwritten. About 3.7 hours later
       the engine is late again and a visit finds block ``1,000 + 2^31 + 16``
       overwritten. Its signed 32-bit difference from the last block
       reported is negative, so the block is not later and is not reported.
       Every overrun of the next 3.7 hours goes the same way. The blocks are
       treated as void, but neither client receives a kind-4 event or cause
       3, and no drop is counted. The documents also leave open what the rule
       compares with before the first report after a reset.
     - minor
     - The preparation compares the unsigned difference, so the case above
       is reported. A report is lost when a block number 0 to 15 blocks
       before the last block reported comes round again 2^32 blocks (about
       7.5 hours) later with no report in between. The preparation now
       forgets the last report once the block being filled is 2^31 or more
       blocks after it, and after a reset no block counts as reported
       (:doc:`engine`, step 5 of a visit).
     - ``corr_prep_unit`` (late full-rate and decimated visits of every block
       from 20 before the wrap to 20 after it, one report each, and block
       numbers 0, 5, 10 and 15 blocks before the last report coming round
       again, each reported, with the report still held 2^31 - 1 blocks
       on).

Slews across epoch boundaries, decimated tick counts and lost posts
-------------------------------------------------------------------

A review of three rules added 39 to 43. The slew now moves the secondary
index, the epoch count and the skipped count with the code position, and a
decimated channel's tick latch gives the index and count of its corrected
code position. The lost block post of :doc:`scheduler` had been built in an
earlier release without a review of its own. We found nothing to break in
the tick latch or in the lost posts, in the cases we worked through (a tick at
a period start, at an epoch boundary and just after a slew or a span, and lost
posts with a real gap, a tick, a disable, a phase move and a core reset), so
every finding below is in the slew rule. Two findings changed the design or
its documents, a later fix answers 41, and 39 is left as it is.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - #
     - failing case
     - severity
     - fix
     - covering test
   * - 39
     - Epoch 99 has been dumped and a full-rate channel is at chip 60 of epoch
       100 (``L = D = 64``, 6.4 chips per block). A one-block gap and a slew of
       -8.5 chips meet in one visit. The span ends at chip 2.4 of epoch 101 and
       counts epoch 100 as skipped. The slew goes back to chip 57.9 of epoch
       100 and leaves the skipped count at 1. The visit dumps epoch 100 with a
       count of 1, so the owner looks for a dump of epoch 98 and takes epoch
       99 as missing, although it holds that dump and no epoch is missing. A
       slew of +8.5 chips followed by one of -15 chips on the next visit gives
       the same count.
     - minor
     - No change. The skipped count counts the epochs that ended without a
       dump, and an epoch that a backward slew sends the replica through again
       can end without a dump twice, so after a slew back the count can exceed
       the epochs missing from the dumps. The invalid flag marks such a dump.
       An exact count would need the epoch count of the channel's last dump in
       its NCO state, 32 more bits a channel.
     - ``corr_prep_unit`` (forward and backward slews after a 14-block span in
       the same visit, against the rule).
   * - 40
     - Epoch 99 has been dumped and the channel is at chip 2.0 of epoch 100
       (``D = 64``). A void visit of one block (a span of 6.4 chips) meets a
       pending slew of -4 chips. In the step order of :doc:`engine` the slew
       comes first. It goes back to chip 62 of epoch 99 without counting, and
       the span then crosses into epoch 100 again, counts one skipped epoch and
       clears the sums. With the span first, as the slew rule asks for the
       span of step 3, both moves stay inside epoch 100, which keeps its sums
       and a count of 0. The two orders dump epoch 100 with different counts
       and correlations.
     - minor
     - The order is now stated. Step 4 of :doc:`engine` applies the slew
       after the span of step 3 and before the void check of step 5, so a void
       visit's span starts from the slewed state, which is what the
       preparation does.
     - ``corr_prep_unit`` checks its random visits, void ones among them,
       against a bench model that takes the same order. No cover point counts
       a void visit with a pending slew, so the case is not known to have
       run.
   * - 41
     - ``K = 2``, offset 0, 1,023-chip epochs, and the interval of epochs 100
       and 101 is valid. During epoch 102 a slew of -1,023 chips takes the
       count back to 101. The rerun epoch 101 is invalid, opens no interval and
       is dropped. The valid interval of 102 and 103 starts ``K`` epochs after
       the previous one, so ``freq_valid`` is set, but its prompt comes 3 ms
       after the previous prompt instead of 2 ms. ``freq_err`` is then 1.5
       times the phase advance of one interval, and on a data channel it wraps
       at a residual of 83 Hz instead of 125 Hz. A slew back past the first
       dump of an open interval does the same. In open loop the tracking
       record carries the value, and a slew written just before the host sets
       LOOP[0] hands it to the FLL.
     - minor
     - The intake keeps a flop per channel that says whether the channel's
       last handled dump finished an interval and queued it, and a new
       interval takes it into its entry unless a dump of the channel was lost
       to full slots. ``freq_valid`` needs it besides the count test
       (:doc:`disc`), so the interval of 102 and 103 has ``freq_valid``
       clear, and so does the interval after a slew back past an open
       interval's first dump or across several epochs.
     - ``sys_slew_back_freq`` (the case above at 64-chip epochs) and
       ``sys_slew_back_freq_epochs`` (a slew back across an open interval,
       and two epochs back with ``K = 4``), and ``disc_unit`` (the intake's
       succession cases, among them a lost interval of rerun dumps and a
       rerun dump crowded out of full slots).
   * - 42
     - A channel is enabled at chip 100 of epoch 0 (``L = D = 1,023``), with
       ``K = 20`` and offset 15 from the symbol timing. A slew of -1,500 chips
       gives ``X = -2`` and a count of ``2^32 - 2``, whose invalid epoch opens
       no interval. The next epoch, ``2^32 - 1``, is valid, and because
       ``2^32 mod 20 = 16`` it reduces to 15 and opens an interval, although
       it is epoch -1 with residue 19. The valid interval of epochs -1 to 18
       holds the symbol edge at 15, so 4 epochs of the next symbol cancel 4 of
       the 16 before it. The prompt is 4.4 dB low and the C/N0 sums and lock
       filters take it as valid. Any ``K`` that does not divide 2^32 (3, 5 to
       7, 9 to 15 and 17 to 20) can be hit after a backward slew near the
       enable.
     - minor
     - The intake now reduces the epoch count as a signed 32-bit number, with
       the remainder from 0 to ``K - 1``, so a count below zero keeps the
       residue of its epoch (:doc:`disc`). Alignment then holds within 2^31
       epochs of the enable (24.8 days of 1 ms epochs, 18.7 hours of 32-chip
       epochs) instead of 2^32.
     - ``disc_unit`` (counts from -45 across zero and around 2^31, ``K`` of 1,
       2, 3, 5, 7 and 20, both offsets, and random counts below zero).
   * - 43
     - After the slew of +8.5 chips from chip 60 (``L = D = 64``) the next
       dump is epoch 101 with a skipped count of 1 and the span flag clear.
       :doc:`interface` gives the raw dump field as epochs skipped by a span
       and zero otherwise, :doc:`engine` says that only a span dump carries a
       count, and :doc:`overview` says that a slew leaves the epoch count
       alone. The scoreboard's epoch-step check in :doc:`verification` allows
       a count only on a span dump and fails this correct dump. After a
       backward slew the step is zero or negative, which that check rejects
       as well.
     - minor
     - The four documents now give the new rule. The scoreboard accepts a
       skipped count on an invalid dump of a channel that slews, and a smaller
       step or a step back there.
     - ``sys_slew_period`` (the checker across slews of both directions over
       one and two boundaries).
