# Timing constraints for sx_top and its units (ASAP7, times in ps)

current_design $::env(DESIGN_NAME)

# Clocks
# The front-end clock has no phase relation to the core clock, and every
# crossing goes through a synchronizer or the asynchronous FIFO.
set clk_period 1745.6
set fe_clk_period 24438.0

create_clock -name clk -period $clk_period [get_ports clk_i]
if {[llength [get_ports -quiet fe_clk_i]] > 0} {
  create_clock -name fe_clk -period $fe_clk_period [get_ports fe_clk_i]
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks fe_clk]
}

# Port delays
# Ports named fe_* belong to the front-end clock and all others to the core
# clock. Resets are timed as data until placement buffers them.
set io_max_fraction 0.30
set io_min_fraction 0.05

proc sx_port_clock {port} {
  if {[string match fe_* [get_full_name $port]] && [llength [get_clocks -quiet fe_clk]] > 0} {
    return fe_clk
  }
  return clk
}

foreach port [all_inputs -no_clocks] {
  set clock [sx_port_clock $port]
  set period [get_property [get_clocks $clock] period]
  set_input_delay -max [expr {$period * $io_max_fraction}] -clock $clock $port
  set_input_delay -min [expr {$period * $io_min_fraction}] -clock $clock $port
}

foreach port [all_outputs] {
  set clock [sx_port_clock $port]
  set period [get_property [get_clocks $clock] period]
  set_output_delay -max [expr {$period * $io_max_fraction}] -clock $clock $port
  set_output_delay -min [expr {$period * $io_min_fraction}] -clock $clock $port
}
