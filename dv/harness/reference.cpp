#include "reference.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace harness {

std::string reason_name(int reason) {
  static const char *kNames[16] = {"POLICY", "CAP",  "FLOOR", "SAFE", "BOOT",     "5",    "6",    "7",
                                   "BRAKE",  "TRIP", "DROOP", "ILIM", "THROTTLE", "PEAK", "VMAX", "STALE"};
  return kNames[reason & 15];
}

void PredReference::miss(const char *what, double fixed, double real) {
  misses++;
  if (!first.empty()) return;
  char text[160];
  std::snprintf(text, sizeof(text), "%s fixed %.3f real %.3f", what, fixed, real);
  first = text;
}

// An entry of the activity: a window under the per-window law, a group under the group law
void PredReference::enter(const alb::Model &model, const alb::PredTrace &t, double x) {
  const unsigned shift = (model.active_word(ALB_EST_K) >> 16) & 15;
  const double weight = std::ldexp(1.0, -static_cast<int>(shift));
  a_real_ = seen_ ? a_real_ + (x - a_real_) * weight : x;
  seen_ = true;
  const double a = model.predictor().activity();
  const double slack = 0.0005 * a_real_ + 3.0;
  worst_a = std::max(worst_a, std::fabs(a - a_real_) / slack);
  if (std::fabs(a - a_real_) > slack) miss("activity", a, a_real_);

  // Per-state activity of the entering state, and the states that it scaled
  if (!alb::pred_law().per_state) return;
  const unsigned p = t.state;
  const double before = a_state_real_[p];
  a_state_real_[p] = t.state_loaded ? x : before + (x - before) * weight;
  state_seen_[p] = true;
  if (alb::pred_law().scale && before > 0)
    for (unsigned q = 0; q < alb::kPredStates; q++)
      if ((t.changed >> q) & 1) a_state_real_[q] *= a_state_real_[p] / before;
  const double state_slack = 0.0005 * a_state_real_[p] + 3.0;
  worst_a = std::max(worst_a, std::fabs(t.a_state - a_state_real_[p]) / state_slack);
  if (std::fabs(t.a_state - a_state_real_[p]) > state_slack) miss("state activity", t.a_state, a_state_real_[p]);
}

void PredReference::step(const alb::Model &model) {
  const alb::PredTrace &t = model.predictor().trace();
  if (t.cycle == last_cycle_ || t.cycle == 0) return;
  last_cycle_ = t.cycle;
  const alb::PredLaw &law = alb::pred_law();
  const double window = alb::kWindowCycles;

  if (!law.group && t.window_used) {
    double x = double(t.s) * 1024.0 / double(t.ratio);
    if (law.busy) x *= window / double(t.busy_window);
    windows++;
    enter(model, t, x);
  }

  if (law.group) {
    // Close of group g at the end of window 10g + 10 + hold, before that window end's add
    const uint64_t k = t.index;
    const bool close = k >= alb::kGroupWindows + law.hold && (k - law.hold) % alb::kGroupWindows == 0;
    const uint64_t closing = close ? (k - law.hold) / alb::kGroupWindows - 1 : 0;
    const bool due = close && group_count_ >= alb::pred_law().group_min && group_busy_ > 0 && group_id_ == closing;
    if (due != t.group_entered) miss("group entry", t.group_entered, due);
    if (due && t.group_entered) {
      if (t.group_count != group_count_ || t.state != group_state_ || t.entered_index != closing * alb::kGroupWindows)
        miss("group count", t.group_count, group_count_);
      groups++;
      enter(model, t, group_x_ * window / group_busy_);
    }
    if (close) group_count_ = 0;

    // The window that entered is added; sums of another group or state are emptied first
    if (t.accumulated) {
      const uint64_t id = t.acc_index / alb::kGroupWindows;
      const bool restart = group_count_ > 0 && (id != group_id_ || t.acc_state != group_state_);
      if (restart != t.group_restarted) miss("group restart", t.group_restarted, restart);
      if (restart || group_count_ == 0) {
        group_x_ = 0;
        group_busy_ = 0;
        group_count_ = 0;
      }
      group_id_ = id;
      group_state_ = t.acc_state;
      group_x_ += double(t.acc_s) * 1024.0 / double(t.acc_ratio);
      group_busy_ += t.acc_busy;
      group_count_++;
      windows++;
    }
  }

  // EB of the block against its windows' x and P1us
  block_x_ += t.x;
  if (t.block_end) {
    const double real = (double(block_x_) - double(t.block_p1us)) / 16.0;
    block_errors++;
    if (!(t.block_error <= real && t.block_error > real - 1.0)) miss("EB", t.block_error, real);
    block_x_ = 0;
  }

  // Busy share: a real EWMA of v / 32768, loaded where the fixed-point U loaded
  if (law.busy && t.block_counted) {
    const double v = double(t.busy_sample) / alb::kBusyOne;
    u_real_ = t.busy_loaded ? v : u_real_ + (v - u_real_) / std::ldexp(1.0, alb::kBusyShift);
    blocks++;
  }
  if (t.formed) {
    tables++;
    for (unsigned q = 0; q < alb::kPredStates; q++) {
      // Before the first entry the single activity is ACT_INIT, an exact register value
      const bool own = law.per_state && t.source[q] < alb::kPredStates;
      const double a_q = own ? a_state_real_[t.source[q]] : (t.from_act_init ? double(t.a) : a_real_);
      const double dyn = q >= 2 ? a_q * t.ratio_q[q] * t.v2_q[q] * u_real_ / std::ldexp(1.0, 25) : 0.0;
      const double real = std::min(dyn + double(t.lt) * t.vleak[q] / 32768.0, 1048575.0);
      const double slack = 0.001 * real + 3.0;
      worst_pp = std::max(worst_pp, std::fabs(t.pp[q] - real) / slack);
      if (std::fabs(t.pp[q] - real) > slack) miss("PP", t.pp[q], real);
    }
  }
}

void PredReference::tick(uint32_t budget, uint32_t ppb, uint32_t p100b, int32_t block_error,
                         const alb::PredTable &table, const alb::PredCapState &before,
                         const alb::PredCapState &after, int kp, int ki, unsigned eshift) {
  if (!table.valid) return;
  ticks++;
  const double raw = alb::pred_law().block_error ? double(block_error) : double(ppb) - double(p100b);
  const double e = std::clamp(raw, -32768.0, 32767.0);
  const double scale = std::ldexp(1.0, -static_cast<int>(eshift) - 8);
  const double limit = std::floor(std::ldexp(budget, -static_cast<int>(alb::pred_law().clamp_shift)));
  const double corr = std::clamp(before.corr / 256.0 + ki * e * scale, -limit, limit);
  const double corr_fixed = after.corr / 256.0;
  worst_corr = std::max(worst_corr, std::fabs(corr_fixed - corr) * 256.0);
  if (std::fabs(corr_fixed - corr) > 1.0 / 256.0) miss("I", corr_fixed, corr);
  corr_real_ = std::clamp(corr_real_ + ki * e * scale, -limit, limit);
  drift = std::max(drift, std::fabs(corr_fixed - corr_real_));

  const double eff = std::clamp(budget + corr + kp * e * scale, 0.0, 1048575.0);
  if (std::fabs(after.e_eff - eff) > 1.0 + 2.0 / 256.0) miss("E'", after.e_eff, eff);
  if (after.lo < 15 && table.pp[after.lo] <= after.e_eff) {
    const double low = table.pp[after.lo], high = table.pp[after.lo + 1];
    const double n = std::clamp(10.0 * (after.e_eff - low) / (high - low), 0.0, 10.0);
    worst_n = std::max(worst_n, std::fabs(after.n - n) / 0.5);
    if (std::fabs(after.n - n) > 0.5) miss("n", after.n, n);
  }
}

void Reference::feed(uint64_t gtime, bool gsync, const Inputs &in, const Outputs &out) {
  alb::Inputs &m = inputs_;
  m.rst_n = in.rst_n;
  m.gtime = gtime;
  m.gsync = gsync;
  m.instance_id = static_cast<unsigned>(instance_);
  for (int s = 0; s < kMonitors; s++) m.margin_code[s] = in.margin_code[s];
  for (int i = 0; i < kEvents; i++) m.event_inc[i] = static_cast<unsigned>(in.event_inc[i]) & 15;
  m.therm_ack = in.therm_ack;
  m.therm_temp = static_cast<unsigned>(in.therm_temp) & 0xFFF;
  m.reg_ilim = in.reg_ilim;
  m.pwr_brake = in.brake;
  m.work_pend = in.work_pend;
  m.budget_valid = in.budget_valid;
  m.budget = in.budget & 0xFFFFF;
  m.tel_ready = in.tel_ready;
  m.link_w = out.link_w_rx;
  m.link_e = out.link_e_rx;
  m.issue_hint = (in.hint_valid ? ALB_HINT_VALID : 0u) |
                 ((static_cast<uint32_t>(in.hint_lead) & ALB_HINT_LEAD_MASK) << ALB_HINT_LEAD_SHIFT) |
                 (static_cast<uint32_t>(in.hint_step) & ALB_HINT_STEP_MASK);
  m.auth_required = in.auth_required;
  m.auth_key = in.auth_key;
  m.auth_key_valid = in.auth_key_valid;
  m.auth_floor = in.auth_floor;

  // APB access phase that completes in this cycle
  m.apb_access = in.psel && in.penable && out.pready;
  m.apb_write = in.pwrite;
  m.apb_addr = in.paddr & 0xFFF;
  m.apb_wdata = in.pwdata;
  m.apb_strb = in.pstrb & 15;

  // Sequencer ports, which the model checks against its own prediction
  m.settled_pstate = static_cast<unsigned>(out.settled) & 15;
  m.reg_req = out.reg_req;
  m.reg_vid = static_cast<unsigned>(out.reg_vid) & 0xFF;
  m.reg_tag = static_cast<unsigned>(out.reg_tag) & 15;
  m.reg_ack = in.reg_ack;
  m.reg_ack_tag = static_cast<unsigned>(in.reg_ack_tag) & 15;
  m.fll_req = out.fll_req;
  m.fll_tag = static_cast<unsigned>(out.fll_tag) & 15;
  m.fll_lock = in.fll_lock;
  m.fll_lock_tag = static_cast<unsigned>(in.fll_lock_tag) & 15;
  m.fll_ratio = static_cast<unsigned>(out.fll_ratio) & 0x3FF;
  m.clk_gate = out.clk_gate;
  m.retain = out.retain;
}

void Reference::compare_command(uint64_t cycle, const Outputs &out,
                                std::vector<std::string> &errors) {
  const alb::Outputs &e = model_.outputs();
  tally_.cycles++;
  bool differs = out.cmd_valid != e.cmd_valid || out.cmd_pstate != static_cast<int>(e.cmd_pstate) ||
                 out.cmd_reason != static_cast<int>(e.cmd_reason) || out.cmd_emerg != e.cmd_emerg;
  if (e.cmd_valid || out.cmd_valid) tally_.commands++;
  if (out.cmd_valid) tally_.by_reason[out.cmd_reason & 15]++;
  if (load_due_) {
    tally_.scheduled++;
    if (cycle != load_boundary_ + kCmdSlot) {
      char text[160];
      std::snprintf(text, sizeof(text), "model loads the decision of boundary %llu at B+%lld",
                    static_cast<unsigned long long>(load_boundary_),
                    static_cast<long long>(cycle - load_boundary_));
      errors.push_back(text);
    }
  } else if (e.cmd_valid) {
    tally_.lowered++;
  }
  if (!differs) return;
  tally_.mismatches++;
  char text[320];
  std::snprintf(text, sizeof(text),
                "command differs from the model at B+%lld: expected valid %d P%u %s emerg %d, "
                "seen valid %d P%d %s emerg %d (settled P%d, limits 0x%02x)",
                static_cast<long long>(cycle - model_.last_boundary()), e.cmd_valid, e.cmd_pstate,
                reason_name(static_cast<int>(e.cmd_reason)).c_str(), e.cmd_emerg, out.cmd_valid,
                out.cmd_pstate, reason_name(out.cmd_reason).c_str(), out.cmd_emerg, out.settled,
                model_.limit_active());
  errors.push_back(text);
}

void Reference::compare_outputs(const Inputs &in, const Outputs &out,
                                std::vector<std::string> &errors) {
  const alb::Outputs &e = model_.outputs();
  struct Pin {
    const char *name;
    int expected, seen;
  };
  const Pin pins[] = {
      {"o_issue_throttle", static_cast<int>(e.issue_throttle), out.issue_throttle},
      {"o_droop_stretch", e.droop_stretch, out.stretch},
      {"o_droop_throttle", e.droop_throttle, out.throttle},
      {"o_pre_stretch", e.pre_stretch, out.pre_stretch},
      {"o_therm_req", e.therm_req, out.therm_req},
      {"o_budget_ready", e.budget_ready, out.budget_ready},
      {"o_tel_valid", e.tel_valid, out.tel_valid},
      {"o_link_w", static_cast<int>(e.link_w), static_cast<int>(out.link_w)},
      {"o_link_e", static_cast<int>(e.link_e), static_cast<int>(out.link_e)},
  };
  tally_.link_cycles += 2;
  for (const Pin &pin : pins) {
    if (pin.expected == pin.seen) continue;
    tally_.other_mismatches++;
    errors.push_back(std::string(pin.name) + " differs from the model: expected " +
                     std::to_string(pin.expected) + ", seen " + std::to_string(pin.seen));
  }

  if (out.irq != model_.irq()) {
    tally_.other_mismatches++;
    errors.push_back("o_irq differs from the model: expected " + std::to_string(model_.irq()) +
                     ", seen " + std::to_string(out.irq));
  }
  bool held = tel_held_;
  tel_held_ = out.tel_valid && !in.tel_ready;
  if (!out.tel_valid || !e.tel_valid) return;

  // Telemetry record, every field
  Telemetry t = unpack_telemetry(out.tel_words);
  if (!held || t.ts != tel_ts_) tally_.telemetry++;
  tel_ts_ = t.ts;
  const alb::TelRecord &r = e.tel;
  const Pin fields[] = {
      {"instance_id", static_cast<int>(r.instance_id), t.instance_id},
      {"ts", static_cast<int>(r.ts & 0xFFFFFFFF), static_cast<int>(t.ts & 0xFFFFFFFF)},
      {"ts_hi", static_cast<int>(r.ts >> 32), static_cast<int>(t.ts >> 32)},
      {"period_bnd", r.period_bnd, t.period_bnd},
      {"cap_tick", r.cap_tick, t.cap_tick},
      {"emerg", r.emerg, t.emerg},
      {"reason", static_cast<int>(r.reason), t.reason},
      {"cmd", static_cast<int>(r.cmd), t.cmd},
      {"settled", static_cast<int>(r.settled), t.settled},
      {"cap_ceil", static_cast<int>(r.cap_ceil), t.cap_ceil},
      {"temp", static_cast<int>(r.temp), t.temp},
      {"p100", static_cast<int>(r.p100), static_cast<int>(t.p100)},
      {"budget", static_cast<int>(r.budget), static_cast<int>(t.budget)},
      {"drops", static_cast<int>(r.drops), t.drops},
      {"alloc", static_cast<int>(r.alloc), static_cast<int>(t.alloc)},
      {"g_in", static_cast<int>(r.g_in), static_cast<int>(t.g_in)},
      {"g_out", static_cast<int>(r.g_out), static_cast<int>(t.g_out)},
  };
  for (const Pin &field : fields) {
    if (field.expected == field.seen) continue;
    tally_.other_mismatches++;
    errors.push_back(std::string("telemetry ") + field.name + " differs from the model: expected " +
                     std::to_string(field.expected) + ", seen " + std::to_string(field.seen));
  }
}

void Reference::compare_apb(const Inputs &in, const Outputs &out,
                            std::vector<std::string> &errors) {
  if (!(in.psel && in.penable && out.pready)) return;
  unsigned addr = in.paddr & 0xFFC;
  alb::ReadResult r = model_.apb_peek(addr, in.pwrite, in.pwdata, in.pstrb & 15);
  tally_.apb++;
  char text[192];
  if (out.pslverr != r.slverr) {
    tally_.apb_mismatches++;
    std::snprintf(text, sizeof(text), "PSLVERR of %s 0x%03x differs from the model: expected %d, seen %d",
                  in.pwrite ? "write" : "read", addr, r.slverr, out.pslverr);
    errors.push_back(text);
  }
  if (in.pwrite) return;

  // Event records
  if (addr == ALB_EVT_LO) {
    unsigned code = (out.prdata >> 16) & 0xFF;
    tally_.lease_records += code == ALB_EVT_LEASE;
    tally_.link_err_records += code == ALB_EVT_LINK_ERR;
    if (code == ALB_EVT_OVERFLOW) {
      tally_.overflow_records++;
      tally_.events_dropped += out.prdata & 0xFFFF;
    }
  }
  if (addr == ALB_EVT_LO || addr == ALB_EVT_HI) {
    std::vector<alb::Finding> found;
    if (addr == ALB_EVT_HI) {
      log_checker_.read_hi(model_, out.prdata, found);
    } else {
      if (((out.prdata >> 16) & 0xFF) == 0) log_empty_ = model_.events_pending() == 0;
      unsigned before = log_checker_.records(), sequencer_before = log_checker_.sequencer_records();
      log_checker_.read_lo(model_, out.prdata, found);
      tally_.events += log_checker_.records() - before;
      tally_.sequencer_events += log_checker_.sequencer_records() - sequencer_before;
    }
    for (const alb::Finding &f : found) {
      tally_.event_mismatches++;
      std::snprintf(text, sizeof(text), "%s differs from the model: expected %lld (0x%llx), seen %lld (0x%llx)",
                    f.what.c_str(), static_cast<long long>(f.expected), static_cast<unsigned long long>(f.expected),
                    static_cast<long long>(f.seen), static_cast<unsigned long long>(f.seen));
      errors.push_back(text);
    }
    return;
  }
  if (!r.known || (out.prdata & r.mask) == (r.data & r.mask)) return;
  tally_.apb_mismatches++;
  std::snprintf(text, sizeof(text), "read of 0x%03x differs from the model: expected 0x%08x, seen 0x%08x (mask 0x%08x)",
                addr, r.data & r.mask, out.prdata & r.mask, r.mask);
  errors.push_back(text);
}

// PREADY of every access phase from the third cycle out of reset, whose wait states the model
// gives, and the counts of the bus
void Reference::compare_ready(const Inputs &in, const Outputs &out, std::vector<std::string> &errors) {
  const unsigned addr = in.paddr & 0xFFC;
  if (in.psel && !in.penable && access_prev_) tally_.apb_back_to_back++;
  access_prev_ = in.psel && in.penable && out.pready;
  if (!(in.psel && in.penable) || since_reset_ <= 2) return;
  const bool ready = model_.apb_ready(addr, in.pwrite);
  tally_.apb_ready_checked++;
  if (out.pready != ready) {
    tally_.apb_mismatches++;
    char text[128];
    std::snprintf(text, sizeof(text), "PREADY of an access phase to 0x%03x differs from the model: expected %d, seen %d",
                  addr, ready, out.pready);
    errors.push_back(text);
  }
  if (!out.pready) {
    wait_cycles_++;
    return;
  }
  if (!in.pwrite && addr == ALB_VISIT_DATA && wait_cycles_ > 0) tally_.visit_reads_waited++;
  wait_cycles_ = 0;
}

// The model compares the sequencer ports while it steps, so they are only counted here.
void Reference::count_sequencer(const Outputs &out, bool in_reset) {
  if (!in_reset) {
    tally_.reg_requests += out.reg_req;
    tally_.fll_requests += out.fll_req;
    tally_.gate_changes += (out.clk_gate != gate_prev_) + (out.retain != retain_prev_);
    tally_.settled_changes += out.settled != settled_prev_;
  }
  gate_prev_ = out.clk_gate;
  retain_prev_ = out.retain;
  settled_prev_ = out.settled;
}

std::vector<std::string> Reference::cycle(uint64_t cycle, uint64_t gtime, bool gsync,
                                          const Inputs &in, const Outputs &out) {
  std::vector<std::string> errors;
  log_empty_ = false;

  // The design's outputs are defined from the cycle after its first reset cycle
  if (reset_seen_) {
    compare_command(cycle, out, errors);
    compare_outputs(in, out, errors);
    model_.observe(static_cast<unsigned>(out.settled), static_cast<unsigned>(instance_));
    compare_apb(in, out, errors);
    count_sequencer(out, !in.rst_n);
  }
  if (!in.rst_n) reset_seen_ = true;
  since_reset_ = in.rst_n ? since_reset_ + 1 : 0;
  if (in.rst_n && reset_seen_) {
    compare_ready(in, out, errors);
  } else {
    access_prev_ = false;
    wait_cycles_ = 0;
  }
  const unsigned held = model_.fifo_count();
  const bool pop = in.rst_n && reset_seen_ && in.psel && in.penable && out.pready && !in.pwrite &&
                   (in.paddr & 0xFFC) == ALB_EVT_LO && held > 0;

  // Step with the inputs of this cycle
  feed(gtime, gsync, in, out);
  unsigned loads_before = model_.boundaries_loaded();
  unsigned steps_before = model_.sequencer_steps();
  model_.step(inputs_);
  // The pop's record leaves, so an unchanged count means the writer took the cycle too
  if (pop && model_.fifo_count() == held) tally_.pops_meeting_write++;
  tally_.sequencer_steps += model_.sequencer_steps() - steps_before;
  while (!model_.seq_mismatches.empty()) {
    alb::SeqMismatch m = model_.seq_mismatches.front();
    model_.seq_mismatches.pop_front();
    if (!reset_seen_) continue;
    tally_.sequencer_mismatches++;
    char text[256];
    std::snprintf(text, sizeof(text), "sequencer %s differs from the model in cycle %llu: expected %lld, seen %lld",
                  alb::seq_check_name(m.check), static_cast<unsigned long long>(m.cycle),
                  static_cast<long long>(m.expected), static_cast<long long>(m.seen));
    errors.push_back(text);
  }
  load_due_ = in.rst_n && model_.boundaries_loaded() != loads_before;
  load_boundary_ = model_.last_boundary();
  if (model_.cycle() != cycle + 1) errors.push_back("model cycle count out of step");
  return errors;
}

}  // namespace harness
