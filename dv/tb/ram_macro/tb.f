+define+SX_ASAP7_MACROS
-f rtl/common/common.f
dv/tb/ram_macro/asap7_macro_models.sv
dv/tb/ram/tb_ram.sv
dv/tb/ram_macro/tb_ram_macro.sv
