# The mutant counts the quotient bits down from 0 (0, 31, 30 to 16), which reaches 16 after as
# many cycles as the count up. The two counts differ in every other cycle, so bit_r is left
# unmatched and starts at its reset value 0 on both sides, as after any reset. sby's PDR engine
# then finds that the counts stay each other's negative modulo 32.
[gold]
read_slang --top alb_est_recip \
  gold/rtl/pkg/alb_pkg.sv \
  gold/rtl/est/alb_est_recip.sv
prep -top alb_est_recip
setattr -set init 5'b00000 alb_est_recip/w:bit_r

[gate]
read_slang --top alb_est_recip \
  rtl/pkg/alb_pkg.sv \
  rtl/est/alb_est_recip.sv
prep -top alb_est_recip
setattr -set init 5'b00000 alb_est_recip/w:bit_r

[match *]
gold-nomatch bit_r
gate-nomatch bit_r

[strategy sat]
use sat
depth 2
timeout 60

[strategy sby]
use sby
engine abc pdr
