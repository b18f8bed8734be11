# Post-synthesis timing of one design at the slow corner, run through ORFS (make run)

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set reports $::env(REPORTS_DIR)
set design $::env(DESIGN_NAME)
set groups {}
foreach clock {clk fe_clk} {
  if {[llength [get_clocks -quiet $clock]] > 0} {
    lappend groups $clock
  }
}

# The reset trees are unbuffered until placement, so we leave recovery and
# removal to the layout flow and time data pins only
set sta_recovery_removal_checks_enabled 0

# Cells and macros
# Replicas of a fan-out register are named *_rep_q in the RTL and kept apart
# in synthesis, so we count their flops by that name.
set cells 0
set flops 0
set replicas 0
array set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros([$master getName])
  } else {
    incr cells
    if {[regexp {DFF|DHL|DLL} [$master getName]]} {
      incr flops
      if {[regexp {_rep_q([\\\[$]|$)} [$inst getName]]} {
        incr replicas
      }
    }
  }
}
puts "$design: $cells standard cells, $flops flops, $replicas replica flops"
foreach name [lsort [array names macros]] {
  puts "$design: $macros($name) x $name"
}
report_design_area

# Constraint coverage
check_setup -verbose

# Netlist as synthesized
puts "$design: synthesized netlist"
report_worst_slack -max -digits 1
report_tns -digits 1

# Driver sizing
# We resize drivers against the slew and capacitance limits, as the flow does
# before placement. Buffers come only with placement, so a net that fans out
# to many macros still looks slower here than it will after layout.
# The synchronized resets fan out to every flop of their domain, and placement
# would buffer them. Gain-based buffering builds that tree before placement.
repair_design -pre_placement -buffer_gain 4.0
puts "$design: after driver sizing"
report_design_area
report_checks -path_delay max -path_group $groups -group_path_count 10 \
  -endpoint_path_count 1 -format summary
report_checks -path_delay max -path_group $groups -group_path_count 1000 \
  -endpoint_path_count 1 -format summary > $reports/sta_setup_summary.rpt
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $reports/sta_setup.rpt
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $reports/sta_hold.rpt
report_check_types -max_slew -max_capacitance -violators > $reports/sta_limits.rpt

set setup_slack [sta::worst_slack -max]
puts [format "$design: worst setup slack %.1f ps, total negative %.1f ps" \
  $setup_slack [sta::total_negative_slack -max]]
puts [format "$design: worst hold slack %.1f ps" [sta::worst_slack -min]]

# Hold is repaired after clock tree synthesis, so only setup decides here
if {$setup_slack < 0.0} {
  puts "$design: setup timing FAILED"
  exit 1
}
puts "$design: setup timing met"
