# The mutant resets load_r to 1. load_r is read only at the activity update of an entering window,
# and enter_r is set only at a window end, which also writes load_r, so the reset value is never
# read. Both registers are left unmatched and start at their reset values, the state after any
# reset, and sby's PDR engine proves that load_r agrees whenever enter_r is set. enter_r also
# drives i_enter of the per-state activities, which is left unmatched so that it is not cut free.
[gold]
read_slang --top alb_est_pred \
  gold/rtl/pkg/alb_pkg.sv \
  gold/rtl/est/alb_est_recip.sv \
  gold/rtl/est/alb_est_mul.sv \
  gold/rtl/est/alb_est_busy_div.sv \
  gold/rtl/est/alb_est_pred_act.sv \
  gold/rtl/est/alb_est_pred.sv
prep -top alb_est_pred
setattr -set init 1'b0 alb_est_pred/w:enter_r alb_est_pred/w:load_r

[gate]
read_slang --top alb_est_pred \
  rtl/pkg/alb_pkg.sv \
  rtl/est/alb_est_recip.sv \
  rtl/est/alb_est_mul.sv \
  rtl/est/alb_est_busy_div.sv \
  rtl/est/alb_est_pred_act.sv \
  rtl/est/alb_est_pred.sv
prep -top alb_est_pred
setattr -set init 1'b0 alb_est_pred/w:enter_r
setattr -set init 1'b1 alb_est_pred/w:load_r

[match *]
gold-nomatch load_r
gate-nomatch load_r
gold-nomatch enter_r
gate-nomatch enter_r
gold-nomatch u_act.i_enter
gate-nomatch u_act.i_enter

# The table buses would otherwise be split into one partition per bit slice
[collect *]
group o_pp
group table_r
group work_r
group v2_r
group vleak_r
group ratio_r
group recip_r
group o_recip
group i_ratio
group i_table
group i_corr

[strategy sat]
use sat
depth 2
timeout 60

[strategy sby]
use sby
engine abc pdr
