// Checker binding for the pair of units.
bind alb_borrow_pair alb_borrow_pair_chk #(
    .LINK_STAGES(LINK_STAGES)
) u_pair_chk (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_gsync     (i_gsync),
    .i_xchg      (i_xchg),
    .i_bnd       (i_bnd),
    .i_bnd_cap   (i_bnd_cap),
    .i_restart   (i_restart),
    .i_link_out  ({o_link_outer_e, link_b_w, link_a_e, o_link_outer_w}),
    .i_stage     ({b_to_a, a_to_b}),
    .i_alloc     (alloc_r),
    .i_eff       (o_eff),
    .i_lease     (o_lease),
    .i_link_in   ({u_b.link_in_r, u_a.link_in_r}),
    .i_active    ({u_b.active_r, u_a.active_r}),
    .i_left      ({u_b.left_r, u_a.left_r}),
    .i_synced    ({u_b.synced_r, u_a.synced_r}),
    .i_tick_count({u_b.tick_cnt_r, u_a.tick_cnt_r}),
    .i_tag       ({u_b.tag_r, u_a.tag_r}),
    .i_borrower  ({u_b.borrower_r, u_a.borrower_r}),
    .i_req_sent  ({u_b.req_sent_r, u_a.req_sent_r}),
    .i_g_in_pend ({u_b.g_in_r, u_a.g_in_r}),
    .i_g_out_pend({u_b.g_out_r, u_a.g_out_r}),
    .i_delta     ({u_b.delta_cur_r, u_a.delta_cur_r}),
    .i_delta_pend({u_b.delta_new_r, u_a.delta_new_r}),
    .i_g_in_sum  ({u_b.g_in_sum_r, u_a.g_in_sum_r}),
    .i_g_out_sum ({u_b.g_out_sum_r, u_a.g_out_sum_r})
);
