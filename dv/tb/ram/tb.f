-f rtl/common/common.f
dv/tb/ram/tb_ram.sv
