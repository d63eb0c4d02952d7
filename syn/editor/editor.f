rtl/common/alb_ptr_pkg.sv
rtl/common/alb_ram_1r1w.sv
rtl/common/alb_fifo.sv
-f rtl/hold_editor/editor.f
