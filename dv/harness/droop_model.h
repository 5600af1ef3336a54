#ifndef ALB_HARNESS_DROOP_MODEL_H
#define ALB_HARNESS_DROOP_MODEL_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "spec.h"

namespace harness {

// Droop level per the specification, kept as the set of states that agree
// with the outputs seen so far. The set only branches where the guard-set
// select (the sequencer's voltage-transition flag) cannot be told from the
// ports, and every observation prunes it.
class DroopModel {
 public:
  enum Flag { kFlagLow, kFlagHigh, kFlagUnknown };

  void reset();

  // Code of the cycle just ended is registered; the level advances with the code of the
  // cycle before and the flag of this cycle
  void advance(const Config &config, const std::array<int, kMonitors> &margin, bool in_reset,
               Flag flag);

  // Outputs of the current cycle; false when no state agrees
  bool observe(bool stretch, bool throttle);

  // Restart from the level the outputs show, after a reported mismatch
  void resync(bool stretch, bool throttle);

  // All states agree on the level
  int certain_level() const;
  int max_level() const;
  int raw_level(const Config &config, const std::array<int, kMonitors> &margin, bool guard) const;
  bool registered_valid() const { return input_valid_; }
  const std::array<int, kMonitors> &registered() const { return input_; }

 private:
  struct State {
    int level, count, previous;
    bool operator<(const State &o) const {
      if (level != o.level) return level < o.level;
      if (count != o.count) return count < o.count;
      return previous < o.previous;
    }
    bool operator==(const State &o) const {
      return level == o.level && count == o.count && previous == o.previous;
    }
  };

  State next(const Config &config, const State &state, bool guard) const;

  std::vector<State> states_ = {{0, 0, 0}};
  std::array<int, kMonitors> input_ = {32, 32, 32, 32};
  bool input_valid_ = false;
};

}  // namespace harness

#endif
