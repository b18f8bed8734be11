# Post-synthesis timing of one design at the slow corner, run through ORFS (make run)

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set reports $::env(REPORTS_DIR)
set design $::env(DESIGN_NAME)
set groups {}
foreach clock {clk clk_launch clk_capture fe_clk} {
  if {[llength [get_clocks -quiet $clock]] > 0} {
    lappend groups $clock
  }
}

# The reset trees are unbuffered until placement, so we leave recovery and
# removal to the layout flow and time data pins only
set sta_recovery_removal_checks_enabled 0

# Cells and macros
# Replicas of a fan-out register are named *_rep_q in the RTL and kept apart
# in synthesis, so we count their flops by that name. In the whole block each
# figure is also split by unit, from the unit's instance name at the top. A
# unit below the keep size is flattened into the top level, where its
# generated cells lose their names, so only its named cells count for it.
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set units {}
array set unit_seq {}
foreach cell [get_cells *] {
  set inst [sta::sta_to_db_inst $cell]
  set master [$inst getMaster]
  set unit $design
  if {$design eq "sx_top"} {
    if {[regexp {^u_(ingest|sched|corr|disc|loop|search|port)(\W)} [$inst getName] -> name separator]} {
      set unit sx_$name
      if {$separator eq "/"} {
        set kept($unit) 1
      }
    }
  }
  if {$unit ni $units} {
    lappend units $unit
    foreach count {cells flops replicas area} {
      set ${count}($unit) 0
    }
  }
  set area($unit) [expr {$area($unit) + [$master getWidth] * [$master getHeight] / double($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros($unit,[$master getName])
    lappend unit_seq($unit) $cell
  } else {
    incr cells($unit)
    if {[regexp {DFF|DHL|DLL} [$master getName]]} {
      incr flops($unit)
      lappend unit_seq($unit) $cell
      if {[regexp {_rep_q([\\\[$]|$)} [$inst getName]]} {
        incr replicas($unit)
      }
    }
  }
}
set total_cells 0
set total_flops 0
set total_replicas 0
foreach unit [lsort $units] {
  incr total_cells $cells($unit)
  incr total_flops $flops($unit)
  incr total_replicas $replicas($unit)
  if {$design ne "sx_top"} {
    continue
  } elseif {$unit eq $design} {
    set place "top level and flattened units"
  } elseif {[info exists kept($unit)]} {
    set place $unit
  } else {
    set place "$unit, flattened into the top level, named cells only"
  }
  puts [format "%s: %s: %d standard cells, %d flops, %d replica flops, %.1f um^2 with macros" \
    $design $place $cells($unit) $flops($unit) $replicas($unit) $area($unit)]
}
puts "$design: $total_cells standard cells, $total_flops flops, $total_replicas replica flops"
foreach key [lsort [array names macros]] {
  lassign [split $key ,] unit name
  puts "$design: [expr {$unit eq $design ? {} : "$unit: "}]$macros($key) x $name"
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

# Paths inside and between units
# The worst path between two flops or macros of each unit, and the worst path
# into it from those of the others
if {$design eq "sx_top"} {
  set inside_rpt $reports/sta_inside_units.rpt
  set between_rpt $reports/sta_between_units.rpt
  file delete $inside_rpt $between_rpt
  foreach unit [lsort $units] {
    if {$unit eq $design} {
      continue
    }
    puts "$design: worst path inside $unit"
    report_checks -path_delay max -from $unit_seq($unit) -to $unit_seq($unit) -format summary
    report_checks -path_delay max -from $unit_seq($unit) -to $unit_seq($unit) \
      -fields {slew cap fanout} -digits 1 >> $inside_rpt
    set others {}
    foreach other $units {
      if {$other ne $unit && $other ne $design} {
        lappend others {*}$unit_seq($other)
      }
    }
    set from $others
    set to $unit_seq($unit)
    puts "$design: worst path from the other units into $unit"
    report_checks -path_delay max -from $from -to $to -format summary
    report_checks -path_delay max -from $from -to $to -fields {slew cap fanout} \
      -digits 1 >> $between_rpt
  }
}

# Clock crossing
# Worst slack of the one-period bound each way
if {[llength [get_clocks -quiet fe_clk]] > 0} {
  set fe_clock [get_clocks fe_clk]
  set core_clocks [get_clocks {clk clk_launch clk_capture}]
  foreach {direction from to} [list "fe_clk to core" $fe_clock $core_clocks \
                                 "core to fe_clk" $core_clocks $fe_clock] {
    set worst ""
    foreach path_end [find_timing_paths -from $from -to $to -path_delay max -scenes WC \
                        -group_path_count 1 -endpoint_path_count 1] {
      if {[$path_end is_path_delay]} {
        set slack [get_property $path_end slack]
        if {$worst eq "" || $slack < $worst} {
          set worst $slack
        }
      }
    }
    if {$worst eq ""} {
      puts "$design: no $direction crossing path"
      exit 1
    }
    puts [format "%s: worst %s crossing slack %.1f ps" $design $direction $worst]
  }
}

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
