+incdir+dv/tb/ingest
rtl/common/sx_pkg.sv
-f rtl/common/common.f
-f rtl/ingest/ingest.f
dv/tb/ingest/tb_ingest.sv
dv/coverage/sx_cover_ingest.sv
