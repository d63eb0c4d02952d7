rtl/refseq/alb_refseq_map.sv
