// CRC-32 over the patch bank, one 128-bit word per cycle.
module alb_policy_crc
  import alb_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic                    i_word_valid,
    input  logic [PATCH_WORD_W-1:0] i_word,
    output logic [       CRC_W-1:0] o_crc
);

  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  // One reflected CRC step per bit, bit 0 of the word first
  function automatic logic [CRC_W-1:0] advance(logic [CRC_W-1:0] crc,
                                               logic [PATCH_WORD_W-1:0] word);
    logic [CRC_W-1:0] state;
    state = crc;
    for (int unsigned i = 0; i < PATCH_WORD_W; i++) begin
      state = (state >> 1) ^ (((state[0] ^ word[i]) == 1'b1) ? CRC_POLY : '0);
    end
    return state;
  endfunction

  function automatic logic [CRC_W-1:0][PATCH_WORD_W-1:0] word_masks();
    logic [CRC_W-1:0][PATCH_WORD_W-1:0] masks;
    logic [CRC_W-1:0] column;
    masks = '0;
    for (int unsigned i = 0; i < PATCH_WORD_W; i++) begin
      column = advance('0, {{(PATCH_WORD_W - 1) {1'b0}}, 1'b1} << i);
      for (int unsigned j = 0; j < CRC_W; j++) masks[j][i] = column[j];
    end
    return masks;
  endfunction

  function automatic logic [CRC_W-1:0][CRC_W-1:0] state_masks();
    logic [CRC_W-1:0][CRC_W-1:0] masks;
    logic [CRC_W-1:0] column;
    masks = '0;
    for (int unsigned i = 0; i < CRC_W; i++) begin
      column = advance({{(CRC_W - 1) {1'b0}}, 1'b1} << i, '0);
      for (int unsigned j = 0; j < CRC_W; j++) masks[j][i] = column[j];
    end
    return masks;
  endfunction

  // The step is linear, so the word's share and the state's share are XORed. The word's share
  // (at most 69 terms a bit) gets its own stage, which leaves at most 21 terms, five XOR2
  // levels, on the feedback path.
  localparam logic [CRC_W-1:0][PATCH_WORD_W-1:0] WORD_MASK = word_masks();
  localparam logic [CRC_W-1:0][CRC_W-1:0] STATE_MASK = state_masks();

  logic [CRC_W-1:0] word_share;
  logic [CRC_W-1:0] word_share_r;
  logic             share_valid_r;
  logic [CRC_W-1:0] crc_nxt;
  logic [CRC_W-1:0] crc_r;

  // WORD SHARE
  always_comb begin
    for (int unsigned j = 0; j < CRC_W; j++) word_share[j] = ^(i_word & WORD_MASK[j]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_valid_r <= 1'b0;
    end else begin
      share_valid_r <= i_word_valid & ~i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_word_valid) word_share_r <= word_share;
  end

  // FEEDBACK
  always_comb begin
    for (int unsigned j = 0; j < CRC_W; j++)
    crc_nxt[j] = ^(crc_r & STATE_MASK[j]) ^ word_share_r[j];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r <= CRC_INIT;
    end else if (i_start) begin
      crc_r <= CRC_INIT;
    end else if (share_valid_r) begin
      crc_r <= crc_nxt;
    end
  end

  assign o_crc = crc_r;

endmodule
