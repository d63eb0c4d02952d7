rtl/common/alb_ptr_pkg.sv
-f rtl/risk/arith/arith.f
