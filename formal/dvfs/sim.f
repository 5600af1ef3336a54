formal/dvfs/alb_dvfs_check.sv
formal/dvfs/alb_dvfs_bind.sv
