[gold]
read_slang --top alb_est_mac \
  gold/rtl/pkg/alb_pkg.sv \
  gold/rtl/est/alb_est_mul.sv \
  gold/rtl/est/alb_est_mac.sv
prep -top alb_est_mac

[gate]
read_slang --top alb_est_mac \
  rtl/pkg/alb_pkg.sv \
  rtl/est/alb_est_mul.sv \
  rtl/est/alb_est_mac.sv
prep -top alb_est_mac

# Every partition goes to Yosys's own SAT induction first, which costs a fraction of a solver
# process started per partition. sby proves what it leaves.
[strategy sat]
use sat
depth 2
timeout 60

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
