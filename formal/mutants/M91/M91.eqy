[gold]
read_slang --top alb_regs_auth \
  gold/rtl/pkg/alb_pkg.sv \
  gold/rtl/regs/alb_regs_auth.sv
prep -top alb_regs_auth

[gate]
read_slang --top alb_regs_auth \
  rtl/pkg/alb_pkg.sv \
  rtl/regs/alb_regs_auth.sv
prep -top alb_regs_auth

[partition *]
merge *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
