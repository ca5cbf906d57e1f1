# Worst setup paths and timing models of a floorplanned top, run through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_1_floorplan.odb 2_1_floorplan.sdc

# Hold repair
# A flip-flop that drives a register-file macro's address or data pin directly has 48 ps from clock to
# output at BC, against the macro's hold time of 50 ps. The flow's hold repair buffers such a path here,
# as it does in every layout after the clock tree, so the figures below are of the repaired netlist.
repair_timing -hold

source [file join [file dirname [info script]] corner_slacks.tcl]
report_corner_slacks $::env(CORNERS)

puts "worst setup paths"
report_checks -path_delay max -group_path_count $::env(PATH_COUNT) -endpoint_path_count 1 \
  -format end
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -fields {fanout} \
  -digits 0

source [file join [file dirname [info script]] port_paths.tcl]
report_port_paths

# Timing models
# A level above reads these in place of this run's black box, one per corner.
if {$::env(MODEL_STEM) ne ""} {
  foreach corner $::env(CORNERS) {
    write_timing_model -scene $corner -library_name $::env(DESIGN_NAME)_$corner \
      -cell_name $::env(DESIGN_NAME) $::env(MODEL_STEM)_$corner.lib
  }
}
