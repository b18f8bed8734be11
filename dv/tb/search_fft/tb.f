+incdir+rtl/common
rtl/common/sx_pkg.sv
-f rtl/common/common.f
rtl/search/sx_search_pkg.sv
rtl/search/sx_search_fft.sv
dv/tb/search_fft/tb_search_fft.sv
