formal/sva/alb_host_merger_sva.sv
formal/sva/alb_host_merger_bind.sv
