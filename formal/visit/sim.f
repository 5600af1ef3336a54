formal/visit/alb_visit_check.sv
formal/visit/alb_visit_bind.sv
