[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top alb_hint_formal alb_pkg.sv alb_hint_cnt.sv alb_hint.sv alb_hint_check.sv alb_hint_formal.sv
prep -top alb_hint_formal

[files]
rtl/pkg/alb_pkg.sv
rtl/hint/alb_hint_cnt.sv
rtl/hint/alb_hint.sv
formal/hint/alb_hint_check.sv
formal/hint/alb_hint_formal.sv
