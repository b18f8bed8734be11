# sx_afifo at depth 4 with free clocks: order, nothing lost, invented or
# overwritten, and one bit per Gray pointer step in both domains
[options]
mode prove
depth 20
multiclock on

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS sx_sync2.sv sx_afifo.sv sx_afifo_formal.sv --top sx_afifo_formal
prep -top sx_afifo_formal

[files]
rtl/common/sx_sync2.sv
rtl/common/sx_afifo.sv
rtl/common/sx_assert.svh
dv/formal/afifo/sx_afifo_formal.sv
