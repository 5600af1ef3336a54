#ifndef ALB_MODEL_PRED_H
#define ALB_MODEL_PRED_H

#include <array>
#include <cstdint>
#include <deque>

namespace alb {

// PREDICTION CONSTANTS
constexpr unsigned kPredStates = 16;
constexpr unsigned kRecipCycles = 17;                      // per state on the divider
constexpr unsigned kRecipRun = kPredStates * kRecipCycles;  // divider run, start to RR in use
constexpr int kPredMoveLatency = 192;                       // window end to the table in use
constexpr int kPredBoxLatency = 72;                         // window end to PPB, as P100B
constexpr unsigned kCorrFraction = 8;                       // fraction bits of I
constexpr unsigned kCorrClampShift = 3;                     // |I| <= E / 8

// Busy share
constexpr unsigned kIdleLowBusy = 400;      // idle: work pending in no cycle
constexpr unsigned kIdleLowReleased = 200;  // release 1.5
constexpr uint32_t kBusyOne = 32768;        // U = 1.0, UQ1.15
constexpr uint32_t kBusyScale = 8389;       // v = BS x 8389 / 2^10
constexpr unsigned kBusyShift = 3;          // PRED_BUSY_SHIFT
constexpr unsigned kBusyJump = 2;           // PRED_BUSY_JUMP
constexpr unsigned kBusyJumpReleased = 3;   // PRED_BUSY_JUMP before groups
constexpr unsigned kBlockWindows = 10;

// Groups and the block error
constexpr unsigned kGroupWindows = 10;  // windows 10g to 10g + 9, as the cap ticks from S0
constexpr unsigned kGroupMin = 3;       // windows of one state that a group needs to enter
constexpr unsigned kBlockErrorShift = 4;  // EB = (block sum of x - block sum of P1us) / 16

// Registers of the prediction
constexpr unsigned kCapCorrAddr = 0x074;  // CAP_CORR, I
constexpr unsigned kPredAddr = 0x780;     // PRED(q) at kPredAddr + 4q, PP[q]
constexpr uint32_t kCapStateValid = 1u << 12;

// Arithmetic of the table, bit-exact
uint32_t pred_recip(unsigned ratio);                // RR = min(floor(2^22 / ratio), 65535)
uint32_t pred_factor(unsigned ratio, unsigned v2);  // F = floor((ratio x V2' + 2^9) / 2^10), 16 bits
uint32_t pred_window_activity(uint32_t s, uint32_t rr);
uint32_t pred_ewma(uint32_t state, uint32_t input, unsigned shift);
uint32_t pred_busy_activity(uint32_t a, unsigned busy);  // ab = min(floor(a x 400 / busy), 2^24-1)
uint32_t pred_busy_sample(uint32_t block_busy);           // v = min(floor(BS x 8389 / 2^10), 32768)
// Next U from a counting block; jump is set when U loads v
uint32_t pred_busy_step(uint32_t u, uint32_t v, bool first, bool *jump);
uint32_t pred_busy_factor(uint32_t f, uint32_t u);        // FU = floor(F x U / 2^15)
uint32_t pred_power(uint32_t a, uint32_t f, uint32_t lt, uint32_t vleak, bool dynamic);
// Count of upper ticks out of ten by ten compares
unsigned pred_count(uint32_t e_eff, uint32_t low, uint32_t high);

struct PredTable {
  std::array<uint32_t, kPredStates> pp{};
  bool valid = false;
};

// Cap state of the predicted-power law
struct PredCapState {
  int32_t corr = 0;  // I, signed mW with kCorrFraction fraction bits
  unsigned lo = 15, n = 0, j = 0;
  unsigned ceiling = 15;
  uint32_t e_eff = 0;  // E' of the latest tick
  int32_t error = 0;   // PPB - P100B of the latest tick, saturated to 16 bits
  uint32_t word() const { return (lo & 15) | ((n & 15) << 4) | ((j & 15) << 8); }
};

struct PredCapConfig {
  bool enable = true;
  int kp = 0, ki = 0;
  unsigned eshift = 0;
};

// One cap tick from the snapshot of B, with e = PPB - P100B saturated
PredCapState pred_cap_step(const PredCapState &state, const PredCapConfig &config, uint32_t budget,
                           const PredTable &table, uint32_t ppb, uint32_t p100b);
// One cap tick with e given (the block error EB of the estimator, saturated here to 16 bits)
PredCapState pred_cap_step_error(const PredCapState &state, const PredCapConfig &config, uint32_t budget,
                                 const PredTable &table, int64_t error);
// EB of a block: (sum of x - sum of P1us) / 2^kBlockErrorShift, rounded toward minus infinity
int32_t pred_block_error(uint32_t x_sum, uint32_t p_sum);

// One window's estimate as the estimator forms it in S0+400(k+1)
struct PredWindow {
  uint64_t cycle = 0;
  uint64_t index = 0;  // k
  uint32_t s = 0, lt = 0, p1us = 0;
  unsigned pstate = 0;
  unsigned k_act = 0;
  uint32_t act_init = 0;  // PRED_CFG.ACT_INIT visible in the cycle
  int32_t corr = 0;       // I visible in the cycle
  std::array<unsigned, kPredStates> ratio{}, v2{}, vleak{};  // factors of window k for each state
};

// The specified law is the per-state activity with idle windows, a hold of five windows, the
// activity per busy cycle and the busy share U. A used window (steady, clean, and with idle_rule set
// not idle) enters only after hold further windows that are each clean and, with idle_rule set, not
// idle. It updates the single activity and A[p] of its state with ab = a x 400 / busy, and clears
// p's age. Ages rise at every block end and saturate at fresh + 1; a state is fresh while its age is
// at most fresh. A stale state takes the A of the nearest fresh state, the lower one on a tie, and
// with no state fresh every state takes the single activity, which is ACT_INIT until a window has
// entered. A window that enters at a fresh p and moves A[p] by more than band / 256 of its old value
// ends the freshness of every other fresh state. A window is idle with work pending low in at least
// idle_low of its cycles, and a stretched window k is clean if one of windows k - stretch_quiet - 1
// to k - 2 was stretched. Every table factor F is scaled by U, and PPB takes PP from the copy of the
// latest cap tick. Windows that enter are summed per group (windows 10g to 10g + 9 of one state),
// and a group of at least kGroupMin windows enters A and A[p] one window end after its last window
// could have entered, with ab = (sum of a) x 400 / (sum of busy). The cap's e is the newest block's
// error EB, (sum of x - sum of P1us) / 16, and U loads v when they differ by more than U / 4. A
// group that enters at a stale p loads A[p], as the first group at p does.
// Sweep options: group clear enters every window on its own and block_error clear takes e = PPB -
// P100B, with busy_jump 3 the law before groups; busy clear is the law of release 1.5 (idle_low 200, the activity per window, U
// held at 1.0, PPB from the live table); per_state clear predicts every state from the single
// activity; idle_rule clear with hold 1 is the law of release 1.4; idle_box_measured enters a steady
// idle window's P1us in PPB; scale multiplies the other fresh states' A by the present state's
// change instead of ending their freshness; reload clear averages a stale p's old A[p] with the entry.
// skip_after_idle keeps the window that follows an idle one out of the used windows, without
// dropping held ones. stretch_max is the number of stretched cycles that a window may hold and still
// be clean whatever came before it. clamp_shift bounds I to E / 2^clamp_shift.
struct PredLaw {
  bool busy = true;
  bool per_state = true;
  unsigned fresh = 20;
  unsigned band = 32;
  unsigned hold = 5;
  bool idle_rule = true;
  unsigned idle_low = kIdleLowBusy;
  bool skip_after_idle = true;
  bool idle_box_measured = false;
  bool scale = false;
  bool reload = true;
  unsigned stretch_max = 0;
  unsigned stretch_quiet = 5;
  unsigned clamp_shift = kCorrClampShift;
  bool group = true;        // the activity enters per group of ten windows, else per window
  bool block_error = true;  // e is the block error EB, else PPB - P100B
  unsigned busy_jump = kBusyJump;
  unsigned group_min = kGroupMin;
};
void pred_set_law(const PredLaw &law);  // for predictors reset after the call
const PredLaw &pred_law();

constexpr unsigned kPredSourceSingle = kPredStates;  // a_q from the single activity
constexpr uint32_t kActInitReset = 48000;            // PRED_CFG reset, ACT_INIT
constexpr unsigned kPredCfgAddr = 0x0F4;             // PRED_CFG

// What the double-precision model needs of one window end and one table. Fields describe the
// latest window end (cycle), and the entering window is the one held back since hold window ends.
struct PredTrace {
  uint64_t cycle = 0;  // the latest window end
  uint64_t index = 0;  // k of the window that closed there

  // The window that closed
  bool steady = false, clean = false, idle = false, used = false;
  unsigned stretched = 0, low = 0;  // cycles stretched and with work pending low
  unsigned busy = 0;                // cycles with work pending, busy_k
  bool dropped = false;       // held-back windows were dropped because this one was stretched or idle
  unsigned dropped_count = 0;
  unsigned held = 0;            // windows held back after this window end
  bool box_stretched = false;  // this window held a stretch and entered PPB as predicted
  bool box_measured = false;   // this window was steady and idle and entered PPB as measured
  bool box_predicted = false;  // this window entered PPB as predicted
  uint32_t box_pp = 0;         // PP[p] that it took, from the cap tick's copy under the busy law
  uint32_t x = 0;              // what it entered in PPB

  // The window that entered the activity at this window end
  bool window_used = false;  // a window entered
  uint64_t entered_index = 0;
  uint32_t s = 0, rr = 0, a_window = 0;
  unsigned busy_window = 0;  // busy cycles of the entering window
  uint32_t a_busy = 0;       // its activity per busy cycle, which entered A and A[p]
  unsigned ratio = 0;
  bool first = false;  // it loaded the single activity
  unsigned state = 0;
  bool state_loaded = false;  // A[state] loaded from the window, not averaged
  bool state_was_fresh = false;
  uint32_t a_state = 0;       // A[state] after it, integer part
  uint32_t changed = 0;       // states whose freshness it ended (or whose A it scaled)

  // Groups. A group that entered sets window_used and the fields above, with entered_index its
  // first window, a_window the sum of a, busy_window the sum of busy and a_busy its activity per busy
  // cycle (s, rr and ratio are 0). The window that entered at this window end under the group law is
  // added to its group's sums and described by the acc_ fields.
  bool group_entered = false;
  unsigned group_count = 0;      // windows of the group that entered
  bool accumulated = false;      // a window was added to its group's sums
  bool group_restarted = false;  // the add emptied sums of another group or state first
  uint64_t acc_index = 0;
  uint32_t acc_s = 0, acc_rr = 0, acc_a = 0;
  unsigned acc_ratio = 0, acc_busy = 0, acc_state = 0, acc_count = 0;

  // Ages after this window end's updates, and whether a block ended
  bool block_end = false;

  // Block error at a block end
  int32_t block_error = 0;
  uint32_t block_p1us = 0;  // block sum of P1us

  // Busy share at a block end
  uint32_t block_busy = 0;     // BS
  bool block_counted = false;  // ten windows, none idle
  uint32_t busy_sample = 0;    // v
  bool busy_loaded = false;    // U loaded v (first counting block or a jump)
  uint32_t busy_share = kBusyOne;  // U after this window end, as the table uses it
  std::array<unsigned, kPredStates> age{};

  // The table formed at this window end
  bool formed = false;
  bool from_act_init = false;  // the single activity was ACT_INIT
  uint32_t a = 0, lt = 0;
  std::array<uint32_t, kPredStates> a_q{}, f{}, fu{}, vleak{}, pp{};
  std::array<unsigned, kPredStates> ratio_q{}, v2_q{};
  std::array<unsigned, kPredStates> source{};  // state of each a_q, kPredSourceSingle for the single
};

// Estimator side: used windows, the hold-back queue, activities and ages, RR, the PP table and the
// PPB boxcar
class Predictor {
 public:
  Predictor() { reset(); }
  void reset();
  // Divider run from this cycle; RR is replaced in cycle + kRecipRun - 1
  void start_recip(uint64_t cycle, const std::array<unsigned, kPredStates> &ratio);
  // A table adoption in this cycle: valid clears, a move of this cycle or later is dropped, RR is
  // formed again
  void adopt(uint64_t cycle, const std::array<unsigned, kPredStates> &ratio);
  // Once per aligned cycle, after the window's estimate of the cycle, with the position of the
  // cycle in its window and i_work_pend of the cycle whose events the window counts
  void observe(unsigned window_pos, bool busy, bool gated, bool stretched, unsigned settled, bool work_pend);
  void window(const PredWindow &w);
  // Last call of a cycle: what falls due in it is visible from the next one
  void advance(uint64_t cycle);

  const PredTable &table() const { return table_; }
  // Cap tick in this cycle: PP and the valid bit as visible now, shown from the next cycle
  void snap_tick();
  const PredTable &tick_table() const { return tick_table_; }
  uint32_t busy_share() const { return busy_u_; }
  uint32_t ppb() const { return ppb_; }
  int32_t block_error() const { return block_error_; }  // EB, visible with PPB
  uint32_t activity() const { return act_ >> 8; }
  uint32_t activity_raw() const { return act_; }  // 24.8
  bool entered() const { return act_seen_; }     // a window has entered since reset
  uint64_t entries() const { return entries_; }   // windows entered since reset
  uint32_t state_activity(unsigned q) const { return act_state_[q % kPredStates] >> 8; }
  uint32_t state_activity_raw(unsigned q) const { return act_state_[q % kPredStates]; }
  unsigned age(unsigned q) const { return age_[q % kPredStates]; }
  bool fresh(unsigned q) const;
  unsigned held() const { return static_cast<unsigned>(queue_.size()); }
  bool recip_ready() const { return rr_ready_; }
  uint32_t recip(unsigned q) const { return rr_[q % kPredStates]; }
  const PredTrace &trace() const { return trace_; }

 private:
  // Divider
  std::array<uint32_t, kPredStates> rr_{}, rr_next_{};
  bool rr_ready_ = false, rr_pending_ = false;
  uint64_t rr_due_ = 0;

  // Window qualification
  bool win_held_ = false, win_closed_held_ = false;    // one active state, no transition, ungated
  unsigned win_stretched_ = 0, win_closed_stretched_ = 0;  // stretched cycles
  unsigned win_low_ = 0, win_closed_low_ = 0;              // cycles with work pending low
  bool win_closed_idle_ = false;                       // at least idle_low of them
  bool last_idle_ = false;                             // the window before the closed one was idle
  uint32_t stretch_history_ = 0;                       // bit j: window k - 1 - j held a stretched cycle
  unsigned win_p_ = 0, win_closed_p_ = 0;

  // Used windows held back until hold clean, busy windows follow
  struct Held {
    uint64_t index = 0;
    unsigned p = 0, ratio = 0, remaining = 0;
    uint32_t s = 0, rr = 0, a = 0, ab = 0;
    unsigned busy = 0;
  };
  std::deque<Held> queue_;
  void enter(const Held &h, unsigned shift);
  void add_to_group(const Held &h);
  void close_group(unsigned shift);

  // Group sums: a (28 bits), busy (12 bits) and the count of windows, of one group and state
  uint32_t group_a_ = 0, group_busy_ = 0;
  unsigned group_count_ = 0, group_p_ = 0;
  uint64_t group_id_ = 0;

  // Activity
  uint32_t act_ = 0;  // 24.8
  bool act_seen_ = false;

  // Busy share
  uint32_t busy_u_ = kBusyOne;  // U, UQ1.15
  bool busy_seen_ = false;      // a block has counted since reset
  uint32_t block_busy_ = 0;     // BS so far
  unsigned block_windows_ = 0;
  bool block_idle_ = false;
  uint64_t entries_ = 0;

  // Per-state activity and ages
  int nearest_fresh(unsigned q) const;
  PredLaw law_;
  std::array<uint32_t, kPredStates> act_state_{};  // 24.8
  std::array<bool, kPredStates> state_seen_{};
  std::array<unsigned, kPredStates> age_{};

  // Table
  PredTable table_;
  PredTable tick_table_, tick_next_;  // PT, and the copy of a tick in this cycle
  bool tick_pending_ = false;
  std::array<uint32_t, kPredStates> work_{};
  bool move_pending_ = false;
  uint64_t move_due_ = 0;
  std::array<uint32_t, kPredStates> before_move_{};  // table of the latest move's cycle
  bool moved_ = false;
  uint64_t moved_cycle_ = 0;

  // PPB
  std::array<uint32_t, 10> block_sums_{};
  unsigned block_slot_ = 0;
  uint32_t block_acc_ = 0;
  uint32_t ppb_ = 0, ppb_next_ = 0;
  uint32_t block_p_acc_ = 0;  // sum of P1us of the block so far (24 bits)
  int32_t block_error_ = 0, block_error_next_ = 0;
  bool ppb_pending_ = false;
  uint64_t ppb_due_ = 0;

  PredTrace trace_;
};

// Hand-worked cases of the hold, idle windows, ACT_INIT, ages, the band, the fill, the busy share
// and the cap tick's copy; failures
int pred_selftest();

}  // namespace alb

#endif
