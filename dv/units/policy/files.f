rtl/pkg/alb_pkg.sv
rtl/common/alb_ram_sp.sv
rtl/common/macros/fakeram_256x128.sv
rtl/auth/alb_auth_sha.sv
rtl/auth/alb_auth.sv
rtl/policy/alb_policy_rom.sv
rtl/policy/alb_policy_crc.sv
rtl/policy/alb_policy_patch.sv
rtl/policy/alb_policy.sv
dv/units/policy/tb_policy.sv
