#include "alb_model_trim.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

namespace alb {

TrimLaw trim_law;

const uint32_t kTrimRsqReset[kTrimStates] = {0,      0,      354956, 324761, 298262, 274878, 254140, 235664,
                                             219131, 204279, 190887, 178771, 167772, 157758, 148615, 132561};
const uint32_t kTrimLrReset[kTrimStates] = {0,     0,     31853, 31894, 31931, 31965, 31997, 32026,
                                            32053, 32078, 32101, 32123, 32144, 32163, 32181, 32214};

TrimConfig TrimConfig::decode(uint32_t cfg, uint32_t cfg2, uint32_t target) {
  TrimConfig c;
  c.enable = (cfg & ALB_TRIM_EN) != 0;
  c.mask = (cfg >> ALB_TRIM_MASK_SHIFT) & 15;
  c.max = (cfg >> ALB_TRIM_MAX_SHIFT) & 15;
  c.backoff = (cfg >> ALB_TRIM_BACKOFF_SHIFT) & 15;
  c.vid_min = (cfg >> ALB_TRIM_VID_MIN_SHIFT) & 0xFF;
  c.clean = (cfg >> ALB_TRIM_CLEAN_SHIFT) & 0xFF;
  c.blank = (cfg2 >> ALB_TRIM_BLANK_SHIFT) & 15;
  c.up_hyst = (cfg2 >> ALB_TRIM_UP_HYST_SHIFT) & 31;
  c.temp_band = (cfg2 >> ALB_TRIM_TEMP_BAND_SHIFT) & 0xFFF;
  c.holdoff = (cfg2 >> ALB_TRIM_HOLDOFF_SHIFT) & 0xFF;
  for (unsigned s = 0; s < 4; s++) c.target[s] = (target >> ALB_TRIM_TARGET_SHIFT(s)) & 0x3F;
  return c;
}

// ESTIMATOR FACTORS
TrimFactors trim_correct(unsigned vid, unsigned g, unsigned v2, unsigned vleak, uint32_t rsq, uint32_t lr) {
  TrimFactors f{v2 & 0xFFFF, vleak & 0xFFFF};
  if (g == 0) return f;
  const uint64_t d = vid >= g ? (vid - g) & 0xFF : 0;
  const uint64_t q = d * d * (rsq & 0xFFFFF);
  const uint64_t f2 = std::min<uint64_t>((q + (1ull << 16)) >> 17, 32768);
  f.v2 = static_cast<unsigned>(((v2 & 0xFFFF) * f2 + (1ull << 14)) >> 15);
  uint64_t gain = 32768;
  for (unsigned j = 0; j < g; j++) gain = std::min<uint64_t>((gain * (lr & 0xFFFF) + (1ull << 14)) >> 15, 32768);
  f.vleak = static_cast<unsigned>(((vleak & 0xFFFF) * gain + (1ull << 14)) >> 15);
  return f;
}

double trim_v2_double(unsigned vid, unsigned g, unsigned v2) {
  const double ratio = vid > 0 ? (static_cast<double>(vid) - g) / vid : 0.0;
  return v2 * ratio * ratio;
}

double trim_vleak_double(unsigned g, unsigned vleak, uint32_t lr) { return vleak * std::pow(lr / 32768.0, g); }

// TRIM UNIT
void TrimModel::reset() {
  t_.fill(0);
  n_.fill(0);
  tt_.fill(0);
  stay_ = 0;
  stay_state_ = 0;
  hold_ = 0;
  hint_en_prev_ = false;
  duty_prev_ = 80;
  window_ = Window();
  closed_ = Window();
  verdict_due_ = false;
  busy_ring_.fill(false);
  code_prev_.fill(0);
  code_prev_in_window_ = false;
  last_headroom_ = 0;
  last_state_ = -1;
  freeze_ = freeze_next_ = false;
  clear_ = false;
  count_.fill(0);
  overflow_.fill(false);
}

int TrimModel::headroom(const std::array<uint32_t, 4> &code, const TrimConfig &config) {
  int h = 1 << 20;
  for (unsigned s = 0; s < 4; s++)
    if (config.mask & (1u << s))
      h = std::min(h, __builtin_popcount(code[s]) - static_cast<int>(config.target[s]));
  return h;
}

bool TrimModel::increment(unsigned n) {
  if (freeze_) return false;
  if (count_[n] < kTrimCountMax) {
    count_[n]++;
    return false;
  }
  const bool rose = !overflow_[n];
  overflow_[n] = true;
  return rose;
}

TrimResult TrimModel::step(const TrimCycle &in) {
  TrimResult result;
  const TrimConfig config = TrimConfig::decode(in.cfg, in.cfg2, in.target);
  const bool window_start = in.aligned && in.window_pos == 0;

  // MEASUREMENT
  // The code of the previous cycle is judged with the configuration of this one.
  if (code_prev_in_window_ && window_.live) window_.headroom = std::min(window_.headroom, headroom(code_prev_, config));

  // WINDOW CLOSE AT E_w
  bool verdict_now = verdict_due_;
  Window verdict = closed_;
  verdict_due_ = false;
  if (window_start && window_.live) {
    closed_ = window_;
    verdict_due_ = true;
    for (unsigned j = kTrimBlankRing - 1; j > 0; j--) busy_ring_[j] = busy_ring_[j - 1];
    busy_ring_[0] = window_.busy;
    last_headroom_ = window_.headroom;
  }
  if (window_start) {
    window_ = Window();
    window_.live = true;
    window_.state = in.settled;
  }

  // PER-CYCLE CONDITIONS
  if (in.aligned && window_.live) {
    window_.enable = window_.enable && config.enable;
    window_.state_same = window_.state_same && in.settled == window_.state;
    window_.gate_low = window_.gate_low && !in.clk_gate;
    window_.busy = window_.busy || in.busy;
    window_.quiet = window_.quiet && in.level == 0 && !in.pre_stretch && !in.stale;
  }
  code_prev_ = in.code;
  code_prev_in_window_ = in.aligned && window_.live;

  // WINDOW VERDICT AT E_w+1
  int at = -1;
  bool fall = false, clean = false;
  if (verdict_now) {
    bool blanked = false;
    for (unsigned j = 0; j <= config.blank && j < kTrimBlankRing; j++) blanked = blanked || busy_ring_[j];
    if (verdict.enable && config.enable && verdict.state_same && verdict.state >= 2 && verdict.gate_low &&
        !blanked)
      at = static_cast<int>(verdict.state);
    fall = at >= 0 && verdict.headroom < 0;
    clean = at >= 0 && !fall && verdict.quiet && verdict.headroom >= static_cast<int>(config.up_hyst);
    last_state_ = at;
  }

  // CLEARS
  const bool clear_all = !config.enable || (hint_en_prev_ && !in.hint_en) || in.duty_max < duty_prev_ ||
                         in.stale || in.adopt;

  // BACKOFF
  const bool droop_rise = in.level > in.level_prev;
  const unsigned target = in.target_pstate & 15;
  const bool backoff = config.enable && droop_rise && target >= 2;

  // RISE
  const unsigned k = in.settled & 15;
  const unsigned bound_k = in.vid[k] < config.vid_min ? 0 : std::min(config.max, in.vid[k] - config.vid_min);
  bool rise = in.rise_slot && config.enable && !in.busy && k >= 2 && in.force[k] == t_[k] &&
              n_[k] >= std::max(config.clean, 1u) && hold_ == 0 && in.level == 0 && !in.stale &&
              t_[k] + 1 <= bound_k;

  // STAY AND ADJACENCY
  const unsigned stay = k == stay_state_ ? std::min(stay_ + 1, kTrimStay) : 1;
  if (!trim_law.released) {
    if (in.command == k && stay < kTrimStay) rise = false;
    if (in.cap && k < 15 && t_[k] > t_[k + 1]) rise = false;
  }

  // NEW TRIMS AND COUNTS
  std::array<unsigned, kTrimStates> t_next = t_, n_next = n_, tt_next = tt_;
  bool cleared_any = false, fell = false;
  for (unsigned s = 2; s < kTrimStates; s++) {
    const bool band = t_[s] > 0 && std::abs(static_cast<int>(in.temp) - static_cast<int>(tt_[s])) >
                                      static_cast<int>(config.temp_band);
    const bool clear = clear_all || band;
    const bool fall_s = fall && static_cast<unsigned>(at) == s;
    const bool backoff_s = backoff && target == s;
    const bool window_s = at >= 0 && static_cast<unsigned>(at) == s;
    if (s == k && (clear || fall_s || backoff_s)) rise = false;
    if (clear) {
      cleared_any = cleared_any || t_[s] > 0;
      t_next[s] = 0;
      n_next[s] = 0;
      continue;
    }
    unsigned step = fall_s ? 1 : 0;
    bool zero = false;
    if (backoff_s) {
      if (in.level >= 2) zero = true;
      else step += config.backoff;
    }
    if (fall_s && t_[s] > 0) fell = true;
    t_next[s] = zero ? 0 : (t_[s] > step ? t_[s] - step : 0);
    if (window_s) n_next[s] = (fall_s || !clean) ? 0 : std::min(n_[s] + 1, kTrimCleanMax);
    if (backoff_s) n_next[s] = 0;
  }
  if (rise) {
    t_next[k] = t_[k] + 1;
    n_next[k] = 0;
    tt_next[k] = in.temp;
  }
  for (unsigned s = 2; s < kTrimStates; s++) {
    const unsigned bound = in.vid[s] < config.vid_min ? 0 : std::min(config.max, in.vid[s] - config.vid_min);
    t_next[s] = std::min(t_next[s], bound);
  }

  // HOLD-OFF AND EVENT
  if (backoff && hold_ == 0) {
    result.backoff_event = true;
    result.backoff_data = target * 16 + in.level;
  }
  unsigned hold_next = hold_;
  if (!config.enable) hold_next = 0;
  else if (backoff) hold_next = config.holdoff;
  else if (window_start && hold_ > 0) hold_next = hold_ - 1;

  // COUNTERS
  if (rise) result.overflow |= increment(ALB_TCNT_RISES);
  if (fell) result.overflow |= increment(ALB_TCNT_FALLS);
  if (backoff) result.overflow |= increment(ALB_TCNT_BACKOFFS);
  if (cleared_any) result.overflow |= increment(ALB_TCNT_CLEARS);
  if (clear_) {
    // A clear that meets an increment leaves 0, and the overflow bit never rose
    count_.fill(0);
    overflow_.fill(false);
    result.overflow = false;
    clear_ = false;
  }
  freeze_ = freeze_next_;

  t_ = t_next;
  n_ = n_next;
  tt_ = tt_next;
  hold_ = hold_next;
  if (in.rise_slot) {
    stay_ = rise ? 0 : stay;
    stay_state_ = k;
  }
  hint_en_prev_ = in.hint_en;
  duty_prev_ = in.duty_max;
  return result;
}

bool TrimModel::owns(unsigned addr) {
  addr &= 0xFFC;
  return (addr >= ALB_TRIM_REQ_LO && addr <= ALB_TRIM_STATUS) ||
         (addr >= ALB_TRIM_CNT_LO(0) && addr < ALB_TRIM_CNT_LO(kTrimCounters));
}

uint32_t TrimModel::read(unsigned addr, const std::array<unsigned, kTrimStates> &force) const {
  addr &= 0xFFC;
  auto pack = [](const std::array<unsigned, kTrimStates> &v, unsigned first) {
    uint32_t word = 0;
    for (unsigned j = 0; j < 8; j++)
      if (first + j >= 2) word |= (v[first + j] & 15u) << (4 * j);
    return word;
  };
  switch (addr) {
    case ALB_TRIM_REQ_LO: return pack(t_, 0);
    case ALB_TRIM_REQ_HI: return pack(t_, 8);
    case ALB_TRIM_FORCE_LO: return pack(force, 0);
    case ALB_TRIM_FORCE_HI: return pack(force, 8);
    case ALB_TRIM_STATUS: return hold_ & ALB_TRIM_HOLDOFF_LEFT_MASK;
    default: break;
  }
  const unsigned n = (addr - ALB_TRIM_CNT_LO(0)) >> 3;
  if (n >= kTrimCounters) return 0;
  if (addr & 4) return static_cast<uint32_t>((count_[n] >> 32) & 0xFFFF) | (overflow_[n] ? ALB_TRIM_CNT_OVF : 0u);
  return static_cast<uint32_t>(count_[n]);
}

void TrimModel::ctrl_write(uint32_t bits, unsigned strb) {
  if (strb & 1) freeze_next_ = (bits & ALB_CTRL_TRIM_FREEZE) != 0;
  if (bits & ALB_CTRL_TRIM_CLEAR) clear_ = true;
}

}  // namespace alb
