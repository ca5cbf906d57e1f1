[options]
mode cover
depth 30
vcd_sim on

[engines]
smtbmc bitwuzla

# Reach of the convergence input: the flush behind a converging row, and an issue after it, with the
# spacing proof's bench and cut points
[script]
read_slang -DFORMAL -DSYNTHESIS -DFV_SPACING -DFV_COVER --blackboxed-module irb_sched_plan irb_cfg_formal_pkg.sv irb_pkg.sv irb_sched_pkg.sv irb_planner.sv irb_sched_record.sv irb_sched_ctx.sv irb_sched_plan.sv irb_sched_fetch.sv irb_sched_ann.sv irb_sched.sv irb_fv_sched.sv --top irb_fv_sched
cutpoint -blackbox
prep -top irb_fv_sched
memory_map
opt -fast

[files]
irb_cfg_formal_pkg.sv
../../rtl/irb_pkg.sv
../../rtl/irb_sched_pkg.sv
../../rtl/irb_planner.sv
../../rtl/irb_sched_record.sv
../../rtl/irb_sched_ctx.sv
../../rtl/irb_sched_plan.sv
../../rtl/irb_sched_fetch.sv
../../rtl/irb_sched_ann.sv
../../rtl/irb_sched.sv
irb_fv_sched.sv
