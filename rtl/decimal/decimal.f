rtl/decimal/alb_decimal_pkg.sv
rtl/decimal/alb_decimal_csa_tree.sv
rtl/decimal/alb_decimal_pow10.sv
rtl/decimal/alb_decimal_digits.sv
rtl/decimal/alb_decimal_lane.sv
rtl/decimal/alb_decimal_finish.sv
rtl/decimal/alb_decimal_resolve.sv
rtl/decimal/alb_decimal.sv
