#include "est_ref.h"

#include <algorithm>
#include <cmath>

namespace est_ref {

namespace {

int64_t floor_div_pow2(int64_t value, unsigned k) {
  const int64_t divisor = int64_t{1} << k;
  if (value >= 0) return value / divisor;
  return -((-value + divisor - 1) / divisor);
}

// Real weight of the input, M / 2^(k+16)
double alpha(unsigned k, unsigned m) {
  return std::ldexp(static_cast<double>(m & 0xFFFF), -static_cast<int>(k + 16));
}

}  // namespace

uint32_t ewma_step_scaled(uint32_t y, int64_t target, unsigned k, unsigned m) {
  const int64_t product = (target - int64_t{y}) * int64_t{m & 0xFFFF};
  const int64_t next = int64_t{y} + floor_div_pow2(product, k + 16);
  return static_cast<uint32_t>(next);
}

uint32_t ewma_step(uint32_t y, uint32_t x, unsigned k, unsigned m) {
  return ewma_step_scaled(y, int64_t{x} << kEwmaFracBits, k, m);
}

// FIXED POINT

void Fixed::reset() {
  y_p10_ = 0;
  y_p100_ = 0;
  y_p1ms_ = 0;
  y_util_ = 0;
  for (int j = 0; j < 4; j++) {
    before_[j] = 0;
    input_[j] = 0;
    shift_[j] = 0;
    coeff_[j] = 0;
  }
}

bool Fixed::at_carry(int which) const {
  if (which < 1 || which > 4) return false;
  const int j = which - 1;
  const int64_t target = int64_t{input_[j]} << kEwmaFracBits;
  const uint32_t exact = ewma_step_scaled(before_[j], target, shift_[j], coeff_[j]);
  const uint32_t above = ewma_step_scaled(before_[j], target + 1, shift_[j], coeff_[j]);
  return (exact >> kEwmaFracBits) != (above >> kEwmaFracBits);
}

Result Fixed::window(const Window &w, const Config &c) {
  const unsigned p = w.pstate & 0xF;
  const unsigned seg = (w.temp >> 8) & 0xF;
  const unsigned off = w.temp & 0xFF;

  // dynamic power
  uint64_t d = 0;
  uint64_t events = 0;
  for (int i = 0; i < kEvents; i++) {
    d += uint64_t{w.count[i]} * c.weight[i];
    events += w.count[i];
  }
  const uint64_t s = std::min<uint64_t>(d >> 12, 0xFFFFFFFFull);
  const uint64_t dyn = std::min<uint64_t>((s * c.v2[p]) >> 15, kPowerMax);

  // leakage
  const uint64_t lt =
      std::min<uint64_t>(c.leak_base[seg] + ((uint64_t{c.leak_slope[seg]} * off) >> 8), 65535);
  const uint64_t leak = (lt * c.vleak[p]) >> 15;

  Result r;
  r.p1us = static_cast<uint32_t>(std::min<uint64_t>(dyn + leak, kPowerMax));
  const uint32_t activity = static_cast<uint32_t>(std::min<uint64_t>(events / 4, kUtilMax));

  // last update of each EWMA
  const uint32_t inputs[4] = {r.p1us, r.p1us, r.p1us, activity};
  const uint32_t states[4] = {y_p10_, y_p100_, y_p1ms_, y_util_};
  const unsigned shifts[4] = {c.k_p10, c.k_p100, c.k_p1ms, c.k_util};
  const unsigned coeffs[4] = {c.m_p10, c.m_p100, c.m_p1ms, c.m_util};
  for (int j = 0; j < 4; j++) {
    before_[j] = states[j];
    input_[j] = inputs[j];
    shift_[j] = shifts[j];
    coeff_[j] = coeffs[j];
  }

  // coverage
  if (d >> 32 != 0) coverage_.d_wide++;
  if (events >> 16 != 0) coverage_.events_wide++;
  if ((s * c.v2[p]) >> 15 > kPowerMax) coverage_.dyn_clamp++;
  if (c.leak_base[seg] + ((uint64_t{c.leak_slope[seg]} * off) >> 8) > 65535) {
    coverage_.leak_clamp++;
  }
  if (dyn + leak > kPowerMax) coverage_.p1us_clamp++;
  if (uint64_t{c.leak_slope[seg]} * off >= 256) coverage_.segment[seg]++;
  if (d != 0) coverage_.pstate[p]++;
  for (int j = 0; j < 4; j++) {
    const int64_t diff = (int64_t{inputs[j]} << kEwmaFracBits) - int64_t{states[j]};
    const int64_t product = diff * int64_t{coeffs[j] & 0xFFFF};
    const int64_t mask = (int64_t{1} << (shifts[j] + 16)) - 1;
    if ((product & mask) != 0) {
      if (product > 0) coverage_.rounded_up[j]++;
      else coverage_.rounded_down[j]++;
    }
    coverage_.shift[j][shifts[j] & 15]++;
    if ((coeffs[j] & 0xFFFF) == 0 && diff != 0) coverage_.held[j]++;
    if ((coeffs[j] & 0xFFFF) >= 0x8000) coverage_.coeff_top[j]++;
  }

  // averages
  y_p10_ = ewma_step(y_p10_, r.p1us, c.k_p10, c.m_p10);
  y_p100_ = ewma_step(y_p100_, r.p1us, c.k_p100, c.m_p100);
  y_p1ms_ = ewma_step(y_p1ms_, r.p1us, c.k_p1ms, c.m_p1ms);
  y_util_ = ewma_step(y_util_, activity, c.k_util, c.m_util);

  r.p10 = y_p10_ >> kEwmaFracBits;
  r.p100 = y_p100_ >> kEwmaFracBits;
  r.p1ms = y_p1ms_ >> kEwmaFracBits;
  r.util = y_util_ >> kEwmaFracBits;
  return r;
}

// BOXCAR

uint32_t box_p100b(uint64_t bx) {
  bx &= (uint64_t{1} << 27) - 1;
  return static_cast<uint32_t>(std::min<uint64_t>((bx * kBoxScale) >> 19, kPowerMax));
}

int32_t block_error(uint32_t x_sum, uint32_t p_sum) {
  const int64_t diff = int64_t{x_sum & 0xFFFFFF} - int64_t{p_sum & 0xFFFFFF};
  return static_cast<int32_t>(floor_div_pow2(diff, kBlockErrorShift));
}

void Boxcar::reset() {
  for (int b = 0; b < kBoxBlocks; b++) sums_[b] = 0;
  slot_ = 0;
  acc_ = 0;
  block_sum_ = 0;
  windows_ = 0;
  p100b_ = 0;
}

bool Boxcar::window(uint32_t p1us) {
  const uint64_t k = windows_++;
  acc_ = (acc_ + p1us) & 0xFFFFFF;
  if (k % 10 != 8) return false;
  sums_[slot_] = acc_;
  block_sum_ = acc_;
  slot_ = (slot_ + 1) % kBoxBlocks;
  acc_ = 0;
  uint64_t bx = 0;
  for (int b = 0; b < kBoxBlocks; b++) bx += sums_[b];
  if ((bx * kBoxScale) >> 19 > kPowerMax) clamps_++;
  blocks_++;
  p100b_ = box_p100b(bx);
  return true;
}

// BUSY SHARE

void BusyShare::reset() {
  windows_ = 0;
  sum_ = 0;
  count_ = 0;
  idle_ = false;
  seen_ = false;
  u_ = kShareOne;
}

bool BusyShare::window(unsigned busy) {
  const uint64_t k = windows_++;
  sum_ += busy;
  count_++;
  if (busy == 0) idle_ = true;
  if (k % 10 != 8) return false;
  const bool counts = count_ == 10 && !idle_;
  const unsigned sum = sum_;
  sum_ = 0;
  count_ = 0;
  idle_ = false;
  if (!counts) return false;
  const uint32_t v = std::min<uint32_t>((uint64_t{sum} * kShareScale) >> 10, kShareOne);
  const int64_t diff = int64_t{v} - int64_t{u_};
  const int64_t size = diff < 0 ? -diff : diff;
  if (!seen_ || size > int64_t{u_ >> kShareJump}) {
    if (seen_) jumps_++;
    u_ = v;
  } else {
    u_ = static_cast<uint32_t>(int64_t{u_} + floor_div_pow2(diff, kShareShift));
  }
  seen_ = true;
  updates_++;
  return true;
}

uint32_t share_factor(uint32_t f, uint32_t u) {
  return static_cast<uint32_t>((uint64_t{f & 0xFFFF} * (u & 0x1FFFF)) >> 15);
}

// ACTIVITY

void Activity::reset() {
  single_ = 0;
  entered_ = false;
  for (unsigned q = 0; q < kPStates; q++) {
    act_[q] = 0;
    seen_[q] = false;
    age_[q] = kFresh + 1;
  }
}

void Activity::enter(unsigned p, uint32_t ab, unsigned k) {
  p &= 15;
  if (p < kActiveMin) return;
  const int64_t target = int64_t{ab & 0xFFFFFF} << kActFrac;
  const auto step = [&](uint32_t value) {
    return static_cast<uint32_t>(int64_t{value} + floor_div_pow2(target - int64_t{value}, k & 15));
  };

  single_ = entered_ ? step(single_) : static_cast<uint32_t>(target);
  entered_ = true;

  const bool was_fresh = fresh(p);
  const uint32_t before = act_[p];
  if (!seen_[p] || !was_fresh) {
    if (seen_[p]) loads_stale_++;
    act_[p] = static_cast<uint32_t>(target);
  } else {
    if (age_[p] == kFresh) steps_at_limit_++;
    act_[p] = step(before);
  }
  seen_[p] = true;

  // Rule 1: a load change ends the freshness of the other fresh states
  const uint32_t moved = act_[p] > before ? act_[p] - before : before - act_[p];
  if (was_fresh && uint64_t{moved} > (uint64_t{before} * kBandNum) >> 8) {
    for (unsigned q = kActiveMin; q < kPStates; q++) {
      if (q != p && fresh(q)) age_[q] = kFresh + 1;
    }
  }

  // Rule 2
  age_[p] = 0;
}

void Activity::block_end() {
  for (unsigned q = kActiveMin; q < kPStates; q++) {
    if (age_[q] < kFresh + 1) age_[q]++;
  }
}

int Activity::source(unsigned q) const {
  q &= 15;
  if (q < kActiveMin) return kNoSource;
  for (unsigned d = 0; d < kPStates; d++) {
    if (q >= kActiveMin + d && fresh(q - d)) return static_cast<int>(q - d);
    if (q + d < kPStates && fresh(q + d)) return static_cast<int>(q + d);
  }
  return kNoSource;
}

uint32_t Activity::table_activity(unsigned q, uint32_t act_init) const {
  const int r = source(q);
  if (r != kNoSource) return act_[r] >> kActFrac;
  return entered_ ? single_ >> kActFrac : act_init & 0xFFFFFF;
}

// DOUBLE PRECISION

void Real::reset() {
  y_p10_ = 0.0;
  y_p100_ = 0.0;
  y_p1ms_ = 0.0;
  y_util_ = 0.0;
}

RealResult Real::window(const Window &w, const Config &c) {
  const unsigned p = w.pstate & 0xF;
  const unsigned seg = (w.temp >> 8) & 0xF;
  const double off = static_cast<double>(w.temp & 0xFF);
  const double v2 = c.v2[p] / 32768.0;
  const double vleak = c.vleak[p] / 32768.0;

  double d = 0.0;
  double events = 0.0;
  for (int i = 0; i < kEvents; i++) {
    d += static_cast<double>(w.count[i]) * c.weight[i];
    events += w.count[i];
  }
  const double s = std::min(d / 4096.0, 4294967295.0);
  const double dyn = std::min(s * v2, static_cast<double>(kPowerMax));
  const double lt = std::min(c.leak_base[seg] + c.leak_slope[seg] * off / 256.0, 65535.0);
  const double leak = lt * vleak;

  RealResult r;
  r.p1us = std::min(dyn + leak, static_cast<double>(kPowerMax));
  const double activity = std::min(events / 4.0, static_cast<double>(kUtilMax));

  y_p10_ += (r.p1us - y_p10_) * alpha(c.k_p10, c.m_p10);
  y_p100_ += (r.p1us - y_p100_) * alpha(c.k_p100, c.m_p100);
  y_p1ms_ += (r.p1us - y_p1ms_) * alpha(c.k_p1ms, c.m_p1ms);
  y_util_ += (activity - y_util_) * alpha(c.k_util, c.m_util);

  r.p10 = y_p10_;
  r.p100 = y_p100_;
  r.p1ms = y_p1ms_;
  r.util = y_util_;
  return r;
}

}  // namespace est_ref
