[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top alb_sched_formal alb_pkg.sv alb_sched.sv alb_sched_check.sv alb_sched_bind.sv alb_sched_formal.sv
prep -top alb_sched_formal

[files]
rtl/pkg/alb_pkg.sv
rtl/sched/alb_sched.sv
formal/sched/alb_sched_check.sv
formal/sched/alb_sched_bind.sv
formal/sched/alb_sched_formal.sv
