[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top alb_visit_formal alb_pkg.sv alb_ram_sp.sv alb_visit.sv alb_visit_check.sv alb_visit_formal.sv
prep -top alb_visit_formal

[files]
rtl/pkg/alb_pkg.sv
formal/visit/alb_ram_sp.sv
rtl/visit/alb_visit.sv
formal/visit/alb_visit_check.sv
formal/visit/alb_visit_formal.sv
