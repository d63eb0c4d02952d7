-f rtl/common/common.f
-f rtl/host/host.f
dv/unit/host/tb_host.sv
-f formal/sva/host_sva.f
