// Activity per busy cycle of a group, GA x 400 / GB by restoring division.
module alb_est_busy_div
  import alb_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic [ GROUP_ACT_W-1:0] i_act,    // GA, held until o_done
    input  logic [GROUP_BUSY_W-1:0] i_busy,   // GB, held until o_done
    output logic                    o_run,
    output logic                    o_done,
    output logic [       ACT_W-1:0] o_act     // ab_G, saturated, held until the next start
);

  // WIDTHS
  localparam int unsigned SCALE_SHIFT = 4;  // 400 = 25 x 2^4
  localparam int unsigned SCALE_W = GROUP_ACT_W + 5;  // 25 GA below 2^33
  localparam int unsigned NUM_W = SCALE_W + SCALE_SHIFT;  // GA x 400 below 2^37
  localparam int unsigned REM_W = GROUP_BUSY_W + 1;
  localparam int unsigned ITER_W = $clog2(NUM_W);
  localparam logic [ACT_W-1:0] ACT_MAX = '1;

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_SCALE,
    DIV_RUN
  } div_state_e;

  div_state_e state_r;
  logic [ITER_W-1:0] count_r;
  logic [NUM_W-1:0] num_r;  // dividend, shifted out as the quotient shifts in
  logic [GROUP_BUSY_W-1:0] rem_r;
  logic done_r;
  logic [REM_W-1:0] shifted;
  logic [GROUP_BUSY_W-1:0] trial;  // kept only when it fits, so the top bit is not needed
  logic fits;

  // DIVIDE STEP
  assign shifted = {rem_r, num_r[NUM_W-1]};
  assign trial   = shifted[GROUP_BUSY_W-1:0] - i_busy;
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
  // 25 GA is formed as 16 GA + 8 GA, then plus GA, so each cycle holds one add. The four low
  // dividend bits are zero. The quotient is reset so that it is known before the first run.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      num_r <= '0;
    end else begin
      case (state_r)
        DIV_IDLE: begin
          if (i_start) begin
            num_r <= {SCALE_W'({i_act, 4'b0}) + SCALE_W'({i_act, 3'b0}), SCALE_SHIFT'(0)};
          end
        end
        DIV_SCALE: num_r[NUM_W-1:SCALE_SHIFT] <= num_r[NUM_W-1:SCALE_SHIFT] + SCALE_W'(i_act);
        DIV_RUN:   num_r <= {num_r[NUM_W-2:0], fits};
        default:   ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == DIV_SCALE) rem_r <= '0;
    else if (state_r == DIV_RUN) rem_r <= fits ? trial : shifted[GROUP_BUSY_W-1:0];
  end

  assign o_run  = state_r != DIV_IDLE;
  assign o_done = done_r;
  assign o_act  = (|num_r[NUM_W-1:ACT_W]) ? '1 : num_r[ACT_W-1:0];

`ifndef SYNTHESIS
  // ASSERTIONS
  if (25 * 2 ** SCALE_SHIFT != WINDOW_CYCLES || NUM_W > 63 ||
      25.0 * 2.0 ** GROUP_ACT_W > 2.0 ** SCALE_W) begin : g_width_check
    $fatal(1, "busy divider dividend does not fit");
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == DIV_IDLE)
  else $error("busy divider started while it runs");

  a_done_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##(NUM_W+2) o_done)
  else $error("busy divider did not finish %0d cycles after its start", NUM_W + 2);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !o_run && $past(o_run))
  else $error("busy divider done other than at the end of a run");

  a_inputs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_run |-> $stable(
      i_busy
  ) && $stable(
      i_act
  ))
  else $error("group sums changed while the divider runs");

  // Reference quotient for the check below only
  logic [63:0] expected;

  assign expected = (i_busy == '0) ? '1 : (64'(i_act) * 64'(WINDOW_CYCLES)) / 64'(i_busy);

  a_quotient :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |->
      o_act == ((expected > 64'(ACT_MAX)) ? ACT_MAX : ACT_W'(expected)))
  else $error("busy divider quotient %0d for GA %0d and GB %0d", o_act, i_act, i_busy);

  a_quotient_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_run && !$past(
      o_run
  ) && $past(
      i_rst_n
  ) |-> $stable(
      o_act
  ))
  else $error("busy divider quotient changed outside a run");
`endif

endmodule
