# Worst setup and hold slack of a routed top at each corner, run through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
if { ![file exists $::env(RESULTS_DIR)/6_final.spef] } {
  error "corners: no 6_final.spef, so the layout has no extracted parasitics to time"
}
read_spef $::env(RESULTS_DIR)/6_final.spef

foreach scene $::env(CORNERS) {
  set setup [expr {[sta::worst_slack_scene $scene max] * 1e12}]
  set hold [expr {[sta::worst_slack_scene $scene min] * 1e12}]
  puts [format "corner %s setup %.1f ps hold %.1f ps" $scene $setup $hold]
}
