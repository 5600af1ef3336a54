// Checker binding for every instance of the unit.
bind alb_sched alb_sched_check u_sched_check (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_gsync    (i_gsync),
    .o_slot     (o_slot),
    .o_win_start(o_win_start),
    .aligned_r  (aligned_r),
    .grid_cnt_r (grid_cnt_r),
    .grid_step_r(grid_step_r),
    .bnd_r      (bnd_r),
    .win_cnt_r  (win_cnt_r),
    .win_start_r(win_start_r)
);
