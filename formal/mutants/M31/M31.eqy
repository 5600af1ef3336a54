[gold]
read_slang --top alb_est_mac \
  gold/rtl/pkg/alb_pkg.sv \
  gold/rtl/est/alb_est_mac.sv
prep -top alb_est_mac

[gate]
read_slang --top alb_est_mac \
  rtl/pkg/alb_pkg.sv \
  rtl/est/alb_est_mac.sv
prep -top alb_est_mac

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
