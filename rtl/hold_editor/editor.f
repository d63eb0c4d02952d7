rtl/hold_editor/alb_editor_pkg.sv
rtl/hold_editor/alb_editor_counters.sv
rtl/hold_editor/alb_editor_packer.sv
rtl/hold_editor/alb_editor.sv
