# Supply net connectivity

# Check every supply net once the grid is built. The standard cells are not
# placed yet, so -floorplanning limits the check to the tiles, the tap cells
# and the grid shapes.
set nets {}
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    lappend nets [$net getName]
  }
}
if { [llength $nets] == 0 } {
  error "supply check: no power or ground net in the design"
}

foreach net $nets {
  set report $::env(REPORTS_DIR)/2_4_floorplan_pdn_$net.rpt
  puts "supply check: $net"
  if { [catch {check_power_grid -net $net -floorplanning -error_file $report} connected] } {
    error "supply check: $net is not connected ($connected), see $report"
  }
  if { $connected != 1 } {
    error "supply check: $net gave $connected instead of 1"
  }
  puts "supply check: $net connected"
}
