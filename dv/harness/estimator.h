#ifndef ALB_HARNESS_ESTIMATOR_H
#define ALB_HARNESS_ESTIMATOR_H

#include <array>
#include <cstdint>

#include "spec.h"

namespace harness {

struct EstimateFixed {
  uint32_t p1us, p10, p100, p1ms, util;
};

struct EstimateDouble {
  double p1us, p10, p100, p1ms, util;
};

// Window power and EWMAs, in fixed point exactly as specified and in double
// precision without any rounding, fed with the same window inputs
class EstimatorModel {
 public:
  void reset();
  void window(const Config &config, const std::array<uint32_t, kEvents> &count, int pstate,
              int temp);
  const EstimateFixed &fixed() const { return fixed_; }
  const EstimateDouble &exact() const { return exact_; }

 private:
  uint32_t y_p10_ = 0, y_p100_ = 0, y_p1ms_ = 0, y_util_ = 0;
  EstimateFixed fixed_ = {0, 0, 0, 0, 0};
  EstimateDouble exact_ = {0, 0, 0, 0, 0};
};

uint32_t ewma_fixed(uint32_t state, uint32_t input, int shift);

}  // namespace harness

#endif
