# Flatten a synthesized netlist into its cells' logic for Verilator

# Verilator spends most of its conversion inlining half a million cell
# instances, so we let Yosys flatten them first. The cell files come without
# their specify blocks and UDP tables, which the Yosys frontend cannot read,
# and the flops are the models of asap7_seq_cells.v and dff.v. The memory
# macros stay instances and get their simulation models in Verilator.
set top $::env(GLS_FLAT_TOP)
set netlist $::env(GLS_FLAT_NETLIST)
set output $::env(GLS_FLAT_OUT)

yosys read_verilog {*}$::env(GLS_FLAT_CELLS)
yosys read_verilog syn/asap7_macros_bb.v
yosys read_verilog $netlist
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
yosys write_verilog -noattr $output
