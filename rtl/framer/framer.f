rtl/framer/alb_framer.sv
