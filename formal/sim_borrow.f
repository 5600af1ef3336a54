rtl/pkg/alb_pkg.sv
rtl/borrow/alb_borrow.sv
formal/borrow/alb_borrow_pair.sv
formal/borrow/alb_borrow_pair_chk.sv
formal/borrow/alb_borrow_pair_bind.sv
formal/borrow/tb_borrow_pair.sv
