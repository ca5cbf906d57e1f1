[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS irb_cfg_formal_pkg.sv irb_pkg.sv irb_host_pkg.sv irb_host_window.sv irb_fv_window.sv --top irb_fv_window
prep -top irb_fv_window

[files]
irb_cfg_formal_pkg.sv
../../rtl/irb_pkg.sv
../../rtl/irb_host_pkg.sv
../../rtl/irb_host_window.sv
irb_fv_window.sv
