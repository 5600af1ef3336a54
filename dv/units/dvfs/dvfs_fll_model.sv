// FLL plant: locks on the requested ratio a set number of cycles after each request.
module dvfs_fll_model
  import alb_pkg::*;
  import dvfs_tb_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_preset,
    input  ratio_t i_preset_ratio,
    input  int     i_lock_cycles,
    input  int     i_mode,
    input  int     i_take_delay,    // cycles from a request to its take, 0 to 4
    input  logic   i_req,
    input  ratio_t i_ratio,
    input  tag_t   i_tag,
    output logic   o_lock,
    output tag_t   o_lock_tag,
    output ratio_t o_freq
);

  ratio_t freq_r;
  ratio_t target_r;
  tag_t   tag_r;
  logic   pending_r;
  int     lock_cnt_r;
  logic   stale_r;

  // TAKE DELAY
  localparam int TAKE_DEPTH = 4;

  logic   [TAKE_DEPTH-1:0] take_req_q;
  ratio_t [TAKE_DEPTH-1:0] take_ratio_q;
  tag_t   [TAKE_DEPTH-1:0] take_tag_q;
  logic                    req;
  ratio_t                  ratio;
  tag_t                    tag;

  always @(posedge i_clk) begin
    take_req_q   <= i_preset ? '0 : {take_req_q[TAKE_DEPTH-2:0], i_req};
    take_ratio_q <= {take_ratio_q[TAKE_DEPTH-2:0], i_ratio};
    take_tag_q   <= {take_tag_q[TAKE_DEPTH-2:0], i_tag};
  end

  always_comb begin
    if (i_take_delay == 0) begin
      req   = i_req;
      ratio = i_ratio;
      tag   = i_tag;
    end else begin
      req   = take_req_q[i_take_delay-1];
      ratio = take_ratio_q[i_take_delay-1];
      tag   = take_tag_q[i_take_delay-1];
    end
  end

  // The output frequency moves only at lock and holds through the sequencer's reset.
  always @(posedge i_clk) begin
    o_lock  <= 1'b0;
    stale_r <= 1'b0;
    if (i_preset) begin
      freq_r     <= i_preset_ratio;
      target_r   <= i_preset_ratio;
      tag_r      <= '0;
      pending_r  <= 1'b0;
      lock_cnt_r <= 0;
      o_lock_tag <= '0;
    end else if (req) begin
      target_r   <= ratio;
      tag_r      <= tag;
      pending_r  <= 1'b1;
      lock_cnt_r <= 0;
      stale_r    <= (i_mode == FLL_STALE);
    end else if (stale_r) begin
      o_lock     <= 1'b1;
      o_lock_tag <= tag_r - 1'b1;
    end else if (pending_r) begin
      if (lock_cnt_r + 1 >= i_lock_cycles) begin
        pending_r <= 1'b0;
        if (i_mode != FLL_NOLOCK) begin
          freq_r     <= target_r;
          o_lock     <= 1'b1;
          o_lock_tag <= tag_r;
        end
      end else begin
        lock_cnt_r <= lock_cnt_r + 1;
      end
    end
  end

  assign o_freq = freq_r;

endmodule
