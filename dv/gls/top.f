+incdir+dv/tb/top
rtl/common/sx_pkg.sv
-f dv/model/model.f
dv/tb/ram_macro/asap7_macro_models.sv
dv/tb/top/sx_tb_ctl_if.sv
dv/tb/top/sx_tb_axil_if.sv
dv/tb/top/sx_tb_axi_if.sv
dv/tb/top/sx_tb_fe_if.sv
dv/tb/top/sx_tb_pkg.sv
dv/tb/top/tb_top.sv
