rtl/pkg/alb_pkg.sv
rtl/common/alb_ram_sp.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/visit/alb_visit.sv
dv/units/visit/tb_visit.sv
