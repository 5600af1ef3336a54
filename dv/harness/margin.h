#ifndef ALB_HARNESS_MARGIN_H
#define ALB_HARNESS_MARGIN_H

#include <array>
#include <cstdint>
#include <random>

namespace harness {

// Four timing-margin monitors. The margin falls with the fast part of a load
// current step (the first droop of the rail) and with a frequency close to
// the rail's limit, and directed droops can be forced on any monitor.
class MarginMonitors {
 public:
  struct Settings {
    std::array<int, 4> nominal = {27, 26, 27, 28};
    double step_gain = 14.0;   // margin counts per full-load current step
    double recovery = 60.0;    // cycles, slow current follower
    double headroom_gain = 0.02;
    double noise = 0.15;       // chance of a one-count wobble
    double bubble = 0.2;       // chance of a bubble in a code
  };

  void configure(const Settings &settings) { settings_ = settings; }

  // current in amperes, full_current the current of a full array at P15
  void step(double current, double full_current, double ratio, int maxratio,
            std::mt19937_64 &rng);
  void force(int monitor, int margin, int cycles);
  void force_all(int margin, int cycles);
  int margin(int monitor) const { return margin_[monitor]; }
  uint32_t code(int monitor) const { return code_[monitor]; }

 private:
  Settings settings_;
  double slow_current_ = 0;
  std::array<int, 4> forced_margin_ = {0, 0, 0, 0};
  std::array<int, 4> forced_cycles_ = {0, 0, 0, 0};
  std::array<int, 4> margin_ = {32, 32, 32, 32};
  std::array<uint32_t, 4> code_ = {~0u, ~0u, ~0u, ~0u};
};

}  // namespace harness

#endif
