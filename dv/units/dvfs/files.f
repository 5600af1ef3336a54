rtl/pkg/alb_pkg.sv
rtl/dvfs/alb_dvfs_force.sv
rtl/dvfs/alb_dvfs.sv
dv/units/dvfs/dvfs_tb_pkg.sv
dv/units/dvfs/dvfs_reg_model.sv
dv/units/dvfs/dvfs_fll_model.sv
dv/units/dvfs/dvfs_ref.sv
dv/units/dvfs/tb_dvfs.sv
