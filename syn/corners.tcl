# Worst setup and hold slack of a routed top at each corner, run through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
if { ![file exists $::env(RESULTS_DIR)/6_final.spef] } {
  error "corners: no 6_final.spef, so the layout has no extracted parasitics to time"
}
read_spef $::env(RESULTS_DIR)/6_final.spef

source [file join [file dirname [info script]] corner_slacks.tcl]
report_corner_slacks $::env(CORNERS)
