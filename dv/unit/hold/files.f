rtl/common/alb_ptr_pkg.sv
rtl/common/alb_ram_1rw.sv
rtl/common/alb_ram_1r1w.sv
rtl/common/alb_fifo.sv
-f rtl/hold_editor/hold_editor.f
+incdir+dv/tb
dv/unit/hold/tb_hold_env.sv
dv/unit/hold/tb_hold.sv
