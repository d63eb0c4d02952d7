-f rtl/hold_editor/editor.f
rtl/hold_editor/alb_hold_pkg.sv
rtl/hold_editor/alb_hold_pages.sv
rtl/hold_editor/alb_hold_largest.sv
rtl/hold_editor/alb_hold_writer.sv
rtl/hold_editor/alb_hold_egress_follow.sv
rtl/hold_editor/alb_hold_egress.sv
rtl/hold_editor/alb_hold_sched_open.sv
rtl/hold_editor/alb_hold_sched.sv
rtl/hold_editor/alb_hold_editor.sv
