#ifndef ALB_HARNESS_ACTIVITY_H
#define ALB_HARNESS_ACTIVITY_H

#include <array>
#include <cstdint>
#include <random>

namespace harness {

// Tensor-cluster activity built from inference phases. The intensity is the
// fraction of a full MAC array at full frequency; events per reference cycle
// scale with the cluster frequency and stop while the clock is gated.
//
// Plant assumption for clock stretch: a stretched cluster clock runs at half
// its rate, so one engine cycle passes every second reference cycle. The
// engine's progress (the lead of a pending hint, the phase counts and a launch
// ramp) and with it the current ramp slow by that factor. The event rate and
// the current at a given point of the ramp are kept, because a stretch lasts
// a few dozen cycles and halving the current would make every droop release
// a new current step.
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
    bool stretch_plant = false;     // the stretch slows the engine
    bool hints = false;             // a level hint ahead of each launch
    int hint_lead_min = 12, hint_lead_max = 31;  // engine cycles from the first hint to the issue
    // Without phases and with hints, a pipeline bubble every relaunch_every engine cycles drops
    // the array to idle for relaunch_bubble cycles, and a hinted launch takes it back
    int relaunch_every = 0, relaunch_bubble = 200, relaunch_ramp = 40;
    // Without phases and with hints, a full-array hint every pulse_every reference cycles, drawn
    // within a fifth of it either way, whose step issues into the held level and leaves it as it
    // was. 0 turns it off.
    int pulse_every = 0;
    // A held level stops for gap_cycles in every gap_every reference cycles, with work pending
    // low and no events, gap_phase cycles into the period at cycle 0, and ramps back over
    // gap_ramp cycles. gap_every 0 turns it off.
    int gap_every = 0, gap_cycles = 400, gap_phase = 0, gap_ramp = 120;
    // A held level drops work pending for dip_min to dip_max cycles at a drawn place in every
    // dip_every reference cycles, dip_phase cycles into the period at cycle 0. Its events go on,
    // or stop with dip_quiet (a queue of kernels that briefly runs empty).
    bool dips = false;
    int dip_every = 400, dip_min = 3, dip_max = 20, dip_phase = 0;
    bool dip_quiet = false;
  };

  struct Hint {
    bool valid = false;
    int lead = 0;
    int step = 0;
  };

  Activity();
  void configure(const Settings &settings) { settings_ = settings; }
  void set_hints(bool stretch_plant, bool hints, int relaunch_every) {
    settings_.stretch_plant = stretch_plant;
    settings_.hints = hints;
    settings_.relaunch_every = relaunch_every;
  }

  void set_pulses(int every) {
    settings_.pulse_every = every;
    pulse_left_ = every;
  }

  // Quiet dips of min to max cycles, one in every period of the given length
  void set_quiet_dips(int every, int min, int max, int phase) {
    settings_.dips = true;
    settings_.dip_quiet = true;
    settings_.dip_every = every;
    settings_.dip_min = min;
    settings_.dip_max = max;
    settings_.dip_phase = phase;
  }

  void set_gaps(int every, int cycles, int phase) {
    settings_.gap_every = every;
    settings_.gap_cycles = cycles;
    settings_.gap_phase = phase;
  }

  // Memory-bound profile: every compute phase draws its share of events that keep their rate
  // per reference cycle at any cluster frequency. Off, the share stays 0.
  void set_memory(bool on, uint64_t seed);
  void set_share(double share) { share_ = share; }
  double share() const { return share_; }
  bool memory() const { return memory_; }

  // Ramp to a new level over the given cycles (a batch launch when fast). Without phases and
  // with the memory-bound profile, each call starts a compute phase.
  void set_level(double level, int ramp_cycles);

  // stretched: o_pre_stretch or o_droop_stretch high in this cycle
  void step(double ratio_fraction, bool clock_on, bool stretched, std::mt19937_64 &rng);
  int inc(int counter) const { return inc_[counter]; }
  double intensity() const { return intensity_; }
  bool work_pending() const { return !gap_ && !dip_ && (pending_ || phase_ != kIdle || intensity_ > 0.1); }
  bool in_gap() const { return gap_; }
  Phase phase() const { return phase_; }
  const Hint &hint() const { return hint_; }
  bool issued() const { return issued_; }  // a hinted step issued in this cycle
  uint64_t launches() const { return launches_; }
  uint64_t hinted_launches() const { return hinted_launches_; }
  uint64_t stretched_cycles() const { return stretched_cycles_; }
  uint64_t pulses() const { return pulses_; }

 private:
  void next_phase(std::mt19937_64 &rng);
  void ramp_to(double level, int ramp_cycles);
  void start_launch(double level, int ramp_cycles, std::mt19937_64 &rng);
  void issue();

  Settings settings_;
  Phase phase_ = kIdle;
  int phase_left_ = 1000;
  double intensity_ = 0.03;
  double start_ = 0.03, target_ = 0.03;
  int ramp_len_ = 1, ramp_pos_ = 1;
  double compute_level_ = 0.8;

  // Launch held behind its hint until the lead has run down in engine cycles
  bool pending_ = false;
  int pending_lead_ = 0;  // -1: drawn in the next step
  int pending_step_ = 0;
  double pending_level_ = 0;
  int pending_ramp_ = 1;
  bool pending_phase_ = false;  // a launch of the phase sequence
  bool pending_pulse_ = false;  // a full-array step into the held level
  int pulse_left_ = 0;
  uint64_t pulses_ = 0;
  Hint hint_;
  bool issued_ = false;
  bool engine_phase_ = false;
  int relaunch_left_ = 0, bubble_left_ = 0;
  double resume_level_ = 0;
  uint64_t launches_ = 0, hinted_launches_ = 0, stretched_cycles_ = 0;

  // Gaps and dips of a held level
  uint64_t cycles_ = 0;
  bool gap_ = false, dip_ = false;
  int dip_start_ = 0, dip_length_ = 0;

  // Memory-bound share, drawn from a generator of its own so that the lane's draws stay as
  // without the profile
  bool memory_ = false;
  std::mt19937_64 memory_rng_;
  double share_ = 0;
  std::array<double, 32> mix_;
  std::array<double, 32> residue_;
  std::array<int, 32> inc_;
};

// Kind and share of one compute phase: memory-bound with probability kMemoryChance and a share
// of 0.4 to 0.7, else compute-bound with a share of 0 to 0.1
constexpr double kMemoryChance = 0.5;
double draw_share(std::mt19937_64 &rng);

}  // namespace harness

#endif
