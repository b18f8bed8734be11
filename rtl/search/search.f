rtl/search/sx_search_pkg.sv
rtl/search/sx_search_grid_mul.sv
rtl/search/sx_search_snap.sv
rtl/search/sx_search_replica.sv
rtl/search/sx_search_replica_line.sv
rtl/search/sx_search_nco.sv
rtl/search/sx_search_grid.sv
rtl/search/sx_search_refine.sv
rtl/search/sx_search_core.sv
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
