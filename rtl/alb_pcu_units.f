rtl/sched/alb_sched.sv
rtl/droop/alb_droop.sv
rtl/est/alb_est.sv
rtl/quant/alb_quant.sv
rtl/policy/alb_policy_rom.sv
rtl/policy/alb_policy.sv
rtl/cap/alb_cap.sv
rtl/arb/alb_arb.sv
rtl/dvfs/alb_dvfs.sv
rtl/btport/alb_btport.sv
rtl/regs/alb_regs.sv
rtl/top/alb_pcu.sv
