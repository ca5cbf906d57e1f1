[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -DFV_SPACING irb_cfg_formal_pkg.sv irb_pkg.sv irb_planner.sv irb_sched.sv irb_fv_sched.sv --top irb_fv_sched
prep -top irb_fv_sched
memory_map
opt -fast

[files]
irb_cfg_formal_pkg.sv
../../rtl/irb_pkg.sv
../../rtl/irb_planner.sv
../../rtl/irb_sched.sv
irb_fv_sched.sv
