rtl/common/alb_ptr_pkg.sv
rtl/common/alb_ram_1r1w.sv
-f rtl/refseq/refseq.f
