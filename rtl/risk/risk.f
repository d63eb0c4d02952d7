-f rtl/risk/arith/arith.f
rtl/risk/alb_exposure.sv
rtl/risk/alb_free_list.sv
rtl/risk/alb_order_update.sv
rtl/risk/alb_order_forward.sv
rtl/risk/alb_risk_decide.sv
rtl/risk/alb_risk_numbers.sv
rtl/risk/alb_risk_arith.sv
rtl/risk/alb_session_state.sv
rtl/risk/alb_risk_r6.sv
rtl/risk/alb_risk_l0_l2.sv
rtl/risk/alb_risk.sv
