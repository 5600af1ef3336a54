#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>

#include "alb_model_pred.h"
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

// Prediction of the fixed-point model, stepped once per cycle by the testbench
alb::Predictor predictor;
std::array<unsigned, alb::kPredStates> pred_ratio{};
uint64_t pred_cycle = 0;
uint64_t pred_windows = 0;
unsigned pred_pos = 0;
bool pred_started = false;
uint32_t pred_act_init = alb::kActInitReset;
bool pred_work_pend = true;
uint64_t pred_used = 0, pred_moves = 0, pred_dropped = 0, pred_box_stretched = 0;
uint64_t pred_idle = 0, pred_idle_dropped = 0, pred_from_init = 0;
uint64_t pred_band = 0, pred_filled = 0, pred_none_fresh = 0, pred_tie = 0;
uint64_t pred_partial = 0;  // used windows with work pending in only part of their cycles

// The model supplies the groups that enter, with their state and activity per busy cycle. The
// activities, ages and sources of every table, the busy share, the table built from them and PPB
// from the cap tick's copy are formed here, and the activities and ages are compared with the
// model's at every window end.
est_ref::Activity activity;
uint64_t activity_mismatches = 0;
est_ref::BusyShare share;
est_ref::Boxcar pred_box;
alb::PredTable expect_table, expect_work, tick_table, tick_next;
bool move_pending = false, tick_pending = false, ppb_pending = false;
uint64_t move_due = 0, ppb_due = 0;
uint32_t expect_ppb = 0, ppb_next = 0;
int32_t expect_block_error = 0, block_error_next = 0;
uint64_t block_errors = 0, block_errors_negative = 0;  // block ends with EB not 0, below 0
uint64_t group_restarts = 0, group_partial = 0, group_saturated = 0;

void activity_mismatch(uint64_t index, const char *what, unsigned q, uint64_t reference, uint64_t model) {
  if (activity_mismatches++ < 10) {
    std::printf("est_dpi: window %llu: %s[%u] is %llu in the reference, %llu in the model\n",
                static_cast<unsigned long long>(index), what, q, static_cast<unsigned long long>(reference),
                static_cast<unsigned long long>(model));
    std::fflush(stdout);
  }
}

void compare_activity(const alb::PredTrace &t, uint64_t index) {
  if (activity.entered() != predictor.entered()) {
    activity_mismatch(index, "entered", 0, activity.entered(), predictor.entered());
  }
  if (activity.single() != predictor.activity_raw()) {
    activity_mismatch(index, "A", 0, activity.single(), predictor.activity_raw());
  }
  for (unsigned q = est_ref::kActiveMin; q < alb::kPredStates; q++) {
    if (activity.state(q) != predictor.state_activity_raw(q)) {
      activity_mismatch(index, "A", q, activity.state(q), predictor.state_activity_raw(q));
    }
    if (activity.age(q) != predictor.age(q)) activity_mismatch(index, "age", q, activity.age(q), predictor.age(q));
    if (!t.formed) continue;
    const int r = activity.source(q);
    const unsigned source = r == est_ref::kNoSource ? alb::kPredSourceSingle : static_cast<unsigned>(r);
    if (source != t.source[q]) activity_mismatch(index, "source", q, source, t.source[q]);
  }
}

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

void est_dpi_set_coeffs(int m_p10, int m_p100, int m_p1ms, int m_util) {
  config.m_p10 = static_cast<unsigned>(m_p10) & 0xFFFF;
  config.m_p100 = static_cast<unsigned>(m_p100) & 0xFFFF;
  config.m_p1ms = static_cast<unsigned>(m_p1ms) & 0xFFFF;
  config.m_util = static_cast<unsigned>(m_util) & 0xFFFF;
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

// Carry case of a shift: window A, at shift 12 and M = 65535 from a zero state, leaves the state
// at first - 1 (in 2^-12 mW); window B at the shift and the coefficient returned ends on a
// fraction of 0xFFF with a product remainder of at least 2^(k+16) - M, so that 2^-12 mW more input
// would carry into the output. Both inputs are at least 20,000 mW and fit 16 bits. The search
// walks d = x_B x 2^12 - (first - 1) upward from one product wrap to the next, trying
// coefficients down from 65534 - 2311 k (the reset ones at shifts 3, 6 and 9). Returns 0 if no
// case is found.
int est_dpi_carry_case(int shift, int *coeff, int *first, int *second) {
  const unsigned k = static_cast<unsigned>(shift) & 15;
  const int64_t divisor = int64_t{1} << (k + 16);
  unsigned start = 65534 - 2311 * k;
  if (k == 3) start = 49893;
  if (k == 6) start = 41734;
  if (k == 9) start = 33538;
  for (unsigned m = start; m > start - 256; m--) {
    int64_t d = int64_t{20000} << est_ref::kEwmaFracBits;
    const int64_t d_end = int64_t{65535} << est_ref::kEwmaFracBits;
    while (d <= d_end) {
      const int64_t remainder = (d * m) % divisor;
      if (remainder < divisor - m) {
        d += (divisor - m - remainder + m - 1) / m;
        continue;
      }
      const int64_t x_b = (d + 4095) >> est_ref::kEwmaFracBits;
      const uint32_t y_a = static_cast<uint32_t>((x_b << est_ref::kEwmaFracBits) - d);
      const uint32_t y_b = est_ref::ewma_step(y_a, static_cast<uint32_t>(x_b), k, m);
      const uint32_t above = est_ref::ewma_step_scaled(y_a, (x_b << est_ref::kEwmaFracBits) + 1, k, m);
      if ((y_b & 0xFFF) == 0xFFF && (above >> est_ref::kEwmaFracBits) != (y_b >> est_ref::kEwmaFracBits) &&
          est_ref::ewma_step(0, y_a + 1, 12, 65535) == y_a) {
        *coeff = static_cast<int>(m);
        *first = static_cast<int>(y_a + 1);
        *second = static_cast<int>(x_b);
        return 1;
      }
      d++;
    }
  }
  return 0;
}

// item: 0 dyn clamp, 1 leakage clamp, 2 P1us clamp, 3 leakage segment,
// 4 P-state, 5 EWMA rounded up, 6 EWMA rounded down, 7 shift of EWMA index/16,
// 8 D of 2^32 or more, 9 event sum of 2^16 or more, 10 EWMA held by M = 0,
// 11 EWMA with M of 2^15 or more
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
    case 10: return static_cast<int>(c.held[index & 3]);
    case 11: return static_cast<int>(c.coeff_top[index & 3]);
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

// PREDICTION
void est_pred_reset() {
  alb::pred_set_law(alb::PredLaw());
  predictor.reset();
  activity.reset();
  share.reset();
  pred_box.reset();
  expect_table = expect_work = tick_table = tick_next = alb::PredTable();
  move_pending = tick_pending = ppb_pending = false;
  expect_ppb = ppb_next = 0;
  expect_block_error = block_error_next = 0;
  pred_windows = 0;
  pred_pos = 0;
  pred_started = false;
}

void est_pred_set_ratio(int pstate, int ratio) {
  pred_ratio[pstate & 15] = static_cast<unsigned>(ratio) & 1023;
}

// ACT_INIT as the next window ends see it, and i_work_pend of the next est_pred_cycle. Until they
// are called, ACT_INIT holds its reset value and work is pending in every cycle.
void est_pred_set_act_init(int value) { pred_act_init = static_cast<uint32_t>(value) & 0xFFFFFF; }
void est_pred_set_work_pend(int pending) { pred_work_pend = pending != 0; }

// The window set up for est_dpi_window closes in this cycle; no trim is in force here, so every
// state takes its table factors.
void est_pred_window(int k_act, int pstate) {
  uint64_t d = 0;
  for (int i = 0; i < est_ref::kEvents; i++) d += static_cast<uint64_t>(window.count[i]) * config.weight[i];
  const unsigned seg = (window.temp >> 8) & 15, off = window.temp & 0xFF;
  const uint32_t lt = config.leak_base[seg] + ((static_cast<uint32_t>(config.leak_slope[seg]) * off) >> 8);
  alb::PredWindow w;
  w.cycle = pred_cycle;
  w.index = pred_windows++;
  w.s = static_cast<uint32_t>(std::min<uint64_t>(d >> 12, 0xFFFFFFFFu));
  w.lt = std::min<uint32_t>(lt, 65535);
  w.p1us = fixed_result.p1us;
  w.pstate = static_cast<unsigned>(pstate) & 15;
  w.k_act = static_cast<unsigned>(k_act) & 15;
  w.act_init = pred_act_init;
  w.corr = 0;
  w.ratio = pred_ratio;
  for (unsigned q = 0; q < alb::kPredStates; q++) {
    w.v2[q] = config.v2[q];
    w.vleak[q] = config.vleak[q];
  }
  predictor.window(w);
  if (predictor.trace().window_used) pred_used++;
  const alb::PredTrace &t = predictor.trace();

  // Activity and ages of the reference, checked against the model
  if (t.window_used) activity.enter(t.state, t.a_busy, w.k_act);
  if (t.block_end) activity.block_end();
  compare_activity(t, w.index);

  const unsigned busy = t.low >= 400 ? 0 : 400 - t.low;
  if (t.used && busy != 400) pred_partial++;
  share.window(busy);

  // PPB input from the table of the latest cap tick, I = 0
  const uint32_t x = t.steady && tick_table.valid ? tick_table.pp[w.pstate] : w.p1us;
  if (pred_box.window(x)) {
    ppb_next = pred_box.p100b();
    // The boxcar of P1us has already taken this window in est_dpi_window
    block_error_next = est_ref::block_error(pred_box.block_sum(), boxcar.block_sum());
    if (block_error_next != 0) block_errors++;
    if (block_error_next < 0) block_errors_negative++;
    ppb_due = w.cycle + alb::kPredBoxLatency - 1;
    ppb_pending = true;
  }

  if (t.formed) {
    for (unsigned q = 0; q < alb::kPredStates; q++) {
      const uint32_t a_q = activity.table_activity(q, w.act_init);
      const uint32_t fu = est_ref::share_factor(t.f[q], share.u());
      expect_work.pp[q] = alb::pred_power(a_q, fu, t.lt, t.vleak[q], q >= 2);
    }
    move_pending = true;
    move_due = w.cycle + alb::kPredMoveLatency - 1;
  }
  if (t.group_restarted) group_restarts++;
  if (t.group_entered && t.group_count < alb::kGroupWindows) group_partial++;
  if (t.group_entered && t.a_busy == 0xFFFFFF) group_saturated++;
  if (t.dropped && !t.idle) pred_dropped++;
  if (t.dropped && t.idle) pred_idle_dropped++;
  if (t.box_stretched) pred_box_stretched++;
  if (t.idle) pred_idle++;
  if (t.formed && t.from_act_init) pred_from_init++;
  if (t.window_used && t.changed != 0) pred_band++;
  if (t.formed) {
    bool filled = false, fresh = false, tie = false;
    for (unsigned q = 2; q < alb::kPredStates; q++) {
      const unsigned r = t.source[q];
      if (r == q) fresh = true;
      if (r != q && r < alb::kPredStates) {
        filled = true;
        // a fresh state as far above q as r is below it lost the tie
        if (r < q && q + (q - r) < alb::kPredStates && t.source[q + (q - r)] == q + (q - r)) tie = true;
      }
    }
    if (filled) pred_filled++;
    if (!fresh && !t.from_act_init) pred_none_fresh++;
    if (tie) pred_tie++;
  }
}

// Inputs of this cycle, after any window end in it
void est_pred_cycle(int aligned, int win_start, int settled, int busy, int stretch) {
  if (!pred_started) {
    predictor.start_recip(pred_cycle, pred_ratio);
    pred_started = true;
  }
  if (aligned) {
    pred_pos = win_start ? 0 : pred_pos + 1;
    predictor.observe(pred_pos, busy != 0, false, stretch != 0, static_cast<unsigned>(settled) & 15, pred_work_pend);
  }
  predictor.advance(pred_cycle);
  if (move_pending && pred_cycle == move_due) {
    move_pending = false;
    if (!expect_table.valid || expect_table.pp != expect_work.pp) pred_moves++;
    expect_table.pp = expect_work.pp;
    expect_table.valid = true;
  }
  if (ppb_pending && pred_cycle == ppb_due) {
    ppb_pending = false;
    expect_ppb = ppb_next;
    expect_block_error = block_error_next;
  }
  if (tick_pending) {
    tick_pending = false;
    tick_table = tick_next;
  }
  pred_cycle++;
}

// A cap tick in this cycle copies the table visible in it, and the copy is in use from the next.
void est_pred_tick() {
  predictor.snap_tick();
  tick_next = expect_table;
  tick_pending = true;
}

int est_pred_pp(int q) { return static_cast<int>(expect_table.pp[q & 15]); }
int est_pred_valid() { return expect_table.valid ? 1 : 0; }
int est_pred_ppb() { return static_cast<int>(expect_ppb); }
int est_pred_block_error() { return static_cast<int>(expect_block_error); }
int est_pred_share() { return static_cast<int>(share.u()); }
int est_pred_activity() { return static_cast<int>(predictor.activity()); }
int est_pred_state_activity(int q) { return static_cast<int>(predictor.state_activity(static_cast<unsigned>(q) & 15)); }
int est_pred_age(int q) { return static_cast<int>(predictor.age(static_cast<unsigned>(q) & 15)); }
int est_pred_held() { return static_cast<int>(predictor.held()); }
int est_pred_ref_state_activity(int q) { return static_cast<int>(activity.state(static_cast<unsigned>(q) & 15)); }
int est_pred_ref_mismatches() { return static_cast<int>(activity_mismatches); }
// item: 0 groups entered into the activity, 1 table moves that changed it, 2 window ends at which
// a stretched window dropped held-back windows, 3 stretched windows entered into PPB as predicted,
// 4 idle windows, 5 window ends at which an idle window dropped held-back windows, 6 tables formed
// from ACT_INIT, 7 entries that ended the freshness of other states, 8 tables with a state filled
// from another, 9 tables from the single activity with no state fresh, 10 tables with a fill
// decided by a tie, 11 used windows with work pending in part of their cycles, 12 and 13 busy share
// updates and jumps, 14 block ends with EB not 0, 15 with EB below 0, 16 adds that emptied the
// sums of another state, 17 groups that entered with fewer than ten windows, 18 groups that
// entered with their activity per busy cycle saturated, 19 groups that loaded a stale state, 20
// groups that stepped a state aged exactly FRESH
int est_pred_cover(int item) {
  switch (item) {
    case 0: return static_cast<int>(pred_used);
    case 1: return static_cast<int>(pred_moves);
    case 2: return static_cast<int>(pred_dropped);
    case 3: return static_cast<int>(pred_box_stretched);
    case 4: return static_cast<int>(pred_idle);
    case 5: return static_cast<int>(pred_idle_dropped);
    case 6: return static_cast<int>(pred_from_init);
    case 7: return static_cast<int>(pred_band);
    case 8: return static_cast<int>(pred_filled);
    case 9: return static_cast<int>(pred_none_fresh);
    case 11: return static_cast<int>(pred_partial);
    case 12: return static_cast<int>(share.updates());
    case 13: return static_cast<int>(share.jumps());
    case 14: return static_cast<int>(block_errors);
    case 15: return static_cast<int>(block_errors_negative);
    case 16: return static_cast<int>(group_restarts);
    case 17: return static_cast<int>(group_partial);
    case 18: return static_cast<int>(group_saturated);
    case 19: return static_cast<int>(activity.loads_stale());
    case 20: return static_cast<int>(activity.steps_at_fresh_limit());
    default: return static_cast<int>(pred_tie);
  }
}

}  // extern "C"
