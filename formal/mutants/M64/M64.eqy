# The mutant moves PH_ADOPT from 2 to 3. Both sides extract the phase register as a state
# machine and recode it one-hot, so that the two encodings meet in the same state bits.
[gold]
read_slang --top alb_dvfs \
  gold/rtl/pkg/alb_pkg.sv \
  gold/rtl/dvfs/alb_dvfs_force.sv \
  gold/rtl/dvfs/alb_dvfs.sv
prep -top alb_dvfs
setattr -set fsm_encoding "one-hot" alb_dvfs/w:phase_r
fsm -nomap
fsm_info
fsm_map
opt_clean

[gate]
read_slang --top alb_dvfs \
  rtl/pkg/alb_pkg.sv \
  rtl/dvfs/alb_dvfs_force.sv \
  rtl/dvfs/alb_dvfs.sv
prep -top alb_dvfs
setattr -set fsm_encoding "one-hot" alb_dvfs/w:phase_r
fsm -nomap
fsm_info
fsm_map
opt_clean

[partition *]
merge *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
