#include "thermal.h"

#include <algorithm>
#include <cmath>

namespace harness {

void Thermal::advance(double watts, double dt) {
  double c_junction = settings_.tau_junction / settings_.r_junction;
  double c_sink = settings_.tau_sink / settings_.r_sink;
  double to_sink = (junction_ - sink_) / settings_.r_junction;
  double to_ambient = (sink_ - settings_.ambient) / settings_.r_sink;
  junction_ += dt * (watts - to_sink) / c_junction;
  sink_ += dt * (to_sink - to_ambient) / c_sink;
}

int Thermal::counts() const {
  if (forced_ >= 0) return forced_;
  return std::clamp(static_cast<int>(std::lround(junction_ * 16.0)), 0, 4095);
}

void Thermal::step(bool req, std::mt19937_64 &rng) {
  ack_ = false;
  if (wait_ > 0 && --wait_ == 0) {
    wait_ = -1;
    if (!silent_) {
      ack_ = true;
      temp_ = counts();
    }
  }
  if (req) {
    std::uniform_int_distribution<int> latency(settings_.latency_min, settings_.latency_max);
    wait_ = latency(rng);
  }
}

}  // namespace harness
