rtl/host/alb_host_pkg.sv
rtl/host/alb_host_counters.sv
rtl/host/alb_host_hash.sv
rtl/host/alb_host_regs.sv
rtl/host/alb_host_merger.sv
rtl/host/alb_host_copy.sv
rtl/host/alb_host_admin.sv
rtl/host/alb_host_tx.sv
rtl/host/alb_host_reject.sv
rtl/host/alb_host_report.sv
rtl/host/alb_host.sv
