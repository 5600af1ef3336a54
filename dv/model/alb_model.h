#ifndef ALB_MODEL_H
#define ALB_MODEL_H

#include <algorithm>
#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "alb_model_auth.h"
#include "alb_model_hint.h"
#include "alb_model_pred.h"
#include "alb_model_trim.h"
#include "alb_model_visit.h"
#include "alb_pcu_regs.h"

namespace alb {

// CONSTANTS
constexpr int kGridCycles = 1000;
constexpr int kWindowCycles = 400;
constexpr int kCapTickSteps = 4;
constexpr int kEstLatency = 64;
constexpr int kCrcCheckCycles = 264;
constexpr int kAuthStartCycles = 265;    // ARM to the engine's start and key copy
constexpr int kAuthResultCycles = 4960;  // ARM to the visible tag result
constexpr unsigned kAuthFailCountMax = 255;
constexpr unsigned kPatchVersionAddr = 0x320;
constexpr unsigned kAuthCtrlAddr = 0x324;
constexpr unsigned kAuthFloorAddr = 0x328;
constexpr unsigned kAuthStatusAddr = 0x32C;
constexpr unsigned kPatchTagAddr = 0x340;  // PATCH_TAGk at kPatchTagAddr + 4k
constexpr uint32_t kAuthLock = 1u << 0;
constexpr uint32_t kStAuthFail = 1u << 27;
constexpr unsigned kEvtAuthFail = 0x34;
enum AuthReason { kAuthReasonNone, kAuthReasonTag, kAuthReasonVersion, kAuthReasonKey };
enum AuthResult { kAuthResultNone, kAuthResultPass, kAuthResultFail };
constexpr int kNumPstate = 16;
constexpr int kNumEvent = 32;
constexpr int kNumMargin = 4;
constexpr int kNumSource = 13;
constexpr unsigned kShadowWords = 160;  // 0x080 to 0x2FF
constexpr int kEvtDepth = 128;
constexpr int kPendDepth = 2;
constexpr int kHistBins = 24;
constexpr uint64_t kHistMax = (1ull << 48) - 1;

// BUDGET BORROWING
constexpr int kNumSide = 2;
enum Side { kSideWest, kSideEast };
constexpr unsigned kCapTickCycles = kGridCycles * kCapTickSteps;
constexpr unsigned kXchgSample = 66;  // cycles before the cap tick
constexpr unsigned kXchgReq = 64;
constexpr unsigned kXchgReqLast = 50;
constexpr unsigned kXchgGrant = 48;
constexpr unsigned kXchgGrantLast = 34;

enum Source {
  kSrcSched,
  kSrcDroop,
  kSrcArb,
  kSrcDvfs,
  kSrcDvfsLock,
  kSrcPolicy,
  kSrcRegs,
  kSrcBtport,
  kSrcLease,
  kSrcLink,
  kSrcHint,
  kSrcTrim,
  kSrcVisit
};

enum Limit { kLimBrake, kLimTrip, kLimDroop, kLimIlim, kLimThrottle, kLimPeak, kLimVmax, kLimStale };

// PURE FUNCTIONS
uint32_t crc32(const uint8_t *data, size_t length);
uint8_t policy_rom_entry(unsigned index);  // {parity, throttle[1:0], delta[2:0]}
bool policy_entry_faulty(uint8_t entry);
int policy_entry_delta(uint8_t entry);
int policy_entry_throttle(uint8_t entry);

// One link_msg_t as it is on a port, {valid, kind, tag[1:0], amount[15:0]}
struct LinkMsg {
  bool valid = false;
  bool grant = false;
  unsigned tag = 0;
  unsigned amount = 0;
  static LinkMsg unpack(uint32_t bits);
  uint32_t pack() const;
};

// Amounts of one lease, per side
struct Lease {
  std::array<unsigned, kNumSide> g_in{};
  std::array<unsigned, kNumSide> g_out{};
  unsigned in_total() const { return g_in[kSideWest] + g_in[kSideEast]; }
  unsigned out_total() const { return g_out[kSideWest] + g_out[kSideEast]; }
  unsigned flags() const;  // LEASE event layout, {east out, east in, west out, west in}
};

struct PstateEntry {
  unsigned vid;
  unsigned ratio;
  unsigned v2;
  unsigned vleak;
};

struct EstConfig {
  std::array<unsigned, kNumEvent> weight;
  std::array<unsigned, 16> leak_base;
  std::array<unsigned, 16> leak_slope;
  unsigned k_p10, k_p100, k_p1ms, k_util;
  unsigned m_p10, m_p100, m_p1ms, m_util;  // EWMA coefficients
};

struct EstWindow {
  std::array<unsigned, kNumEvent> count;
  unsigned temp;
  unsigned v2;
  unsigned vleak;
};

struct EstResult {
  uint32_t p1us;
  uint32_t activity;
  uint32_t s = 0, lt = 0;  // scaled weighted count and leakage PWL of the window
};

// Fixed-point window power, bit-exact to the specification
EstResult est_window_fixed(const EstConfig &config, const EstWindow &window);
uint32_t ewma_step(uint32_t state, uint32_t input, unsigned shift, unsigned coeff, unsigned state_bits);

// Double-precision references for bounds
double est_window_double(const EstConfig &config, const EstWindow &window);

// Boxcar constants of the estimator
constexpr unsigned kBoxBlocks = 10;
constexpr int kBoxLatency = 72;  // window end to P100B
constexpr uint32_t kBoxScale = 5243;  // / 2^19
// P100B from the sum BX of the ten latest block sums
uint32_t box_p100b(uint64_t bx);

struct Bins {
  unsigned util = 0, temp = 0, head = 0;
};

unsigned quant_bin(int64_t value, const int64_t *edges, int n_edges, int64_t hyst, unsigned bin);

// CYCLE INPUTS
struct Inputs {
  bool rst_n = false;
  uint64_t gtime = 0;
  bool gsync = false;
  unsigned instance_id = 0;
  std::array<uint32_t, kNumMargin> margin_code{};
  std::array<unsigned, kNumEvent> event_inc{};
  bool therm_ack = false;
  unsigned therm_temp = 0;
  bool reg_ilim = false;
  bool pwr_brake = false;  // pin, sampled synchronously by the testbench
  bool work_pend = false;
  bool budget_valid = false;
  unsigned budget = 0;
  bool tel_ready = false;
  // APB access phase completing this cycle
  bool apb_access = false;
  bool apb_write = false;
  unsigned apb_addr = 0;
  uint32_t apb_wdata = 0;
  unsigned apb_strb = 0xF;
  // Sequencer ports taken as observed, since the plant sets their timing
  unsigned settled_pstate = 0;
  bool reg_req = false;
  unsigned reg_vid = 0;
  unsigned reg_tag = 0;
  bool reg_ack = false;
  unsigned reg_ack_tag = 0;
  bool fll_req = false;
  unsigned fll_tag = 0;
  bool fll_lock = false;
  unsigned fll_lock_tag = 0;
  // Held sequencer outputs, compared when the sequencer is predicted
  unsigned fll_ratio = 50;
  bool clk_gate = true;
  bool retain = true;
  // Link inputs as presented on i_link_w and i_link_e in this cycle
  uint32_t link_w = 0;
  uint32_t link_e = 0;
  // i_issue_hint in this cycle, issue_hint_t bits
  uint32_t issue_hint = 0;
  // i_pprot of the access, secure while bit 1 is clear
  unsigned apb_prot = 0;
  // Authentication ports: strap, key sideload and the fuse floor
  bool auth_required = false;
  AuthKey auth_key{};
  bool auth_key_valid = false;
  uint32_t auth_floor = 0;
};

struct TelRecord {
  unsigned instance_id = 0;
  uint64_t ts = 0;
  bool period_bnd = false, cap_tick = false, emerg = false;
  unsigned reason = 0, cmd = 0, settled = 0, cap_ceil = 0, temp = 0;
  uint32_t p100 = 0, budget = 0;
  unsigned drops = 0;
  uint32_t alloc = 0;
  unsigned g_in = 0, g_out = 0;
  bool operator==(const TelRecord &other) const;
};

struct Outputs {
  bool cmd_valid = false;
  unsigned cmd_pstate = 2;
  unsigned cmd_reason = ALB_RSN_BOOT;
  bool cmd_emerg = false;
  bool droop_stretch = false;
  bool droop_throttle = false;
  unsigned issue_throttle = 0;
  bool therm_req = false;
  bool budget_ready = false;
  bool tel_valid = false;
  TelRecord tel;
  uint32_t link_w = 0;  // o_link_w, link_msg_t bits
  uint32_t link_e = 0;
  bool pre_stretch = false;
};

struct ReadResult {
  uint32_t data = 0;
  bool slverr = false;
  bool known = false;  // the value is fixed by the specification
  uint32_t mask = 0xFFFFFFFFu;  // bits of data the specification fixes in this cycle
};

struct EventRecord {
  uint64_t ts;
  unsigned code;
  unsigned data;
  bool any_data = false;  // CRC_FAIL of a bank not loaded in full since reset, whose CRC is unknown
  uint32_t low() const { return static_cast<uint32_t>(((ts & 0xFF) << 24) | ((code & 0xFF) << 16) | (data & 0xFFFF)); }
  uint32_t high() const { return static_cast<uint32_t>((ts >> 8) & 0xFFFFFFFFu); }
};

// Kinds of sequencer mismatch, named by the testbench
enum SeqCheck {
  kChkFllReq,
  kChkFllRatio,
  kChkFllTag,
  kChkRegReq,
  kChkRegVid,
  kChkRegTag,
  kChkGate,
  kChkRetain,
  kChkSettled
};

struct SeqMismatch {
  uint64_t cycle;
  int check;
  int64_t expected;
  int64_t seen;
};

struct Decision {
  bool live = false;
  uint64_t boundary = 0;
  bool period = false, cap = false;
  Bins bins;
  unsigned prop = 2, prop_reason = ALB_RSN_POLICY, prop_throttle = 0;
  int held_raise = 0;  // delta of the last period entry, re-applied at other boundaries if > 0
  PredCapState pred_state;
  unsigned ceiling = 15;
  unsigned value = 2, reason = 0;
  uint64_t ts = 0;
  unsigned temp = 0;
  uint32_t p100 = 0, budget = 0;
  uint32_t alloc = 0;
  unsigned g_in = 0, g_out = 0;
  bool parity_event = false;
  unsigned index = 0;
  // Lookup outside fallback of an entry that is not faulty, which a fallback first visible in
  // B+1 to B+4 still turns into the safe proposal
  bool policy_lookup = false;
  unsigned safe = 0, safe_throttle = 0, floor = 0;
  bool patch_entry = false;  // the entry came from the patch bank
  unsigned settled = 0, policy_min = 0;
  bool work_pend = false;
};

class Model {
 public:
  Model();
  void reset();

  // Outputs shown in the current cycle
  const Outputs &outputs() const { return out_; }
  // Expected result of an APB access whose access phase is the current cycle
  ReadResult apb_peek(unsigned addr, bool write, uint32_t wdata, unsigned strb, unsigned prot = 0) const;
  // Whether that access completes in the current cycle (VISIT_DATA reads may wait)
  bool apb_ready(unsigned addr, bool write) const;
  // Advance one cycle with the inputs presented in it
  void step(const Inputs &in);

  uint64_t cycle() const { return cycle_; }
  bool aligned() const { return aligned_; }
  unsigned droop_level() const { return droop_level_; }
  unsigned limit_active() const { return limit_active_; }
  unsigned limit_ceiling(int limit) const { return limit_ceiling_[limit]; }
  bool decision_pending() const { return decision_.live; }
  uint64_t last_boundary() const { return last_boundary_; }
  bool boundary_now() const { return boundary_now_; }
  unsigned boundaries_loaded() const { return loads_; }
  PstateEntry active_entry(unsigned p) const;
  uint32_t active_word(unsigned addr) const;
  uint32_t shadow_word(unsigned addr) const;
  unsigned period_act() const { return period_act_; }
  uint64_t s0() const { return s0_; }
  uint32_t status() const { return status_; }
  uint32_t irq_en() const { return irq_en_; }
  bool irq() const { return (status_ & irq_en_) != 0; }
  uint64_t hist_count(unsigned bin) const { return hist_[bin % kHistBins]; }
  unsigned fifo_count() const { return static_cast<unsigned>(expected_events.size()); }
  // Voltage-transition flag of the latest stepped cycle, and whether its settle wait goes on
  bool vtrans() const { return vtrans_; }
  bool settle_pending() const { return vtrans_ && !vtrans_end_; }
  // Predicts the sequencer from the command stream instead of taking its ports as observed
  void set_sequencer_prediction(bool on) { seq_predict_ = on; }
  const Predictor &predictor() const { return pred_; }
  const PredCapState &pred_state() const { return pred_cap_; }
  bool sequencer_prediction() const { return seq_predict_; }
  unsigned settled_pstate() const { return settled_p_; }
  // Sequencer ports predicted for the current cycle, so that the model can stand in for the
  // design in a closed loop (dv/harness/sweep.cpp). Only with the prediction on.
  struct SeqPorts {
    bool fll_req, reg_req, clk_gate, retain;
    unsigned fll_ratio, fll_tag, reg_vid, reg_tag, settled;
  };
  SeqPorts predicted_ports() const {
    return {fll_req_, reg_req_, gate_, retain_, req_ratio_, fll_tag_, requested_vid_, reg_tag_, settled_p_};
  }
  bool sequencer_busy() const { return busy_ || adopt_run_; }
  // Sequencer port steps that matched the prediction
  unsigned sequencer_steps() const { return seq_steps_; }
  // Records held in the model's FIFO
  unsigned events_pending() const { return static_cast<unsigned>(expected_events.size()); }
  // Bits 63:32 of the record popped last, as EVT_HI reads them
  uint32_t evt_high() const { return evt_high_; }
  // Port values of the current cycle that registers read back
  void observe(unsigned settled_pstate, unsigned instance_id) {
    settled_seen_ = settled_pstate & 15;
    instance_id_ = instance_id & 0xFF;
  }

  // Budget borrowing state visible in the current cycle
  uint32_t allocation() const { return budget_active_; }
  uint32_t budget_eff() const { return budget_eff_; }
  bool allocation_from_transfer() const { return alloc_from_transfer_; }
  const Lease &lease() const { return lease_; }
  unsigned link_drops(int side) const { return link_drops_[side & 1]; }
  bool link_err_armed(int side) const { return link_err_armed_[side & 1]; }
  bool borrow_taking_part() const { return taking_part_; }

  // Issue hint unit, stepped with the rest
  const HintModel &hint() const { return hint_; }

  // Vmin trim: the trim unit, the sequencer's trims in force, the latched trim of the transition
  // and the factors of the latest estimator window
  const TrimModel &trim() const { return trim_; }
  unsigned trim_force(unsigned p) const { return force_[p & 15]; }
  unsigned seq_vid(unsigned p) const { return seq_table_[p & 15].vid; }
  unsigned trim_latched() const { return seq_u_; }
  unsigned est_v2_used() const { return est_v2_used_; }
  unsigned est_vleak_used() const { return est_vleak_used_; }
  void deposit_trim(unsigned counter, uint64_t count) { trim_.deposit(counter, count); }

  // Visit counters, and words that a test deposits into the design's macros
  const VisitModel &visit() const { return visit_; }
  void deposit_visit(unsigned bank, unsigned entry, uint64_t word) { visit_.deposit(bank, entry, word); }

  // 100 us boxcar
  uint32_t power_box() const { return p100b_; }

  // Authenticated patch tables, as visible in the current cycle
  bool auth_required() const { return strap_ || auth_lock_; }
  bool tag_locked() const { return tag_check_ && (patch_state_ == 1 || patch_state_ == 2); }
  bool tag_running() const { return tag_running_; }
  bool auth_flag() const { return auth_flag_; }
  uint32_t auth_floor() const { return auth_floor_; }
  uint32_t auth_floor_effective() const { return std::max(auth_floor_, fuse_floor_); }
  uint32_t auth_status_word() const;
  unsigned auth_fail_count() const { return auth_fail_count_; }
  // Bank contents in table order, for tags that a test computes
  const std::array<uint8_t, kAuthTableBytes> &bank(unsigned which) const { return bank_[which & 1]; }
  unsigned active_bank() const { return active_bank_; }

  // Counter start values that a test deposits into the design, mirrored here
  void deposit_hist(unsigned bin, uint64_t count) { hist_[bin % kHistBins] = count & kHistMax; }
  void deposit_evt_drops(unsigned total, unsigned since_overflow) {
    evt_drops = total & 0xFFFF;
    drops_since_overflow_ = since_overflow & 0xFFFF;
  }
  void deposit_tel_drops(unsigned drops) { tel_drops_ = drops & 0xFF; }
  void deposit_hint(unsigned counter, uint64_t count) { hint_.deposit(counter, count); }

  // Event FIFO, oldest first (sequencer events only when predicted)
  std::deque<EventRecord> expected_events;
  unsigned evt_drops = 0;
  // Sequencer disagreements found in the latest steps, oldest first
  std::deque<SeqMismatch> seq_mismatches;

 private:
  // helpers
  void reset_config();
  void auth_result();  // in the cycle before the result shows
  void auth_fail(unsigned reason);
  void apply_entry(Decision &d, uint8_t entry) const;
  void patch_request(const Inputs &in, uint32_t bits);
  void lock_set(bool lock = true);
  void decode_active();
  bool table_ordered(const uint32_t *words) const;
  void raise_event(int source, unsigned code, unsigned data, uint64_t ts, uint32_t status_bits);
  uint32_t live_word(uint32_t &mask) const;
  void start_decision(const Inputs &in, bool period, bool cap);
  std::array<unsigned, kPredStates> table_ratios() const;
  void pred_window(unsigned pstate);
  void apb_write(const Inputs &in);
  void event_log_step(const Inputs &in, bool pop);
  unsigned vmax_ceiling() const;
  void borrow_reset();
  void borrow_step(const Inputs &in, Outputs &next, bool cap, bool restart, bool boundary);
  unsigned borrow_judge(bool restart);
  void seq_reset();
  void seq_report(int check, int64_t expected, int64_t seen);
  void seq_observe(const Inputs &in);
  void seq_decide(const Outputs &next, unsigned level_now, bool brake_now);
  void seq_start(unsigned target);
  void seq_latch(unsigned target, unsigned trim);
  unsigned seq_maxratio(const std::array<PstateEntry, kNumPstate> &table, unsigned vid) const;
  unsigned seq_maxratio_trimmed(unsigned vid) const;
  bool trim_commit_ok(const std::array<uint32_t, kShadowWords> &words) const;

  Outputs out_;
  uint64_t cycle_ = 0;
  HintModel hint_;
  TrimModel trim_;
  VisitModel visit_;

  // configuration
  std::array<uint32_t, kShadowWords> shadow_{};
  std::array<uint32_t, kShadowWords> active_{};
  std::array<PstateEntry, kNumPstate> table_{};
  EstConfig est_cfg_{};
  bool commit_req_ = false;
  bool hist_freeze_ = false;
  unsigned period_shadow_ = 4;
  unsigned period_act_ = 4;

  // timebase
  bool aligned_ = false;
  bool free_start_pending_ = false;
  uint64_t s0_ = 0;
  unsigned grid_pos_ = 0;
  unsigned period_step_ = 0;
  unsigned cap_step_ = 0;
  unsigned window_pos_ = 0;
  bool boundary_now_ = false;
  uint64_t last_boundary_ = 0;
  unsigned loads_ = 0;

  // decision path
  Bins bins_;
  unsigned prop_ = 2, prop_reason_ = ALB_RSN_POLICY, prop_throttle_ = 0;
  int held_raise_ = 0;
  Predictor pred_;
  PredCapState pred_cap_;
  bool pred_started_ = false;
  int32_t pred_corr_visible_ = 0;  // I at the start of the cycle, before a write-back in it
  Decision decision_;
  int decision_age_ = -1;
  bool tel_pending_ = false;
  uint64_t tel_due_ = 0;
  Decision tel_decision_;

  // budget
  uint32_t budget_pending_ = 0xFFFFF;
  uint32_t budget_active_ = 0xFFFFF;
  bool budget_written_ = false;  // a transfer set the pending budget since reset
  bool alloc_from_transfer_ = false;

  // budget borrowing
  uint32_t budget_eff_ = 0xFFFFF;
  Lease lease_;
  bool taking_part_ = false;
  unsigned cap_pos_ = 0;  // cycles since the latest cap tick
  unsigned tick_count_ = 0;  // cap ticks since the latest sync
  bool cap_seen_ = false;  // command reason CAP since the last exchange sample
  struct Exchange {
    bool live = false;
    unsigned tag = 0;
    bool borrower = false;
    std::array<bool, kNumSide> side_en{};
    unsigned request = 0;
    unsigned surplus = 0;
    std::array<bool, kNumSide> req_seen{};
    std::array<unsigned, kNumSide> req_amount{};
    std::array<bool, kNumSide> grant_seen{};
    Lease next;
    std::array<bool, kNumSide> clean{};
  } xchg_;
  std::array<unsigned, kNumSide> link_drops_{};
  std::array<bool, kNumSide> link_err_armed_{};
  std::array<uint32_t, kNumSide> link_held_{};  // i_link of the previous cycle, judged in this one
  unsigned link_held_to_tick_ = 0;  // cycles from that port cycle to the cap tick

  // estimator
  std::array<unsigned, kNumEvent> counts_{};
  bool est_result_pending_ = false;
  EstResult est_next_{};
  uint32_t ewma_p10_ = 0, ewma_p100_ = 0, ewma_p1ms_ = 0, ewma_util_ = 0;
  uint32_t p1us_ = 0, p10_ = 0, p100_ = 0, p1ms_ = 0, util_ = 0;
  bool peak_update_ = false;
  // 100 us boxcar: block sums of ten windows, the window count since S0 and the pending P100B
  std::array<uint32_t, kBoxBlocks> block_sums_{};
  unsigned block_slot_ = 0;  // slot of the next block sum
  uint32_t block_acc_ = 0;  // P1us of the block's windows so far
  uint64_t windows_closed_ = 0;  // windows closed since S0 (k of the next result is this - 1)
  bool box_pending_ = false;
  uint64_t box_due_ = 0;
  uint32_t box_next_ = 0;
  uint32_t p100b_ = 0;

  // thermal
  bool therm_outstanding_ = false;
  unsigned temp_ = 0;
  bool temp_since_boundary_ = false;
  unsigned stale_count_ = 0;
  bool trip_ = false, throttle_ = false;

  // limits
  unsigned limit_active_ = 0;
  std::array<unsigned, 8> limit_ceiling_{};
  bool brake_sync1_ = false, brake_sync2_ = false;
  unsigned ilim_count_ = 0;
  unsigned vmax_ceiling_ = 15;
  bool peak_active_ = false;

  // droop
  std::array<uint32_t, kNumMargin> code_reg_{};
  unsigned droop_level_ = 0, droop_level_prev_ = 0, droop_hold_ = 0;
  bool vtrans_ = false;
  bool vtrans_end_ = false;
  unsigned vtrans_tag_ = 0;
  uint64_t vtrans_deadline_ = 0;
  unsigned settled_vid_ = 0;
  unsigned requested_vid_ = 0;
  bool boot_wait_ = true;

  // patch
  std::array<std::array<uint8_t, 4096>, 2> bank_{};
  unsigned patch_addr_ = 0, patch_lane_ = 0;
  std::array<uint32_t, 4> patch_word_{};
  unsigned patch_state_ = 0;
  bool patch_active_ = false;
  unsigned active_bank_ = 1;
  bool fallback_ = false;
  bool check_ok_ = false, check_fail_ = false;
  uint64_t arm_cycle_ = 0;
  uint32_t patch_crc_ = 0, patch_crc_calc_ = 0;
  std::array<std::array<bool, 256>, 2> word_loaded_{};  // words written since construction, per bank
  uint64_t bank_write_cycle_ = 0;
  unsigned bank_write_bank_ = 0, bank_write_addr_ = 0;
  bool crc_known_ = true;  // the last check read a bank loaded in full
  unsigned tel_drops_ = 0;

  // authentication
  bool strap_ = false;  // i_auth_required of the previous cycle
  uint32_t fuse_floor_ = 0;  // i_auth_floor of the previous cycle
  bool key_valid_seen_ = false;
  bool auth_lock_ = false;
  uint32_t auth_floor_ = 0;
  uint32_t patch_version_ = 0;
  std::array<uint32_t, 8> patch_tag_{};
  bool tag_check_ = false;  // the check or switch under way includes a tag check
  bool check_crc_match_ = false;
  uint32_t request_bits_ = 0;  // PATCH_CTRL bits accepted in the cycle being stepped
  bool lock_request_ = false;  // LOCK written in the cycle being stepped
  bool strap_rise_ = false;  // i_auth_required rose in the cycle being stepped
  bool tag_running_ = false;  // engine start to result
  Digest tag_calc_{};
  bool tag_key_valid_ = false;  // i_auth_key_valid in the start cycle
  bool auth_flag_ = false;  // the active bank switched in after a passing tag check
  unsigned auth_last_ = 0;  // last tag result: 0 none, 1 pass, 2 fail
  unsigned auth_reason_ = 0;
  unsigned auth_fail_count_ = 0;

  // events
  std::vector<std::array<unsigned, 4>> next_cycle_events_;  // source, code, data, status bits
  std::vector<std::array<unsigned, 3>> policy_due_;  // code, data, status bits
  std::vector<std::pair<int, EventRecord>> stamped_;  // events stamped in the current cycle
  std::array<std::deque<EventRecord>, kNumSource> pend_;
  unsigned drops_since_overflow_ = 0;
  bool epoch_due_ = false;
  uint64_t epoch_ = 0;  // i_gtime[63:40] of the EPOCH record due
  uint64_t epoch_seen_ = 0;  // i_gtime[63:40] of the previous cycle
  bool first_cycle_ = true;  // the current cycle is the first after reset
  bool ram_fetch_ = false;  // the FIFO's RAM fetches the next record for EVT_LO in this cycle
  uint32_t evt_high_ = 0;

  // estimator window waiting for the configuration of its closing cycle
  bool window_closed_ = false;
  EstWindow window_{};
  unsigned window_pstate_ = 0;
  uint64_t est_due_ = 0;
  unsigned est_k_[4] = {};
  unsigned est_m_[4] = {};

  // status, interrupt and histograms
  uint32_t status_ = 0;
  uint32_t status_set_ = 0;
  uint32_t status_clear_ = 0;
  uint32_t irq_en_ = 0;
  std::array<uint64_t, kHistBins> hist_{};
  std::array<bool, kHistBins> hist_ovf_{};
  bool hist_clear_ = false;
  unsigned instance_id_ = 0;
  unsigned settled_seen_ = 0;
  unsigned settled_prev_ = 0;
  unsigned tick_ceiling_ = 15;  // a cap tick's new ceiling, shown in LIVE from B+10 to B+15
  uint64_t tick_ceiling_end_ = 0;
  bool tick_ceiling_shown_ = false;

  // lock timeout, from the observed FLL handshake
  bool lock_wait_ = false;
  unsigned lock_tag_ = 0;
  uint64_t lock_deadline_ = 0;
  bool lock_tmo_next_ = false;
  bool therm_lost_next_ = false;

  // sequencer prediction
  bool seq_predict_ = false;
  unsigned seq_steps_ = 0;  // kept across resets
  std::array<PstateEntry, kNumPstate> seq_table_{};
  unsigned brake_ratio_ = 50;  // from the table copy and BRAKE_PSTATE of the previous cycle
  // ports predicted for the current cycle
  bool fll_req_ = false, reg_req_ = false;
  unsigned req_ratio_ = 50;
  unsigned fll_tag_ = 0, reg_tag_ = 0;
  bool gate_ = true, retain_ = true;
  unsigned settled_p_ = 0;
  // transition, adoption and handshake waits
  bool busy_ = false;
  unsigned target_ = 0;
  PstateEntry target_entry_{};
  bool adopt_run_ = false;
  bool adopt_pending_ = false;
  uint64_t adopt_from_ = 0;  // first cycle in which a pending adoption counts
  bool start_due_ = false;  // the brake acted while idle, so a transition starts in the next idle cycle
  enum BootPhase { kBootFirst, kBootDue, kBootSecond, kBootDone };
  BootPhase boot_phase_ = kBootFirst;  // P0's ratio is requested twice before any step
  bool lock_open_ = false;
  uint64_t lock_start_ = 0;
  bool lock_now_ = false;  // a lock with the current tag arrives in the current cycle
  bool settle_open_ = false;
  uint64_t settle_start_ = 0;
  uint64_t settle_length_ = 0;
  bool settle_end_ = false;  // the open settle wait ends in the current cycle
  unsigned settled_visible_ = 0;  // settled P-state of the cycle being stepped

  // Vmin trim
  std::array<unsigned, kNumPstate> trim_now_{};  // requested trims visible in the cycle being stepped
  std::array<unsigned, kNumPstate> force_{};     // trims in force
  unsigned seq_u_ = 0;                           // trim latched by the transition
  bool adopt_copy_ = false;                      // the adoption copied the table in this cycle
  bool rise_slot_ = false;                       // this cycle is B+16 of a cap tick not abandoned
  bool rise_slot_next_ = false;
  struct TrimLatch {
    bool valid = false;
    std::array<TrimFactors, kNumPstate> factor{};
    std::array<unsigned, kNumPstate> g{};
  };
  TrimLatch est_latch_;  // latched at the start of the window being counted
  TrimLatch est_table_latch_;  // requested trims of the same cycle, for the table
  unsigned est_v2_used_ = 0, est_vleak_used_ = 0;
};

// CHECKERS SHARED BY THE TESTBENCH AND THE HARNESS
// Name of a sequencer check, for failure messages
const char *seq_check_name(int check);

// One disagreement with the model
struct Finding {
  std::string what;
  int64_t expected;
  int64_t seen;
};

// Records popped through EVT_LO and the EVT_HI reads, against the model's FIFO
class LogChecker {
 public:
  // Read data of EVT_LO and EVT_HI, before the model steps past the read
  void read_lo(const Model &model, uint32_t lo, std::vector<Finding> &found);
  void read_hi(const Model &model, uint32_t hi, std::vector<Finding> &found);
  unsigned records() const { return records_; }
  unsigned sequencer_records() const { return sequencer_records_; }

 private:
  unsigned records_ = 0;
  unsigned sequencer_records_ = 0;
};

}  // namespace alb

#endif
