// Regulator plant: slews one VID step per set number of cycles and echoes the tag on arrival.
module dvfs_reg_model
  import alb_pkg::*;
  import dvfs_tb_pkg::*;
(
    input  logic i_clk,
    input  logic i_preset,
    input  vid_t i_preset_vid,
    input  int   i_cycles_per_step,
    input  int   i_ack_delay,
    input  int   i_mode,
    input  logic i_req,
    input  vid_t i_vid,
    input  tag_t i_tag,
    output logic o_ack,
    output tag_t o_ack_tag,
    output vid_t o_rail
);

  vid_t rail_r;
  vid_t target_r;
  tag_t tag_r;
  logic pending_r;
  int   step_cnt_r;
  int   delay_cnt_r;
  logic stale_pending_r;
  tag_t stale_tag_r;
  int   stale_cnt_r;

  // The model has no reset, so a rail in mid-slew keeps moving through the sequencer's reset.
  always @(posedge i_clk) begin
    o_ack <= 1'b0;
    if (i_preset) begin
      rail_r          <= i_preset_vid;
      target_r        <= i_preset_vid;
      tag_r           <= '0;
      pending_r       <= 1'b0;
      step_cnt_r      <= 0;
      delay_cnt_r     <= 0;
      stale_pending_r <= 1'b0;
      stale_cnt_r     <= 0;
      o_ack_tag       <= '0;
    end else begin
      // Slew
      if (rail_r != target_r) begin
        if (step_cnt_r + 1 >= i_cycles_per_step) begin
          rail_r     <= (target_r > rail_r) ? rail_r + 1'b1 : rail_r - 1'b1;
          step_cnt_r <= 0;
        end else begin
          step_cnt_r <= step_cnt_r + 1;
        end
      end else begin
        step_cnt_r <= 0;
      end

      // Acknowledge on arrival
      if (i_req) begin
        if (pending_r && i_mode == REG_STALE) begin
          stale_pending_r <= 1'b1;
          stale_tag_r     <= tag_r;
          stale_cnt_r     <= 3 + 5 * int'(tag_r);
        end
        target_r    <= i_vid;
        tag_r       <= i_tag;
        pending_r   <= 1'b1;
        delay_cnt_r <= 0;
      end else if (pending_r && rail_r == target_r) begin
        if (delay_cnt_r >= i_ack_delay) begin
          pending_r <= 1'b0;
          if (i_mode != REG_NOACK) begin
            o_ack     <= 1'b1;
            o_ack_tag <= (i_mode == REG_OLDTAG) ? tag_r - 1'b1 : tag_r;
          end
        end else begin
          delay_cnt_r <= delay_cnt_r + 1;
        end
      end

      // Late acknowledge of a superseded request
      if (stale_pending_r) begin
        if (stale_cnt_r > 0) begin
          stale_cnt_r <= stale_cnt_r - 1;
        end else if (!(pending_r && rail_r == target_r && delay_cnt_r >= i_ack_delay)) begin
          stale_pending_r <= 1'b0;
          o_ack           <= 1'b1;
          o_ack_tag       <= stale_tag_r;
        end
      end
    end
  end

  assign o_rail = rail_r;

endmodule
