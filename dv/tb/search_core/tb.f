rtl/common/sx_pkg.sv
-f rtl/common/common.f
rtl/search/sx_search_pkg.sv
rtl/search/sx_search_grid_mul.sv
rtl/search/sx_search_snap.sv
rtl/search/sx_search_add_select.sv
rtl/search/sx_search_replica.sv
rtl/search/sx_search_replica_line.sv
rtl/search/sx_search_nco.sv
rtl/search/sx_search_grid.sv
rtl/search/sx_search_refine.sv
rtl/search/sx_search_core.sv
dv/tb/search_core/tb_search_core_pkg.sv
dv/tb/search_core/tb_search_core.sv
dv/coverage/sx_cover_search_core.sv
