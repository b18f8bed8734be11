rtl/corr/sx_corr_div.sv
rtl/corr/sx_corr_span.sv
rtl/corr/sx_corr_code_mem.sv
rtl/corr/sx_corr_window.sv
rtl/corr/sx_corr_prep.sv
rtl/corr/sx_corr_add.sv
rtl/corr/sx_corr_lanes.sv
rtl/corr/sx_corr_acc.sv
rtl/corr/sx_corr_wb.sv
rtl/corr/sx_corr.sv
