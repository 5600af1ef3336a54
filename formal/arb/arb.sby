[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 6

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top alb_arb_formal alb_pkg.sv alb_arb.sv alb_arb_check.sv alb_arb_bind.sv alb_arb_formal.sv
prep -top alb_arb_formal

[files]
rtl/pkg/alb_pkg.sv
rtl/arb/alb_arb.sv
formal/arb/alb_arb_check.sv
formal/arb/alb_arb_bind.sv
formal/arb/alb_arb_formal.sv
