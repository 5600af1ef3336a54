#ifndef ALB_MODEL_HINT_H
#define ALB_MODEL_HINT_H

#include <array>
#include <cstdint>

#include "alb_pcu_regs.h"

namespace alb {

// ISSUE HINT CONSTANTS
constexpr unsigned kHintDelay = 3;  // port to o_pre_stretch
constexpr unsigned kHintAllowCycles = 400;
constexpr unsigned kHintCounters = ALB_N_HINT_CNT;
constexpr uint64_t kHintCountMax = (1ull << 48) - 1;
constexpr unsigned kHintRing = 128;  // longer than the farthest window cycle, 60 after its charge

// Port and register values of one cycle out of reset, as visible in that cycle
struct HintCycle {
  uint32_t hint = 0;         // i_issue_hint, {valid, lead[4:0], step[3:0]}
  uint32_t cfg = 0;          // active HINT_CFG
  uint32_t duty = 0;         // active HINT_DUTY
  bool clk_gate = true;      // o_clk_gate
  unsigned settled = 0;      // o_settled_pstate
  unsigned command = 2;      // o_cmd_pstate
  bool droop_stretch = false;  // o_droop_stretch, droop level 1 or above
};

// What one cycle produced for the rest of the block
struct HintResult {
  bool clip_event = false;   // HINT_CLIP stamped in this cycle
  unsigned clip_data = 0;
  bool overflow = false;     // an overflow bit went from 0 to 1, sets STATUS.HINT_OVF
};

// Outcome of one judged hint
enum HintOutcome { kHintGated, kHintPstate, kHintStep, kHintLate, kHintAbsorbed, kHintClipped, kHintTaken };

// The issue-hint unit, stepped once a cycle. reset() stands for a cycle with i_rst_n low.
class HintModel {
 public:
  HintModel() { reset(); }
  void reset();
  HintResult step(const HintCycle &cycle);

  // o_pre_stretch in the cycle after the latest step
  bool pre_stretch() const { return pre_stretch_; }
  // HINT_STATUS, HINT_CNT_LO and HINT_CNT_HI read in the cycle after the latest step, with the
  // HINT_DUTY that is active in that cycle
  uint32_t read(unsigned addr, uint32_t duty_active) const;
  static bool owns(unsigned addr);
  // CTRL write in the cycle of the latest step: HINT_FREEZE and HINT_CLEAR
  void ctrl_write(uint32_t bits, unsigned strb);
  bool freeze() const { return freeze_; }
  // A HINT_CLEAR was written in the cycle of the latest step
  bool cleared() const { return cleared_; }

  uint64_t count(unsigned n) const { return count_[n % kHintCounters]; }
  bool overflow(unsigned n) const { return overflow_[n % kHintCounters]; }
  unsigned allowance() const { return allowance_; }
  unsigned duty_in_force() const { return duty_in_force_; }
  unsigned window_phase() const { return phase_; }  // 0 in the first cycle of an allowance window
  // Outcome of the hint charged in the latest step, -1 for none
  int last_outcome() const { return last_outcome_; }
  unsigned last_new_cycles() const { return last_new_; }

  // Counter start value that a test deposits into the design, mirrored here
  void deposit(unsigned n, uint64_t value) { count_[n % kHintCounters] = value & kHintCountMax; }

 private:
  struct Judged {
    bool valid = false;
    int outcome = -1;       // refusal found in the first stage, else -1
    unsigned first = 0;     // window, in cycles after the hint's own cycle
    unsigned last = 0;
  };
  bool increment(unsigned n);
  bool in_schedule(uint64_t cycle) const { return ring_[cycle % kHintRing]; }

  uint64_t cycle_ = 0;  // cycles since the end of reset
  unsigned phase_ = 0;
  std::array<bool, kHintRing> ring_{};
  bool pre_stretch_ = false;
  uint32_t hint_prev_ = 0;  // hint of the previous cycle, judged in this one
  Judged judged_;           // hint of two cycles ago, charged in this one
  unsigned allowance_ = 80;
  unsigned duty_in_force_ = 80;
  bool clipped_before_ = false;  // the previous allowance window had a clipped hint
  unsigned clipped_ = 0;         // clipped in the present allowance window
  bool droop_prev_ = false;
  bool freeze_ = false;
  bool cleared_ = false;
  std::array<uint64_t, kHintCounters> count_{};
  std::array<bool, kHintCounters> overflow_{};
  int last_outcome_ = -1;
  unsigned last_new_ = 0;
};

}  // namespace alb

#endif
