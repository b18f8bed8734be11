# Post-synthesis timing of sx_top at the slow corner, run through ORFS (make run)

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set reports $::env(REPORTS_DIR)

# The reset trees are unbuffered until placement, so we leave recovery and
# removal to the layout flow and time data pins only
set sta_recovery_removal_checks_enabled 0

# Cells and macros
set cells 0
array set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros([$master getName])
  } else {
    incr cells
  }
}
puts "sx_top: $cells standard cells"
foreach name [lsort [array names macros]] {
  puts "sx_top: $macros($name) x $name"
}
report_design_area

# Constraint coverage
check_setup -verbose

# Netlist as synthesized
puts "sx_top: synthesized netlist"
report_worst_slack -max -digits 1
report_tns -digits 1

# Driver sizing
# We resize drivers against the slew and capacitance limits, as the flow does
# before placement. Buffers come only with placement, so a net that fans out
# to many macros still looks slower here than it will after layout.
repair_design
puts "sx_top: after driver sizing"
report_design_area
report_checks -path_delay max -path_group {clk fe_clk} -group_path_count 10 \
  -endpoint_path_count 1 -format summary
report_checks -path_delay max -path_group {clk fe_clk} -group_path_count 1000 \
  -endpoint_path_count 1 -format summary > $reports/sta_setup_summary.rpt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $reports/sta_setup.rpt
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $reports/sta_hold.rpt
report_check_types -max_slew -max_capacitance -violators > $reports/sta_limits.rpt

set setup_slack [sta::worst_slack -max]
puts [format "sx_top: worst setup slack %.1f ps, total negative %.1f ps" \
  $setup_slack [sta::total_negative_slack -max]]
puts [format "sx_top: worst hold slack %.1f ps" [sta::worst_slack -min]]

# Hold is repaired after clock tree synthesis, so only setup decides here
if {$setup_slack < 0.0} {
  puts "sx_top: setup timing FAILED"
  exit 1
}
puts "sx_top: setup timing met"
