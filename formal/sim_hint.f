rtl/pkg/alb_pkg.sv
rtl/hint/alb_hint_cnt.sv
rtl/hint/alb_hint.sv
formal/hint/alb_hint_check.sv
formal/hint/tb_hint.sv
