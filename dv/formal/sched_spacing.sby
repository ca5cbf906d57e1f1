[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

# The plan unit is a cut point: its outputs are free in every cycle, so the proof holds whatever it plans.
# The invariants of the row queue, the write-back record and the flush are left to the full proof.
[script]
read_slang -DFORMAL -DSYNTHESIS -DFV_SPACING --blackboxed-module irb_sched_plan irb_cfg_formal_pkg.sv irb_pkg.sv irb_sched_pkg.sv irb_planner.sv irb_sched_record.sv irb_sched_ctx.sv irb_sched_plan.sv irb_sched_fetch.sv irb_sched_ann.sv irb_sched.sv irb_fv_sched.sv --top irb_fv_sched
cutpoint -blackbox
chformal -remove irb_fv_sched/u_sched.u_fetch.h_* irb_fv_sched/u_sched.u_record.h_* irb_fv_sched/u_sched.h_flush_idle irb_fv_sched/u_sched.h_flight_own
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
