rtl/pkg/alb_pkg.sv
rtl/droop/alb_droop.sv
dv/units/droop/tb_droop.sv
