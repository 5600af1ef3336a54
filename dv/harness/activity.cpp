#include "activity.h"

#include <algorithm>
#include <cmath>

namespace harness {

Activity::Activity() {
  // MAC counters run near their 15-event ceiling, load, store and control lanes below it
  for (int i = 0; i < 32; i++) mix_[i] = i < 16 ? 1.0 : (i < 24 ? 0.9 : 0.8);
  residue_.fill(0.0);
  inc_.fill(0);
}

void Activity::set_level(double level, int ramp_cycles) {
  start_ = intensity_;
  target_ = level;
  ramp_len_ = std::max(1, ramp_cycles);
  ramp_pos_ = 0;
}

void Activity::next_phase(std::mt19937_64 &rng) {
  auto pick = [&rng](int low, int high) {
    return std::uniform_int_distribution<int>(low, high)(rng);
  };
  switch (phase_) {
    case kIdle:
      phase_ = kLaunch;
      compute_level_ = std::uniform_real_distribution<double>(settings_.compute_min,
                                                              settings_.compute_max)(rng);
      phase_left_ = pick(settings_.launch_min, settings_.launch_max);
      set_level(compute_level_, phase_left_);
      break;
    case kLaunch:
      phase_ = kCompute;
      phase_left_ = pick(settings_.compute_min_cycles, settings_.compute_max_cycles);
      break;
    case kCompute:
      phase_ = kDrain;
      phase_left_ = pick(settings_.drain_min, settings_.drain_max);
      set_level(settings_.idle_level, phase_left_);
      break;
    case kDrain:
      phase_ = kIdle;
      phase_left_ = pick(settings_.idle_min, settings_.idle_max);
      break;
  }
}

void Activity::step(double ratio_fraction, bool clock_on, std::mt19937_64 &rng) {
  if (settings_.phases && --phase_left_ <= 0) next_phase(rng);
  if (!settings_.phases && phase_ == kIdle && target_ > 0.1) phase_ = kCompute;

  if (ramp_pos_ < ramp_len_) ramp_pos_++;
  intensity_ = start_ + (target_ - start_) * ramp_pos_ / ramp_len_;

  std::uniform_real_distribution<double> wobble(-settings_.jitter, settings_.jitter);
  double level = std::clamp(intensity_ * (1.0 + wobble(rng)), 0.0, 1.0);
  double scale = clock_on ? ratio_fraction : 0.0;
  for (int i = 0; i < 32; i++) {
    double rate = std::min(15.0, 15.0 * level * mix_[i] * scale);
    residue_[i] += rate;
    int events = std::min(15, static_cast<int>(residue_[i]));
    residue_[i] -= events;
    inc_[i] = events;
  }
}

}  // namespace harness
