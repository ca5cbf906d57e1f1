# Combinational paths from input ports to output ports, worst slack per pair of port names
proc port_name {pin} {
  regsub {(\[[0-9]+\])+$} [get_full_name $pin] {} name
  return $name
}

proc report_port_paths {} {
  array set worst {}
  set inputs [dict create]
  foreach port [all_inputs -no_clocks] {
    dict lappend inputs [port_name $port] $port
  }
  dict for {input bits} $inputs {
    set ends [find_timing_paths -path_delay max -from $bits -to [all_outputs] \
      -group_path_count 1000000 -endpoint_path_count 1]
    foreach path_end $ends {
      set pair [list $input [port_name [get_property $path_end endpoint]]]
      set slack [expr {[get_property $path_end slack] * 1.0}]
      if {![info exists worst($pair)] || $slack < $worst($pair)} {
        set worst($pair) $slack
      }
    }
  }

  set rows [lsort -real -index 2 [lmap pair [array names worst] {list {*}$pair $worst($pair)}]]
  puts "port to port paths"
  foreach row $rows {
    puts [format "port path %s %s %.1f ps" {*}$row]
  }
  puts "port to port paths: [llength $rows]"
  if {[llength $rows]} {
    report_checks -path_delay max -from [all_inputs -no_clocks] -to [all_outputs] \
      -group_path_count 1 -endpoint_path_count 1 -fields {fanout} -digits 0
  }
}
