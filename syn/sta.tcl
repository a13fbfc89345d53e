# Netlist timing at one corner

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Use the routed parasitics and the built clock tree after layout
if {$::env(STA_SPEF) ne ""} {
  read_spef $::env(STA_SPEF)
  set_propagated_clock [all_clocks]
}

puts "section: corner"
puts "corner $::env(STA_CORNER)"

puts "section: worst slack"
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1

puts "section: total negative slack"
report_tns -max -digits 1
report_tns -min -digits 1

puts "section: worst setup endpoints"
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end

puts "section: worst hold endpoints"
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 -format end

# Group paths by unit. Small wrappers are flattened into their parent, so
# their children are named with a dot (u_protect.u_rx).
foreach unit {u_axi_sub u_axi_mgr u_pack u_replay u_protect u_reorder u_unpack u_lsm} {
  set patterns {}
  foreach depth {0 1 2 3 4 5} {
    set below [string repeat /* $depth]
    lappend patterns $unit/*$below $unit.*$below
  }
  set cells [get_cells -quiet $patterns]
  if {[llength $cells] > 0} {
    group_path -name $unit -to $cells
  }
}

puts "section: worst setup endpoint per unit"
report_checks -path_delay max -group_path_count 1 -format end

puts "section: worst hold endpoint per unit"
report_checks -path_delay min -group_path_count 1 -format end

puts "section: design rule violations"
puts "max slew [sta::max_slew_violation_count]"
puts "max capacitance [sta::max_capacitance_violation_count]"

puts "section: worst setup paths"
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1

puts "section: worst hold paths"
report_checks -path_delay min -group_path_count 1 -fields {fanout cap slew} -digits 1
