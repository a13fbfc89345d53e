# Berehynia-LL timing constraints, ASAP7 units (ps)

set clk_period 3125

create_clock -name clk -period $clk_period [get_ports clk]

# Budget a fifth of the period outside the block at the slow corner and a
# small hold margin at the fast one
set io_max [expr {$clk_period * 0.2}]
set io_min 20

set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $io_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]
