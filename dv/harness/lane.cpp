#include "lane.h"

#include "../model/alb_model_auth.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace harness {

namespace {

constexpr uint64_t kTsMask = (1ull << 40) - 1;
constexpr double kFullCurrent = 49.0;  // A, full array at P15
constexpr int kThermalStride = 40;

double leak_table(const Config &config, double counts) {
  counts = std::clamp(counts, 0.0, 4095.0);
  int seg = static_cast<int>(counts) >> 8;
  double off = counts - seg * 256.0;
  return config.leak_base[seg] + config.leak_slope[seg] * off / 256.0;
}

}  // namespace

// APB DRIVER

void ApbDriver::drive(Inputs &in, bool in_reset) {
  in.psel = false;
  in.penable = false;
  if (in_reset) {
    state_ = kIdle;
    idle_left_ = 0;
    return;
  }
  if (state_ == kIdle && idle_left_ > 0) {
    idle_left_--;
  } else if (state_ == kIdle && !queue_.empty()) {
    current_ = queue_.front();
    queue_.pop_front();
    state_ = kSetup;
  } else if (state_ == kSetup) {
    state_ = kAccess;
  }
  if (state_ == kIdle) return;
  in.psel = true;
  in.penable = state_ == kAccess;
  in.pwrite = current_.write;
  in.paddr = current_.addr;
  in.pwdata = current_.data;
  in.pstrb = current_.write ? current_.strb : 0;
}

void ApbDriver::sample(const Outputs &out, uint64_t cycle, bool in_reset) {
  if (in_reset || state_ != kAccess || !out.pready) return;
  state_ = kIdle;
  if (back_to_back_pct_ < 100 && static_cast<int>(rng_() % 100) >= back_to_back_pct_)
    idle_left_ = 1 + static_cast<int>(rng_() % 3);
  if (current_.done) current_.done(out.prdata, out.pslverr, cycle);
}

// LANE

Lane::Lane(int id, uint64_t seed)
    : id_(id), rng_(seed * 7919u + static_cast<uint64_t>(id) * 104729u), reference_(id) {
  power_ring_.assign(kPowerWindow, 0.0f);
  brake_pin_.assign(4, false);
}

void Lane::enable_auth(const std::array<uint8_t, 32> &key, uint32_t fuse_floor, double bad_tag,
                       double old_version) {
  auth_ = true;
  auth_key_ = key;
  auth_fuse_ = fuse_floor;
  auth_bad_tag_ = bad_tag;
  auth_old_version_ = old_version;
}

void Lane::fail(uint64_t cycle, const std::string &message) {
  errors_++;
  if (errors_ <= 12)
    std::printf("ERROR inst %d cycle %llu: %s\n", id_, static_cast<unsigned long long>(cycle),
                message.c_str());
  if (first_error_.empty()) first_error_ = "inst " + std::to_string(id_) + ": " + message;
}

void Lane::write_strb(uint32_t addr, uint32_t data, uint32_t strb, ApbDone done) {
  apb_.push({true, addr, data, strb, done});
  apb_ops++;
}

void Lane::write(uint32_t addr, uint32_t data, ApbDone done) { write_strb(addr, data, 0xF, done); }

void Lane::read(uint32_t addr, ApbDone done) {
  apb_.push({false, addr, 0, 0, done});
  apb_ops++;
}

void Lane::write_cfg(uint32_t addr, uint32_t data, ApbDone done) {
  write(addr, data, [this, addr, data, done](uint32_t value, bool error, uint64_t cycle) {
    if (done) done(value, error, cycle);
    if (error) {
      fail(cycle, "PSLVERR on a shadow register write");
      return;
    }
    if (addr == ALB_PERIOD)
      period_shadow_ = static_cast<int>(data & 0x7F);
    else
      shadow_.apply_write(addr, data);
  });
}

void Lane::commit() {
  write(ALB_CTRL, ALB_CTRL_COMMIT_REQ, [this](uint32_t, bool error, uint64_t cycle) {
    if (error) fail(cycle, "PSLVERR on CTRL.COMMIT_REQ");
    commit_pending_ = true;
    commit_written_ = cycle;
  });
}

void Lane::drain_log() {
  drain_reads_ = 0;
  drain_done_ = false;
  drain_read();
}

void Lane::drain_read() {
  read(ALB_EVT_LO, [this](uint32_t, bool, uint64_t at) {
    drain_reads_++;
    if (reference_.log_drained()) {
      drain_done_ = true;
      read(ALB_STATUS, nullptr);
      read(ALB_EVT_COUNT, nullptr);
      return;
    }
    if (drain_reads_ < kDrainReads) {
      drain_read();
      return;
    }
    fail(at, "event log not drained after " + std::to_string(kDrainReads) + " reads, " +
                 std::to_string(reference_.events_unread()) + " records predicted and not read");
    drain_done_ = true;
  });
}

double Lane::power_avg_100us() const {
  int n = std::max(1, std::min(power_count_, kPowerWindow));
  return power_sum_ / n;
}

void Lane::record_budget(const BudgetRecord &record) {
  budget_records.push_back(record);
  while (budget_records.size() > 16) budget_records.pop_front();
}

const BudgetRecord *Lane::budget_record_at(uint64_t cycle) const {
  const BudgetRecord *latest = nullptr;
  for (const BudgetRecord &record : budget_records)
    if (record.cycle <= cycle && (!latest || record.cycle >= latest->cycle)) latest = &record;
  return latest;
}

void Lane::reset_state() {
  aligned_ = false;
  period_act_ = 4;
  period_shadow_ = 4;
  boundaries_.clear();
  active_ = Config();
  shadow_ = Config();
  ceiling_config_ = Config();
  commit_pending_ = false;
  cmd_ = 2;
  prev_cmd_ = 2;
  settled_ = 0;
  ceiling_prev_ = 15;
  stale_ceiling_prev_[0] = stale_ceiling_prev_[1] = 15;
  std::fill(brake_pin_.begin(), brake_pin_.end(), false);
  trip_ = throt_ = false;
  ilim_count_ = 0;
  ilim_prev_ = false;
  therm_outstanding_ = false;
  latest_temp_ = latest_temp_next_ = 0;
  accepted_since_boundary_ = false;
  stale_count_ = 0;
  budget_pending_ = budget_active_ = budget_pending_next_ = 0xFFFFF;
  transfer_pending_ = transfer_pending_next_ = budget_transferred_ = false;
  synced_ = false;
  free_start_at_ = 0;
  req_vid_ = 0;
  req_ratio_ = 50;
  settled_vid_ = 0;
  settle_wait_ = false;
  req_trimmed_ = false;
  boot_wait_ = true;
  boot_acked_ = false;
  lock_wait_ = false;
  prev_gate_ = prev_retain_ = true;
  droop_model_.reset();
  droop_level_prev_ = 0;
  stretch_prev_ = pre_prev_ = false;
  hints.entries.clear();
  hints.pre_cycles.clear();
  stretch_pending_.clear();
  throttle_pending_.clear();
  est_model_.reset();
  est_results_.clear();
  box_results_.clear();
  counts_.fill(0);
  patch_stage_ = 0;
  auth_floor_ = 0;
  auth_fails_ = 0;
  auth_flag_ = false;
  budget_busy_ = false;
}

// CYCLE: DRIVE INPUTS

void Lane::drive(uint64_t cycle, uint64_t gtime, bool gsync, const Outputs &out, Inputs &in) {
  (void)gtime;
  (void)gsync;
  bool rst = reset_left_ > 0;
  if (rst) {
    reset_left_--;
    reset_released_ = false;
  } else if (!reset_released_) {
    reset_released_ = true;
    reset_release_cycle_ = cycle;
  }
  in.rst_n = !rst;

  // Regulator and FLL
  regulator.step(out.reg_req, out.reg_vid, out.reg_tag, rng_);
  if (rst && !keep_fll_)
    fll.reset_to(out.fll_ratio);
  else
    fll.step(out.fll_req && !rst, out.fll_ratio, out.fll_tag, rng_);
  thermal.step(out.therm_req && !rst, rng_);

  // Cluster activity and margins
  bool clock_on = !out.clk_gate && !out.retain && !rst;
  activity.step(fll.ratio() / kRatioFull, clock_on, out.pre_stretch || out.stretch, rng_);
  double v = regulator.vid() / static_cast<double>(kVidFull);
  double dynamic = 0;
  for (int i = 0; i < kEvents; i++) dynamic += activity.inc(i) * active_.weight[i];
  power_mw_ = dynamic / 4096.0 * kWindowCycles * v * v;
  double current = power_mw_ / 1000.0 / std::max(0.2, regulator.volts());
  margins.step(current, kFullCurrent, fll.ratio(), regulator.vid(), thermal.junction(), rng_);
  for (int s = 0; s < kMonitors; s++) {
    in.margin_code[s] = margins.code(s);
    margin_now_[s] = margins.margin(s);
  }
  for (int i = 0; i < kEvents; i++) in.event_inc[i] = activity.inc(i);

  in.therm_ack = thermal.ack();
  in.therm_temp = thermal.temp();
  in.reg_ack = regulator.ack();
  in.reg_ack_tag = regulator.ack_tag();
  in.reg_ilim = ilim_;
  in.fll_lock = fll.lock();
  in.fll_lock_tag = fll.lock_tag();
  in.brake = brake_;
  in.work_pend = activity.work_pending();
  in.hint_valid = activity.hint().valid;
  in.hint_lead = activity.hint().lead;
  in.hint_step = activity.hint().step;
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  in.tel_ready = coin(rng_) < tel_ready_rate_;
  in.auth_required = auth_;
  in.auth_key_valid = auth_;
  in.auth_key = auth_key_;
  in.auth_floor = auth_fuse_;

  // Budget mailbox
  if (!budget_busy_ && !budgets_.empty() && !rst) {
    budget_value_ = budgets_.front();
    budgets_.pop_front();
    budget_busy_ = true;
  }
  in.budget_valid = budget_busy_ && !rst;
  in.budget = budget_value_;

  // APB
  if (!rst) background(cycle);
  apb_.drive(in, rst);
}

// CYCLE: CHECKS

void Lane::check(uint64_t cycle, uint64_t gtime, bool gsync, const Outputs &out,
                 const Inputs &in) {
  bool rst = !in.rst_n;
  // P100B visible in this cycle, and E as committed in it (the model after this cycle's step)
  box_now_ = reference_.model().power_box();
  if (!reference_.model().sequencer_busy()) idle_cycle_ = cycle;
  trim_latched_now_ = static_cast<int>(reference_.model().trim_latched());
  for (int p = 0; p < kPstates; p++) {
    trims_now_[p] = static_cast<int>(reference_.model().trim_force(p));
    seq_vid_now_[p] = static_cast<int>(reference_.model().seq_vid(p));
  }
  for (const std::string &error : reference_.cycle(cycle, gtime, gsync, in, out)) fail(cycle, error);

  if (rst) {
    // A synchronous reset shows from the cycle after its first edge
    bool settled_reset = in_reset_before_;
    in_reset_before_ = true;
    if (!settled_reset) {
      for (const Boundary &b : boundaries_)
        if (cycle <= b.cycle + kCmdSlot + 1) record_budget({b.cycle, BudgetRecord::kUnknown, false, 0, 0, 0});
      record_budget({cycle, BudgetRecord::kReset, false, 0, 0, 0});
    }
    if (settled_reset && (out.reg_req || out.fll_req || out.therm_req || out.tel_valid || out.cmd_valid ||
        out.pready || out.budget_ready))
      fail(cycle, "request or ready output high during reset");
    if (settled_reset && (!out.clk_gate || !out.retain || out.fll_ratio != 50 || out.cmd_pstate != 2))
      fail(cycle, "clock gate, retention, ratio or command not at the reset value");
    reset_state();
    track_power(in);
    LinkCycle link;
    link.cycle = cycle;
    link.rst = true;
    link.config = &active_;
    std::vector<std::string> link_errors;
    lease_tracker_.step(link, link_errors);
    return;
  }
  in_reset_before_ = false;
  if (cycle == reset_release_cycle_ && (out.pready || out.budget_ready))
    fail(cycle, "ready in the first cycle after reset");

  // Budget transfer becomes pending next cycle
  budget_pending_ = budget_pending_next_;
  transfer_pending_ = transfer_pending_next_;
  if (in.budget_valid && out.budget_ready) {
    budget_pending_next_ = in.budget;
    transfer_pending_next_ = true;
    budget_busy_ = false;
    budgets_sent++;
  }

  latest_temp_ = latest_temp_next_;
  cmd_ = out.cmd_pstate;
  reason_ = out.cmd_reason;
  settled_ = out.settled;

  predict_timebase(cycle, gtime, gsync, out);
  track_links(cycle, gsync, out);
  check_commands(cycle, out);
  check_limits(cycle, out, in);
  check_sequencer(cycle, out, in);
  check_droop(cycle, out, in);
  track_hints(cycle, out, in);
  track_estimator(cycle, out, in);
  check_cap_law(cycle);
  track_power(in);
  track_trim(cycle, out);

  if (cmd_trace.empty() || cmd_trace.back().second != cmd_) cmd_trace.push_back({cycle, cmd_});
  prev_cmd_ = cmd_;

  // Commit lands after this cycle's checks (active from B+1)
  if (!boundaries_.empty() && boundaries_.back().cycle == cycle && boundaries_.back().period &&
      commit_pending_ && commit_written_ < cycle) {
    active_ = shadow_;
    commit_pending_ = false;
  }

  // FREE_START while not aligned makes the next cycle S0
  if (in.psel && in.penable && out.pready && in.pwrite && (in.paddr & 0xFFC) == ALB_CTRL &&
      (in.pstrb & 1) && (in.pwdata & ALB_CTRL_FREE_START) && !aligned_)
    free_start_at_ = cycle + 1;

  // A write completing in B is not part of the commit or PERIOD change at B
  apb_.sample(out, cycle, rst);
}

void Lane::predict_timebase(uint64_t cycle, uint64_t gtime, bool gsync, const Outputs &out) {
  (void)out;
  bool boundary = false, period = false, cap = false;
  restart_now_ = false;
  if (gsync) {
    synced_ = true;
    if (!aligned_) {
      aligned_ = true;
      window_origin_ = cycle;
    } else {
      uint64_t since = cycle - restart_;
      uint64_t k = since / kGridCycles;
      bool full = since % kGridCycles == 0 && k % period_act_ == 0 && k % kCapTickSteps == 0;
      restart_now_ = !full;
      if (!full)
        for (Boundary &b : boundaries_)
          if (cycle >= b.cycle + 1 && cycle <= b.cycle + 15) b.abandoned = true;
    }
    restart_ = cycle;
    period_act_ = period_shadow_;
    boundary = period = cap = true;
  } else if (!aligned_ && free_start_at_ && cycle == free_start_at_) {
    aligned_ = true;
    window_origin_ = cycle;
    restart_ = cycle;
    boundary = period = cap = true;
  } else if (aligned_ && (cycle - restart_) % kGridCycles == 0) {
    uint64_t k = (cycle - restart_) / kGridCycles;
    period = k % period_act_ == 0;
    cap = k % kCapTickSteps == 0;
    boundary = period || cap;
  }
  if (!boundary) return;

  Boundary b;
  b.cycle = cycle;
  b.gtime = gtime;
  b.period = period;
  b.cap = cap;
  b.abandoned = false;
  b.budget = budget_pending_;
  if (transfer_pending_) budget_transferred_ = true;
  b.transferred = budget_transferred_;
  b.temp = latest_temp_;
  const EstResult *est = est_visible(cycle);
  b.p100 = est ? est->fixed.p100 : 0;
  b.cmd = -1;
  b.settled = -1;
  b.box = box_now_;
  boundaries_.push_back(b);
  while (boundaries_.size() > 8) boundaries_.pop_front();
  budget_active_ = budget_pending_;

  // Stale-sensor count, visible next cycle
  if (period) {
    if (!accepted_since_boundary_) stale_count_++;
    accepted_since_boundary_ = false;
  }
}

void Lane::track_links(uint64_t cycle, bool gsync, const Outputs &out) {
  LinkCycle link;
  link.cycle = cycle;
  link.gsync = gsync;
  link.restart = restart_now_;
  link.synced = synced_;
  link.restart_cycle = restart_;
  link.transferred = budget_transferred_;
  link.config = &active_;
  link.sent[0] = out.link_w;
  link.sent[1] = out.link_e;
  link.seen[0] = out.link_w_rx;
  link.seen[1] = out.link_e_rx;
  std::vector<std::string> errors;
  lease_tracker_.step(link, errors);
  for (const std::string &error : errors) fail(cycle, error);
  if (!boundaries_.empty() && boundaries_.back().cycle == cycle) boundaries_.back().lease = lease_tracker_.lease();
}

void Lane::check_commands(uint64_t cycle, const Outputs &out) {
  bool load_here = false;
  for (Boundary &b : boundaries_) {
    if (b.abandoned) {
      if (cycle == b.cycle + kCmdSlot + 1) record_budget({b.cycle, BudgetRecord::kUnknown, false, 0, 0, 0});
      continue;
    }
    if (cycle == b.cycle + kCmdSlot) {
      load_here = true;
      loads_checked++;
      b.cmd = out.cmd_pstate;
      b.settled = out.settled;
      b.reason = out.cmd_reason;
      b.emerg = out.cmd_emerg;
      if (!out.cmd_valid) {
        loads_missed++;
        fail(cycle, "no command at B+16 of boundary " + std::to_string(b.cycle));
      }
    }
    if (cycle == b.cycle + kCmdSlot + 1 && b.cmd >= 0) {
      tel_checked++;
      if (!out.tel_valid) {
        fail(cycle, "no telemetry record at B+17");
        continue;
      }
      Telemetry t = unpack_telemetry(out.tel_words);
      char text[256];
      bool bad = t.ts != (b.gtime & kTsMask) || t.instance_id != id_ || t.period_bnd != b.period ||
                 t.cap_tick != b.cap || t.cmd != b.cmd || t.reason != b.reason ||
                 t.settled != b.settled || t.alloc != b.budget || t.temp != b.temp ||
                 t.p100 != b.p100;
      if (bad) {
        std::snprintf(text, sizeof(text),
                      "telemetry ts %llx/%llx id %d kind %d%d/%d%d cmd %d/%d reason %d/%d settled "
                      "%d/%d alloc %u/%u temp %d/%d p100 %u/%u (seen/expected)",
                      static_cast<unsigned long long>(t.ts),
                      static_cast<unsigned long long>(b.gtime & kTsMask), t.instance_id,
                      t.period_bnd, t.cap_tick, b.period, b.cap, t.cmd, b.cmd, t.reason, b.reason,
                      t.settled, b.settled, t.alloc, b.budget, t.temp, b.temp, t.p100, b.p100);
        fail(cycle, text);
      }

      // Effective budget of the lease in force from B
      int64_t effective = static_cast<int64_t>(b.budget) - b.lease.out_sum() + b.lease.in_sum();
      effective = std::clamp<int64_t>(effective, 0, 0xFFFFF);
      if (t.g_in != b.lease.in_sum() || t.g_out != b.lease.out_sum() ||
          t.budget != static_cast<uint32_t>(effective)) {
        std::snprintf(text, sizeof(text),
                      "telemetry of boundary %llu: budget %u/%lld g_in %u/%u g_out %u/%u (seen/expected "
                      "from the link traffic)",
                      static_cast<unsigned long long>(b.cycle), t.budget, static_cast<long long>(effective),
                      t.g_in, b.lease.in_sum(), t.g_out, b.lease.out_sum());
        fail(cycle, text);
      }
      record_budget({b.cycle, BudgetRecord::kBoundary, b.transferred, b.budget, t.budget, b.lease.out_sum()});
    }
  }

  if (out.cmd_valid && !out.cmd_emerg) {
    const Boundary *owner = nullptr;
    for (const Boundary &b : boundaries_)
      if (cycle > b.cycle && cycle <= b.cycle + 40) owner = &b;
    if (owner) {
      int latency = static_cast<int>(cycle - owner->cycle);
      load_latency_min = std::min(load_latency_min, latency);
      load_latency_max = std::max(load_latency_max, latency);
    }
    if (!load_here) {
      loads_unexpected++;
      fail(cycle, "command issued outside B+16");
    }
  }
  if (out.cmd_pstate > prev_cmd_ && !load_here)
    fail(cycle, "command rose outside B+16 (" + std::to_string(prev_cmd_) + " to " +
                    std::to_string(out.cmd_pstate) + ")");
}

void Lane::check_limits(uint64_t cycle, const Outputs &out, const Inputs &in) {
  limit_checked++;

  // Command against the ceilings of the cycle before
  if (out.cmd_pstate > ceiling_prev_)
    fail(cycle, "command " + std::to_string(out.cmd_pstate) + " above limit ceiling " +
                    std::to_string(ceiling_prev_));
  int stale_bound = std::max(stale_ceiling_prev_[0], stale_ceiling_prev_[1]);
  if (out.cmd_pstate > stale_bound)
    fail(cycle, "command " + std::to_string(out.cmd_pstate) + " above STALE ceiling");

  // Brake pin history, cleared by reset through the synchronizer
  brake_pin_.push_front(in.brake);
  brake_pin_.pop_back();
  bool brake_active = brake_pin_[3] && cycle >= reset_release_cycle_ + 3;
  if (in.brake && !brake_pin_level_) brake_pin_high_since_ = cycle;
  brake_pin_level_ = in.brake;
  int brake_ratio = active_.pstate[active_.brake_pstate].ratio;
  if (in.brake && cycle >= brake_pin_high_since_ + 3 &&
      brake_pin_high_since_ >= reset_release_cycle_) {
    if (out.fll_ratio > brake_ratio)
      fail(cycle, "FLL ratio " + std::to_string(out.fll_ratio) + " above the brake ratio 3 cycles "
                  "after the pin");
  }
  if (in.brake && out.fll_ratio <= brake_ratio && brake_pin_high_since_ >= reset_release_cycle_) {
    int latency = static_cast<int>(cycle - brake_pin_high_since_);
    if (latency <= 16) brake_latency_max = std::max(brake_latency_max, latency);
  }

  // Ceilings registered this cycle, whose P-state fields follow a commit at B from B+2
  const Config &fields = ceiling_config_;
  bool ilim_active = ilim_prev_ || ilim_count_ != 0;
  int ceiling = 15;
  if (brake_active) ceiling = std::min(ceiling, fields.brake_pstate);
  if (trip_) ceiling = std::min(ceiling, fields.trip_pstate);
  if (throt_) ceiling = std::min(ceiling, fields.throt_pstate);
  if (ilim_active) ceiling = std::min(ceiling, fields.ilim_pstate);
  if (droop_level_prev_ == 3) ceiling = std::min(ceiling, fields.droop_pstate);
  if (fields.vmax < 255) ceiling = std::min(ceiling, vid_pstate(fields, fields.vmax));
  ceiling_prev_ = ceiling;
  bool stale = active_.stale_periods != 0 && stale_count_ >= active_.stale_periods;
  stale_ceiling_prev_[1] = stale_ceiling_prev_[0];
  stale_ceiling_prev_[0] = stale ? fields.stale_pstate : 15;
  ceiling_config_ = active_;

  // Current-limit hold counter
  ilim_count_ = in.reg_ilim ? active_.ilim_hold : std::max(0, ilim_count_ - 1);
  ilim_prev_ = in.reg_ilim;

  // Thermal acknowledge, then a new request becomes outstanding
  if (in.therm_ack && therm_outstanding_) {
    therm_outstanding_ = false;
    latest_temp_next_ = in.therm_temp;
    accepted_since_boundary_ = true;
    stale_count_ = 0;
    int trip_clear = std::max(0, active_.trip_temp - active_.therm_hyst);
    int throt_clear = std::max(0, active_.throt_temp - active_.therm_hyst);
    trip_ = in.therm_temp >= active_.trip_temp ? true : (in.therm_temp < trip_clear ? false : trip_);
    throt_ =
        in.therm_temp >= active_.throt_temp ? true : (in.therm_temp < throt_clear ? false : throt_);
  }
  if (out.therm_req) therm_outstanding_ = true;
}

DroopModel::Flag Lane::transition_flag(uint64_t cycle) const {
  if (settle_wait_) {
    if (cycle <= settle_req_ + 1 || boot_acked_ || cycle + 1 >= settle_lo_)
      return DroopModel::kFlagUnknown;
    return DroopModel::kFlagHigh;
  }
  if (cycle <= settle_done_ + 1) return DroopModel::kFlagUnknown;
  return DroopModel::kFlagLow;
}

void Lane::check_sequencer(uint64_t cycle, const Outputs &out, const Inputs &in) {
  freq_checked++;

  // Frequency against the plant rail
  std::array<int, kPstates> trims = trims_in_force();
  int limit = maxratio(active_, regulator.vid(), trims);
  if (out.fll_ratio > limit)
    fail(cycle, "requested ratio " + std::to_string(out.fll_ratio) + " above maxratio " +
                    std::to_string(limit) + " of the rail at VID " +
                    std::to_string(regulator.vid()));
  if (fll.ratio() > limit + 1e-9)
    fail(cycle, "FLL output ratio " + std::to_string(fll.ratio()) + " above maxratio " +
                    std::to_string(limit) + " of the rail");

  // Handshake completions
  // A redirect during the boot may keep the full-range wait, so its acknowledge is not trusted
  if (out.settled != 0) boot_wait_ = false;
  if (settle_wait_) {
    bool acked = in.reg_ack && in.reg_ack_tag == out.reg_tag;
    if (acked && boot_wait_) boot_acked_ = true;
    if ((acked && !boot_wait_) || cycle >= settle_hi_) {
      settle_wait_ = false;
      boot_acked_ = false;
      settled_vid_ = req_vid_;
      settle_done_ = cycle;
    }
  }
  if (lock_wait_ && in.fll_lock && in.fll_lock_tag == out.fll_tag) lock_wait_ = false;

  // VID request
  if (out.reg_req) {
    if (lock_wait_) fail(cycle, "VID request during an FLL lock wait");
    // A trimmed request's wait can be cut by a higher VID, from a trim redirect or from a
    // redirect to a lower P-state with a smaller trim
    if (settle_wait_ && out.reg_vid >= req_vid_ && !req_trimmed_)
      fail(cycle, "VID request while an untrimmed settle wait is in flight and not lowering");
    int slew = active_.slew_cps, margin = active_.settle_margin;
    int a = std::abs(out.reg_vid - settled_vid_) * slew + margin;
    int b = std::abs(out.reg_vid - req_vid_) * slew + margin;
    int first = std::min(a, b), last = std::max(a, b);
    if (boot_wait_) {
      last = 255 * slew + margin;
      if (req_vid_ == 0) first = last;
    }
    boot_acked_ = false;
    settled_vid_ = std::min(settled_vid_, out.reg_vid);
    req_vid_ = out.reg_vid;
    req_trimmed_ = trim_latched_now_ > 0;
    settle_wait_ = true;
    settle_req_ = cycle;
    settle_lo_ = cycle + first - 1;
    settle_hi_ = cycle + last + 1;
  }

  // FLL request
  if (out.fll_req) {
    int ratio = out.fll_ratio;
    if (ratio > req_ratio_) {
      if (settle_wait_ && cycle < settle_lo_)
        fail(cycle, "frequency raise before the settle acknowledge or timeout");
      if (settle_wait_) {
        settle_wait_ = false;
        settled_vid_ = req_vid_;
        settle_done_ = cycle;
      }
      if (lock_wait_) fail(cycle, "frequency raise during an FLL lock wait");
      if (ratio > maxratio(active_, settled_vid_, trims))
        fail(cycle, "frequency raise above maxratio of the settled VID");
      if (ratio > active_.pstate[out.cmd_pstate].ratio)
        fail(cycle, "frequency raise to " + std::to_string(ratio) +
                        " above the ratio of the next command P" +
                        std::to_string(out.cmd_pstate));
      if (droop_level_prev_ >= 1) fail(cycle, "frequency raise with droop level >= 1");
    } else if (ratio == req_ratio_ && lock_wait_ &&
               cycle + 2 < lock_req_ + static_cast<uint64_t>(active_.lock_timeout)) {
      fail(cycle, "FLL re-request before LOCK_TIMEOUT");
    }
    req_ratio_ = ratio;
    // A wait is open from the cycle its request shows, so a lock with its tag in that cycle ends it
    lock_wait_ = !(in.fll_lock && in.fll_lock_tag == out.fll_tag);
    lock_req_ = cycle;
  }

  // Gate and retention steps only between handshakes
  if (out.clk_gate != prev_gate_ || out.retain != prev_retain_) {
    if (lock_wait_ || (settle_wait_ && cycle < settle_lo_))
      fail(cycle, "clock gate or retention changed during a handshake");
    if (!out.retain && regulator.vid() < active_.pstate[1].vid && out.retain != prev_retain_)
      fail(cycle, "retention released below the P1 rail");
  }
  prev_gate_ = out.clk_gate;
  prev_retain_ = out.retain;
}

void Lane::check_droop(uint64_t cycle, const Outputs &out, const Inputs &in) {
  (void)in;
  droop_history_.push_back({margin_now_, out.stretch, out.throttle,
                             static_cast<int>(transition_flag(cycle))});
  if (droop_history_.size() > 8) droop_history_.pop_front();
  if (!droop_model_.observe(out.stretch, out.throttle)) {
    std::string trace;
    for (const DroopTrace &h : droop_history_) {
      char text[64];
      std::snprintf(text, sizeof(text), " [%d %d %d %d s%d t%d f%d]", h.margin[0], h.margin[1],
                    h.margin[2], h.margin[3], h.stretch, h.throttle, h.flag);
      trace += text;
    }
    fail(cycle, "droop outputs disagree with the level model, last margins" + trace);
    droop_model_.resync(out.stretch, out.throttle);
  }

  // Latency of crossings from a quiet level
  for (size_t i = 0; i < stretch_pending_.size();) {
    uint64_t at = stretch_pending_[i];
    if (out.stretch || cycle > at + 8) {
      int latency = out.stretch ? static_cast<int>(cycle - at) : 99;
      droop.stretch_measured++;
      droop.stretch_min = std::min(droop.stretch_min, latency);
      droop.stretch_max = std::max(droop.stretch_max, latency);
      stretch_pending_.erase(stretch_pending_.begin() + i);
    } else {
      i++;
    }
  }
  for (size_t i = 0; i < throttle_pending_.size();) {
    uint64_t at = throttle_pending_[i];
    if (out.throttle || cycle > at + 8) {
      int latency = out.throttle ? static_cast<int>(cycle - at) : 99;
      droop.throttle_measured++;
      droop.throttle_min = std::min(droop.throttle_min, latency);
      droop.throttle_max = std::max(droop.throttle_max, latency);
      throttle_pending_.erase(throttle_pending_.begin() + i);
    } else {
      i++;
    }
  }
  int level = droop_model_.certain_level();
  if (droop_model_.registered_valid() && level == 0 && droop_level_prev_ == 0) {
    const auto &code = droop_model_.registered();
    int raw = std::min(droop_model_.raw_level(active_, code, false),
                       droop_model_.raw_level(active_, code, true));
    if (raw >= 1) {
      droop.crossings++;
      if (pre_prev_) droop.crossings_in_pre++;
      stretch_pending_.push_back(cycle - 1);
      if (raw >= 2) throttle_pending_.push_back(cycle - 1);
    }
  }
  droop_level_prev_ = level;

  droop_model_.advance(active_, margin_now_, false, transition_flag(cycle));
}

void Lane::track_hints(uint64_t cycle, const Outputs &out, const Inputs &in) {
  // Launch span: from the first cycle of its hint to 240 cycles after the issue
  if (in.hint_valid) launch_open_ = true;
  if (activity.issued()) {
    launch_open_ = false;
    launch_until_ = cycle + 240;
  }
  bool at_launch = launch_open_ || cycle <= launch_until_;

  if (out.stretch && !stretch_prev_) {
    hints.entries.push_back({cycle, out.pre_stretch});
    hints.run_entries[at_launch][out.pre_stretch]++;
  }
  if (out.pre_stretch) hints.pre_cycles.push_back(cycle);
  stretch_prev_ = out.stretch;
  pre_prev_ = out.pre_stretch;
}

void Lane::read_hint_counters() {
  for (unsigned n = 0; n < ALB_N_HINT_CNT; n++) {
    read(ALB_HINT_CNT_LO(n), [this, n](uint32_t data, bool error, uint64_t at) {
      if (error) {
        fail(at, "PSLVERR on a hint counter read");
        return;
      }
      hints.counters_read++;
      hints.counter[n] = data;
      // An entry or stretch cycle in cycle c is counted in a read completed in c + 1 or later
      uint64_t own = 0;
      if (n == ALB_HCNT_PRE_CYCLES) {
        for (uint64_t c : hints.pre_cycles) own += c < at;
      } else if (n == ALB_HCNT_DROOP_PRE || n == ALB_HCNT_DROOP_BARE) {
        for (const HintStats::Entry &e : hints.entries)
          own += e.cycle < at && e.pre == (n == ALB_HCNT_DROOP_PRE);
      } else {
        return;
      }
      hints.counters_checked++;
      if (data != own)
        fail(at, "hint counter " + std::to_string(n) + " reads " + std::to_string(data) +
                     ", the harness counted " + std::to_string(own) + " from the ports");
    });
    read(ALB_HINT_CNT_HI(n), [this, n](uint32_t data, bool error, uint64_t at) {
      if (error || data != 0)
        fail(at, "hint counter " + std::to_string(n) + " high word " + std::to_string(data));
    });
  }
}

const EstResult *Lane::est_visible(uint64_t cycle) const {
  const EstResult *found = nullptr;
  for (const EstResult &r : est_results_)
    if (r.visible <= cycle) found = &r;
  return found;
}

const BoxResult *Lane::box_visible(uint64_t cycle) const {
  const BoxResult *found = nullptr;
  for (const BoxVisible &r : box_results_)
    if (r.visible <= cycle) found = &r.box;
  return found;
}

// At every cap tick B the model's P100B is the harness's own fixed-point boxcar, and within its
// bound of the real average
void Lane::check_cap_law(uint64_t cycle) {
  for (const Boundary &b : boundaries_) {
    if (!b.cap || cycle != b.cycle) continue;
    const BoxResult *r = box_visible(cycle);
    uint32_t expected = r ? r->fixed : 0;
    law.box_ticks++;
    if (b.box != expected) {
      law.box_mismatches++;
      fail(cycle, "P100B of the model " + std::to_string(b.box) + " at the cap tick, harness boxcar " +
                      std::to_string(expected));
    }
    if (r && !r->clamped) {
      double off = std::fabs(double(r->fixed) - r->exact);
      law.box_worst_used = std::max(law.box_worst_used, off / r->tolerance);
      if (r->exact >= 1000.0) law.box_worst_rel = std::max(law.box_worst_rel, off / r->exact);
      if (off > r->tolerance) {
        law.box_misses++;
        char text[160];
        std::snprintf(text, sizeof(text), "P100B %u outside its bound of the real boxcar %.2f (tolerance %.2f)",
                      r->fixed, r->exact, r->tolerance);
        fail(cycle, text);
      }
    }
  }
}

void Lane::track_estimator(uint64_t cycle, const Outputs &out, const Inputs &in) {
  if (!aligned_ || cycle < window_origin_) return;
  if ((cycle - window_origin_) % kWindowCycles == 0) est_model_.latch_trims(active_, trims_now_, seq_vid_now_);
  for (int i = 0; i < kEvents; i++) counts_[i] += in.event_inc[i];
  if ((cycle - window_origin_) % kWindowCycles != kWindowCycles - 1) return;

  est_model_.window(active_, counts_, out.settled, latest_temp_);
  if (est_model_.trimmed()) trim.windows_corrected++;
  counts_.fill(0);
  est_results_.push_back({cycle + 1 + kEstLatency, est_model_.fixed(), est_model_.exact()});
  while (est_results_.size() > 4) est_results_.pop_front();
  if (est_model_.block_ended()) {
    box_results_.push_back({cycle + 1 + kBoxLatency, est_model_.box()});
    while (box_results_.size() > 4) box_results_.pop_front();
    if (est_reads_ && apb_.depth() <= 4)
      read(ALB_POWER_BOX, [this](uint32_t data, bool error, uint64_t at) {
        if (error) return;
        const BoxResult *r = box_visible(at);
        uint32_t expected = r ? r->fixed : 0;
        law.box_reads++;
        if ((data & 0xFFFFF) != expected)
          fail(at, "POWER_BOX read " + std::to_string(data & 0xFFFFF) + ", harness boxcar " +
                       std::to_string(expected));
      });
  }

  if (!est_reads_ || apb_.depth() > 4) return;

  // Read the results of this window once they are visible
  static const uint32_t kAddr[5] = {ALB_POWER_1US, ALB_POWER_10US, ALB_POWER_100US, ALB_POWER_1MS,
                                    ALB_UTIL};
  static const char *kName[5] = {"POWER_1US", "POWER_10US", "POWER_100US", "POWER_1MS", "UTIL"};
  for (int f = 0; f < 5; f++) {
    read(kAddr[f], [this, f](uint32_t data, bool error, uint64_t at) {
      const EstResult *r = est_visible(at);
      if (!r || error) return;
      uint32_t fixed[5] = {r->fixed.p1us, r->fixed.p10, r->fixed.p100, r->fixed.p1ms,
                           r->fixed.util};
      double exact[5] = {r->exact.p1us, r->exact.p10, r->exact.p100, r->exact.p1ms,
                         r->exact.util};
      uint32_t mask = f == 4 ? 0xFFFFu : 0xFFFFFu;
      est_compared++;
      if ((data & mask) != fixed[f]) {
        est_mismatch++;
        char text[160];
        std::snprintf(text, sizeof(text), "%s read %u, fixed-point model %u (double %.2f)",
                      kName[f], data & mask, fixed[f], exact[f]);
        fail(at, text);
      }
      if (exact[f] >= 1000.0) {
        double rel = std::fabs((data & mask) - exact[f]) / exact[f];
        if (rel > est_worst_rel) {
          est_worst_rel = rel;
          est_worst_field = kName[f];
        }
      }
    });
  }
}

void Lane::track_power(const Inputs &in) {
  (void)in;
  double v = regulator.vid() / static_cast<double>(kVidFull);
  double leak = leak_table(active_, thermal.junction() * 16.0) * v * v * v;
  double total = power_mw_ + leak;

  power_sum_ -= power_ring_[power_pos_];
  power_ring_[power_pos_] = static_cast<float>(total);
  power_sum_ += power_ring_[power_pos_];
  power_pos_ = (power_pos_ + 1) % kPowerWindow;
  if (power_count_ < kPowerWindow) power_count_++;

  thermal_energy_ += total;
  trim.energy_pj += total * kCycleNs;
  if (++thermal_cycles_ == kThermalStride) {
    thermal.advance(thermal_energy_ / kThermalStride / 1000.0, kThermalStride * kCycleNs * 1e-9);
    thermal_energy_ = 0;
    thermal_cycles_ = 0;
  }
}

void Lane::track_trim(uint64_t cycle, const Outputs &out) {
  int state = out.settled;
  trim.cycles[state]++;
  trim.trimmed_vid[state] += active_.pstate[state].vid - trims_now_[state];
  trim.rail_vid[state] += regulator.vid();
  if (trims_now_[state] > 0) trim.cycles_in_force++;
  if (out.reg_req && state >= 2 && out.cmd_pstate == state && cycle <= idle_cycle_ + 4) trim.moves++;
}

// BACKGROUND TRAFFIC

void Lane::background(uint64_t cycle) {
  (void)cycle;
  if (patch_loads_ && patch_stage_ == 0 && apb_.depth() < 2) start_patch_load();
  if (patch_stage_ == 2 && apb_.depth() < 2 && cycle % 256 == 0) poll_patch();
  if (!background_apb_ || apb_.depth() > 2) return;
  std::uniform_int_distribution<int> pick(0, 99);
  if (pick(rng_) > 10) return;
  if (visit_reads_ && pick(rng_) < 20) {
    write(ALB_VISIT_ADDR, static_cast<uint32_t>(rng_() % ALB_VISIT_ENTRIES));
    for (int k = 1 + static_cast<int>(rng_() % 3); k > 0; k--) read(ALB_VISIT_DATA, nullptr);
    return;
  }

  switch (pick(rng_) % 8) {
    case 0:
      read(ALB_ID, [this](uint32_t data, bool error, uint64_t at) {
        if (error || data != ALB_ID_VALUE) fail(at, "ID read wrong");
      });
      break;
    case 1:
      read(ALB_LIVE, nullptr);
      break;
    case 2:
      read(ALB_STATUS, [this](uint32_t data, bool, uint64_t) { write(ALB_STATUS, data); });
      break;
    case 3:
      read(ALB_EVT_LO, nullptr);
      read(ALB_EVT_HI, nullptr);
      break;
    case 4:
      write(ALB_IRQ_EN, static_cast<uint32_t>(rng_()) & 0x00FF1FEFu);
      break;
    case 5:
      write_cfg(ALB_QOS_FLOOR, 0);
      if (pick(rng_) < 30) commit();
      break;
    case 6:
      read(ALB_INSTANCE, [this](uint32_t data, bool error, uint64_t at) {
        if (error || (data & 0xFF) != static_cast<uint32_t>(id_)) fail(at, "INSTANCE read wrong");
      });
      break;
    default:
      send_budget(15000 + static_cast<uint32_t>(rng_() % 15000));
      break;
  }
}

void Lane::start_patch_load() {
  // Without variation the patch repeats the ROM entry by entry, so the commands do not change
  patch_stage_ = 1;
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  std::vector<uint8_t> bank(4096);
  for (unsigned i = 0; i < 4096; i++) {
    uint8_t entry = policy_rom_entry(i);
    if (patch_changed_ > 0 && coin(rng_) < patch_changed_) {
      unsigned bits = static_cast<unsigned>(rng_() % 32);
      if ((bits & 7) == 4) bits ^= 1;
      entry = static_cast<uint8_t>(bits | ((__builtin_popcount(bits) & 1) << 5));
    }
    if (patch_faulty_ > 0 && coin(rng_) < patch_faulty_) entry ^= 0x20;
    bool valid = patch_changed_ == 0 || coin(rng_) < 0.9;
    bank[i] = static_cast<uint8_t>((valid ? 0x80u : 0u) | entry);
  }
  uint32_t crc = crc32(bank.data(), bank.size());
  patch_crc_wrong_ = patch_bad_crc_ > 0 && coin(rng_) < patch_bad_crc_;
  if (patch_crc_wrong_) crc ^= 1;
  write(ALB_PATCH_ADDR, 0);
  for (unsigned w = 0; w < 256; w++)
    for (unsigned lane = 0; lane < 4; lane++) {
      uint32_t data = 0;
      for (unsigned b = 0; b < 4; b++) data |= static_cast<uint32_t>(bank[16 * w + 4 * lane + b]) << (8 * b);
      write(ALB_PATCH_DATA, data, [this](uint32_t, bool error, uint64_t at) {
        if (error) fail(at, "PSLVERR on a patch data write");
      });
    }
  write(ALB_PATCH_CRC, crc);

  // Version at the effective floor or up to two above it, or up to three below it, and the tag
  if (auth_) {
    uint32_t floor = std::max(auth_floor_, auth_fuse_);
    bool bad_tag = coin(rng_) < auth_bad_tag_;
    bool old = floor > 0 && coin(rng_) < auth_old_version_;
    auth_version_ = old ? floor - 1 - static_cast<uint32_t>(rng_() % std::min(floor, 3u))
                        : floor + static_cast<uint32_t>(rng_() % 3);
    alb::Digest tag = alb::auth_tag(auth_key_, auth_version_, crc, bank.data());
    if (bad_tag) tag[rng_() % tag.size()] ^= static_cast<uint8_t>(1u << (rng_() % 8));
    auth_expect_ = bad_tag ? ALB_AUTH_RSN_TAG : old ? ALB_AUTH_RSN_VERSION : ALB_AUTH_RSN_NONE;
    write(ALB_PATCH_VERSION, auth_version_);
    for (unsigned k = 0; k < 8; k++) write(ALB_PATCH_TAG(k), alb::digest_word(tag, k));
  }
  write(ALB_PATCH_CTRL, ALB_PATCH_ARM, [this](uint32_t, bool error, uint64_t at) {
    if (error) fail(at, "PSLVERR on PATCH_CTRL.ARM");
    patch_stage_ = 2;
  });
}

void Lane::poll_patch() {
  patch_stage_ = 3;
  read(ALB_PATCH_STATUS, [this](uint32_t data, bool, uint64_t at) {
    patch_stage_ = 2;
    if (auth_ && !patch_crc_wrong_ && (data & ALB_PATCH_ST_STATE_MASK) == ALB_PATCH_ST_IDLE) {
      patch_stage_ = 3;
      read(ALB_AUTH_STATUS, [this](uint32_t status, bool, uint64_t when) { check_auth_status(status, when); });
    } else if ((data & ALB_PATCH_ST_STATE_MASK) == ALB_PATCH_ST_IDLE && (data & ALB_PATCH_ST_CHECK_OK)) {
      patch_switches++;
      patch_stage_ = 0;
    } else if (data & ALB_PATCH_ST_CHECK_FAIL) {
      if (!patch_crc_wrong_) fail(at, "patch CRC check failed");
      patch_stage_ = 0;
    } else if ((data & ALB_PATCH_ST_STATE_MASK) == ALB_PATCH_ST_IDLE) {
      patch_stage_ = 0;  // cancelled or reverted before the switch
    }
  });
}

// With the patch state idle after an authenticated load, the tag check is over and AUTH_STATUS
// holds its result
void Lane::check_auth_status(uint32_t data, uint64_t at) {
  patch_stage_ = 0;
  unsigned result = (data >> ALB_AUTH_ST_RESULT_SHIFT) & ALB_AUTH_ST_RESULT_MASK;
  unsigned reason = (data >> ALB_AUTH_ST_REASON_SHIFT) & ALB_AUTH_ST_REASON_MASK;
  unsigned count = (data >> ALB_AUTH_ST_FAILS_SHIFT) & ALB_AUTH_ST_FAILS_MASK;
  if (!(data & ALB_AUTH_ST_REQUIRED) || !(data & ALB_AUTH_ST_KEY_VALID) || (data & ALB_AUTH_ST_RUNNING))
    fail(at, "AUTH_STATUS not required, key not valid or check still running with the patch state idle");
  if (auth_expect_ == ALB_AUTH_RSN_NONE) {
    if (result != ALB_AUTH_RES_PASS) fail(at, "authentic load of version " + std::to_string(auth_version_) + " refused");
    auth_passes++;
    patch_switches++;
    auth_flag_ = true;
    auth_floor_ = std::max(auth_floor_, auth_version_);
  } else {
    if (result != ALB_AUTH_RES_FAIL || reason != static_cast<unsigned>(auth_expect_))
      fail(at, "load with reason " + std::to_string(auth_expect_) + " gave result " + std::to_string(result) +
                   " reason " + std::to_string(reason));
    if (auth_expect_ == ALB_AUTH_RSN_TAG) auth_tag_refusals++;
    else auth_version_refusals++;
    auth_fails_ = std::min(auth_fails_ + 1, 255u);
  }
  if (count != auth_fails_)
    fail(at, "AUTH_STATUS failure count " + std::to_string(count) + ", expected " + std::to_string(auth_fails_));
  if (((data & ALB_AUTH_ST_FLAG) != 0) != auth_flag_) fail(at, "AUTH_STATUS authenticated flag wrong");
}

}  // namespace harness
