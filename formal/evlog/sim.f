formal/evlog/alb_evlog_check.sv
formal/evlog/alb_evlog_bind.sv
