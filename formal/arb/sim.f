formal/arb/alb_arb_check.sv
formal/arb/alb_arb_bind.sv
