+incdir+dv/tb/sched
rtl/common/sx_pkg.sv
-f rtl/common/common.f
-f rtl/sched/sched.f
-f dv/model/model.f
dv/tb/sched/tb_sched.sv
dv/coverage/sx_cover_sched.sv
