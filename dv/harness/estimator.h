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

// The 100 us boxcar of the cap (P100B) at the end of a block: in fixed point exactly as specified,
// and the real average of the double-precision P1us of the same windows, with the bound of their
// distance. The fixed P1us of a window is at most V2[p] / 2^15 + VLEAK[p] / 2^15 + 2 below its
// real value (two floors in each term); the boxcar divides the sum of 100 windows by 100 with the
// constant 5243 / 2^19 (1.0000229 / 100) and one more floor, so
//   -(truncation / 100 + 1) <= P100B - real <= 2.3e-5 real,
// taken as |P100B - real| <= truncation / 100 + 1 + 3e-5 real. A window with corrected factors adds
// the distance of its rounded factors from the real ones, times the real dynamic and leakage
// sums. A block with a clamped P1us (2^20 - 1) is left out (clamped).
struct BoxResult {
  uint32_t fixed = 0;     // P100B
  double exact = 0;       // sum of the real P1us of the boxcar's windows / 100
  double tolerance = 0;   // bound of |fixed - exact|
  bool clamped = false;
  uint64_t block = 0;     // blocks ended since reset, this one included
};

// V2 and VLEAK factors of every P-state for one window, corrected for the trims in force in its
// first cycle: in fixed point by the rule of "Trim correction" and in real arithmetic
struct TrimLatch {
  bool valid = false;
  std::array<int, kPstates> g{};
  std::array<uint32_t, kPstates> v2{}, vleak{};
  std::array<double, kPstates> v2_exact{}, vleak_exact{};
};

// Window power and EWMAs, in fixed point exactly as specified and in double
// precision without any rounding, fed with the same window inputs
class EstimatorModel {
 public:
  void reset();
  // First cycle of a window: the trims in force, the VIDs of the sequencer's table copy and the
  // active configuration of that cycle
  void latch_trims(const Config &config, const std::array<int, kPstates> &trims,
                   const std::array<int, kPstates> &vid);
  void window(const Config &config, const std::array<uint32_t, kEvents> &count, int pstate,
              int temp);
  // The window just stepped ran with corrected factors
  bool trimmed() const { return trimmed_; }
  const EstimateFixed &fixed() const { return fixed_; }
  const EstimateDouble &exact() const { return exact_; }
  // The window just stepped ended a block (window k with k mod 10 = 8), and the boxcar it gave
  bool block_ended() const { return block_ended_; }
  const BoxResult &box() const { return box_; }

 private:
  uint32_t y_p10_ = 0, y_p100_ = 0, y_p1ms_ = 0, y_util_ = 0;
  EstimateFixed fixed_ = {0, 0, 0, 0, 0};
  EstimateDouble exact_ = {0, 0, 0, 0, 0};
  // Boxcar: windows since reset, the block being summed and the ten latest block sums
  uint64_t windows_ = 0;
  uint64_t block_fixed_ = 0;
  double block_exact_ = 0, block_trunc_ = 0;
  bool block_clamped_ = false;
  std::array<uint64_t, 10> sums_fixed_ = {};
  std::array<double, 10> sums_exact_ = {}, sums_trunc_ = {};
  std::array<bool, 10> sums_clamped_ = {};
  unsigned slot_ = 0;
  bool block_ended_ = false;
  BoxResult box_;
  TrimLatch latch_;
  bool trimmed_ = false;
};

uint32_t ewma_fixed(uint32_t state, uint32_t input, int shift, int coeff);

}  // namespace harness

#endif
