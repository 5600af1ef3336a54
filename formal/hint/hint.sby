[tasks]
prove
prove_lead4
cover

[options]
prove: mode prove
prove_lead4: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
prove_lead4: abc pdr
cover: smtbmc yices

[script]
~prove_lead4: read_slang -D SYNTHESIS -D FORMAL --top alb_hint_formal alb_pkg.sv alb_hint_cnt.sv alb_hint.sv alb_hint_check.sv alb_hint_formal.sv
prove_lead4: read_slang -D SYNTHESIS -D FORMAL -G ALLOW_CYCLES=20 -G LEAD_W=4 -G HOLD_W=2 -G VEC_W=32 --top alb_hint_formal alb_pkg.sv alb_hint_cnt.sv alb_hint.sv alb_hint_check.sv alb_hint_formal.sv
prep -top alb_hint_formal

[files]
rtl/pkg/alb_pkg.sv
rtl/hint/alb_hint_cnt.sv
rtl/hint/alb_hint.sv
formal/hint/alb_hint_check.sv
formal/hint/alb_hint_formal.sv
