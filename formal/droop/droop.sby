[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top alb_droop_formal alb_pkg.sv alb_droop.sv alb_droop_check.sv alb_droop_bind.sv alb_droop_formal.sv
prep -top alb_droop_formal

[files]
rtl/pkg/alb_pkg.sv
rtl/droop/alb_droop.sv
formal/droop/alb_droop_check.sv
formal/droop/alb_droop_bind.sv
formal/droop/alb_droop_formal.sv
