-f rtl/common/common.f
dv/tb/fifo/tb_fifo.sv
