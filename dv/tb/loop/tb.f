rtl/common/sx_pkg.sv
-f rtl/common/common.f
-f rtl/loop/loop.f
dv/tb/loop/tb_loop_pkg.sv
dv/tb/loop/tb_loop.sv
