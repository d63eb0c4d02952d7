rtl/common/alb_ptr_pkg.sv
rtl/common/alb_ram_1r1w.sv
-f rtl/decimal/decimal.f
dv/unit/decimal/decimal_model_pkg.sv
dv/unit/decimal/tb_decimal.sv
