# Shaoxing-GNSS build, lint, elaboration and test entry points

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

TOP ?= sx_top
TB ?=
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

DESIGN_F := rtl/sx_top.f
WAIVERS := rtl/lint/verilator.vlt
MACRO_BB := syn/asap7_macros_bb.v

# Testbenches build from dv/tb/<name>/tb.f with top module tb_<name>, on
# every core unless SIM_JOBS says otherwise
SIM_JOBS ?= 0
SIM_FLAGS = --binary --timing --assert -j $(SIM_JOBS) -Wno-fatal --timescale 1ps/1ps \
  --x-assign unique --x-initial unique +define+SX_SIM -MAKEFLAGS OPT_FAST=-O2 \
  $(if $(OBJCACHE),-MAKEFLAGS OBJCACHE=$(OBJCACHE))

# Compiler cache for the C++ of the benches, where the machine has one. The
# planted-fault builds differ from each other in one module, so most of their
# objects come from the cache.
OBJCACHE ?= $(shell command -v ccache)

.PHONY: all lint elab test test-long build format clean mutants formal formal-full coverage

all: lint elab test

# The synthesis pass compiles the assertions out, so parameters and signals
# that only assertions read are unused there. The simulation pass above it
# still reports every unused parameter and signal.
lint:
	@mkdir -p build/lint
	$(VERILATOR) --lint-only -Wall --Mdir build/lint --top-module $(TOP) -f $(DESIGN_F) $(WAIVERS)
	$(VERILATOR) --lint-only -Wall --Mdir build/lint --top-module $(TOP) \
	  +define+SYNTHESIS+SX_ASAP7_MACROS -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
	  -f $(DESIGN_F) $(MACRO_BB) $(WAIVERS)
	$(SLANG) -q -Werror --top $(TOP) -f $(DESIGN_F)
	$(SLANG) -q -Werror --top $(TOP) -DSYNTHESIS -DSX_ASAP7_MACROS -f $(DESIGN_F) $(MACRO_BB)
	@echo "lint clean"

elab:
	@mkdir -p build/elab
	TMPDIR=/tmp ELAB_TOP=$(TOP) $(YOSYS) -q -l build/elab/elab.log -c syn/elab.tcl

# Every bench is built with coverage counters, and each passing test leaves
# its data in build/cov/data for make coverage
test:
	python3 dv/run_tests.py -j $(JOBS) --coverage

# The 200-job search fairness runs, past the CI budget
test-long:
	python3 dv/run_tests.py -j $(JOBS) --tests dv/tests_long.list --timeout 7200

# COVERAGE=1 builds with line and cover-point counters into build/cov/<name>
COVERAGE ?=
COV_FLAGS := --coverage-line --coverage-user
BUILD_DIR = $(if $(COVERAGE),build/cov/$(TB),build/$(TB))

build:
	@test -n "$(TB)" || { echo "usage: make build TB=<testbench>"; exit 2; }
	@mkdir -p $(BUILD_DIR)
	$(VERILATOR) $(SIM_FLAGS) $(if $(COVERAGE),$(COV_FLAGS)) --Mdir $(BUILD_DIR) -o sim \
	  --top-module tb_$(TB) -f dv/tb/$(TB)/tb.f $(WAIVERS)

# Merge and report the data of make test, or run TESTS="a b" first and report those
TESTS ?=
coverage:
	python3 dv/coverage/coverage.py -j $(JOBS) $(TESTS)

format:
	$(VERIBLE_FORMAT) --flagfile=.verible-format --inplace \
	  $$(find rtl dv syn -name '*.sv' -o -name '*.svh' -o -name '*.v')

clean:
	rm -rf build

# Synthesis and slow-corner timing through the OpenROAD flow in FLOW_HOME
FLOW_HOME ?= /opt/orfs/flow
SYNTH_UNIT ?= sx_top
SYNTH_FLOW = DESIGN_NAME=$(SYNTH_UNIT) TMPDIR=/tmp nice -n 15 $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/build/synth

.PHONY: synth synth-units pnr pnr-report

synth:
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=sta

# The seven units one by one, in parallel, each with its ports budgeted as in the SDC
SYNTH_UNITS = sx_ingest sx_sched sx_corr sx_disc sx_loop sx_search sx_port
synth-units: $(addprefix synth-unit-,$(SYNTH_UNITS))
synth-unit-%:
	$(MAKE) --no-print-directory synth SYNTH_UNIT=$*

# Layout of one unit through the whole flow, from the same config and SDC
PNR_UNIT ?= sx_ingest
pnr:
	DESIGN_NAME=$(PNR_UNIT) nice -n 15 $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/build/pnr

# README row of a finished layout: size, cells, area, slack per corner, DRC, memory
pnr-report:
	DESIGN_NAME=$(PNR_UNIT) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/build/pnr \
	  run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report

# Gate-level simulation of the synthesized ingest: its unit bench in Verilator,
# and a reset from X in Icarus with the platform's own four-state cells. The
# Verilator build leaves the SEQ cell models out for dv/gls/asap7_seq_cells.v,
# because Verilator runs their UDP flops with a race on a shared clock edge.
GLS_UNIT := sx_ingest
GLS_TESTS := ingest_saturation ingest_unit ingest_unit_s2
GLS_NETLIST := build/synth/results/asap7/$(GLS_UNIT)/base/1_2_yosys.v
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(GLS_CELL_DIR)/*RVT*.v)) \
  $(GLS_CELL_DIR)/dff.v $(GLS_CELL_DIR)/empty.v dv/gls/asap7_seq_cells.v
GLS_X_CELLS = $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
GLS_IVERILOG ?= iverilog
GLS_FLAGS := --binary --timing --assert -j 2 -Wno-fatal --timescale-override 1ps/1ps \
  --x-assign unique --x-initial unique +define+SX_SIM -MAKEFLAGS OPT_FAST=-O1

.PHONY: gls

gls:
	@test -f $(GLS_CELL_DIR)/empty.v || \
	  { echo "gls: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@for tool in $(VERILATOR) $(GLS_IVERILOG) vvp; do \
	  command -v $$tool > /dev/null || { echo "gls: $$tool not found"; exit 1; }; \
	done
	DESIGN_NAME=$(GLS_UNIT) TMPDIR=/tmp nice -n 15 $(MAKE) --no-print-directory \
	  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/build/synth NUM_CORES=2 synth
	@test -f $(GLS_NETLIST) || { echo "gls: no netlist at $(GLS_NETLIST)"; exit 1; }
	@mkdir -p build/gls
	nice -n 15 $(VERILATOR) $(GLS_FLAGS) --Mdir build/gls -o sim --top-module tb_ingest \
	  -f dv/gls/ingest.f $(GLS_NETLIST) $(GLS_CELLS) $(WAIVERS) > build/gls/build.log 2>&1 || \
	  { tail -20 build/gls/build.log; exit 1; }
	$(GLS_IVERILOG) -g2012 -o build/gls/ingest_reset_x.vvp -s tb_ingest_reset_x \
	  dv/gls/tb_ingest_reset_x.sv $(GLS_NETLIST) $(GLS_X_CELLS) dv/tb/ram_macro/asap7_macro_models.sv \
	  > build/gls/reset_x_build.log 2>&1 || { tail -20 build/gls/reset_x_build.log; exit 1; }
	nice -n 15 python3 dv/gls/run_gls.py -j 2 --vvp build/gls/ingest_reset_x.vvp $(GLS_TESTS)

# Gate-level simulation of the whole block from the netlist of `make synth`: a
# test of both clients in the top-level bench and a reset from X in Icarus.
# The flow's synthesis step is rerun only when the RTL is newer than its netlist.
# Yosys flattens the cells into the netlist for the Verilator build.
GLS_TOP_NETLIST := build/synth/results/asap7/sx_top/base/1_2_yosys.v
GLS_TOP_FLAT := build/gls_top/sx_top_flat.v
GLS_TOP_TESTS := two_client_dumps
GLS_COMB_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(GLS_CELL_DIR)/*RVT*.v))
GLS_FLAT_CELLS = $(patsubst $(GLS_CELL_DIR)/%,build/gls_top/cells/%,$(GLS_COMB_CELLS)) \
  $(GLS_CELL_DIR)/dff.v $(GLS_CELL_DIR)/empty.v dv/gls/asap7_seq_cells.v

.PHONY: gls-top

gls-top:
	@test -f $(GLS_CELL_DIR)/empty.v || \
	  { echo "gls-top: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@for tool in $(VERILATOR) $(GLS_IVERILOG) vvp; do \
	  command -v $$tool > /dev/null || { echo "gls-top: $$tool not found"; exit 1; }; \
	done
	DESIGN_NAME=sx_top TMPDIR=/tmp nice -n 15 $(MAKE) --no-print-directory \
	  -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/build/synth synth
	@test -f $(GLS_TOP_NETLIST) || { echo "gls-top: no netlist at $(GLS_TOP_NETLIST)"; exit 1; }
	@mkdir -p build/gls_top/cells
	for cells in $(GLS_COMB_CELLS); do \
	  sed -e '/^\s*specify/,/^\s*endspecify/d' -e '/^\s*primitive/,/^\s*endprimitive/d' $$cells \
	    > build/gls_top/cells/$$(basename $$cells); \
	done
	GLS_FLAT_TOP=sx_top GLS_FLAT_NETLIST=$(GLS_TOP_NETLIST) GLS_FLAT_OUT=$(GLS_TOP_FLAT) \
	  GLS_FLAT_CELLS="$(GLS_FLAT_CELLS)" nice -n 15 $(YOSYS) -q -l build/gls_top/flatten.log \
	  -c dv/gls/flatten.tcl > /dev/null
	nice -n 15 $(VERILATOR) $(GLS_FLAGS) +define+SX_GLS --Mdir build/gls_top -o sim --top-module tb_top \
	  -f dv/gls/top.f $(GLS_TOP_FLAT) $(WAIVERS) > build/gls_top/build.log 2>&1 || \
	  { tail -20 build/gls_top/build.log; exit 1; }
	$(GLS_IVERILOG) -g2012 -o build/gls_top/top_reset_x.vvp -s tb_top_reset_x \
	  dv/gls/tb_top_reset_x.sv $(GLS_TOP_NETLIST) $(GLS_X_CELLS) dv/tb/ram_macro/asap7_macro_models.sv \
	  > build/gls_top/reset_x_build.log 2>&1 || { tail -20 build/gls_top/reset_x_build.log; exit 1; }
	nice -n 15 python3 dv/gls/run_gls.py -j 2 --target gls_top --timeout 7200 \
	  --vvp build/gls_top/top_reset_x.vvp $(GLS_TOP_TESTS)

# Planted faults of the units whose own tests pass, each on a copy of the tree
MUTANT_UNITS ?= ingest corr sched port loop search disc
mutants:
	python3 dv/mutants/mutants.py run $(MUTANT_UNITS) -j $(JOBS)

# Proofs of dv/formal/<name>/<name>.sby; anything but a pass fails
formal:
	@mkdir -p build/formal
	@status=0; \
	for proof in dv/formal/*/*.sby; do \
	  name=$$(basename $$proof .sby); \
	  rm -rf build/formal/$$name; \
	  if TMPDIR=/tmp timeout 1200 sby -f -d build/formal/$$name $$proof > build/formal/$$name.log 2>&1 && \
	     grep -q "DONE (PASS" build/formal/$$name.log; then \
	    echo "PASS  $$name"; \
	  else \
	    echo "FAIL  $$name (build/formal/$$name.log)"; status=1; \
	  fi; \
	done; \
	exit $$status

# The wait bound proof at the full size, past the CI budget
formal-full:
	@mkdir -p build/formal
	@rm -rf build/formal/wdrr_wait_full
	@if TMPDIR=/tmp timeout 3600 sby -f -d build/formal/wdrr_wait_full dv/formal/wdrr_wait/wdrr_wait.sby full \
	     > build/formal/wdrr_wait_full.log 2>&1 && grep -q "DONE (PASS" build/formal/wdrr_wait_full.log; then \
	  echo "PASS  wdrr_wait full"; \
	else \
	  echo "FAIL  wdrr_wait full (build/formal/wdrr_wait_full.log)"; exit 1; \
	fi
