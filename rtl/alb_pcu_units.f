rtl/sched/alb_sched.sv
rtl/droop/alb_droop.sv
rtl/hint/alb_hint_cnt.sv
rtl/hint/alb_hint.sv
rtl/trim/alb_trim.sv
rtl/est/alb_est_counters.sv
rtl/est/alb_est_mul.sv
rtl/est/alb_est_mac.sv
rtl/est/alb_est_trim.sv
rtl/est/alb_est_box.sv
rtl/est/alb_est_recip.sv
rtl/est/alb_est_busy_div.sv
rtl/est/alb_est_pred_act.sv
rtl/est/alb_est_pred.sv
rtl/est/alb_est.sv
rtl/quant/alb_quant.sv
rtl/auth/alb_auth_sha.sv
rtl/auth/alb_auth.sv
rtl/policy/alb_policy_rom.sv
rtl/policy/alb_policy_crc.sv
rtl/policy/alb_policy_patch.sv
rtl/policy/alb_policy.sv
rtl/cap/alb_cap.sv
rtl/arb/alb_arb.sv
rtl/dvfs/alb_dvfs_force.sv
rtl/dvfs/alb_dvfs.sv
rtl/btport/alb_btport.sv
rtl/borrow/alb_borrow.sv
rtl/visit/alb_visit.sv
rtl/regs/alb_regs_hist.sv
rtl/regs/alb_regs_cfg_tables.sv
rtl/regs/alb_regs_cfg.sv
rtl/regs/alb_regs_evlog.sv
rtl/regs/alb_regs_auth.sv
rtl/regs/alb_regs.sv
rtl/top/alb_pcu.sv
