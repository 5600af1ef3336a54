// Checker binding for every instance of the unit.
bind alb_droop alb_droop_check u_droop_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_margin_code(i_margin_code),
    .i_cfg        (i_cfg),
    .i_vtrans     (i_vtrans),
    .o_stretch    (o_stretch),
    .o_throttle   (o_throttle),
    .o_level      (o_level),
    .code_r       (code_r),
    .code_valid_r (code_valid_r),
    .hold_cnt_r   (hold_cnt_r)
);
