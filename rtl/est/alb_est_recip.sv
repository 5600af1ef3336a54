// Reciprocals of the FLL ratios on a restoring divider, one state every 17 cycles.
module alb_est_recip
  import alb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_adopt,  // table copy of an adoption in this cycle
    input ratio_col_t i_ratio,
    output logic [N_PSTATE-1:0][RECIP_W-1:0] o_recip,
    output logic o_ready
);

  localparam int unsigned BIT_W = $clog2(RECIP_W + 1);
  localparam int unsigned REM_W = RATIO_W + 1;
  localparam int unsigned RATIO_MIN = 64;  // 2^22 / 64 does not fit 16 bits

  // Bits 22 to 16 of 2^22 leave a remainder of 64 below every divisor above 64, so only the
  // sixteen quotient bits below them are run.
  localparam logic [REM_W-1:0] REM_START = REM_W'(RATIO_MIN);

  logic                                run_r;
  pstate_t                             state_r;
  logic    [   BIT_W-1:0]              bit_r;  // 0 loads, 1 to 16 take one quotient bit each
  ratio_t                              divisor_r;
  logic    [   REM_W-1:0]              rem_r;
  logic    [ RECIP_W-2:0]              quot_r;  // quotient bits so far, the newest below
  logic    [N_PSTATE-1:0][RECIP_W-1:0] work_r;
  logic    [N_PSTATE-1:0][RECIP_W-1:0] recip_r;
  logic                                ready_r;

  logic    [   REM_W-1:0]              rem_shift;
  logic                                take;
  logic    [ RECIP_W-1:0]              quot_next;
  logic    [ RECIP_W-1:0]              result;
  logic                                last_bit;

  assign rem_shift = {rem_r[REM_W-2:0], 1'b0};
  assign take      = rem_shift >= REM_W'(divisor_r);
  assign quot_next = {quot_r[RECIP_W-2:0], take};
  assign result    = (divisor_r <= ratio_t'(RATIO_MIN)) ? '1 : quot_next;
  assign last_bit  = run_r && (bit_r == BIT_W'(RECIP_W));

  // SEQUENCE
  // A run starts in the first cycle out of reset and in the cycle after an adoption's copy,
  // which is the cycle that stamps TABLE_ADOPT.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r   <= 1'b1;
      state_r <= '0;
      bit_r   <= '0;
      ready_r <= 1'b0;
    end else if (i_adopt) begin
      run_r   <= 1'b1;
      state_r <= '0;
      bit_r   <= '0;
      ready_r <= 1'b0;
    end else if (run_r) begin
      if (last_bit) begin
        bit_r   <= '0;
        state_r <= state_r + 1'b1;
        if (state_r == pstate_t'(N_PSTATE - 1)) begin
          run_r   <= 1'b0;
          ready_r <= 1'b1;
        end
      end else begin
        bit_r <= bit_r + 1'b1;
      end
    end
  end

  // DATAPATH
  always_ff @(posedge i_clk) begin
    if (run_r && bit_r == '0) begin
      divisor_r <= i_ratio[state_r];
      rem_r     <= REM_START;
      quot_r    <= '0;
    end else if (run_r) begin
      rem_r  <= take ? rem_shift - REM_W'(divisor_r) : rem_shift;
      quot_r <= quot_next[RECIP_W-2:0];
    end
    if (last_bit) work_r[state_r] <= result;
  end

  // All sixteen reciprocals change together in the run's last cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recip_r <= '0;
    end else if (last_bit && state_r == pstate_t'(N_PSTATE - 1) && !i_adopt) begin
      for (int unsigned q = 0; q < N_PSTATE - 1; q++) recip_r[q] <= work_r[q];
      recip_r[N_PSTATE-1] <= result;
    end
  end

  assign o_recip = recip_r;
  assign o_ready = ready_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_remainder_below_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_r && bit_r != '0 && divisor_r > ratio_t'(RATIO_MIN) |-> rem_r < REM_W'(divisor_r))
  else $error("divider remainder not below its divisor");

  a_ready_only_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(ready_r) |-> $past(last_bit))
  else $error("reciprocals marked ready other than at the end of a run");
`endif

endmodule
