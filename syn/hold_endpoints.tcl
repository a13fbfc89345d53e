# Negative hold endpoints of a netlist

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# Name a pin by its port bus or by its unit
proc pin_class {pin} {
  set name [get_full_name $pin]
  if {[get_property $pin is_port]} {
    return "port [regsub {\[\d+\]$} $name {}]"
  }
  if {[regexp {^(u_[a-z_]+)[./]} $name -> unit]} {
    return $unit
  }
  return top
}

# Name an end pin by its unit, cell and cell pin
proc end_class {pin} {
  if {[get_property $pin is_port]} {
    return [pin_class $pin]
  }
  set cell [get_cells -of_objects $pin]
  set lib_pin [regsub {\[\d+\]$} [get_property $pin lib_pin_name] {}]
  return "[pin_class $pin] [get_property $cell ref_name]/$lib_pin"
}

# Count every endpoint with negative hold slack. Report the worst slack
# first, because the count reads timed arrivals and crashes without them.
puts "hold: corner $::env(STA_CORNER)"
report_worst_slack -min -digits 1
report_tns -min -digits 1
set count [sta::endpoint_violation_count min]
puts "hold: [sta::endpoint_count] endpoints, $count with negative hold slack"

# Sort the worst path of each negative endpoint by start and end
set paths [find_timing_paths -path_delay min -group_path_count [expr {$count + 10}] \
             -endpoint_path_count 1 -slack_max 0]
set negative 0
set starts {}
array set classes {}
array set worst {}
foreach path $paths {
  set slack [get_property $path slack]
  if {$slack >= 0} {
    continue
  }
  incr negative
  set start [pin_class [get_property $path startpoint]]
  set key "$start -> [end_class [get_property $path endpoint]]"
  incr classes($key)
  if {![info exists worst($key)] || $slack < $worst($key)} {
    set worst($key) $slack
  }
  if {[string match "port *" $start] && [lsearch -exact $starts $start] < 0} {
    lappend starts $start
  }
}

puts "hold: $negative negative endpoints found by path"
puts "hold: endpoints, worst slack (ps), start -> end unit and cell pin"
foreach key [lsort [array names classes]] {
  puts [format "  %6d  %8.1f  %s" $classes($key) $worst($key) $key]
}
if {$negative != $count} {
  puts "hold: the path count differs from the endpoint count"
  exit 1
}

# Time hold again without the input ports found above
if {[llength $starts] > 0} {
  set ports {}
  foreach start $starts {
    set bus [lindex $start 1]
    lappend ports {*}[get_ports -quiet [list $bus "$bus\[*\]"]]
  }
  set_false_path -hold -from $ports
  puts "hold: without paths from [join [lmap start $starts {lindex $start 1}] {, }]"
  report_worst_slack -min -digits 1
  puts "hold: [sta::endpoint_violation_count min] negative endpoints remain"
  report_checks -path_delay min -format end -group_path_count 5 -endpoint_path_count 1
}
