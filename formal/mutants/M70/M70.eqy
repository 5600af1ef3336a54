[gold]
read_slang --top alb_est_box \
  gold/rtl/pkg/alb_pkg.sv \
  gold/rtl/est/alb_est_box.sv
prep -top alb_est_box

[gate]
read_slang --top alb_est_box \
  rtl/pkg/alb_pkg.sv \
  rtl/est/alb_est_box.sv
prep -top alb_est_box

[strategy sat]
use sat
depth 2
timeout 60

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
