rtl/pkg/alb_pkg.sv
rtl/common/alb_sync.sv
rtl/common/alb_ram_sp.sv
-f rtl/alb_pcu_units.f
