rtl/port/sx_port_pkg.sv
rtl/port/sx_port_job.sv
rtl/port/sx_port_decode.sv
rtl/port/sx_port_csr.sv
rtl/port/sx_port_tick_regs.sv
rtl/port/sx_port_lite.sv
rtl/port/sx_port_regs.sv
rtl/port/sx_port_fifo.sv
rtl/port/sx_port_event.sv
rtl/port/sx_port_rec.sv
rtl/port/sx_port_axi.sv
rtl/port/sx_port_arb.sv
rtl/port/sx_port_tick.sv
rtl/port/sx_port.sv
