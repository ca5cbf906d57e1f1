# Worst setup and hold slack of a routed top at each corner, run through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  puts "corners: no 6_final.spef, parasitics estimated from the global route"
  estimate_parasitics -global_routing
}

foreach scene $::env(CORNERS) {
  set setup [expr {[sta::worst_slack_scene $scene max] * 1e12}]
  set hold [expr {[sta::worst_slack_scene $scene min] * 1e12}]
  puts [format "corner %s setup %.1f ps hold %.1f ps" $scene $setup $hold]
}
