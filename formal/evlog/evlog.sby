[tasks]
prove
cover
drop_rule

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10
drop_rule: mode prove
drop_rule: depth 3

[engines]
smtbmc yices

[script]
~drop_rule: read_slang -D SYNTHESIS -D FORMAL --top alb_evlog_formal alb_pkg.sv alb_ram_sp.sv fakeram7_128x64.sv fakeram_256x128.sv alb_regs_evlog.sv alb_evlog_check.sv alb_evlog_formal.sv
drop_rule: read_slang -D SYNTHESIS -D FORMAL -D EVLOG_DROP_RULE --top alb_evlog_formal alb_pkg.sv alb_ram_sp.sv fakeram7_128x64.sv fakeram_256x128.sv alb_regs_evlog.sv alb_evlog_check.sv alb_evlog_formal.sv
prep -top alb_evlog_formal

[files]
rtl/pkg/alb_pkg.sv
rtl/common/alb_ram_sp.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram_256x128.sv
rtl/regs/alb_regs_evlog.sv
formal/evlog/alb_evlog_check.sv
formal/evlog/alb_evlog_formal.sv
