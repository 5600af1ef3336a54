// Activity per busy cycle of a held window, a_k x 400 / busy_k by restoring division.
module alb_est_busy_div
  import alb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  logic [      ACT_W-1:0] i_act,    // a_k, with i_start
    input  logic [PRED_BUSY_W-1:0] i_busy,   // busy_k, held until o_done
    output logic                   o_run,
    output logic                   o_done,
    output logic [      ACT_W-1:0] o_act     // ab_k, saturated, with o_done
);

  // WIDTHS
  localparam int unsigned NUM_W = ACT_W + PRED_BUSY_W;  // a_k x 400 below 2^33
  localparam int unsigned REM_W = PRED_BUSY_W + 1;
  localparam int unsigned ITER_W = $clog2(NUM_W);
  localparam logic [ACT_W-1:0] ACT_MAX = '1;

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_SCALE,
    DIV_RUN
  } div_state_e;

  div_state_e state_r;
  logic [ITER_W-1:0] count_r;
  logic [ACT_W-1:0] act_r;
  logic [NUM_W-1:0] num_r;  // dividend, shifted out as the quotient shifts in
  logic [PRED_BUSY_W-1:0] rem_r;
  logic done_r;
  logic [REM_W-1:0] shifted;
  logic [PRED_BUSY_W-1:0] trial;  // kept only when it fits, so the top bit is not needed
  logic fits;

  // DIVIDE STEP
  assign shifted = {rem_r, num_r[NUM_W-1]};
  assign trial   = shifted[PRED_BUSY_W-1:0] - i_busy;
  assign fits    = shifted >= REM_W'(i_busy);

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DIV_IDLE;
      count_r <= '0;
      done_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        DIV_IDLE: if (i_start) state_r <= DIV_SCALE;
        DIV_SCALE: begin
          state_r <= DIV_RUN;
          count_r <= '0;
        end
        DIV_RUN: begin
          count_r <= count_r + 1'b1;
          if (count_r == ITER_W'(NUM_W - 1)) begin
            state_r <= DIV_IDLE;
            done_r  <= 1'b1;
          end
        end
        default:  state_r <= DIV_IDLE;
      endcase
    end
  end

  // DATAPATH
  // 400 a_k is formed as 256 a + 128 a, then 16 a, so each cycle holds one add.
  always_ff @(posedge i_clk) begin
    case (state_r)
      DIV_IDLE: begin
        act_r <= i_act;
        num_r <= NUM_W'({i_act, 8'b0}) + NUM_W'({i_act, 7'b0});
      end
      DIV_SCALE: begin
        num_r <= num_r + NUM_W'({act_r, 4'b0});
        rem_r <= '0;
      end
      DIV_RUN: begin
        num_r <= {num_r[NUM_W-2:0], fits};
        rem_r <= fits ? trial : shifted[PRED_BUSY_W-1:0];
      end
      default: ;
    endcase
  end

  assign o_run  = state_r != DIV_IDLE;
  assign o_done = done_r;
  assign o_act  = (|num_r[NUM_W-1:ACT_W]) ? '1 : num_r[ACT_W-1:0];

`ifndef SYNTHESIS
  // ASSERTIONS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == DIV_IDLE)
  else $error("busy divider started while it runs");

  a_done_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##(NUM_W+2) o_done)
  else $error("busy divider did not finish %0d cycles after its start", NUM_W + 2);

  a_busy_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_run |-> $stable(i_busy))
  else $error("busy count changed while the divider runs");

  // Reference quotient for the check below only
  logic [63:0] expected;

  assign expected = (i_busy == '0) ? '1 : (64'(act_r) * 64'(WINDOW_CYCLES)) / 64'(i_busy);

  a_quotient :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |->
      o_act == ((expected > 64'(ACT_MAX)) ? ACT_MAX : ACT_W'(expected)))
  else $error("busy divider quotient %0d for a_k %0d and busy count %0d", o_act, act_r, i_busy);
`endif

endmodule
