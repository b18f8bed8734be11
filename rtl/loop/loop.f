rtl/loop/sx_loop_pkg.sv
rtl/loop/sx_loop_mul.sv
rtl/loop/sx_loop_log.sv
rtl/loop/sx_loop_sum.sv
rtl/loop/sx_loop_cn0.sv
rtl/loop/sx_loop_calc.sv
rtl/loop/sx_loop.sv
