#include "alb_model_hint.h"

namespace alb {

namespace {

struct HintConfig {
  bool enable;
  unsigned step_min, pstate_min, pre, hold;
};

HintConfig decode(uint32_t word) {
  return HintConfig{(word & ALB_HINT_EN) != 0, (word >> ALB_HINT_STEP_MIN_SHIFT) & 15,
                    (word >> ALB_HINT_PSTATE_MIN_SHIFT) & 15, (word >> ALB_HINT_PRE_SHIFT) & 15,
                    ((word >> ALB_HINT_HOLD_SHIFT) & 31) + 1};
}

}  // namespace

void HintModel::reset() {
  cycle_ = 0;
  phase_ = 0;
  ring_.fill(false);
  pre_stretch_ = false;
  hint_prev_ = 0;
  judged_ = Judged();
  allowance_ = 80;
  duty_in_force_ = 80;
  clipped_before_ = false;
  clipped_ = 0;
  droop_prev_ = false;
  freeze_ = false;
  cleared_ = false;
  count_.fill(0);
  overflow_.fill(false);
  last_outcome_ = -1;
  last_new_ = 0;
}

bool HintModel::increment(unsigned n) {
  if (freeze_) return false;
  if (count_[n] < kHintCountMax) {
    count_[n]++;
    return false;
  }
  bool rose = !overflow_[n];
  overflow_[n] = true;
  return rose;
}

HintResult HintModel::step(const HintCycle &in) {
  HintResult result;
  cleared_ = false;

  // ALLOWANCE WINDOW START
  if (phase_ == 0) {
    // The window that ends logs if it clipped and the one before it did not. Window 0 has no
    // predecessor and logs on its first clip.
    if (cycle_ > 0) {
      if (clipped_ > 0 && !clipped_before_) {
        result.clip_event = true;
        result.clip_data = clipped_;
      }
      clipped_before_ = clipped_ > 0;
    }
    clipped_ = 0;
    duty_in_force_ = in.duty & ALB_HINT_AL_MASK;
    allowance_ = duty_in_force_;
  }

  // CYCLE COUNTERS
  if (pre_stretch_) result.overflow |= increment(ALB_HCNT_PRE_CYCLES);
  if (in.droop_stretch && !droop_prev_)
    result.overflow |= increment(pre_stretch_ ? ALB_HCNT_DROOP_PRE : ALB_HCNT_DROOP_BARE);
  droop_prev_ = in.droop_stretch;

  // CHARGE THE HINT OF TWO CYCLES AGO
  last_outcome_ = -1;
  last_new_ = 0;
  if (judged_.valid) {
    int outcome = judged_.outcome;
    if (outcome < 0) {
      uint64_t hint_cycle = cycle_ - 2;
      unsigned fresh = 0;
      for (unsigned k = judged_.first; k <= judged_.last; k++) fresh += !in_schedule(hint_cycle + k);
      last_new_ = fresh;
      if (fresh == 0) {
        outcome = kHintAbsorbed;
      } else if (fresh > allowance_) {
        outcome = kHintClipped;
        clipped_++;
      } else {
        outcome = kHintTaken;
        allowance_ -= fresh;
        for (unsigned k = judged_.first; k <= judged_.last; k++) ring_[(hint_cycle + k) % kHintRing] = true;
      }
    }
    last_outcome_ = outcome;
    static const unsigned kCounter[] = {ALB_HCNT_GATED,    ALB_HCNT_PSTATE,  ALB_HCNT_STEP,  ALB_HCNT_LATE,
                                        ALB_HCNT_ABSORBED, ALB_HCNT_CLIPPED, ALB_HCNT_TAKEN};
    result.overflow |= increment(ALB_HCNT_VALID);
    result.overflow |= increment(kCounter[outcome]);
  }

  // JUDGE THE HINT OF THE PREVIOUS CYCLE
  // Every test but the allowance uses the values visible in the cycle after the hint.
  judged_ = Judged();
  HintConfig config = decode(in.cfg);
  if ((hint_prev_ & ALB_HINT_VALID) && config.enable) {
    unsigned lead = (hint_prev_ >> ALB_HINT_LEAD_SHIFT) & ALB_HINT_LEAD_MASK;
    unsigned size = hint_prev_ & ALB_HINT_STEP_MASK;
    unsigned pstate = in.settled > in.command ? in.settled : in.command;
    judged_.valid = true;
    if (in.clk_gate) judged_.outcome = kHintGated;
    else if (pstate < config.pstate_min) judged_.outcome = kHintPstate;
    else if (size < config.step_min) judged_.outcome = kHintStep;
    else if (lead + config.hold <= kHintDelay) judged_.outcome = kHintLate;
    else {
      judged_.first = lead >= config.pre + kHintDelay ? lead - config.pre : kHintDelay;
      judged_.last = lead + config.hold - 1;
    }
  }
  hint_prev_ = in.hint;

  // OUTPUT OF THE NEXT CYCLE
  ring_[cycle_ % kHintRing] = false;
  pre_stretch_ = in_schedule(cycle_ + 1);
  cycle_++;
  phase_ = (phase_ + 1) % kHintAllowCycles;
  return result;
}

bool HintModel::owns(unsigned addr) {
  addr &= 0xFFC;
  return addr == ALB_HINT_STATUS || (addr >= ALB_HINT_CNT_LO(0) && addr < ALB_HINT_CNT_LO(kHintCounters));
}

uint32_t HintModel::read(unsigned addr, uint32_t duty_active) const {
  addr &= 0xFFC;
  if (addr == ALB_HINT_STATUS) {
    // A window starting in the read cycle shows its own allowance
    unsigned duty = phase_ == 0 ? duty_active & ALB_HINT_AL_MASK : duty_in_force_;
    unsigned left = phase_ == 0 ? duty : allowance_;
    return left | (duty << ALB_HINT_DUTY_SHIFT);
  }
  unsigned n = (addr - ALB_HINT_CNT_LO(0)) >> 3;
  if (n >= kHintCounters) return 0;
  if (addr & 4) return static_cast<uint32_t>((count_[n] >> 32) & 0xFFFF) | (overflow_[n] ? ALB_HINT_CNT_OVF : 0u);
  return static_cast<uint32_t>(count_[n]);
}

void HintModel::ctrl_write(uint32_t bits, unsigned strb) {
  if (strb & 1) freeze_ = (bits & ALB_CTRL_HINT_FREEZE) != 0;
  // The increments of this cycle are already counted, so a clear that meets them leaves 0
  if (bits & ALB_CTRL_HINT_CLEAR) {
    cleared_ = true;
    count_.fill(0);
    overflow_.fill(false);
  }
}

}  // namespace alb
