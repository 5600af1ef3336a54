[gold]
read_slang --top alb_pcu \
  --blackboxed-module alb_policy_rom \
  --blackboxed-module fakeram_256x128 \
  --blackboxed-module fakeram7_128x64 \
  gold/rtl/pkg/alb_pkg.sv \
  gold/rtl/common/alb_sync.sv \
  gold/rtl/common/alb_ram_sp.sv \
  gold/rtl/common/macros/fakeram_256x128.sv \
  gold/rtl/common/macros/fakeram7_128x64.sv \
  gold/rtl/sched/alb_sched.sv \
  gold/rtl/droop/alb_droop.sv \
  gold/rtl/est/alb_est_counters.sv \
  gold/rtl/est/alb_est_mac.sv \
  gold/rtl/est/alb_est.sv \
  gold/rtl/quant/alb_quant.sv \
  gold/rtl/policy/alb_policy_rom.sv \
  gold/rtl/policy/alb_policy_crc.sv \
  gold/rtl/policy/alb_policy_patch.sv \
  gold/rtl/policy/alb_policy.sv \
  gold/rtl/cap/alb_cap.sv \
  gold/rtl/arb/alb_arb.sv \
  gold/rtl/dvfs/alb_dvfs.sv \
  gold/rtl/btport/alb_btport.sv \
  gold/rtl/regs/alb_regs_hist.sv \
  gold/rtl/regs/alb_regs_cfg.sv \
  gold/rtl/regs/alb_regs_evlog.sv \
  gold/rtl/regs/alb_regs.sv \
  gold/rtl/top/alb_pcu.sv
prep -top alb_pcu

[gate]
read_slang --top alb_pcu \
  --blackboxed-module alb_policy_rom \
  --blackboxed-module fakeram_256x128 \
  --blackboxed-module fakeram7_128x64 \
  rtl/pkg/alb_pkg.sv \
  rtl/common/alb_sync.sv \
  rtl/common/alb_ram_sp.sv \
  rtl/common/macros/fakeram_256x128.sv \
  rtl/common/macros/fakeram7_128x64.sv \
  rtl/sched/alb_sched.sv \
  rtl/droop/alb_droop.sv \
  rtl/est/alb_est_counters.sv \
  rtl/est/alb_est_mac.sv \
  rtl/est/alb_est.sv \
  rtl/quant/alb_quant.sv \
  rtl/policy/alb_policy_rom.sv \
  rtl/policy/alb_policy_crc.sv \
  rtl/policy/alb_policy_patch.sv \
  rtl/policy/alb_policy.sv \
  rtl/cap/alb_cap.sv \
  rtl/arb/alb_arb.sv \
  rtl/dvfs/alb_dvfs.sv \
  rtl/btport/alb_btport.sv \
  rtl/regs/alb_regs_hist.sv \
  rtl/regs/alb_regs_cfg.sv \
  rtl/regs/alb_regs_evlog.sv \
  rtl/regs/alb_regs.sv \
  rtl/top/alb_pcu.sv
prep -top alb_pcu

[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
