#ifndef ALB_HARNESS_COUNTER_LOAD_H
#define ALB_HARNESS_COUNTER_LOAD_H

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <random>

#include "ports.h"
#include "spec.h"

namespace harness {

// Held load level driven straight onto the event counters. In every cycle in which the cluster
// clock runs and work is pending, each counter takes floor(r) or floor(r) + 1 events with mean
// r = level x ((1 - share) x ratio / 800 + share), so the shared part keeps its rate at any core
// clock. The window grid starts at the origin, the first sync.
class CounterLoad {
 public:
  struct Shape {
    double share = 0;
    // Alternation: the level drops to factor x level for hold windows in every 2 x hold, the
    // change landing offset cycles after a window's first cycle. hold 0 turns it off.
    double factor = 1;
    int hold = 0;
    int offset = 0;
    // One gap of gap_min to gap_max cycles in every window while gaps are on, starting 20 or
    // more cycles after the window's first cycle, with work pending low and no events
    int gap_min = 0, gap_max = 0;
  };

  CounterLoad(const Shape &shape, uint64_t origin, uint64_t seed) : shape_(shape), origin_(origin), rng_(seed) {}

  void set_level(double level) { level_ = level; }
  void set_gaps(bool on) {
    gaps_ = on;
    gap_start_ = gap_length_ = 0;
  }

  void step(uint64_t cycle, double ratio, bool clock_on, Inputs &in) {
    const bool aligned = cycle >= origin_;
    const uint64_t since = aligned ? cycle - origin_ : 0;
    const int position = static_cast<int>(since % kWindowCycles);
    double level = level_;
    bool pending = true;

    // Alternating level
    if (aligned && shape_.hold > 0) {
      const uint64_t offset = static_cast<uint64_t>(shape_.offset);
      const uint64_t shifted = since >= offset ? since - offset : 0;
      if (shifted / (static_cast<uint64_t>(kWindowCycles) * shape_.hold) % 2 == 1) level *= shape_.factor;
    }

    // Gap of this window, drawn in its first cycle
    if (aligned && gaps_) {
      if (position == 0) {
        gap_length_ = std::uniform_int_distribution<int>(shape_.gap_min, shape_.gap_max)(rng_);
        gap_start_ = std::uniform_int_distribution<int>(20, kWindowCycles - gap_length_)(rng_);
      }
      if (position >= gap_start_ && position < gap_start_ + gap_length_) pending = false;
    }

    const double rate = level * ((1.0 - shape_.share) * ratio / kRatioFull + shape_.share);
    const int base = static_cast<int>(std::floor(rate));
    const double fraction = rate - base;
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    for (int i = 0; i < kEvents; i++) {
      int events = 0;
      if (clock_on && pending) events = base + (unit(rng_) < fraction ? 1 : 0);
      in.event_inc[i] = std::min(15, events);
    }
    in.work_pend = pending;
  }

 private:
  Shape shape_;
  uint64_t origin_;
  std::mt19937_64 rng_;
  double level_ = 0;
  bool gaps_ = false;
  int gap_start_ = 0, gap_length_ = 0;
};

}  // namespace harness

#endif
