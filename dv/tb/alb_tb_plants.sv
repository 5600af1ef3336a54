// Behavioural regulator, FLL and thermal sensor for the top-level testbench.
`timescale 1ns / 1ps

// REGULATOR
module alb_tb_regulator #(
    parameter int unsigned SETTLE_MAX = 12
) (
    input logic i_clk,
    input logic i_req,
    input logic [7:0] i_vid,
    input logic [3:0] i_tag,
    input int i_slew,  // cycles per VID step
    input int i_slew_max,  // above i_slew: each step takes a random count from i_slew to this
    input int i_settle,  // cycles from reaching the target to the acknowledge, 0 = random
    input logic i_hold_ack,  // keep a settled request unanswered
    input logic i_release,  // answer a held request now
    input int i_late_ack,  // cycles after a superseding request to echo the old tag, 0 = never
    output logic o_ack,
    output logic [3:0] o_ack_tag,
    output logic [7:0] o_rail,  // actual rail VID
    output logic o_held  // settled and waiting for i_release
);
  logic [7:0] target;
  logic [3:0] tag;
  logic [3:0] old_tag;
  int         slew_count;
  int         step_cycles;
  int         settle_count;
  int         late_count;
  logic       pending;

  initial begin
    o_rail = 8'd80;
    target = 8'd80;
    tag = '0;
    old_tag = '0;
    pending = 1'b0;
    slew_count = 0;
    step_cycles = 1;
    settle_count = 0;
    late_count = 0;
    o_ack = 1'b0;
    o_ack_tag = '0;
    o_held = 1'b0;
  end

  // The rail keeps its value across a reset of the block, as a real regulator does.
  always @(posedge i_clk) begin
    o_ack  <= 1'b0;
    o_held <= 1'b0;
    if (late_count > 0) late_count <= late_count - 1;
    if (i_req) begin
      if (pending && i_late_ack > 0) begin
        old_tag    <= tag;
        late_count <= i_late_ack;
      end
      target <= i_vid;
      tag <= i_tag;
      pending <= 1'b1;
      if (i_slew_max > i_slew) step_cycles <= int'($urandom_range(i_slew_max, i_slew));
      if (i_settle > 0) settle_count <= i_settle;
      else settle_count <= 2 + int'($urandom_range(SETTLE_MAX - 2));
    end else if (late_count == 1) begin
      o_ack     <= 1'b1;
      o_ack_tag <= old_tag;
    end else if (pending) begin
      if (o_rail != target) begin
        if (slew_count + 1 >= (i_slew_max > i_slew ? step_cycles : i_slew)) begin
          slew_count <= 0;
          if (i_slew_max > i_slew) step_cycles <= int'($urandom_range(i_slew_max, i_slew));
          o_rail <= (o_rail < target) ? o_rail + 8'd1 : o_rail - 8'd1;
        end else begin
          slew_count <= slew_count + 1;
        end
      end else if (settle_count > 0) begin
        settle_count <= settle_count - 1;
      end else if (i_hold_ack && !i_release) begin
        o_held <= 1'b1;
      end else begin
        o_ack <= 1'b1;
        o_ack_tag <= tag;
        pending <= 1'b0;
      end
    end
  end
endmodule

// FLL
module alb_tb_fll (
    input  logic       i_clk,
    input  logic       i_req,
    input  logic [9:0] i_ratio,
    input  logic [3:0] i_tag,
    input  logic       i_mute,      // never lock
    input  int         i_latency,   // ramp and lock time, 0 = ratio at once and a random lock
    output logic       o_lock,
    output logic [3:0] o_lock_tag,
    output logic [9:0] o_ratio      // ratio the cluster clock runs at
);
  int         lock_count;
  logic       pending;
  logic [3:0] tag;
  logic       taken;  // a request waits to be taken in the next cycle
  logic [9:0] taken_ratio;
  logic [3:0] taken_tag;
  int         ramp_start;
  int         ramp_target;
  int         ramp_count;

  initial begin
    o_ratio = 10'd50;
    pending = 1'b0;
    lock_count = 0;
    tag = '0;
    o_lock = 1'b0;
    o_lock_tag = '0;
    taken = 1'b0;
    taken_ratio = '0;
    taken_tag = '0;
    ramp_start = 50;
    ramp_target = 50;
    ramp_count = 0;
  end

  // With a latency L, a request that shows in cycle r is taken in r+2, the output moves linearly
  // to the new ratio until r+2+L and the lock shows in r+2+L. A newer request that is taken drops
  // the ramp and the lock of the older one. The plant keeps its state across a reset of the block.
  // With no latency a new ratio takes effect at once, and lock follows after a random time.
  always @(posedge i_clk) begin
    o_lock <= 1'b0;
    if (i_latency > 0) begin
      if (taken) begin
        tag <= taken_tag;
        pending <= 1'b1;
        ramp_start <= int'(o_ratio);
        ramp_target <= int'(taken_ratio);
        ramp_count <= 0;
      end else if (pending && !i_mute) begin
        o_ratio <= 10'(ramp_start + (ramp_target - ramp_start) * (ramp_count + 1) / i_latency);
        ramp_count <= ramp_count + 1;
        if (ramp_count + 1 >= i_latency) begin
          o_lock <= 1'b1;
          o_lock_tag <= tag;
          pending <= 1'b0;
        end
      end
      taken <= i_req;
      taken_ratio <= i_ratio;
      taken_tag <= i_tag;
    end else if (i_req) begin
      o_ratio <= i_ratio;
      tag <= i_tag;
      pending <= 1'b1;
      lock_count <= 16 + int'($urandom_range(48));
    end else if (pending && !i_mute) begin
      if (lock_count > 0) begin
        lock_count <= lock_count - 1;
      end else begin
        o_lock <= 1'b1;
        o_lock_tag <= tag;
        pending <= 1'b0;
      end
    end
  end
endmodule

// THERMAL SENSOR
module alb_tb_thermal (
    input  logic        i_clk,
    input  logic        i_req,
    input  logic        i_silent,  // ignore requests
    input  logic        i_hold,    // take requests but do not answer
    input  logic [11:0] i_temp,
    output logic        o_ack,
    output logic [11:0] o_temp
);
  int   delay;
  logic pending;

  initial begin
    pending = 1'b0;
    delay   = 0;
    o_ack   = 1'b0;
    o_temp  = '0;
  end

  always @(posedge i_clk) begin
    o_ack <= 1'b0;
    if (i_req && !i_silent) begin
      pending <= 1'b1;
      delay   <= 4 + int'($urandom_range(60));
    end else if (pending && !i_hold) begin
      if (delay > 0) begin
        delay <= delay - 1;
      end else begin
        o_ack   <= 1'b1;
        o_temp  <= i_temp;
        pending <= 1'b0;
      end
    end
  end
endmodule
