#include "est_ref.h"

namespace {

est_ref::Config config;
est_ref::Window window;
est_ref::Fixed fixed_model;
est_ref::Boxcar boxcar;
bool block_end = false;
est_ref::Real real_model;
est_ref::Result fixed_result;
est_ref::RealResult real_result;

}  // namespace

extern "C" {

void est_dpi_reset() {
  fixed_model.reset();  // coverage is kept across resets
  boxcar.reset();
  block_end = false;
  real_model.reset();
  fixed_result = {};
  real_result = {};
}

void est_dpi_set_weight(int index, int weight) {
  config.weight[index & 31] = static_cast<uint16_t>(weight);
}

void est_dpi_set_leak(int segment, int base, int slope) {
  config.leak_base[segment & 15] = static_cast<uint16_t>(base);
  config.leak_slope[segment & 15] = static_cast<uint16_t>(slope);
}

void est_dpi_set_pstate(int pstate, int v2, int vleak) {
  config.v2[pstate & 15] = static_cast<uint16_t>(v2);
  config.vleak[pstate & 15] = static_cast<uint16_t>(vleak);
}

void est_dpi_set_shifts(int k_p10, int k_p100, int k_p1ms, int k_util) {
  config.k_p10 = static_cast<unsigned>(k_p10) & 15;
  config.k_p100 = static_cast<unsigned>(k_p100) & 15;
  config.k_p1ms = static_cast<unsigned>(k_p1ms) & 15;
  config.k_util = static_cast<unsigned>(k_util) & 15;
}

void est_dpi_set_count(int index, int count) {
  window.count[index & 31] = static_cast<uint16_t>(count);
}

// Runs both models on the window set up above.
void est_dpi_window(int pstate, int temp) {
  window.pstate = static_cast<unsigned>(pstate) & 15;
  window.temp = static_cast<unsigned>(temp) & 0xFFF;
  fixed_result = fixed_model.window(window, config);
  real_result = real_model.window(window, config);
  block_end = boxcar.window(fixed_result.p1us);
}

// Boxcar after the latest window: whether it ended a block, and P100B
int est_dpi_block_end() { return block_end ? 1 : 0; }
int est_dpi_p100b() { return static_cast<int>(boxcar.p100b()); }
// item: 0 blocks ended, 1 blocks whose P100B clamped, 2 windows since reset
int est_dpi_box_cover(int item) {
  switch (item) {
    case 0: return static_cast<int>(boxcar.blocks());
    case 1: return static_cast<int>(boxcar.clamps());
    default: return static_cast<int>(boxcar.windows());
  }
}

// which: 0 P1us, 1 P10, 2 P100, 3 P1ms, 4 U10
int est_dpi_fixed(int which) {
  switch (which) {
    case 0: return static_cast<int>(fixed_result.p1us);
    case 1: return static_cast<int>(fixed_result.p10);
    case 2: return static_cast<int>(fixed_result.p100);
    case 3: return static_cast<int>(fixed_result.p1ms);
    default: return static_cast<int>(fixed_result.util);
  }
}

// which: 1 P10, 2 P100, 3 P1ms, 4 U10
int est_dpi_at_carry(int which) { return fixed_model.at_carry(which) ? 1 : 0; }

// item: 0 dyn clamp, 1 leakage clamp, 2 P1us clamp, 3 leakage segment,
// 4 P-state, 5 EWMA rounded up, 6 EWMA rounded down, 7 shift of EWMA index/16,
// 8 D of 2^32 or more, 9 event sum of 2^16 or more
int est_dpi_cover(int item, int index) {
  const est_ref::Coverage &c = fixed_model.coverage();
  switch (item) {
    case 0: return static_cast<int>(c.dyn_clamp);
    case 1: return static_cast<int>(c.leak_clamp);
    case 2: return static_cast<int>(c.p1us_clamp);
    case 3: return static_cast<int>(c.segment[index & 15]);
    case 4: return static_cast<int>(c.pstate[index & 15]);
    case 5: return static_cast<int>(c.rounded_up[index & 3]);
    case 6: return static_cast<int>(c.rounded_down[index & 3]);
    case 7: return static_cast<int>(c.shift[(index >> 4) & 3][index & 15]);
    case 8: return static_cast<int>(c.d_wide);
    default: return static_cast<int>(c.events_wide);
  }
}

double est_dpi_real(int which) {
  switch (which) {
    case 0: return real_result.p1us;
    case 1: return real_result.p10;
    case 2: return real_result.p100;
    case 3: return real_result.p1ms;
    default: return real_result.util;
  }
}

}  // extern "C"
