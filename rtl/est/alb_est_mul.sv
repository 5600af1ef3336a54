// Unsigned multiplier of the estimator in two registered stages.
module alb_est_mul #(
    parameter int unsigned MUL_W = 16
) (
    input  logic               i_clk,
    input  logic [  MUL_W-1:0] i_a,
    input  logic [  MUL_W-1:0] i_b,
    output logic [2*MUL_W-1:0] o_prod  // i_a x i_b of two cycles before
);

  // WIDTHS
  localparam int unsigned PART_W = MUL_W / 2;
  localparam int unsigned PROD_W = 2 * MUL_W;

  // STAGES
  logic [MUL_W+PART_W-1:0] part_lo_r;  // i_a x i_b[7:0]
  logic [MUL_W+PART_W-1:0] part_hi_r;  // i_a x i_b[15:8]
  logic [      PROD_W-1:0] prod_r;

  // A full 16x16 product does not fit one cycle at the slow corner, so the two 16x8 halves are
  // registered and summed in the next. No stage has a reset, which leaves the whole cycle to
  // the multiply and the add.
  always_ff @(posedge i_clk) begin
    part_lo_r <= (MUL_W + PART_W)'(i_a) * (MUL_W + PART_W)'(i_b[PART_W-1:0]);
    part_hi_r <= (MUL_W + PART_W)'(i_a) * (MUL_W + PART_W)'(i_b[MUL_W-1:PART_W]);
    prod_r    <= PROD_W'(part_lo_r) + (PROD_W'(part_hi_r) << PART_W);
  end

  assign o_prod = prod_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  if (MUL_W % 2 != 0) begin : g_width_check
    $fatal(1, "multiplier width %0d is not even", MUL_W);
  end

  logic [PROD_W-1:0] expected;  // whole product of this cycle's operands
  logic              known;

  assign expected = PROD_W'(i_a) * PROD_W'(i_b);
  assign known    = !$isunknown({i_a, i_b});

  a_product :
  assert property (@(posedge i_clk) known |-> ##2 o_prod == $past(expected, 2))
  else $error("multiplier product differs from the operands of two cycles before");
`endif

endmodule
