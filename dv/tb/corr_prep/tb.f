rtl/common/sx_pkg.sv
-f rtl/common/common.f
rtl/corr/sx_corr_div.sv
rtl/corr/sx_corr_span.sv
rtl/corr/sx_corr_window.sv
rtl/corr/sx_corr_code_mem.sv
rtl/corr/sx_corr_prep.sv
-f dv/model/model.f
dv/tb/corr_prep/tb_corr_prep_pkg.sv
dv/tb/corr_prep/tb_corr_prep.sv
dv/coverage/sx_cover_corr_prep.sv
