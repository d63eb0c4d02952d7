-f rtl/common/common.f
-f rtl/risk/risk.f
-f rtl/lookup/lookup.f
+incdir+dv/unit/pipe
dv/unit/pipe/tb_pipe.sv
-f formal/sva/risk_sva.f
