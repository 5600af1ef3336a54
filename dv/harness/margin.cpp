#include "margin.h"

#include <algorithm>
#include <cmath>

#include "spec.h"

namespace harness {

double table_vid(double ratio) {
  static const Config reset_table;
  const auto &p = reset_table.pstate;
  if (ratio <= p[0].ratio) return p[0].vid;
  for (int k = 1; k < kPstates; k++)
    if (ratio <= p[k].ratio) {
      double part = (ratio - p[k - 1].ratio) / static_cast<double>(p[k].ratio - p[k - 1].ratio);
      return p[k - 1].vid + part * (p[k].vid - p[k - 1].vid);
    }
  return p[kPstates - 1].vid;
}

double MarginMonitors::guard_at(double ratio, double junction) const {
  double inversion = (table_vid(ratio) - 130.0) / 50.0;
  return settings_.guard -
         settings_.guard_temp * (junction - settings_.temp_typical) * inversion;
}

double MarginMonitors::need_vid(double ratio, double junction) const {
  return table_vid(ratio) - guard_at(ratio, junction);
}

void MarginMonitors::force(int monitor, int margin, int cycles) {
  forced_margin_[monitor] = margin;
  forced_cycles_[monitor] = cycles;
}

void MarginMonitors::force_all(int margin, int cycles) {
  for (int s = 0; s < 4; s++) force(s, margin, cycles);
}

void MarginMonitors::step(double current, double full_current, double ratio, int vid,
                          double junction, std::mt19937_64 &rng) {
  slow_current_ += (current - slow_current_) / settings_.recovery;
  double first_droop = std::max(0.0, current - slow_current_) / full_current;
  double above_need = vid - need_vid(ratio, junction);
  double rail = settings_.counts_per_step * (above_need - settings_.guard);
  std::uniform_real_distribution<double> coin(0.0, 1.0);

  for (int s = 0; s < 4; s++) {
    int m;
    if (forced_cycles_[s] > 0) {
      forced_cycles_[s]--;
      m = forced_margin_[s];
    } else {
      double value = settings_.nominal[s] + rail - settings_.step_gain * first_droop;
      if (coin(rng) < settings_.noise) value += coin(rng) < 0.5 ? -1.0 : 1.0;
      m = static_cast<int>(std::lround(value));
    }
    m = std::clamp(m, 0, 32);
    margin_[s] = m;

    // Thermometer code, optionally with one bubble that keeps the count
    uint32_t code = m >= 32 ? ~0u : ((1u << m) - 1u);
    if (m > 1 && m < 32 && coin(rng) < settings_.bubble) {
      int hole = static_cast<int>(rng() % static_cast<unsigned>(m - 1));
      code &= ~(1u << hole);
      code |= 1u << m;
    }
    code_[s] = code;
  }
}

}  // namespace harness
