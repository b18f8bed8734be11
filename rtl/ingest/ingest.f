rtl/ingest/sx_ingest_fe.sv
rtl/ingest/sx_ingest_core.sv
rtl/ingest/sx_ingest.sv
