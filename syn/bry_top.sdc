# Berehynia-LL timing constraints, ASAP7 units (ps)

set clk_period 3125

create_clock -name clk -period $clk_period [get_ports clk]

# Budget a fifth of the period outside the block at the slow corner and a
# small hold margin at the fast one
set io_max [expr {$clk_period * 0.2}]
set io_min 20

# Time the ports against the clock at one of the block's own registers. The
# logic on the far side of every port is clocked by the same tree, so after
# clock tree synthesis an ideal-clock reference would ask each input for the
# whole insertion delay as hold buffers. On bry_lsm that left 172 ps of hold
# violation on the inputs when the flow stopped at its limit of hold buffers.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $reference -max $io_max $inputs
set_input_delay -clock clk -reference_pin $reference -min $io_min $inputs
set_output_delay -clock clk -reference_pin $reference -max $io_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $io_min [all_outputs]
