# Worst setup paths of a synthesized netlist whose units are black boxes, with OpenSTA at the slow corner
foreach lib [glob $::env(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

puts "worst setup paths"
report_checks -path_delay max -group_path_count $::env(PATH_COUNT) -endpoint_path_count 1 \
  -format end
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -fields {fanout} \
  -digits 0

source [file join [file dirname [info script]] port_paths.tcl]
report_port_paths
