rtl/common/sx_pkg.sv
rtl/port/sx_port_pkg.sv
dv/tb/regs_header/sx_regs_table.c
dv/tb/regs_header/tb_regs_header.sv
