formal/droop/alb_droop_check.sv
formal/droop/alb_droop_bind.sv
