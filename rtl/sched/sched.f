rtl/sched/sx_sched_pkg.sv
rtl/sched/sx_sched_ctx.sv
rtl/sched/sx_sched_round.sv
rtl/sched/sx_sched_balance.sv
rtl/sched/sx_sched_lanes.sv
rtl/sched/sx_sched_budget.sv
rtl/sched/sx_sched_cmd.sv
rtl/sched/sx_sched_tick.sv
rtl/sched/sx_sched.sv
