# Shaoxing-GNSS

Shaoxing-GNSS is a 128-channel L1-band GNSS tracking and search baseband in SystemVerilog. It tracks BPSK(1) and BOC(1,1)-family signals with five to nine correlators per channel, and it divides its correlators, search engine and memory bandwidth between two isolated software clients.

## Build and test

The tools are Verilator 5.052, Yosys with `read_slang`, slang and Verible. The test command, which CI runs through `.ci/run`, is:

```sh
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the simulation and the synthesis builds. `make elab` elaborates the synthesis build in Yosys and fails on any latch, combinational loop, undriven or multiply driven net. `make test` builds and runs every test in `dv/tests.list` and ends with `N passed, N failed`. A single testbench builds with `make build TB=<name>`, and `make format` runs Verible over the sources.
