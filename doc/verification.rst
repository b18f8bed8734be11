Verification
============

The block has one transaction-level reference model, ``sx_ref_pkg`` in
``dv/model``, written from :doc:`engine`, :doc:`ingest`, :doc:`scheduler` and
:doc:`interface` without reading the RTL. It gives bit-exact NCO states,
correlations, dumps, records and admission decisions, and a small
double-precision path for error bounds. The signal class ``sx_signal`` makes
front-end samples for up to twelve satellites with random codes, Doppler and
Doppler-rate ramps, noise at a set C/N0, a 15 MHz band limit and 4-bit
quantization. Every test runs under Verilator with assertions on and from a
random initial state (``+verilator+rand+reset+2``), on a fixed seed.

Admission and rebalancing
-------------------------

The model's rebalancer follows :doc:`scheduler` step by step. A decimated
disable holds its quarter unit in the owner's cost and plans, and a plan
either releases the held units, when the owner's phases are within one, or
picks one channel to move. The move switches at the start of the next round
of its old phase, the channel's next visit is short, and once that visit has
written back the rebalancer plans again. Every enable of the client is busy
from the disable until the release. The model cannot see rounds or
writebacks, so each bench tells it when they happen.

The top-level bench steps the model by blocks. A round starts when its block
is posted. The bench takes a round as not started before its block's last
sample has reached the front-end port and as surely started 16 samples
later, a margin for the FIFO crossing. Within the scheduler's budget every
visit of a round has written back before the next block is posted, so a
short visit has surely written back once the next round has surely started.
An enable is decided somewhere between the start of its CH_ENABLE write and
the read of ADMIT_STATUS. When the round of a short visit may have started
by the end of that time and the next round had surely not started at its
beginning, the plan after the writeback can fall on either side of the
decision. Only there the bench takes busy or the answer after the plan (for
the other client, over total or the answer after the release), and it
adopts the release when the answer shows it. Every other enable must give
exactly the model's answer. Retries of a busy enable wait for sample 32 of a
block, so at most one of them per move falls in this span.

The ``sched`` bench sees the scheduler's visits and writebacks. It switches
the model's move at the channel's last visit in the old phase once the short
visit shows, and requires the switch at the first round of the old phase
posted more than 10 cycles after the plan. A release lands within the four
planning cycles and the registered compare of the disable or writeback that
starts it (5 cycles), and an enable is decided in one cycle between its
acceptance and its response. An enable whose acceptance falls before the end
of that span may see busy (or over total for the other client), and every
other enable is compared exactly. A disable of the moving channel keeps the
move when the short visit shows within 8 cycles of the disable's response,
because the visit was then issued first.

Each run prints how many enable decisions it compared, how many were busy
for any reason, and how many fell in these spans. The figures below come
from the tests as ``make test`` runs them:

==============  =========  =====  =========  ==============
test            decisions  busy   in a span  busy in a span
==============  =========  =====  =========  ==============
sched_unit      14,317     8,826  165        49
sched_unit_s2   13,725     8,155  204        45
churn           160        32     6          4
mode_admission  28         3      0          0
sys_tick_churn  12         0      0          0
full_load       118        0      0          0
sys_isolation   46         0      0          0
==============  =========  =====  =========  ==============

Testbenches
-----------

================  ================================================================
bench             scope
================  ================================================================
``top``           ``sx_top`` with AXI4-Lite drivers for both clients, an AXI4
                  memory with random backpressure, a write-response latency
                  per client and injectable SLVERR that follows each ring's
                  issue and commit pointers and checks every burst's slot, a
                  front-end driver that can stop the core clock or drop valid,
                  a ring reader that works as software does, the scoreboard and
                  the invariant checkers
``corr``          ``sx_corr`` alone; the bench plays the scheduler, the ingest
                  rings and the host, and checks every writeback, dump and tick
                  latch against the model
``corr_prep``     the engine's preparation stage (span advance, commands, short
                  visits, windows), and the ring overrun report of every
                  overwritten block, in random visits, in late rounds of
                  full-rate and decimated visits and in late blocks across
                  the 32-bit block wrap, against the once-per-block rule, and
                  block numbers that come round again 2^32 blocks later
``sched``         ``sx_sched``; the bench plays the engine and checks admission,
                  rounds, pending bits, control-word ownership, generations, moves
                  with their short visits, read-modify-writes, and the tick
                  issue, skip, wait mask, tick visits, store and batches
``loop``          ``sx_loop`` around a simulated carrier and code; the bench plays
                  the discriminator, the divider, the command lane and the port,
                  and checks every command and record against a double-precision
                  loop model, the lost-interval flag included
``port``          ``sx_port``; register map, SLVERR cases, record formats, rings,
                  search lane, engine record inputs and the AXI4 manager under
                  backpressure and slow responses; tick registers, and tick
                  batches of both clients from a model of the tick latch store
                  at peak dump load, with every tick record checked;
                  LOST_INTERVALS and cause 10 of each client from the
                  discriminator's strobes, with the count preset near its limit
                  for the saturation; two-record pilot dumps of both clients at
                  the engine's tightest spacing (10 cycles after a visit) with
                  500-cycle write responses, every record checked in order;
                  ring overrun reports alone, up to three cycles from an
                  ingest event, and 12 of them 10 cycles apart behind two
                  pilot dumps, once with an ingest event entering each time
                  the last one has left both event queues, every event record
                  checked in order at both clients with cause 3 and
                  ``irq_o``, and the event queues' peak at seven entries at
                  most
``regs_header``   every constant of ``sw/include/sx_regs.h`` against the RTL
                  packages, through DPI-C
``ingest``        ``sx_ingest``; rings, counter, gaps, posts, events, resets
``search``        ``sx_search`` with a stand-in datapath, written by its designer;
                  queue answers, slot release, deficit round robin picks, share
                  and start delay, snapshot tags, cancels, fine frequency against
                  a real-valued DFT, and the hand-over commands and projection
``search_core``   ``sx_search_core``, written by its designer; a satellite generator,
                  a code memory with stalls and an integer model of the datapath
                  from :doc:`search_core`, checked exactly and against the truth
``search_fft``    ``sx_search_fft``; random inputs over the whole normalising
                  shift, a tone on every bin and between bins, every one of the
                  128 bins within 18 LSB of a double-precision DFT of the
                  normalised input, the peak scan and neighbour powers exactly,
                  and cancels across the transform and the scan
``disc``          ``sx_disc``; noiseless BOC(1,1), CBOC and TMBOC taps over a
                  fine offset sweep, bit for bit against the fixed-point
                  definition and within 0.002 chip of the double-precision
                  method, and the interval rules
``disc_unit``     ``sx_disc`` with its own CORDIC and divider; CORDIC and divider
                  against real and wide integer arithmetic, interval sums and
                  alignment, restarts, the intake slot overrun, lost intervals
                  (owner, timing and the flag on the next result) and a
                  re-enable with an interval waiting, interval starts on
                  signed epoch counts from below zero and across the signed
                  wrap, direct succession for ``freq_valid`` after slews back,
                  lost intervals and dumps lost to full slots, also with the
                  channel's previous dump still in the intake, random intake
                  traffic against the interval rules (it must meet intervals
                  whose counts are ``K`` apart but that do not directly
                  follow), an aligned burst of 95 channels, a reset in
                  mid-traffic and a code sweep against the method in real
                  arithmetic
``fifo``,         common FIFOs and RAM wrappers
``afifo``,
``ram``
================  ================================================================

The ``sched``, ``corr_prep``, ``disc_unit``, ``loop``, ``search`` and
``search_core`` benches were written by the designers of those units, and
their expected values come from the reference model or from a reference in
the bench written from :doc:`engine`, :doc:`disc`, :doc:`loop`,
:doc:`search` or :doc:`search_core`. All other benches were written without
reading the RTL bodies, except that the ``search_fft`` bench reads the bins at
the write port of the transform memory inside ``sx_search_fft``, because the
module puts out only the peak and its neighbours. It takes the word layout of
that memory (real part in the low half, imaginary part in the high half) from
the RTL.

Top-level tests
---------------

=========================  ==========================================================
test                       what it shows
=========================  ==========================================================
bpsk_boc_e2e               a BPSK(1) and a BOC(1,1) channel from the front-end port
                           to raw dump records in memory, bit-exact
multi_round                several channels of both clients in one round
epoch_edges                epochs ending on the first and on the last sample of a block
overflow_short             FIFO overflow in mid-epoch (core clock stopped), one span,
                           later epochs valid and on time
overflow_long              the same with a gap longer than the 4,096-sample ring
valid_low_gap              ``fe_valid_i`` low for 1,000 cycles counts as missing samples
rate_ramp_slew             frequency ramp over many visits, a slew applied once, a slew
                           followed by a code-rate write, a rate write that keeps the
                           running frequency
e1_l1c_1ms                 Galileo E1 and L1C pilots dumping every 1 ms with secondary codes
reset_core, reset_fe       each reset alone in mid-traffic, with an access or a sample in
                           the first cycle after it
random_init                short end-to-end run from a random initial state
axi_backpressure           heavy random backpressure on the manager, ring wrap
axi_slverr                 an error response halts one client's ring only
ring_window                a client cannot point its ring into the other's memory window
full_load                  exactly 94 units of full-rate and decimated channels of both
                           clients, latency of every dump against its target
churn                      bulk decimated disables and full-rate enables by one client
                           while the other tracks at full quota, moves one at a time
                           with disables during a move, every enable answer against
                           the model's rebalancer, latency on every dump
trk_pullin                 BOC(1,1), CBOC and TMBOC pilots and a BPSK(1) channel pull
                           in from code and Doppler errors in closed loop and stay
                           locked through Doppler-rate ramps, never on a side peak
trk_lol                    loss of lock of one client's satellite reaches that client
                           alone, as an event record and its interrupt
trk_burst                  95 visits per round with every channel dumping every 32
                           chips, no dump or interval lost
trk_reenable               disable and re-enable in closed loop, the new generation's
                           dumps match the model until its own first loop update
sys_burst_latency          94 units with every channel dumping in one round, raw
                           records, a 500-cycle write response and random AW and W
                           backpressure: nothing dropped and every dump on time
sys_slow_client            client 1's ring answers after 2,000 cycles while client 0
                           runs its peak load at 500 cycles and drops nothing
sys_error_outstanding      an error response with several bursts outstanding halts
                           the ring at the last OKAY, and a restart writes on from it
sys_ring_last_slot         a 16-record ring filled to its last slot with bursts in
                           flight and slow responses, no unread record overwritten
sys_slew_freq              a slew and a frequency write before one visit, a frequency
                           write one visit after a slew, and sixteen slews between
                           two visits of a decimated channel
sys_isolation              client 1 cycles enables, fills its ring and gets error
                           responses while client 0's pages, quota, states and
                           records are checked throughout
sys_loop_words             the interval offset in TRACK, LOOP and LOOP_BW with and
                           without reserved bits, and host control writes dropped
                           in closed loop and taken again in open loop
sys_search_handover        a detection handed over to a channel that then tracks
                           (checked against the satellite and bit-exactly against
                           the model), and a second one refused by the spent quota
sys_search_cancel_fft      a fine-frequency job cancelled inside its FFT, timed
                           from an identical job on the same snapshot
sys_search_fairness        one client fills its queue, cancels and resubmits,
                           resubmits after each result and cycles enables, while
                           the other queues a job from idle: that job starts next
                           and the share of search time is one half
sys_search_fair200         client 1 floods its queue and cycles enables while client
                           0 keeps three jobs queued, all asking to reuse the
                           snapshot: client 0's share of search time over its 200
                           jobs at weights 1:1, its start delays, every pick against
                           the round robin rules, every capture against the tag, and
                           every window against a planted satellite
sys_search_fair200_w3      the same at weights 1 (client 0) and 3 (client 1)
sys_search_cancel_flood    the cancelling-flooder run of ``sys_search_fair200_cancel``
                           for two victim jobs, at weights 1:1 and (``_w3``) 3:1,
                           with every check of the long run and the picks after a
                           cancel in the capture judged
sys_search_rec_chan        jobs of both clients with and without a hand-over,
                           cancelled while queued and while capturing, with the
                           channel split at 88: the record's channel field is zero
                           without a hand-over and relative to the client with one
sys_tick_basic             ticks of both clients at 1 ms and 1.5 ms over full-rate and
                           decimated channels, a start in the past, an empty wait
                           mask, the tick register rules and the tick cause once
                           per batch
sys_tick_decim             one satellite on a full-rate and two decimated BPSK(1)
                           channels: the tick code phases agree within 0.002 chip
                           and differ by exactly the 3/8-step correction when the
                           decimated channel is not centred on its samples
sys_tick_peak              ticks of both clients in the round where every channel
                           dumps, at 94 units with a 500-cycle write response;
                           every tick record arrives and no record is dropped
sys_tick_span              a FIFO overflow across one client's tick and just before
                           the other's: both ticks have only invalid records, and
                           the next ones only valid records
sys_tick_churn             disables one block before a tick, in its block and one
                           block after, enables just before the tick enable and
                           just after the issue, a re-enable and a search
                           hand-over: records exactly for the wait mask
sys_tick_wrap              a decimated and a full-rate channel of each client on
                           one satellite, ticked where the decimated sample reaches
                           a period start (client 0) and an epoch boundary inside
                           a period (client 1): both latch the chip, secondary
                           index and epoch count before the boundary
sys_slew_period            slews of full-rate pilots across a period end, back
                           across a period start, and forwards and back across one
                           and two epoch boundaries with K = 2 and an interval
                           offset: every dump's epoch and skipped count and the
                           tick latch follow the slew rules, and the prompt keeps
                           its sign after the slews that line up with the
                           satellite's secondary code
sys_slew_back_freq         a full-rate pilot on a clean satellite whose carrier turns
                           0.04 cycle per interval against the replica (K = 2),
                           slewed back one epoch between intervals: the rerun epoch
                           7 opens nothing, the interval of epochs 8 and 9 has
                           ``freq_valid`` clear, and every interval with it set
                           (4, 6, 10, 12, 14) shows 0.04 cycle within 0.001, with
                           the tracking records equal to the model
sys_slew_back_freq_epochs  the same satellite with slews back across an open
                           interval (two epochs during epoch 9), two 32-chip epochs
                           between intervals of K = 4, and three epochs between
                           intervals of K = 2: only the interval after each slew
                           that does not directly follow its channel's previous
                           one has ``freq_valid`` clear
sys_rec_pace               94 units of pilots dumping every 33 chips in the same
                           rounds, N = 4 two-record dumps beside one-record dumps,
                           500-cycle write responses, and moves of both clients
                           whose short visits dump in those rounds: every record
                           the model gives arrives, both records of each dump on
                           time
sys_rec_pace_all           the same with every channel an N = 4 pilot
sys_search_detect          detecting jobs of client 0 against client 1 flooding
                           with jobs that find nothing, weights 1:1: client 0's
                           share of search time and its start delays
sys_code_error_boc,        code-phase error of a closed-loop BOC(1,1) and BPSK(1)
sys_code_error_bpsk        channel at 45 dB-Hz with the band limit, from ticks
                           against the satellite
sys_ring_overrun           the engine three rounds late behind a front end run
                           faster than specified, then two gaps that move the
                           ring on under a round in progress: a gap and a
                           ring-overrun event in both rings per gap, cause 3 of
                           each client for each, the channels visited after the
                           overwrite lose the block with a span dump, and every
                           other dump equals the model
sys_post_lost              a front end run faster than specified for long enough
                           to fill the post queue: one ring-overrun event per
                           lost block in both rings, a span dump in every
                           channel for each, and every other dump equals the
                           model
=========================  ==========================================================

At the top level the two clients take turns, so every search job captures
its own 8 ms snapshot and takes about 8.2 ms of simulated time.
``sys_search_fairness`` therefore runs the flooder's first job and the job
the other client queues from idle during it, and its share is only good to
the difference of the two job lengths. The figures over whole rounds of the
round robin for both weight settings come from the ``search_unit`` and
``search_share_*`` tests, whose datapath stand-in runs the datapath's cycle
counts on a virtual clock (see :doc:`search`).

``sys_search_fair200`` and ``sys_search_fair200_w3`` time each job from the
previous result record of either client to its own, so the share does not
rely on the engine's cost accounting. The pick checker keeps its own deficits
with the stage prices of :doc:`search` in core cycles and adds the refund of
a job that ends without a detection. A cancelled running job gets back the
passes that had not started, which the bench cannot see, so the picks after
the first such cancel are counted as not judged. Since every job captures,
200 jobs of client 0 need about 3.3 s of simulated time. The test list runs them for
19 ms of flooding (``+fair_ms``), which gives one job of each client and
fails the job count. ``+fair_ms=4500 +limit_us=4600000`` runs the whole
measurement, which takes about 20 hours of wall time.

``sys_search_fair200_cancel`` (weights 1:1) and ``sys_search_fair200_cancel_w3``
(weights 3 for client 0 and 1 for client 1) have client 1 submit maximal jobs
and cancel its oldest one every 100,000 cycles, so its running job stops soon
after dispatch. Its share of search time must reach its weight and may exceed
it, since client 1 leaves the engine almost idle in its turns. These runs
were written when a cancelled job kept its whole charge, so client 0 ran long
bursts on its own snapshot and its 200 jobs fitted in about 25 ms. A
cancelled job now gets back every stage that had not started, which leaves
client 1 with little more than the capture's price, so the clients take
turns and every job of client 0 captures again. The listed 30 ms run of
``sys_search_fair200_cancel`` then measures 3 jobs of client 0 (share 0.987)
and fails its job count.

``sys_rec_pace`` fills the 94 units with quotas of 187 and 189 quarter units,
so each client's decimated phases are uneven and one disable can leave them
two apart. Every channel is a pilot with 33-chip dumps, and the epochs of all
channels end within 150 samples of each other, so every channel dumps in the
same round once every 5.2 blocks and the epoch end moves through every offset
of its block. The decimated channels and the first eight full-rate channels
of each client use N = 4 and write two records per dump, the others one.
Each client in turn disables a decimated channel whose loss makes the
rebalance move one channel, and the bench places the disable so that the
moved channel's short visit falls in a round where it and the full-rate
channels dump. The disabled channel is enabled again as a new tenure once the
move is done. The test counts both records of every dump that the model
gives against the rings and requires RING_DROPS to stay at zero. It times
every valid dump from the front-end edge that delivers the epoch's last
sample to the acceptance of the last write beat (WLAST) of the dump's last
record, the second one of an N = 4 dump, and prints the worst figures to that
beat and to the burst's OKAY response. At least three short visits of each
client must dump in such a round. ``sys_rec_pace_all`` makes every full-rate
channel an N = 4 pilot as well, which is more than the record budget of
:doc:`interface` covers for a whole round at 500-cycle responses.

Because the epoch end sweeps its block, ``sys_rec_pace`` also meets the case
that ``sys_burst_latency`` misses, an epoch that ends on one of the first
samples of its block and is dumped by one of the last visits of a 95-visit
round. There a 500-cycle response cannot fit inside the target, which is why
the targets are checked at the last beat. In the listed run (seed 501, eight
moves, four short visits of each client dumping in a round of full-rate
dumps) no record was dropped, every record of the model's dumps arrived, and
the worst dump took 6,973 cycles to its last beat and 7,473 to its OKAY
(decimated 17,539 and 18,039). ``sys_rec_pace_all`` dropped 686 and 662
records in its listed run. Both runs gave the same figures with the record
intake that queues two dumps per client.

``sys_search_detect`` reuses the machinery of ``sys_search_fair200``: every
pick is checked against the round robin rules with the job prices and refunds
of :doc:`search`, every capture against the tag, and each victim start delay
against one maximal job. Client 0's jobs cover the whole code period at a step
of 5 in one bin, so each detects, runs its refinement and, for every fourth
job, its fine frequency. Client 1's jobs search the same grid 20 kHz away from
the satellite and must find nothing. Both grids take the same time, so the
share of search time is set by the turns of the round robin and by the
captures, and a client served out of turn moves it by a whole job. Every job
captures its snapshot, so one job of each client takes 17.5 ms of simulated
time. The run is budgeted at 18 ms (``+fair_ms=18``) and measures one job of
each client, which is far below the 200 jobs of the requirements, and it
still needs about 8 minutes of CPU time (8 to 11 minutes of wall time in our
runs), above the 5 minutes that other top-level tests keep to. A
run of 5 minutes finishes no job of the victim. The run also lies far inside
the first quantum (one maximal job, about 233 ms), where the clients take
turns job by job whatever their prices, so its share does not exercise the
refunds. The search bench runs them in ``search_share_w1`` and
``search_share_w3``. A run at weights 3:1 would show the same alternation
and was not added. In the listed run (seed 503) client 1's job went first,
client 0's job started 4,922,283 cycles after its submit, well inside one
maximal job, and client 0's share of search time was 0.506 against 0.5.

``sys_ring_overrun`` covers the ring-overrun event. Within the
specification the engine cannot fall far enough behind to meet an
overwritten block by itself. The engine counts a block as overwritten once
it lies more than 14 blocks behind the block being filled, that is once the
ingest fills the block 15 after it (12 after the last block of a decimated
group, whose ``b0`` lies three blocks before that one), but the
scheduler queues only four posts, so while no post is lost the round in
progress is at most five blocks behind the block being filled. A front end
run faster than the engine only fills that queue, and a block post that
finds it full is dropped and reported as a ring overrun (see
:doc:`scheduler`). With 94 full-rate visits (at least 3,196 cycles a round)
and a front-end period of 7,200 ps (1,055.7 cycles a block), the queue
filled about 7,400 cycles after the switch in a run of the test with
``+fast_blocks=12``, when a post into a full queue still failed an
assertion. ``sched_unit`` and ``sys_post_lost`` check the dropped posts and
their reports.

The bench's front-end period is 24,444 ps, 14 core cycles, unless
``+fe_period_ps`` sets another, and a test can change it at run time. So
``sys_ring_overrun`` runs the front end at ``+fast_period_ps`` (7,200 ps, within the
ingest's one sample per four core cycles) for four blocks only
(``+fast_blocks``, at most four), which leaves the engine up to three rounds
behind without losing a sample, and then moves the ring on with a gap. Each
client holds 47 full-rate channels on one code phase with 33-chip dumps, so
every epoch ends within a sample of the same index. We pick a block ``b`` in
which the epochs end between samples 16 and 239 and stop the core clock at
offset 16 of block ``b + 1``, until the front end reaches offset 100 of block
``b + 14``. When the clock returns, the round of ``b`` is in progress, because
94 visits take at least 3,196 cycles, and the gap ends in block ``b + 14``,
where the ring still holds ``b``. A few hundred samples later the ingest
starts block ``b + 15``, and the visits left find ``b`` overwritten. A second
stall stops at offset 32 and restarts at offset 150. The test checks:

* each ring holds, per stall, the gap event and after it one event of kind 4
  at sample ``256 b`` with a zero count, landing after the front end
  presented the last sample before block ``b + 15``, and the two rings hold
  the same event records;
* cause 3 is raised for each event on both clients. Client 0 enables cause 3
  alone and client 1 nothing, so irq_o[0] must rise after each gap and again
  between the overwrite and the landing of the kind-4 event, client 1 must
  read the cause in IRQ_STATUS in both spans, and irq_o[1] never rises. Both
  clients clear the gap's cause before the overwrite, which the test checks
  too. irq_o[0] rises at no other time and falls only in client 0's own
  IRQ_STATUS writes, although client 1 clears its own causes every few
  hundred cycles;
* the channels that lost block ``b`` (the epoch ending in ``b`` has no dump
  or a span dump) are the last ones of the round in channel order. At most
  as many visits kept the block as start, at 34 cycles each, between the
  block's last sample and 40 cycles after the overwrite, plus one for the
  preparation ahead, and at least as many as fit at 36 cycles each
  between a round start 16 samples and 7 cycles after that sample and the
  overwrite;
* every dump without the span flag equals the model's dump of the same
  epoch bit for bit, where the model reads every block. Without a rate or a
  slew a span advances the NCO state exactly as visits would, so only an
  epoch that lost samples can differ. Every span dump is invalid and meets a
  stall, the epoch counts advance by one plus the skipped count, every dump
  lands after the epoch's last sample reached the front-end port, and every
  channel dumps valid epochs again after the second stall;
* TIME_LO read by client 1 lies within 24 samples of the samples presented,
  except while a gap waits in the FIFO, and no record is dropped.

Decimated channels are left out, because the specification does not say
which block a group visit reports when several of its blocks are
overwritten. The listed run (seed 701) simulates 440,771 core cycles in
about 30 s of one core (``make test``, ``sys_ring_overrun``). Its gaps end
153 and 103 samples before block ``b + 15``, 21 and 35 channels lose the
block against bounds of 20 to 34 and 34 to 47, 1,881 dumps equal the model,
188 are span dumps, and a dump whose epoch ended at the fast rate landed
7,837 cycles after its last sample, past the 7,168 cycles that the
specified rate allows.

``sys_post_lost`` starts from the same 94 aligned full-rate channels and
runs the front end at 7,200 ps for 12 blocks (``+fast_blocks``), so the
posts outrun the rounds and some find the queue full. It checks that every
event in the two rings is the same kind-4 event with a zero count, naming
blocks in rising order from the fast stretch or the six blocks after it,
and that at least one block was lost. Every span dump must be invalid and
meet a lost block, no dump without the span flag may hold a sample of a
lost block, and every other dump must equal the model's dump bit for bit.
The epoch counts and landing times are checked as in ``sys_ring_overrun``,
and every channel must dump valid epochs again after the last lost block.
The test does not predict which blocks are lost, because that depends on
the cycle at which each round ends. The 12 blocks take about 12,670
cycles, in which at most four rounds of 3,196 cycles or more end, and the
queue and the round in progress hold five more posts, so three or four
posts are expected to be lost. The listed run (seed 702) simulates 208,332
core cycles in about 17 s of one core (``dv/run_tests.py sys_post_lost``,
one test of ``make test``). It loses blocks
28, 29, 31 and 32, each of the 94 channels dumps one span, and 809 dumps
equal the model.

The 200-job runs take about 15 minutes each on a quiet machine, so they sit
in ``dv/tests_long.list`` and run by ``make test-long``, outside CI, together
with the same cancelling-flooder test for 25 victim jobs
(``sys_search_fair_cancel`` and ``sys_search_fair_cancel_w3``), which fail
their job count as the long runs do and are listed as known
issues. ``make test`` runs the cancelling-flooder test at both weights for two
victim jobs (``sys_search_cancel_flood`` and ``sys_search_cancel_flood_w3``,
``+victim_jobs=2``), with every check of the long runs, and these pass. They
end after 17 ms of simulated time.

Tracking checks
---------------

The discriminator bench drives ``sx_disc`` with the correlation shapes of
equations (2) to (4) of the correlator-array paper, sampled at the taps,
rotated by a random carrier phase and scaled to between 2^16 and 2^22. The
offsets run from ``-(N+2)/4`` to ``(N+2)/4`` chip in steps of 0.005 chip for
``N`` = 2, 3 and 4, each on a K = 1 interval. ``sx_ref_trk_pkg`` gives two
expectations. Its fixed-point path follows :doc:`disc` to the bit (CORDIC,
divides, rounding), and every result field must equal it. Its
double-precision path computes the same method on exact envelopes, and the
code estimate must lie within 0.002 chip of it. Where an envelope comparison
is within the CORDIC's error of its threshold, either side of the decision
is accepted on the double-precision path.

=================  ===========================================================
test               checks
=================  ===========================================================
disc_sweep         bit-exact fields, 0.002 chip, phase within 1.5 and frequency
                   within 3 LSB of double precision, every case reached
disc_sign          as ``disc_sweep``, and the sign of ``code_err`` equals the
                   sign of the offset over the open range ``±(N+1)/4``
disc_corners       ε met exactly and one LSB below it, peaks midway between the
                   edge taps and a tenth of a chip beyond the array, K = 2 to 6
                   with offsets, invalid and saturated dumps, a change of N, a
                   new generation, skipped epochs, a falling enable, all-zero taps
=================  ===========================================================

Near every tap the clamp holds the estimate one LSB beside the tap, on the
side of the chosen interval, so ``disc_sign`` also sees a non-zero estimate of
the right sign for offsets below 0.083 chip.

The closed-loop tests take the code tracking error from the raw dumps. We
average the tap envelopes of the last four valid dumps and fit the
correlation of the satellite's modulation with the BOC(1,1) replica over
offsets of up to a chip, so a channel on a side peak shows an error near half
a chip. ``trk_pullin`` starts each replica 0.18 to 0.2 chip off and 5 to 15 Hz
away. At the end the code error must be smaller than at the start and within
0.05 chip of the loop model's first-order decay (``(1 - 4 B_d T)`` per valid
interval), and every window of the second half must stay within 0.25 chip.
The mean phase error of the last eight intervals must lie within 0.04 cycle
of the loop model's trajectory under the same start error and Doppler ramp.

``trk_reenable`` runs each generation in closed loop at K = 1 before its
disable and checks from its tracking records that its loop did run. The next
generation starts at K = 20, so its first 18 dumps cannot be touched by its
own loop, and each of them must equal the model's dump from the host's
settings. A late write of the old generation would change them.

``sys_code_error_boc`` and ``sys_code_error_bpsk`` measure the code-phase
error of closed loops with noise. Each runs four channels of one modulation,
every one on its own satellite at 45 dB-Hz behind the 15 MHz band limit and
4-bit quantization: BOC(1,1) pilots at N = 3, or BPSK(1) channels at N = 2,
all with 1 ms dumps (K = 1), an 18 Hz second-order PLL and a code loop of
``B_d`` = 15.625 Hz. Each channel starts on its satellite, so there is no
pull-in. After 3 ms a tick every millisecond latches the code phase of all
four, nine times, and the error is the latched phase minus the satellite's
phase at the tick sample, which the signal class gives with the band-limit
filter's delay. Every tracking interval whose update falls between the first
and the last tick must be locked, closed and valid, and the RMS error over
the 36 ticks must stay below a bound that follows from the loop's noise
bandwidth. The code loop removes ``k = 4 B_d T = 0.0625`` of the error per
interval, so its noise bandwidth is ``B_n = k / (2 T (2 - k))`` = 16.1 Hz. A
noncoherent early-minus-late discriminator of one chip spacing on the BPSK(1)
correlation triangle, the widest spacing that the taps of N = 2 span, has a
jitter of ``B_n d / (2 C/N0) (1 + 2 / ((2 - d) T C/N0))`` chip^2, which is
0.0165 chip at ``d`` = 1 and 45 dB-Hz. BOC(1,1) has three times the slope, so
the same figure bounds it. The bound is twice that, 0.033 chip, to allow for
the interpolating discriminator, the quantization and the short span. The
span is shorter than the code loop's time constant (16 ms), so the figures
describe the first 13 ms of tracking from a start on the satellite rather
than a converged distribution.

=======================  =======  =======  ========  =====  ================
test                     RMS      worst    mean      bound  intervals locked
=======================  =======  =======  ========  =====  ================
``sys_code_error_boc``   0.00004  0.00009  -0.00003  0.033  32 of 32
``sys_code_error_bpsk``  0.00747  0.01240  -0.00083  0.033  32 of 32
=======================  =======  =======  ========  =====  ================

The figures are in chips, from seeds 504 and 505. Each run took about 5
minutes of CPU time. The BOC(1,1) channels never moved off their start, which
fits the code discriminator's output staying within one LSB of zero near a
tap (see the known issues in the README), so their code phase followed the
carrier aiding alone. The tracking records' code error was not inspected to
confirm this.

Mode changes
------------

=======================  ========================================================
test                     what it shows
=======================  ========================================================
mode_n_change            live changes of N inside an interval, in its last epoch
                         and while the visit that closes an epoch is in the
                         engine: raw dumps show the new N from the next
                         boundary, and the split interval's tracking record is
                         invalid
mode_reconfig_in_engine  a carrier command swept one cycle at a time across the
                         context read of its channel, a refused structural
                         write after each, and disables swept around a visit
                         that dumps
mode_live_fields         every live register of the page on a full-rate, a
                         decimated and a pilot channel, each seen by the first
                         visit after it, with N = 4 data-arm records
mode_slew_once           slews applied once, their epoch invalid and the next
                         valid, slews swept across the context read, alone and
                         right after a carrier command in the same context
                         word, two in consecutive gaps of a decimated channel
                         and two in one gap, and one before the enable left
                         unapplied
mode_admission           every enable outcome but over total against the model,
                         busy while a rebalance holds freed units, also after
                         the channel picked for the move is disabled, cause 5
=======================  ========================================================

A write that reaches a channel page while the channel's visit is being set up
is seen by that visit only if it completed before the context read, and the
bench cannot see that read. So the ``mode_`` tests that time a write against
a visit keep both outcomes open. For each such write the model runs the
channel twice, once with the write seen by the visit of its round and once
with it seen by the next visit, up to the next open write, and the raw dumps
that arrived must equal one of the two. The outcome is then fixed, and the
whole run is compared as usual. A write that matches neither, such as a
carrier command that is lost or applied twice, fails the test. Two open
writes of one round, such as a carrier command and the slew written right
after it, are tried in all four combinations, and the slew must not be seen
by an earlier visit than the command.

In ``mode_reconfig_in_engine`` the channel's context is read a few dozen
cycles after the front-end edge that completes its block. The sweep must
switch from the earlier visit to the later one exactly once, and at least six
commands must fall in the 36 cycles after the switch, where the visit is in
the engine. A disable before the read stops that visit's dump, and one after
it lets the dump through with the old generation. No dump of a later round
may arrive.

``mode_admission`` never sees over total. It cannot be reached at the top
level, because the lock needs the quotas to add up to 376 quarter units or
less and the quota is checked first. The busy answers while client 1
rebalances, the dropped and replanned move, and the held units in COST all
come from the model's rebalancer.

``mode_live_fields`` and ``mode_slew_once`` also show that the prediction
changes when a write is moved to the next visit, or when a slew is applied
twice, not at all or 1/16 chip off, so the comparison could not pass with
such a fault. Raw dumps resolve the code phase only to about one channel
sample.

Hand-over into closed loop and lost intervals
---------------------------------------------

=======================  ========================================================
test                     what it shows
=======================  ========================================================
rel_handover_closed      a fine-frequency detection handed over to a disabled
                         closed-loop channel: the projection and every word the
                         hand-over wrote (RATE = 0 among them) against the
                         model, the first dumps bit-exact up to the loop's first
                         write, every commanded word of every interval against
                         the loop model seeded with the handed-over frequency,
                         and the pull-in against the loop model
rel_handover_ramp        the same into a channel whose last use was an open-loop
                         rate ramp, with the ramp's RATE still in the page before
                         the hand-over and 0 after it; the ramp's own dumps are
                         compared bit-exactly as well
rel_handover_late_loop   a closed-loop channel disabled while its loop update
                         waits behind the held intake, then a hand-over to the
                         same channel with the intake released at three points
                         around the hand-over's writes: every late loop write is
                         dropped and the new satellite's first dumps match the
                         model
rel_handover_refusals    a hand-over to an enabled channel (step 9, busy, nothing
                         written) and one over quota into a disabled closed-loop
                         channel (step 17, eight undo writes taken, every word
                         and RATE as before)
rel_lost_overrun         client 0's intervals lost while the loop engine's
                         intake is held: LOST_INTERVALS, cause 10 and ``irq_o``,
                         and the flag on the first tracking record after each
                         run of losses, while client 1 keeps every interval and
                         sees no count, cause or flag
rel_lost_reenable        a channel disabled and enabled again while an interval
                         of its old generation waits in the queue: no loss is
                         counted, the queued interval gives no record, and no
                         record of the new generation carries the flag
=======================  ========================================================

These tests watch the scheduler's command port through the connections of
``sx_top``. A log in the testbench pairs every command of the three lanes
with its answer, and since the executor runs one command at a time, the
order of the answers is the order in which the commands took effect. The
``own`` check replays that log through one model channel per channel and
requires the model's answer for every control write of the host, the loop
and the search: taken or stale, from the enable bit, LOOP[0] and the
generation as :doc:`scheduler` defines them. The same log gives the cycle of
each tenure's first loop write, so the bit-exact dump comparison of a
closed-loop channel stops at the first round that could have seen it, and it
counts the conditions each test needs (loop writes to a disabled channel,
those that land between the hand-over's first control write and its enable,
search writes to a closed-loop channel, undo writes).

The intake is held by forcing the flop behind ``in_ready_o`` of ``sx_loop``
from the testbench. That flop also gates the loop queue's own push, so both
sides of the handshake stop. The expected losses come from the records, not
from the hold's timing: with K = 1 every dump is an interval, and with K = 2
every dump at an even epoch whose partner arrived. An interval without a
tracking record up to the channel's last record is lost, and the count of
such intervals over client 0's channels must equal its LOST_INTERVALS.

The hand-over's expected words come from ``sx_ref_handover``, which projects
the detection of the result record with the formulas of :doc:`search` and
plays steps 9 to 17 on the page model. The loop check feeds the
discriminator outputs of each tracking record to ``sx_ref_loop`` and compares
the record's commanded frequency and code rate within the limits of the loop
unit bench (0.002 Hz plus 1e-7 of the frequency, 3 LSB). At K = 1 the loop
writes after the first interval, so the closed-loop tests compare only the
first dump bit for bit, while ``rel_handover_late_loop`` runs the new
satellite at K = 8 and compares six.

Each capture takes 8 ms of simulated time, so the closed-loop tests track the
new satellite for about 1.6 ms (17 intervals of 93 chips). That is too short
for the phase to settle from the arbitrary carrier phase that a hand-over
starts with (it writes phase 0), so they compare the mean phase error of the
last eight intervals with the loop model's trajectory from the measured start
errors, within 0.04 cycle, and do not require the lock flag. The code error
is fitted to the tap envelopes of the last twelve dumps, which gives about
the signal-to-noise ratio of the four 341-chip dumps that ``trk_pullin``
fits. It must stay within 0.05 chip of the model's decay and off the side
peaks, and the start errors must lie within the 0.2 chip and 15 Hz that
``trk_pullin`` starts from.

Invariant checkers
------------------

The scoreboard checks three invariants on every record.

* Every sample enters each enabled channel's epoch exactly once. The checker
  follows each channel's epoch count through its dumps, and every step must
  be one plus the dump's skipped count, which only an invalid dump after a
  span or a forward slew can carry. On a channel that slews, an invalid dump
  may also step by less, or back, because a backward slew drops the epoch in
  progress without counting it.
* All records of one tick carry one sample index. The checker groups each
  client's tick records by tick number and requires the sample index
  ``TICK_START + k TICK_PERIOD`` in all of them, one record per channel, and
  the model's latch in each (only the header when no visit computed the tick
  sample). It also requires one record for every channel that must be in the
  wait mask of a tick that has had four blocks to complete, and none for a
  channel that cannot be. The scheduler may issue tick ``k`` at any point
  between the end of batch ``k - 1`` and the post of the tick's block, so a
  channel enabled in that window, or disabled after its latch and before the
  batch was complete, may have a record or none. In tests without a tick, any
  tick record is an error. The tick tests require complete batches, so the
  check is never vacuous there.
* Nothing one client does changes the other's contexts, records or quota.
  The ``churn``, ``axi_slverr``, ``ring_window``, ``sys_slow_client`` and
  ``sys_isolation`` tests check the quiet client's records bit-exactly while
  the other churns, gets error responses, misconfigures its ring or lets it
  fill. ``sys_isolation`` also reads back the quiet client's pages, cost and
  channel states while the other works.

Planted faults
--------------

``dv/mutants/mutants.tsv`` lists one-line RTL faults drawn with
``dv/mutants/mutants.py draw`` (lines picked by ``shuf`` with a fixed random
source, half of them on control lines, operator from a fixed list). These are
deliberate test bugs. ``make mutants`` applies each one to a copy of the
repository, builds the row's test and runs it. A row counts as killed only
when the test fails on its own checks, assertions or cycle watchdog; a build
error or a wall-clock timeout is not a kill. Each unit's rows join CI once its
own tests pass.

A draw can be kept to some files or line ranges with ``--only FILE:FIRST-LAST``
(repeatable), for example to give a module its own rows or to keep off lines
that are being changed, and ``--first-id`` starts the new ids at a given
number. A surviving row stays in the table. It is answered by a stronger test,
or by an eqy proof of the mutated module against the original, listed in
``dv/mutants/equivalent.tsv`` with its reason.

The rows of the search, discriminator and loop units were run one unit at a
time with ``python3 dv/mutants/mutants.py run <unit> -j 2``, the runner of
``make mutants``, with these results.

=======  ====  ======  ==========  ======  ================================
unit     rows  killed  equivalent  waived  tests
=======  ====  ======  ==========  ======  ================================
search   9     8       0           1       search_unit, search_core_unit,
                                           search_fft_unit
disc     10    9       1           0       disc_unit, disc_sweep
loop     9     9       0           0       loop_unit
=======  ====  ======  ==========  ======  ================================

The last runs took 374 s (search) and 258 s (loop) of wall time on a
shared machine with a load average of 12 to 60, and 261 s (disc) beside one
synthesis and two simulations. Under a load
average above 60 the first search and loop runs took about 2,130 s each.
Most of a row's time goes into its testbench build. The search rows run
``search_unit`` four times and ``search_core_unit`` twice, and the disc row
M79 adds an eqy proof of 986 partitions.

The record path has five rows written by hand (M63 to M67), because the draw
picks lines across a whole unit and did not reach it. Each applies one
operator of the script's list to the credit check against MaxOutstanding,
the order-queue slot that lets the next burst be taken while the current one
is fetched, the engine-before-tick class mask, the RING_CTRL idle bit and the
tick record's wait behind a pending event. M66 sits among the last lines of
``sx_port_axi.sv``, where assertions get added, so the runner finds it by its
unique text once the line moves. M67 reads the event queue's valid flag
(``event_waiting``), which replaced the pending bit of the single event slot,
so its old and new text were renamed with the signal.

The ring overrun report has five more rows written by hand (M84 to M88) in
the same way. They cover the test for a void slot that still holds ``b0``
and the report strobe of the preparation, the slot of the second event that
enters an event queue in one cycle, the rule of one waiting ingest event,
and cause 3 for a report.

The ingest, corr, sched and port rows of this release gave the results
below. The ingest rows were run with ``python3 dv/mutants/mutants.py run
ingest -j 2``, as ``make mutants`` runs them. For the other three units the
scratch builds were too slow on the loaded machine, so we ran one row of
each bench the same way and every other row with the script's own steps and
checks, but starting from a copy of that first build. Only the C++ files whose
generated text had changed were then compiled again. M67 and M84 to M88 were
run later, one row at a time, through the runner's own ``run_one`` of
``mutants.py`` from scratch copies, with most objects from the compiler cache.
M84 and M85 were killed by ``corr_prep_unit``, and M67 and M86 to M88 by
``port_unit``. M89 was drawn with ``--only`` on the intake line that gives a
new interval its succession flag, and ``disc_unit`` kills it.

======  ====  ======  =================  =======  ======================
unit    rows  killed  proved equivalent  waived   not run yet
======  ====  ======  =================  =======  ======================
ingest  10    9       1 (M03)            0        0
corr    12    9       1 (M06)            0        2 (M09, M10)
sched   11    6       0                  1 (M17)  4 (M29, M34, M35, M36)
port    21    18      1 (M62)            0        2 (M12, M14)
total   54    42      3                  1        8
======  ====  ======  =================  =======  ======================

The times are wall-clock times of a build and a run, taken while the
machine's load average was between 12 and 95 on 8 cores. The ingest unit's
ten rows took 461 s at ``-j 2``. A scratch build and run took 1,232 s for a
corr row, 105 s for a ``corr_prep`` row, 1,291 s for a sched row and 3,040 to
3,057 s for a port row, with three port rows built side by side. With the objects
reused, a row took 33 to 1,015 s. ``make mutants`` now compiles the bench C++
through ccache where the machine has it (``.ci/run`` installs it), so a row
recompiles only the objects of the modules its fault changed. A disc row's
build took 40 s from scratch and 7 s from the cache on a quiet machine.

Coverage
--------

Coverage comes from the ``make test`` run itself, so the suite runs once.
``make test`` builds every bench with Verilator line and user coverage
(``--coverage-line --coverage-user``) into ``build/cov/<bench>``, and each test
that passes writes its counts to ``build/cov/data/<test>.dat``. A test that
fails, or passes without writing its counts, leaves no file. A single
``make build TB=<name>`` and the planted faults of ``make mutants`` keep
uninstrumented builds in ``build/<name>``.

``make coverage`` runs nothing. It merges the data files with
``verilator_coverage``, and ``dv/coverage/coverage.py`` counts the points of
every file under ``rtl/``. The report goes to ``build/cov/report.txt`` and the
annotated sources to ``build/cov/annotated``. A test in
``dv/known_issues.list`` is merged only when it passed. A known issue that
failed is left out and named in the report, because a failing test does not
show that the lines it reached work. Every other test of the list must have
a data file newer than its bench's build.

A point is one block of lines or one arm of an ``if``, ``case`` or ``?:`` at
one place in the source, so the branch figure is part of the line figure.
The instances of a module are summed, and a point counts as hit when any
instance reaches it. Testbench and model files are not counted. The cover
points are every ``cover property`` of the RTL (the ``SX_COVER`` macros of
``sx_assert.svh``) and of the bind files under ``dv/coverage``, and the report
lists each one with its file, line, name and hit count.

The target fails when a test of the list has no data or stale data, when
the merge or any other step cannot run, when the total after exclusions is
below 90%, when a cover point is never hit, or when an exclusion row no
longer matches the RTL (no point in its range). For a quick run,
``make coverage JOBS=3 TESTS="corr_unit sched_unit"`` builds those tests'
benches and runs them instrumented through ``dv/run_tests.py``, as
``make test`` does, and the figures then cover that subset only.

Cost in CI
~~~~~~~~~~

The counters make the benches bigger and the top-level runs slower. We built
and ran three benches both ways, the two builds of a bench one after the
other and the two runs of a test side by side, while other jobs kept the
machine's load average between 30 and 90 and its memory full. Wall times
meant little under that load (the kernel spent more time paging than
simulating), so the table gives the user CPU time from ``/usr/bin/time``,
which is the better guide to a quiet run.

=========================================  ==============  ============  =====
step                                       uninstrumented  instrumented  ratio
=========================================  ==============  ============  =====
``search`` build                           92 s            112 s         1.22
``search_unit`` run                        60 s            58 s          0.96
``top`` build, generated C++               21.3 MB         27.2 MB       1.28
``top`` build                              356 s           487 s         1.37
``epoch_edges`` run (``top``)              48 s            71 s          1.47
``sys_search_cancel_fft`` run (``top``)    258 s           421 s         1.64
=========================================  ==============  ============  =====

The plain ``search`` and ``top`` builds ran while the machine was paging
hard, which inflates their CPU times, so those two ratios understate the
cost of the counters, and the estimate below takes 1.5 for every build.
``search_unit`` and ``epoch_edges`` both counted five to six billion line
points, nine in ten of them in the RTL, so the count alone does not explain
why the first lost nothing and the second lost half
(``sys_search_cancel_fft`` counted 29 billion). The estimate below takes the
top-level ratios, because the top-level tests are most of the suite's time.

In an earlier and busier CI run of this release, ``make test`` took 38 minutes:
12 for the seventeen builds, one after the other, and 26 for the tests on
eight cores. ``make test`` now builds the top bench first on every core and
starts its tests, longest watchdog first, while the other benches build one
per core beside them, so only the top build stays on the serial path. A
schedule of that run's test times through the new runner gives 28 minutes
without counters, and 41 to 46 minutes with the top-level tests 1.47 to
1.64 times slower, the unit tests up to 1.3 times and the builds 1.5 times.
``.ci/run`` also runs ``make formal`` and ``make gls`` beside the suite,
which takes their few minutes off the serial path, and ``make coverage``
adds under a minute of merging. The README gives the time of the last full
CI run.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.tsv`` holds one row per excluded line range (file,
line or first-last, the text of the first line, reason). The rows are applied
when the figure is computed, and the RTL carries no coverage pragma. We only
exclude lines that no stimulus can reach. ``make coverage`` fails before it
merges anything when a row's first line does not carry the row's text (runs
of blanks count as one), so a row cannot slide onto other code when lines
above it move, and it fails after the merge when a row of an instantiated
file matches no coverage point.

=====================  ==========================================================
excluded               reason
=====================  ==========================================================
macro catalogues       ``kind_depth`` to ``best_kind`` in ``sx_ram_1p`` (lines
                       34-87) and ``sx_ram_1r1w`` (lines 36-58) are constant
                       functions of the macro build, evaluated at elaboration only
state-case defaults    the state case of ``sx_corr``, ``sx_corr_span``,
                       ``sx_sched_balance``, ``sx_disc_code``, ``sx_disc_update``,
                       ``sx_loop``, ``sx_loop_calc``, ``sx_search``,
                       ``sx_search_core``, ``sx_search_fft``, ``sx_search_fine``,
                       ``sx_search_refine`` and ``sx_search_handover`` names every
                       state that is ever assigned, so only an unused encoding of
                       the state register reaches its ``default`` arm
table defaults         the tables in ``sx_loop_log`` (log mantissa) and
                       ``sx_search_fft_twiddle`` list all 64 values of their
                       6-bit index
=====================  ==========================================================

With random initial state a combinational ``default`` arm can be evaluated
before reset is applied. The report lists such hits on excluded lines
separately, and they do not fail the target.

Results
~~~~~~~

The README gives the figures of the last run. Note that ``sx_ingest``,
``sx_sched`` and ``sx_top`` hold only instances and continuous assignments, so
they have no points. In ``sx_corr_lanes`` the arms of
``lane_multiple`` are never counted although they run on every setup, because
Verilator unrolls the lane loop and folds the case for each constant lane.

Cover points
~~~~~~~~~~~~

The test plan's corner cases and error cases are ``cover property``
statements. Most of them sit in bind modules under ``dv/coverage`` (one file
per bound module, ``sx_cover_<module>.sv``, each with its own ``bind``), so
the RTL keeps its line numbers. The benches list the bind files of the
modules that they instantiate. The points that were already ``SX_COVER``
properties of ``sx_sched_tick`` and ``sx_loop`` count as they are. A bind
module compiles to nothing without assertions (``SX_NO_ASSERT`` or
``SYNTHESIS``), and Verilator counts its points with ``--coverage-user``.

Each condition is written from the specification. The bind module reads
the ports and a few internal signals of the bound module, but it decides
the event on its own: the discriminator's case is recomputed from the tap
envelopes with the table of :doc:`disc`, an epoch end is read from the lanes
that open the next epoch, and the command port's writes are matched against
the visits that the bound scheduler has issued and not yet written back.

The tests named below hit each point in a ``--coverage-user`` build of the
benches with the plusargs of ``dv/tests.list``. A test that is not named may
hit a point as well, because only the tests listed here were run for this
table. The top-level build of that run still held the two ingest event
points in ``sx_cover_top`` on the same ingest output, so ``reset_fe`` is
named for the front-end restart from that binding.

============================================  ==========================  ====================================================
point                                         bound in                    tests
============================================  ==========================  ====================================================
Epoch ends on the first sample of a block     ``sx_corr``                 epoch_edges, mode_reconfig_in_engine and 3 more
Epoch ends on the last sample of a block      ``sx_corr``                 epoch_edges, overflow_short, corr_unit and 2 more
Peak between the right edge taps              ``sx_disc_code``            epoch_edges, disc_sweep, disc_corners and 12 more
Peak between the left edge taps               ``sx_disc_code``            epoch_edges, disc_sweep, disc_corners and 12 more
Peak beyond the right edge tap                ``sx_disc_code``            epoch_edges, disc_sweep, disc_sign and 10 more
Peak beyond the left edge tap                 ``sx_disc_code``            epoch_edges, disc_sweep, disc_sign and 9 more
ε met exactly                                 ``sx_disc_code``            disc_corners
Case 0 at N = 2                               ``sx_disc_code``            disc_corners, disc_unit
Case 1 at N = 2                               ``sx_disc_code``            disc_sweep, disc_corners, disc_sign and 1 more
Case 2 at N = 2                               ``sx_disc_code``            disc_sweep, disc_sign, disc_unit and 7 more
Case 3 at N = 2                               ``sx_disc_code``            disc_sweep, disc_corners, disc_sign and 7 more
Case 4 at N = 2                               ``sx_disc_code``            disc_sweep, disc_sign, disc_unit and 7 more
Case 5 at N = 2                               ``sx_disc_code``            disc_sweep, disc_corners, disc_sign and 12 more
Case 6 at N = 2                               ``sx_disc_code``            disc_sweep, disc_corners, disc_sign and 12 more
Case 7 at N = 2                               ``sx_disc_code``            disc_sweep, disc_sign, disc_unit and 9 more
Case 8 at N = 2                               ``sx_disc_code``            disc_sweep, disc_sign, disc_unit and 5 more
Case 9 at N = 2                               ``sx_disc_code``            disc_sweep, disc_corners, disc_sign and 8 more
Case 10 at N = 2                              ``sx_disc_code``            disc_sweep, disc_corners, disc_sign and 2 more
Case 0 at N = 3                               ``sx_disc_code``            disc_corners, disc_unit
Case 1 at N = 3                               ``sx_disc_code``            disc_sweep, disc_corners, disc_sign and 1 more
Case 2 at N = 3                               ``sx_disc_code``            epoch_edges, disc_sweep, disc_sign and 5 more
Case 3 at N = 3                               ``sx_disc_code``            epoch_edges, disc_sweep, disc_corners and 4 more
Case 4 at N = 3                               ``sx_disc_code``            epoch_edges, disc_sweep, disc_sign and 3 more
Case 5 at N = 3                               ``sx_disc_code``            epoch_edges, disc_sweep, disc_corners and 10 more
Case 6 at N = 3                               ``sx_disc_code``            epoch_edges, disc_sweep, disc_corners and 9 more
Case 7 at N = 3                               ``sx_disc_code``            epoch_edges, disc_sweep, disc_sign and 3 more
Case 8 at N = 3                               ``sx_disc_code``            epoch_edges, disc_sweep, disc_sign and 4 more
Case 9 at N = 3                               ``sx_disc_code``            epoch_edges, disc_sweep, disc_corners and 5 more
Case 10 at N = 3                              ``sx_disc_code``            disc_sweep, disc_corners, disc_sign and 1 more
Case 0 at N = 4                               ``sx_disc_code``            disc_corners
Case 1 at N = 4                               ``sx_disc_code``            disc_sweep, disc_corners, disc_sign and 1 more
Case 2 at N = 4                               ``sx_disc_code``            disc_sweep, disc_sign, disc_unit and 5 more
Case 3 at N = 4                               ``sx_disc_code``            disc_sweep, disc_corners, disc_sign and 6 more
Case 4 at N = 4                               ``sx_disc_code``            disc_sweep, disc_sign, disc_unit and 4 more
Case 5 at N = 4                               ``sx_disc_code``            disc_sweep, disc_corners, disc_sign and 8 more
Case 6 at N = 4                               ``sx_disc_code``            disc_sweep, disc_corners, disc_sign and 8 more
Case 7 at N = 4                               ``sx_disc_code``            disc_sweep, disc_sign, disc_unit and 3 more
Case 8 at N = 4                               ``sx_disc_code``            disc_sweep, disc_sign, disc_unit and 4 more
Case 9 at N = 4                               ``sx_disc_code``            disc_sweep, disc_corners, disc_sign and 5 more
Case 10 at N = 4                              ``sx_disc_code``            disc_sweep, disc_corners, disc_sign and 1 more
BPSK(1) channel tracked                       ``sx_tb_ctl_if`` (bench)    trk_pullin
BOC(1,1) channel tracked                      ``sx_tb_ctl_if`` (bench)    trk_pullin
CBOC channel tracked                          ``sx_tb_ctl_if`` (bench)    trk_pullin
TMBOC channel tracked                         ``sx_tb_ctl_if`` (bench)    trk_pullin
FREQ_LO written, block in the engine          ``sx_sched``                sched_unit
FREQ_HI written, block in the engine          ``sx_sched``                mode_reconfig_in_engine, sched_unit
RATE written, block in the engine             ``sx_sched``                sched_unit
CODE_RATE written, block in the engine        ``sx_sched``                sched_unit
SLEW written, block in the engine             ``sx_sched``                sched_unit
TRACK written, block in the engine            ``sx_sched``                sched_unit
LOOP written, block in the engine             ``sx_sched``                sched_unit
LOOP_BW written, block in the engine          ``sx_sched``                sched_unit
Loop control write, block in the engine       ``sx_sched``                sched_unit
Disable, block in the engine                  ``sx_sched``                mode_reconfig_in_engine, sched_unit, sys_isolation
Search cancelled while queued                 ``sx_search``               search_unit, sys_isolation
Search cancelled in the capture               ``sx_search_core``          search_core_unit, search_core_tap56
Search cancelled in the grid                  ``sx_search_core``          search_core_unit, search_core_tap56
Search cancelled in the refinement            ``sx_search_core``          search_core_unit, search_core_tap56
Search cancelled in the fine pass             ``sx_search_core``          search_core_unit, search_core_tap56
Search cancelled in the fine-frequency stage  ``sx_search``               search_unit, sys_search_cancel_fft
Search cancelled in the FFT butterflies       ``sx_search_fft``           search_unit, search_fft_unit, sys_search_cancel_fft
Search cancelled in the FFT peak scan         ``sx_search_fft``           search_fft_unit
Search cancelled in the hand-over             ``sx_search``               search_handover_cancel
FIFO overflow gap while channels track        ``sx_top``                  overflow_short, sys_tick_span
Epoch across a gap dumped invalid             ``sx_corr``                 overflow_short, reset_fe, corr_unit and 2 more
Error: FIFO overflow                          ``sx_ingest``               ingest_saturation
Error: front-end reset                        ``sx_ingest``               ingest_saturation, reset_fe
Error: time-base break                        ``sx_ingest``               ingest_saturation
Error: ring overrun, block treated void       ``sx_corr_prep``            overflow_short, corr_unit, sys_tick_span
Error: accumulator saturation                 ``sx_corr``                 corr_unit
Error: interval lost to full entries          ``sx_disc_intake``          disc_unit, rel_lost_overrun
Error: stale command dropped                  ``sx_sched``                sched_unit
Error: enable over quota                      ``sx_sched``                sched_unit, mode_admission
Error: enable over total                      ``sx_sched``                sched_unit
Error: enable busy                            ``sx_sched``                mode_reconfig_in_engine, sched_unit, mode_admission
Error: enable not locked                      ``sx_sched``                sched_unit, mode_admission
Error: job refused                            ``sx_port``                 port_unit, sys_isolation
Error: queue full                             ``sx_search``               search_unit, sys_isolation
Error: write outside client 0's partition     ``sx_port``                 port_unit
Error: write outside client 1's partition     ``sx_port``                 port_unit
Error: read outside the partition             ``sx_port``                 port_unit
Error: write to a locked register             ``sx_port``                 port_unit
Error: job cancelled, in its record           ``sx_search``               search_unit, sys_search_cancel_fft and 1 more
Error: hand-over refused, in its record       ``sx_search``               search_unit
Error: record dropped (FIFO or ring full)     ``sx_port``                 port_unit, axi_slverr, sys_isolation
Error: AXI write error                        ``sx_port``                 port_unit, axi_slverr, sys_isolation
Error: loss of lock                           ``sx_loop`` (RTL)           loop_unit
Core reset alone in mid-traffic               ``sx_top``                  reset_core
Front-end reset alone in mid-traffic          ``sx_top``                  reset_fe
Tick with a span in its mask                  ``sx_sched``                sched_unit, sys_tick_span
Tick with a disable in its mask               ``sx_sched_tick`` (RTL)     sched_unit
Tick with a hand-over in its mask             ``sx_sched``                sched_unit
============================================  ==========================  ====================================================

Some conditions need a word. The peak of an interval lies *between the edge
taps* when the two edge taps of one side are the two largest envelopes of
the array, and *beyond the edge* when the largest envelope is at the edge tap
and the virtual correlator outside the array (``U_vR`` or ``U_vL``) is at
least the tap inside it, because the envelope then still rises at the edge.
*ε met exactly* is ``64 U_t = eps U_max`` with ``U_t`` not zero. An epoch
ends on the first sample of a block when lane 0 alone closes it in the
first compute cycle of a full-rate visit, and on the last sample when a
full-rate visit closes its epoch with no boundary inside the visit. A write
is *in the engine* when the scheduler takes it on its command port while the
channel has a visit issued and not yet written back. The four correlation
shapes are not visible in the RTL, which tracks CBOC and TMBOC through the
BOC(1,1) replica, so ``sx_cover_signal`` is bound into the bench's control
interface and counts a shape once a closed-loop channel of that shape has
passed the ``trk_pullin`` checks.

The ring overrun of the Errors table has two halves. The engine treats a
block that the ring overwrote as void (``RingOverrun``, hit in
``overflow_short`` and ``corr_unit`` when a posted block is overwritten
before its visit). The preparation also reports the block, and the ports
post it to both clients as the event of kind 4 that :doc:`interface` lists.
The report has no point of its own in this table. It is checked by
``corr_prep_unit`` (the once-per-block rule, across the 32-bit block wrap
too), ``port_unit`` (the event records and cause 3) and
``sys_ring_overrun`` (the whole path). The new test ``search_handover_cancel`` cancels six
detecting hand-over jobs before the first command, among the reads, among
the writes and just before the enable, and checks the command log, the undo
of every write made, the first step not issued in the record and the
channel's words. The ``disc_corners`` test now sends an all-zero interval at
every ``N``.

Formal proofs
-------------

``make formal`` runs SymbiYosys on every ``dv/formal/<name>/<name>.sby`` and
fails unless each proof ends in a pass. A bounded or undecided result, a
counterexample, a crash or the 20-minute timeout all count as failures. Each
harness drives the design from free inputs, asserts one reset in its first
steps and none after it, and writes its properties as immediate assertions,
because ``read_slang`` takes no longer concurrent properties. The same
properties run as concurrent assertions in the RTL (or in a checker), so
every Verilator simulation checks them as well. Each harness also asserts
induction invariants that tie the design's registers to the harness's own
counters. They are proved with the rest and are listed with each proof.

==============  ==================  ===============  ============  =========  ========
proof           design              mode             engine        wall time  CPU time
==============  ==================  ===============  ============  =========  ========
``fifo``        ``sx_fifo``         prove, k=12      smtbmc yices  1 s        1 s
``afifo``       ``sx_afifo``        prove, k=20      smtbmc yices  4 s        4 s
``budget``      ``sx_sched_cmd``    prove, k=3       smtbmc yices  31 s       32 s
``lanes``       ``sx_sched_lanes``  prove            abc pdr       2 s        2 s
``ring``        ``sx_port_axi``     prove, k=6       smtbmc yices  51 s       52 s
``wdrr``        ``sx_search_wdrr``  prove, k=2       smtbmc yices  25 s       25 s
``wdrr_reach``  ``sx_search_wdrr``  cover, 24 steps  smtbmc yices  29 s       29 s
``wdrr_wait``   ``sx_search_wdrr``  prove, k=2       smtbmc yices  63 s       63 s
==============  ==================  ===============  ============  =========  ========

The seven proofs are unbounded, and ``k`` is the induction length.
``wdrr_reach`` is a cover run, which passes only when every cover statement
is reached within its 24 steps. All times come from one ``make formal`` run
while the machine's load average was 5 to 8 on 8 cores, and the CPU times
are the process times that sby reports. Each proof runs on one core. Under
a load average of about 50 an earlier run took 305 s for ``budget``.

``fifo`` proves that ``sx_fifo`` at a depth of three loses, duplicates and
reorders nothing and that its count matches its contents. The ordering
checker ``sx_fifo_order_check`` watches one push chosen by the solver and
requires that exactly that entry leaves at the matching pop. The same
checker, with its properties written as concurrent assertions, runs in the
``fifo`` testbench on every ``2^(w+1)``-th push of each configuration.

``afifo`` takes ``sx_afifo`` at a depth of four and a width of three bits
with ``multiclock on``. Each flop samples on its own clock, and the solver
chooses the edges of both clocks in every step, so every ratio and phase of
the two clocks is covered, including bursts of one clock between two edges
of the other. The synchronizers are modelled without metastability. The
harness counts pushes on the write clock and pops on the read clock, and the
solver picks one push number to watch. The proof shows that:

* The pop with the watched number returns the watched data, so no entry is
  lost, repeated or reordered.
* The read side never offers an entry that was not written, and the write
  side never accepts one while the FIFO holds four.
* Each pointer moves by at most one step per edge of its own clock and then
  flips exactly one Gray bit.
* The copy of each pointer after its synchronizer flips at most one bit per
  step it has moved since the previous edge of its clock, trails its source
  by at most four steps and never runs ahead of it.

Note that a synchronized copy can move several steps in one edge when its
source clock is the faster one, so one bit per edge does not hold there. In
the ingest the read clock is the faster one, so the copy of the write
pointer moves one step at a time. The RTL carries the same checks as
``RdCopyOneBitPerStep``, ``WrCopyOneBitPerStep``, ``RdCopyTrails``,
``WrCopyTrails``, ``RdHeadInOrder`` and ``RdNoPopBeyondPushes`` beside the
existing pointer checks. The order check there stamps each slot with the
number of the push that wrote it.

``budget`` proves admission on the executor ``sx_sched_cmd`` with its lanes,
its ``sx_sched_budget`` and both rebalancers, at the full 128 channels.
Commands, context words, limit results, rounds, short visits, writebacks and
the in-engine mask are free. The partition is free until the lock and fixed
after it, and the quotas are not limited to 376 together, so the total check
is proved on its own rather than through the port's lock check. The proof
shows that each client's cost never exceeds its quota and that the total,
and the sum of the two costs, never exceeds 376 quarter units. The induction
needs the fact that a client's cost equals the cost of its enabled channels
plus its held charge, which is also proved, and runs in every simulation as
``CostMatchesChannels`` in ``sx_sched_budget``. The quota checks run as
``Client0WithinQuota`` and ``Client1WithinQuota`` in ``sx_sched_cmd`` and
the total as ``TotalWithinBudget``.

To keep the proof under a minute, commands name only channels 0 to 3, and
the harness proves that no other channel is ever enabled. The channel split
is free, so those four channels can belong to either client in any mix. The
full-size proof with commands to all 128 channels passed its base case but
had not finished its induction step after 11 minutes with yices or 17 with
bitwuzla, so it is not part of ``make formal``.

``lanes`` proves, on ``sx_sched_lanes`` with the executor's take free, that:

* A command held in a lane is granted at the latest on the fourth take after
  it was accepted, and a command waiting in front of a full lane is accepted
  within the same four takes.
* Some lane is eligible whenever a lane holds a command, so the executor is
  never offered nothing while commands wait.
* A grant never passes an older held command to the same channel, where
  commands accepted in one cycle count as host, then loop, then search.

The bound follows from the round robin. When a command is accepted, at most
two older commands are held, and both must be granted before it only when
they name its channel. Each grant moves the pointer to the granted lane, so
after the older commands have gone the other lanes can pass it once each.
With the executor taking a command in every cycle in which one is eligible,
four takes are four cycles. The solver finds a trace in which three takes
are not enough, so the bound is tight. The checks run in simulation as
``LaneServedInTime``, ``HeldCommandEligible`` and ``NoPassingSameChannel``.

``ring`` proves the record ring of ``sx_port_axi`` at its full size: two
clients, 40 bursts outstanding per client (``MaxOutstanding``), 32-bit ring
pointers and every RING_SIZE from 0 to 20. The module has no parameters, so
nothing is reduced. Record heads, ring registers, weights, restart requests
and both ready signals are free. The harness's subordinate answers any burst
whose address it has taken, in order per AWID and in any order between the
two IDs, with OKAY, SLVERR or DECERR at any time, and holds a response until
its handshake. It may answer before the burst's last beat, which AXI4
forbids, so every response order that AXI4 allows is covered. Software is
assumed to keep its side of the contract: ring registers change only in the
cycle after their write, RING_BASE and RING_SIZE only while the ring is
disabled and idle, and RING_RDPTR only forward and never past RING_WRPTR.
The solver picks one burst at its address handshake and the harness follows
it to its response. The proof shows that:

* Each OKAY of a running ring moves RING_WRPTR by exactly one, and nothing
  else moves it.
* The watched burst's response finds RING_WRPTR at the watched burst's own
  slot, so the ring commits in order. Every earlier burst of the client has
  committed and no later one has.
* The first error response halts the ring two cycles after its handshake.
  From then on nothing commits, and no burst of the client is granted from
  the cycle of the error's handshake on. The halt ends only after a restart
  request, once nothing of the client is outstanding.
* No address of a client's ring is sent again while the watched burst to it
  waits for its response, so no slot is issued twice while outstanding.

The induction invariants tie the credits to the bursts in flight at the
subordinate, tie the response register to the last handshake, keep the
distance from RING_WRPTR to the issue pointer equal to the credits in use
while the ring runs, keep RING_RDPTR behind RING_WRPTR, and place the
watched burst at RING_WRPTR plus the responses ahead of it. The properties
run in simulation as ``CommitOldestInFlight``, ``NoSlotIssuedTwice``,
``ErrorHalts``, ``NoCommitAfterError``, ``NoGrantAfterError`` and
``RestartOnRequest`` in ``sx_port_axi``, where the pointers of all bursts in
flight are kept in order rather than one watched burst.

The proof found one bug. A restart request in the cycle in which the restart
took effect left the request pending, so the next error halted the ring only
until its last response was back and the ring then restarted without a
request. The restart now clears a pending request first.

``wdrr`` proves ``sx_search_wdrr`` at its full size, with 36-bit deficits
and any weights from 0 to 255, held after the lock. Queues, the ``more``
flag, prices up to one maximal job and job lengths are free. One job runs at
a time: picks come only between jobs, a job's stages start from the third
cycle after its grant while its remaining price covers them, and it ends
once. No job is queued in the first four cycles, while the weights reach the
quanta. The harness models each deficit from the rules in :doc:`search`
with plain adds and a multiply, and the proof shows that:

* Every pick follows the rules. The client not served last is offered the
  turn first, and only a backlogged client whose deficit is not negative is
  served.
* When an idle client pays off debt while no backlogged client qualifies,
  the backlogged clients gain their quantum in the same cycle.
* Every deficit equals the model's in every cycle, so the carry-save quanta
  and the carry-select adds are exact, and the quanta are the weights times
  133,543,205.
* No deficit falls below minus one maximal job (133,543,205 cycles) or
  reaches 256 maximal jobs, so none wraps.

The induction invariants tie the job in service to the last grant and to the
RTL's price registers, and keep a job's refund below its charge. The pick
rule and the debt bound run in simulation as ``GrantNotInDebt`` and
``DebtBounded`` in ``sx_search_wdrr``, and the quantum as the upper bound as
``CreditBounded``.

The proof found one bug. The pay-off of an idle client added its quantum and
tested the sign of the sum, which wraps in 36 bits for a client of weight
129 or more that holds enough credit, for example after it cancelled its
queued jobs. Such a client was left with up to 4.6 maximal jobs of debt
instead of none. The pay-off now keeps the sum only for a client in debt.

``wdrr_wait`` proves the wait bound of ``sx_search_wdrr``. ``make formal``
runs it at a reduced size, and ``make formal-full``, which stays outside CI,
at the full size. From the rules, while client ``c`` is backlogged and waits, the other
client ``o`` is granted only while its charges less its refunds since the
wait began are below its quantum ``q_o = w_o x 133,543,205``, so ``c`` is
served before ``o`` has been charged ``(w_o + 1) x 133,543,205`` cycles. That
is weaker than the requirement of one maximal job: at weights 3:1 a weight-1
client can wait for four maximal jobs of the other client's work (see the
known issues).

The harness runs the ``wdrr`` harness inside it, with its environment, its
deficit model and its invariants, and passes the size parameters of the
round robin down to both. At the defaults the parameters are the search
package's constants, so the RTL is the same as in the product. The sby
files set the reduced sizes of the table below. The weights are free from 0
to 255 at every size, so the quanta always run from one to 255 maximal
jobs.

=================  ===============  ===============  ===============
parameter          full size        reduced size     ``wdrr_reach``
=================  ===============  ===============  ===============
``CostW``          27               6                3
``PassCostW``      17               4                2
``DeficitW``       36               15               12
``MaxJobCost``     133,543,205      50               7
``JobPrice``       200              4                1
``RefineSetup``    250              3                1
``FinePrice``      83,140           20               3
make target        ``formal-full``  ``formal``       ``formal``
=================  ===============  ===============  ===============

Client ``c`` waits in every cycle that follows one in which it was
backlogged and not granted. The harness counts ``o``'s charges less its
refunds from the first cycle of the wait and clears the count when the wait
ends, so the charge of a job granted to ``o`` just before the wait is not
counted, but its refund is. The proof shows that, while ``c`` waits:

* ``o`` is granted only while the count is below ``q_o``.
* The count stays below ``q_o`` plus one maximal job.

The induction follows the argument in :doc:`search`, and its invariants are
proved with the rest. No deficit reaches its quantum, because a quantum is
gained only in debt. While ``c`` waits and was the client served last, the
count is zero. While ``c`` waits in debt, no quantum round has come since
the wait began, so ``o``'s deficit and the count add up to less than
``q_o``. A refund takes at most one maximal job off the count. The two
properties run at the full size in every simulation as
``PassedBelowQuantum`` and ``WaitWithinBound`` in ``sx_search_wdrr``, which
keep the same count.

``wdrr_reach`` runs the same harness in cover mode at the smaller size of
the table and passes only when every cover statement is reached within 24
steps. It reaches a grant of ``o`` at a count of ``q_o - 1`` and a count of
``q_o`` plus one maximal job less one, so neither bound can be lowered for
the weight that the solver picked. At the size of ``wdrr_wait`` the cover
run had reached none of its statements after 11 minutes, at step 20.

At the full size the induction step takes longer than ``make formal``
should wait. ``make formal-full`` runs it with bitwuzla at k=2, where it
passed in 481 s (457 s of CPU time) under a load average of about 10. With
yices it had not finished after 28 minutes. At 9-bit costs, a maximal job
of 500 and 18-bit deficits the proof, run by hand with the harness
parameters overridden, passed in 226 s on a quiet machine but had not
finished after 11 minutes under a load average of about 25. ``make formal``
therefore keeps the 6-bit size, to stay well inside its timeout on a busy
machine. abc pdr, tried first at 3-bit costs on an earlier form of the
harness, had settled 28 of its 61 assertions after 20 minutes.

We checked that every proof can fail by planting a fault in a copy of the
RTL and running the proof on it. Each fault below ended in a failed or
undecided proof, which ``make formal`` reports as a failure.

=========  ============================================================  =================
proof      planted fault                                                 result
=========  ============================================================  =================
afifo      binary write pointer sent across instead of Gray              counterexample
afifo      full compare with the top pointer bit only                    counterexample
afifo      empty flag computed from the read pointer before its step     counterexample
afifo      read data taken from the next slot                            counterexample
budget     quota check passes four quarter units over the quota          induction fails
budget     total check passes four quarter units over 376                induction fails
budget     held charge never released from the cost                      induction fails
budget     decimated disable releases its charge and holds it as well    induction fails
lanes      round-robin pointer never advances                            counterexample
lanes      same-channel blocking removed                                 counterexample
lanes      lanes filled in one cycle aged search first                   counterexample
lanes      service bound lowered to three takes                          counterexample
ring       OKAY commits while the ring is halted                         counterexample
ring       full test against a ring twice the size                       counterexample
ring       restart request kept through the restart (the old RTL)        counterexample
wdrr       idle pay-off keeps a wrapped sum (the old RTL)                induction fails
wdrr       turn offered first to the client served last                  induction fails
wdrr       no quantum round at a pay-off (the old rule)                  induction fails
wdrr_wait  no quantum round at a pay-off (the old rule)                  induction fails
wdrr_wait  idle client gains its quantum at every pay-off                induction fails
wdrr_wait  quantum round at a pick for client 0 only                     induction fails
wdrr_wait  charge at the grant not taken off the deficit                 induction fails
=========  ============================================================  =================

The budget faults need an enable of about twenty cycles before they show, so
the three-step induction reports them as undecided. A bounded run of 26
steps found the over-quota enable of the first fault as a real trace at step
22. The ring faults were run as bounded runs of 16 and 24 steps with the
same harness, which found traces at steps 11, 8 and 17. The ``wdrr``
induction is two steps long, which the first cycles after reset already
fill, so all three of its faults show up in the induction step. The
``wdrr_wait`` faults also break the deficit checks of the ``wdrr`` harness
inside it, which fail first. Bounded runs of 40 steps with those checks and
the induction invariants removed found the wait bound itself broken for the
first three, with ``o`` granted at a count of ``q_o`` or more, at steps 13,
13 and 14. The fourth leaves both clients uncharged, so neither waits for
long, and its bounded run found no break of the bound in 40 steps. The
proof fails on it through the deficit checks.

Gate-level simulation
---------------------

``make gls`` runs the ingest bench on the synthesized ``sx_ingest``. It runs
the synthesis step of the flow with ``syn/config.mk``, which writes the
netlist to ``build/synth/results/asap7/sx_ingest/base/1_2_yosys.v``, builds
that netlist into the ``ingest`` testbench under Verilator and runs
``ingest_unit``, ``ingest_unit_s2`` and ``ingest_saturation`` with the
plusargs, seeds and pass rule of ``make test``. The bench instantiates
``sx_ingest`` by name, and its struct signals connect to the netlist's flat
ports as they are, without a wrapper. The netlist carries none of the RTL's
assertions, and only the bench's own checks run. The target fails when a
test fails or when a tool or the cell models are missing.

The combinational cells come from the platform's ``verilog/stdcell`` models
(the RVT files, ``dff.v`` and ``empty.v``). We leave out its SEQ file and use
``dv/gls/asap7_seq_cells.v``, written from the ``ff`` groups of the Liberty,
because Verilator evaluates the library's UDP flops so that a flop takes the
value its neighbour launches on the same edge. A two-flop reset synchronizer
then releases after one edge, and the FIFO delivers entries it never wrote.
The platform's ``fakeregfile_128x64.v`` has the pins of a one-port RAM and
ORs the write data into the word, which does not match the macro's LEF and
Liberty, so the ring macros use the model in ``dv/tb/ram_macro``.

Verilator has two states, and its random initial state stands in for X. The
same target therefore also runs ``dv/gls/tb_ingest_reset_x.sv`` on the
netlist in Icarus, with the platform's cell models as they are (Icarus runs
their UDP flops correctly). Every flop starts at X. The bench holds both
resets, releases the core reset and then the front-end reset, and feeds 300
samples. In reset it expects ``fe_accept_o`` and every strobe low and the
counter, tags and void flags at zero. From then on every strobe, the time
base and the post and event payloads must be known in every core cycle, and
at the end the counter must equal the samples taken, with one post per
complete block and one tap sample per four samples.

Every tap sample must be known as well. The running sum of the decimation,
``dec_sum_q``, is reset for this reason. Before it was, the group-position
mask in front of it was merged into the adder's carry logic by synthesis, and
the four-state cells carried its X into the tap samples although the value
was right for every 0 and 1 start.

========================  ==========  ==========================================
test                      simulator   result
========================  ==========  ==========================================
``ingest_unit``           Verilator   pass
``ingest_unit_s2``        Verilator   pass
``ingest_saturation``     Verilator   pass
``ingest_reset_x``        Icarus      pass
========================  ==========  ==========================================

From a clean tree ``make gls`` took 3 minutes 12 seconds with the machine's
8 cores at a load of about 14 (synthesis 30 s, the Verilator build 41 s,
``ingest_saturation`` 113 s beside the other three), and 5 minutes at a load
of about 23. To show that the runs can fail on the netlist itself, we tied
the asynchronous reset of one bit of the sample counter (``count_o[5]``) high
in a copy of the netlist. ``ingest_unit`` failed on it in its snapshot tap
checks, and ``ingest_reset_x`` found the counter unknown in reset.

Not yet verified
----------------

The tick tests place their enables and disables in whole blocks around a
tick. The scheduler issues a tick two cycles after the post of the block
before the tick's block, and the ports do not show that post to the cycle, so
a channel enabled within a few hundred cycles of it is accepted with a record
or without one. No test pins down the exact cycle of the issue.

LOST_INTERVALS saturates at 0xFFFF_FFFF, which no top-level test reaches, so
only the port bench checks the saturation. The top-level lost-interval
tests provoke losses only by holding the loop engine's intake from the
testbench, because the loop engine takes intervals far faster than the
discriminator can finish them. The closed-loop hand-over tests run about 1.6 ms
past the start block and show the phase following the loop model, not phase
lock.

The record ring's commit order and halt are proved, but the rest of the
record path, the command port and the job queues are checked by simulation
only.
