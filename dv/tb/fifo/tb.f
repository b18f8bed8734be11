-f rtl/common/common.f
dv/formal/sx_fifo_order_check.sv
dv/tb/fifo/tb_fifo.sv
