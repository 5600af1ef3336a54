#ifndef ALB_HARNESS_ACTIVITY_H
#define ALB_HARNESS_ACTIVITY_H

#include <array>
#include <cstdint>
#include <random>

namespace harness {

// Tensor-cluster activity built from inference phases. The intensity is the
// fraction of a full MAC array at full frequency; events per reference cycle
// scale with the cluster frequency and stop while the clock is gated.
class Activity {
 public:
  enum Phase { kIdle, kLaunch, kCompute, kDrain };

  struct Settings {
    bool phases = true;             // false: hold the level set by the test
    double idle_level = 0.03;
    double compute_min = 0.6, compute_max = 1.0;
    int idle_min = 2000, idle_max = 20000;         // cycles
    int launch_min = 60, launch_max = 240;         // 150 to 600 ns to a full array
    int compute_min_cycles = 8000, compute_max_cycles = 80000;
    int drain_min = 400, drain_max = 1600;
    double jitter = 0.03;
  };

  Activity();
  void configure(const Settings &settings) { settings_ = settings; }

  // Ramp to a new level over the given cycles (a batch launch when fast)
  void set_level(double level, int ramp_cycles);

  void step(double ratio_fraction, bool clock_on, std::mt19937_64 &rng);
  int inc(int counter) const { return inc_[counter]; }
  double intensity() const { return intensity_; }
  bool work_pending() const { return phase_ != kIdle || intensity_ > 0.1; }
  Phase phase() const { return phase_; }

 private:
  void next_phase(std::mt19937_64 &rng);

  Settings settings_;
  Phase phase_ = kIdle;
  int phase_left_ = 1000;
  double intensity_ = 0.03;
  double start_ = 0.03, target_ = 0.03;
  int ramp_len_ = 1, ramp_pos_ = 1;
  double compute_level_ = 0.8;
  std::array<double, 32> mix_;
  std::array<double, 32> residue_;
  std::array<int, 32> inc_;
};

}  // namespace harness

#endif
