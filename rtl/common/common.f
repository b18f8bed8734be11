+incdir+rtl/common
rtl/common/sx_sync2.sv
rtl/common/sx_rst_sync.sv
rtl/common/sx_ram_1p.sv
rtl/common/sx_ram_1r1w.sv
rtl/common/sx_fifo.sv
rtl/common/sx_afifo.sv
rtl/common/sx_div.sv
rtl/common/sx_cordic.sv
