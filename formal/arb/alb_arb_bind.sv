// Checker binding for every instance of the unit.
bind alb_arb alb_arb_check u_arb_check (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_slot           (i_slot),
    .o_cmd            (o_cmd),
    .o_cmd_next       (o_cmd_next),
    .o_cmd_reason     (o_cmd_reason),
    .o_cmd_emerg      (o_cmd_emerg),
    .ceil_r           (ceil_r),
    .decision_r       (decision_r),
    .decision_reason_r(decision_reason_r)
);
