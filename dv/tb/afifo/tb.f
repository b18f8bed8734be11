-f rtl/common/common.f
dv/tb/afifo/tb_afifo.sv
