formal/sva/alb_exposure_sva.sv
formal/sva/alb_exposure_bind.sv
