// Patch authentication registers: table version, expected tag, LOCK, rollback floor and status.
module alb_regs_auth
  import alb_pkg::*;
#(
    localparam int unsigned IDX_W = APB_ADDR_W - 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // DECODE
    input  logic          [     IDX_W-1:0] i_dec_index,
    input  logic                           i_dec_write,
    input  logic                           i_dec_nonsecure,
    output logic                           o_dec_hit,
    output logic                           o_dec_error,
    // ACCESS
    input  logic                           i_sel,
    input  logic          [     IDX_W-1:0] i_index,
    input  logic                           i_write,
    input  logic                           i_we,
    input  logic          [APB_DATA_W-1:0] i_wdata,
    input  logic          [APB_DATA_W-1:0] i_wmask,
    output logic          [APB_DATA_W-1:0] o_rdata,
    output logic                           o_error,
    // PATCH UNIT
    output auth_version_t                  o_patch_version,
    output auth_tag_t                      o_patch_tag,
    output logic                           o_lock_set,
    output logic                           o_floor_we,
    output auth_version_t                  o_floor_wdata,
    input  auth_version_t                  i_floor,
    input  logic                           i_tag_locked,
    input  auth_status_t                   i_status
);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  localparam int unsigned N_TAG_WORD = AUTH_TAG_W / APB_DATA_W;
  localparam int unsigned TAG_SEL_W = $clog2(N_TAG_WORD);

  // WORD INDICES
  localparam idx_t IdxPatchVersion = idx_t'('h320 >> 2);
  localparam idx_t IdxAuthCtrl = idx_t'('h324 >> 2);
  localparam idx_t IdxAuthFloor = idx_t'('h328 >> 2);
  localparam idx_t IdxAuthStatus = idx_t'('h32C >> 2);
  localparam idx_t IdxPatchTag = idx_t'('h340 >> 2);
  localparam idx_t IdxPatchTagEnd = IdxPatchTag + idx_t'(N_TAG_WORD);

  // AUTH_CTRL AND AUTH_STATUS FIELDS
  localparam int unsigned ACTRL_LOCK = 0;
  localparam int unsigned AST_REQUIRED = 0;
  localparam int unsigned AST_LOCK = 1;
  localparam int unsigned AST_KEY_VALID = 2;
  localparam int unsigned AST_RUNNING = 3;
  localparam int unsigned AST_FLAG = 4;
  localparam int unsigned AST_RESULT_LSB = 5;
  localparam int unsigned AST_REASON_LSB = 8;
  localparam int unsigned AST_FAILS_LSB = 16;

  logic                           dec_tag;
  logic                           dec_secure_only;
  logic                           sel_version;
  logic                           sel_ctrl;
  logic                           sel_floor;
  logic                           sel_status;
  logic                           sel_tag;
  logic          [ TAG_SEL_W-1:0] tag_sel;
  auth_version_t                  floor_new;
  logic                           floor_error;
  logic                           tag_lock_error;

  auth_version_t                  version_r;
  word_t         [N_TAG_WORD-1:0] tag_r;  // PATCH_TAG0 to PATCH_TAG7
  logic                           lock_set_r;
  logic                           floor_we_r;
  auth_version_t                  floor_wdata_r;

  // DECODE
  assign dec_tag = (i_dec_index >= IdxPatchTag) && (i_dec_index < IdxPatchTagEnd);
  assign dec_secure_only = (i_dec_index == IdxAuthCtrl) || (i_dec_index == IdxAuthFloor);
  assign o_dec_hit = dec_tag || (i_dec_index >= IdxPatchVersion && i_dec_index <= IdxAuthStatus);
  assign o_dec_error = i_dec_write && ((i_dec_index == IdxAuthStatus) ||
      (dec_secure_only && i_dec_nonsecure));

  // ACCESS
  assign sel_version = i_sel && (i_index == IdxPatchVersion);
  assign sel_ctrl = i_sel && (i_index == IdxAuthCtrl);
  assign sel_floor = i_sel && (i_index == IdxAuthFloor);
  assign sel_status = i_sel && (i_index == IdxAuthStatus);
  assign sel_tag = i_sel && (i_index >= IdxPatchTag) && (i_index < IdxPatchTagEnd);
  assign tag_sel = TAG_SEL_W'(i_index - IdxPatchTag);

  // The floor and the tag lock are judged in the completing cycle, against the floor as it reads
  // there, so a switch that raised it since the setup cycle is taken into account.
  assign floor_new = (i_floor & ~i_wmask) | (i_wdata & i_wmask);
  assign floor_error = sel_floor && (floor_new < i_floor);
  assign tag_lock_error = i_tag_locked && (sel_version || sel_tag);
  assign o_error = i_write && (floor_error || tag_lock_error);

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      version_r     <= '0;
      tag_r         <= '0;
      lock_set_r    <= 1'b0;
      floor_we_r    <= 1'b0;
      floor_wdata_r <= '0;
    end else begin
      if (i_we && sel_version) version_r <= (version_r & ~i_wmask) | (i_wdata & i_wmask);
      if (i_we && sel_tag) tag_r[tag_sel] <= (tag_r[tag_sel] & ~i_wmask) | (i_wdata & i_wmask);
      lock_set_r <= i_we && sel_ctrl && i_wmask[ACTRL_LOCK] && i_wdata[ACTRL_LOCK];
      floor_we_r <= i_we && sel_floor;
      if (i_we && sel_floor) floor_wdata_r <= floor_new;
    end
  end

  // READ DATA
  always_comb begin
    o_rdata = '0;
    if (sel_version) o_rdata = version_r;
    if (sel_ctrl) o_rdata[ACTRL_LOCK] = i_status.lock;
    if (sel_floor) o_rdata = i_floor;
    if (sel_status) begin
      o_rdata[AST_REQUIRED]                         = i_status.required;
      o_rdata[AST_LOCK]                             = i_status.lock;
      o_rdata[AST_KEY_VALID]                        = i_status.key_valid;
      o_rdata[AST_RUNNING]                          = i_status.running;
      o_rdata[AST_FLAG]                             = i_status.flag;
      o_rdata[AST_RESULT_LSB+:$bits(auth_result_e)] = i_status.result;
      o_rdata[AST_REASON_LSB+:$bits(auth_reason_e)] = i_status.reason;
      o_rdata[AST_FAILS_LSB+:AUTH_FAIL_COUNT_W]     = i_status.fail_count;
    end
    if (sel_tag) o_rdata = tag_r[tag_sel];
  end

  // OUTPUTS
  // PATCH_TAG0 holds tag bytes 0 to 3, so it goes to the top of the 256-bit tag.
  for (genvar k = 0; k < N_TAG_WORD; k++) begin : g_tag
    localparam int unsigned Word = k;
    localparam int unsigned TagLsb = AUTH_TAG_W - APB_DATA_W - APB_DATA_W * Word;
    assign o_patch_tag[TagLsb+:APB_DATA_W] = tag_r[k];
  end

  assign o_patch_version = version_r;
  assign o_lock_set = lock_set_r;
  assign o_floor_we = floor_we_r;
  assign o_floor_wdata = floor_wdata_r;

  if (AUTH_TAG_W % APB_DATA_W != 0 || AUTH_VERSION_W != APB_DATA_W) begin : g_width_check
    $error("alb_regs_auth: tag and version must be whole APB words");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_floor_write_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_floor_we |-> o_floor_wdata >= $past(
      i_floor
  ))
  else $error("regs: accepted AUTH_FLOOR write below the floor");

  a_locked_tag_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_locked && $past(
      i_tag_locked
  ) |-> $stable(
      version_r
  ) && $stable(
      tag_r
  ))
  else $error("regs: PATCH_VERSION or PATCH_TAG changed under the tag lock");

  a_pulses_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lock_set || o_floor_we |=> !o_lock_set && !o_floor_we)
  else $error("regs: LOCK or AUTH_FLOOR request longer than one cycle");

  a_no_write_on_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_we && o_error))
  else $error("regs: authentication register written with PSLVERR");
`endif

endmodule
