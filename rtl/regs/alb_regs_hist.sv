// Residency histograms: 48-bit saturating cycle counters per P-state, droop and throttle level.
module alb_regs_hist
  import alb_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  pstate_t                       i_settled,
    input  droop_level_t                  i_droop_level,
    input  logic         [THROTTLE_W-1:0] i_issue_throttle,
    input  logic                          i_freeze,
    input  logic                          i_clear,
    input  logic         [           4:0] i_rd_bin,
    input  logic                          i_rd_hi,
    output logic         [APB_DATA_W-1:0] o_rd_data,
    output logic                          o_sts_ovf
);

  localparam int unsigned LO_W = 32;
  localparam int unsigned HI_W = HIST_W - LO_W;
  localparam int unsigned BIN_DROOP = N_PSTATE;
  localparam int unsigned BIN_THROTTLE = N_PSTATE + 4;
  localparam int unsigned BIN_W = $clog2(N_HIST_BIN);

  logic [N_HIST_BIN-1:0]           bin_hit;
  logic [N_HIST_BIN-1:0]           bin_inc;
  logic [N_HIST_BIN-1:0][LO_W-1:0] lo_r;
  logic [N_HIST_BIN-1:0][HI_W-1:0] hi_r;
  logic [N_HIST_BIN-1:0]           lo_ones_r;  // lo_r is all ones
  logic [N_HIST_BIN-1:0]           ovf_r;
  logic [N_HIST_BIN-1:0]           ovf_rise;

  // BIN SELECT
  always_comb begin
    bin_hit = '0;
    bin_hit[BIN_W'(i_settled)] = 1'b1;
    bin_hit[BIN_W'(BIN_DROOP)+BIN_W'(i_droop_level)] = 1'b1;
    bin_hit[BIN_W'(BIN_THROTTLE)+BIN_W'(i_issue_throttle)] = 1'b1;
  end

  assign bin_inc = i_freeze ? '0 : bin_hit;

  // COUNTERS
  // The carry into the high half is taken from a registered all-ones flag of the low half
  // instead of the low adder's carry out. Both halves then step on the same edge, so only one
  // 32-bit add sits in the stage and a read never sees a half-carried value.
  for (genvar b = 0; b < N_HIST_BIN; b++) begin : g_bin
    logic full;

    assign full        = lo_ones_r[b] && (hi_r[b] == '1);
    assign ovf_rise[b] = bin_inc[b] && full && !ovf_r[b];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lo_r[b]      <= '0;
        hi_r[b]      <= '0;
        lo_ones_r[b] <= 1'b0;
        ovf_r[b]     <= 1'b0;
      end else if (i_clear) begin
        lo_r[b]      <= '0;
        hi_r[b]      <= '0;
        lo_ones_r[b] <= 1'b0;
        ovf_r[b]     <= 1'b0;
      end else if (bin_inc[b]) begin
        if (full) begin
          ovf_r[b] <= 1'b1;
        end else begin
          lo_r[b]      <= lo_r[b] + 1'b1;
          lo_ones_r[b] <= (lo_r[b] == {{(LO_W - 1) {1'b1}}, 1'b0});
          if (lo_ones_r[b]) hi_r[b] <= hi_r[b] + 1'b1;
        end
      end
    end
  end

  assign o_sts_ovf = |ovf_rise;

  // READ PORT
  always_comb begin
    o_rd_data = '0;
    if (i_rd_bin < BIN_W'(N_HIST_BIN)) begin
      if (i_rd_hi) begin
        o_rd_data[HI_W-1:0]     = hi_r[i_rd_bin];
        o_rd_data[APB_DATA_W-1] = ovf_r[i_rd_bin];
      end else begin
        o_rd_data = lo_r[i_rd_bin];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar b = 0; b < N_HIST_BIN; b++) begin : g_chk
    a_ones_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lo_ones_r[b] == (lo_r[b] == '1));

    a_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ovf_r[b] && !i_clear |=> ovf_r[b]);

    a_clear :
    assert property (@(posedge i_clk) i_rst_n && i_clear |=> lo_r[b] == '0 && hi_r[b] == '0);
  end

  a_one_bin_per_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(bin_hit) == 3);
`endif

endmodule
