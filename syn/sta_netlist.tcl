# Netlist timing of a flattened run with OpenSTA at both corners
define_corners WC BC
foreach corner {WC BC} {
  foreach lib [concat $::env(${corner}_LIB_FILES) $::env(${corner}_MODELS)] {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Reset of the units in a level
# The constraint's driving cell would otherwise drive the reset pins of every unit model at once,
# which a layout never leaves unbuffered, so each model's reset gets a buffer of its own, the same
# driving cell that the unit's own run assumes at its reset.
set reset_buffers 0
set boxes [expr {[info exists ::env(SYNTH_BLACKBOXES)] ? $::env(SYNTH_BLACKBOXES) : ""}]
foreach cell [expr {$boxes eq "" ? {} : [get_cells -hierarchical *]}] {
  if {[lsearch -exact $boxes [get_property $cell ref_name]] < 0} {
    continue
  }
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin lib_pin_name] ne "i_rst_n"} {
      continue
    }
    set reset_net [get_nets -of_objects $pin]
    incr reset_buffers
    set buffer reset_buffer_$reset_buffers
    make_instance $buffer BUFx2_ASAP7_75t_R
    make_net ${buffer}_y
    disconnect_pin $reset_net $pin
    connect_pin $reset_net $buffer/A
    connect_pin ${buffer}_y $pin
  }
}
puts "reset buffers: $reset_buffers"

# Black boxes
# A module that no Liberty file or unit model describes is linked as an empty cell, and every path
# through it is lost, so each one is named here for the run's check.
set cells 0
set black_boxes 0
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  incr cells
  if {[get_property $cell liberty_cell] eq "NULL"} {
    puts "black box [get_property $cell ref_name] [get_full_name $cell]"
    incr black_boxes
  }
}
puts "cells: $cells"
puts "black boxes: $black_boxes"

puts "worst setup paths"
report_checks -path_delay max -group_path_count $::env(PATH_COUNT) -endpoint_path_count 1 \
  -format end
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -fields {fanout} \
  -digits 0
puts "worst hold paths"
report_checks -path_delay min -group_path_count 3 -endpoint_path_count 1 -digits 0

source [file join [file dirname [info script]] port_paths.tcl]
report_port_paths

source [file join [file dirname [info script]] corner_slacks.tcl]
report_corner_slacks {WC BC}

# Timing models
# A level above reads these in place of this run's black box, one per corner.
if {$::env(MODEL_STEM) ne ""} {
  foreach corner {WC BC} {
    write_timing_model -scene $corner -library_name $::env(DESIGN_NAME)_$corner \
      -cell_name $::env(DESIGN_NAME) $::env(MODEL_STEM)_$corner.lib
  }
}
