# Timing constraints for sx_top and its units (ASAP7, times in ps)

current_design $::env(DESIGN_NAME)

# Clocks
set clk_period 1745.6
set fe_clk_period 24438.0

create_clock -name clk -period $clk_period [get_ports clk_i]
if {[llength [get_ports -quiet fe_clk_i]] > 0} {
  create_clock -name fe_clk -period $fe_clk_period [get_ports fe_clk_i]
}

# Core clock latency
# A unit's core ports are driven and read by flops of its neighbours, which
# sit on a clock tree like its own. The mean insertion delay over the flops
# of the sx_sched tree (make pnr) came to 445 ps at the slow corner and
# 305 ps at the fast corner, so we refer the core ports to virtual clocks
# that arrive that late. Every unit takes these two figures, because they
# are the block's latency budget: when the units are put together, the top
# level balances each unit's tree to them, whatever the unit's own tree is.
# An input may be launched as early as the fast tree (hold) or as late as
# the slow tree (setup). Setup checks take a capture clock's early latency
# and hold checks its late one, so the capture clock gets the slow figure as
# its early latency and the fast one as its late latency. Each output check
# then sees the neighbour's tree at the corner where that check binds, and
# make pnr-report times the outputs again with each corner's own figure.
# Until the tree is built, the real clock arrives at the slow tree's delay
# too, so the setup figures before placement are the same as without any
# latency.
set clk_insertion_slow 445.0
set clk_insertion_fast 305.0

set_clock_latency $clk_insertion_slow [get_clocks clk]

# Only a source latency survives set_propagated_clock on a virtual clock
create_clock -name clk_launch -period $clk_period
set_clock_latency -source -early $clk_insertion_fast [get_clocks clk_launch]
set_clock_latency -source -late $clk_insertion_slow [get_clocks clk_launch]
create_clock -name clk_capture -period $clk_period
set_clock_latency -source -early $clk_insertion_slow [get_clocks clk_capture]
set_clock_latency -source -late $clk_insertion_fast [get_clocks clk_capture]

# Clock crossing
# The core and front-end clocks have no phase relation. Every path between
# them is bounded to one core period without clock latency, instead of being
# cut. The FIFO's storage is written on fe_clk_i and read through the core's
# read pointer, which is safe only if that data settles before the write
# pointer has passed its two synchronizer flops and the empty flag, and the
# Gray pointers must reach the other side within one pointer step of each
# other. One core period covers both. Hold has no meaning between the two
# clocks, so it is not checked there.
if {[llength [get_clocks -quiet fe_clk]] > 0} {
  set core_clocks [get_clocks {clk clk_launch clk_capture}]
  set_max_delay -ignore_clock_latency -from $core_clocks -to [get_clocks fe_clk] $clk_period
  set_max_delay -ignore_clock_latency -from [get_clocks fe_clk] -to $core_clocks $clk_period
  set_false_path -hold -from $core_clocks -to [get_clocks fe_clk]
  set_false_path -hold -from [get_clocks fe_clk] -to $core_clocks

  # Each reset pin also resets the other clock's side through a reset
  # synchronizer, which asserts at once and retimes only the release, so no
  # delay bound applies from a reset pin to the other clock.
  set_false_path -from [get_ports fe_rst_ni] -to $core_clocks
  set_false_path -from [get_ports rst_ni] -to [get_clocks fe_clk]
}

# Port delays
# Ports named fe_* belong to the front-end clock and all others to the core
# clock. Resets are timed as data until placement buffers them. Each side of
# a port gets 30% of the period for its logic and wire, and at least 5%,
# which stands for the neighbour's clock-to-output and wire.
set io_max_fraction 0.30
set io_min_fraction 0.05

proc sx_port_clock {port core_clock} {
  if {[string match fe_* [get_full_name $port]] && [llength [get_clocks -quiet fe_clk]] > 0} {
    return fe_clk
  }
  return $core_clock
}

foreach port [all_inputs -no_clocks] {
  set clock [sx_port_clock $port clk_launch]
  set period [get_property [get_clocks $clock] period]
  set_input_delay -max [expr {$period * $io_max_fraction}] -clock $clock $port
  set_input_delay -min [expr {$period * $io_min_fraction}] -clock $clock $port
}

foreach port [all_outputs] {
  set clock [sx_port_clock $port clk_capture]
  set period [get_property [get_clocks $clock] period]
  set_output_delay -max [expr {$period * $io_max_fraction}] -clock $clock $port
  set_output_delay -min [expr {$period * $io_min_fraction}] -clock $clock $port
}
