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
                  visits, windows)
``sched``         ``sx_sched``; the bench plays the engine and checks admission,
                  rounds, pending bits, loop-mode drops, generations, moves
                  with their short visits, read-modify-writes, and the tick
                  issue, skip, wait mask, tick visits, store and batches
``loop``          ``sx_loop`` around a simulated carrier and code; the bench plays
                  the discriminator, the divider, the command lane and the port,
                  and checks every command and record against a double-precision
                  loop model
``port``          ``sx_port``; register map, SLVERR cases, record formats, rings,
                  search lane, engine record inputs and the AXI4 manager under
                  backpressure and slow responses; tick registers, and tick
                  batches of both clients from a model of the tick latch store
                  at peak dump load, with every tick record checked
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
                  alignment, restarts, overrun, an aligned burst of 95 channels,
                  a reset in mid-traffic and a code sweep against the method in
                  real arithmetic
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

=====================  ==========================================================
test                   what it shows
=====================  ==========================================================
bpsk_boc_e2e           a BPSK(1) and a BOC(1,1) channel from the front-end port
                       to raw dump records in memory, bit-exact
multi_round            several channels of both clients in one round
epoch_edges            epochs ending on the first and on the last sample of a block
overflow_short         FIFO overflow in mid-epoch (core clock stopped), one span,
                       later epochs valid and on time
overflow_long          the same with a gap longer than the 4,096-sample ring
valid_low_gap          ``fe_valid_i`` low for 1,000 cycles counts as missing samples
rate_ramp_slew         frequency ramp over many visits, a slew applied once, a slew
                       followed by a code-rate write, a rate write that keeps the
                       running frequency
e1_l1c_1ms             Galileo E1 and L1C pilots dumping every 1 ms with secondary codes
reset_core, reset_fe   each reset alone in mid-traffic, with an access or a sample in
                       the first cycle after it
random_init            short end-to-end run from a random initial state
axi_backpressure       heavy random backpressure on the manager, ring wrap
axi_slverr             an error response halts one client's ring only
ring_window            a client cannot point its ring into the other's memory window
full_load              exactly 94 units of full-rate and decimated channels of both
                       clients, latency of every dump against its target
churn                  bulk decimated disables and full-rate enables by one client
                       while the other tracks at full quota, latency on every dump
trk_pullin             BOC(1,1), CBOC and TMBOC pilots and a BPSK(1) channel pull
                       in from code and Doppler errors in closed loop and stay
                       locked through Doppler-rate ramps, never on a side peak
trk_lol                loss of lock of one client's satellite reaches that client
                       alone, as an event record and its interrupt
trk_burst              95 visits per round with every channel dumping every 32
                       chips, no dump or interval lost
trk_reenable           disable and re-enable in closed loop, the new generation's
                       dumps match the model until its own first loop update
sys_burst_latency      94 units with every channel dumping in one round, raw
                       records, a 500-cycle write response and random AW and W
                       backpressure: nothing dropped and every dump on time
sys_slow_client        client 1's ring answers after 2,000 cycles while client 0
                       runs its peak load at 500 cycles and drops nothing
sys_error_outstanding  an error response with several bursts outstanding halts
                       the ring at the last OKAY, and a restart writes on from it
sys_ring_last_slot     a 16-record ring filled to its last slot with bursts in
                       flight and slow responses, no unread record overwritten
sys_slew_freq          a slew and a frequency write before one visit, a frequency
                       write one visit after a slew, and sixteen slews between
                       two visits of a decimated channel
sys_isolation          client 1 cycles enables, fills its ring and gets error
                       responses while client 0's pages, quota, states and
                       records are checked throughout
sys_loop_words         the interval offset in TRACK, LOOP and LOOP_BW with and
                       without reserved bits, and host control writes dropped
                       in closed loop and taken again in open loop
sys_search_handover    a detection handed over to a channel that then tracks
                       (checked against the satellite and bit-exactly against
                       the model), and a second one refused by the spent quota
sys_search_cancel_fft  a fine-frequency job cancelled inside its FFT, timed
                       from an identical job on the same snapshot
sys_search_fairness    one client fills its queue, cancels and resubmits,
                       resubmits after each result and cycles enables, while
                       the other queues a job from idle: that job starts next
                       and the share of search time is one half
sys_search_fair200     client 1 floods its queue and cycles enables while client
                       0 keeps three jobs queued, all asking to reuse the
                       snapshot: client 0's share of search time over its 200
                       jobs at weights 1:1, its start delays, every pick against
                       the round robin rules, every capture against the tag, and
                       every window against a planted satellite
sys_search_fair200_w3  the same at weights 1 (client 0) and 3 (client 1)
sys_tick_basic         ticks of both clients at 1 ms and 1.5 ms over full-rate and
                       decimated channels, a start in the past, an empty wait
                       mask, the tick register rules and the tick cause once
                       per batch
sys_tick_decim         one satellite on a full-rate and two decimated BPSK(1)
                       channels: the tick code phases agree within 0.002 chip
                       and differ by exactly the 3/8-step correction when the
                       decimated channel is not centred on its samples
sys_tick_peak          ticks of both clients in the round where every channel
                       dumps, at 94 units with a 500-cycle write response;
                       every tick record arrives and no record is dropped
sys_tick_span          a FIFO overflow across one client's tick and just before
                       the other's: both ticks have only invalid records, and
                       the next ones only valid records
sys_tick_churn         disables one block before a tick, in its block and one
                       block after, enables just before the tick enable and
                       just after the issue, a re-enable and a search
                       hand-over: records exactly for the wait mask
=====================  ==========================================================

At the top level the two clients take turns, so every search job captures
its own 8 ms snapshot and takes about 8.2 ms of simulated time.
``sys_search_fairness`` therefore runs the flooder's first job and the job
the other client queues from idle during it, and its share is only good to
the difference of the two job lengths. The 200-job figures for both weight
settings come from the ``search_unit`` bench, whose datapath stand-in does
not capture.

``sys_search_fair200`` and ``sys_search_fair200_w3`` time each job from the
previous result record of either client to its own, so the share does not
rely on the engine's cost accounting. Since every job captures, 200 jobs of
client 0 need about 3.3 s of simulated time. The test list runs them for
19 ms of flooding (``+fair_ms``), which gives one job of each client and
fails the job count. ``+fair_ms=4500 +limit_us=4600000`` runs the whole
measurement, which takes about 20 hours of wall time.

``sys_search_fair200_cancel`` (weights 1:1) and ``sys_search_fair200_cancel_w3``
(weights 3 for client 0 and 1 for client 1) have client 1 submit maximal jobs
and cancel its oldest one every 100,000 cycles, so its running job stops soon
after dispatch while its charge stands. Client 0 then runs long bursts on its
own snapshot, and its 200 jobs fit in about 25 ms. Its share of search time
must reach its weight and may exceed it, since client 1 leaves the engine
almost idle in its turns. The value of these runs lies in the 200 picks and
captures that are checked against the rules with the real datapath.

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
less and the quota is checked first. While a client rebalances, the model
knows nothing of the move, so the busy answers and the held unit in COST are
checked against the rules of :doc:`scheduler`, and the retry after the move
is scored by the model again.

``mode_live_fields`` and ``mode_slew_once`` also show that the prediction
changes when a write is moved to the next visit, or when a slew is applied
twice, not at all or 1/16 chip off, so the comparison could not pass with
such a fault. Raw dumps resolve the code phase only to about one channel
sample.

Invariant checkers
------------------

The scoreboard checks three invariants on every record.

* Every sample enters each enabled channel's epoch exactly once. The checker
  follows each channel's epoch count through its dumps, and every step must
  be one plus the dump's skipped count, which only a span dump can carry.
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

Coverage
--------

``make coverage`` builds every bench of ``dv/tests.list`` again with
Verilator line and user coverage (``--coverage-line --coverage-user``) into
``build/cov/<bench>``, so the builds of ``make test`` are left alone. It runs
every test of the list with the plusargs, seeds and pass rule of ``make test``,
except the tests in ``dv/known_issues.list``, because a failing test does not
show that the lines it reached work. ``verilator_coverage`` merges the data
files of the passing tests, and ``dv/coverage/coverage.py`` counts the points
of every file under ``rtl/``. The report goes to ``build/cov/report.txt`` and
the annotated sources to ``build/cov/annotated``.

A point is one block of lines or one arm of an ``if``, ``case`` or ``?:`` at
one place in the source. The instances of a module are summed, so a point
counts as hit when any instance reaches it. Testbench and model files are not
counted. The cover points are the ``SX_COVER`` properties of the RTL.

The target fails when a test fails or does not build, when a step cannot run,
when the total after exclusions is below 90%, when a cover point is never hit,
or when an exclusion row no longer matches the RTL (no point in its range).
For a quick run, ``make coverage JOBS=3 TESTS="corr_unit sched_unit"`` takes a
subset, and the figures then cover that subset only.
``coverage.py --resume`` keeps the data of tests that passed in an earlier run
and should only be used while the RTL is unchanged.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.tsv`` holds one row per excluded line range (file,
line or first-last, reason). The rows are applied when the figure is
computed, and the RTL carries no coverage pragma. We only exclude lines that
no stimulus can reach.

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

The figures below come from ``make coverage JOBS=3`` over the whole list (47
tests, ten known issues left out), with the report recomputed by
``dv/coverage/coverage.py --no-run`` on that run's data after the last
exclusion rows were added. The target failed in that run, because
``sys_search_handover`` (a refused hand-over record) and ``reset_core`` (the
snapshot RAM's ``AddrInRange`` assertion at 873 ps) did not pass, so their
data are missing from the figures.

==========  ==========  ==========
unit        points      line %
==========  ==========  ==========
common      94          100.0
corr        484         97.7
disc        253         99.6
ingest      91          100.0
loop        350         97.1
port        413         99.3
sched       272         99.3
search      851         98.1
total       2,808       98.5
==========  ==========  ==========

The one cover point, ``LossOfLockRaised`` in ``sx_loop``, was hit. Note that
``sx_ingest``, ``sx_sched`` and ``sx_top`` hold only instances and continuous
assignments, so they have no points. In ``sx_corr_lanes`` the arms of
``lane_multiple`` are never counted although they run on every setup, because
Verilator unrolls the lane loop and folds the case for each constant lane.

Formal proofs
-------------

``make formal`` runs SymbiYosys on every ``dv/formal/<name>/<name>.sby`` and
fails unless each proof ends in a pass. ``fifo`` proves, by k-induction and
so for every depth of trace, that ``sx_fifo`` at a depth of three loses,
duplicates and reorders nothing and that its count matches its contents.
The ordering checker ``sx_fifo_order_check`` watches one push chosen by the
solver and requires that exactly that entry leaves at the matching pop. The
same checker, with its properties written as concurrent assertions, runs in
the ``fifo`` testbench on every ``2^(w+1)``-th push of each configuration.
The harness adds induction invariants that tie the pointers to the push and
pop counts.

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
of about 23. It is not in the CI command. To show that the runs can fail on
the netlist itself, we tied the asynchronous reset of one bit of the sample
counter (``count_o[5]``) high in a copy of the netlist. ``ingest_unit``
failed on it in its snapshot tap checks, and ``ingest_reset_x`` found the
counter unknown in reset.

Not yet verified
----------------

The tick tests place their enables and disables in whole blocks around a
tick. The scheduler issues a tick two cycles after the post of the block
before the tick's block, and the ports do not show that post to the cycle, so
a channel enabled within a few hundred cycles of it is accepted with a record
or without one. No test pins down the exact cycle of the issue.

Only the FIFO has a formal proof. ``make coverage`` is not part of CI, because
it repeats every test with instrumented builds and would double the time of a
CI run. The ordering and ownership rules of the record path, the command port
and the job queues are checked by simulation only. Only ``sx_ingest`` has been
simulated as a netlist. No top-level test has run on a netlist of the whole
block, and no other unit has been started from X.
