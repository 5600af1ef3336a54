// 100 us boxcar of the 1 us power: ten 10 us block sums and their running sum.
module alb_est_box
  import alb_pkg::*;
#(
    parameter int unsigned BLK_W = 24  // block sum, ten windows of 2^20-1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_result,  // P1us of the next window is visible from this cycle
    input  power_t             i_p1us,
    output power_t             o_p100b,
    output logic   [BLK_W-1:0] o_block,   // sum of the latest block, from the cycle after its end
    output logic               o_load     // P100B loads at the end of this cycle
);

  // WIDTHS AND CONSTANTS
  localparam int unsigned N_BLOCK = 10;  // blocks in the boxcar, windows in a block
  localparam int unsigned PHASE_W = $clog2(N_BLOCK);
  localparam int unsigned BLOCK_LAST = N_BLOCK - 2;  // a block ends with window k, k mod 10 = 8
  localparam int unsigned BX_W = 27;  // ten block sums
  localparam int unsigned DIFF_W = BLK_W + 1;  // newest minus oldest block sum, signed
  localparam int unsigned SCALE = 5243;  // 5243 / 2^19 is 1/100 to within 0.003%
  localparam int unsigned SCALE_W = 13;
  localparam int unsigned SCALE_SHIFT = 19;
  localparam int unsigned LO_W = 16;  // BX is multiplied in two parts of at most 16 bits
  localparam int unsigned HI_W = BX_W - LO_W;
  localparam int unsigned PLO_W = LO_W + SCALE_W;
  localparam int unsigned PLO_HI_W = PLO_W - LO_W;  // bits 16 and up of the low part
  localparam int unsigned PHI_W = HI_W + SCALE_W;
  localparam int unsigned PSUM_W = PHI_W + 1;  // product bits 16 and up
  localparam int unsigned Q_W = PSUM_W - (SCALE_SHIFT - LO_W);  // BX x 5243 / 2^19
  localparam int unsigned LATENCY = 8;  // P1us visible to P100B visible

  // Pipeline stage k is written at the end of cycle R+k-1 of a block end R, so P100B shows
  // from R+LATENCY. No stage holds more than one add or one multiply.
  localparam int unsigned ST_BLOCK = 0;  // block sum
  localparam int unsigned ST_DIFF = 1;  // newest minus oldest, block registers shift
  localparam int unsigned ST_BX = 2;  // running sum
  localparam int unsigned ST_PLO = 3;  // BX[15:0] x 5243
  localparam int unsigned ST_PHI = 4;  // BX[26:16] x 5243
  localparam int unsigned ST_PSUM = 5;  // sum of the two parts, scaled
  localparam int unsigned ST_OUT = LATENCY - 1;  // saturated result

  localparam logic [SCALE_W-1:0] SCALE_C = SCALE_W'(SCALE);

  // BLOCKS
  logic        [         PHASE_W-1:0]            phase_r;  // window number mod 10, from reset
  logic        [           BLK_W-1:0]            acc_r;  // sum of the open block's windows so far
  logic        [           BLK_W-1:0]            blk_new_r;
  logic        [         N_BLOCK-1:0][BLK_W-1:0] blk_r;  // block sums, newest first
  logic                                          block_end;
  logic        [             BLK_W:0]            blk_sum;

  // RUNNING SUM AND SCALE
  logic        [LATENCY-1:ST_BLOCK+1]            stage_r;  // stage k in cycle R+k
  logic        [         LATENCY-1:0]            stage;
  logic signed [          DIFF_W-1:0]            diff_r;
  logic        [            BX_W-1:0]            bx_r;
  logic signed [              BX_W:0]            bx_sum;
  logic        [        PLO_HI_W-1:0]            plo_r;
  logic        [           PHI_W-1:0]            phi_r;
  logic        [             Q_W-1:0]            q_r;
  power_t                                        out_r;

  // BLOCK PHASE AND ACCUMULATOR
  // The phase counts estimator results from reset and ignores a resync, so the first block
  // holds windows 0 to 8 and every later one ten windows.
  assign block_end = i_result && (phase_r == PHASE_W'(BLOCK_LAST));
  assign blk_sum   = (BLK_W + 1)'(acc_r) + (BLK_W + 1)'(i_p1us);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      acc_r   <= '0;
    end else if (i_result) begin
      phase_r <= (phase_r == PHASE_W'(N_BLOCK - 1)) ? '0 : phase_r + 1'b1;
      acc_r   <= block_end ? '0 : blk_sum[BLK_W-1:0];
    end
  end

  // STAGE STROBES
  assign stage = {stage_r, block_end};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= stage[LATENCY-2:0];
    end
  end

  // BLOCK SUMS AND RUNNING SUM
  // BX is kept as a running sum: the newest block sum enters and the one ten blocks older
  // leaves. The block registers start at 0, so a block that has not ended counts 0.
  assign bx_sum = $signed({1'b0, bx_r}) + (BX_W + 1)'(diff_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_new_r <= '0;
      blk_r     <= '0;
      bx_r      <= '0;
    end else begin
      if (stage[ST_BLOCK]) blk_new_r <= blk_sum[BLK_W-1:0];
      if (stage[ST_DIFF]) begin
        blk_r[0] <= blk_new_r;
        for (int unsigned b = 1; b < N_BLOCK; b++) blk_r[b] <= blk_r[b-1];
      end
      if (stage[ST_BX]) bx_r <= bx_sum[BX_W-1:0];
    end
  end

  // Pipeline registers carry no reset: each is written in its own stage before a later stage
  // of the same block end reads it.
  always_ff @(posedge i_clk) begin
    if (stage[ST_DIFF]) diff_r <= $signed({1'b0, blk_new_r}) - $signed({1'b0, blk_r[N_BLOCK-1]});
    if (stage[ST_PLO]) begin
      plo_r <= PLO_HI_W'((PLO_W'(bx_r[LO_W-1:0]) * PLO_W'(SCALE_C)) >> LO_W);
    end
    if (stage[ST_PHI]) phi_r <= PHI_W'(bx_r[BX_W-1:LO_W]) * PHI_W'(SCALE_C);
    if (stage[ST_PSUM]) q_r <= Q_W'((PSUM_W'(phi_r) + PSUM_W'(plo_r)) >> (SCALE_SHIFT - LO_W));
  end

  // SATURATION
  // BX x 5243 is (phi x 2^16 + plo), and the low 16 bits of plo cannot carry into bit 19 of
  // the sum, so floor(BX x 5243 / 2^19) = floor((phi + floor(plo / 2^16)) / 2^3).

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r <= '0;
    end else if (stage[ST_OUT]) begin
      out_r <= (|q_r[Q_W-1:POWER_W]) ? '1 : q_r[POWER_W-1:0];
    end
  end

  assign o_p100b = out_r;
  assign o_block = blk_new_r;
  assign o_load  = stage[ST_OUT];

  // ASSERTIONS
`ifndef SYNTHESIS
  if (N_BLOCK * (2 ** POWER_W - 1) >= 2 ** BLK_W
      || N_BLOCK * N_BLOCK * (2 ** POWER_W - 1) >= 2 ** BX_W
      || ST_PSUM >= ST_OUT || LO_W > 16 || HI_W > 16) begin : g_width_check
    $fatal(1, "boxcar widths or pipeline do not fit");
  end

  logic   [LATENCY:1] end_q;  // block ends of the last LATENCY cycles
  power_t             out_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_q <= '0;
      out_q <= '0;
    end else begin
      end_q <= {end_q[LATENCY-1:1], block_end};
      out_q <= o_p100b;
    end
  end

  a_block_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_result |-> !blk_sum[BLK_W])
  else $error("boxcar block sum overflows its width");

  a_bx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage[ST_BX] |-> !bx_sum[BX_W])
  else $error("boxcar running sum overflows its width or falls below 0");

  // The running sum stays the sum of the ten block registers.
  a_bx_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage[ST_BX+1] |-> 32'(bx_r) == 32'(blk_r[0]) + 32'(blk_r[1]) + 32'(blk_r[2])
      + 32'(blk_r[3]) + 32'(blk_r[4]) + 32'(blk_r[5]) + 32'(blk_r[6]) + 32'(blk_r[7])
      + 32'(blk_r[8]) + 32'(blk_r[9]))
  else $error("boxcar running sum differs from the sum of its blocks");

  a_result_at_72 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_p100b != out_q |-> end_q[LATENCY])
  else $error("boxcar result changed other than %0d cycles after a block end", LATENCY);

  a_block_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_block
  ) |-> $past(
      block_end
  ) || $past(
      !i_rst_n
  ))
  else $error("block sum output changed other than after a block end");

  a_one_block_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_end |-> stage_r == '0)
  else $error("block end while the boxcar pipeline is busy");
`endif

endmodule
