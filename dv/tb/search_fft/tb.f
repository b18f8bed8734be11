+incdir+rtl/common
rtl/common/sx_pkg.sv
-f rtl/common/common.f
rtl/search/sx_search_pkg.sv
rtl/search/sx_search_fft_twiddle.sv
rtl/search/sx_search_fft_bfly.sv
rtl/search/sx_search_fft_scan.sv
rtl/search/sx_search_fft.sv
dv/tb/search_fft/tb_search_fft.sv
dv/coverage/sx_cover_search_fft.sv
