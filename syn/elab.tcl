# Elaborate the synthesis build and fail on latches, loops and bad drivers

set top sx_top
if {[info exists ::env(ELAB_TOP)]} {
  set top $::env(ELAB_TOP)
}
set file_list rtl/sx_top.f
if {[info exists ::env(ELAB_FILES)]} {
  set file_list $::env(ELAB_FILES)
}

yosys read_slang -DSYNTHESIS -DSX_ASAP7_MACROS -f $file_list syn/asap7_macros_bb.v --top $top
yosys hierarchy -check -top $top
yosys proc

# read_slang drives a variable that has no driver from an x constant through
# a $buf cell. Yosys cells carry x constants for other reasons (mux padding,
# unclocked read ports), so only x on a $buf input counts as undriven.
file mkdir build/elab
set netlist build/elab/$top.il
yosys write_rtlil $netlist
set undriven 0
set cell_type ""
set from_x 0
set handle [open $netlist r]
while {[gets $handle line] >= 0} {
  if {[regexp {^\s*cell (\S+)} $line -> type]} {
    set cell_type $type
    set from_x 0
  } elseif {$cell_type eq "\$buf" && [regexp {^\s*connect \\A .*[0-9]+'[01z-]*x} $line]} {
    set from_x 1
  } elseif {$from_x && [regexp {^\s*connect \\Y (.*)$} $line -> signal]} {
    puts "undriven: $signal"
    incr undriven
  } elseif {[regexp {^\s*end} $line]} {
    set cell_type ""
    set from_x 0
  }
}
close $handle
if {$undriven > 0} {
  error "$undriven undriven signals"
}

yosys flatten
yosys check -assert -nolatches
puts "elab clean: $top"
