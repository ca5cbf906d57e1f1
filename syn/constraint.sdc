# One clock at 450 MHz; ASAP7 time unit is the picosecond
current_design $::env(DESIGN_NAME)

set clk_period 2222
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# Port reference register
# A port is driven or sampled by a register of a neighbouring unit on the same clock tree, so every
# port delay is taken from the clock pin of one of our own flip-flops and carries its propagated
# insertion delay at each corner. Referenced to the ideal clock instead, every input that meets a
# register directly fails hold after the clock tree by the whole insertion delay (180 ps at WC).
set port_reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set port_reference [list -reference_pin $pin]
    break
  }
}

# Port delays
# 30 % of the period is left outside for setup. An output holds until 20 ps after the edge, the
# neighbour's clock-to-output, which is what every input assumes of its driver.
set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.3}] -clock core_clock {*}$port_reference $non_clock_inputs
set_input_delay -min 20 -clock core_clock {*}$port_reference $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.3}] -clock core_clock {*}$port_reference [all_outputs]
set_output_delay -min -20 -clock core_clock {*}$port_reference [all_outputs]

# Port drive and load
# The platform's own figures for synthesis (ABC_DRIVER_CELL and ABC_LOAD_IN_FF): a BUFx2 drives every
# input, and every output carries 3.898 fF.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 3.898 [all_outputs]
