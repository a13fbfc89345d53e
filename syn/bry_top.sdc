# Berehynia-LL timing constraints, ASAP7 units (ps)

set clk_period 3125

create_clock -name clk -period $clk_period [get_ports clk]

# Budget a fifth of the period outside the block at the slow corner and a
# small hold margin at the fast one
set io_max [expr {$clk_period * 0.2}]
set io_min 20

# Sort the ports into the block's own (PHY, AXI, APB, reset) and the pins
# that join two layout parts of one unit
if {![info exists ::env(BRY_BOUNDARY_PORTS)]} {
  error "sdc: BRY_BOUNDARY_PORTS is not set"
}
set boundary_in {}
set boundary_out {}
set part_in {}
set part_out {}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [get_name $port]
  set own 0
  foreach pattern $::env(BRY_BOUNDARY_PORTS) {
    if {[string match $pattern $name]} {
      set own 1
    }
  }
  set side [expr {[get_property $port direction] eq "input" ? "in" : "out"}]
  if {$own} {
    lappend boundary_$side $port
  } else {
    lappend part_$side $port
  }
}

# Time the block's own ports from the edge at the clk port. The PHY launches
# and captures at the source of this clock, so every input needs hold
# buffers for the clock tree's insertion delay.
if {[llength $boundary_in] > 0} {
  set_input_delay -clock clk -max $io_max $boundary_in
  set_input_delay -clock clk -min $io_min $boundary_in
}
if {[llength $boundary_out] > 0} {
  set_output_delay -clock clk -max $io_max $boundary_out
  set_output_delay -clock clk -min $io_min $boundary_out
}

# Time the pins between parts from the clock pin of the first register by
# name. The register on the far side of such a pin sits on the same clock
# tree, so an ideal edge would ask for the whole insertion delay as hold
# buffers on every pin.
if {[llength $part_in] + [llength $part_out] > 0} {
  set clock_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend clock_pins [get_full_name $pin]
  }
  if {[llength $clock_pins] == 0} {
    error "sdc: no register to time the part pins from"
  }
  set reference_name [lindex [lsort $clock_pins] 0]
  puts "sdc: part pins timed from $reference_name"
  set reference [get_pins $reference_name]
  if {[llength $part_in] > 0} {
    set_input_delay -clock clk -reference_pin $reference -max $io_max $part_in
    set_input_delay -clock clk -reference_pin $reference -min $io_min $part_in
  }
  if {[llength $part_out] > 0} {
    set_output_delay -clock clk -reference_pin $reference -max $io_max $part_out
    set_output_delay -clock clk -reference_pin $reference -min $io_min $part_out
  }
}
puts "sdc: [llength $boundary_in] block inputs and [llength $boundary_out] block outputs from\
  the clk port, [llength $part_in] and [llength $part_out] part pins"
