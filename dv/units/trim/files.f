rtl/pkg/alb_pkg.sv
rtl/hint/alb_hint_cnt.sv
rtl/trim/alb_trim.sv
dv/units/trim/tb_trim_unit.sv
