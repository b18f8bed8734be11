# sx_search_wdrr at its full size (36-bit deficits, any weights from 0 to
# 255, held after the lock): picks follow the rule and never serve a client
# in debt, and the deficits match the rules exactly with debt within one
# maximal job
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS sx_pkg.sv sx_search_pkg.sv sx_search_add_select.sv sx_search_wdrr.sv sx_search_wdrr_formal.sv --top sx_search_wdrr_formal
prep -top sx_search_wdrr_formal

[files]
rtl/common/sx_pkg.sv
rtl/common/sx_assert.svh
rtl/search/sx_search_pkg.sv
rtl/search/sx_search_add_select.sv
rtl/search/sx_search_wdrr.sv
dv/formal/wdrr/sx_search_wdrr_formal.sv
