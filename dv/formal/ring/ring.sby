# sx_port_axi at its full size (two clients, 40 bursts outstanding each,
# 32-bit ring pointers, any RING_SIZE from 0 to 20): each OKAY commits exactly
# the slot of the oldest burst in flight, the first error halts the ring with
# no later commit and no later burst, and no slot is issued again while its
# burst awaits its response
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS sx_pkg.sv sx_port_pkg.sv sx_fifo.sv sx_port_axi.sv sx_port_axi_formal.sv --top sx_port_axi_formal
prep -top sx_port_axi_formal

[files]
rtl/common/sx_pkg.sv
rtl/common/sx_assert.svh
rtl/common/sx_fifo.sv
rtl/port/sx_port_pkg.sv
rtl/port/sx_port_axi.sv
dv/formal/ring/sx_port_axi_formal.sv
