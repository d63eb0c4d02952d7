-f rtl/common/common.f
-f rtl/refseq/refseq.f
dv/unit/refseq/tb_refseq.sv
