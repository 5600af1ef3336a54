// Power prediction per P-state from the activity per core cycle, and the input of the PPB boxcar.
module alb_est_pred
  import alb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_win_start,
    input logic i_window_end,
    input logic i_busy,  // a transition is in flight
    input logic i_gated,
    input logic i_stretch,  // cluster clock stretched in this cycle
    input logic i_work_pend,
    input pstate_t i_settled,
    input logic i_adopt,  // table copy of an adoption in this cycle
    input ratio_col_t i_ratio,
    input pstate_table_t i_table,
    input trim_corr_t i_corr,
    input logic [EWMA_SHIFT_W-1:0] i_k_act,  // snapshot of the window end
    input logic [ACT_W-1:0] i_act_init,
    input logic i_result,  // the window's list results show
    input logic [31:0] i_s,  // scaled weighted count of the window
    input logic [15:0] i_lt,  // leakage PWL at the window's temperature
    input power_t i_p1us,
    input corr_t i_cap_corr,
    input pred_table_t i_tick_pp,  // table copy of the latest cap tick
    input logic i_tick_valid,
    output pred_table_t o_pp,
    output logic o_valid,
    output power_t o_box_in  // PPB input of the window, with i_result
);

  // WIDTHS
  localparam int unsigned MUL_W = 16;
  localparam int unsigned PROD_W = 2 * MUL_W;
  localparam int unsigned STEP_W = 7;
  localparam int unsigned A_W = ACT_W + ACT_FRAC_W;  // activity EWMA state, 24.8
  localparam int unsigned AK_SUM_W = PROD_W - 2;  // s_hi x RR x 2^4 plus the low product's top
  localparam int unsigned FACTOR_FRAC_W = FACTOR_W - 1;
  localparam int unsigned F_SHIFT = 10;
  localparam int unsigned F_SUM_W = RATIO_W + FACTOR_W - F_SHIFT + 1;
  localparam int unsigned PP_SUM_W = ACT_W + 2;  // dynamic plus leakage before saturation
  localparam int unsigned X_W = POWER_W + 5;  // PP - I / 2^8, signed
  localparam int unsigned PH_W = 3;
  localparam int unsigned BLOCK_W = 4;
  localparam int unsigned N_BLOCK = 10;  // windows in a block
  localparam int unsigned BLOCK_LAST = N_BLOCK - 2;  // a block ends with window k, k mod 10 = 8
  localparam int unsigned BSUM_W = $clog2(N_BLOCK * WINDOW_CYCLES + 1);
  localparam int unsigned SHARE_FRAC_W = PRED_SHARE_W - 1;
  localparam int unsigned SHARE_SCALE_W = 10;
  localparam int unsigned SHARE_DIFF_W = PRED_SHARE_W + 1;
  localparam int unsigned SLOT_W = $clog2(N_PSTATE + 1);
  // A group closes one window end after its window 10g + 9 could have been added, so the close
  // and the last add fall at these phases of the closing window.
  localparam int unsigned GROUP_CLOSE = PRED_HOLD % GROUP_WINDOWS;
  localparam int unsigned GROUP_LAST_ADD = (PRED_HOLD + GROUP_WINDOWS - 1) % GROUP_WINDOWS;
  localparam logic [PRED_BUSY_W-1:0] BUSY_FULL = PRED_BUSY_W'(WINDOW_CYCLES);
  localparam logic [PRED_SHARE_W-1:0] SHARE_ONE = PRED_SHARE_W'(1 << SHARE_FRAC_W);

  // OPERATION LIST
  // Step 0 is the cycle after the window's results show, S0+400(k+1)+65, and the working copy
  // moves in step 126, S0+400(k+1)+191. A product is written three steps after its issue.
  // Each state slot takes six steps. Slot q issues F, F x U and the leakage of state q and picks
  // its activity, and the two halves of a x FU of state q - 1, whose FU is written too late for
  // slot q itself. A seventeenth slot issues only those of P15. The states start after the ages
  // have been updated, the fill scan has passed every state and U has been set.
  localparam int unsigned STEP_AK_LO = 0;
  localparam int unsigned STEP_AK_HI = 1;
  localparam int unsigned STEP_SHARE = 2;  // block busy sum x 8389
  localparam int unsigned STEP_SHARE_DIFF = 6;
  localparam int unsigned STEP_SHARE_STEP = 7;
  localparam int unsigned STEP_SHARE_SET = 8;
  localparam int unsigned STEP_DIFF = 0;
  localparam int unsigned STEP_EWMA = 1;
  localparam int unsigned STEP_STATES = 10;
  localparam int unsigned STATE_SLOTS = 6;
  localparam int unsigned STEP_MOVE = PRED_MOVE - EST_LATENCY - 1;
  localparam int unsigned PH_F = 0;
  localparam int unsigned PH_LO = 2;  // of the state before
  localparam int unsigned PH_HI = 3;  // of the state before
  localparam int unsigned PH_FU = 4;
  localparam int unsigned PH_PICK = 4;
  localparam int unsigned PH_LEAK = 5;
  localparam int unsigned PICK_FIRST = STEP_STATES + STATE_SLOTS * PSTATE_ACTIVE_MIN + PH_PICK;
  localparam int unsigned STEP_LAST_WRITE = STEP_STATES + STATE_SLOTS * N_PSTATE + PH_HI + 3;

  typedef enum logic [3:0] {
    DEST_NONE,
    DEST_AK_LO,
    DEST_AK_HI,
    DEST_SHARE,
    DEST_F,
    DEST_FU,
    DEST_LEAK,
    DEST_LO,
    DEST_HI
  } dest_e;

  // WINDOW QUALIFICATION
  logic held;  // no transition or gate in this cycle
  logic held_r;  // every cycle so far held at one state
  logic stretched_r;  // a stretched cycle so far
  logic [PRED_QUIET:0] stretch_hist_r;  // windows k-1 to k-6 stretched, at the end of window k
  logic [PRED_BUSY_W-1:0] busy_count_r;  // cycles with work pending so far, saturating
  logic clean;
  logic idle;
  logic after_idle_r;  // the window before was idle
  pstate_t win_p_r;
  logic steady;
  logic taught;  // clean and not idle
  logic used;
  logic add;  // the oldest held window joins the group sums at this window end
  logic seen_r;  // a group has entered the activity since reset
  logic load_r;  // the entering group is the first
  logic [BLOCK_W-1:0] win_phase_r;  // window number mod 10, from reset

  // HELD WINDOWS
  // Entry 0 is the latest window, whose a_k the list writes in step 4. Its busy count is known at
  // its window end.
  logic [PRED_HOLD-1:0] hold_valid_r;
  pstate_t [PRED_HOLD-1:0] hold_state_r;
  logic [PRED_HOLD-1:0][ACT_W-1:0] hold_act_r;
  logic [PRED_HOLD-1:0][PRED_BUSY_W-1:0] hold_busy_r;
  pstate_t ent_state_r;
  logic [ACT_W-1:0] ent_act_r;
  logic block_end_r;
  logic [ACT_W-1:0] act_init_r;

  // GROUP SUMS
  logic close;  // the group of the windows added so far closes at this window end
  logic enter;  // it enters the activity
  logic restart;  // the add empties the sums first
  logic [GROUP_ACT_W-1:0] group_act_r;  // GA
  logic [GROUP_BUSY_W-1:0] group_busy_r;  // GB
  logic [GROUP_CNT_W-1:0] group_count_r;  // GN
  pstate_t group_state_r;  // GP
  logic div_start_r;
  logic div_run;
  logic div_done;
  logic [ACT_W-1:0] div_act;

  // BUSY SHARE
  logic [BSUM_W-1:0] busy_sum_r;  // open block so far
  logic block_idle_r;  // an idle window in the open block so far
  logic block_full_r;  // the open block holds ten windows
  logic [BSUM_W-1:0] block_busy_r;  // BS of the latest block
  logic share_update_r;  // the latest window ended a block that counts
  logic share_seen_r;  // a block has counted since reset
  logic [PRED_SHARE_W-1:0] share_v_r;
  logic signed [SHARE_DIFF_W-1:0] share_diff_r;  // v - U
  logic signed [SHARE_DIFF_W-1:0] share_ndiff_r;  // U - v
  logic [PRED_SHARE_W-1:0] share_lim_r;  // U / 4
  logic share_jump_r;
  logic [PRED_SHARE_W-1:0] share_step_r;
  logic [PRED_SHARE_W-1:0] share_r;  // U
  logic [PRED_SHARE_W-1:0] share_sum;  // stays within 0 to 1.0
  logic signed [SHARE_DIFF_W-1:0] share_limit;
  logic share_over;  // |v - U| > U / 4
  logic share_set;

  // SNAPSHOT OF THE WINDOW END
  ratio_col_t ratio_r;
  factor_t [N_PSTATE-1:0] v2_r;
  factor_t [N_PSTATE-1:0] vleak_r;
  pstate_t p_r;
  logic enter_r;
  logic move_ok_r;  // a table is formed and its move not dropped
  logic box_pred_r;  // PPB takes the corrected prediction
  power_t pp_p_r;
  corr_t cap_corr_r;
  logic signed [X_W-1:0] x_r;

  // RECIPROCALS
  logic [N_PSTATE-1:0][RECIP_W-1:0] recip;
  logic recip_ready;

  // SEQUENCER
  logic busy_r;
  logic [STEP_W-1:0] step_r;
  logic in_states_r;
  logic [SLOT_W-1:0] slot_r;  // state q of the slot, N_PSTATE for the last one
  pstate_t q_r;
  pstate_t q_before;
  logic slot_own;  // the slot issues for its own state
  logic slot_before;  // the slot issues a x FU of the state before
  logic [PH_W-1:0] ph_r;

  // MULTIPLIER
  logic [MUL_W-1:0] op_a;
  logic [MUL_W-1:0] op_b;
  dest_e op_dest;
  pstate_t op_q;
  logic [MUL_W-1:0] mul_a_r;
  logic [MUL_W-1:0] mul_b_r;
  dest_e mul_dest_r;
  pstate_t mul_q_r;
  dest_e part_dest_r;
  pstate_t part_q_r;
  logic [PROD_W-1:0] prod_r;
  dest_e prod_dest_r;
  pstate_t prod_q_r;

  // ACTIVITY AND TABLE
  logic [PROD_W-DYN_SHIFT-1:0] ak_lo_r;  // s_lo x RR / 2^12
  logic [AK_SUM_W-1:0] ak_sum;
  logic [ACT_W-1:0] ak_sat;
  logic [ACT_W-1:0] fill;
  logic [ACT_W-1:0] act_state;  // activity of the state in the table walk
  logic signed [A_W:0] act_diff;
  logic [A_W-1:0] diff_r;
  logic [A_W-1:0] act_r;
  logic [F_SUM_W-1:0] f_sum;
  factor_t f_r;
  logic [MUL_W-1:0] fu_r;  // F x U / 2^15
  logic [16:0] leak_r;
  logic [PP_SUM_W-1:0] part_r;
  logic [PP_SUM_W-1:0] pp_sum;
  pred_table_t work_r;
  pred_table_t table_r;
  logic valid_r;
  logic move;

  // RECIPROCALS
  alb_est_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_adopt(i_adopt),
      .i_ratio(i_ratio),
      .o_recip(recip),
      .o_ready(recip_ready)
  );

  // WINDOW QUALIFICATION
  assign held = !i_busy && !i_gated;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r       <= 1'b0;
      stretched_r  <= 1'b0;
      busy_count_r <= '0;
      win_p_r      <= '0;
    end else if (i_win_start) begin
      held_r       <= held;
      stretched_r  <= i_stretch;
      busy_count_r <= PRED_BUSY_W'(i_work_pend);
      win_p_r      <= i_settled;
    end else begin
      held_r <= held_r && held && (i_settled == win_p_r);
      stretched_r <= stretched_r || i_stretch;
      if (i_work_pend && busy_count_r != BUSY_FULL) busy_count_r <= busy_count_r + 1'b1;
    end
  end

  // A stretch after PRED_QUIET windows without one is taken as a launch, so its window is not
  // clean, nor is the next one if stretched too. A stretch that recurs within a few windows
  // belongs to the load and is learned with it. Windows before reset count as not stretched.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stretch_hist_r <= '0;
    end else if (i_window_end) begin
      stretch_hist_r <= {stretch_hist_r[PRED_QUIET-1:0], stretched_r};
    end
  end

  assign clean  = !stretched_r || (|stretch_hist_r[PRED_QUIET:1]);
  assign idle   = busy_count_r == '0;

  // A used window waits PRED_HOLD windows, and a window among them that is not clean or is idle
  // drops every window held before it. The drain at the end of a phase and the gap that a launch
  // ends both lie within the hold.
  assign steady = held_r && (win_p_r >= pstate_t'(PSTATE_ACTIVE_MIN)) && recip_ready;
  // The window after an idle one holds the load's ramp back after the gap, so it is not used
  // either, but it does not drop the windows held before it.
  assign taught = clean && !idle;
  assign used   = steady && taught && !after_idle_r;
  assign add    = hold_valid_r[PRED_HOLD-1] && taught;

  // HELD WINDOWS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
      after_idle_r <= 1'b0;
      hold_state_r <= '0;
      ent_state_r  <= '0;
      block_end_r  <= 1'b0;
      win_phase_r  <= '0;
    end else if (i_window_end) begin
      hold_valid_r <= {hold_valid_r[PRED_HOLD-2:0] & {(PRED_HOLD - 1) {taught}}, used};
      after_idle_r <= idle;
      hold_state_r[0] <= win_p_r;
      for (int unsigned h = 1; h < PRED_HOLD; h++) hold_state_r[h] <= hold_state_r[h-1];
      ent_state_r <= group_state_r;
      block_end_r <= win_phase_r == BLOCK_W'(BLOCK_LAST);
      win_phase_r <= (win_phase_r == BLOCK_W'(N_BLOCK - 1)) ? '0 : win_phase_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_window_end) begin
      hold_act_r[PRED_HOLD-1:1] <= hold_act_r[PRED_HOLD-2:0];
      hold_busy_r[0] <= busy_count_r;
      for (int unsigned h = 1; h < PRED_HOLD; h++) hold_busy_r[h] <= hold_busy_r[h-1];
      ent_act_r  <= div_act;
      act_init_r <= i_act_init;
    end
    if (prod_dest_r == DEST_AK_HI) hold_act_r[0] <= ak_sat;
  end

  // GROUP SUMS
  // Every group has a close, so the sums never hold windows of two groups, and only a change of
  // state restarts them between closes. The close is decided before the add of the same window
  // end.
  assign close   = win_phase_r == BLOCK_W'(GROUP_CLOSE);
  assign enter   = close && group_count_r >= GROUP_CNT_W'(GROUP_MIN) && group_busy_r != '0;
  assign restart = close || group_count_r == '0 || hold_state_r[PRED_HOLD-1] != group_state_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_act_r   <= '0;
      group_busy_r  <= '0;
      group_count_r <= '0;
      group_state_r <= '0;
    end else if (i_window_end) begin
      if (add) begin
        group_act_r   <= (restart ? '0 : group_act_r) + GROUP_ACT_W'(hold_act_r[PRED_HOLD-1]);
        group_busy_r  <= (restart ? '0 : group_busy_r) + GROUP_BUSY_W'(hold_busy_r[PRED_HOLD-1]);
        group_count_r <= (restart ? '0 : group_count_r) + 1'b1;
        group_state_r <= hold_state_r[PRED_HOLD-1];
      end else if (close) begin
        group_act_r   <= '0;
        group_busy_r  <= '0;
        group_count_r <= '0;
      end
    end
  end

  // GROUP ACTIVITY PER BUSY CYCLE
  // The divider starts after the last add of a group and ends long before its close.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_start_r <= 1'b0;
    end else begin
      div_start_r <= i_window_end && win_phase_r == BLOCK_W'(GROUP_LAST_ADD);
    end
  end

  alb_est_busy_div u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(div_start_r),
      .i_act  (group_act_r),
      .i_busy (group_busy_r),
      .o_run  (div_run),
      .o_done (div_done),
      .o_act  (div_act)
  );

  // BLOCK BUSY SUMS
  // The first block after reset holds nine windows, so it never counts.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_sum_r     <= '0;
      block_idle_r   <= 1'b0;
      block_full_r   <= 1'b0;
      block_busy_r   <= '0;
      share_update_r <= 1'b0;
    end else if (i_window_end) begin
      if (win_phase_r == BLOCK_W'(BLOCK_LAST)) begin
        busy_sum_r     <= '0;
        block_idle_r   <= 1'b0;
        block_full_r   <= 1'b1;
        block_busy_r   <= busy_sum_r + BSUM_W'(busy_count_r);
        share_update_r <= block_full_r && !block_idle_r && !idle;
      end else begin
        busy_sum_r     <= busy_sum_r + BSUM_W'(busy_count_r);
        block_idle_r   <= block_idle_r || idle;
        share_update_r <= 1'b0;
      end
    end
  end

  // BUSY SHARE
  // The difference is shifted arithmetically, which rounds toward minus infinity.
  assign share_sum = share_r + PRED_SHARE_W'(unsigned'(share_diff_r >>> PRED_BUSY_SHIFT));
  assign share_limit = $signed({1'b0, share_lim_r});
  assign share_over = share_diff_r[SHARE_DIFF_W-1] ? share_ndiff_r > share_limit
      : share_diff_r > share_limit;
  assign share_set = busy_r && step_r == STEP_W'(STEP_SHARE_SET) && share_update_r;

  always_ff @(posedge i_clk) begin
    if (busy_r && step_r == STEP_W'(STEP_SHARE_DIFF)) begin
      share_diff_r  <= $signed({1'b0, share_v_r}) - $signed({1'b0, share_r});
      share_ndiff_r <= $signed({1'b0, share_r}) - $signed({1'b0, share_v_r});
      share_lim_r   <= share_r >> PRED_BUSY_JUMP;
    end
    if (busy_r && step_r == STEP_W'(STEP_SHARE_STEP)) begin
      share_jump_r <= share_over;
      share_step_r <= share_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_r      <= SHARE_ONE;
      share_seen_r <= 1'b0;
    end else if (share_set) begin
      share_r      <= (!share_seen_r || share_jump_r) ? share_v_r : share_step_r;
      share_seen_r <= 1'b1;
    end
  end

  // SNAPSHOT OF THE WINDOW END
  // Factors of every state as the window would use them if it ran there, and the PPB term of
  // its own state from the table and correction visible in this cycle.
  always_ff @(posedge i_clk) begin
    if (i_window_end) begin
      ratio_r    <= i_ratio;
      p_r        <= win_p_r;
      pp_p_r     <= i_tick_pp[win_p_r];
      cap_corr_r <= i_cap_corr;
      for (int unsigned q = 0; q < N_PSTATE; q++) begin
        v2_r[q]    <= i_corr.bypass[q] ? i_table[q].v2 : i_corr.v2[q];
        vleak_r[q] <= i_corr.bypass[q] ? i_table[q].vleak : i_corr.vleak[q];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enter_r    <= 1'b0;
      box_pred_r <= 1'b0;
      move_ok_r  <= 1'b0;
      seen_r     <= 1'b0;
      load_r     <= 1'b0;
    end else begin
      if (i_window_end) begin
        enter_r    <= enter;
        box_pred_r <= steady && i_tick_valid;
        load_r     <= !seen_r;
        if (enter) seen_r <= 1'b1;
      end
      // An adoption drops a move that has not happened, including one of this cycle.
      if (i_adopt) begin
        move_ok_r <= 1'b0;
      end else if (i_window_end) begin
        move_ok_r <= recip_ready && (enter || seen_r || i_act_init != '0);
      end
    end
  end

  // PPB INPUT
  always_ff @(posedge i_clk) begin
    x_r <= $signed({5'b0, pp_p_r}) - X_W'(cap_corr_r >>> CORR_FRAC_W);
  end

  always_comb begin
    o_box_in = i_p1us;
    if (box_pred_r) begin
      if (x_r < 0) o_box_in = '0;
      else if (|x_r[X_W-2:POWER_W]) o_box_in = '1;
      else o_box_in = x_r[POWER_W-1:0];
    end
  end

  // SEQUENCER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      step_r      <= '0;
      in_states_r <= 1'b0;
      slot_r      <= '0;
      ph_r        <= '0;
    end else if (i_result) begin
      busy_r      <= 1'b1;
      step_r      <= '0;
      in_states_r <= 1'b0;
    end else if (busy_r) begin
      busy_r <= step_r != STEP_W'(STEP_MOVE);
      step_r <= step_r + 1'b1;
      if (step_r == STEP_W'(STEP_STATES - 1)) begin
        in_states_r <= 1'b1;
        slot_r      <= '0;
        ph_r        <= '0;
      end else if (in_states_r) begin
        ph_r <= (ph_r == PH_W'(STATE_SLOTS - 1)) ? '0 : ph_r + 1'b1;
        if (ph_r == PH_W'(STATE_SLOTS - 1)) slot_r <= slot_r + 1'b1;
        if (slot_r == SLOT_W'(N_PSTATE) && ph_r == PH_W'(PH_HI)) in_states_r <= 1'b0;
      end
    end
  end

  assign q_r         = slot_r[SLOT_W-2:0];
  assign q_before    = q_r - 1'b1;
  assign slot_own    = in_states_r && slot_r != SLOT_W'(N_PSTATE);
  assign slot_before = in_states_r && slot_r != '0;

  // OPERAND SELECT
  always_comb begin
    op_a    = '0;
    op_b    = '0;
    op_dest = DEST_NONE;
    op_q    = q_r;
    if (busy_r && step_r == STEP_W'(STEP_AK_LO)) begin
      op_a    = i_s[MUL_W-1:0];
      op_b    = recip[p_r];
      op_dest = DEST_AK_LO;
    end else if (busy_r && step_r == STEP_W'(STEP_AK_HI)) begin
      op_a    = i_s[PROD_W-1:MUL_W];
      op_b    = recip[p_r];
      op_dest = DEST_AK_HI;
    end else if (busy_r && step_r == STEP_W'(STEP_SHARE)) begin
      op_a    = MUL_W'(block_busy_r);
      op_b    = MUL_W'(PRED_BUSY_SCALE);
      op_dest = DEST_SHARE;
    end else if (in_states_r) begin
      case (ph_r)
        PH_W'(PH_F): begin
          if (slot_own) begin
            op_a    = MUL_W'(ratio_r[q_r]);
            op_b    = v2_r[q_r];
            op_dest = DEST_F;
          end
        end
        PH_W'(PH_LO): begin
          op_q = q_before;
          if (slot_before) begin
            op_a    = act_state[MUL_W-1:0];
            op_b    = fu_r;
            op_dest = DEST_LO;
          end
        end
        PH_W'(PH_HI): begin
          op_q = q_before;
          if (slot_before) begin
            op_a    = MUL_W'(act_state[ACT_W-1:MUL_W]);
            op_b    = fu_r;
            op_dest = DEST_HI;
          end
        end
        PH_W'(PH_FU): begin
          if (slot_own) begin
            op_a    = f_r;
            op_b    = share_r;
            op_dest = DEST_FU;
          end
        end
        PH_W'(PH_LEAK): begin
          if (slot_own) begin
            op_a    = i_lt;
            op_b    = vleak_r[q_r];
            op_dest = DEST_LEAK;
          end
        end
        default: ;
      endcase
    end
  end

  // MULTIPLY STAGES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_dest_r  <= DEST_NONE;
      part_dest_r <= DEST_NONE;
      prod_dest_r <= DEST_NONE;
    end else begin
      mul_dest_r  <= op_dest;
      part_dest_r <= mul_dest_r;
      prod_dest_r <= part_dest_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mul_a_r  <= op_a;
    mul_b_r  <= op_b;
    mul_q_r  <= op_q;
    part_q_r <= mul_q_r;
    prod_q_r <= part_q_r;
  end

  alb_est_mul #(
      .MUL_W(MUL_W)
  ) u_mul (
      .i_clk (i_clk),
      .i_a   (mul_a_r),
      .i_b   (mul_b_r),
      .o_prod(prod_r)
  );

  // WRITE STAGE
  // s x RR / 2^12 is (s_hi x RR) x 2^4 plus bits 31:12 of s_lo x RR.
  assign ak_sum = {prod_r[AK_SUM_W-5:0], 4'b0} + AK_SUM_W'(ak_lo_r);
  assign ak_sat = (|ak_sum[AK_SUM_W-1:ACT_W]) ? '1 : ak_sum[ACT_W-1:0];

  // (R x V2 + 2^9) / 2^10 rounds half up by adding bit 9 to the quotient
  assign f_sum = F_SUM_W'(prod_r[RATIO_W+FACTOR_W-1:F_SHIFT]) + F_SUM_W'(prod_r[F_SHIFT-1]);
  assign pp_sum = part_r + (prod_q_r >= pstate_t'(PSTATE_ACTIVE_MIN)
      ? {prod_r[PP_SUM_W-2:0], 1'b0} : '0);

  always_ff @(posedge i_clk) begin
    case (prod_dest_r)
      DEST_AK_LO: ak_lo_r <= prod_r[PROD_W-1:DYN_SHIFT];
      DEST_SHARE: begin
        share_v_r <= (prod_r[PROD_W-1:SHARE_SCALE_W] > (PROD_W - SHARE_SCALE_W)'(SHARE_ONE))
            ? SHARE_ONE : prod_r[SHARE_SCALE_W+PRED_SHARE_W-1:SHARE_SCALE_W];
      end
      DEST_F:     f_r <= f_sum[FACTOR_W] ? '1 : f_sum[FACTOR_W-1:0];
      DEST_FU:    fu_r <= prod_r[SHARE_FRAC_W+MUL_W-1:SHARE_FRAC_W];
      DEST_LEAK:  leak_r <= prod_r[PROD_W-1:FACTOR_FRAC_W];
      DEST_LO: begin
        part_r <= PP_SUM_W'(leak_r) + ((prod_q_r >= pstate_t'(PSTATE_ACTIVE_MIN))
            ? PP_SUM_W'(prod_r[PROD_W-1:FACTOR_FRAC_W]) : '0);
      end
      DEST_HI:    work_r[prod_q_r] <= (|pp_sum[PP_SUM_W-1:POWER_W]) ? '1 : pp_sum[POWER_W-1:0];
      DEST_AK_HI: ;  // into the held windows
      DEST_NONE:  ;
      default:    ;
    endcase
  end

  // ACTIVITY EWMA
  // The difference is shifted arithmetically, which rounds toward minus infinity.
  assign act_diff = $signed({1'b0, ent_act_r, ACT_FRAC_W'(0)}) - $signed({1'b0, act_r});

  always_ff @(posedge i_clk) begin
    if (busy_r && step_r == STEP_W'(STEP_DIFF)) diff_r <= A_W'(unsigned'(act_diff >>> i_k_act));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= '0;
    end else if (busy_r && step_r == STEP_W'(STEP_EWMA) && enter_r) begin
      // The first entering window after reset loads the state.
      act_r <= load_r ? {ent_act_r, ACT_FRAC_W'(0)} : act_r + diff_r;
    end
  end

  // ACTIVITY OF EACH STATE
  assign fill = seen_r ? act_r[A_W-1:ACT_FRAC_W] : act_init_r;

  alb_est_pred_act #(
      .PICK_FIRST(PICK_FIRST)
  ) u_act (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (busy_r && step_r == STEP_W'(STEP_DIFF)),
      .i_enter    (enter_r),
      .i_state    (ent_state_r),
      .i_act      (ent_act_r),
      .i_k_act    (i_k_act),
      .i_block_end(block_end_r),
      .i_pick     (slot_own && ph_r == PH_W'(PH_PICK)),
      .i_q        (q_r),
      .i_fill     (fill),
      .o_act      (act_state)
  );

  // TABLE MOVE
  assign move = busy_r && step_r == STEP_W'(STEP_MOVE) && move_ok_r && !i_adopt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_r <= '0;
      valid_r <= 1'b0;
    end else begin
      if (move) table_r <= work_r;
      if (i_adopt) valid_r <= 1'b0;
      else if (move) valid_r <= 1'b1;
    end
  end

  assign o_pp    = table_r;
  assign o_valid = valid_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  if (STEP_LAST_WRITE >= STEP_MOVE || STEP_MOVE >= 2 ** STEP_W ||
      STEP_SHARE_SET + 1 > STEP_STATES + PH_FU || STEP_SHARE + 3 >= STEP_SHARE_DIFF)
  begin : g_list_check
    $fatal(1, "prediction list does not fit before the move");
  end

  // The working copy is complete before the move, and the table changes only at a move.
  a_move_after_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move |-> !in_states_r
      && prod_dest_r == DEST_NONE && part_dest_r == DEST_NONE && mul_dest_r == DEST_NONE)
  else $error("table moved while its working copy is written");

  pred_table_t table_q;
  logic        move_q;
  logic        valid_q;
  logic        rst_q;

  always_ff @(posedge i_clk) begin
    table_q <= table_r;
    move_q  <= move;
    valid_q <= valid_r;
    rst_q   <= !i_rst_n;
  end

  a_table_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) table_r != table_q |-> move_q || rst_q)
  else $error("predicted table changed other than by a move");

  a_valid_rises_by_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r && !valid_q |-> move_q)
  else $error("table valid bit set without a move");

  // The activity changes only in the EWMA step of a list whose window end let a group enter.
  logic [A_W-1:0] act_q;

  always_ff @(posedge i_clk) act_q <= act_r;

  a_activity_by_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_r != act_q |-> rst_q || $past(
      busy_r && step_r == STEP_W'(STEP_EWMA) && enter_r
  ))
  else $error("activity changed outside the EWMA step of an entering window");

  // A window is added exactly when it was used and each of the PRED_HOLD windows after it was
  // clean and not idle.
  logic        [PRED_HOLD-1:0] used_hist_q;  // newest first
  logic        [PRED_HOLD-1:0] idle_hist_q;
  logic        [PRED_HOLD-2:0] taught_hist_q;
  int unsigned                 ends_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_hist_q   <= '0;
      idle_hist_q   <= '0;
      taught_hist_q <= '0;
      ends_q        <= 0;
    end else if (i_window_end) begin
      used_hist_q   <= {used_hist_q[PRED_HOLD-2:0], used};
      idle_hist_q   <= {idle_hist_q[PRED_HOLD-2:0], idle};
      taught_hist_q <= {taught_hist_q[PRED_HOLD-3:0], taught};
      if (ends_q < PRED_HOLD) ends_q <= ends_q + 1;
    end
  end

  a_add_after_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_end |-> add == (
      ends_q >= PRED_HOLD && used_hist_q[PRED_HOLD-1] && (&taught_hist_q[PRED_HOLD-2:0]) && taught))
  else $error("window added other than after PRED_HOLD clean windows with work");

  a_idle_never_added :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_end && add |->
      !idle_hist_q[PRED_HOLD-1] && !idle)
  else $error("idle window added to the group sums or let one be added");

  // Group sums: the sums of the add stay within their widths, every add belongs to the group of
  // the sums, the group is whole before its close, and the sums change only at a window end.
  longint unsigned win_index_q;  // window closing at the next window end, from reset
  longint unsigned group_id_q;  // group of the windows in the sums
  longint unsigned add_id;
  logic div_ready_q;  // the divider has run since the latest add
  logic [GROUP_ACT_W-1:0] group_act_q;
  logic [GROUP_BUSY_W-1:0] group_busy_q;
  logic [GROUP_CNT_W-1:0] group_count_q;
  logic [63:0] group_expect;
  logic [GROUP_ACT_W:0] act_carry;  // sums of the add with a carry bit
  logic [GROUP_BUSY_W:0] busy_carry;
  localparam logic [ACT_W-1:0] ACT_MAX = '1;

  assign act_carry = (GROUP_ACT_W + 1)'(restart ? '0 : group_act_r)
      + (GROUP_ACT_W + 1)'(hold_act_r[PRED_HOLD-1]);
  assign busy_carry = (GROUP_BUSY_W + 1)'(restart ? '0 : group_busy_r)
      + (GROUP_BUSY_W + 1)'(hold_busy_r[PRED_HOLD-1]);
  assign add_id = (win_index_q - 64'(PRED_HOLD)) / 64'(GROUP_WINDOWS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_index_q <= 0;
      group_id_q  <= 0;
      div_ready_q <= 1'b0;
    end else begin
      if (i_window_end) win_index_q <= win_index_q + 1;
      if (i_window_end && add && restart) group_id_q <= add_id;
      if (i_window_end && add) div_ready_q <= 1'b0;
      else if (div_done) div_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    group_act_q   <= group_act_r;
    group_busy_q  <= group_busy_r;
    group_count_q <= group_count_r;
  end

  assign group_expect = (group_busy_r == '0) ? '1
      : (64'(group_act_r) * 64'(WINDOW_CYCLES)) / 64'(group_busy_r);

  if (GROUP_WINDOWS != N_BLOCK || GROUP_MIN > GROUP_WINDOWS || GROUP_WINDOWS >= 2 ** GROUP_CNT_W ||
      GROUP_WINDOWS * (2.0 ** ACT_W - 1) >= 2.0 ** GROUP_ACT_W ||
      GROUP_WINDOWS * WINDOW_CYCLES >= 2 ** GROUP_BUSY_W) begin : g_group_check
    $fatal(1, "group sums do not fit or groups differ from blocks");
  end

  a_group_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_end && add |->
      !act_carry[GROUP_ACT_W] && !busy_carry[GROUP_BUSY_W]
      && 32'(restart ? '0 : group_count_r) < GROUP_WINDOWS)
  else
    $error("group sums overflow: GA %0d, GB %0d, GN %0d", group_act_r, group_busy_r, group_count_r);

  a_group_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_count_r <= GROUP_CNT_W'(
      GROUP_WINDOWS) && (group_count_r != '0 || (group_act_r == '0 && group_busy_r == '0)))
  else $error("group count %0d above a group, or sums without a window", group_count_r);

  a_group_one_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_end && add && !restart |->
      add_id == group_id_q)
  else $error("window of group %0d added to the sums of group %0d", add_id, group_id_q);

  a_group_at_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) group_act_r != group_act_q ||
      group_busy_r != group_busy_q || group_count_r != group_count_q |-> rst_q || $past(
      i_window_end
  ))
  else $error("group sums changed outside a window end");

  // The divider runs between the window end of a group's last add and its close, and the
  // quotient that enters is that of the closing sums.
  a_divide_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_end |-> !div_run && !div_done)
  else $error("window end while the busy divider runs");

  a_divide_after_last_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start_r |-> $past(
      i_window_end
  ) && win_index_q % 64'(GROUP_WINDOWS) == 64'(GROUP_CLOSE))
  else $error("busy divider started other than after the last add of a group");

  a_divide_before_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_end && enter |->
      div_ready_q && div_act == ((group_expect > 64'(ACT_MAX)) ? ACT_MAX
      : ACT_W'(group_expect)))
  else
    $error(
        "group of GA %0d, GB %0d entered with a quotient of %0d", group_act_r, group_busy_r, div_act
    );

  // Stretched and busy cycles of the window counted whole, and the run of windows without a
  // stretch that ended two window ends before, with the windows before reset in the run
  int unsigned stretch_count_q;
  int unsigned busy_count_q;
  int unsigned quiet_run_q;  // ending with the window before this one
  int unsigned quiet_before_q;  // ending two windows before this one

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stretch_count_q <= 0;
      busy_count_q    <= 0;
    end else if (i_win_start) begin
      stretch_count_q <= 32'(i_stretch);
      busy_count_q    <= 32'(i_work_pend);
    end else begin
      stretch_count_q <= stretch_count_q + 32'(i_stretch);
      busy_count_q    <= busy_count_q + 32'(i_work_pend);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_run_q    <= PRED_QUIET;
      quiet_before_q <= PRED_QUIET;
    end else if (i_window_end) begin
      quiet_before_q <= quiet_run_q;
      if (stretch_count_q != 0) quiet_run_q <= 0;
      else if (quiet_run_q < PRED_QUIET) quiet_run_q <= quiet_run_q + 1;
    end
  end

  a_window_counts_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_end |->
      stretch_count_q <= WINDOW_CYCLES && busy_count_q <= WINDOW_CYCLES
      && 32'(busy_count_r) == busy_count_q)
  else
    $error(
        "window count of %0d stretched or %0d busy cycles out of range or miscounted",
        stretch_count_q,
        busy_count_q
    );

  a_clean_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_end |->
      stretched_r == (stretch_count_q != 0)
      && clean == (stretch_count_q == 0 || quiet_before_q < PRED_QUIET))
  else
    $error(
        "window with %0d stretched cycles after a run of %0d quiet windows taken as clean %0b",
        stretch_count_q,
        quiet_before_q,
        clean
    );

  a_idle_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_end |->
      idle == (busy_count_q == 0))
  else $error("window with %0d cycles with work pending taken as idle %0b", busy_count_q, idle);

  // U follows the rule of a counting block at its set step and changes nowhere else.
  logic [PRED_SHARE_W-1:0] share_q;
  int                      share_expect;

  always_ff @(posedge i_clk) share_q <= share_r;

  always_comb begin
    int share_v;
    int share_diff;
    int share_size;
    share_v    = int'(block_busy_r) * int'(PRED_BUSY_SCALE) / (2 ** SHARE_SCALE_W);
    share_v    = (share_v > 2 ** SHARE_FRAC_W) ? 2 ** SHARE_FRAC_W : share_v;
    share_diff = share_v - int'(share_r);
    share_size = (share_diff < 0) ? -share_diff : share_diff;
    if (!share_seen_r || share_size > int'(share_r) / 2 ** PRED_BUSY_JUMP) begin
      share_expect = share_v;
    end else begin
      share_expect = int'(share_r) + (share_diff >>> PRED_BUSY_SHIFT);
    end
  end

  a_share_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) share_set |=> int'(share_r) == $past(
      share_expect
  ))
  else $error("busy share U is %0d, expected %0d", share_r, $past(share_expect));

  a_share_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) share_r != share_q |-> rst_q || $past(
      share_set
  ))
  else $error("busy share U changed outside the set step of a counting block");

  a_share_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) share_r <= SHARE_ONE)
  else $error("busy share U above 1.0");

  a_share_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) share_update_r |->
      block_end_r && block_busy_r <= BSUM_W'(N_BLOCK * WINDOW_CYCLES))
  else $error("busy share update outside a block end");

  a_window_end_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_end |-> !busy_r)
  else $error("window end while the prediction list runs");
`endif

endmodule
