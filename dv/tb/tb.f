-f rtl/common/asap7/models.f
-f rtl/alb_ptr.f
-f formal/sva/sva.f
+incdir+dv/tb
+incdir+dv/tests
dv/tb/alb_tb_if.sv
dv/tb/alb_tb_pkg.sv
dv/tb/tb.sv
