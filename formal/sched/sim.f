formal/sched/alb_sched_check.sv
formal/sched/alb_sched_bind.sv
