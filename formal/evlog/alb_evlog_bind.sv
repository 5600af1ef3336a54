// Checker binding for every instance of the event log.

// The RAM address output serves only the proof harness.
/* verilator lint_off PINCONNECTEMPTY */
bind alb_regs_evlog alb_evlog_check u_evlog_check (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_ts        (i_gtime[TS_W-1:0]),
    .i_epoch     (i_gtime[GTIME_W-1:TS_W]),
    .i_evt       (i_evt),
    // Picking by global time bits spreads the tracked events over a run
    .i_pick      (i_gtime[3:0] == 4'd5),
    .i_pick_src  (i_gtime[EVT_SRC_W+3:4]),
    .pend_r      (pend_r),
    .pend_cnt_r  (pend_cnt_r),
    .drop        (drop),
    .epoch_pend_r(epoch_pend_r),
    .epoch_val_r (epoch_val_r),
    .ovf_cnt_r   (ovf_cnt_r),
    .o_sts_ovf   (o_sts_ovf),
    .do_write    (do_write),
    .take_pend   (take_pend),
    .take_src    (take_src),
    .wrec        (wrec),
    .pop         (pop),
    .o_count     (o_count),
    .o_drops     (o_drops),
    .o_head      (o_head),
    .head_valid_r(head_valid_r),
    .rd_ptr_r    (rd_ptr_r),
    .wr_ptr_r    (wr_ptr_r),
    .i_word_valid(1'b0),
    .i_track_word('0),
    .o_track_addr()
);
/* verilator lint_on PINCONNECTEMPTY */
