rtl/pkg/alb_pkg.sv
rtl/est/alb_est_mul.sv
rtl/est/alb_est_trim.sv
dv/units/est/tb_est_trim.sv
