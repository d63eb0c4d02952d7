rtl/field_decoder/alb_decoder_pkg.sv
rtl/field_decoder/alb_decoder_scan.sv
rtl/field_decoder/alb_decoder_step.sv
rtl/field_decoder/alb_field_decoder.sv
