-f rtl/sx_top.f
-f dv/model/model.f
+incdir+dv/tb/top
dv/tb/top/sx_tb_ctl_if.sv
dv/tb/top/sx_tb_axil_if.sv
dv/tb/top/sx_tb_axi_if.sv
dv/tb/top/sx_tb_fe_if.sv
dv/tb/top/sx_tb_pkg.sv
dv/tb/top/tb_top.sv
dv/coverage/sx_cover_corr.sv
dv/coverage/sx_cover_corr_prep.sv
dv/coverage/sx_cover_disc.sv
dv/coverage/sx_cover_disc_intake.sv
dv/coverage/sx_cover_sched.sv
dv/coverage/sx_cover_search.sv
dv/coverage/sx_cover_search_core.sv
dv/coverage/sx_cover_search_fft.sv
dv/coverage/sx_cover_port.sv
dv/coverage/sx_cover_ingest.sv
dv/coverage/sx_cover_top.sv
dv/coverage/sx_cover_signal.sv
