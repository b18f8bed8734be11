# sx_sched_lanes: a held command is granted within four takes, some lane is
# eligible while one holds a command, and no grant passes an older command to
# the same channel
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS sx_pkg.sv sx_sched_pkg.sv sx_sched_lanes.sv sx_sched_lanes_formal.sv --top sx_sched_lanes_formal
prep -top sx_sched_lanes_formal

[files]
rtl/common/sx_pkg.sv
rtl/sched/sx_sched_pkg.sv
rtl/sched/sx_sched_lanes.sv
rtl/common/sx_assert.svh
dv/formal/lanes/sx_sched_lanes_formal.sv
