[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -DFV_OWNER irb_cfg_formal_pkg.sv irb_pkg.sv irb_host_pkg.sv irb_host_window.sv irb_host_pick.sv irb_host_stream.sv irb_fv_stream.sv --top irb_fv_stream
prep -top irb_fv_stream

[files]
irb_cfg_formal_pkg.sv
../../rtl/irb_pkg.sv
../../rtl/irb_host_pkg.sv
../../rtl/irb_host_window.sv
../../rtl/irb_host_pick.sv
../../rtl/irb_host_stream.sv
irb_fv_stream.sv
