# Admission through sx_sched_cmd and sx_sched_budget: each client's cost stays
# within its quota and the total within 376 quarter units under any commands,
# rounds and rebalancing. All 128 channels are built, and commands name
# channels 0 to 3 only.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS sx_pkg.sv sx_sched_pkg.sv sx_sched_lanes.sv sx_sched_balance.sv sx_sched_budget.sv sx_sched_cmd.sv sx_sched_budget_formal.sv --top sx_sched_budget_formal
prep -top sx_sched_budget_formal

[files]
rtl/common/sx_pkg.sv
rtl/common/sx_assert.svh
rtl/sched/sx_sched_pkg.sv
rtl/sched/sx_sched_lanes.sv
rtl/sched/sx_sched_balance.sv
rtl/sched/sx_sched_budget.sv
rtl/sched/sx_sched_cmd.sv
dv/formal/budget/sx_sched_budget_formal.sv
