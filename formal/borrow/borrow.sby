[tasks]
prove_direct
prove_long
restart_apart
cover

[options]
prove_direct: mode prove
prove_direct: depth 3
prove_long: mode prove
prove_long: depth 3
restart_apart: mode bmc
restart_apart: depth 72
cover: mode cover
cover: depth 74

[engines]
smtbmc yices

[script]
prove_direct: read_slang -D SYNTHESIS -D FORMAL --top alb_borrow_formal alb_pkg.sv alb_borrow.sv alb_borrow_pair.sv alb_borrow_pair_chk.sv alb_borrow_pair_bind.sv alb_borrow_formal.sv
prove_long: read_slang -D SYNTHESIS -D FORMAL -G LINK_STAGES=4 --top alb_borrow_formal alb_pkg.sv alb_borrow.sv alb_borrow_pair.sv alb_borrow_pair_chk.sv alb_borrow_pair_bind.sv alb_borrow_formal.sv
restart_apart: read_slang -D SYNTHESIS -D FORMAL -D BORROW_COVER -D BORROW_RESTART_APART --top alb_borrow_formal alb_pkg.sv alb_borrow.sv alb_borrow_pair.sv alb_borrow_pair_chk.sv alb_borrow_pair_bind.sv alb_borrow_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D BORROW_COVER --top alb_borrow_formal alb_pkg.sv alb_borrow.sv alb_borrow_pair.sv alb_borrow_pair_chk.sv alb_borrow_pair_bind.sv alb_borrow_formal.sv
prep -top alb_borrow_formal

[files]
rtl/pkg/alb_pkg.sv
rtl/borrow/alb_borrow.sv
formal/borrow/alb_borrow_pair.sv
formal/borrow/alb_borrow_pair_chk.sv
formal/borrow/alb_borrow_pair_bind.sv
formal/borrow/alb_borrow_formal.sv
