[gold]
read_slang --top alb_est_recip \
  gold/rtl/pkg/alb_pkg.sv \
  gold/rtl/est/alb_est_recip.sv
prep -top alb_est_recip

[gate]
read_slang --top alb_est_recip \
  rtl/pkg/alb_pkg.sv \
  rtl/est/alb_est_recip.sv
prep -top alb_est_recip

[strategy sat]
use sat
depth 2
timeout 60

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
