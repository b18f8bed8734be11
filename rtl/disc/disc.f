rtl/disc/sx_disc_pkg.sv
rtl/disc/sx_disc_code.sv
rtl/disc/sx_disc_update.sv
rtl/disc/sx_disc_intake.sv
rtl/disc/sx_disc.sv
