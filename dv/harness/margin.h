#ifndef ALB_HARNESS_MARGIN_H
#define ALB_HARNESS_MARGIN_H

#include <array>
#include <cstdint>
#include <random>

namespace harness {

// Four timing-margin monitors. The margin follows the rail's actual VID
// against the VID that the silicon needs at the FLL's actual ratio and the
// junction temperature, falls with the fast part of a load current step (the
// first droop of the rail), and directed droops can be forced on any monitor.
//
// Plant assumption for Vmin trim: the silicon needs the reset table's VID,
// interpolated linearly in ratio between P-states, less a guard band of
// `guard` VID steps at `temp_typical`. Above that need the margin rises by
// `counts_per_step` counts per VID step, and below it falls by the same, so a
// rail at the table VID at the typical temperature reads the sensor's own
// nominal margin, and a rail at the need reads nominal - 10 with the default
// numbers (16 to 18 counts, about the reset level-2 threshold). The guard band
// shrinks by `guard_temp` steps per kelvin above the typical temperature where
// the table VID is 180 (the top P-state), is flat at VID 130 and grows by the
// same slope at VID 80 (temperature inversion at low voltage), linear in the
// table VID between. Between 40 and 100 degC that moves the guard by at most
// 0.8 steps, 0.8 counts.
class MarginMonitors {
 public:
  struct Settings {
    std::array<int, 4> nominal = {27, 26, 27, 28};  // at the table VID and temp_typical
    double counts_per_step = 1.0;
    double guard = 10.0;         // VID steps below the table VID that the silicon needs
    double guard_temp = 0.02;    // steps per kelvin at VID 180
    double temp_typical = 60.0;  // degC
    double step_gain = 14.0;     // margin counts per full-load current step
    double recovery = 60.0;      // cycles, slow current follower
    double noise = 0.15;         // chance of a one-count wobble
    double bubble = 0.2;         // chance of a bubble in a code
  };

  void configure(const Settings &settings) { settings_ = settings; }
  const Settings &settings() const { return settings_; }

  // current in amperes, full_current the current of a full array at P15, vid the rail's actual
  // VID, junction in degC
  void step(double current, double full_current, double ratio, int vid, double junction,
            std::mt19937_64 &rng);
  void force(int monitor, int margin, int cycles);
  void force_all(int margin, int cycles);
  int margin(int monitor) const { return margin_[monitor]; }
  uint32_t code(int monitor) const { return code_[monitor]; }

  // VID steps of the guard band and VID that the silicon needs, at a ratio and temperature
  double guard_at(double ratio, double junction) const;
  double need_vid(double ratio, double junction) const;

 private:
  Settings settings_;
  double slow_current_ = 0;
  std::array<int, 4> forced_margin_ = {0, 0, 0, 0};
  std::array<int, 4> forced_cycles_ = {0, 0, 0, 0};
  std::array<int, 4> margin_ = {32, 32, 32, 32};
  std::array<uint32_t, 4> code_ = {~0u, ~0u, ~0u, ~0u};
};

// Reset table VID at a ratio, linear between P-states and held outside the table
double table_vid(double ratio);

}  // namespace harness

#endif
