+incdir+rtl/common
rtl/common/sx_pkg.sv
-f rtl/common/common.f
rtl/search/sx_search_pkg.sv
dv/tb/search/tb_search_pkg.sv
dv/tb/search/tb_search_core_model.sv
rtl/search/sx_search_queue.sv
rtl/search/sx_search_add_select.sv
rtl/search/sx_search_wdrr.sv
rtl/search/sx_search_fine_div.sv
rtl/search/sx_search_fine_sqrt.sv
rtl/search/sx_search_fft_twiddle.sv
rtl/search/sx_search_fft_bfly.sv
rtl/search/sx_search_fft_scan.sv
rtl/search/sx_search_fft.sv
rtl/search/sx_search_fine.sv
rtl/search/sx_search_handover_mul.sv
rtl/search/sx_search_handover.sv
rtl/search/sx_search_result.sv
rtl/search/sx_search.sv
dv/tb/search/tb_search.sv
dv/coverage/sx_cover_search.sv
dv/coverage/sx_cover_search_fft.sv
