# README row of a finished layout, run through ORFS (make run) by make pnr-report

source $::env(SCRIPTS_DIR)/load.tcl

set design $::env(DESIGN_NAME)
set results $::env(RESULTS_DIR)
set logs $::env(LOG_DIR)

proc fail {message} {
  puts stderr "pnr-report: $::env(DESIGN_NAME): $message"
  exit 1
}

proc need_file {path} {
  if {![file readable $path]} {
    fail "missing $path"
  }
  return $path
}

proc read_text {path} {
  set channel [open [need_file $path]]
  set text [read $channel]
  close $channel
  return $text
}

# Routed database with its extracted parasitics
need_file $results/6_final.odb
need_file $results/6_final.sdc
load_design 6_final.odb 6_final.sdc
read_spef [need_file $results/6_final.spef]
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

# Die size and core utilization
set die [$block getDieArea]
set die_width [expr {[$die dx] / double($dbu)}]
set die_height [expr {[$die dy] / double($dbu)}]
set core [$block getCoreArea]
set core_area [expr {[$core dx] / double($dbu) * [$core dy] / double($dbu)}]

# Cells and area
# Fill, tap and decap cells are left out of the count and the area
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] / double($dbu) * [$master getHeight] / double($dbu)}]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && ![$master isFiller] && ![$master isEndCap]
            && ![string match "TAPCELL*" [$master getName]]
            && ![string match "DECAP*" [$master getName]]} {
    incr cells
  } else {
    continue
  }
  set cell_area [expr {$cell_area + $area}]
}
if {$cells == 0 || $core_area <= 0.0} {
  fail "no standard cells or no core area in 6_final.odb"
}

# Signal nets with more than one pin and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Worst slack per corner
foreach corner {WC BC} {
  if {[sta::find_scene $corner] eq "NULL"} {
    fail "no $corner corner in the loaded design"
  }
  set setup($corner) [sta::worst_slack -max -scene $corner]
  set hold($corner) [sta::worst_slack -min -scene $corner]
  if {abs($setup($corner)) > 1e20 || abs($hold($corner)) > 1e20} {
    fail "no constrained path at the $corner corner"
  }
}

# Clock crossing
# Worst slack of the one-period bound each way, per corner
proc crossing_slack {from to corner} {
  set worst ""
  foreach path_end [find_timing_paths -from $from -to $to -path_delay max -scenes $corner \
                      -group_path_count 1 -endpoint_path_count 1] {
    if {[$path_end is_path_delay]} {
      set slack [get_property $path_end slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
  }
  return $worst
}

set crossings {}
if {[llength [get_clocks -quiet fe_clk]] > 0} {
  set fe_clock [get_clocks fe_clk]
  set core_clocks [get_clocks {clk clk_launch clk_capture}]
  foreach corner {WC BC} {
    foreach {direction from to} [list "fe_clk to core" $fe_clock $core_clocks \
                                   "core to fe_clk" $core_clocks $fe_clock] {
      set slack [crossing_slack $from $to $corner]
      if {$slack eq ""} {
        fail "no $direction crossing path at the $corner corner"
      }
      lappend crossings [format "%s: %s crossing, %s: worst max-delay slack %+.1f ps" \
        $design $direction $corner $slack]
    }
  }
}

# Port latency per corner
# The SDC gives each virtual clock the fast tree's latency on one edge, which
# is optimistic for the outputs' hold at WC and setup at BC. We time again
# with both edges at the corner's own tree, read back from clk_launch.
set sdc_text [read_text $results/6_final.sdc]
foreach {corner edge} {WC late BC early} {
  if {![regexp [format {set_clock_latency -source -%s (\S+) \[get_clocks \{clk_launch\}\]} $edge] \
          $sdc_text -> latency]} {
    fail "no $edge source latency of clk_launch in 6_final.sdc"
  }
  set_clock_latency -source $latency [get_clocks {clk_launch clk_capture}]
  set port_latency($corner) $latency
  set port_setup($corner) [sta::worst_slack -max -scene $corner]
  set port_hold($corner) [sta::worst_slack -min -scene $corner]
}

# Router violations after the last detailed routing pass
set route_metrics [read_text $logs/5_2_route.json]
if {![regexp {"detailedroute__route__drc_errors":\s*(\d+)} $route_metrics -> drc]} {
  fail "no detailedroute__route__drc_errors in 5_2_route.json"
}

# Peak resident memory of any step of the flow
set peak_kb 0
set peak_step ""
foreach log [glob -nocomplain $logs/*.log] {
  foreach {-> kb} [regexp -all -inline {Peak memory: (\d+)KB} [read_text $log]] {
    if {$kb > $peak_kb} {
      set peak_kb $kb
      set peak_step [file rootname [file tail $log]]
    }
  }
}
if {$peak_kb == 0} {
  fail "no peak memory line in $logs"
}

proc grouped {count} {
  regsub -all {\d(?=(\d{3})+$)} $count {&,} count
  return $count
}

# Slack as the SDC gives it and with each corner's own port latency
# The row takes the worse of the two
foreach corner {WC BC} {
  foreach {check sdc own} [list setup $setup($corner) $port_setup($corner) \
                             hold $hold($corner) $port_hold($corner)] {
    puts [format "%s: %s %s: %+.1f ps with the SDC latencies, %+.1f ps with %.0f ps on both virtual clocks" \
      $design $corner $check $sdc $own $port_latency($corner)]
    set ${check}($corner) [expr {min($sdc, $own)}]
  }
}
foreach line $crossings {
  puts $line
}

puts "| unit | die | cells | area | utilization | setup WC | hold WC | setup BC | hold BC | router DRC | unrouted nets | peak memory |"
puts "|---|---|---|---|---|---|---|---|---|---|---|---|"
puts [format "| %s | %.1f x %.1f um | %s cells, %d macros | %s um2 | %.1f%% | %+.1f ps | %+.1f ps | %+.1f ps | %+.1f ps | %d | %d | %.1f GB (%s) |" \
  $design $die_width $die_height [grouped $cells] $macros [grouped [expr {round($cell_area)}]] \
  [expr {100.0 * $cell_area / $core_area}] \
  $setup(WC) $hold(WC) $setup(BC) $hold(BC) $drc $unrouted \
  [expr {$peak_kb / 1048576.0}] $peak_step]
