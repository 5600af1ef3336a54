[gold]
read_slang --top alb_est_trim \
  gold/rtl/pkg/alb_pkg.sv \
  gold/rtl/est/alb_est_mul.sv \
  gold/rtl/est/alb_est_trim.sv
prep -top alb_est_trim

[gate]
read_slang --top alb_est_trim \
  rtl/pkg/alb_pkg.sv \
  rtl/est/alb_est_mul.sv \
  rtl/est/alb_est_trim.sv
prep -top alb_est_trim

# The table buses would otherwise be split into one partition per bit slice, which makes
# the proof take the better part of an hour, so each bus is collected into one partition.
[collect *]
group o_corr
group rsq_all
group vleak_all
group v2_all
group lr_all
group vid_all
group trim_all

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
