// Trims in force of the sequencer and the trimmed ratio limit of its settled VID.
module alb_dvfs_force
  import alb_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  vid_col_t                 i_tab_vid,
    input  ratio_t    [N_PSTATE-1:0] i_tab_ratio,
    input  trim_vec_t                i_trim,         // requested trims, entries 0 and 1 masked
    input  logic                     i_idle,
    input  logic                     i_run,
    input  pstate_t                  i_tgt,
    input  trim_t                    i_tgt_trim,
    input  vid_t                     i_tgt_vid,
    input  pstate_t                  i_settled,
    input  vid_t                     i_settled_vid,
    input  vid_t                     i_reg_vid,
    input  logic                     i_vid_wait,
    input  logic                     i_vid_req,      // VID request decided this cycle
    input  logic                     i_settle_done,
    input  logic                     i_adopt_copy,
    input  ratio_t                   i_adopt_ratio,  // maxratio of the new table, no trims
    output trim_vec_t                o_force,
    output ratio_t                   o_limit_ratio
);

  localparam pstate_table_t DEFAULT_TABLE = default_pstate_table();

  typedef ratio_t [N_PSTATE-1:0] ratio_column_t;

  function automatic ratio_t reset_max_ratio();
    vid_col_t      vids;
    ratio_column_t ratios;
    for (int unsigned p = 0; p < N_PSTATE; p++) begin
      vids[p]   = DEFAULT_TABLE[p].vid;
      ratios[p] = DEFAULT_TABLE[p].ratio;
    end
    return trimmed_max_ratio('0, vids, '0, ratios);
  endfunction

  trim_vec_t force_r;
  ratio_t    limit_ratio_r;
  trim_vec_t force_nxt;
  ratio_t    limit_ratio_nxt;

  // CANDIDATES
  // Both searches read registers and the requested trims only, so the step decode selects a
  // finished limit and the compare chain stays off the decision path. Their results are kept,
  // because synthesis otherwise shares one search between them and moves the late settle end
  // in front of its subtracts.
  trim_vec_t force_req;  // a VID request for the target
  trim_vec_t force_hold;  // a settle end, a rail already at V, or an idle cycle
  vid_t      vid_req;
  vid_t      vid_hold;
  logic      keep_target;  // settle end of a VID the target no longer wants
  logic      at_target;  // transition with the rail already at V
  (* keep *)ratio_t    limit_req;
  (* keep *)ratio_t    limit_hold;

  assign keep_target = i_vid_wait && (i_reg_vid != i_tgt_vid);
  assign at_target = i_run && !i_vid_wait && (i_reg_vid == i_tgt_vid) &&
      (i_settled_vid == i_tgt_vid);

  always_comb begin
    force_req = force_r;
    if (i_tgt_trim > force_r[i_tgt]) force_req[i_tgt] = i_tgt_trim;
    vid_req = (i_tgt_vid < i_settled_vid) ? i_tgt_vid : i_settled_vid;

    force_hold = force_r;
    if (i_idle) begin
      for (int unsigned p = 0; p < N_PSTATE; p++) begin
        if (pstate_t'(p) != i_settled && i_trim[p] < force_r[p]) force_hold[p] = i_trim[p];
      end
    end else if (!keep_target) begin
      force_hold[i_tgt] = i_tgt_trim;
    end
    vid_hold = i_vid_wait ? i_reg_vid : i_settled_vid;

    force_hold[0] = '0;
    force_hold[1] = '0;
    force_req[0] = '0;
    force_req[1] = '0;
  end

  assign limit_req  = trimmed_max_ratio(vid_req, i_tab_vid, force_req, i_tab_ratio);
  assign limit_hold = trimmed_max_ratio(vid_hold, i_tab_vid, force_hold, i_tab_ratio);

  // SELECT
  // The phases are exclusive: the copy runs in an adoption, the requests, settle ends and the
  // rail-at-V case in a transition, and the decay while idle.
  always_comb begin
    force_nxt       = force_r;
    limit_ratio_nxt = limit_ratio_r;
    if (i_adopt_copy) begin
      force_nxt       = '0;
      limit_ratio_nxt = i_adopt_ratio;
    end else if (i_vid_req) begin
      force_nxt       = force_req;
      limit_ratio_nxt = limit_req;
    end else if (i_settle_done || at_target || i_idle) begin
      force_nxt       = force_hold;
      limit_ratio_nxt = limit_hold;
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_r       <= '0;
      limit_ratio_r <= reset_max_ratio();
    end else begin
      force_r       <= force_nxt;
      limit_ratio_r <= limit_ratio_nxt;
    end
  end

  assign o_force       = force_r;
  assign o_limit_ratio = limit_ratio_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_settled_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) limit_ratio_r == trimmed_max_ratio(
      i_settled_vid, i_tab_vid, force_r, i_tab_ratio
  ))
  else $error("dvfs: registered ratio limit differs from the trimmed settled VID's entry");

  a_force_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) force_r[0] == '0 && force_r[1] == '0)
  else $error("dvfs: trim in force on P0 or P1");

  a_force_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_adopt_copy, i_vid_req, i_settle_done || at_target, i_idle}
  ))
  else $error("dvfs: two trim-in-force updates in one cycle");
`endif

endmodule
