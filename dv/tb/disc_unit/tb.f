rtl/common/sx_pkg.sv
-f rtl/common/common.f
-f rtl/disc/disc.f
dv/tb/disc_unit/tb_disc_unit.sv
dv/coverage/sx_cover_disc.sv
dv/coverage/sx_cover_disc_intake.sv
