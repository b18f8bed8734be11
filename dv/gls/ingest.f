+incdir+dv/tb/ingest
rtl/common/sx_pkg.sv
dv/tb/ram_macro/asap7_macro_models.sv
dv/tb/ingest/tb_ingest.sv
