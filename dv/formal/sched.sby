[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

# The plan and announcement units are cut points: their outputs are free in every cycle, so the proof
# holds whatever they plan, announce or report back to the issuer.
# The unit's own invariants are assumed here in their bench copy, which sched_context proves.
[script]
read_slang -DFORMAL -DSYNTHESIS --blackboxed-module irb_sched_plan --blackboxed-module irb_sched_ann irb_cfg_formal_pkg.sv irb_pkg.sv irb_sched_pkg.sv irb_planner.sv irb_sched_record.sv irb_sched_ctx.sv irb_sched_plan.sv irb_sched_fetch.sv irb_sched_ann.sv irb_sched.sv irb_fv_sched.sv --top irb_fv_sched
cutpoint -blackbox
chformal -remove irb_fv_sched/u_sched.*h_*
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
