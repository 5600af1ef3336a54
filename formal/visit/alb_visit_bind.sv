// Checker binding for every instance of the visit counters.
bind alb_visit alb_visit_check #(
    .ENTRIES(ENTRIES)
) u_visit_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_slot       (i_slot),
    .i_slot_period(i_slot_period),
    .i_visit_en   (i_cfg.en),
    .i_swap       (i_req.swap),
    .i_index      (i_index),
    .ram_en       (ram_en),
    .ram_we       (ram_we),
    .ram_addr     (ram_addr),
    .ram_wdata    (ram_wdata),
    .ram_rdata    (ram_rdata),
    .hit_sweep    (hit_sweep),
    .hit_read     (hit_read),
    .hit_write    (hit_write),
    .hit_fetch    (hit_fetch),
    .live_r       (live_r),
    .view_r       (view_r),
    .phase_r      (phase_r),
    .swap_pend_r  (swap_pend_r),
    .add_result   (add_result),
    .write_count_r(write_count_r),
    .counted      ({epoch_r[1].counted, epoch_r[0].counted}),
    .missed       ({epoch_r[1].missed, epoch_r[0].missed})
);
