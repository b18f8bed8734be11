dv/model/sx_ref_pkg.sv
dv/model/sx_ref_trk_pkg.sv
dv/model/sx_signal_pkg.sv
