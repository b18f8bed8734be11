# sx_search_wdrr at a reduced size (6-bit costs, maximal job 50, 15-bit
# deficits, any weights from 0 to 255) under the environment of the wdrr
# proof: while a client is backlogged and waits, the other client's charges
# less its refunds since the wait began stay below its quantum and one
# maximal job, and it is granted only while they are below its quantum
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS sx_pkg.sv sx_search_pkg.sv sx_search_add_select.sv sx_search_wdrr.sv sx_search_wdrr_formal.sv sx_search_wdrr_wait_formal.sv --top sx_search_wdrr_wait_formal
prep -top sx_search_wdrr_wait_formal

[files]
rtl/common/sx_pkg.sv
rtl/common/sx_assert.svh
rtl/search/sx_search_pkg.sv
rtl/search/sx_search_add_select.sv
rtl/search/sx_search_wdrr.sv
dv/formal/wdrr/sx_search_wdrr_formal.sv
dv/formal/wdrr_wait/sx_search_wdrr_wait_formal.sv
