+incdir+rtl/common
+incdir+dv/tb/port
rtl/common/sx_pkg.sv
rtl/common/sx_fifo.sv
rtl/port/sx_port_pkg.sv
rtl/port/sx_port_job.sv
rtl/port/sx_port_decode.sv
rtl/port/sx_port_csr.sv
rtl/port/sx_port_tick_regs.sv
rtl/port/sx_port_lite.sv
rtl/port/sx_port_regs.sv
rtl/common/sx_ram_1r1w.sv
rtl/port/sx_port_fifo.sv
rtl/port/sx_port_event.sv
rtl/port/sx_port_rec.sv
rtl/port/sx_port_axi.sv
rtl/port/sx_port_arb.sv
rtl/port/sx_port_tick.sv
rtl/port/sx_port.sv
dv/tb/port/tb_port.sv
dv/coverage/sx_cover_port.sv
