// Shadow and active copies of the estimator, quantizer, P-state table and trim factors.
module alb_regs_cfg_tables
  import alb_pkg::*;
#(
    localparam int unsigned IDX_W = APB_ADDR_W - 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic          [     IDX_W-1:0] i_dec_index,
    output logic                           o_dec_hit,
    input  logic          [     IDX_W-1:0] i_index,
    output logic                           o_hit,
    input  logic                           i_we,
    input  logic          [APB_DATA_W-1:0] i_wdata,
    input  logic          [APB_DATA_W-1:0] i_wmask,
    output logic          [APB_DATA_W-1:0] o_rdata,
    input  logic                           i_commit,
    output logic                           o_order_ok,
    output est_cfg_t                       o_est_cfg,
    output quant_cfg_t                     o_quant_cfg,
    output trim_fac_t                      o_trim_fac,
    output pstate_table_t                  o_pstate_table
);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  // WORD INDICES
  localparam idx_t IdxEstK = idx_t'('h0AC >> 2);
  localparam idx_t IdxPredCfg = idx_t'('h0F4 >> 2);
  localparam idx_t IdxPst = idx_t'('h100 >> 2);
  localparam idx_t IdxEstW = idx_t'('h180 >> 2);
  localparam idx_t IdxLeak = idx_t'('h1C0 >> 2);
  localparam idx_t IdxUtilEdge = idx_t'('h200 >> 2);
  localparam idx_t IdxUtilHyst = idx_t'('h21C >> 2);
  localparam idx_t IdxTempEdge = idx_t'('h220 >> 2);
  localparam idx_t IdxTempHyst = idx_t'('h23C >> 2);
  localparam idx_t IdxHeadEdge = idx_t'('h240 >> 2);
  localparam idx_t IdxHeadHyst = idx_t'('h24C >> 2);
  localparam idx_t IdxEstEwma0 = idx_t'('h250 >> 2);
  localparam idx_t IdxEstEwma1 = idx_t'('h254 >> 2);
  localparam idx_t IdxTrimRsq = idx_t'('h280 >> 2);
  localparam idx_t IdxTrimLr = idx_t'('h2C0 >> 2);

  localparam int unsigned N_PST_WORDS = 2 * N_PSTATE;
  localparam int unsigned N_EST_W_WORDS = N_EVENT / 2;
  localparam int unsigned N_TRIM_STATES = N_PSTATE - PSTATE_ACTIVE_MIN;

  // RESET VALUES
  function automatic est_cfg_t est_reset();
    est_cfg_t c;
    for (int unsigned i = 0; i < N_EVENT; i++) c.weight[i] = WEIGHT_W'(1024);
    for (int unsigned g = 0; g < N_LEAK_SEG; g++) begin
      c.leak_base[g]  = 16'(1000 + 300 * g);
      c.leak_slope[g] = 16'(300);
    end
    c.k_p10    = EWMA_SHIFT_W'(3);
    c.k_p100   = EWMA_SHIFT_W'(6);
    c.k_p1ms   = EWMA_SHIFT_W'(9);
    c.k_util   = EWMA_SHIFT_W'(3);
    c.k_act    = EWMA_SHIFT_W'(1);
    c.m_p10    = EWMA_COEF_W'(49893);
    c.m_p100   = EWMA_COEF_W'(41734);
    c.m_p1ms   = EWMA_COEF_W'(33538);
    c.m_util   = EWMA_COEF_W'(49893);
    c.act_init = ACT_W'(PRED_ACT_INIT);
    return c;
  endfunction

  function automatic quant_cfg_t quant_reset();
    quant_cfg_t c;
    for (int unsigned j = 0; j < N_UTIL_EDGE; j++) c.util_edge[j] = UTIL_W'(1000 * (j + 1));
    for (int unsigned j = 0; j < N_TEMP_EDGE; j++) c.temp_edge[j] = TEMP_W'(640 + 160 * j);
    c.util_hyst    = UTIL_W'(100);
    c.temp_hyst    = TEMP_W'(16);
    c.head_edge[0] = -HEAD_W'(2000);
    c.head_edge[1] = HEAD_W'(0);
    c.head_edge[2] = HEAD_W'(2000);
    c.head_hyst    = (HEAD_W - 1)'(200);
    return c;
  endfunction

  localparam est_cfg_t EST_RESET = est_reset();
  localparam quant_cfg_t QUANT_RESET = quant_reset();
  localparam trim_fac_t FAC_RESET = default_trim_fac();
  localparam pstate_table_t TABLE_RESET = default_pstate_table();

  // SHADOW AND ACTIVE COPIES
  est_cfg_t est_sh_r, est_sh_nxt, est_act_r;
  quant_cfg_t quant_sh_r, quant_sh_nxt, quant_act_r;
  pstate_table_t table_sh_r, table_sh_nxt, table_act_r;
  trim_fac_t fac_sh_r, fac_sh_nxt, fac_act_r;

  word_t       image;
  word_t       wword;
  logic  [4:0] sub;

  // ADDRESS MAP
  function automatic logic in_block(idx_t index, idx_t base, int unsigned count);
    return (index >= base) && (int'(index) < int'(base) + int'(count));
  endfunction

  function automatic logic table_hit(idx_t index);
    return (index == IdxEstK) || (index == IdxPredCfg) ||
        in_block(index, IdxPst, int'(IdxEstEwma1) - int'(IdxPst) + 1) ||
        in_block(index, IdxTrimRsq + idx_t'(PSTATE_ACTIVE_MIN), N_TRIM_STATES) ||
        in_block(index, IdxTrimLr + idx_t'(PSTATE_ACTIVE_MIN), N_TRIM_STATES);
  endfunction

  assign o_dec_hit = table_hit(i_dec_index);
  assign o_hit     = table_hit(i_index);

  // READ IMAGE
  always_comb begin
    image = '0;
    sub   = '0;
    case (i_index)
      IdxEstK: begin
        image[19:0] = {
          est_sh_r.k_act, est_sh_r.k_util, est_sh_r.k_p1ms, est_sh_r.k_p100, est_sh_r.k_p10
        };
      end
      IdxPredCfg:  image[ACT_W-1:0] = est_sh_r.act_init;
      IdxUtilHyst: image[15:0] = quant_sh_r.util_hyst;
      IdxTempHyst: image[11:0] = quant_sh_r.temp_hyst;
      IdxHeadHyst: image[19:0] = quant_sh_r.head_hyst;
      IdxEstEwma0: image = {est_sh_r.m_p100, est_sh_r.m_p10};
      IdxEstEwma1: image = {est_sh_r.m_util, est_sh_r.m_p1ms};
      default: begin
        if (in_block(i_index, IdxPst, N_PST_WORDS)) begin
          sub = 5'(i_index - IdxPst);
          if (sub[0]) begin
            image = {table_sh_r[sub[4:1]].vleak, table_sh_r[sub[4:1]].v2};
          end else begin
            image[7:0]   = table_sh_r[sub[4:1]].vid;
            image[25:16] = table_sh_r[sub[4:1]].ratio;
          end
        end else if (in_block(i_index, IdxEstW, N_EST_W_WORDS)) begin
          sub   = 5'(i_index - IdxEstW);
          image = {est_sh_r.weight[{sub[3:0], 1'b1}], est_sh_r.weight[{sub[3:0], 1'b0}]};
        end else if (in_block(i_index, IdxLeak, N_LEAK_SEG)) begin
          sub   = 5'(i_index - IdxLeak);
          image = {est_sh_r.leak_slope[sub[3:0]], est_sh_r.leak_base[sub[3:0]]};
        end else if (in_block(i_index, IdxTrimRsq + idx_t'(PSTATE_ACTIVE_MIN), N_TRIM_STATES)) begin
          sub                   = 5'(i_index - IdxTrimRsq);
          image[TRIM_RSQ_W-1:0] = fac_sh_r.rsq[sub[3:0]];
        end else if (in_block(i_index, IdxTrimLr + idx_t'(PSTATE_ACTIVE_MIN), N_TRIM_STATES)) begin
          sub                 = 5'(i_index - IdxTrimLr);
          image[FACTOR_W-1:0] = fac_sh_r.lr[sub[3:0]];
        end else begin
          // Edge blocks are not a power of two long, so they are decoded entry by entry
          for (int unsigned j = 0; j < N_UTIL_EDGE; j++) begin
            if (i_index == IdxUtilEdge + idx_t'(j)) image[UTIL_W-1:0] = quant_sh_r.util_edge[j];
          end
          for (int unsigned j = 0; j < N_TEMP_EDGE; j++) begin
            if (i_index == IdxTempEdge + idx_t'(j)) image[TEMP_W-1:0] = quant_sh_r.temp_edge[j];
          end
          for (int unsigned j = 0; j < N_HEAD_EDGE; j++) begin
            if (i_index == IdxHeadEdge + idx_t'(j)) image[HEAD_W-1:0] = quant_sh_r.head_edge[j];
          end
        end
      end
    endcase
  end

  assign o_rdata = image;

  // SHADOW WRITE
  assign wword   = (image & ~i_wmask) | (i_wdata & i_wmask);

  always_comb begin
    est_sh_nxt   = est_sh_r;
    quant_sh_nxt = quant_sh_r;
    table_sh_nxt = table_sh_r;
    fac_sh_nxt   = fac_sh_r;
    if (i_we) begin
      case (i_index)
        IdxEstK: begin
          est_sh_nxt.k_p10  = wword[3:0];
          est_sh_nxt.k_p100 = wword[7:4];
          est_sh_nxt.k_p1ms = wword[11:8];
          est_sh_nxt.k_util = wword[15:12];
          est_sh_nxt.k_act  = wword[19:16];
        end
        IdxPredCfg:  est_sh_nxt.act_init = wword[ACT_W-1:0];
        IdxUtilHyst: quant_sh_nxt.util_hyst = wword[15:0];
        IdxTempHyst: quant_sh_nxt.temp_hyst = wword[11:0];
        IdxHeadHyst: quant_sh_nxt.head_hyst = wword[19:0];
        IdxEstEwma0: begin
          est_sh_nxt.m_p10  = wword[15:0];
          est_sh_nxt.m_p100 = wword[31:16];
        end
        IdxEstEwma1: begin
          est_sh_nxt.m_p1ms = wword[15:0];
          est_sh_nxt.m_util = wword[31:16];
        end
        default: begin
          if (in_block(i_index, IdxPst, N_PST_WORDS)) begin
            if (sub[0]) begin
              table_sh_nxt[sub[4:1]].v2    = wword[15:0];
              table_sh_nxt[sub[4:1]].vleak = wword[31:16];
            end else begin
              table_sh_nxt[sub[4:1]].vid   = wword[7:0];
              table_sh_nxt[sub[4:1]].ratio = wword[25:16];
            end
          end else if (in_block(i_index, IdxEstW, N_EST_W_WORDS)) begin
            est_sh_nxt.weight[{sub[3:0], 1'b0}] = wword[15:0];
            est_sh_nxt.weight[{sub[3:0], 1'b1}] = wword[31:16];
          end else if (in_block(i_index, IdxLeak, N_LEAK_SEG)) begin
            est_sh_nxt.leak_base[sub[3:0]]  = wword[15:0];
            est_sh_nxt.leak_slope[sub[3:0]] = wword[31:16];
          end else if (in_block(
                  i_index, IdxTrimRsq + idx_t'(PSTATE_ACTIVE_MIN), N_TRIM_STATES
              )) begin
            fac_sh_nxt.rsq[sub[3:0]] = wword[TRIM_RSQ_W-1:0];
          end else if (in_block(
                  i_index, IdxTrimLr + idx_t'(PSTATE_ACTIVE_MIN), N_TRIM_STATES
              )) begin
            fac_sh_nxt.lr[sub[3:0]] = wword[FACTOR_W-1:0];
          end else begin
            for (int unsigned j = 0; j < N_UTIL_EDGE; j++) begin
              if (i_index == IdxUtilEdge + idx_t'(j)) quant_sh_nxt.util_edge[j] = wword[UTIL_W-1:0];
            end
            for (int unsigned j = 0; j < N_TEMP_EDGE; j++) begin
              if (i_index == IdxTempEdge + idx_t'(j)) quant_sh_nxt.temp_edge[j] = wword[TEMP_W-1:0];
            end
            for (int unsigned j = 0; j < N_HEAD_EDGE; j++) begin
              if (i_index == IdxHeadEdge + idx_t'(j)) quant_sh_nxt.head_edge[j] = wword[HEAD_W-1:0];
            end
          end
        end
      endcase
    end
  end

  // TABLE ORDER CHECK
  always_comb begin
    o_order_ok = 1'b1;
    for (int unsigned n = 1; n < N_PSTATE; n++) begin
      if (table_sh_r[n].vid < table_sh_r[n-1].vid) o_order_ok = 1'b0;
      if (table_sh_r[n].ratio < table_sh_r[n-1].ratio) o_order_ok = 1'b0;
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_sh_r    <= EST_RESET;
      quant_sh_r  <= QUANT_RESET;
      table_sh_r  <= TABLE_RESET;
      fac_sh_r    <= FAC_RESET;
      est_act_r   <= EST_RESET;
      quant_act_r <= QUANT_RESET;
      table_act_r <= TABLE_RESET;
      fac_act_r   <= FAC_RESET;
    end else begin
      est_sh_r   <= est_sh_nxt;
      quant_sh_r <= quant_sh_nxt;
      table_sh_r <= table_sh_nxt;
      fac_sh_r   <= fac_sh_nxt;
      if (i_commit) begin
        est_act_r   <= est_sh_r;
        quant_act_r <= quant_sh_r;
        table_act_r <= table_sh_r;
        fac_act_r   <= fac_sh_r;
      end
    end
  end

  // OUTPUTS
  assign o_est_cfg      = est_act_r;
  assign o_quant_cfg    = quant_act_r;
  assign o_trim_fac     = fac_act_r;
  assign o_pstate_table = table_act_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_mapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> o_hit);

  a_active_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |=> $stable(
      table_act_r
  ) && $stable(
      est_act_r
  ) && $stable(
      quant_act_r
  ) && $stable(
      fac_act_r
  ));

  a_trim_words_unmapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fac_sh_r.rsq[PSTATE_ACTIVE_MIN-1:0] == '0 && fac_sh_r.lr[PSTATE_ACTIVE_MIN-1:0] == '0);
`endif

endmodule
