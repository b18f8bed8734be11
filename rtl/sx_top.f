rtl/common/sx_pkg.sv
-f rtl/common/common.f
-f rtl/ingest/ingest.f
-f rtl/corr/corr.f
-f rtl/sched/sched.f
-f rtl/port/port.f
-f rtl/disc/disc.f
-f rtl/loop/loop.f
rtl/top/sx_top.sv
