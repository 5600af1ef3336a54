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
read_slang -D SYNTHESIS -D FORMAL --top alb_trim_formal alb_pkg.sv alb_hint_cnt.sv alb_trim.sv alb_trim_check.sv alb_trim_formal.sv
prep -top alb_trim_formal

[files]
rtl/pkg/alb_pkg.sv
rtl/hint/alb_hint_cnt.sv
rtl/trim/alb_trim.sv
formal/trim/alb_trim_check.sv
formal/trim/alb_trim_formal.sv
