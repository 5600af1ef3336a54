// Saturating hint counters with sticky overflow, freeze applied by the caller and clear.
module alb_hint_cnt
  import alb_pkg::*;
#(
    parameter int unsigned N = N_HINT_CNT,
    parameter int unsigned WIDTH = HINT_CNT_W
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic [N-1:0]            i_inc,
    input  logic                    i_clear,
    output logic [N-1:0][WIDTH-1:0] o_value,
    output logic [N-1:0]            o_ovf,
    output logic                    o_ovf_up
);

  localparam int unsigned LO_W = (WIDTH > 32) ? 32 : (WIDTH + 1) / 2;
  localparam int unsigned HI_W = WIDTH - LO_W;

  logic [N-1:0][LO_W-1:0] lo_r;
  logic [N-1:0][HI_W-1:0] hi_r;
  logic [N-1:0]           lo_ones_r;  // lo_r is all ones
  logic [N-1:0]           ovf_r;
  logic [N-1:0]           ovf_up;

  // COUNTERS
  // As in the residency histograms, the high half steps on a registered all-ones flag of the
  // low half, so no stage holds more than the 32-bit increment and the late increment request
  // only selects between held and stepped values.
  for (genvar c = 0; c < N; c++) begin : g_cnt
    logic full;

    assign full      = lo_ones_r[c] && (hi_r[c] == '1);
    assign ovf_up[c] = i_inc[c] && full && !ovf_r[c] && !i_clear;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        lo_r[c]      <= '0;
        hi_r[c]      <= '0;
        lo_ones_r[c] <= 1'b0;
        ovf_r[c]     <= 1'b0;
      end else if (i_inc[c]) begin
        if (full) begin
          ovf_r[c] <= 1'b1;
        end else begin
          lo_r[c]      <= lo_r[c] + 1'b1;
          lo_ones_r[c] <= lo_r[c] == {{(LO_W - 1) {1'b1}}, 1'b0};
          if (lo_ones_r[c]) hi_r[c] <= hi_r[c] + 1'b1;
        end
      end
    end

    assign o_value[c] = {hi_r[c], lo_r[c]};
  end

  assign o_ovf    = ovf_r;
  assign o_ovf_up = |ovf_up;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar c = 0; c < N; c++) begin : g_chk
    a_ones_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lo_ones_r[c] == (lo_r[c] == '1))
    else $error("hint counter: all-ones flag out of step");

    a_no_decrease :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> o_value[c] >= $past(
        o_value[c]
    ))
    else $error("hint counter: decreased without a clear");

    a_overflow_sticky :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ovf[c] && !i_clear |=> o_ovf[c])
    else $error("hint counter: overflow bit dropped without a clear");

    a_overflow_saturated :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ovf[c] |-> o_value[c] == '1)
    else $error("hint counter: overflow bit set below saturation");

    a_clear :
    assert property (@(posedge i_clk) i_rst_n && i_clear |=> o_value[c] == '0 && !o_ovf[c])
    else $error("hint counter: clear left a count");
  end
`endif

endmodule
