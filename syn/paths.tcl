# Worst setup paths and timing models of a floorplanned top, run through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_1_floorplan.odb 2_1_floorplan.sdc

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
