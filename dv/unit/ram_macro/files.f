-f rtl/common/asap7/models.f
rtl/common/alb_ram_1rw.sv
rtl/common/alb_ram_1r1w.sv
dv/unit/ram/tb_ram.sv
dv/unit/ram_macro/tb_ram_macro.sv
