# Slow-corner timing of the synthesized netlist

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design bry_top
read_sdc $::env(STA_SDC)

puts "section: worst setup endpoints"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end

puts "section: worst slack"
report_worst_slack -max -digits 1

puts "section: total negative slack"
report_tns -digits 1

# Group paths by unit for the report. Small wrappers are flattened into the
# top, so their children are named with a dot (u_protect.u_rx).
foreach unit {u_axi_sub u_axi_mgr u_pack u_replay u_protect u_reorder u_unpack u_lsm} {
  set patterns {}
  foreach depth {0 1 2 3 4 5} {
    set below [string repeat /* $depth]
    lappend patterns $unit/*$below $unit.*$below
  }
  group_path -name $unit -to [get_cells -quiet $patterns]
}

puts "section: worst endpoint per unit"
report_checks -path_delay max -group_path_count 1 -format end

puts "section: design rule violations"
puts "max slew [sta::max_slew_violation_count]"
puts "max capacitance [sta::max_capacitance_violation_count]"

puts "section: worst setup paths"
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1
