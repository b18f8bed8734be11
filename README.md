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
  four blocks, and a span advance across gaps of any length that dumps nothing
  and hands the skipped count to the next dump.
- Scheduler: configuration and control contexts in eight 128 x 64
  register-file macros with read-modify-write, carrier and slew pending bits,
  control writes owned by the loop mode, generation counts, admission by
  per-client quota and the 94-unit total, decimated phases with per-client
  rebalancing through short visits of one to three blocks, so a moved channel
  loses no epoch and a round stays within 95 visits.
- Discriminators: coherent sums at the engine's pace, the correlator-array
  code discriminator for N = 2 to 4 with the ε test one chip inside the near
  edge, the virtual correlator and the constrained least-squares fit with one
  divide, two- and four-quadrant CORDIC phase and cross-dot frequency
  detection, and one iterative divider shared with the loop engine.
- Loop engine: second- and third-order carrier loops with FLL assist and a
  carrier-aided code loop, coefficients derived in hardware from LOOP_BW and
  the coherent time, phase lock detector, C/N0, loss-of-lock events, and
  closed-loop control writes on command lane 1.
- Search engine: an 8 ms snapshot in ten 256 x 256 macros tagged by client
  and capture, 64 correlators fed every cycle over up to 2,048 phases by 41
  bins with up to 8 non-coherent sums, quadratic refinement clamped to the
  window, a 128-point FFT with three-line interpolation for fine frequency,
  two eight-entry queues under weighted deficit round robin, cancel within
  64 cycles in any stage, and hand-over through the normal admission path.
- Client ports: two AXI4-Lite maps with partition-relative channels, code
  memory and search queue, the partition lock, SLVERR on invalid accesses,
  interrupt causes for records, ring errors, ingest events, admission, search
  results and loss of lock, and a 64-bit AXI4 manager with 16 bursts outstanding
  per client, in-order ring commits, halt on error and a weighted share of
  the bursts.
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
make lint elab formal gls test mutants
```

`make lint` runs Verilator `-Wall` and slang on the simulation and synthesis
builds. `make elab` elaborates the synthesis build in Yosys and fails on any
latch, combinational loop, undriven or multiply driven net. `make formal`
runs the SymbiYosys proofs of `dv/formal`. `make test` builds and runs every
test in `dv/tests.list` and ends with `N passed, N failed`. `make test-long`
runs the 200-job search fairness tests of `dv/tests_long.list`, which take
about 15 minutes each and stay outside CI; `make test` runs the
cancelling-flooder test for 25 victim jobs with the same checks. `make mutants`
runs the planted faults of `dv/mutants/mutants.tsv`. A single testbench
builds with `make build TB=<name>`. `make synth` runs synthesis and
slow-corner timing of the whole block, `make synth-units` of each unit alone,
`make gls` simulates the synthesized ingest, `make pnr PNR_UNIT=<module>`
lays out one unit, and `make coverage` measures line coverage over the test
list.

## Measured results

| figure | value | target | measured by |
|---|---|---|---|
| worst full-rate dump latency at 94 units, 500-cycle write response and backpressure | 6,632 cycles | 7,168 | `make test` (sys_burst_latency) |
| worst decimated dump latency, same run | 16,932 cycles | 17,920 | `make test` (sys_burst_latency) |
| worst full-rate and decimated dump latency at 94 units beside a maximal search job | 6,840 and 17,436 cycles | 7,168 and 17,920 | `make test` (sys_full_load_search) |
| worst full-rate and decimated dump latency, ticks of both clients in the round where every channel dumps | 6,844 and 17,388 cycles, every tick record written | 7,168 and 17,920 | `make test` (sys_tick_peak) |
| worst full-rate and decimated dump latency, 95-visit rounds at 32-chip dumps | 5,642 and 16,350 cycles | 7,168 and 17,920 | `make test` (trk_burst) |
| records dropped by client 0 while client 1 answers after 2,000 cycles | 0 | 0 | `make test` (sys_slow_client) |
| tick code phase of a decimated channel against a full-rate channel on one satellite, 4 ticks | below 0.000001 chip | 0.002 chip | `make test` (sys_tick_decim) |
| records dropped by an 83-record tick batch beside dumps at the visit pace, 500-cycle write responses | 0 (batch written in 24,608 cycles) | 0 | `make test` (port_unit) |
| code-phase error against the double-precision method within ±N/4, N = 2 to 4, three shapes | 0.00018 chip worst | 0.002 chip | `make test` (disc_sweep) |
| wrong signs across ±(N+1)/4 | 0 | 0 | `make test` (disc_sign) |
| victim's share of search cost over 200 jobs, weights 1:1, 3:1, and 1:1 at steps 255 and 1 | 0.496, 0.254 and 0.502 | 0.500, 0.250 and 0.500 within 5% | `make test` (search_unit) |
| start delay of a job queued by an idle client | 19,109 cycles | one maximal job | `make test` (search_unit) |
| discriminator and loop update per interval in a 95-interval burst | 73 and 90 cycles | under 1,000 | `make test` (disc_unit, loop_unit) |
| victim's share of search time at the top level, real datapath, weights 1:1 and 3:1 | 0.523 and 0.523 over one job of each client (200 jobs not reached) | 0.500 and 0.250 within 5% over 200 jobs | `make test-long` (sys_search_fair200, sys_search_fair200_w3) |
| start delay of a victim job queued behind the flooder's first job, top level | 4,592,967 cycles | one maximal job (133.5 M cycles) | `make test-long` (sys_search_fair200) |
| victim's share of search time over its 200 jobs against a flooder that cancels its running jobs, weights 1:1 and 3:1, top level | 0.989 and 0.989, with 202 picks and 203 capture decisions as the rules give them | at least 0.500 and 0.750 | `make test-long` (sys_search_fair200_cancel, sys_search_fair200_cancel_w3) |
| worst start delay of a victim job in the same runs, three jobs queued | 9,721,717 cycles | one maximal job (133.5 M cycles) | `make test-long` (sys_search_fair200_cancel) |
| worst setup slack before placement at the slow corner, each unit synthesized alone | -136 ps (sx_corr), every unit in the table below | +175 ps | `make synth-units` |
| RTL line and branch coverage, 2,808 points, measured before the measurement tick and the timing cuts and not rerun since | 98.5% | 90% | `make coverage` |
| planted faults (37 rows) | 33 killed, 2 proved equivalent, 2 waived | all killed, at most two waived | `make mutants` |
| ingest unit tests and a reset from X on the synthesized `sx_ingest` netlist | 4 of 4 pass | all pass | `make gls` |

The latencies run from the front-end edge that delivers an epoch's last
sample to the OKAY response of its record's burst. The search shares of
`search_unit` come from a behavioural stand-in datapath, so that 200 jobs of
both clients fit in a test. At the top level two clients that both use the
engine recapture a snapshot for every job, so the 200-job runs there use a
flooder that cancels its jobs.

`make synth-units` synthesizes each unit alone through the ORFS flow with the
RAM wrappers mapped to fakeram and fakeregfile macros, and times it at the
slow corner before placement. Ports are budgeted at 30% of the period on each
side, and the reset trees are built by gain-based buffering. The figures are
from the final RTL, except that the ingest and scheduler runs predate the
reset of the ingest's decimation sum and a change of the tick watch flag.

| unit | cells | flops | macros | worst setup slack |
|---|---|---|---|---|
| sx_ingest | 9,391 | 1,830 | 6 fakeregfile_128x64 | +634 ps |
| sx_sched | 40,379 | 5,928 | 11 fakeram7_128x64, 11 fakeregfile_128x64 | +286 ps |
| sx_corr | 123,174 | 15,778 | 16 fakeram7_2048x39 | -136 ps |
| sx_disc | 78,262 | 11,165 | 27 fakeregfile_128x64 | +75 ps |
| sx_loop | 43,531 | 6,248 | 6 fakeregfile_128x64 | +229 ps |
| sx_search | 125,766 | 18,035 | 10 fakeram7_256x256, 3 fakeregfile_128x64 | -53 ps |
| sx_port | 43,781 | 7,864 | 2 fakeregfile_128x64 | +445 ps |

The worst paths of `sx_corr` and `sx_search` start at high-fanout flops (the
accumulator's sum token, the FFT's tag), where the pre-placement repair built
long chains of gain buffers rather than trees.
Timed without that buffering, as the flow did before, the two units had
+279 ps and +197 ps, and `sx_disc` +177 ps.

`make pnr PNR_UNIT=sx_ingest` laid out the sample ingest (9,643 cells and its
ring macros) through the whole ASAP7 flow: every net routed, no router DRC
violation, and no setup or hold violation at the slow and fast corners (worst
setup slack +423 ps). No other unit has been laid out.

## Known issues

- A hand-over into a channel whose LOOP word selects closed loop is refused,
  because the loop owns the control words there. Software hands over in open
  loop and then sets LOOP.
- A maximal search job takes about 134 M cycles, 19% more than the 112 M of
  the plan, because the plan left out the delay-line fill of each pass. The
  job cost now charges the fill, so the shares and the quantum follow it.
- `sys_search_fair200` and `sys_search_fair200_w3` fail. The two clients take
  turns, so every job recaptures its snapshot, and 200 jobs of the victim
  need about 3.3 s of simulated time. The listed runs stop after 19 ms of
  flooding with one job of each client. Within the first quantum the clients
  alternate whatever their weights, so the short 3:1 run also misses its
  share. Every job is also charged 32 steps for refinement and fine
  frequency that a job without a detection does not spend, so over a full
  3:1 run of such jobs the victim would get more engine time than its
  weight.
- The discriminator's overrun strobe is not counted or reported to the owner.
- The code discriminator's output is within one LSB of zero for a peak within
  0.083 chip of a tap, so the code loop has little gain there.
- A pilot dump at N = 4 does not fit one 64-byte record and is written as two.
- The hand-over writes secondary index 0 and carrier phase 0, because the
  search estimates neither.
- The discriminator keeps two coherent-sum entries per channel, a change to
  the plan that has not been through the design review.
- The reference model plans every rebalancing move at the disable and frees
  the unit at once, while the scheduler moves one channel at a time and holds
  the unit until the short visit is written back, as `doc/scheduler.rst`
  specifies. The scheduler bench follows the specification itself.
- `make coverage` is not part of CI, because it repeats every test with
  instrumented builds and would double the time of a CI run. Its last run
  lacked the data of `reset_core` and `sys_search_handover`, which failed
  there.
- Three units miss the 175 ps margin before placement: `sx_corr` at
  -136 ps and `sx_search` at -53 ps, on high-fanout nets buffered as chains,
  and `sx_disc` at +75 ps, on the CORDIC stage whose sign bit steers the wide
  x and y adders. Their paths were cut once this release and measured again
  once. The other four units meet the margin.
- The whole block has not been synthesized on the final RTL, so the paths
  between units are timed only against the 30% port budgets of the unit runs.
  `make synth` keeps the large modules as hierarchy, because ABC on the
  flattened block did not finish in an hour. Only the sample ingest has been
  laid out, and only its synthesized netlist has been simulated (`make gls`).
- Three changes to the plan have not been through the design review: the
  tick is issued when its block is next to be posted rather than at any
  earlier point, a tick record enters the record FIFO only while it is
  empty, and the search job cost includes the delay-line fill.
- The loop bench never drives the C/N0 noise sum past 46 bits, so the
  normalization shift in front of the divider is not exercised.
- `rtl/search/sx_search_fft.sv` has about 690 lines of logic after its
  timing cuts, past the house limit of about 600, and is not yet split.
