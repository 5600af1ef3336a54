[gold]
read_slang --top alb_btport \
  gold/rtl/pkg/alb_pkg.sv \
  gold/rtl/btport/alb_btport.sv
prep -top alb_btport

[gate]
read_slang --top alb_btport \
  rtl/pkg/alb_pkg.sv \
  rtl/btport/alb_btport.sv
prep -top alb_btport

[partition *]
merge *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
