#ifndef ALB_MODEL_H
#define ALB_MODEL_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "alb_model_hint.h"
#include "alb_pcu_regs.h"

namespace alb {

// CONSTANTS
constexpr int kGridCycles = 1000;
constexpr int kWindowCycles = 400;
constexpr int kCapTickSteps = 4;
constexpr int kEstLatency = 64;
constexpr int kCrcCheckCycles = 264;
constexpr int kNumPstate = 16;
constexpr int kNumEvent = 32;
constexpr int kNumMargin = 4;
constexpr int kNumSource = 11;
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
  kSrcHint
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
};

// Fixed-point window power, bit-exact to the specification
EstResult est_window_fixed(const EstConfig &config, const EstWindow &window);
uint32_t ewma_step(uint32_t state, uint32_t input, unsigned shift, unsigned state_bits);

// Double-precision references for bounds
double est_window_double(const EstConfig &config, const EstWindow &window);

struct CapConfig {
  bool enable;
  int kp, ki;
  unsigned eshift;
};

struct CapState {
  uint32_t integrator = 0xF0000;
  unsigned dither = 0;
  bool sat_hi = false;
  bool sat_lo = false;
  unsigned base = 15;
  unsigned ceiling = 15;
};

// One PI step from the command and its reason in cycle B
CapState cap_step(const CapState &state, const CapConfig &config, int32_t error, unsigned cmd,
                  unsigned reason);
// Unsaturated real-valued ceiling for bounds
double cap_step_double(double &integrator, const CapConfig &config, double error);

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
  uint64_t ts_last = 0;  // latest allowed stamp where the specification leaves a window
  bool any_data = false;  // data not fixed by the specification
  bool optional = false;  // logged or not, depending on a latency the specification leaves open
  uint64_t queued = 0;     // cycle in which the event entered its pending queue
};

// Sequencer actions seen on the ports
enum SeqAction { kActNone, kActFll, kActReg, kActGate, kActRetain, kActDone };

struct SeqExpect {
  int kind = kActNone;
  unsigned value = 0;
  uint64_t earliest = 0;
  uint64_t latest = 0;
  bool reported = false;
};

// Kinds of sequencer mismatch, named by the testbench
enum SeqCheck {
  kChkFllTag,
  kChkFllUnexpected,
  kChkBrakeMissing,
  kChkRetryMissing,
  kChkRegTag,
  kChkRegUnexpected,
  kChkRegAtSettleEnd,
  kChkGateUnexpected,
  kChkRetainUnexpected,
  kChkSettledUnexpected,
  kChkOverdue,
  kChkRaiseWithheld,
  kChkFllRatio,
  kChkRegVid,
  kChkFllTagHeld,
  kChkRegTagHeld,
  kChkRatioBound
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
  CapState cap_state;
  unsigned ceiling = 15;
  unsigned value = 2, reason = 0;
  uint64_t ts = 0;
  unsigned temp = 0;
  uint32_t p100 = 0, budget = 0;
  uint32_t alloc = 0;
  unsigned g_in = 0, g_out = 0;
  bool parity_event = false;
  unsigned index = 0;
};

class Model {
 public:
  Model();
  void reset();

  // Outputs shown in the current cycle
  const Outputs &outputs() const { return out_; }
  // Expected result of an APB access whose access phase is the current cycle
  ReadResult apb_peek(unsigned addr, bool write, uint32_t wdata, unsigned strb) const;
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
  unsigned fifo_count() const { return fifo_count_; }
  bool log_exact() const { return log_exact_; }
  // Voltage-transition flag of the latest stepped cycle, and whether its settle wait goes on
  bool vtrans() const { return vtrans_; }
  bool settle_pending() const { return vtrans_ && !vtrans_end_; }
  // Declares the FIFO empty and every record accounted for, after the testbench drained it
  void log_sync();
  // Predicts the sequencer from the command stream instead of taking its ports as observed
  void set_sequencer_prediction(bool on) { seq_predict_ = on; }
  bool sequencer_prediction() const { return seq_predict_; }
  unsigned settled_pstate() const { return settled_p_; }
  bool sequencer_busy() const { return busy_; }
  // Sequencer port steps that matched the prediction
  unsigned sequencer_steps() const { return seq_steps_; }
  // Predicted records not yet read, leaving out optional ones
  unsigned events_pending() const;
  // Expected record of one class (sequencer or other) that a read record matches, else the oldest
  // of that class, removed from the list
  bool pop_event(bool sequencer, unsigned code, unsigned data, unsigned ts_low, EventRecord &record);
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

  // Counter start values that a test deposits into the design, mirrored here
  void deposit_hist(unsigned bin, uint64_t count) { hist_[bin % kHistBins] = count & kHistMax; }
  void deposit_evt_drops(unsigned total, unsigned since_overflow) {
    evt_drops = total & 0xFFFF;
    drops_since_overflow_ = since_overflow & 0xFFFF;
  }
  void deposit_tel_drops(unsigned drops) { tel_drops_ = drops & 0xFF; }
  void deposit_hint(unsigned counter, uint64_t count) { hint_.deposit(counter, count); }

  // Event log, in the order the FIFO holds it (sequencer events only when predicted)
  std::deque<EventRecord> expected_events;
  unsigned evt_drops = 0;
  // Sequencer disagreements found in the latest steps, oldest first
  std::deque<SeqMismatch> seq_mismatches;

 private:
  // helpers
  void reset_config();
  void decode_active();
  bool table_ordered(const uint32_t *words) const;
  void raise_event(int source, unsigned code, unsigned data, uint64_t ts, uint32_t status_bits);
  void queue_event(int source, const EventRecord &record);
  void drop_event();
  uint32_t live_word(uint32_t &mask) const;
  void start_decision(const Inputs &in, bool period, bool cap);
  void apb_write(const Inputs &in);
  void event_log_step(const Inputs &in);
  unsigned vmax_ceiling() const;
  void borrow_reset();
  void borrow_step(const Inputs &in, Outputs &next, bool cap, bool restart, bool boundary);
  unsigned borrow_judge(bool restart);
  void seq_reset();
  void seq_report(int check, int64_t expected, int64_t seen);
  void seq_observe(const Inputs &in);
  void seq_decide(const Inputs &in, const Outputs &next, unsigned level_now, bool brake_now);
  void seq_start(unsigned target);
  void seq_event(int source, unsigned code, unsigned data, uint64_t first, uint64_t last, bool any_data,
                 bool optional);
  void seq_make_optional(unsigned code, uint64_t first);
  int seq_accepts(int kind, unsigned value) const;
  void seq_after_stale();
  unsigned seq_maxratio(const std::array<PstateEntry, kNumPstate> &table, unsigned vid) const;
  bool seq_quiet() const;

  Outputs out_;
  uint64_t cycle_ = 0;
  HintModel hint_;

  // configuration
  std::array<uint32_t, 128> shadow_{};
  std::array<uint32_t, 128> active_{};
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
  CapState cap_;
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
  std::array<std::array<bool, 256>, 2> word_loaded_{};  // words written since reset, per bank
  bool crc_known_ = true;  // the last check read a bank loaded in full
  unsigned tel_drops_ = 0;

  // events
  std::vector<std::array<unsigned, 4>> next_cycle_events_;  // source, code, data, status bits
  std::array<std::deque<EventRecord>, kNumSource> pend_;
  std::array<EventRecord, kNumSource> waiting_{};  // event of this cycle that met a full queue
  std::array<bool, kNumSource> waiting_valid_{};
  unsigned fifo_count_ = 0;
  unsigned drops_since_overflow_ = 0;
  bool epoch_pending_ = false;
  uint64_t epoch_ = 0;
  bool epoch_valid_ = false;
  bool log_exact_ = true;  // no unpredicted sequencer record can be in the FIFO

  // estimator window waiting for the configuration of its closing cycle
  bool window_closed_ = false;
  EstWindow window_{};
  unsigned window_pstate_ = 0;
  uint64_t est_due_ = 0;
  unsigned est_k_[4] = {};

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
  uint64_t cap_tick_cycle_ = 0;
  bool cap_tick_seen_ = false;

  // lock timeout, from the observed FLL handshake
  bool lock_wait_ = false;
  unsigned lock_tag_ = 0;
  uint64_t lock_deadline_ = 0;
  bool lock_tmo_next_ = false;
  bool therm_lost_next_ = false;

  // sequencer prediction
  bool seq_predict_ = false;
  uint64_t stamp_offset_ = 0;  // i_gtime minus the cycle count, to stamp sequencer events
  unsigned seq_steps_ = 0;  // kept across resets
  std::array<PstateEntry, kNumPstate> seq_table_{};
  unsigned brake_ratio_ = 50;  // from the table copy and BRAKE_PSTATE of the previous cycle
  unsigned req_ratio_ = 50;
  unsigned fll_tag_ = 0, reg_tag_ = 0;
  bool gate_ = true, retain_ = true;
  unsigned settled_p_ = 0;
  bool busy_ = false;
  bool booting_ = true;
  unsigned target_ = 0;
  PstateEntry target_entry_{};
  enum Wait { kWaitNone, kWaitLock, kWaitSettle };
  int wait_ = kWaitNone;
  int adopt_ = 0;  // 1 while the ratio drop before a table copy waits for lock
  bool held_ = false;  // a raise held at step 6
  bool raise_allowed_ = false;  // step 6 allowed in the previous cycle
  uint64_t brake_due_ = 0, retry_due_ = 0;
  unsigned brake_due_ratio_ = 0;
  unsigned slack_ = 0;
  SeqExpect expect_, expect_prev_;
  uint64_t count_uncertain_until_ = 0;
  unsigned settled_visible_ = 0;  // settled P-state of the cycle being stepped
  uint64_t boot_redirect_from_ = 0;
  uint64_t unseen_until_ = 0;  // end of the window of the latest step that shows on no port
  uint64_t quiet_done_ = 0;
  uint64_t last_redirect_ = 0;  // first allowed stamp of the latest redirect
  bool drops_uncertain_ = false;  // the drop count depends on a stamp inside a window
  uint64_t seq_window_end_ = 0;  // stamp of a completion that left the settled P-state as it was  // first cycle of a command below the boot target during the boot lock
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

// Records popped through EVT_LO and the following EVT_HI, against the model's log. Sequencer
// records are matched apart from the others, because some of their stamps have a window.
class LogChecker {
 public:
  // Read data of EVT_LO, before the model steps past the read
  void read_lo(Model &model, uint32_t lo, std::vector<Finding> &found);
  void read_hi(uint32_t hi, std::vector<Finding> &found);
  // A reset cycle returns EVT_HI to its reset value
  void reset() { hi_expect_ = 0; }
  unsigned records() const { return records_; }
  unsigned sequencer_records() const { return sequencer_records_; }

 private:
  int64_t hi_expect_ = -1;
  unsigned records_ = 0;
  unsigned sequencer_records_ = 0;
};

}  // namespace alb

#endif
