rtl/pkg/alb_pkg.sv
rtl/common/alb_ram_sp.sv
rtl/common/macros/fakeram7_2048x39.sv
rtl/visit/alb_visit.sv
formal/visit/alb_visit_check.sv
formal/visit/alb_visit_bind.sv
formal/visit/tb_visit_twin.sv
