#ifndef ALB_MODEL_TRIM_H
#define ALB_MODEL_TRIM_H

#include <array>
#include <cstdint>

#include "alb_pcu_regs.h"

namespace alb {

// VMIN TRIM CONSTANTS
constexpr unsigned kTrimStates = 16;
constexpr unsigned kTrimCounters = ALB_N_TRIM_CNT;
constexpr uint64_t kTrimCountMax = (1ull << 48) - 1;
constexpr unsigned kTrimCleanMax = 255;
constexpr unsigned kTrimBlankRing = 16;  // TRIM_BLANK is at most 15 windows
constexpr unsigned kTrimStay = 10;       // cap ticks at a held state before it may rise

// Reset TRIM_RSQ and TRIM_LR of P2 to P15 (entries 0 and 1 unused)
extern const uint32_t kTrimRsqReset[kTrimStates];
extern const uint32_t kTrimLrReset[kTrimStates];

// Rise law. released selects the rule of release 1.5 for sweep comparisons: a rise at any cap tick,
// no adjacency bound, and the prediction table from the trims in force.
struct TrimLaw {
  bool released = false;
};
extern TrimLaw trim_law;

// Active TRIM_CFG, TRIM_CFG2 and TRIM_TARGET, decoded
struct TrimConfig {
  bool enable = false;
  unsigned mask = 0xF, max = 15, backoff = 2, vid_min = 100, clean = 50;
  unsigned blank = 2, up_hyst = 2, temp_band = 160, holdoff = 100;
  std::array<unsigned, 4> target{{26, 26, 26, 26}};
  static TrimConfig decode(uint32_t cfg, uint32_t cfg2, uint32_t target);
};

// Corrected V2 and VLEAK of one state with g steps in force, bit-exact to "Trim correction"
struct TrimFactors {
  unsigned v2 = 0;
  unsigned vleak = 0;
};
TrimFactors trim_correct(unsigned vid, unsigned g, unsigned v2, unsigned vleak, uint32_t rsq, uint32_t lr);
// The same in real arithmetic, for bounds
double trim_v2_double(unsigned vid, unsigned g, unsigned v2);
double trim_vleak_double(unsigned g, unsigned vleak, uint32_t lr);

// Values of one cycle out of reset, as visible in that cycle
struct TrimCycle {
  uint32_t cfg = ALB_TRIM_CFG_RESET, cfg2 = ALB_TRIM_CFG2_RESET, target = ALB_TRIM_TARGET_RESET;
  bool hint_en = false;
  unsigned duty_max = 80;
  bool aligned = false;
  unsigned window_pos = 0;  // 0 in S0+400w
  std::array<uint32_t, 4> code{};  // margin codes presented in this cycle
  unsigned level = 0, level_prev = 0;
  bool pre_stretch = false;
  bool stale = false;
  unsigned temp = 0;
  bool busy = false;
  unsigned target_pstate = 0;  // T
  unsigned settled = 0;
  bool clk_gate = true;
  std::array<unsigned, kTrimStates> vid{};    // VID column of the sequencer's table copy
  std::array<unsigned, kTrimStates> force{};  // trims in force
  bool rise_slot = false;  // B+16 of a cap tick whose decision was not abandoned
  unsigned command = 0;    // o_cmd_pstate
  bool cap = false;        // o_cmd_reason is CAP
  bool adopt = false;      // the sequencer copies an adopted table in this cycle
};

struct TrimResult {
  bool backoff_event = false;  // TRIM_BACKOFF stamped in the next cycle
  unsigned backoff_data = 0;
  bool overflow = false;       // an overflow bit went from 0 to 1
};

// The trim unit, stepped once a cycle after the sequencer has decided. reset() stands for a
// cycle with i_rst_n low.
class TrimModel {
 public:
  TrimModel() { reset(); }
  void reset();
  TrimResult step(const TrimCycle &cycle);

  unsigned req(unsigned k) const { return t_[k & 15]; }
  const std::array<unsigned, kTrimStates> &req_all() const { return t_; }
  unsigned clean_count(unsigned k) const { return n_[k & 15]; }
  unsigned trim_temp(unsigned k) const { return tt_[k & 15]; }
  unsigned holdoff() const { return hold_; }
  unsigned stay() const { return stay_; }
  uint64_t count(unsigned n) const { return count_[n % kTrimCounters]; }
  bool overflow(unsigned n) const { return overflow_[n % kTrimCounters]; }
  bool freeze() const { return freeze_; }
  // Smallest headroom of the latest closed window, and whether that window was at a state
  int last_headroom() const { return last_headroom_; }
  int last_window_state() const { return last_state_; }

  // Register reads, given the trims in force of the read cycle
  static bool owns(unsigned addr);
  uint32_t read(unsigned addr, const std::array<unsigned, kTrimStates> &force) const;
  // CTRL write in the current cycle: the freeze shows from the next one, the clear zeroes the
  // counters after the increments of this cycle
  void ctrl_write(uint32_t bits, unsigned strb);

  void deposit(unsigned n, uint64_t value) { count_[n % kTrimCounters] = value & kTrimCountMax; }

 private:
  bool increment(unsigned n);
  static int headroom(const std::array<uint32_t, 4> &code, const TrimConfig &config);

  std::array<unsigned, kTrimStates> t_{};
  std::array<unsigned, kTrimStates> n_{};
  std::array<unsigned, kTrimStates> tt_{};
  unsigned stay_ = 0;        // rise slots in a row at one settled state, 0 after a rise
  unsigned stay_state_ = 0;  // settled state of the latest rise slot
  unsigned hold_ = 0;
  bool hint_en_prev_ = false;
  unsigned duty_prev_ = 80;

  // window accumulators: the per-cycle conditions of the cycles seen so far, and the headroom of
  // their codes, which arrive one cycle later
  struct Window {
    bool live = false;
    bool enable = true;
    bool state_same = true;
    unsigned state = 0;
    bool gate_low = true;
    bool busy = false;
    bool quiet = true;
    int headroom = 1 << 20;
  };
  Window window_;
  Window closed_;
  bool verdict_due_ = false;
  std::array<bool, kTrimBlankRing> busy_ring_{};  // busy flags of the latest windows, newest first
  std::array<uint32_t, 4> code_prev_{};
  bool code_prev_in_window_ = false;
  int last_headroom_ = 0;
  int last_state_ = -1;

  bool freeze_ = false;
  bool freeze_next_ = false;
  bool clear_ = false;
  std::array<uint64_t, kTrimCounters> count_{};
  std::array<bool, kTrimCounters> overflow_{};
};

}  // namespace alb

#endif
