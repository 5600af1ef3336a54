rtl/pkg/alb_pkg.sv
rtl/hint/alb_hint_cnt.sv
rtl/trim/alb_trim.sv
formal/trim/alb_trim_check.sv
formal/trim/tb_trim.sv
