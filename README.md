# Shaoxing-GNSS

Shaoxing-GNSS is a 128-channel L1-band GNSS tracking and search baseband in
SystemVerilog. Two isolated software clients share it: each has its own
register port, channels, code memory, quota and record ring, and neither can
see or slow the other. This release contains the sample ingest, the scheduler,
the replica and correlator engine and the client ports, running end to end
from the front-end port to raw dump records in system memory. The
discriminators, the loop engine and the search engine are not built yet (see
the known issues).

```
 fe_clk_i                          clk_i (572.88 MHz)
 4-bit I/Q --> sx_ingest ------> raw and decimated rings ---------+
               async FIFO,       block posts                      |
               sample counter         |                           v
                                      v                  +----------------+
 s0_ AXI4-Lite --+            +-------------+  visits    |    sx_corr     |
                 |  commands  |  sx_sched   | ---------> | NCO, code mem, |
 s1_ AXI4-Lite --+--> sx_port | contexts,   | <--------- | 10 correlators |
                 |            | rounds,     |  writeback | x 8 lanes      |
 irq_o <---------+            | admission   |            +----------------+
                 |            +-------------+                   | dumps
 m_ AXI4 <-------+<---------------------------------------------+
 (records)        record FIFOs, one ring per client
```

## Features

- Front end: 4-bit I/Q at 40.92 Msps through a 16-entry gray-pointer FIFO.
  The 40-bit sample counter counts every sample period, including samples lost
  to overflow or to cycles with valid low, which mark their blocks void.
- Rings: 4,096 raw samples and the decimated ring (sums of four) for 16 blocks
  of 256 samples, with per-block tags and void flags.
- Engine: visits of 32 compute cycles on eight lanes, 32-bit carrier phase
  with a 48-bit running frequency and a rate word, code NCO with 32-bit
  fraction, primary, data and secondary codes up to 16,384 chips from a
  1-Mbit code memory partitioned by client, sine-phased BOC(1,1), nine
  quarter-chip taps and a data arm, 24-bit saturating accumulators, a run-time
  dump length with the epoch split at the exact sample, decimated visits over
  four blocks, span advance across gaps of any length, carrier and slew
  commands applied exactly once, and the tick latch with the decimated 3/8
  correction.
- Scheduler: configuration, control and NCO state stores with one writer each,
  rounds in block order issued by priority encoders, a command port for host,
  loop and search sources, generation counts, admission by per-client quota
  and the 94-unit total, decimated channels placed in the least loaded phase,
  and per-client rebalancing after a disable with the freed units held until
  the phases are within one, so a round stays within 95 visits.
- Client ports: two AXI4-Lite maps with partition-relative channels and code
  memory, the partition lock (refused when quotas exceed 94 units or the
  clients' system-memory windows overlap), SLVERR on invalid accesses,
  interrupts, and a 64-bit AXI4 manager writing 64-byte records to each
  client's ring, which must lie inside the client's window, with a weighted
  share of the bursts.

The documents are in `doc/`: `interface.rst` (ports, registers, records,
resets), `engine.rst` (bit-exact arithmetic), `ingest.rst`, `scheduler.rst`,
`verification.rst` and `design_review.rst`. Software uses
`sw/include/sx_regs.h`.

## Build and test

The tools are Verilator 5.052, Yosys with `read_slang`, slang and Verible.
The test command, which CI runs through `.ci/run`, is:

```sh
make lint elab test mutants
```

`make lint` runs Verilator `-Wall` and slang on the simulation and synthesis
builds. `make elab` elaborates the synthesis build in Yosys and fails on any
latch, combinational loop, undriven or multiply driven net. `make test` builds
and runs every test in `dv/tests.list` and ends with `N passed, N failed`.
`make mutants` runs the planted faults of `dv/mutants/mutants.tsv`. A single
testbench builds with `make build TB=<name>`, and `make synth` runs synthesis
and slow-corner timing through the OpenROAD flow.

## Measured results

| figure | value | target | measured by |
|---|---|---|---|
| worst full-rate dump latency at 94 units | 6,498 cycles | 7,168 | `make test` (full_load) |
| worst decimated dump latency at 94 units | 17,202 cycles | 17,920 | `make test` (full_load) |
| worst full-rate dump latency, decimated churn | 6,712 cycles | 7,168 | `make test` (churn) |
| worst decimated dump latency, decimated churn | 16,214 cycles | 17,920 | `make test` (churn) |
| engine visit interval, back to back | 34 cycles | 36 | `make test` (corr_unit) |
| engine preparation latency, worst | 39 cycles | | `make test` (corr_prep_unit) |
| planted faults | 15 killed, 2 proved equivalent, 1 waived of 18 | all | `make mutants` |

The latencies run from the front-end edge that delivers an epoch's last
sample to the OKAY response of its record's burst, so they are slightly above
the latency from the ring write. The full-load figures are without the search
engine, which is not built. The decimated margin is small, about 4% of the
target.

`make synth` (Yosys and OpenSTA on ASAP7 at the slow corner, before
placement, so without wire delay and after driver sizing only) gives:

| figure | value | target |
|---|---|---|
| standard cells | 412,446 | |
| macros | 16 fakeram7_2048x39 (code memory), 12 fakeram7_128x64 (NCO state), 6 fakeregfile_128x64 (rings) | |
| worst setup slack, core clock | +33.4 ps | >= 0 at 1,745.6 ps |
| worst hold slack, fast corner, ideal clocks | -2.0 ps | fixed after clock tree synthesis |

It ran on the release's RTL before two last changes that only restructure
code: two priority-encoder functions moved into the scheduler package, and the
two copies of the port's request arbiter replaced by one module. The paths with the
least slack are the engine's issue pointer into the lane sign registers and
the scheduler's phase counts. An earlier run, before the code memory request
was registered and the memory rebuilt from 16 larger macros, failed by 605 ps.

## Known issues

- The discriminators, the loop engine and the search engine are not built, so
  there are no tracking or search records and the loop and search lanes of
  the command port are idle.
- The measurement tick is not issued yet. The engine latches a tick when a
  visit carries one, but the scheduler never does, so the tick invariant
  checker has nothing to check.
- A decimated channel moved to another phase by rebalancing skips the one to
  three blocks between its old and new groups as a span, so its epochs there
  are flagged invalid and those samples enter no epoch. The planned short
  visit needs an engine change.
- Timing is met only before placement, with 33 ps of margin and no wire
  delay. No layout has been run.
- The design is large for its function. The scheduler keeps its
  configuration and control stores in flops (about 46,000), and the port's
  record FIFOs take about 8,000 more.
- The full-load test runs without the search engine, and the isolation test
  under a flooding search client is not written.
- No coverage figure and no formal proof exist yet.
