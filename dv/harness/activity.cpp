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

double draw_share(std::mt19937_64 &rng) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  if (unit(rng) < kMemoryChance) return 0.4 + 0.3 * unit(rng);
  return 0.1 * unit(rng);
}

void Activity::set_memory(bool on, uint64_t seed) {
  memory_ = on;
  memory_rng_.seed(seed);
  share_ = 0;
}

void Activity::set_level(double level, int ramp_cycles) {
  if (memory_ && !settings_.phases) share_ = draw_share(memory_rng_);
  ramp_to(level, ramp_cycles);
}

void Activity::ramp_to(double level, int ramp_cycles) {
  // A level set during a bubble is the one the relaunch takes
  if (bubble_left_ > 0) {
    resume_level_ = level;
    return;
  }
  // A rise of a sixteenth of the array or more is a launch, hinted ahead when hints are on. It
  // replaces a pending pulse.
  if (settings_.hints && level - intensity_ >= 1.0 / 16) {
    pending_ = true;
    pending_pulse_ = false;
    pending_lead_ = -1;
    pending_level_ = level;
    pending_ramp_ = ramp_cycles;
    pending_phase_ = false;
    return;
  }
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
      if (memory_) share_ = draw_share(memory_rng_);
      compute_level_ = std::uniform_real_distribution<double>(settings_.compute_min,
                                                              settings_.compute_max)(rng);
      if (settings_.hints) {
        pending_ = true;
        pending_lead_ = -1;
        pending_level_ = compute_level_;
        pending_ramp_ = pick(settings_.launch_min, settings_.launch_max);
        pending_phase_ = true;
        break;
      }
      launches_++;
      phase_ = kLaunch;
      phase_left_ = pick(settings_.launch_min, settings_.launch_max);
      ramp_to(compute_level_, phase_left_);
      break;
    case kLaunch:
      phase_ = kCompute;
      phase_left_ = pick(settings_.compute_min_cycles, settings_.compute_max_cycles);
      break;
    case kCompute:
      phase_ = kDrain;
      phase_left_ = pick(settings_.drain_min, settings_.drain_max);
      ramp_to(settings_.idle_level, phase_left_);
      break;
    case kDrain:
      phase_ = kIdle;
      phase_left_ = pick(settings_.idle_min, settings_.idle_max);
      break;
  }
}

void Activity::issue() {
  issued_ = true;
  pending_ = false;
  if (pending_pulse_) {
    pending_pulse_ = false;
    pulses_++;
    return;
  }
  launches_++;
  hinted_launches_++;
  if (pending_phase_) {
    phase_ = kLaunch;
    phase_left_ = pending_ramp_;
  }
  start_ = intensity_;
  target_ = pending_level_;
  ramp_len_ = std::max(1, pending_ramp_);
  ramp_pos_ = 0;
}

void Activity::step(double ratio_fraction, bool clock_on, bool stretched, std::mt19937_64 &rng) {
  // Engine cycles that pass in this reference cycle
  issued_ = false;
  bool slowed = settings_.stretch_plant && stretched;
  bool engine_cycle = true;
  if (slowed) {
    engine_phase_ = !engine_phase_;
    engine_cycle = engine_phase_;
    stretched_cycles_++;
  } else {
    engine_phase_ = false;
  }

  // Pending launch: the hint holds its lead while no engine cycle passes
  if (pending_) {
    if (pending_lead_ < 0) {
      pending_lead_ = std::uniform_int_distribution<int>(settings_.hint_lead_min,
                                                         settings_.hint_lead_max)(rng);
      int sixteenths = static_cast<int>(std::lround(16.0 * (pending_level_ - intensity_)));
      pending_step_ = pending_pulse_ ? 15 : std::clamp(sixteenths - 1, 0, 15);
    }
    hint_.valid = true;
    hint_.lead = std::min(pending_lead_, 31);
    hint_.step = pending_step_;
    if (engine_cycle) {
      if (pending_lead_ == 0)
        issue();
      else
        pending_lead_--;
    }
  } else {
    hint_.valid = false;
    if (engine_cycle && settings_.phases && --phase_left_ <= 0) next_phase(rng);
    if (!settings_.phases && phase_ == kIdle && target_ > 0.1) phase_ = kCompute;

    // Bubble and hinted relaunch of a held level
    bool relaunch = !settings_.phases && settings_.hints && settings_.relaunch_every > 0;
    if (relaunch && engine_cycle && bubble_left_ > 0 && --bubble_left_ == 0)
      ramp_to(resume_level_, settings_.relaunch_ramp);
    if (relaunch && engine_cycle && bubble_left_ == 0 && !pending_ && ramp_pos_ == ramp_len_ &&
        target_ > settings_.idle_level + 0.25 && ++relaunch_left_ >= settings_.relaunch_every) {
      relaunch_left_ = 0;
      resume_level_ = target_;
      bubble_left_ = settings_.relaunch_bubble;
      start_ = target_ = intensity_ = settings_.idle_level;
    }

    // Full-array pulses into a held level
    if (!settings_.phases && settings_.hints && settings_.pulse_every > 0 && phase_ == kCompute &&
        --pulse_left_ <= 0) {
      const int spread = settings_.pulse_every / 5;
      pulse_left_ = std::uniform_int_distribution<int>(settings_.pulse_every - spread,
                                                       settings_.pulse_every + spread)(rng);
      pending_ = true;
      pending_pulse_ = true;
      pending_lead_ = -1;
    }
  }

  // Gaps and dips of a held level, on the reference clock. The level comes back from a gap as
  // a launch does, over gap_ramp cycles.
  const bool held = !settings_.phases && phase_ == kCompute;
  const bool was_gap = gap_;
  gap_ = held && settings_.gap_every > 0 &&
         (cycles_ + static_cast<uint64_t>(settings_.gap_phase)) % static_cast<uint64_t>(settings_.gap_every) <
             static_cast<uint64_t>(settings_.gap_cycles);
  if (was_gap && !gap_ && settings_.gap_ramp > 0) {
    start_ = 0.0;
    ramp_len_ = settings_.gap_ramp;
    ramp_pos_ = 0;
  }

  if (engine_cycle && ramp_pos_ < ramp_len_) ramp_pos_++;
  intensity_ = start_ + (target_ - start_) * ramp_pos_ / ramp_len_;

  if (settings_.dips) {
    const int at = static_cast<int>((cycles_ + static_cast<uint64_t>(settings_.dip_phase)) %
                                    static_cast<uint64_t>(settings_.dip_every));
    if (at == 0) {
      dip_length_ = std::uniform_int_distribution<int>(settings_.dip_min, settings_.dip_max)(rng);
      dip_start_ = std::uniform_int_distribution<int>(0, settings_.dip_every - dip_length_)(rng);
    }
    dip_ = held && at >= dip_start_ && at < dip_start_ + dip_length_;
  }
  cycles_++;

  std::uniform_real_distribution<double> wobble(-settings_.jitter, settings_.jitter);
  double level = std::clamp(intensity_ * (1.0 + wobble(rng)), 0.0, 1.0);
  // The shared part of the events keeps its rate per reference cycle whatever the ratio
  const bool quiet = gap_ || (dip_ && settings_.dip_quiet);
  double scale = clock_on && !quiet ? (1.0 - share_) * ratio_fraction + share_ : 0.0;
  for (int i = 0; i < 32; i++) {
    double rate = std::min(15.0, 15.0 * level * mix_[i] * scale);
    residue_[i] += rate;
    int events = std::min(15, static_cast<int>(residue_[i]));
    residue_[i] -= events;
    inc_[i] = events;
  }
}

}  // namespace harness
