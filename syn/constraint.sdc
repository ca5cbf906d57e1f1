# One clock at 450 MHz; ASAP7 time unit is the picosecond
current_design $::env(DESIGN_NAME)

set clk_period 2222
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# Ports see a registered neighbour: 30% of the period outside for setup, a small hold requirement
set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.3}] -clock core_clock $non_clock_inputs
set_input_delay -min 20 -clock core_clock $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.3}] -clock core_clock [all_outputs]
set_output_delay -min 20 -clock core_clock [all_outputs]
