# The wait bound harness at 3-bit costs and a maximal job of 7 reaches both
# bounds: a grant of the other client at its quantum less one, and its
# charges at its quantum and one maximal job less one
[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS sx_pkg.sv sx_search_pkg.sv sx_search_add_select.sv sx_search_wdrr.sv sx_search_wdrr_formal.sv sx_search_wdrr_wait_formal.sv --top sx_search_wdrr_wait_formal -G CostW=3 -G PassCostW=2 -G DeficitW=12 -G MaxJobCost=7 -G JobPrice=1 -G RefineSetup=1 -G FinePrice=3
prep -top sx_search_wdrr_wait_formal

[files]
rtl/common/sx_pkg.sv
rtl/common/sx_assert.svh
rtl/search/sx_search_pkg.sv
rtl/search/sx_search_add_select.sv
rtl/search/sx_search_wdrr.sv
dv/formal/wdrr/sx_search_wdrr_formal.sv
dv/formal/wdrr_wait/sx_search_wdrr_wait_formal.sv
