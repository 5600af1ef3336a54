[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 272

[engines]
smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL --top alb_patch_formal alb_pkg.sv alb_ram_sp.sv alb_policy_crc.sv alb_policy_patch.sv alb_patch_check.sv alb_patch_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D PATCH_COVER --top alb_patch_formal alb_pkg.sv alb_ram_sp.sv alb_policy_crc.sv alb_policy_patch.sv alb_patch_check.sv alb_patch_formal.sv
prep -top alb_patch_formal

[files]
rtl/pkg/alb_pkg.sv
formal/visit/alb_ram_sp.sv
rtl/policy/alb_policy_crc.sv
rtl/policy/alb_policy_patch.sv
formal/patch/alb_patch_check.sv
formal/patch/alb_patch_formal.sv
