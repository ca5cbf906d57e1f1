[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -DFV_URGENT -DFV_OWN irb_cfg_formal_pkg.sv irb_pkg.sv irb_host_pkg.sv irb_host_pick.sv irb_fv_pick.sv --top irb_fv_pick
prep -top irb_fv_pick

[files]
irb_cfg_formal_pkg.sv
../../rtl/irb_pkg.sv
../../rtl/irb_host_pkg.sv
../../rtl/irb_host_pick.sv
irb_fv_pick.sv
