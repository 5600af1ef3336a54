// HMAC-SHA-256 tag check of the inactive patch bank.
module alb_auth
  import alb_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic                      i_drop,
    input  logic [    AUTH_KEY_W-1:0] i_key,
    input  logic                      i_key_valid,
    input  logic [AUTH_VERSION_W-1:0] i_version,
    input  logic [         CRC_W-1:0] i_crc,
    input  logic [    AUTH_TAG_W-1:0] i_tag_exp,
    output logic                      o_bank_read,
    output logic [  PATCH_ADDR_W-1:0] o_bank_addr,
    input  logic [  PATCH_WORD_W-1:0] i_bank_word,
    output logic                      o_busy,
    output logic                      o_done,
    output logic                      o_tag_ok,
    output logic                      o_key_ok
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned GROUP_WORDS = PATCH_WORD_W / WORD_W;
  localparam int unsigned WINDOW_WORDS = 16;
  localparam int unsigned ROUNDS = 64;
  localparam int unsigned BLOCK_BYTES = 64;
  localparam int unsigned TABLE_BLOCKS = 64;

  // Message blocks in hash order
  localparam int unsigned BLOCK_KEY_INNER = 0;
  localparam int unsigned BLOCK_HEADER = 1;
  localparam int unsigned BLOCK_TABLE = 2;
  localparam int unsigned BLOCK_INNER_PAD = BLOCK_TABLE + TABLE_BLOCKS;
  localparam int unsigned BLOCK_KEY_OUTER = BLOCK_INNER_PAD + 1;
  localparam int unsigned BLOCK_DIGEST = BLOCK_KEY_OUTER + 1;
  localparam int unsigned BLOCKS = BLOCK_DIGEST + 1;
  localparam int unsigned BLOCK_W = $clog2(BLOCKS + 1);

  // Slots of one compression: load, 64 rounds, chaining update. The next block enters the
  // window in the last 16 shifts, one group of four words every fourth slot.
  localparam int unsigned SLOT_LOAD = 0;
  localparam int unsigned SLOT_LAST_ROUND = ROUNDS;
  localparam int unsigned SLOT_CHAIN = ROUNDS + 1;
  localparam int unsigned SLOT_LAST_SHIFT = ROUNDS - 1;
  localparam int unsigned SLOT_FEED = ROUNDS - WINDOW_WORDS;
  localparam int unsigned SLOT_CYCLES = SLOT_CHAIN + 1;

  // Engine cycles: start in 0, preload of the first block from 1, compressions, then a tail
  // that compares the tag in its first cycle and waits for the fixed done cycle
  localparam int unsigned HASH_FIRST_CYCLE = 1 + WINDOW_WORDS;
  localparam int unsigned TAIL_FIRST_CYCLE = HASH_FIRST_CYCLE + BLOCKS * SLOT_CYCLES;
  localparam int unsigned TAIL_DONE = AUTH_ENGINE_CYCLES - TAIL_FIRST_CYCLE;
  localparam int unsigned SLOT_W = $clog2(TAIL_DONE + 1);

  // Message constants
  localparam logic [WORD_W-1:0] FORMAT_WORD = 32'h414C_4254;  // "ALBT"
  localparam logic [WORD_W-1:0] INNER_PAD_WORD = 32'h3636_3636;
  localparam logic [WORD_W-1:0] OUTER_PAD_WORD = 32'h5C5C_5C5C;
  localparam logic [WORD_W-1:0] END_WORD = 32'h8000_0000;
  localparam int unsigned INNER_BITS = (2 * BLOCK_BYTES + TABLE_BLOCKS * BLOCK_BYTES) * 8;
  localparam int unsigned OUTER_BITS = (BLOCK_BYTES + AUTH_TAG_W / 8) * 8;

  typedef enum logic [1:0] {
    AUTH_IDLE,
    AUTH_PRELOAD,
    AUTH_HASH,
    AUTH_TAIL
  } auth_state_e;

  typedef enum logic [2:0] {
    FEED_NONE,
    FEED_KEY,
    FEED_HEADER,
    FEED_TABLE,
    FEED_INNER_PAD,
    FEED_DIGEST
  } feed_e;

  // STATE
  auth_state_e state_r;
  auth_state_e state_nxt;
  logic [SLOT_W-1:0] slot_r;
  logic [SLOT_W-1:0] slot_nxt;
  logic [BLOCK_W-1:0] block_r;  // compression in progress
  logic [BLOCK_W-1:0] block_nxt;
  logic [PATCH_ADDR_W-1:0] bank_addr_r;
  logic [AUTH_KEY_W-1:0] key_r;
  logic key_ok_r;
  logic tag_ok_r;

  logic start;
  logic drop;
  logic wipe;
  logic [BLOCK_W-1:0] feed_block;
  feed_e feed;
  logic feed_slot;
  logic group_slot;
  logic read_slot;
  logic [1:0] group_index;
  logic [PATCH_WORD_W-1:0] key_half;
  logic [PATCH_WORD_W-1:0] group;
  logic [AUTH_TAG_W-1:0] chain;
  logic sha_load;
  logic sha_round;
  logic sha_chain;
  logic sha_iv;
  logic sha_shift;

  assign start = i_start && (state_r == AUTH_IDLE);
  assign drop  = i_drop && (state_r != AUTH_IDLE);

  // The tail clears the datapath in every cycle, so the tag and key are gone from its second
  // cycle on.
  assign wipe  = drop || (state_r == AUTH_TAIL);

  if (TAIL_FIRST_CYCLE >= AUTH_ENGINE_CYCLES) begin : g_time_check
    $error("auth: compressions take longer than the engine time");
  end

  // SEQUENCE
  always_comb begin
    state_nxt = state_r;
    slot_nxt  = slot_r + 1'b1;
    block_nxt = block_r;
    case (state_r)
      AUTH_IDLE: begin
        slot_nxt  = SLOT_W'(SLOT_FEED);
        block_nxt = '0;
        if (start) state_nxt = AUTH_PRELOAD;
      end
      AUTH_PRELOAD: begin
        if (slot_r == SLOT_W'(SLOT_LAST_SHIFT)) begin
          state_nxt = AUTH_HASH;
          slot_nxt  = SLOT_W'(SLOT_LOAD);
        end
      end
      AUTH_HASH: begin
        if (slot_r == SLOT_W'(SLOT_CHAIN)) begin
          slot_nxt  = SLOT_W'(SLOT_LOAD);
          block_nxt = block_r + 1'b1;
          if (block_r == BLOCK_W'(BLOCKS - 1)) state_nxt = AUTH_TAIL;
        end
      end
      AUTH_TAIL: begin
        if (slot_r == SLOT_W'(TAIL_DONE)) state_nxt = AUTH_IDLE;
      end
      default: state_nxt = AUTH_IDLE;
    endcase
    if (drop) state_nxt = AUTH_IDLE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= AUTH_IDLE;
      slot_r  <= '0;
      block_r <= '0;
    end else begin
      state_r <= state_nxt;
      slot_r  <= slot_nxt;
      block_r <= block_nxt;
    end
  end

  // KEY AND RESULT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || wipe) begin
      key_r <= '0;
    end else if (start) begin
      key_r <= i_key;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || drop || o_done) begin
      key_ok_r <= 1'b0;
      tag_ok_r <= 1'b0;
    end else if (start) begin
      key_ok_r <= i_key_valid;
      tag_ok_r <= 1'b0;
    end else if (state_r == AUTH_TAIL && slot_r == '0) begin
      tag_ok_r <= (chain == i_tag_exp);
    end
  end

  // FEED
  // Compression n feeds block n + 1 into the window; the preload feeds block 0.
  assign feed_block = (state_r == AUTH_PRELOAD) ? BLOCK_W'(BLOCK_KEY_INNER) : block_r + 1'b1;

  always_comb begin
    if (state_r == AUTH_IDLE || state_r == AUTH_TAIL) begin
      feed = FEED_NONE;
    end else if (feed_block == BLOCK_W'(BLOCK_KEY_INNER) ||
                 feed_block == BLOCK_W'(BLOCK_KEY_OUTER)) begin
      feed = FEED_KEY;
    end else if (feed_block == BLOCK_W'(BLOCK_HEADER)) begin
      feed = FEED_HEADER;
    end else if (feed_block < BLOCK_W'(BLOCK_INNER_PAD)) begin
      feed = FEED_TABLE;
    end else if (feed_block == BLOCK_W'(BLOCK_INNER_PAD)) begin
      feed = FEED_INNER_PAD;
    end else if (feed_block == BLOCK_W'(BLOCK_DIGEST)) begin
      feed = FEED_DIGEST;
    end else begin
      feed = FEED_NONE;
    end
  end

  // The bank word is read in the slot before its group load and used as it arrives.
  assign feed_slot   = (slot_r >= SLOT_W'(SLOT_FEED)) && (slot_r <= SLOT_W'(SLOT_LAST_SHIFT));
  assign group_slot  = feed_slot && (slot_r[1:0] == 2'd3) && (feed != FEED_NONE);
  assign read_slot   = feed_slot && (slot_r[1:0] == 2'd2) && (feed == FEED_TABLE);
  assign group_index = slot_r[3:2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      bank_addr_r <= '0;
    end else if (read_slot) begin
      bank_addr_r <= bank_addr_r + 1'b1;
    end
  end

  // Padded key formed on the fly from the held key
  always_comb begin
    case (group_index)
      2'd0: key_half = key_r[AUTH_KEY_W-1-:PATCH_WORD_W];
      2'd1: key_half = key_r[PATCH_WORD_W-1:0];
      default: key_half = '0;
    endcase
  end

  always_comb begin
    group = '0;
    case (feed)
      FEED_NONE: group = '0;
      FEED_KEY: begin
        group = key_half ^ {GROUP_WORDS{(feed_block == BLOCK_W'(BLOCK_KEY_INNER)) ?
                                        INNER_PAD_WORD : OUTER_PAD_WORD}};
      end
      FEED_HEADER: begin
        if (group_index == 2'd0) group = {FORMAT_WORD, i_version, i_crc, {WORD_W{1'b0}}};
      end
      FEED_TABLE: begin
        // Entry 4j of a bank word is its byte 4j and the first byte of message word j.
        for (int unsigned k = 0; k < GROUP_WORDS; k++) begin
          for (int unsigned b = 0; b < WORD_W / 8; b++) begin
            group[PATCH_WORD_W-1-k*WORD_W-b*8-:8] = i_bank_word[k*WORD_W+b*8+:8];
          end
        end
      end
      FEED_INNER_PAD: begin
        if (group_index == 2'd0) group = {END_WORD, {(PATCH_WORD_W - WORD_W) {1'b0}}};
        if (group_index == 2'd3) group = PATCH_WORD_W'(INNER_BITS);
      end
      FEED_DIGEST: begin
        case (group_index)
          2'd0: group = chain[AUTH_TAG_W-1-:PATCH_WORD_W];
          2'd1: group = chain[PATCH_WORD_W-1:0];
          2'd2: group = {END_WORD, {(PATCH_WORD_W - WORD_W) {1'b0}}};
          default: group = PATCH_WORD_W'(OUTER_BITS);
        endcase
      end
      default:   group = '0;
    endcase
  end

  // SHA-256 CORE
  assign sha_load = (state_r == AUTH_HASH) && (slot_r == SLOT_W'(SLOT_LOAD));
  assign sha_round = (state_r == AUTH_HASH) && (slot_r != SLOT_W'(SLOT_LOAD)) &&
      (slot_r <= SLOT_W'(SLOT_LAST_ROUND));
  assign sha_chain = (state_r == AUTH_HASH) && (slot_r == SLOT_W'(SLOT_CHAIN));
  assign sha_iv = (block_r == BLOCK_W'(BLOCK_KEY_INNER)) || (block_r == BLOCK_W'(BLOCK_KEY_OUTER));
  assign sha_shift = ((state_r == AUTH_HASH) || (state_r == AUTH_PRELOAD)) &&
      (slot_r <= SLOT_W'(SLOT_LAST_SHIFT));

  alb_auth_sha u_sha (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (wipe),
      .i_load      (sha_load),
      .i_round     (sha_round),
      .i_chain     (sha_chain),
      .i_iv        (sha_iv),
      .i_shift     (sha_shift),
      .i_group_load(group_slot),
      .i_group     (group),
      .o_chain     (chain)
  );

  // OUTPUTS
  assign o_bank_read = read_slot;
  assign o_bank_addr = bank_addr_r;
  assign o_busy = (state_r != AUTH_IDLE);
  assign o_done = (state_r == AUTH_TAIL) && (slot_r == SLOT_W'(TAIL_DONE)) && !i_drop;
  assign o_tag_ok = o_done && tag_ok_r;
  assign o_key_ok = o_done && key_ok_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  localparam int unsigned READ_COUNT_W = PATCH_ADDR_W + 1;

  logic [READ_COUNT_W-1:0] read_count_r;
  logic                    end_before_r;

  always_ff @(posedge i_clk) begin
    read_count_r <= start ? '0 : read_count_r + READ_COUNT_W'(o_bank_read);
    end_before_r <= !i_rst_n || o_done || drop;
  end

  a_done_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start ##1 !i_drop [* (AUTH_ENGINE_CYCLES - 1)] |=> o_done == !i_drop)
  else $error("auth: done not %0d cycles after start", AUTH_ENGINE_CYCLES);

  a_done_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> o_busy ##1 !o_busy)
  else $error("auth: busy after done");

  a_busy_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy && !o_done && !i_drop |=> o_busy)
  else $error("auth: busy ended without done or drop");

  a_drop_idles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |=> !o_busy)
  else $error("auth: busy after drop");

  a_read_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bank_read |-> o_busy)
  else $error("auth: bank read while idle");

  a_every_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> read_count_r == READ_COUNT_W'(TABLE_BLOCKS * GROUP_WORDS))
  else $error("auth: %0d bank reads in a check", read_count_r);

  a_key_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    end_before_r |-> key_r == '0 && !key_ok_r && !tag_ok_r)
  else $error("auth: key or result held after done, drop or reset");

`endif

endmodule
