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
                  with their short visits and read-modify-writes
``loop``          ``sx_loop`` around a simulated carrier and code; the bench plays
                  the discriminator, the divider, the command lane and the port,
                  and checks every command and record against a double-precision
                  loop model
``port``          ``sx_port``; register map, SLVERR cases, record formats, rings,
                  search lane, engine record inputs and the AXI4 manager under
                  backpressure and slow responses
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

Invariant checkers
------------------

The scoreboard checks three invariants on every record.

* Every sample enters each enabled channel's epoch exactly once. The checker
  follows each channel's epoch count through its dumps, and every step must
  be one plus the dump's skipped count, which only a span dump can carry.
* All records of one tick carry one sample index. The checker runs on every
  tick record, but the tick issue is not built yet, so it has had no record
  to check. It is not counted as covered.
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
                       ``sx_search_fft`` (twiddles) list all 64 values of their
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

Not yet verified
----------------

The measurement tick is not built, so findings 10 and 23 and the tick
invariant have no test (see :doc:`design_review`). Only the FIFO has a formal
proof. ``make coverage`` is not part of CI, because it repeats every test
with instrumented builds and would double the time of a CI run. The ordering and ownership rules of the record path, the command port
and the job queues are checked by simulation only.
