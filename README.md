# Shaoxing-GNSS

Shaoxing-GNSS is a 128-channel L1-band GNSS tracking and search baseband in
SystemVerilog. Two isolated software clients share it: each has its own
register port, channels, code memory, quota, search queue and record ring,
and neither can see or slow the other. All seven units are in the top level:
the sample ingest, the scheduler, the replica and correlator engine, the code
and carrier discriminators, the loop engine, the search engine and the client
ports. A measurement tick of each client latches every channel's code and
carrier state at one sample index.

```
 fe_clk_i                      clk_i (572.88 MHz)
 4-bit I/Q --> sx_ingest ----> raw and decimated rings -----------+
               async FIFO,     block posts     snapshot tap       |
               sample counter       |               |             v
                                    v               |     +----------------+
 s0_ AXI4-Lite --+          +-------------+ visits  |     |    sx_corr     |
                 | commands |  sx_sched   | ------------> | NCO, code mem, |
 s1_ AXI4-Lite --+-> sx_port| contexts,   | <------------ | 10 correlators |
                 |  host    | rounds,     | writeback     | x 8 lanes      |
 irq_o <---------+  lane 0  | admission   |               +----------------+
                 |          +-------------+                 | dumps     ^
                 |             ^ lane 1  ^ lane 2           v           | code
                 |             |         |             +---------+      | reads
                 |             |     +-----------+     | sx_disc |      |
                 | jobs        |     | sx_search |<----+---------+------+
                 +-------------------> queues,   |     | CORDIC, |
                 |             |     | grid, FFT,|     | divider |
                 |             |     | hand-over |     +---------+
                 |             |     +-----------+          | intervals
                 |             |          | results         v
                 |             +------------------------ sx_loop
                 |                        |                 | tracking records
 m_ AXI4 <-------+<-----------------------+-----------------+
 (records)        record FIFOs, one ring per client, raw dumps and events
```

## Features

- Front end: 4-bit I/Q at 40.92 Msps through a 16-entry gray-pointer FIFO.
  The 40-bit sample counter counts every sample period, including samples lost
  to overflow or to cycles with valid low, which mark their blocks void.
- Engine: visits of 32 compute cycles on eight lanes, 32-bit carrier phase
  with a 48-bit running frequency and a rate word, code NCO with a 32-bit
  fraction, primary, data and secondary codes up to 16,384 chips from a
  1-Mbit code memory partitioned by client, sine-phased BOC(1,1), nine
  quarter-chip taps and a data arm, 24-bit saturating accumulators, a run-time
  dump length with the epoch split at the exact sample, decimated visits over
  four blocks, a span advance across gaps of any length that dumps nothing
  and hands the skipped count to the next dump, and a code slew that moves the
  secondary index and epoch count with the code phase.
- Scheduler: configuration and control contexts in eight 128 x 64
  register-file macros with read-modify-write, carrier and slew pending bits,
  control words owned by the loop while a closed-loop channel is enabled and
  by the host and the search otherwise, generation counts, admission by
  per-client quota and the 94-unit total, decimated phases with per-client
  rebalancing through short visits of one to three blocks, so a moved channel
  loses no epoch and a round stays within 95 visits.
- Discriminators: coherent sums at the engine's pace, the correlator-array
  code discriminator for N = 2 to 4 with the ε test one chip inside the near
  edge, the virtual correlator and the constrained least-squares fit with one
  divide, two- and four-quadrant CORDIC phase and cross-dot frequency
  detection, one iterative divider shared with the loop engine, and lost
  intervals reported to the owning client with their channel.
- Loop engine: second- and third-order carrier loops with FLL assist and a
  carrier-aided code loop, coefficients derived in hardware from LOOP_BW and
  the coherent time, phase lock detector, C/N0, loss-of-lock events,
  closed-loop control writes on command lane 1, and a loop seeded at the
  enable from the words written, so a hand-over pulls in in closed loop.
- Search engine: an 8 ms snapshot in ten 256 x 256 macros tagged by client
  and capture, 64 correlators fed every cycle over up to 2,048 phases by 41
  bins with up to 8 non-coherent sums, quadratic refinement clamped to the
  window, a 128-point FFT with three-line interpolation for fine frequency,
  two eight-entry queues under weighted deficit round robin with each job
  priced by its stages in core cycles and the stages it did not run refunded
  at its end, cancel within 64 cycles in any stage, and hand-over into open-
  or closed-loop channels through the normal admission path.
- Client ports: two AXI4-Lite maps with partition-relative channels, code
  memory and search queue, the partition lock, SLVERR on invalid accesses,
  interrupt causes for records, ring errors, ingest events and ring overruns,
  admission, search results, loss of lock and lost intervals, a LOST_INTERVALS
  counter per client, a record intake that queues two dumps and eight events
  per client at the engine's pace, and a 64-bit AXI4 manager with 40 bursts
  outstanding per client, bursts every eight cycles with the next address sent
  during the current beats, engine-side records ahead of tick records,
  in-order ring commits, halt on error, a ring-idle status bit and a weighted
  share of the bursts within each class.
- Measurement tick: a start sample index and a period of at least 1 ms per
  client, issued when the tick's block is next to be posted, a wait mask of
  the client's enabled channels frozen there, one latch per channel in a
  128-entry tick store (the decimated channels corrected by 3/8 of a step),
  invalid latches for channels in a span, and one type-1 record per masked
  channel, built from the store at the pace the bus allows.

The documents are in `doc/`: `interface.rst` (ports, registers, records,
resets), `engine.rst`, `ingest.rst`, `scheduler.rst`, `disc.rst`,
`loop.rst`, `search.rst`, `search_core.rst`, `verification.rst` and
`design_review.rst`. Software uses `sw/include/sx_regs.h`, which the
`regs_header` test checks against the RTL packages.

## Build and test

The tools are Verilator 5.052, Yosys with `read_slang`, slang, SymbiYosys and
Verible. The test command, which CI runs through `.ci/run`, is:

```sh
make lint elab formal gls test coverage mutants
```

`make lint` runs Verilator `-Wall` and slang on the simulation and synthesis
builds. `make elab` elaborates the synthesis build in Yosys and fails on any
latch, combinational loop, undriven or multiply driven net. `make formal`
runs the SymbiYosys proofs of `dv/formal`, and `make formal-full` runs the
search round robin's wait bound proof at the full size, which takes about
ten minutes and stays outside CI. `make test` builds every bench
with Verilator line and cover-point coverage into `build/cov/<bench>`, runs
every test in `dv/tests.list` and ends with `N passed, N failed`. Each test
that passes leaves its coverage data in `build/cov/data`, and
`make coverage` then merges those files and reports the line and branch
coverage of `rtl/` and the hits of every cover point, without running the
suite again. A test in
`dv/known_issues.list` is merged only when it passes, and any other test
without data fails `make coverage`. `make coverage TESTS="a b"` runs just
those tests instrumented and reports on them alone. CI runs `make formal`
and `make gls` beside `make test`. The last `.ci/run` took 46 min 52 s on
eight cores (see the known issues). `make test-long`
runs the top-level search fairness tests of `dv/tests_long.list`, which aim
at 200 victim jobs, and the cancelling-flooder tests for 25. They take 10 to
15 minutes each and stay outside CI, and `make test` runs the
cancelling-flooder test for two victim jobs with the same checks. `make mutants`
runs the planted faults of `dv/mutants/mutants.tsv`. A single testbench
builds without counters into `build/<name>` with `make build TB=<name>`. `make synth` runs synthesis and
slow-corner timing of the whole block, `make synth-units` of each unit alone,
`make gls` simulates the synthesized ingest, `make gls-top` the
synthesized whole block, `make pnr PNR_UNIT=<module>`
lays out one unit, `make pnr-report PNR_UNIT=<module>` prints that layout's
row of the table below.

## Measured results

| figure | value | target | measured by |
|---|---|---|---|
| worst full-rate dump latency at 94 units, 500-cycle write response and backpressure | 6,632 cycles | 7,168 | `make test` (sys_burst_latency) |
| worst decimated dump latency, same run | 16,932 cycles | 17,920 | `make test` (sys_burst_latency) |
| worst full-rate and decimated dump latency at 94 units beside a maximal search job | 6,840 and 17,436 cycles | 7,168 and 17,920 | `make test` (sys_full_load_search) |
| worst full-rate and decimated dump latency, ticks of both clients in the round where every channel dumps | 6,844 and 17,388 cycles, every tick record written | 7,168 and 17,920 | `make test` (sys_tick_peak) |
| worst full-rate and decimated dump latency, 95-visit rounds at 32-chip dumps | 5,642 and 16,350 cycles | 7,168 and 17,920 | `make test` (trk_burst) |
| worst full-rate and decimated dump latency at 94 units, N = 4 pilots writing two records per dump, short visits in the dumping rounds, 500-cycle write response | 6,792 and 17,537 cycles to the last write beat (7,292 and 18,037 to OKAY), no record dropped | 7,168 and 17,920 | `make test` (sys_rec_pace) |
| the same with every channel an N = 4 pilot | 6,769 and 17,598 cycles to the last write beat, no record dropped | 7,168 and 17,920, no drop | `make test` (sys_rec_pace_all) |
| every channel an N = 4 pilot with both clients' ticks in the dumping rounds, bus weights 1:1, 3:1 and 1:3, 500-cycle write response | 6,811 and 17,480, 6,807 and 17,595, 6,854 and 17,540 cycles to the last write beat, no record dropped, 354 tick records each | 7,168 and 17,920, no drop | `make test` (sys_rec_pilot_ticks_w11, _w31, _w13) |
| one client with 90 N = 4 pilots and tracking records on, 500-cycle write response | 6,779 cycles to the last write beat, no record dropped | 7,168, no drop | `make test` (sys_rec_pilot90_trk) |
| rings of 16 and 32 records under the pilot load | every drop counted (RING_DROPS matches the records missing) and gap-flagged, no unread record overwritten | every drop counted | `make test` (sys_rec_ring16, sys_rec_ring32) |
| error response with every credit of a client outstanding, then a restart | nothing committed after the error, the lost slots rewritten, one gap flag, the other client untouched | as specified | `make test` (sys_rec_halt_restart, port_unit) |
| two-record pilot dumps at visit pace (34 cycles), 95 of one client and then of both clients, with short visits 10 cycles apart, 500-cycle write responses | no record dropped | no drop | `make test` (port_unit) |
| burst spacing from a full backlog | 32 bursts in 239 cycles, every address 8 cycles after the one before from the fourth on | 8 cycles | `make test` (port_unit) |
| records dropped by client 0 while client 1 answers after 2,000 cycles | 0 | 0 | `make test` (sys_slow_client) |
| tick code phase of a decimated channel against a full-rate channel on one satellite, 4 ticks | below 0.000001 chip | 0.002 chip | `make test` (sys_tick_decim) |
| tick latch of a decimated channel whose sample reaches a period start or an epoch boundary, against a full-rate channel on the same satellite | same chip, fraction, secondary index and epoch count | as specified | `make test` (sys_tick_wrap, corr_tick_rule) |
| slews of full-rate pilots across a period end and start, and across one and two epoch boundaries both ways | every dump's epoch and skipped count and the tick latch as the slew rule gives them, the prompt's sign kept over six valid dumps after each period crossing | as specified | `make test` (sys_slew_period, corr_slew_rule, corr_prep_unit) |
| `freq_valid` after slews back of one and two epochs between intervals and across an open interval, the carrier turning 0.04 cycle per interval | clear on every interval that does not directly follow its predecessor, every `freq_err` with it set within 0.00022 cycle of 0.04 | as specified, within 0.001 cycle | `make test` (sys_slew_back_freq, sys_slew_back_freq_epochs) |
| records dropped by an 83-record tick batch beside dumps at the visit pace, 500-cycle write responses | 0 (batch written in 24,608 cycles) | 0 | `make test` (port_unit) |
| code-phase error against the double-precision method within ±N/4, N = 2 to 4, three shapes | 0.00018 chip worst | 0.002 chip | `make test` (disc_sweep) |
| wrong signs across ±(N+1)/4 | 0 | 0 | `make test` (disc_sign) |
| victim's share of search time over 200 jobs of large flooding jobs, weights 1:1, 3:1, and 1:1 at steps 255 and 1 | 0.502, 0.252 and 0.496 | 0.500, 0.250 and 0.500 within 5% | `make test` (search_unit) |
| share of small victim jobs (detecting, then not detecting) against a flooder that cycles its enables, over whole rounds with at least 200 victim jobs, weights 1:1 and 3:1 | 0.501 and 0.500, 0.250 and 0.252 | 0.500 and 0.250 within 5% | `make test` (search_share_w1, search_share_w3) |
| worst start delay of those victim jobs, weights 1:1 and 3:1 | 48,447,853 and 116,315,492 cycles | one maximal job (133,543,205 cycles) | `make test` (search_share_w1, search_share_w3) |
| start delay of a job queued by an idle client | 87,749,035 cycles | one maximal job plus 4,000 cycles (133,547,205) | `make test` (search_unit) |
| start delay of a backlogged client in debt after each job end of a client that is idle there and has its next job counted for the next pick, weights 1:1 | 5,132,879 cycles | the other's quantum and one maximal job plus 4,000 cycles (267,090,410) | `make test` (search_unit) |
| discriminator and loop update per interval in a 95-interval burst | 73 and 90 cycles | under 1,000 | `make test` (disc_unit, loop_unit) |
| C/N0 against the model with the power sum past 46 bits (normalization shift of 4 to 12 bits) | within the bound of `doc/loop.rst` (0.076 dB and the normalization's truncation) | bit-exact inputs, that bound | `make test` (loop_unit) |
| C/N0 against the formula without noise, `K D` from 31 to 20,460 chips, even values among them | 0.062 dB worst | 0.076 dB (two table errors, the output step and the quotient's rounding) | `make test` (loop_cn0_log) |
| code-phase error of four closed-loop channels at 45 dB-Hz with the 15 MHz band limit, 12 ms after pull-in, RMS and worst, BOC(1,1) and BPSK(1) | 0.00004 and 0.00009 chip, 0.00747 and 0.01240 chip | a figure, not a target | `make test` (sys_code_error_boc, sys_code_error_bpsk) |
| lost intervals with the loop intake held, owner and other client | 17 counted, cause 10 and 3 flagged records for the owner, nothing for the other client | as many as the scoreboard derives | `make test` (rel_lost_overrun) |
| ring overrun events of a gap that overwrites the block of a round in progress, and of block posts lost to a front end run faster than specified | one kind-4 event per overwritten block in both rings, cause 3 at both clients, every overlapping dump invalid and none shortened; 4 lost posts, each reported once in both rings | as specified | `make test` (sys_ring_overrun, sys_post_lost) |
| victim's share of search time at the top level, small detecting jobs against a non-detecting flooder, weights 1:1 | 0.506 over one job of each client (200 jobs not reached) | 0.500 within 5% over 200 jobs | `make test` (sys_search_detect) |
| victim's share of search time at the top level, real datapath, weights 1:1 and 3:1 | 0.523 and 0.523 over one job of each client (200 jobs not reached) | 0.500 and 0.250 within 5% over 200 jobs | `make test-long` (sys_search_fair200, sys_search_fair200_w3) |
| start delay of a victim job queued behind the flooder's first job, top level | 4,592,967 cycles | one maximal job (133.5 M cycles) | `make test-long` (sys_search_fair200) |
| victim's share of search time against a flooder that cancels its running jobs, weights 1:1 and 3:1, top level | 0.987 over 3 victim jobs (200 not reached, see the known issues) | at least 0.500 and 0.750 over 200 jobs | `make test-long` (sys_search_fair200_cancel, sys_search_fair200_cancel_w3) |
| worst setup slack before placement at the slow corner, whole block | +282.9 ps (inside `sx_disc`, the update's run state to the first CORDIC stage), every path between units +671.6 ps or more, on 4bea325 (see below) | +175 ps | `make synth` |
| worst setup slack before placement at the slow corner, each unit synthesized alone | +187.9 ps (sx_disc, on 4bea325), the other six units +259.3 ps or more on 5312169, in the table below | +175 ps | `make synth-units` |
| RTL line and branch coverage, and cover points hit | 98.9% (3,405 of 3,444 points, 49 points excluded with reasons), 97 of 97 cover points, on 0823079 | 90%, every cover point | `make coverage` after `make test` |
| SymbiYosys proofs: synchronous FIFO order, asynchronous FIFO order and Gray steps at any clock ratio, admission against the quotas and the 376 quarter-unit total (commands on channels 0 to 3), command lanes served by the fourth take, record ring commits in order with 40 bursts outstanding per client and halts on the first error with no later commit or burst and no slot issued twice, search round robin picks by its rules with every deficit as the rules give it and debt within one maximal job, and its wait bound (while a client waits, the other client's charges stay below its quantum and one maximal job) at 6-bit costs and 15-bit deficits, with both bounds reached in a cover run at 3-bit costs | 7 of 7 proved, unbounded, and 4 of 4 cover statements reached | all proved | `make formal` |
| search round robin's wait bound at the full size (36-bit deficits, 27-bit costs) | proved, unbounded (k=2), in 481 s | proved | `make formal-full` |
| planted faults, 82 rows (ingest 10, corr 12, sched 11, port 21, disc 10, loop 9, search 9) | 76 killed, 4 proved equivalent (M03, M06, M62, M79), 2 waived (M17, M23) | all killed or proved equivalent, at most two waived | `make mutants` |
| ingest unit tests and a reset from X on the synthesized `sx_ingest` netlist | 4 of 4 pass | all pass | `make gls` |
| two-client top-level test and a reset from X on the synthesized whole block | 2 of 2 pass (12 dumps of both clients compared with the model, every control output known from reset on), on the netlist of 4bea325 | all pass | `make gls-top` |

The latency targets run from the front-end edge that delivers an epoch's
last sample to the acceptance of the last write beat of its record, as
`doc/overview.rst` specifies. The older latency tests measure to the OKAY
response, which is later by the write response. The search shares of
`search_unit` come from a behavioural stand-in datapath, so that 200 jobs of
both clients fit in a test. At the top level two clients that both use the
engine recapture a snapshot for every job, so no top-level run reaches 200
jobs of a client.

`make synth-units` synthesizes each unit alone through the ORFS flow with the
RAM wrappers mapped to fakeram and fakeregfile macros, and times it at the
slow corner before placement. Ports are budgeted at 30% of the period on each
side, and the reset trees are built by gain-based buffering. The port delays
are referred to virtual clocks that carry a unit tree's insertion delay, for
hold after the clock tree is built, and the real clock has the same ideal
latency until then, so the latency cancels in these figures. Registers that
fan out across a datapath (a sum token, a stage tag, a CORDIC direction) are
copied per slice, named `*_rep_q` and kept through synthesis by `(* keep *)`
on their `always_ff`, and the report counts them. The figures below come
from one run of `make synth-units` on 5312169, in 17 minutes with three
units at a time, and for `sx_disc` from `make synth-unit-sx_disc` on
4bea325 in 4 min 27 s. The RTL of each unit in those runs is that of this
release, apart from one comment in `sx_disc`.

| unit | cells | flops | macros | replica flops | worst setup slack | worst path |
|---|---|---|---|---|---|---|
| sx_ingest | 9,358 | 1,830 | 6 fakeregfile_128x64 | 0 | +737.1 ps | decimation lane to the sample counter |
| sx_sched | 39,610 | 6,123 | 11 fakeram7_128x64, 11 fakeregfile_128x64 | 0 | +584.0 ps | a client's phase count to its rebalancer's balance compare |
| sx_corr | 128,447 | 16,769 | 16 fakeram7_2048x39 | 352 | +259.3 ps | span rate copy to a span product |
| sx_disc | 92,074 | 13,966 | 27 fakeregfile_128x64 | 298 | +187.9 ps | CORDIC stage 0 Y to the stage 1 direction copies |
| sx_loop | 43,376 | 6,256 | 6 fakeregfile_128x64 | 0 | +311.0 ps | loop multiplier operand to its partial product |
| sx_search | 133,547 | 20,057 | 10 fakeram7_256x256, 3 fakeregfile_128x64 | 74 | +268.5 ps | FFT butterfly operand copy to its quarter product |
| sx_port | 61,289 | 10,791 | 2 fakeregfile_128x64 | 0 | +297.8 ps | write response take to the ring write pointer |

`make pnr PNR_UNIT=sx_ingest` and `make pnr PNR_UNIT=sx_loop` laid out the
sample ingest and the loop engine whole on 3c1f5d1, whose RTL of both units
is that of this release, in 14 and 37 minutes on an otherwise quiet
machine. Both meet every layout check: every net routed, no router DRC
violation, and no negative setup or hold slack at the slow (WC) and fast
(BC) corners after detailed routing, with the crossing of the ingest's
sample FIFO bounded as in the SDC. `make pnr-report PNR_UNIT=<module>` gives
the rows below. It times the unit's ports twice, with the latencies of the
SDC and with each corner's own insertion delay on both virtual clocks, and
each slack column gives the worse of the two. The crossing's worst
max-delay slack is +1,388.4 ps from `fe_clk` to the core and +1,589.2 ps
back at the slow corner. The other units have no finished layout (see the
known issues).

| unit | die | cells | area | utilization | setup WC | hold WC | setup BC | hold BC | router DRC | unrouted nets | peak memory |
|---|---|---|---|---|---|---|---|---|---|---|---|
| sx_ingest | 89.0 x 89.0 um | 15,732 cells, 6 macros | 3,510 um^2 | 46.4% | +710.5 ps | +93.1 ps | +753.9 ps | +16.9 ps | 0 | 0 | 6.6 GB (detailed route) |
| sx_loop | 140.9 x 140.9 um | 44,690 cells, 6 macros | 7,981 um^2 | 41.4% | +170.5 ps | +45.0 ps | +486.8 ps | +8.1 ps | 0 | 0 | 15.5 GB (detailed route) |

`make synth` synthesizes the whole block `sx_top` with the same constraints
and keeps the large modules as hierarchy. The run on 4bea325, whose RTL is
that of this release apart from one comment, took 36 min (synthesis 22 min
and 2.0 GB at most, timing 13.5 min and 3.4 GB) on a machine shared with
the CI run. It gave 532,181 standard cells, 76,057 flops, 724 replica
flops, 92 macros and 174,634 um^2 with the macros, before driver sizing.
Every path has at least +175 ps of setup slack before placement at the
slow corner. The worst is +282.9 ps, inside `sx_disc`
from the update's run state to the first CORDIC stage, and the worst
between two units is +671.6 ps, from the port's partition to the engine's
code memory request. The clock crossing's bound holds with +1,427.8 ps from
`fe_clk` to the core and +1,584.4 ps back. Hold before placement is
-49.8 ps at the fast corner on the register ports' inputs, because the core
clock carries the slow corner's ideal latency until the tree is built, and
the layout flow repairs hold after clock tree synthesis. The script splits
each figure by unit from the instance names and reports the worst path
between two flops or macros of a unit and the worst path into it from the
other units. `sx_ingest`, `sx_sched`, `sx_loop` and the top module of
`sx_disc` fall below the flow's keep size and are flattened into the top
level, so only their named cells count for them and the top level keeps the
other 30,333 cells. The flattened units still have their flops and macros
named, so their paths are complete. In `sx_ingest` the bounded crossing
path is left out of the worst path inside.

| unit | cells | flops | macros | replica flops | area with macros | worst path inside | worst path from the other units |
|---|---|---|---|---|---|---|---|
| sx_ingest | 2,226 (named) | 1,830 | 6 fakeregfile_128x64 | 0 | 2,406 um^2 | +286.6 ps, raw ring write address to the sample counter | +1,288.0 ps, engine visit to a decimated ring read enable |
| sx_sched | 30,981 (named) | 6,169 | 11 fakeram7_128x64, 11 fakeregfile_128x64 | 0 | 11,715 um^2 | +353.8 ps, the round's issued channel to the tick's event difference | +684.2 ps, a client's tick state in the port to a tick batch index |
| sx_corr | 136,684 | 16,818 | 16 fakeram7_2048x39 | 352 | 72,667 um^2 | +326.1 ps, span rate copy to a span product | +671.6 ps, partition to the code memory request |
| sx_disc | 95,433 (named) | 13,984 | 27 fakeregfile_128x64 | 298 | 20,678 um^2 | +282.9 ps, update run state to the first CORDIC stage | +794.1 ps, engine dump to an intake slot |
| sx_loop | 32,218 (named) | 6,343 | 6 fakeregfile_128x64 | 0 | 6,723 um^2 | +358.0 ps, summed frequency to a multiplier operand | +927.6 ps, divider request of the discriminator to the loop's step |
| sx_search | 142,337 | 20,121 | 10 fakeram7_256x256, 3 fakeregfile_128x64 | 74 | 48,480 um^2 | +358.1 ps, queue state to a job's price | +903.2 ps, the sample counter to the hand-over's block |
| sx_port | 61,969 | 10,792 | 2 fakeregfile_128x64 | 0 | 9,207 um^2 | +463.1 ps, write response take to the ring write pointer | +821.2 ps, a channel's enable bit to a register read |

`make gls-top` simulates the netlist of `make synth`. Yosys first flattens
the platform's cell models into it, because Verilator spends most of its
conversion inlining half a million cell instances, and the top-level bench
is built on the result from `dv/gls/top.f` with `SX_GLS` defined. That
build leaves out the bench's two probes of RTL internals (the loop intake
hold and the scheduler's command log), so only tests that need neither can
run there. The target runs `two_client_dumps`, a BPSK(1) channel of client 0
and a BOC(1,1) channel of client 1 with 93-chip dumps whose records are
checked against the model as in every top-level test, and a reset from X of
the netlist in Icarus with the platform's four-state cells
(`dv/gls/tb_top_reset_x.sv`). That bench requires every handshake output of
the three bus ports, `fe_accept_o` and `irq_o` to be known from the second
cycle of reset on, then reads six reset values and writes one register on
each port. It needs the netlist of `make synth` and stays out of CI. The
figures below come from one run of `make gls-top` on the netlist of
4bea325 (the whole-block run above), which took 39 min 27 s in all beside
the CI run.

| step | wall time | peak memory |
|---|---|---|
| Yosys flattening of the cells | 2 min 49 s | 7.3 GB |
| Verilator build | 11 min 33 s elaboration and conversion, 11 min 20 s C++ | 12.3 GB (Verilator), 17.6 GB with the C++ compilers beside it |
| `two_client_dumps` (311,924 core cycles) | 2 min 57 s | 38 MB |
| Icarus build | about 1 min | 5.8 GB |
| reset from X (2,140 core cycles) | 11 min 3 s | 2.2 GB |

## Known issues

- At weights 3:1 a weight-1 client that keeps jobs queued waits, once its
  quantum is spent, for the rest of the other client's three quanta, up to
  221 M cycles against medium jobs, more than one maximal job
  (`search_share_w3_wait`, listed as failing). The round robin bounds to one
  maximal job only the start of a job queued by a client with nothing else
  queued or running. `make formal` (at a reduced size) and
  `make formal-full` prove that such a wait ends before the other client
  has been charged, less refunds, its quantum and one maximal job.
- Measured to the OKAY response instead of the last write beat, the last
  full-rate dumps of a worst-aligned 95-visit round land up to 7,354 cycles
  after their last sample at a 500-cycle response
  (`sys_rec_pilot_ticks_w13`). The targets are specified at the last write
  beat, where they hold.
- In the pilot-load tests with ticks, each tick batch goes out over about
  1,000 cycles and meets only 0 to 12 raw records of the other client, so a
  whole batch landing during the other client's pilot run is exercised only
  in part. The tests print the overlap and do not require a minimum. The
  halt test runs the failing client at a 2,000-cycle response, because at
  500 cycles the engine's pace never fills all 40 credits.
- `sys_search_fair200` and `sys_search_fair200_w3` (`make test-long`) fail.
  The two clients take turns, so every job recaptures its snapshot, and 200
  jobs of the victim need about 3.3 s of simulated time. The listed runs stop
  after 19 ms with one job of each client.
- `sys_search_fair200_cancel` and `sys_search_fair200_cancel_w3` and their
  25-job versions `sys_search_fair_cancel` and `sys_search_fair_cancel_w3`
  (all in `make test-long`) fail their job count. A cancelled job gets back
  every stage that had not started, so the clients take turns and every
  victim job recaptures its snapshot, which gives about three victim jobs in
  30 ms. `make test` runs the same scenario at both weights for two victim
  jobs (`sys_search_cancel_flood`, `sys_search_cancel_flood_w3`), which end
  after 17 ms of simulated time.
- `sys_search_detect` measures one job of each client, far from the 200 jobs
  of the requirement, for the same reason. The 200-job shares come from the
  search bench's stand-in datapath.
- The code discriminator's output is within one LSB of zero for a peak within
  0.083 chip of a tap, so the code loop has little gain there. The BOC(1,1)
  code error of `sys_code_error_boc` barely moves off its start, which fits
  that dead zone, and both code-error runs end 12 ms after pull-in, before
  the code loop has settled.
- The hand-over writes secondary index 0 and carrier phase 0, because the
  search estimates neither.
- A slew back inside an open interval sends the replica through epochs that
  the interval already holds, and their dumps continue it, so an interval can
  sum more than `K` dumps. With `K = 20` the 29-bit sums can then wrap
  without the saturated flag. Such an interval always holds the slew's
  invalid epoch, so it is flagged invalid, but the sums in its tracking record
  are wrong.
- The intake's assertion `NoReadOfPendingWrite` can fire with no data
  fault. When a channel is disabled and enabled again while its finished
  interval waits in the queue behind a held result, the update stage can read
  that stale interval's entry in the cycle in which the intake writes the new
  generation's interval there. The update stage discards the stale interval,
  so no result is wrong, but the simulation stops. A unit bench with the
  output held back reaches it. No test in `make test` does.
- A backward slew leaves the skipped count as it was, so after a forward move
  and a slew back the next dump can count an epoch as skipped that the
  replica then ran through again (`doc/design_review.rst`, row 39). The dump
  is flagged invalid.
- The discriminator reads the epoch count as a signed number in its interval
  rule, so a count below zero after a backward slew keeps its residue. The
  coherent intervals then stay aligned for 2^31 epochs after an enable
  (18.7 hours of 32-chip epochs) when `K` does not divide 2^32.
- `loop_unit` on seeds 1 and 5 (not listed) fails its check against the
  simulated signal: the 30 dB-Hz run at 20 ms and `M = 8` averages
  31.8 dB-Hz, outside its 1.5 dB window. The listed seed passes.
- The admission proof names only channels 0 to 3 in its commands, the other
  124 never enabled, because its induction step at full width did not
  finish in 17 minutes. The asynchronous FIFO proof starts from one reset,
  so a front-end reset alone in mid-run is covered by simulation only.
- Three excluded defaults of state cases show as hit in the coverage report
  (`rtl/corr/sx_corr.sv` line 209, `rtl/corr/sx_corr_span.sv` line 258 and
  `rtl/loop/sx_loop.sv` line 315), because the counters also record the
  evaluations before reset, where the state flops still hold their random
  initial values.
- `.ci/run` took 46 min 52 s on a clean clone of 0823079, against the 30
  minutes aimed at, with two-job unit and top-level test runs beside it for
  its first 20 minutes. The top-level tests that capture search snapshots
  (the hand-over, detection, cancel, fairness and code-error runs) take 5 to
  11 minutes of one core each with the counters, and the Verilator build of
  the register port's bench took 14 minutes.
- Unit timing before placement moves between runs by up to a few hundred
  ps on paths whose RTL did not change. The ε product of `sx_disc` gave
  +345.4 ps in `make synth SYNTH_UNIT=sx_disc` on c34e9f3, +214.3 ps in
  the `make synth-units` run of 5312169 and +197.5 ps in
  `make synth-unit-sx_disc` on 4bea325, with no change to that product
  between them. In the last run the worst path of `sx_disc` is inside its
  CORDIC, from stage 0's Y to the stage 1 direction copies, at +187.9 ps
  (+248.4 ps before driver sizing), so the unit meets the 175 ps margin by
  only 12.9 ps. In the whole block the same RTL gives +282.9 ps. The
  sample ingest's path from the raw ring's write address to the sample
  counter gave +565.3 ps in the whole block on f699339 and +286.6 ps on
  4bea325, with no change to the ingest. In
  `make synth SYNTH_UNIT=sx_search` the grid's square of a
  coherent Q sum gave +436.7 ps on 18dfd3c and +255.0 ps on 7f35a53 with
  the grid unchanged. `sx_corr` keeps 32 kept copies of the carrier rate
  that the report does not count, because synthesis names them after the
  wires they drive.
- The whole-block netlist runs only `two_client_dumps` in `make gls-top`.
  At about 2,380 core cycles a second, `bpsk_boc_e2e` (2.43 M cycles) would
  take about 17 minutes and has not been run on it. The Verilator build
  needs 12 GB, so it cannot run beside a layout on a 24 GB machine.
- `sx_disc`, `sx_corr`, `sx_search` and `sx_port` have not been laid out.
  `make pnr PNR_UNIT=sx_sched` has had two attempts, both on RTL before the
  scheduler's timing changes of 54dab27 and ffc5d54. The second (60,057
  cells after buffering, 44.6% utilization) passed clock tree synthesis and
  global route with no overflow, at +2.5 ps setup at the slow corner and
  -7.5 ps hold at the fast corner, and was killed for lack of memory in
  detailed route at 16.97 GB with other jobs beside it. Detailed route
  started again from that global route was stopped after 60 minutes at 20%
  of its first pass. Detailed route of a unit this size needs the machine to
  itself (15.5 GB for `sx_loop`).
- The engine cannot fall far enough behind to meet an overwritten block by
  itself. A front end run faster than specified fills the scheduler's
  four-entry post queue first. A block post that finds the queue full is
  dropped, the channels skip that block as a span with their epochs dumped
  invalid, and the block is reported to both clients as a ring overrun
  (`doc/scheduler.rst`). `sched_unit` and `sys_post_lost` check this.
  `sys_ring_overrun` therefore still overwrites the block of a round in
  progress with a gap to reach an overwritten block (see
  `doc/verification.rst`).
