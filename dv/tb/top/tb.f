-f rtl/sx_top.f
-f dv/model/model.f
+incdir+dv/tb/top
dv/tb/top/sx_tb_ctl_if.sv
dv/tb/top/sx_tb_axil_if.sv
dv/tb/top/sx_tb_axi_if.sv
dv/tb/top/sx_tb_fe_if.sv
dv/tb/top/sx_tb_pkg.sv
dv/tb/top/tb_top.sv
