#include "estimator.h"

#include <algorithm>
#include <cmath>

namespace harness {

uint32_t ewma_fixed(uint32_t state, uint32_t input, int shift, int coeff) {
  int64_t diff = (static_cast<int64_t>(input) << 12) - static_cast<int64_t>(state);
  int64_t step = (diff * coeff) >> (shift + 16);  // arithmetic shift rounds toward minus infinity
  return static_cast<uint32_t>(static_cast<int64_t>(state) + step);
}

void EstimatorModel::reset() {
  y_p10_ = y_p100_ = y_p1ms_ = y_util_ = 0;
  fixed_ = {0, 0, 0, 0, 0};
  exact_ = {0, 0, 0, 0, 0};
  windows_ = 0;
  block_fixed_ = 0;
  block_exact_ = block_trunc_ = 0;
  block_clamped_ = false;
  sums_fixed_.fill(0);
  sums_exact_.fill(0);
  sums_trunc_.fill(0);
  sums_clamped_.fill(false);
  slot_ = 0;
  block_ended_ = false;
  box_ = BoxResult();
  latch_ = TrimLatch();
  trimmed_ = false;
}

void EstimatorModel::latch_trims(const Config &config, const std::array<int, kPstates> &trims,
                                 const std::array<int, kPstates> &vid) {
  latch_.valid = true;
  for (int k = 2; k < kPstates; k++) {
    int g = trims[k];
    latch_.g[k] = g;
    if (g < 1) continue;
    const PstateEntry &entry = config.pstate[k];

    // V2 by the square of the trimmed VID over the table VID, through the reciprocal RSQ
    uint64_t d = vid[k] >= g ? static_cast<uint64_t>(vid[k] - g) : 0;
    uint64_t q = d * d * config.trim_rsq[k];
    uint64_t f2 = std::min<uint64_t>((q + (1ull << 16)) >> 17, 32768);
    latch_.v2[k] = static_cast<uint32_t>((static_cast<uint64_t>(entry.v2) * f2 + (1u << 14)) >> 15);

    // VLEAK by the ratio per step, one product per step
    uint64_t gain = 32768;
    for (int j = 0; j < g; j++) gain = std::min<uint64_t>((gain * config.trim_lr[k] + (1u << 14)) >> 15, 32768);
    latch_.vleak[k] = static_cast<uint32_t>((static_cast<uint64_t>(entry.vleak) * gain + (1u << 14)) >> 15);

    double ratio = vid[k] > 0 ? static_cast<double>(vid[k] - g) / vid[k] : 0.0;
    latch_.v2_exact[k] = entry.v2 * ratio * ratio;
    latch_.vleak_exact[k] = entry.vleak * std::pow(config.trim_lr[k] / 32768.0, g);
  }
}

void EstimatorModel::window(const Config &config, const std::array<uint32_t, kEvents> &count,
                            int pstate, int temp) {
  const PstateEntry &entry = config.pstate[pstate];
  uint64_t v2 = entry.v2, vleak = entry.vleak;
  double v2_exact = entry.v2, vleak_exact = entry.vleak;
  trimmed_ = latch_.valid && pstate >= 2 && latch_.g[pstate] >= 1;
  if (trimmed_) {
    v2 = latch_.v2[pstate];
    vleak = latch_.vleak[pstate];
    v2_exact = latch_.v2_exact[pstate];
    vleak_exact = latch_.vleak_exact[pstate];
  }

  // FIXED POINT
  uint64_t dynamic_sum = 0, events = 0;
  for (int i = 0; i < kEvents; i++) {
    dynamic_sum += static_cast<uint64_t>(count[i]) * config.weight[i];
    events += count[i];
  }
  uint64_t scaled = std::min<uint64_t>(dynamic_sum >> 12, 0xFFFFFFFFull);
  uint64_t dyn = std::min<uint64_t>((scaled * v2) >> 15, 0xFFFFFull);
  int seg = (temp >> 8) & 15, off = temp & 255;
  uint64_t leak_t =
      std::min<uint64_t>(config.leak_base[seg] + ((static_cast<uint64_t>(config.leak_slope[seg]) * off) >> 8),
                         65535);
  uint64_t leak = (leak_t * vleak) >> 15;
  uint32_t p1us = static_cast<uint32_t>(std::min<uint64_t>(dyn + leak, 0xFFFFFull));
  uint32_t activity = static_cast<uint32_t>(std::min<uint64_t>(events / 4, 65535));

  y_p10_ = ewma_fixed(y_p10_, p1us, config.k_p10, config.m_p10);
  y_p100_ = ewma_fixed(y_p100_, p1us, config.k_p100, config.m_p100);
  y_p1ms_ = ewma_fixed(y_p1ms_, p1us, config.k_p1ms, config.m_p1ms);
  y_util_ = ewma_fixed(y_util_, activity, config.k_util, config.m_util);
  fixed_ = {p1us, y_p10_ >> 12, y_p100_ >> 12, y_p1ms_ >> 12, y_util_ >> 12};

  // DOUBLE PRECISION
  double dyn_real = static_cast<double>(dynamic_sum) / 4096.0;
  double leak_real = config.leak_base[seg] + config.leak_slope[seg] * off / 256.0;
  double dyn_exact = dyn_real * v2_exact / 32768.0;
  double leak_exact = leak_real * vleak_exact / 32768.0;
  double p1us_exact = dyn_exact + leak_exact;
  double activity_exact = events / 4.0;
  // Each EWMA moves by alpha = M / 2^(k+16) of the difference, without rounding
  auto ewma = [](double y, double x, int shift, int coeff) {
    return y + (x - y) * std::ldexp(static_cast<double>(coeff), -(shift + 16));
  };
  exact_.p1us = p1us_exact;
  exact_.p10 = ewma(exact_.p10, p1us_exact, config.k_p10, config.m_p10);
  exact_.p100 = ewma(exact_.p100, p1us_exact, config.k_p100, config.m_p100);
  exact_.p1ms = ewma(exact_.p1ms, p1us_exact, config.k_p1ms, config.m_p1ms);
  exact_.util = ewma(exact_.util, activity_exact, config.k_util, config.m_util);

  // BOXCAR: the block sum of the fixed P1us (24 bits), and beside it the real P1us and the
  // truncation bound of the window
  block_fixed_ += p1us;
  block_exact_ += p1us_exact;
  block_trunc_ += v2 / 32768.0 + vleak / 32768.0 + 2.0;
  block_trunc_ += (dyn_real * std::fabs(v2 - v2_exact) + leak_real * std::fabs(vleak - vleak_exact)) / 32768.0;
  block_clamped_ = block_clamped_ || p1us == 0xFFFFFu;
  block_ended_ = windows_ % 10 == 8;
  windows_++;
  if (!block_ended_) return;
  sums_fixed_[slot_] = block_fixed_ & 0xFFFFFFull;
  sums_exact_[slot_] = block_exact_;
  sums_trunc_[slot_] = block_trunc_;
  sums_clamped_[slot_] = block_clamped_ || block_fixed_ > 0xFFFFFFull;
  slot_ = (slot_ + 1) % 10;
  block_fixed_ = 0;
  block_exact_ = block_trunc_ = 0;
  block_clamped_ = false;
  uint64_t bx = 0;
  double exact = 0, trunc = 0;
  bool clamped = false;
  for (int b = 0; b < 10; b++) {
    bx += sums_fixed_[b];
    exact += sums_exact_[b];
    trunc += sums_trunc_[b];
    clamped = clamped || sums_clamped_[b];
  }
  box_.fixed = static_cast<uint32_t>(std::min<uint64_t>((bx * 5243) >> 19, 0xFFFFFull));
  box_.exact = exact / 100.0;
  box_.tolerance = trunc / 100.0 + 1.0 + 3e-5 * box_.exact;
  box_.clamped = clamped || box_.fixed == 0xFFFFFu;
  box_.block++;
}

}  // namespace harness
