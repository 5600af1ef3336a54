// SHA-256 compression at one round per cycle with a rolling message schedule.
module alb_auth_sha
  import alb_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,       // zero every register
    input  logic                    i_load,        // working variables from the chaining source
    input  logic                    i_round,
    input  logic                    i_chain,       // add the working variables to the source
    input  logic                    i_iv,          // chaining source is the initial hash value
    input  logic                    i_shift,
    input  logic                    i_group_load,
    input  logic [PATCH_WORD_W-1:0] i_group,       // four message words, first in bits 127:96
    output logic [  AUTH_TAG_W-1:0] o_chain        // H0 in bits 255:224
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned CHAIN_WORDS = AUTH_TAG_W / WORD_W;
  localparam int unsigned GROUP_WORDS = PATCH_WORD_W / WORD_W;
  localparam int unsigned WINDOW_WORDS = 16;
  localparam int unsigned ROUNDS = 64;
  localparam int unsigned ROUND_W = $clog2(ROUNDS);
  localparam int unsigned GROUP_BASE = WINDOW_WORDS - GROUP_WORDS;

  typedef logic [WORD_W-1:0] word_t;

  // Initial hash value, Secure Hash Standard, section 5.3.3
  localparam logic [CHAIN_WORDS-1:0][WORD_W-1:0] IV = {
    32'h5BE0_CD19,
    32'h1F83_D9AB,
    32'h9B05_688C,
    32'h510E_527F,
    32'hA54F_F53A,
    32'h3C6E_F372,
    32'hBB67_AE85,
    32'h6A09_E667
  };

  // Round constants, Secure Hash Standard, section 4.2.2
  function automatic word_t round_constant(logic [ROUND_W-1:0] index);
    case (index)
      6'd0:    return 32'h428A_2F98;
      6'd1:    return 32'h7137_4491;
      6'd2:    return 32'hB5C0_FBCF;
      6'd3:    return 32'hE9B5_DBA5;
      6'd4:    return 32'h3956_C25B;
      6'd5:    return 32'h59F1_11F1;
      6'd6:    return 32'h923F_82A4;
      6'd7:    return 32'hAB1C_5ED5;
      6'd8:    return 32'hD807_AA98;
      6'd9:    return 32'h1283_5B01;
      6'd10:   return 32'h2431_85BE;
      6'd11:   return 32'h550C_7DC3;
      6'd12:   return 32'h72BE_5D74;
      6'd13:   return 32'h80DE_B1FE;
      6'd14:   return 32'h9BDC_06A7;
      6'd15:   return 32'hC19B_F174;
      6'd16:   return 32'hE49B_69C1;
      6'd17:   return 32'hEFBE_4786;
      6'd18:   return 32'h0FC1_9DC6;
      6'd19:   return 32'h240C_A1CC;
      6'd20:   return 32'h2DE9_2C6F;
      6'd21:   return 32'h4A74_84AA;
      6'd22:   return 32'h5CB0_A9DC;
      6'd23:   return 32'h76F9_88DA;
      6'd24:   return 32'h983E_5152;
      6'd25:   return 32'hA831_C66D;
      6'd26:   return 32'hB003_27C8;
      6'd27:   return 32'hBF59_7FC7;
      6'd28:   return 32'hC6E0_0BF3;
      6'd29:   return 32'hD5A7_9147;
      6'd30:   return 32'h06CA_6351;
      6'd31:   return 32'h1429_2967;
      6'd32:   return 32'h27B7_0A85;
      6'd33:   return 32'h2E1B_2138;
      6'd34:   return 32'h4D2C_6DFC;
      6'd35:   return 32'h5338_0D13;
      6'd36:   return 32'h650A_7354;
      6'd37:   return 32'h766A_0ABB;
      6'd38:   return 32'h81C2_C92E;
      6'd39:   return 32'h9272_2C85;
      6'd40:   return 32'hA2BF_E8A1;
      6'd41:   return 32'hA81A_664B;
      6'd42:   return 32'hC24B_8B70;
      6'd43:   return 32'hC76C_51A3;
      6'd44:   return 32'hD192_E819;
      6'd45:   return 32'hD699_0624;
      6'd46:   return 32'hF40E_3585;
      6'd47:   return 32'h106A_A070;
      6'd48:   return 32'h19A4_C116;
      6'd49:   return 32'h1E37_6C08;
      6'd50:   return 32'h2748_774C;
      6'd51:   return 32'h34B0_BCB5;
      6'd52:   return 32'h391C_0CB3;
      6'd53:   return 32'h4ED8_AA4A;
      6'd54:   return 32'h5B9C_CA4F;
      6'd55:   return 32'h682E_6FF3;
      6'd56:   return 32'h748F_82EE;
      6'd57:   return 32'h78A5_636F;
      6'd58:   return 32'h84C8_7814;
      6'd59:   return 32'h8CC7_0208;
      6'd60:   return 32'h90BE_FFFA;
      6'd61:   return 32'hA450_6CEB;
      6'd62:   return 32'hBEF9_A3F7;
      default: return 32'hC671_78F2;
    endcase
  endfunction

  // Functions of the Secure Hash Standard, section 4.1.2
  function automatic word_t rotr(word_t x, int unsigned n);
    return (x >> n) | (x << (WORD_W - n));
  endfunction

  function automatic word_t big_sigma0(word_t x);
    return rotr(x, 2) ^ rotr(x, 13) ^ rotr(x, 22);
  endfunction

  function automatic word_t big_sigma1(word_t x);
    return rotr(x, 6) ^ rotr(x, 11) ^ rotr(x, 25);
  endfunction

  function automatic word_t small_sigma0(word_t x);
    return rotr(x, 7) ^ rotr(x, 18) ^ (x >> 3);
  endfunction

  function automatic word_t small_sigma1(word_t x);
    return rotr(x, 17) ^ rotr(x, 19) ^ (x >> 10);
  endfunction

  function automatic word_t choose(word_t x, word_t y, word_t z);
    return (x & y) ^ (~x & z);
  endfunction

  function automatic word_t majority(word_t x, word_t y, word_t z);
    return (x & y) ^ (x & z) ^ (y & z);
  endfunction

  // Carry-save 3:2 step, returns {carry, sum}
  function automatic logic [2*WORD_W-1:0] csa(word_t x, word_t y, word_t z);
    word_t sum;
    word_t carry;
    sum   = x ^ y ^ z;
    carry = ((x & y) | (x & z) | (y & z)) << 1;
    return {carry, sum};
  endfunction

  // STATE
  word_t a_r;
  word_t b_r;
  word_t c_r;
  word_t d_r;
  word_t e_r;
  word_t f_r;
  word_t g_r;
  word_t h_r;
  word_t ahead_r;  // h + K[t] + W[t] of the next round
  logic [ROUND_W-1:0] index_r;  // round constant of ahead_r
  logic [WINDOW_WORDS-1:0][WORD_W-1:0] window_r;  // W[t+1] .. W[t+16] during round t
  word_t schedule_sum_r;  // window words 9 and 0 plus sigma0 of word 1
  logic [CHAIN_WORDS-1:0][WORD_W-1:0] chain_r;  // index k holds H(k)

  logic [CHAIN_WORDS-1:0][WORD_W-1:0] source;
  logic [CHAIN_WORDS-1:0][WORD_W-1:0] chain_nxt;
  word_t round_k;
  word_t ahead_nxt;
  word_t a_nxt;
  word_t e_nxt;
  word_t schedule_sum_nxt;
  word_t schedule_nxt;
  logic [WINDOW_WORDS-1:0][WORD_W-1:0] window_nxt;

  // CHAINING SOURCE
  assign source  = i_iv ? IV : chain_r;

  // NEXT ROUND AHEAD
  // During the load the next round's h is the source's H7, during a round it is g.
  assign round_k = round_constant(index_r);

  always_comb begin
    logic [2*WORD_W-1:0] partial;
    partial   = csa(i_load ? source[CHAIN_WORDS-1] : g_r, round_k, window_r[0]);
    ahead_nxt = partial[WORD_W-1:0] + partial[2*WORD_W-1:WORD_W];
  end

  // ROUND
  always_comb begin
    logic [2*WORD_W-1:0] t1_partial;
    logic [2*WORD_W-1:0] a_partial;
    logic [2*WORD_W-1:0] a_final;
    logic [2*WORD_W-1:0] e_partial;

    t1_partial = csa(ahead_r, big_sigma1(e_r), choose(e_r, f_r, g_r));
    a_partial = csa(t1_partial[WORD_W-1:0], t1_partial[2*WORD_W-1:WORD_W], big_sigma0(a_r));
    a_final = csa(a_partial[WORD_W-1:0], a_partial[2*WORD_W-1:WORD_W], majority(a_r, b_r, c_r));
    a_nxt = a_final[WORD_W-1:0] + a_final[2*WORD_W-1:WORD_W];

    e_partial = csa(t1_partial[WORD_W-1:0], t1_partial[2*WORD_W-1:WORD_W], d_r);
    e_nxt = e_partial[WORD_W-1:0] + e_partial[2*WORD_W-1:WORD_W];
  end

  // MESSAGE SCHEDULE
  // The sum without sigma1 is formed one shift ahead from words 10, 2 and 1, which become
  // words 9, 1 and 0. A group load only writes words 12 to 15, so the sum is always exact, and
  // the shift itself holds sigma1 and one add to meet the clock.
  always_comb begin
    logic [2*WORD_W-1:0] partial;
    partial = csa(window_r[10], small_sigma0(window_r[2]), window_r[1]);
    schedule_sum_nxt = partial[WORD_W-1:0] + partial[2*WORD_W-1:WORD_W];
  end

  assign schedule_nxt = small_sigma1(window_r[14]) + schedule_sum_r;

  // A group load replaces the top four words in the cycle of a shift.
  always_comb begin
    for (int unsigned i = 0; i < WINDOW_WORDS - 1; i++) window_nxt[i] = window_r[i+1];
    window_nxt[WINDOW_WORDS-1] = schedule_nxt;
    if (i_group_load) begin
      for (int unsigned k = 0; k < GROUP_WORDS; k++) begin
        window_nxt[GROUP_BASE+k] = i_group[PATCH_WORD_W-1-k*WORD_W-:WORD_W];
      end
    end
  end

  // CHAINING UPDATE
  always_comb begin
    for (int unsigned k = 0; k < CHAIN_WORDS; k++) chain_nxt[k] = source[k];
    chain_nxt[0] = chain_nxt[0] + a_r;
    chain_nxt[1] = chain_nxt[1] + b_r;
    chain_nxt[2] = chain_nxt[2] + c_r;
    chain_nxt[3] = chain_nxt[3] + d_r;
    chain_nxt[4] = chain_nxt[4] + e_r;
    chain_nxt[5] = chain_nxt[5] + f_r;
    chain_nxt[6] = chain_nxt[6] + g_r;
    chain_nxt[7] = chain_nxt[7] + h_r;
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      a_r <= '0;
      b_r <= '0;
      c_r <= '0;
      d_r <= '0;
      e_r <= '0;
      f_r <= '0;
      g_r <= '0;
      h_r <= '0;
    end else if (i_load) begin
      a_r <= source[0];
      b_r <= source[1];
      c_r <= source[2];
      d_r <= source[3];
      e_r <= source[4];
      f_r <= source[5];
      g_r <= source[6];
      h_r <= source[7];
    end else if (i_round) begin
      a_r <= a_nxt;
      b_r <= a_r;
      c_r <= b_r;
      d_r <= c_r;
      e_r <= e_nxt;
      f_r <= e_r;
      g_r <= f_r;
      h_r <= g_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ahead_r <= '0;
    end else if (i_load || i_round) begin
      ahead_r <= ahead_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_chain) begin
      index_r <= '0;
    end else if (i_load || i_round) begin
      index_r <= index_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      window_r <= '0;
      schedule_sum_r <= '0;
    end else if (i_shift) begin
      window_r <= window_nxt;
      schedule_sum_r <= schedule_sum_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      chain_r <= '0;
    end else if (i_chain) begin
      chain_r <= chain_nxt;
    end
  end

  // OUTPUTS
  always_comb begin
    for (int unsigned k = 0; k < CHAIN_WORDS; k++) begin
      o_chain[AUTH_TAG_W-1-k*WORD_W-:WORD_W] = chain_r[k];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  logic  clear_before_r;
  word_t schedule_sum_check;

  assign schedule_sum_check = window_r[9] + small_sigma0(window_r[1]) + window_r[0];

  always_ff @(posedge i_clk) clear_before_r <= !i_rst_n || i_clear;

  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_load, i_round, i_chain}))
  else $error("auth_sha: load, round and chaining update in one cycle");

  a_group_in_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_group_load |-> i_shift)
  else $error("auth_sha: group load outside a shift");

  a_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clear_before_r |-> {a_r, b_r, c_r, d_r, e_r, f_r, g_r, h_r, ahead_r} == '0 &&
      window_r == '0 && schedule_sum_r == '0 && chain_r == '0)
  else $error("auth_sha: state not cleared");

  a_schedule_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) schedule_sum_r == schedule_sum_check)
  else $error("auth_sha: schedule sum does not match the window");
`endif

endmodule
