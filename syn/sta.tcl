# Slow-corner timing of the synthesized netlist

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design bry_top
read_sdc $::env(STA_SDC)

puts "section: worst setup paths"
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -fields {fanout} -digits 1
puts "section: worst slack"
report_worst_slack -max -digits 1
puts "section: total negative slack"
report_tns -digits 1
