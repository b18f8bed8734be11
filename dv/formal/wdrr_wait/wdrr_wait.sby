# sx_search_wdrr under the environment of the wdrr proof: while a client is
# backlogged and waits, the other client's charges less its refunds since the
# wait began stay below its quantum and one maximal job, and it is granted
# only while they are below its quantum. make formal runs the default task
# at a reduced size (6-bit costs, maximal job 50, 15-bit deficits, any
# weights), and make formal-full runs the full size, which takes about ten
# minutes.
[tasks]
reduced: default
full

[options]
mode prove
depth 2

[engines]
reduced: smtbmc yices
full: smtbmc bitwuzla

[script]
reduced: read_slang -DFORMAL -DSYNTHESIS sx_pkg.sv sx_search_pkg.sv sx_search_add_select.sv sx_search_wdrr.sv sx_search_wdrr_formal.sv sx_search_wdrr_wait_formal.sv --top sx_search_wdrr_wait_formal -G CostW=6 -G PassCostW=4 -G DeficitW=15 -G MaxJobCost=50 -G JobPrice=4 -G RefineSetup=3 -G FinePrice=20
full: read_slang -DFORMAL -DSYNTHESIS sx_pkg.sv sx_search_pkg.sv sx_search_add_select.sv sx_search_wdrr.sv sx_search_wdrr_formal.sv sx_search_wdrr_wait_formal.sv --top sx_search_wdrr_wait_formal
prep -top sx_search_wdrr_wait_formal

[files]
rtl/common/sx_pkg.sv
rtl/common/sx_assert.svh
rtl/search/sx_search_pkg.sv
rtl/search/sx_search_add_select.sv
rtl/search/sx_search_wdrr.sv
dv/formal/wdrr/sx_search_wdrr_formal.sv
dv/formal/wdrr_wait/sx_search_wdrr_wait_formal.sv
