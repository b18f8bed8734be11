rtl/common/sx_pkg.sv
-f rtl/common/common.f
-f rtl/disc/disc.f
dv/model/sx_ref_trk_pkg.sv
dv/tb/disc/tb_disc_pkg.sv
dv/tb/disc/tb_disc.sv
dv/coverage/sx_cover_disc.sv
dv/coverage/sx_cover_disc_intake.sv
