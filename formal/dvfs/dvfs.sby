[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top alb_dvfs_formal alb_pkg.sv alb_dvfs_force.sv alb_dvfs.sv alb_dvfs_check.sv alb_dvfs_bind.sv alb_dvfs_formal.sv
prep -top alb_dvfs_formal

[files]
rtl/pkg/alb_pkg.sv
rtl/dvfs/alb_dvfs_force.sv
rtl/dvfs/alb_dvfs.sv
formal/dvfs/alb_dvfs_check.sv
formal/dvfs/alb_dvfs_bind.sv
formal/dvfs/alb_dvfs_formal.sv
