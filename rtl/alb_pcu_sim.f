rtl/pkg/alb_pkg.sv
rtl/common/alb_sync.sv
rtl/common/alb_ram_sp.sv
rtl/common/macros/fakeram_256x128.sv
rtl/common/macros/fakeram7_128x64.sv
rtl/common/macros/fakeram7_2048x39.sv
-f rtl/alb_pcu_units.f
