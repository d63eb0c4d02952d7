rtl/risk/arith/alb_notional_mul.sv
rtl/risk/arith/alb_mod_check.sv
rtl/risk/arith/alb_collar_check.sv
rtl/risk/arith/alb_recip_div.sv
rtl/risk/arith/alb_token_refill.sv
