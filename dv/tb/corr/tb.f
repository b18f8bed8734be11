rtl/common/sx_pkg.sv
-f rtl/common/common.f
-f rtl/corr/corr.f
-f dv/model/model.f
+incdir+dv/tb/corr
dv/tb/corr/tb_corr_pkg.sv
dv/tb/corr/tb_corr.sv
dv/coverage/sx_cover_corr.sv
dv/coverage/sx_cover_corr_prep.sv
