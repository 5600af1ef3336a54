#include "alb_model_pred.h"

#include <algorithm>
#include <cstdio>

#include "alb_model.h"

namespace alb {

// TABLE ARITHMETIC
uint32_t pred_recip(unsigned ratio) {
  ratio &= 1023;
  if (ratio <= 64) return 65535;

  // Restoring division of 2^22: bits 22 to 16 of the dividend leave a remainder of 64, below the
  // divisor, so only the 16 quotient bits below them are run
  uint32_t rem = 64, q = 0;
  for (int i = 15; i >= 0; i--) {
    rem <<= 1;
    q <<= 1;
    if (rem >= ratio) {
      rem -= ratio;
      q |= 1;
    }
  }
  return q;
}

uint32_t pred_factor(unsigned ratio, unsigned v2) {
  uint64_t product = static_cast<uint64_t>(ratio & 1023) * (v2 & 0xFFFF);
  return static_cast<uint32_t>(std::min<uint64_t>((product + 512) >> 10, 0xFFFF));
}

uint32_t pred_window_activity(uint32_t s, uint32_t rr) {
  uint64_t product = static_cast<uint64_t>(s) * (rr & 0xFFFF);
  return static_cast<uint32_t>(std::min<uint64_t>(product >> 12, 0xFFFFFF));
}

uint32_t pred_ewma(uint32_t state, uint32_t input, unsigned shift) {
  int64_t diff = (static_cast<int64_t>(input) << 8) - static_cast<int64_t>(state);
  int64_t next = static_cast<int64_t>(state) + (diff >> shift);
  return static_cast<uint32_t>(next);
}

uint32_t pred_busy_activity(uint32_t a, unsigned busy) {
  if (busy == 0) return a & 0xFFFFFF;
  const uint64_t scaled = static_cast<uint64_t>(a & 0xFFFFFF) * kWindowCycles / busy;
  return static_cast<uint32_t>(std::min<uint64_t>(scaled, 0xFFFFFF));
}

uint32_t pred_busy_sample(uint32_t block_busy) {
  const uint64_t v = (static_cast<uint64_t>(block_busy & 0xFFF) * kBusyScale) >> 10;
  return static_cast<uint32_t>(std::min<uint64_t>(v, kBusyOne));
}

uint32_t pred_busy_step(uint32_t u, uint32_t v, bool first, bool *jump) {
  const int64_t diff = static_cast<int64_t>(v) - static_cast<int64_t>(u);
  const bool load = first || std::llabs(diff) > static_cast<int64_t>(u >> pred_law().busy_jump);
  if (jump) *jump = load;
  if (load) return v;
  return static_cast<uint32_t>(static_cast<int64_t>(u) + (diff >> kBusyShift));
}

uint32_t pred_busy_factor(uint32_t f, uint32_t u) {
  return static_cast<uint32_t>((static_cast<uint64_t>(f & 0xFFFF) * (u & 0xFFFF)) >> 15);
}

uint32_t pred_power(uint32_t a, uint32_t f, uint32_t lt, uint32_t vleak, bool dynamic) {
  uint64_t dyn = dynamic ? (static_cast<uint64_t>(a & 0xFFFFFF) * (f & 0xFFFF)) >> 15 : 0;
  uint64_t leak = (static_cast<uint64_t>(lt & 0xFFFF) * (vleak & 0xFFFF)) >> 15;
  return static_cast<uint32_t>(std::min<uint64_t>(dyn + leak, 0xFFFFF));
}

unsigned pred_count(uint32_t e_eff, uint32_t low, uint32_t high) {
  if (e_eff < low || high <= low) return 0;
  int64_t lhs = 20 * static_cast<int64_t>(e_eff - low);
  int64_t step = static_cast<int64_t>(high - low);
  unsigned n = 0;
  for (int k = 1; k <= 10; k++) n += lhs >= (2 * k - 1) * step;
  return n;
}

// LAW OPTIONS
namespace {
PredLaw chosen_law;
}

void pred_set_law(const PredLaw &law) { chosen_law = law; }
const PredLaw &pred_law() { return chosen_law; }

// CAP LAW
int32_t pred_block_error(uint32_t x_sum, uint32_t p_sum) {
  const int64_t d = static_cast<int64_t>(x_sum & 0xFFFFFF) - static_cast<int64_t>(p_sum & 0xFFFFFF);
  return static_cast<int32_t>(d >> kBlockErrorShift);  // arithmetic: toward minus infinity
}

PredCapState pred_cap_step(const PredCapState &state, const PredCapConfig &config, uint32_t budget,
                           const PredTable &table, uint32_t ppb, uint32_t p100b) {
  return pred_cap_step_error(state, config, budget, table, static_cast<int64_t>(ppb) - static_cast<int64_t>(p100b));
}

PredCapState pred_cap_step_error(const PredCapState &state, const PredCapConfig &config, uint32_t budget,
                                 const PredTable &table, int64_t error_in) {
  PredCapState next = state;
  next.ceiling = 15;
  if (!config.enable || !table.valid) return next;

  // Correction
  int64_t error = std::clamp<int64_t>(error_in, -32768, 32767);
  int64_t pterm = (static_cast<int64_t>(config.kp) * error) >> config.eshift;
  int64_t iterm = (static_cast<int64_t>(config.ki) * error) >> config.eshift;
  int64_t limit = static_cast<int64_t>(budget >> chosen_law.clamp_shift) << kCorrFraction;
  int64_t corr = std::clamp<int64_t>(static_cast<int64_t>(state.corr) + iterm, -limit, limit);
  int64_t eff = static_cast<int64_t>(budget) + ((corr + pterm) >> kCorrFraction);
  next.corr = static_cast<int32_t>(corr);
  next.error = static_cast<int32_t>(error);
  next.e_eff = static_cast<uint32_t>(std::clamp<int64_t>(eff, 0, 0xFFFFF));

  // Pair and count
  unsigned lo = 0;
  for (unsigned q = 0; q < kPredStates; q++)
    if (table.pp[q] <= next.e_eff) lo = q;
  unsigned n = 0;
  if (lo < 15) n = pred_count(next.e_eff, table.pp[lo], table.pp[lo + 1]);
  next.lo = lo;
  next.n = n;
  next.ceiling = lo < 15 && state.j < n ? lo + 1 : lo;
  next.j = (state.j + 1) % 10;
  return next;
}

// ESTIMATOR SIDE
void Predictor::reset() {
  rr_.fill(0);
  rr_next_.fill(0);
  rr_ready_ = rr_pending_ = false;
  rr_due_ = 0;
  win_held_ = win_closed_held_ = false;
  win_stretched_ = win_closed_stretched_ = 0;
  win_low_ = win_closed_low_ = 0;
  win_closed_idle_ = false;
  last_idle_ = false;
  stretch_history_ = 0;
  win_p_ = win_closed_p_ = 0;
  queue_.clear();
  act_ = 0;
  act_seen_ = false;
  busy_u_ = kBusyOne;
  busy_seen_ = false;
  block_busy_ = 0;
  block_windows_ = 0;
  block_idle_ = false;
  entries_ = 0;
  law_ = chosen_law;
  act_state_.fill(0);
  state_seen_.fill(false);
  age_.fill(law_.fresh + 1);
  table_ = PredTable();
  tick_table_ = tick_next_ = PredTable();
  tick_pending_ = false;
  work_.fill(0);
  move_pending_ = false;
  move_due_ = 0;
  before_move_.fill(0);
  moved_ = false;
  moved_cycle_ = 0;
  block_sums_.fill(0);
  block_slot_ = 0;
  block_acc_ = 0;
  ppb_ = ppb_next_ = 0;
  block_p_acc_ = 0;
  block_error_ = block_error_next_ = 0;
  group_a_ = group_busy_ = 0;
  group_count_ = group_p_ = 0;
  group_id_ = 0;
  ppb_pending_ = false;
  ppb_due_ = 0;
  trace_ = PredTrace();
  trace_.age = age_;
}

void Predictor::start_recip(uint64_t cycle, const std::array<unsigned, kPredStates> &ratio) {
  for (unsigned q = 0; q < kPredStates; q++) rr_next_[q] = pred_recip(ratio[q]);
  rr_ready_ = false;
  rr_pending_ = true;
  rr_due_ = cycle + kRecipRun - 1;
}

void Predictor::adopt(uint64_t cycle, const std::array<unsigned, kPredStates> &ratio) {
  // advance() has already taken a move due in this cycle, and the adoption drops it
  if (moved_ && moved_cycle_ == cycle) table_.pp = before_move_;
  table_.valid = false;
  move_pending_ = false;
  start_recip(cycle + 1, ratio);
}

void Predictor::observe(unsigned window_pos, bool busy, bool gated, bool stretched, unsigned settled,
                        bool work_pend) {
  const bool held = !busy && !gated;
  if (window_pos == 0) {
    win_held_ = held;
    win_stretched_ = stretched ? 1 : 0;
    win_low_ = work_pend ? 0 : 1;
    win_p_ = settled;
  } else {
    win_held_ = win_held_ && held && settled == win_p_;
    if (stretched) win_stretched_++;
    if (!work_pend) win_low_++;
  }
  if (window_pos == kWindowCycles - 1) {
    win_closed_held_ = win_held_;
    win_closed_stretched_ = win_stretched_;
    win_closed_low_ = win_low_;
    win_closed_idle_ = win_low_ >= law_.idle_low;
    win_closed_p_ = win_p_;
  }
}

void Predictor::snap_tick() {
  tick_next_ = table_;
  tick_pending_ = true;
}

bool Predictor::fresh(unsigned q) const { return age_[q % kPredStates] <= law_.fresh; }

int Predictor::nearest_fresh(unsigned q) const {
  for (unsigned d = 0; d < kPredStates; d++) {
    if (q >= 2 + d && fresh(q - d)) return static_cast<int>(q - d);
    if (q + d < kPredStates && fresh(q + d)) return static_cast<int>(q + d);
  }
  return -1;
}

// A held-back window enters: the single activity, A[p], and the ages in the specified order
void Predictor::enter(const Held &h, unsigned shift) {
  const unsigned p = h.p;
  trace_.window_used = true;
  trace_.entered_index = h.index;
  trace_.first = !act_seen_;
  trace_.s = h.s;
  trace_.rr = h.rr;
  trace_.ratio = h.ratio;
  trace_.a_window = h.a;
  trace_.busy_window = h.busy;
  trace_.a_busy = h.ab;
  act_ = act_seen_ ? pred_ewma(act_, h.ab, shift) : h.ab << 8;
  act_seen_ = true;
  entries_++;

  const bool was_fresh = fresh(p);
  const uint32_t before = act_state_[p];
  const bool load = !state_seen_[p] || (law_.reload && !was_fresh);
  act_state_[p] = load ? h.ab << 8 : pred_ewma(before, h.ab, shift);
  state_seen_[p] = true;
  trace_.state = p;
  trace_.state_loaded = load;
  trace_.state_was_fresh = was_fresh;
  trace_.a_state = act_state_[p] >> 8;

  // Load change: the other fresh states go stale, or follow the present one
  const uint32_t moved = act_state_[p] > before ? act_state_[p] - before : before - act_state_[p];
  if (was_fresh && moved > ((static_cast<uint64_t>(before) * law_.band) >> 8)) {
    for (unsigned q = 2; q < kPredStates; q++) {
      if (q == p || !fresh(q)) continue;
      trace_.changed |= 1u << q;
      if (!law_.scale) {
        age_[q] = law_.fresh + 1;
        continue;
      }
      const uint64_t scaled = static_cast<uint64_t>(act_state_[q]) * act_state_[p] / std::max<uint32_t>(before, 1);
      act_state_[q] = static_cast<uint32_t>(std::min<uint64_t>(scaled, 0xFFFFFFFFu));
    }
  }
  age_[p] = 0;
}

// A window that enters is added to the sums of its group; sums of another group or state are
// emptied first
void Predictor::add_to_group(const Held &h) {
  const uint64_t id = h.index / kGroupWindows;
  trace_.group_restarted = group_count_ > 0 && (h.p != group_p_ || id != group_id_);
  if (trace_.group_restarted) {
    group_a_ = group_busy_ = 0;
    group_count_ = 0;
  }
  group_id_ = id;
  group_p_ = h.p;
  group_a_ = (group_a_ + (h.a & 0xFFFFFF)) & 0xFFFFFFF;
  group_busy_ = (group_busy_ + h.busy) & 0xFFF;
  group_count_++;
  trace_.accumulated = true;
  trace_.acc_index = h.index;
  trace_.acc_s = h.s;
  trace_.acc_rr = h.rr;
  trace_.acc_ratio = h.ratio;
  trace_.acc_a = h.a;
  trace_.acc_busy = h.busy;
  trace_.acc_state = h.p;
  trace_.acc_count = group_count_;
}

// One window end after the last window of a group could enter: a group of at least kGroupMin
// windows enters with ab = min(floor(sum a x 400 / sum busy), 2^24 - 1), and the sums are emptied
void Predictor::close_group(unsigned shift) {
  if (group_count_ >= law_.group_min && group_busy_ > 0) {
    Held g;
    g.index = group_id_ * kGroupWindows;
    g.p = group_p_;
    g.busy = group_busy_;
    g.a = group_a_;
    const uint64_t ab = static_cast<uint64_t>(group_a_) * kWindowCycles / group_busy_;
    g.ab = static_cast<uint32_t>(std::min<uint64_t>(ab, 0xFFFFFF));
    enter(g, shift);
    trace_.group_entered = true;
    trace_.group_count = group_count_;
  }
  group_a_ = group_busy_ = 0;
  group_count_ = 0;
}

void Predictor::window(const PredWindow &w) {
  trace_ = PredTrace();
  trace_.cycle = w.cycle;
  trace_.index = w.index;
  const unsigned p = w.pstate & 15;
  const bool steady = win_closed_held_ && win_closed_p_ == p && p >= 2 && rr_ready_;
  const uint32_t earlier = (stretch_history_ >> 1) & ((1u << law_.stretch_quiet) - 1);  // k - 2 back
  const bool clean = win_closed_stretched_ <= law_.stretch_max || earlier != 0;
  stretch_history_ = ((stretch_history_ << 1) | (win_closed_stretched_ > 0 ? 1u : 0u)) & 0xFFFF;
  const bool idle = win_closed_idle_;
  const bool teaches = clean && (!law_.idle_rule || !idle);
  const bool used = steady && teaches && !(law_.skip_after_idle && last_idle_);
  last_idle_ = idle;
  trace_.steady = steady;
  trace_.clean = clean;
  trace_.idle = idle;
  trace_.stretched = win_closed_stretched_;
  trace_.low = win_closed_low_;
  trace_.busy = kWindowCycles - win_closed_low_;
  trace_.used = used;

  // Held-back windows: a stretched or idle window drops them all, and the oldest enters after hold
  // further windows
  if (!teaches && !queue_.empty()) {
    trace_.dropped = true;
    trace_.dropped_count = static_cast<unsigned>(queue_.size());
    queue_.clear();
  }
  for (Held &h : queue_) h.remaining--;
  // Groups: the group whose last window could enter at the previous window end enters first
  if (law_.group && (w.index + 10 * kGroupWindows - law_.hold - 1) % kGroupWindows == kGroupWindows - 1)
    close_group(w.k_act);
  if (!queue_.empty() && queue_.front().remaining == 0) {
    if (law_.group)
      add_to_group(queue_.front());
    else
      enter(queue_.front(), w.k_act);
    queue_.pop_front();
  }
  if (used) {
    Held h;
    h.index = w.index;
    h.p = p;
    h.ratio = w.ratio[p];
    h.remaining = law_.hold;
    h.s = w.s;
    h.rr = rr_[p];
    h.a = pred_window_activity(w.s, rr_[p]);
    h.busy = kWindowCycles - win_closed_low_;
    h.ab = law_.busy ? pred_busy_activity(h.a, h.busy) : h.a;
    if (law_.hold == 0) enter(h, w.k_act);
    else queue_.push_back(h);
  }
  trace_.held = static_cast<unsigned>(queue_.size());

  // PPB: the corrected prediction of the window's state, or its measured power. The busy law takes
  // PP from the cap tick's copy, so that e also sees a table that moved after the tick that placed
  // the window.
  const PredTable &placed = law_.busy ? tick_table_ : table_;
  const bool box_measured = law_.idle_box_measured && idle;
  const bool box_predicted = steady && placed.valid && !box_measured;
  uint32_t x = w.p1us;
  if (box_predicted) {
    int64_t v = static_cast<int64_t>(placed.pp[p]) - (static_cast<int64_t>(w.corr) >> kCorrFraction);
    x = static_cast<uint32_t>(std::clamp<int64_t>(v, 0, 0xFFFFF));
    trace_.box_pp = placed.pp[p];
  }
  trace_.box_predicted = box_predicted;
  trace_.box_stretched = box_predicted && !clean;
  trace_.box_measured = steady && placed.valid && box_measured;
  trace_.x = x;
  block_acc_ = (block_acc_ + x) & 0xFFFFFF;
  block_p_acc_ = (block_p_acc_ + (w.p1us & 0xFFFFF)) & 0xFFFFFF;

  // Busy share of the block
  block_busy_ = (block_busy_ + kWindowCycles - win_closed_low_) & 0xFFF;
  block_windows_++;
  block_idle_ = block_idle_ || idle;
  if (w.index % kBlockWindows == 8) {
    trace_.block_busy = block_busy_;
    if (law_.busy && block_windows_ == kBlockWindows && !block_idle_) {
      bool jump = false;
      const uint32_t v = pred_busy_sample(block_busy_);
      busy_u_ = pred_busy_step(busy_u_, v, !busy_seen_, &jump);
      busy_seen_ = true;
      trace_.block_counted = true;
      trace_.busy_sample = v;
      trace_.busy_loaded = jump;
    }
    block_busy_ = 0;
    block_windows_ = 0;
    block_idle_ = false;
    trace_.block_end = true;
    block_error_next_ = pred_block_error(block_acc_, block_p_acc_);
    trace_.block_error = block_error_next_;
    trace_.block_p1us = block_p_acc_;
    block_p_acc_ = 0;
    block_sums_[block_slot_] = block_acc_;
    block_slot_ = (block_slot_ + 1) % 10;
    block_acc_ = 0;
    uint64_t bx = 0;
    for (uint32_t sum : block_sums_) bx += sum;
    ppb_next_ = box_p100b(bx);
    ppb_pending_ = true;
    ppb_due_ = w.cycle + kPredBoxLatency - 1;

    // Ages rise after this window end's entry
    for (unsigned q = 2; q < kPredStates; q++)
      if (age_[q] < law_.fresh + 1) age_[q]++;
  }
  trace_.age = age_;
  trace_.busy_share = busy_u_;

  // Table, formed in the working copy
  const uint32_t act_init = w.act_init & 0xFFFFFF;
  if (!rr_ready_ || (!act_seen_ && act_init == 0)) return;
  const uint32_t a = act_seen_ ? act_ >> 8 : act_init;
  trace_.formed = true;
  trace_.from_act_init = !act_seen_;
  trace_.a = a;
  trace_.lt = w.lt;
  for (unsigned q = 0; q < kPredStates; q++) {
    const int from = law_.per_state && q >= 2 ? nearest_fresh(q) : -1;
    const uint32_t a_q = from >= 0 ? act_state_[from] >> 8 : a;
    trace_.source[q] = from >= 0 ? static_cast<unsigned>(from) : kPredSourceSingle;
    trace_.a_q[q] = a_q;
    const uint32_t f = pred_factor(w.ratio[q], w.v2[q]);
    const uint32_t fu = pred_busy_factor(f, busy_u_);
    work_[q] = pred_power(a_q, fu, w.lt, w.vleak[q], q >= 2);
    trace_.f[q] = f;
    trace_.fu[q] = fu;
    trace_.vleak[q] = w.vleak[q];
    trace_.ratio_q[q] = w.ratio[q];
    trace_.v2_q[q] = w.v2[q];
    trace_.pp[q] = work_[q];
  }
  move_pending_ = true;
  move_due_ = w.cycle + kPredMoveLatency - 1;
}

void Predictor::advance(uint64_t cycle) {
  if (tick_pending_) {
    tick_table_ = tick_next_;
    tick_pending_ = false;
  }
  if (rr_pending_ && cycle == rr_due_) {
    rr_ = rr_next_;
    rr_pending_ = false;
    rr_ready_ = true;
  }
  if (ppb_pending_ && cycle == ppb_due_) {
    ppb_pending_ = false;
    ppb_ = ppb_next_;
    block_error_ = block_error_next_;
  }
  if (move_pending_ && cycle == move_due_) {
    move_pending_ = false;
    before_move_ = table_.pp;
    moved_ = true;
    moved_cycle_ = cycle;
    table_.pp = work_;
    table_.valid = true;
  }
}

// SELF-CHECK
namespace {

// Every ratio 512, so RR = 8192 and a window's activity is 2s; V2 32768, so F = 16384 and
// PP[q] = floor(a_q / 2) with no leakage. EST_K.k_act is 1.
struct PredBench {
  Predictor pred;
  PredWindow w;
  uint64_t cycle = 0;

  PredBench(const PredLaw &law, uint32_t act_init) {
    pred_set_law(law);
    pred.reset();
    w.k_act = 1;
    w.act_init = act_init;
    w.ratio.fill(512);
    w.v2.fill(32768);
    w.vleak.fill(0);
    pred.start_recip(0, w.ratio);
  }

  // One window at p with count s. Work is pending in every cycle, in none (idle), or in every cycle
  // but the first low_cycles; stretch_at is a stretched cycle and tick_at the cycle of a cap tick.
  const PredTrace &run(unsigned p, uint32_t s, bool idle = false, int stretch_at = -1, int low_cycles = -1,
                       int tick_at = -1) {
    for (unsigned pos = 0; pos < kWindowCycles; pos++) {
      bool pend = !idle;
      if (low_cycles >= 0) pend = static_cast<int>(pos) >= low_cycles;
      pred.observe(pos, false, false, static_cast<int>(pos) == stretch_at, p, pend);
      if (static_cast<int>(pos) == tick_at) pred.snap_tick();
      pred.advance(cycle++);
    }
    w.cycle = cycle;
    w.s = s;
    w.pstate = p;
    pred.window(w);
    w.index++;
    return pred.trace();
  }
};

bool all_pp(const PredTrace &t, unsigned from, unsigned to, uint32_t value) {
  for (unsigned q = from; q <= to; q++)
    if (t.pp[q] != value) return false;
  return true;
}

bool all_source(const PredTrace &t, unsigned from, unsigned to, unsigned source) {
  for (unsigned q = from; q <= to; q++)
    if (t.source[q] != source) return false;
  return true;
}

}  // namespace

int pred_selftest() {
  int failures = 0;
  auto check = [&failures](bool condition, int line) {
    if (condition) return;
    failures++;
    std::printf("pred_selftest: check at line %d failed\n", line);
  };
#define PRED_CHECK(condition) check(condition, __LINE__)
  const PredLaw saved = pred_law();
  const PredLaw built;
  PredLaw per_window = built;  // the law before groups, every window entering on its own
  per_window.group = false;
  per_window.block_error = false;
  per_window.busy_jump = kBusyJumpReleased;

  // ACT_INIT 0: no table until window 0 enters at the end of window 5
  {
    PredBench b(per_window, 0);
    for (unsigned k = 0; k < 5; k++) {
      const PredTrace &t = b.run(4, 3000);
      PRED_CHECK(!t.formed && !t.window_used && t.held == k + 1);
    }
    const PredTrace &t = b.run(4, 3000);
    PRED_CHECK(t.formed && t.window_used && t.entered_index == 0 && t.first && t.held == 5);
    PRED_CHECK(t.a == 6000 && all_pp(t, 2, 15, 3000) && t.pp[0] == 0 && t.pp[1] == 0);
  }

  // ACT_INIT 1000: the first table at the end of window 0, PP 500, moved 192 cycles later
  {
    PredBench b(per_window, 1000);
    const PredTrace &t = b.run(4, 3000);
    PRED_CHECK(t.formed && t.from_act_init && t.a == 1000 && !t.window_used);
    PRED_CHECK(all_pp(t, 2, 15, 500) && t.pp[0] == 0 && t.pp[1] == 0 && all_source(t, 0, 15, kPredSourceSingle));
    PRED_CHECK(!b.pred.table().valid);
    for (unsigned k = 1; k < 5; k++) {
      const PredTrace &u = b.run(4, 3000);
      PRED_CHECK(u.formed && u.from_act_init && !u.window_used);
    }
    PRED_CHECK(b.pred.table().valid && b.pred.table().pp[9] == 500);
    const PredTrace &u = b.run(4, 3000);
    PRED_CHECK(u.window_used && !u.from_act_init && u.a == 6000 && u.age[4] == 0 && u.age[5] == 21);
    PRED_CHECK(all_pp(u, 2, 15, 3000) && all_source(u, 2, 15, 4));
  }

  // Fill with ties and the band. P4 at 6000 (windows 0 to 9), P6 at 8000 (10 to 19), 10000 (20 to
  // 29) and 20000 (30 on); window k enters at the end of window k + 5.
  {
    PredBench b(per_window, 0);
    for (unsigned k = 0; k < 10; k++) b.run(4, 3000);
    for (unsigned k = 10; k < 15; k++) b.run(6, 4000);
    // End of window 15: window 10 loads A[6] = 8000, P4 (age 0) and P6 fresh, P5 takes the lower
    const PredTrace &t15 = b.run(6, 4000);
    PRED_CHECK(t15.window_used && t15.entered_index == 10 && t15.state == 6 && t15.state_loaded);
    PRED_CHECK(!t15.state_was_fresh && t15.changed == 0 && t15.age[4] == 0 && t15.age[6] == 0);
    PRED_CHECK(all_source(t15, 2, 5, 4) && all_source(t15, 6, 15, 6));
    PRED_CHECK(all_pp(t15, 2, 5, 3000) && all_pp(t15, 6, 15, 4000));
    PRED_CHECK(t15.a == 7000);
    for (unsigned k = 16; k < 18; k++) b.run(6, 4000);
    // End of window 18 ends a block: the ages rise after the entry
    const PredTrace &t18 = b.run(6, 4000);
    PRED_CHECK(t18.block_end && t18.age[4] == 1 && t18.age[6] == 1 && t18.age[5] == 21);
    b.run(6, 4000);
    for (unsigned k = 20; k < 25; k++) b.run(6, 5000);
    // End of window 25: A[6] moves from 2,048,000 to 2,304,000, exactly 32/256 of it, so P4 stays
    const PredTrace &t25 = b.run(6, 5000);
    PRED_CHECK(t25.entered_index == 20 && t25.a_state == 9000 && t25.changed == 0 && t25.age[4] == 1);
    PRED_CHECK(all_pp(t25, 2, 5, 3000) && all_pp(t25, 6, 15, 4500) && t25.source[5] == 4);
    for (unsigned k = 26; k < 28; k++) b.run(6, 5000);
    const PredTrace &t28 = b.run(6, 5000);
    PRED_CHECK(t28.block_end && t28.age[4] == 2 && t28.age[6] == 1);
    b.run(6, 5000);
    for (unsigned k = 30; k < 35; k++) b.run(6, 10000);
    // End of window 35: A[6] from 2,559,500 to 3,839,750, over 319,937, so P4 goes stale
    const PredTrace &t35 = b.run(6, 10000);
    PRED_CHECK(t35.entered_index == 30 && t35.state_was_fresh && t35.changed == (1u << 4));
    PRED_CHECK(b.pred.state_activity_raw(6) == 3839750 && t35.a_state == 14999);
    PRED_CHECK(t35.age[4] == 21 && t35.age[6] == 0 && all_source(t35, 2, 15, 6) && all_pp(t35, 2, 15, 7499));
  }

  // Ages across gaps. P9 at 10000 (windows 0 to 4), P5 at 4000 (5 to 14), then idle windows at P5.
  // The last entries are at the ends of windows 9 (P9) and 14 (P5), and the idle window 15 drops
  // windows 10 to 14. The single activity ends at 1,072,000 (4187).
  {
    PredBench b(per_window, 0);
    for (unsigned k = 0; k < 5; k++) b.run(9, 5000);
    for (unsigned k = 5; k < 15; k++) b.run(5, 2000);
    PRED_CHECK(b.pred.activity_raw() == 1072000 && b.pred.held() == 5);
    const PredTrace &t15 = b.run(5, 2000, true);
    PRED_CHECK(t15.idle && !t15.used && t15.dropped && t15.dropped_count == 5 && t15.held == 0);
    PRED_CHECK(!t15.window_used && t15.age[5] == 0 && t15.age[9] == 0);
    PredTrace at12, at20, at21, at32, at34, at500;
    for (uint64_t k = 16; k <= 5008; k++) {
      const PredTrace &t = b.run(5, 2000, true);
      if (t.window_used) failures++;
      if (k == 128) at12 = t;
      if (k == 208) at20 = t;
      if (k == 218) at21 = t;
      if (k == 328) at32 = t;
      if (k == 348) at34 = t;
      if (k == 5008) at500 = t;
    }
    // 12 and 20 (FRESH) block ends after the stamps: both fresh, P7 between them takes the lower
    for (const PredTrace *t : {&at12, &at20}) {
      const unsigned age = t == &at12 ? 12 : 20;
      PRED_CHECK(t->age[5] == age && t->age[9] == age);
      PRED_CHECK(all_source(*t, 2, 7, 5) && all_source(*t, 8, 15, 9));
      PRED_CHECK(all_pp(*t, 2, 7, 2000) && all_pp(*t, 8, 15, 5000));
    }
    // 21 (FRESH + 1) block ends, 32 and 34, where a five-bit stamp would wrap, and 500: no state
    // fresh, every state takes the single activity
    for (const PredTrace *t : {&at21, &at32, &at34, &at500}) {
      PRED_CHECK(t->age[5] == 21 && t->age[9] == 21 && t->a == 4187);
      PRED_CHECK(all_source(*t, 2, 15, kPredSourceSingle) && all_pp(*t, 2, 15, 2093));
    }
    // Work again at P5, 6000: window 5009 follows an idle one and is left out, and window 5010
    // enters at the end of window 5015. A[5] is stale and loads 1,536,000, while the single
    // activity steps from 1,072,000 to 1,304,000.
    PRED_CHECK(!b.run(5, 3000).used);
    for (unsigned k = 5010; k < 5015; k++) b.run(5, 3000);
    const PredTrace &t = b.run(5, 3000);
    PRED_CHECK(t.window_used && t.entered_index == 5010 && !t.state_was_fresh && t.state_loaded);
    PRED_CHECK(t.a_state == 6000 && b.pred.state_activity_raw(5) == 1536000);
    PRED_CHECK(t.changed == 0 && t.age[5] == 0 && t.age[9] == 21);
    PRED_CHECK(all_source(t, 2, 15, 5) && all_pp(t, 2, 15, 3000) && b.pred.activity_raw() == 1304000);
  }

  // The first stretch after reset drops the held windows. Work pending low in 199 cycles is not
  // idle, and that window enters 3000 x 400 / 201 = 5970.
  {
    PredBench b(per_window, 0);
    for (unsigned k = 0; k < 3; k++) b.run(4, 3000);
    const PredTrace &t3 = b.run(4, 3000, false, 200);
    PRED_CHECK(!t3.clean && t3.stretched == 1 && !t3.used && t3.dropped && t3.dropped_count == 3 && t3.held == 0);
    const PredTrace &t4 = b.run(4, 1500, false, -1, 199);
    PRED_CHECK(!t4.idle && t4.low == 199 && t4.busy == 201 && t4.used && t4.held == 1);
    for (unsigned k = 5; k < 9; k++) PRED_CHECK(!b.run(4, 3000).window_used);
    const PredTrace &t9 = b.run(4, 3000);
    PRED_CHECK(t9.window_used && t9.entered_index == 4 && t9.a_window == 3000 && t9.busy_window == 201);
    PRED_CHECK(t9.a_busy == 5970 && t9.a == 5970);
  }

  // Stretched windows are clean when one of windows k-6 to k-2 was stretched. Stretches in windows
  // 6, 7, 8, 14, 20 and 27: 6 drops windows 1 to 5, 7 is the window after that start, 8 and 14 see
  // 6 and 8 four to six windows back, 20 sees 14 six back, and 27 follows six quiet windows and
  // drops 22 to 26.
  {
    PredBench b(per_window, 0);
    for (unsigned k = 0; k < 6; k++) b.run(4, 3000);
    const PredTrace &t6 = b.run(4, 3000, false, 399);
    PRED_CHECK(!t6.clean && !t6.used && t6.dropped && t6.dropped_count == 5);
    const PredTrace &t7 = b.run(4, 3000, false, 0);
    PRED_CHECK(!t7.clean && !t7.used && !t7.dropped && t7.held == 0);
    const PredTrace &t8 = b.run(4, 3000, false, 0);
    PRED_CHECK(t8.clean && t8.used && t8.held == 1);
    for (unsigned k = 9; k < 13; k++) PRED_CHECK(b.run(4, 3000).used);
    const PredTrace &t13 = b.run(4, 3000);
    PRED_CHECK(t13.window_used && t13.entered_index == 8 && t13.held == 5);
    const PredTrace &t14 = b.run(4, 3000, false, 100);
    PRED_CHECK(t14.clean && t14.used && !t14.dropped && t14.held == 5);
    for (unsigned k = 15; k < 20; k++) b.run(4, 3000);
    const PredTrace &t20 = b.run(4, 3000, false, 100);
    PRED_CHECK(t20.clean && t20.used && !t20.dropped);
    for (unsigned k = 21; k < 27; k++) b.run(4, 3000);
    const PredTrace &t27 = b.run(4, 3000, false, 100);
    PRED_CHECK(!t27.clean && !t27.used && t27.dropped && t27.dropped_count == 5 && t27.held == 0);
  }

  // Idle: work pending low in all 400 cycles makes a window idle, in 399 does not. The window with
  // one busy cycle enters 3000 x 400 = 1,200,000.
  {
    PredBench b(per_window, 0);
    for (unsigned k = 0; k < 2; k++) b.run(4, 3000);
    for (const unsigned low : {399u, 400u}) {
      for (unsigned pos = 0; pos < kWindowCycles; pos++) {
        b.pred.observe(pos, false, false, false, 4, pos < kWindowCycles - low);
        b.pred.advance(b.cycle++);
      }
      b.w.cycle = b.cycle;
      b.w.s = 1500;
      b.w.pstate = 4;
      b.pred.window(b.w);
      b.w.index++;
      const PredTrace &t = b.pred.trace();
      if (low == 399) PRED_CHECK(!t.idle && t.busy == 1 && t.used && t.held == 3);
      else PRED_CHECK(t.idle && t.busy == 0 && !t.used && t.dropped && t.dropped_count == 3 && t.held == 0);
    }
  }
  {
    PredBench b(per_window, 0);
    b.run(4, 3000);
    b.run(4, 1500, false, -1, 399);
    for (unsigned k = 2; k < 6; k++) b.run(4, 3000);
    const PredTrace &t = b.run(4, 3000);
    PRED_CHECK(t.window_used && t.entered_index == 1 && t.busy_window == 1 && t.a_busy == 1200000);
  }

  // Activity per busy cycle: equal to a at 400 busy cycles, 3000 x 400 / 170 = 7058 at 170, and
  // saturated at 2^24-1
  PRED_CHECK(pred_busy_activity(3000, 400) == 3000 && pred_busy_activity(3000, 170) == 7058);
  PRED_CHECK(pred_busy_activity(0xFFFFFF, 400) == 0xFFFFFF && pred_busy_activity(0xFFFFFF, 170) == 0xFFFFFF);
  {
    PredBench b(per_window, 0);
    b.run(4, 1500, false, -1, 0);
    b.run(4, 1500, false, -1, 230);
    for (unsigned k = 2; k < 5; k++) b.run(4, 1500);
    const PredTrace &t5 = b.run(4, 1500);
    PRED_CHECK(t5.entered_index == 0 && t5.busy_window == 400 && t5.a_busy == 3000 && t5.a == 3000);
    const PredTrace &t6 = b.run(4, 1500);
    PRED_CHECK(t6.entered_index == 1 && t6.busy_window == 170 && t6.a_busy == 7058);
    PRED_CHECK(b.pred.activity_raw() == (3000u << 8) + ((7058u - 3000u) << 7));
  }

  // Busy share. BS 3000 gives v = 24577, 3200 gives 26215, 4000 gives 32768 and 3800 gives 31131.
  // The first counting block loads U, a step within U / 8 moves it by (v - U) / 8 rounded down, and a
  // larger one loads v.
  PRED_CHECK(pred_busy_sample(3000) == 24577 && pred_busy_sample(3200) == 26215);
  PRED_CHECK(pred_busy_sample(4000) == kBusyOne && pred_busy_sample(3800) == 31131 && pred_busy_sample(0) == 0);
  PRED_CHECK(pred_busy_factor(16384, 24577) == 12288 && pred_busy_factor(65535, kBusyOne) == 65535);
  {
    // Windows 0 to 8 (nine, never counted) and 9 to 18 at 300 busy cycles, 19 to 28 at 320, 29 to 38
    // at 400, 39 to 48 at 380, 49 to 58 at 300 with window 53 idle. Every window has a = 3000, and
    // at 300 busy cycles ab = 4000.
    PredBench b(per_window, 0);
    PredTrace at8, at18, at28, at38, at48, at58;
    for (unsigned k = 0; k < 59; k++) {
      unsigned low = 100;
      if (k >= 19) low = 80;
      if (k >= 29) low = 0;
      if (k >= 39) low = 20;
      if (k >= 49) low = 100;
      const PredTrace &t = k == 53 ? b.run(4, 1500, true) : b.run(4, 1500, false, -1, static_cast<int>(low));
      if (k == 8) at8 = t;
      if (k == 18) at18 = t;
      if (k == 28) at28 = t;
      if (k == 38) at38 = t;
      if (k == 48) at48 = t;
      if (k == 58) at58 = t;
    }
    PRED_CHECK(at8.block_end && !at8.block_counted && at8.block_busy == 2700 && at8.busy_share == kBusyOne);
    PRED_CHECK(at8.fu[4] == 16384 && at8.a == 4000 && at8.pp[4] == 2000);
    PRED_CHECK(at18.block_counted && at18.block_busy == 3000 && at18.busy_sample == 24577 && at18.busy_loaded);
    PRED_CHECK(at18.busy_share == 24577 && at18.fu[4] == 12288 && at18.a == 4000 && at18.pp[4] == 1500);
    PRED_CHECK(at28.block_counted && at28.busy_sample == 26215 && !at28.busy_loaded);
    PRED_CHECK(at28.busy_share == 24781 && at28.fu[4] == 12390);
    PRED_CHECK(at38.block_counted && at38.busy_sample == kBusyOne && at38.busy_loaded);
    PRED_CHECK(at38.busy_share == kBusyOne && at38.fu[4] == 16384);
    PRED_CHECK(at48.block_counted && at48.busy_sample == 31131 && !at48.busy_loaded);
    PRED_CHECK(at48.busy_share == 32563 && at48.fu[4] == 16281);
    PRED_CHECK(at58.block_end && !at58.block_counted && at58.block_busy == 2700 && at58.busy_share == 32563);
  }

  // The cap tick's copy. ACT_INIT 1000 gives PP 500 from cycle 592; window 0 enters at the end of
  // window 5 (cycle 2400) and PP 3000 is visible from 2592. A tick in cycle 2591 copies 500, one in
  // 2592 copies 3000. The copy is visible from the cycle after the tick, so a tick in the window end
  // cycle 2800 is too late for window 6, and one in 2799 is in time.
  for (const int tick : {191, 192, 399, 400}) {
    PredBench b(per_window, 1000);
    for (unsigned k = 0; k < 6; k++) b.run(4, 3000, false, -1, -1, k == 1 ? 300 : -1);
    PRED_CHECK(b.pred.tick_table().valid && b.pred.tick_table().pp[4] == 500);
    const PredTrace &t6 = b.run(4, 3000, false, -1, -1, tick < 400 ? tick : -1);
    PRED_CHECK(b.pred.table().pp[4] == 3000 && t6.box_predicted);
    PRED_CHECK(t6.box_pp == (tick == 191 || tick == 400 ? 500u : 3000u) && t6.x == t6.box_pp);
    const PredTrace &t7 = b.run(4, 3000, false, -1, -1, 0);
    PRED_CHECK(t7.box_pp == 3000);
  }

  // Reset clears the copy, and a table adoption leaves it alone
  {
    PredBench b(per_window, 1000);
    b.run(4, 3000);
    b.run(4, 3000, false, -1, -1, 300);
    PRED_CHECK(b.pred.tick_table().valid && b.pred.tick_table().pp[4] == 500);
    b.pred.adopt(b.cycle, b.w.ratio);
    PRED_CHECK(!b.pred.table().valid && b.pred.tick_table().valid && b.pred.tick_table().pp[4] == 500);
    b.pred.reset();
    PRED_CHECK(!b.pred.tick_table().valid && b.pred.tick_table().pp[4] == 0);
  }

  // The released law: idle at 200 low cycles, the activity per window, U held at 1.0, PPB from the
  // live table
  {
    PredLaw released = per_window;
    released.busy = false;
    released.idle_low = kIdleLowReleased;
    PredBench b(released, 1000);
    PRED_CHECK(b.run(4, 3000, false, -1, 200).idle);
    PRED_CHECK(!b.run(4, 3000, false, -1, 199).idle);
    for (unsigned k = 2; k < 18; k++) b.run(4, 1500, false, -1, 100);
    const PredTrace &t18 = b.run(4, 1500, false, -1, 100);
    PRED_CHECK(t18.block_end && !t18.block_counted && t18.busy_share == kBusyOne && t18.fu[4] == 16384);
    PRED_CHECK(t18.a_busy == 3000 && t18.box_predicted && t18.box_pp == b.pred.table().pp[4]);
  }

  // With skip_after_idle the window after an idle one is not used, and the next one is
  {
    PredLaw law = per_window;
    law.skip_after_idle = true;
    PredBench b(law, 0);
    PRED_CHECK(b.run(4, 3000).used);
    PRED_CHECK(b.run(4, 3000, true).idle);
    const PredTrace &t2 = b.run(4, 1500);
    PRED_CHECK(!t2.idle && !t2.used && !t2.dropped && t2.held == 0);
    const PredTrace &t3 = b.run(4, 3000);
    PRED_CHECK(t3.used && t3.held == 1);
  }

  // A reset drops the held windows: after it, the first window to enter is the first one after it
  {
    PredBench b(per_window, 0);
    for (unsigned k = 0; k < 4; k++) b.run(4, 3000);
    PRED_CHECK(b.pred.held() == 4);
    b.pred.reset();
    b.pred.start_recip(b.cycle, b.w.ratio);
    b.w.index = 0;
    PRED_CHECK(b.pred.held() == 0 && !b.pred.entered() && b.pred.age(4) == 21 && b.pred.activity_raw() == 0);
    for (unsigned k = 0; k < 5; k++) {
      const PredTrace &t = b.run(7, 1000);
      PRED_CHECK(!t.window_used && !t.formed);
    }
    const PredTrace &t = b.run(7, 1000);
    PRED_CHECK(t.window_used && t.first && t.state == 7 && t.a_window == 2000 && t.a == 2000 && all_pp(t, 2, 15, 1000));
  }

  // The released law: hold 1, idle windows used, the single activity
  {
    PredLaw released = per_window;
    released.per_state = false;
    released.hold = 1;
    released.idle_rule = false;
    PredBench b(released, 0);
    b.run(4, 3000);
    const PredTrace &t1 = b.run(4, 1000, true);
    PRED_CHECK(t1.used && t1.window_used && t1.entered_index == 0 && t1.a == 6000);
    const PredTrace &t2 = b.run(4, 1000);
    PRED_CHECK(t2.window_used && t2.entered_index == 1 && t2.a == 4000 && all_source(t2, 2, 15, kPredSourceSingle));
  }

  // PPB over the first block (windows 0 to 8) of idle windows at P4 with P1us 100, a table of 500
  // mW from window 0's end (visible from cycle 592) and a cap tick at every window end. Windows 0 and
  // 1 enter 100, as the copies of ticks 0 and 400 are not valid, and windows 2 to 8 enter 500, so
  // BX = 3700 and PPB = 37; entered as measured, BX = 900 and PPB = 9.
  for (const bool measured : {false, true}) {
    PredLaw law = built;
    law.idle_box_measured = measured;
    PredBench b(law, 1000);
    b.w.p1us = 100;
    for (unsigned k = 0; k < 9; k++) {
      const PredTrace &t = b.run(4, 3000, true, -1, -1, 0);
      PRED_CHECK(t.idle && t.steady && !t.used && t.box_measured == (measured && k > 1));
    }
    b.run(4, 3000, true, -1, -1, 0);
    PRED_CHECK(b.pred.ppb() == (measured ? 9u : 37u));
  }

  // Groups. Windows 0 to 9 at P4 with a = 3000, window 3 with 200 busy cycles: the sums reach GA =
  // 30000 and GB = 3800 as windows 0 to 9 are added at the ends of windows 5 to 14, and group 0
  // enters at the end of window 15 with 30000 x 400 / 3800 = 3157, not the mean 3300 of the
  // windows' own ratios. Window 10 is added at the same window end, after the close.
  {
    PredBench b(built, 0);
    for (unsigned k = 0; k < 15; k++) {
      const PredTrace &t = b.run(k < 12 ? 4 : 1, 1500, false, -1, k == 3 ? 200 : -1);
      PRED_CHECK(!t.window_used && !t.group_entered && !t.formed);
      if (k >= 5) PRED_CHECK(t.accumulated && t.acc_index == k - 5 && t.acc_count == k - 4 && !t.group_restarted);
      if (k >= 5) PRED_CHECK(t.acc_a == 3000 && t.acc_busy == (k == 8 ? 200u : 400u) && t.acc_state == 4);
    }
    const PredTrace &t15 = b.run(1, 1500);
    PRED_CHECK(t15.group_entered && t15.window_used && t15.entered_index == 0 && t15.group_count == 10);
    PRED_CHECK(t15.a_window == 30000 && t15.busy_window == 3800 && t15.a_busy == 3157 && t15.first);
    PRED_CHECK(t15.state == 4 && t15.state_loaded && t15.a == 3157 && all_pp(t15, 2, 15, 1578));
    PRED_CHECK(t15.accumulated && t15.acc_index == 10 && t15.acc_count == 1 && !t15.group_restarted);

    // Group 1 has two windows at P4 (10 and 11) and eight at P1 that are not steady, so it does not
    // enter at the end of window 25
    for (unsigned k = 16; k < 25; k++) {
      const bool upper = k >= 20 && k < 23;
      const PredTrace &t = b.run(upper ? 4 : 1, k < 20 ? 1500 : 2000, false, -1, k == 21 ? 100 : -1);
      PRED_CHECK(!t.window_used && !t.group_entered);
      if (k == 16) PRED_CHECK(t.accumulated && t.acc_index == 11 && t.acc_count == 2 && !t.group_restarted);
      if (k > 16) PRED_CHECK(!t.accumulated);
    }
    const PredTrace &t25 = b.run(1, 2000);
    PRED_CHECK(!t25.group_entered && !t25.window_used && b.pred.activity_raw() == 3157u * 256);
    PRED_CHECK(t25.accumulated && t25.acc_index == 20 && t25.acc_count == 1 && !t25.group_restarted);

    // Group 2 has three windows at P4 with a = 4000 (20 to 22), window 21 with 300 busy cycles, and
    // enters at the end of window 35 with 12000 x 400 / 1100 = 4363: A = 808192 + (1116928 -
    // 808192) / 2 = 962560, and A[4] the same, fresh and moved by more than the band. The block of
    // windows 19 to 28 has BS = 3900, so v = 31950 and U = 32768 - 103 = 32665, FU[4] = 16332 and
    // PP = 3760 x 16332 / 2^15 = 1874.
    for (unsigned k = 26; k < 35; k++) {
      const unsigned p = k < 30 ? 1 : k == 34 ? 5 : 4;
      const PredTrace &t = b.run(p, p == 5 ? 1000 : 2000);
      PRED_CHECK(!t.window_used);
      if (k == 26) PRED_CHECK(t.accumulated && t.acc_index == 21 && t.acc_busy == 300 && t.acc_count == 2);
      if (k == 27) PRED_CHECK(t.accumulated && t.acc_index == 22 && t.acc_count == 3);
      if (k > 27) PRED_CHECK(!t.accumulated);
    }
    const PredTrace &t35 = b.run(4, 2000);
    PRED_CHECK(t35.group_entered && t35.entered_index == 20 && t35.group_count == 3 && !t35.first);
    PRED_CHECK(t35.a_window == 12000 && t35.busy_window == 1100 && t35.a_busy == 4363);
    PRED_CHECK(t35.state == 4 && !t35.state_loaded && t35.state_was_fresh && t35.changed == 0);
    PRED_CHECK(b.pred.activity_raw() == 962560 && b.pred.state_activity_raw(4) == 962560);
    PRED_CHECK(t35.busy_share == 32665 && t35.fu[4] == 16332);
    PRED_CHECK(t35.a == 3760 && t35.a_state == 3760 && all_pp(t35, 2, 15, 1874));
    PRED_CHECK(t35.accumulated && t35.acc_index == 30 && t35.acc_count == 1 && !t35.group_restarted);

    // Group 3: window 34 at P5 empties the sums of windows 30 to 33, window 35 at P4 empties them
    // again, and window 38 at P6 once more, so two windows remain and nothing enters at the end of
    // window 45
    for (unsigned k = 36; k < 45; k++) {
      const PredTrace &t = b.run(k == 38 || k == 39 ? 6 : 4, 2000);
      PRED_CHECK(!t.window_used && t.accumulated);
      if (k == 38) PRED_CHECK(t.acc_index == 33 && t.acc_count == 4 && !t.group_restarted);
      if (k == 39) PRED_CHECK(t.acc_index == 34 && t.acc_state == 5 && t.acc_count == 1 && t.group_restarted);
      if (k == 40) PRED_CHECK(t.acc_index == 35 && t.acc_state == 4 && t.acc_count == 1 && t.group_restarted);
      if (k == 42) PRED_CHECK(t.acc_index == 37 && t.acc_count == 3 && !t.group_restarted);
      if (k == 43) PRED_CHECK(t.acc_index == 38 && t.acc_state == 6 && t.acc_count == 1 && t.group_restarted);
      if (k == 44) PRED_CHECK(t.acc_state == 6 && t.acc_count == 2 && !t.group_restarted);
    }
    const PredTrace &t45 = b.run(4, 2000);
    PRED_CHECK(!t45.group_entered && !t45.window_used && b.pred.activity_raw() == 962560);
    PRED_CHECK(t45.accumulated && t45.acc_index == 40 && t45.acc_count == 1 && !t45.group_restarted);
  }

  // Stale state under groups. Group 0 at P4 with a = 3000 enters at the end of window 15, windows
  // 15 to 10G - 1 are idle, and window 10G follows an idle one, so group G holds windows 10G + 1 to
  // 10G + 9 at a = 5000 and enters at the end of window 10G + 15. P4 has aged by the G block ends
  // of windows 18 to 10G + 8. At G = 20 it is fresh and steps to 768000 + 512000 / 2 = 1,024,000,
  // beyond the band of 96,000, and at G = 21 it is stale and loads 1,280,000. The single activity
  // steps to 1,024,000 in both.
  for (const unsigned groups : {20u, 21u}) {
    PredBench b(built, 0);
    for (unsigned k = 0; k < 15; k++) b.run(4, 1500);
    const PredTrace &t15 = b.run(4, 1500, true);
    PRED_CHECK(t15.group_entered && t15.state == 4 && t15.state_loaded && t15.a_state == 3000);
    for (unsigned k = 16; k < 10 * groups; k++) b.run(4, 1500, true);
    for (unsigned k = 10 * groups; k < 10 * groups + 15; k++) {
      const PredTrace &t = b.run(4, 2500);
      PRED_CHECK(!t.group_entered);
    }
    PRED_CHECK(b.pred.age(4) == groups);
    const PredTrace &t = b.run(4, 2500);
    const bool stale = groups > built.fresh;
    PRED_CHECK(t.group_entered && t.entered_index == 10 * groups && t.group_count == 9 && t.a_busy == 5000);
    PRED_CHECK(t.state == 4 && t.state_loaded == stale && t.state_was_fresh == !stale && t.changed == 0);
    PRED_CHECK(b.pred.state_activity_raw(4) == (stale ? 1280000u : 1024000u) && b.pred.activity_raw() == 1024000);
    PRED_CHECK(t.age[4] == 0 && all_source(t, 2, 15, 4) && all_pp(t, 2, 15, stale ? 2500 : 2000));
  }

  // Block error. Idle windows at P4 with a table of 500 mW from ACT_INIT and a cap tick at every
  // window end: windows 0 and 1 enter P1us 100 in PPB and windows 2 to 8 enter 500, so EB =
  // (3700 - 900) / 16 = 175. Windows 9 to 18 enter 500 against P1us 601, so EB = -1010 / 16 =
  // -63.125, rounded down to -64. EB is visible 72 cycles after the block end, with PPB.
  PRED_CHECK(pred_block_error(3700, 900) == 175 && pred_block_error(5000, 6010) == -64);
  PRED_CHECK(pred_block_error(900, 900) == 0 && pred_block_error(0, 16) == -1 && pred_block_error(0, 17) == -2);
  {
    PredBench b(built, 1000);
    b.w.p1us = 100;
    for (unsigned k = 0; k < 9; k++) {
      const PredTrace &t = b.run(4, 3000, true, -1, -1, 0);
      PRED_CHECK(t.x == (k < 2 ? 100u : 500u));
      if (k == 8) PRED_CHECK(t.block_end && t.block_error == 175 && t.block_p1us == 900);
    }
    PRED_CHECK(b.pred.block_error() == 0);
    b.w.p1us = 601;
    for (unsigned k = 9; k < 19; k++) {
      const PredTrace &t = b.run(4, 3000, true, -1, -1, 0);
      if (k == 9) PRED_CHECK(b.pred.block_error() == 175);
      if (k == 18) PRED_CHECK(t.block_end && t.block_error == -64 && t.block_p1us == 6010);
    }
    PRED_CHECK(b.pred.block_error() == 175);
    b.run(4, 3000, true, -1, -1, 0);
    PRED_CHECK(b.pred.block_error() == -64);
  }

  // The cap tick with e = EB at the reset gains KP 8192, KI 26214 and ESHIFT 8. EB -64 moves I by
  // floor(-1677696 / 256) = -6554, pterm is -524288 / 256 = -2048, and E' becomes 4200 +
  // floor(-8602 / 256) = 4166. EB 40000 saturates to 32767, I clamps to E / 8 = 134400 and pterm
  // is 32 x 32767 = 1048544, so E' = 4200 + floor(1182944 / 256) = 8820. With KP 0 the second
  // tick leaves E' at 4725.
  {
    const PredCapConfig config{true, 8192, 26214, 8};
    PredTable table;
    table.valid = true;
    const PredCapState small = pred_cap_step_error(PredCapState(), config, 4200, table, -64);
    PRED_CHECK(small.error == -64 && small.corr == -6554 && small.e_eff == 4166);
    const PredCapState large = pred_cap_step_error(PredCapState(), config, 4200, table, 40000);
    PRED_CHECK(large.error == 32767 && large.corr == 134400 && large.e_eff == 8820);
    const PredCapState integral = pred_cap_step_error(PredCapState(), {true, 0, 26214, 8}, 4200, table, 40000);
    PRED_CHECK(integral.corr == 134400 && integral.e_eff == 4725);
  }

  // U jumps beyond a quarter: from 32768, v = 27000 is 5768 away, beyond an eighth and within a
  // quarter, so U moves to 32768 - 721; v = 24000 is 8768 away and loads
  {
    bool jump = true;
    pred_set_law(built);
    PRED_CHECK(pred_busy_step(kBusyOne, 27000, false, &jump) == 32047 && !jump);
    PRED_CHECK(pred_busy_step(kBusyOne, 24000, false, &jump) == 24000 && jump);
    pred_set_law(per_window);
    PRED_CHECK(pred_busy_step(kBusyOne, 27000, false, &jump) == 27000 && jump);
  }

  // The model: PRED_CFG, the first table from ACT_INIT, and idle windows judged on the cycles whose
  // events they count
  pred_set_law(built);
  for (const bool init_zero : {false, true}) {
    Model m;
    Inputs in;
    auto step = [&m, &in]() {
      m.step(in);
      in.apb_access = in.apb_write = false;
      in.gsync = false;
    };
    auto write = [&in](unsigned addr, uint32_t data) {
      in.apb_access = in.apb_write = true;
      in.apb_addr = addr;
      in.apb_wdata = data;
      in.apb_strb = 0xF;
    };
    step();
    step();
    in.rst_n = true;
    in.settled_pstate = 2;
    in.work_pend = true;
    in.margin_code.fill(0xFFFFFFFFu);
    in.event_inc.fill(1);
    step();
    PRED_CHECK(m.apb_peek(kPredCfgAddr, false, 0, 0).data == kActInitReset);
    PRED_CHECK(m.apb_peek(kPredCfgAddr, true, 0, 0xF).slverr == false);
    if (init_zero) {
      write(kPredCfgAddr, 0xFF000000u);
      step();
      PRED_CHECK(m.apb_peek(kPredCfgAddr, false, 0, 0).data == 0);
      write(ALB_CTRL, ALB_CTRL_COMMIT_REQ);
      step();
    }
    while (m.cycle() < 40) step();
    in.gsync = true;
    step();
    const uint64_t s0 = m.s0();
    std::array<bool, 14> idle{}, formed{}, from_init{};
    while (m.cycle() <= s0 + 400 * 13) {
      const uint64_t c = m.cycle() - s0;
      const uint64_t k = c / 400;
      // Work pending low in all cycles of windows 2, 4, 8 and 10 (idle), and in all but the first
      // of window 6 and the last of window 7 (not idle). A window grid one cycle late or early puts a
      // busy cycle into window 2 or window 4.
      const uint64_t pos = c % 400;
      bool low = k == 2 || k == 4 || k == 8 || k == 10;
      if (k == 6) low = pos >= 1;
      if (k == 7) low = pos < 399;
      in.work_pend = !low;
      step();
      const PredTrace &t = m.predictor().trace();
      if (c % 400 == 0 && c > 0 && t.cycle == m.cycle() - 1) {
        idle[t.index % 14] = t.idle;
        formed[t.index % 14] = t.formed;
        from_init[t.index % 14] = t.from_act_init;
        if (t.index == 0 && t.formed) PRED_CHECK(t.a == kActInitReset);
      }
    }
    PRED_CHECK(!idle[0] && !idle[1] && idle[2] && !idle[3] && idle[4] && !idle[5]);
    PRED_CHECK(!idle[6] && !idle[7] && idle[8] && !idle[9] && idle[10] && !idle[11] && !idle[12]);
    // Windows 0 and 1 are dropped by window 2, 6 and 7 by window 8, and windows 3, 5, 9 and 11
    // follow an idle window, so no window enters here
    PRED_CHECK(m.predictor().entered() == false);
    PRED_CHECK(formed[0] == !init_zero && from_init[0] == !init_zero && formed[12] == !init_zero);
  }
#undef PRED_CHECK
  pred_set_law(saved);
  return failures;
}

}  // namespace alb
