#include "droop_model.h"

#include <algorithm>

namespace harness {

void DroopModel::reset() {
  states_ = {{0, 0, 0}};
  input_valid_ = false;
}

int DroopModel::raw_level(const Config &config, const std::array<int, kMonitors> &margin,
                          bool guard) const {
  int raw = 0;
  for (int s = 0; s < kMonitors; s++) {
    const int *set = guard ? config.gth[s] : config.th[s];
    int level = margin[s] < set[2] ? 3 : margin[s] < set[1] ? 2 : margin[s] < set[0] ? 1 : 0;
    raw = std::max(raw, level);
  }
  return raw;
}

DroopModel::State DroopModel::next(const Config &config, const State &state, bool guard) const {
  State out = state;
  out.previous = state.level;
  if (!input_valid_) return out;
  int raw = raw_level(config, input_, guard);
  if (raw > state.level) {
    out.level = raw;
    out.count = 0;
    return out;
  }
  bool release = state.level > 0;
  for (int s = 0; s < kMonitors && release; s++) {
    const int *set = guard ? config.gth[s] : config.th[s];
    release = input_[s] >= set[state.level - 1] + config.droop_hyst;
  }
  if (!release) {
    out.count = 0;
    return out;
  }
  out.count = state.count + 1;
  if (out.count >= std::max(config.droop_hold, 1)) {
    out.level = state.level - 1;
    out.count = 0;
  }
  return out;
}

void DroopModel::advance(const Config &config, const std::array<int, kMonitors> &margin,
                         bool in_reset, Flag flag) {
  if (in_reset) {
    reset();
    return;
  }
  std::vector<State> out;
  out.reserve(states_.size() * 2);
  for (const State &state : states_) {
    if (flag != kFlagHigh) out.push_back(next(config, state, false));
    if (flag != kFlagLow) out.push_back(next(config, state, true));
  }
  std::sort(out.begin(), out.end());
  out.erase(std::unique(out.begin(), out.end()), out.end());
  states_ = out;
  input_ = margin;
  input_valid_ = true;
}

void DroopModel::resync(bool stretch, bool throttle) {
  states_.clear();
  for (int level = 0; level <= 3; level++)
    if ((level >= 1) == stretch) states_.push_back({level, 0, throttle ? 2 : 0});
}

bool DroopModel::observe(bool stretch, bool throttle) {
  std::vector<State> kept;
  for (const State &state : states_)
    if ((state.level >= 1) == stretch && (state.previous >= 2) == throttle) kept.push_back(state);
  if (kept.empty()) return false;
  states_ = kept;
  return true;
}

int DroopModel::certain_level() const {
  int level = states_.front().level;
  for (const State &state : states_)
    if (state.level != level) return -1;
  return level;
}

int DroopModel::max_level() const {
  int level = 0;
  for (const State &state : states_) level = std::max(level, state.level);
  return level;
}

}  // namespace harness
