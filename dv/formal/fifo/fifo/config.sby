# sx_fifo at depth 3: order, nothing lost or duplicated, count matches
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I rtl/common rtl/common/sx_pkg.sv rtl/common/sx_fifo.sv dv/formal/sx_fifo_order_check.sv dv/formal/fifo/sx_fifo_formal.sv --top sx_fifo_formal
prep -top sx_fifo_formal

[files]
rtl/common/sx_pkg.sv
rtl/common/sx_fifo.sv
rtl/common/sx_assert.svh
dv/formal/sx_fifo_order_check.sv
dv/formal/fifo/sx_fifo_formal.sv
