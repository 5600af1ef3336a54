formal/patch/alb_patch_check.sv
formal/patch/alb_patch_bind.sv
