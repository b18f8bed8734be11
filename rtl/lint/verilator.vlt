`verilator_config

// Every assertion macro reads its reset in "disable iff", which Verilator
// counts as a synchronous use of an asynchronous reset. The warning names the
// reset net rather than the assertion, so it can only be waived everywhere.
lint_off -rule SYNCASYNCNET

// The ASAP7 macro views are port lists only, so their outputs have no driver
// and their inputs no load. They share one file, as synthesis reads them as a
// library.
lint_off -rule UNDRIVEN -file "syn/asap7_macros_bb.v"
lint_off -rule UNUSEDSIGNAL -file "syn/asap7_macros_bb.v"
lint_off -rule DECLFILENAME -file "syn/asap7_macros_bb.v"

// Package constants also serve the testbenches and the C header check, so
// some have no user in the RTL.
lint_off -rule UNUSEDPARAM -file "rtl/common/sx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "rtl/port/sx_port_pkg.sv"

// AXI4-Lite protection bits carry nothing this block checks.
lint_off -rule UNUSEDSIGNAL -file "rtl/port/sx_port.sv" -match "*s_a?prot_i*"

// The loop engine needs only the channel split of the partition, and its
// control writes return no data.
lint_off -rule UNUSEDSIGNAL -file "rtl/loop/sx_loop.sv" -match "*'part_i'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/loop/sx_loop.sv" -match "*'rsp_i'*"

// The round robin's size parameters keep the names and defaults of the search
// package's constants, so its logic reads the same at the smaller sizes of
// the wait bound proof.
lint_off -rule VARHIDDEN -file "rtl/search/sx_search_wdrr.sv" -match "*upper scope*"
