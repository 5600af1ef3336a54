#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Valb_quad.h"
#include "counter_load.h"
#include "lane.h"
#include "verilated.h"

using namespace harness;

namespace {

// BENCH

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Valb_quad> top;
  std::vector<std::unique_ptr<Lane>> lanes;
  Outputs out[kInstances];
  Inputs in[kInstances];
  uint64_t cycle = 0;
  uint64_t gtime0 = 0;
  uint64_t seed = 1;
  int failures = 0;
  std::string reason;

  // Syncs
  uint64_t first_sync = 300;
  uint64_t sync_interval = 0;  // cycles, 0 for none after the first
  std::vector<uint64_t> extra_syncs;

  // Issue hints: kHintsNone keeps the released plant and leaves the port idle. kHintsOff and
  // kHintsOn present a hint ahead of every launch and slow the engine while the clock is
  // stretched, with HINT_CFG.HINT_EN clear or set.
  enum HintMode { kHintsNone, kHintsOff, kHintsOn };
  HintMode hint_mode = kHintsNone;
  uint32_t hint_cfg = 0, hint_duty = 0;

  // Vmin trim on a released test: TRIM_EN set with a short clean count and hold-off, so that
  // trims rise within the test, and the rises and moves reported at the end
  bool trim_mode = false;

  // Authenticated patch loads on every instance, with the strap high and a key of its own
  bool auth_mode = false;

  // Held loads with a 1 us gap every 10 us, work pending low and no events. Instances 0 and 2
  // place the gap on one estimator window, 1 and 3 across two. The gap starts 400 or 600 cycles
  // after a cap tick, so that no grid step falls in it: a gap over every decision boundary would
  // show work pending low to every one of them, and the policy would gate the cluster for good.
  bool gap_mode = false;
  static constexpr int kGapEvery = 4000, kGapCycles = 400;

  // Test hooks: before the lanes drive, and after (to override plant answers)
  std::function<void(uint64_t)> before;
  std::function<void(int, uint64_t, const Outputs &, Inputs &)> after;

  Bench(int argc, char **argv, uint64_t seed_value) : seed(seed_value) {
    context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->randReset(2);
    context->randSeed(static_cast<int>(seed_value & 0x7FFFFFFF));
    top = std::make_unique<Valb_quad>(context.get(), "quad");
    for (int n = 0; n < kInstances; n++) lanes.push_back(std::make_unique<Lane>(n, seed_value));
    std::memset(out, 0, sizeof(out));
    top->i_clk = 0;
    top->eval();
    read_outputs();
  }

  ~Bench() {
#if VM_COVERAGE
    context->coveragep()->write();
#endif
  }

  bool gsync_at(uint64_t c) const {
    if (c == first_sync) return true;
    if (sync_interval && c > first_sync && (c - first_sync) % sync_interval == 0) return true;
    return std::find(extra_syncs.begin(), extra_syncs.end(), c) != extra_syncs.end();
  }

  void read_outputs() {
    for (int n = 0; n < kInstances; n++) {
      Outputs &o = out[n];
      o.prdata = top->o_prdata[n];
      o.pready = top->o_pready[n];
      o.pslverr = top->o_pslverr[n];
      o.irq = top->o_irq[n];
      o.therm_req = top->o_therm_req[n];
      o.reg_req = top->o_reg_req[n];
      o.reg_vid = top->o_reg_vid[n];
      o.reg_tag = top->o_reg_tag[n];
      o.fll_req = top->o_fll_req[n];
      o.fll_ratio = top->o_fll_ratio[n];
      o.fll_tag = top->o_fll_tag[n];
      o.clk_gate = top->o_clk_gate[n];
      o.retain = top->o_retain[n];
      o.stretch = top->o_droop_stretch[n];
      o.throttle = top->o_droop_throttle[n];
      o.issue_throttle = top->o_issue_throttle[n];
      o.pre_stretch = top->o_pre_stretch[n];
      o.budget_ready = top->o_budget_ready[n];
      o.tel_valid = top->o_tel_valid[n];
      for (int w = 0; w < kTelWords; w++) o.tel_words[w] = top->o_tel_data[n][w];
      o.cmd_valid = top->o_cmd_valid[n];
      o.cmd_pstate = top->o_cmd_pstate[n];
      o.cmd_reason = top->o_cmd_reason[n];
      o.cmd_emerg = top->o_cmd_emerg[n];
      o.settled = top->o_settled_pstate[n];
      o.link_w = top->o_link_w[n];
      o.link_e = top->o_link_e[n];
      o.link_w_rx = top->o_link_w_rx[n];
      o.link_e_rx = top->o_link_e_rx[n];
    }
  }

  void write_inputs(uint64_t gtime, bool gsync) {
    top->i_gtime = gtime;
    top->i_gsync = gsync;
    for (int n = 0; n < kInstances; n++) {
      const Inputs &i = in[n];
      top->i_rst_n[n] = i.rst_n;
      top->i_psel[n] = i.psel;
      top->i_penable[n] = i.penable;
      top->i_pwrite[n] = i.pwrite;
      top->i_paddr[n] = i.paddr;
      top->i_pwdata[n] = i.pwdata;
      top->i_pstrb[n] = i.pstrb;
      top->i_pprot[n] = 0;
      for (int s = 0; s < kMonitors; s++) top->i_margin_code[n][s] = i.margin_code[s];
      for (int w = 0; w < 4; w++) {
        uint32_t word = 0;
        for (int k = 0; k < 8; k++) word |= static_cast<uint32_t>(i.event_inc[8 * w + k] & 15) << (4 * k);
        top->i_event_inc[n][w] = word;
      }
      top->i_therm_ack[n] = i.therm_ack;
      top->i_therm_temp[n] = i.therm_temp;
      top->i_reg_ack[n] = i.reg_ack;
      top->i_reg_ack_tag[n] = i.reg_ack_tag;
      top->i_reg_ilim[n] = i.reg_ilim;
      top->i_fll_lock[n] = i.fll_lock;
      top->i_fll_lock_tag[n] = i.fll_lock_tag;
      top->i_pwr_brake[n] = i.brake;
      top->i_work_pend[n] = i.work_pend;
      top->i_issue_hint[n] = (i.hint_valid ? ALB_HINT_VALID : 0u) |
                             ((static_cast<uint32_t>(i.hint_lead) & ALB_HINT_LEAD_MASK) << ALB_HINT_LEAD_SHIFT) |
                             (static_cast<uint32_t>(i.hint_step) & ALB_HINT_STEP_MASK);
      top->i_budget_valid[n] = i.budget_valid;
      top->i_budget[n] = i.budget;
      top->i_tel_ready[n] = i.tel_ready;
      top->i_auth_required[n] = i.auth_required;
      top->i_auth_key_valid[n] = i.auth_key_valid;
      top->i_auth_floor[n] = i.auth_floor;
      for (int w = 0; w < 8; w++) {
        const uint8_t *bytes = &i.auth_key[4 * (7 - w)];
        top->i_auth_key[n][w] = static_cast<uint32_t>(bytes[0]) << 24 | static_cast<uint32_t>(bytes[1]) << 16 |
                                static_cast<uint32_t>(bytes[2]) << 8 | bytes[3];
      }
    }
  }

  // Applied in the first cycle, after the test's own set-up, so that its activity settings stay
  void start_hints() {
    for (auto &lane : lanes) {
      lane->activity.set_hints(true, true, 8000);
      configure_hints(*lane);
    }
  }

  // Also after a reset of the instance, which clears HINT_CFG
  void configure_hints(Lane &lane) {
    if (hint_mode != kHintsOn) return;
    lane.write_cfg(ALB_HINT_CFG, hint_cfg);
    lane.write_cfg(ALB_HINT_DUTY, hint_duty);
    lane.commit();
  }

  // Droop thresholds lowered so that the per-sensor targets, 7 counts below the nominal margins,
  // lie above GTH1 + HYST
  void configure_trims(Lane &lane, uint32_t cfg, uint32_t cfg2) {
    for (int s = 0; s < kMonitors; s++) {
      lane.write_cfg(ALB_DROOP_TH(s), 15u | 12u << 8 | 9u << 16);
      lane.write_cfg(ALB_DROOP_GTH(s), 16u | 13u << 8 | 10u << 16);
    }
    if (cfg & ALB_TRIM_EN) {
      const std::array<int, kMonitors> &nominal = lane.margins.settings().nominal;
      uint32_t target = 0;
      for (int s = 0; s < kMonitors; s++)
        target |= static_cast<uint32_t>(nominal[s] - 7) << ALB_TRIM_TARGET_SHIFT(s);
      lane.write_cfg(ALB_TRIM_TARGET, target);
      lane.write_cfg(ALB_TRIM_CFG2, cfg2);
      lane.write_cfg(ALB_TRIM_CFG, cfg);
    }
    lane.commit();
  }

  // TRIM_CLEAN 1, TRIM_BLANK 1 and TRIM_HOLDOFF 2, the other fields at their reset values
  void start_trims() {
    uint32_t cfg = (ALB_TRIM_CFG_RESET & ~(0xFFu << ALB_TRIM_CLEAN_SHIFT)) | (1u << ALB_TRIM_CLEAN_SHIFT) |
                   ALB_TRIM_EN;
    uint32_t cfg2 = (ALB_TRIM_CFG2_RESET & ~(0xFFu << ALB_TRIM_HOLDOFF_SHIFT) & ~(0xFu << ALB_TRIM_BLANK_SHIFT)) |
                    (2u << ALB_TRIM_HOLDOFF_SHIFT) | (1u << ALB_TRIM_BLANK_SHIFT);
    for (auto &lane : lanes) configure_trims(*lane, cfg, cfg2);
  }

  // Trim counters and trims in force of every instance, and the rises of all four
  uint64_t read_trims() {
    struct Read {
      uint32_t counter[ALB_N_TRIM_CNT] = {};  // bits 31:0
      uint32_t force[2] = {};
    };
    // Shared with the callbacks, which can complete after this function if the reads stall
    auto reads = std::make_shared<std::vector<Read>>(kInstances);
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = *lanes[n];
      auto done = [&lane, reads](uint32_t *field) {
        return [&lane, reads, field](uint32_t data, bool error, uint64_t at) {
          if (error) lane.fail(at, "PSLVERR on a trim register read");
          *field = data;
        };
      };
      Read &r = (*reads)[n];
      for (unsigned c = 0; c < ALB_N_TRIM_CNT; c++) lane.read(ALB_TRIM_CNT_LO(c), done(&r.counter[c]));
      lane.read(ALB_TRIM_FORCE_LO, done(&r.force[0]));
      lane.read(ALB_TRIM_FORCE_HI, done(&r.force[1]));
    }
    auto idle = [this] {
      for (auto &lane : lanes)
        if (!lane->apb_idle()) return false;
      return true;
    };
    // A whole patch load can be queued ahead of the reads, with idle cycles between its writes
    require(run_until(idle, 20000), "trim register reads did not finish");
    uint64_t rises = 0;
    for (int n = 0; n < kInstances; n++) {
      const Read &r = (*reads)[n];
      std::string force;
      for (unsigned k = 2; k < kPstates; k++) force += " " + std::to_string(ALB_TRIM_OF(r.force[k / 8], k));
      const TrimStats &t = lanes[n]->trim;
      std::printf("trim: inst %d rises %u falls %u backoffs %u clears %u, %llu trim moves, %llu cycles "
                  "settled with a trim in force, %llu estimator windows corrected, in force P2..P15%s\n",
                  n, r.counter[ALB_TCNT_RISES], r.counter[ALB_TCNT_FALLS], r.counter[ALB_TCNT_BACKOFFS],
                  r.counter[ALB_TCNT_CLEARS], static_cast<unsigned long long>(t.moves),
                  static_cast<unsigned long long>(t.cycles_in_force),
                  static_cast<unsigned long long>(t.windows_corrected), force.c_str());
      rises += r.counter[ALB_TCNT_RISES];
    }
    return rises;
  }

  void report_trims() {
    // Background traffic stops first, so that the reads are not queued behind it
    for (auto &lane : lanes) {
      lane->enable_background_apb(false);
      lane->enable_patch_loads(false);
      lane->enable_est_reads(false);
    }
    uint64_t rises = read_trims(), moves = 0;
    for (auto &lane : lanes) moves += lane->trim.moves;
    metric("trim_rises", static_cast<double>(rises), "count", ">=1");
    metric("trim_moves", static_cast<double>(moves), "count", "info");
    require(rises >= 1, "no trim rose, so no trim was in force");
  }

  // Applied in the first cycle, after the test's own set-up, as the hints are
  void start_gaps() {
    const int whole = static_cast<int>((2 * kGapEvery - (first_sync + kWindowCycles) % kGapEvery) % kGapEvery);
    for (int n = 0; n < kInstances; n++)
      lanes[n]->activity.set_gaps(kGapEvery, kGapCycles, n % 2 ? whole + kGapEvery - kGapCycles / 2 : whole);
  }

  void step() {
    if (cycle == 0 && hint_mode != kHintsNone) start_hints();
    if (cycle == 0 && gap_mode) start_gaps();
    if (cycle == 0 && trim_mode) start_trims();
    uint64_t gtime = gtime0 + cycle;
    bool gsync = gsync_at(cycle);
    if (before) before(cycle);
    for (int n = 0; n < kInstances; n++) {
      lanes[n]->drive(cycle, gtime, gsync, out[n], in[n]);
      if (after) after(n, cycle, out[n], in[n]);
    }
    write_inputs(gtime, gsync);
    top->eval();
    read_outputs();
    for (int n = 0; n < kInstances; n++) lanes[n]->check(cycle, gtime, gsync, out[n], in[n]);
    check_alignment();
    check_conservation();
    top->i_clk = 1;
    top->eval();
    top->i_clk = 0;
    top->eval();
    read_outputs();
    cycle++;
  }

  // Instances with the same timebase history must load commands in the same cycles
  void check_alignment() {
    for (int a = 0; a < kInstances; a++)
      for (int b = a + 1; b < kInstances; b++) {
        Lane &x = *lanes[a], &y = *lanes[b];
        if (!x.aligned() || !y.aligned() || x.in_reset() || y.in_reset()) continue;
        if (x.restart() != y.restart() || x.period_active() != y.period_active()) continue;
        bool load_x = out[a].cmd_valid && !out[a].cmd_emerg;
        bool load_y = out[b].cmd_valid && !out[b].cmd_emerg;
        if (load_x != load_y) {
          x.fail(cycle, "decision boundary differs from instance " + std::to_string(b));
          alignment_errors++;
        }
      }
  }
  uint64_t alignment_errors = 0;

  // Sum of effective budgets against the sum handed out, at every decision boundary of any
  // instance once its records are in, since the allocation can change at any of them. Each
  // instance counts with the budgets of its latest boundary at or before that cycle. An instance
  // whose A has not come from a transfer since reset, or that was reset since, counts its
  // handed-out budget on both sides, so it drops out. The two bounded excesses are allowed
  // exactly: the G_out of the leases that a lender reset took away, and G_out - A of a lender
  // whose allocation fell below its G_out.
  static constexpr uint64_t kRecordDelay = kCmdSlot + 4;
  uint64_t boundaries_checked = 0, boundaries_skipped = 0, boundaries_lost_grant = 0;
  uint64_t boundaries_low_alloc = 0;
  int64_t excess_max = 0;
  uint64_t excess_max_cycle = 0;
  uint64_t conservation_errors = 0;
  bool borrowing = false;

  void check_conservation() {
    if (cycle < kRecordDelay) return;
    uint64_t at = cycle - kRecordDelay;
    bool boundary = false;
    for (auto &lane : lanes)
      for (const BudgetRecord &r : lane->budget_records)
        if (r.cycle == at && r.kind != BudgetRecord::kReset) boundary = true;
    if (!boundary) return;

    bool unknown = false, counted = false;
    int64_t effective = 0, handed = 0, lost = 0, low = 0;
    for (auto &lane : lanes) {
      lost += lane->leases().lost_at(at);
      const BudgetRecord *record = lane->budget_record_at(at);
      if (!record || record->kind == BudgetRecord::kReset) continue;
      if (record->kind == BudgetRecord::kUnknown) {
        unknown = true;
        continue;
      }
      if (!record->transferred) continue;
      counted = true;
      effective += record->effective;
      handed += record->alloc;
      if (record->lent > record->alloc) low += record->lent - record->alloc;
    }
    if (!counted) return;
    if (unknown) {
      boundaries_skipped++;
      return;
    }
    boundaries_checked++;
    int64_t excess = effective - handed;
    if (excess > 0 && lost > 0) boundaries_lost_grant++;
    if (excess > 0 && low > 0) boundaries_low_alloc++;
    if (excess > excess_max) {
      excess_max = excess;
      excess_max_cycle = at;
    }
    if (excess <= lost + low) return;
    conservation_errors++;
    char text[256];
    std::snprintf(text, sizeof(text),
                  "conservation at boundary %llu: sum of E %lld above the %lld handed out by %lld, "
                  "bounded cases allow %lld (lost grants %lld, allocation below G_out %lld)",
                  static_cast<unsigned long long>(at), static_cast<long long>(effective),
                  static_cast<long long>(handed), static_cast<long long>(excess),
                  static_cast<long long>(lost + low), static_cast<long long>(lost),
                  static_cast<long long>(low));
    lanes[0]->fail(cycle, text);
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) step();
  }

  template <typename Pred>
  bool run_until(Pred done, uint64_t limit) {
    for (uint64_t i = 0; i < limit; i++) {
      if (done()) return true;
      step();
    }
    return done();
  }

  void require(bool ok, const std::string &why) {
    if (ok) return;
    failures++;
    if (reason.empty()) reason = why;
    std::printf("CHECK FAILED: %s\n", why.c_str());
  }

  void metric(const char *name, double value, const char *unit, const std::string &target) {
    std::printf("METRIC %s %.6g %s target %s\n", name, value, unit, target.c_str());
  }

  // Stops the stimulus, lets every sequencer go idle and reads every log until it is empty, so
  // that every record logged in the test is compared
  void drain() {
    before = nullptr;
    after = nullptr;
    stop_background_apb();
    for (auto &lane : lanes) {
      lane->set_brake(false);
      lane->set_ilim(false);
    }
    auto settled = [this] {
      for (auto &lane : lanes)
        if (lane->in_reset() || !lane->apb_idle() || lane->model_sequencer_busy()) return false;
      return true;
    };
    run_until(settled, 3000);
    run(20);
    for (auto &lane : lanes) lane->drain_log();
    auto drained = [this] {
      for (auto &lane : lanes)
        if (!lane->drain_done() || !lane->apb_idle()) return false;
      return true;
    };
    require(run_until(drained, 8 * Lane::kDrainReads), "event log drain did not finish");
  }

  void stop_background_apb() {
    for (auto &lane : lanes) {
      lane->enable_background_apb(false);
      lane->enable_patch_loads(false);
      lane->enable_est_reads(false);
    }
  }

  // Counter reads, checked against the harness's own counts, and the launch figures. The
  // background accesses stop first, because with them running the four ports need not be idle
  // together within the wait.
  void report_hints() {
    stop_background_apb();
    for (auto &lane : lanes) lane->read_hint_counters();
    auto idle = [this] {
      for (auto &lane : lanes)
        if (!lane->apb_idle()) return false;
      return true;
    };
    require(run_until(idle, 20000), "hint counter reads did not finish");
    uint64_t counter[ALB_N_HINT_CNT] = {};
    uint64_t launches = 0, hinted = 0, slowed = 0, crossings_in_pre = 0, read = 0, checked = 0;
    uint64_t pre = 0, bare = 0, launch_pre = 0, launch_bare = 0;
    for (auto &lane : lanes) {
      for (unsigned n = 0; n < ALB_N_HINT_CNT; n++) counter[n] += lane->hints.counter[n];
      launches += lane->activity.launches();
      hinted += lane->activity.hinted_launches();
      slowed += lane->activity.stretched_cycles();
      crossings_in_pre += lane->droop.crossings_in_pre;
      read += lane->hints.counters_read;
      checked += lane->hints.counters_checked;
      const uint64_t(&run)[2][2] = lane->hints.run_entries;
      pre += run[0][1] + run[1][1];
      bare += run[0][0] + run[1][0];
      launch_pre += run[1][1];
      launch_bare += run[1][0];
    }
    auto count = [](uint64_t value) { return static_cast<unsigned long long>(value); };
    std::printf("hints: %s, %llu launches (%llu issued behind a hint), %llu reference cycles with the "
                "engine slowed by a stretch\n",
                hint_mode == kHintsOn ? "HINT_EN set" : "HINT_EN clear", count(launches), count(hinted),
                count(slowed));
    std::printf("hints: counters valid %llu taken %llu absorbed %llu late %llu gated %llu p-state %llu "
                "step %llu clipped %llu, PRE_CYCLES %llu, DROOP_PRE %llu, DROOP_BARE %llu\n",
                count(counter[0]), count(counter[1]), count(counter[2]), count(counter[3]),
                count(counter[4]), count(counter[5]), count(counter[6]), count(counter[7]),
                count(counter[8]), count(counter[9]), count(counter[10]));
    std::printf("hints: harness count of droop entries over the run %llu with o_pre_stretch high, "
                "%llu low; at launches %llu high, %llu low; %llu counter reads, %llu checked against "
                "the ports\n",
                count(pre), count(bare), count(launch_pre), count(launch_bare), count(read),
                count(checked));
    std::printf("hints: %llu droop crossings with o_pre_stretch high in the crossing cycle\n",
                count(crossings_in_pre));
    metric("hint_launches", static_cast<double>(launches), "count", "info");
    metric("hint_taken", static_cast<double>(counter[ALB_HCNT_TAKEN]), "count", "info");
    metric("hint_droop_entries_at_launch_pre", static_cast<double>(launch_pre), "count", "measured");
    metric("hint_droop_entries_at_launch_bare", static_cast<double>(launch_bare), "count", "measured");
    metric("hint_droop_pre", static_cast<double>(counter[ALB_HCNT_DROOP_PRE]), "count", "measured");
    metric("hint_droop_bare", static_cast<double>(counter[ALB_HCNT_DROOP_BARE]), "count", "measured");
    require(checked == 3ull * lanes.size(), "hint counters not all checked against the ports");
    require(hinted > 0, "no launch was issued behind a hint");
    if (hint_mode == kHintsOn) require(counter[ALB_HCNT_TAKEN] > 0, "no hint was taken");
    if (hint_mode == kHintsOff) require(counter[ALB_HCNT_VALID] == 0 && counter[ALB_HCNT_PRE_CYCLES] == 0,
                                        "hint counted or stretch raised with HINT_EN clear");
  }
  uint64_t hint_crossings_in_pre() const {
    uint64_t n = 0;
    for (auto &lane : lanes) n += lane->droop.crossings_in_pre;
    return n;
  }

  int finish() {
    if (hint_mode != kHintsNone) report_hints();
    if (trim_mode) report_trims();
    drain();
    ModelTally total;
    for (auto &lane : lanes) {
      const ModelTally &t = lane->model_tally();
      total.cycles += t.cycles;
      total.commands += t.commands;
      total.scheduled += t.scheduled;
      total.lowered += t.lowered;
      total.mismatches += t.mismatches;
      total.other_mismatches += t.other_mismatches;
      total.telemetry += t.telemetry;
      total.apb += t.apb;
      total.apb_mismatches += t.apb_mismatches;
      for (int r = 0; r < 16; r++) total.by_reason[r] += t.by_reason[r];
      total.reg_requests += t.reg_requests;
      total.fll_requests += t.fll_requests;
      total.gate_changes += t.gate_changes;
      total.settled_changes += t.settled_changes;
      total.sequencer_steps += t.sequencer_steps;
      total.sequencer_mismatches += t.sequencer_mismatches;
      total.events += t.events;
      total.sequencer_events += t.sequencer_events;
      total.event_mismatches += t.event_mismatches;
      total.overflow_records += t.overflow_records;
      total.events_dropped += t.events_dropped;
      total.apb_ready_checked += t.apb_ready_checked;
      total.apb_back_to_back += t.apb_back_to_back;
      total.visit_reads_waited += t.visit_reads_waited;
      total.pops_meeting_write += t.pops_meeting_write;
    }
    auto count = [](uint64_t value) { return static_cast<unsigned long long>(value); };
    std::printf("model: %llu commands compared (%llu scheduled at B+16, %llu lowered by a limit), "
                "%llu mismatches\n",
                count(total.commands), count(total.scheduled), count(total.lowered),
                count(total.mismatches));
    std::printf("model: %llu instance cycles of outputs, %llu telemetry records and %llu APB "
                "accesses compared, %llu and %llu mismatches\n",
                count(total.cycles), count(total.telemetry), count(total.apb),
                count(total.other_mismatches), count(total.apb_mismatches));
    std::printf("model: %llu APB access phases with PREADY compared, %llu transfers back to back, "
                "%llu VISIT_DATA reads waited, %llu EVT_LO pops meeting a record write\n",
                count(total.apb_ready_checked), count(total.apb_back_to_back),
                count(total.visit_reads_waited), count(total.pops_meeting_write));
    std::string reasons;
    for (int r = 0; r < 16; r++)
      if (total.by_reason[r])
        reasons += " " + reason_name(r) + " " + std::to_string(total.by_reason[r]);
    std::printf("model: commands by reason:%s\n", reasons.c_str());
    std::printf("model: sequencer %llu regulator and %llu FLL requests, %llu gate and retention "
                "changes, %llu settled P-state changes compared (%llu steps matched), %llu "
                "mismatches\n",
                count(total.reg_requests), count(total.fll_requests), count(total.gate_changes),
                count(total.settled_changes), count(total.sequencer_steps),
                count(total.sequencer_mismatches));
    std::printf("model: %llu event records compared (%llu from the sequencer, %llu OVERFLOW records "
                "counting %llu dropped events), %llu mismatches\n",
                count(total.events), count(total.sequencer_events), count(total.overflow_records),
                count(total.events_dropped), count(total.event_mismatches));
    uint64_t requests = 0, grants = 0, accepted = 0, dropped = 0, leases = 0, link_cycles = 0;
    for (auto &lane : lanes) {
      link_cycles += lane->model_tally().link_cycles;
      const LeaseTracker &t = lane->leases();
      requests += t.requests_sent;
      grants += t.grants_sent;
      accepted += t.grants_accepted;
      dropped += t.dropped;
      leases += t.leases;
    }
    std::printf("links: %llu REQ and %llu GRANT sent, %llu GRANT accepted, %llu messages dropped, "
                "%llu leases with a loan started; %llu link output cycles compared with the model\n",
                count(requests), count(grants), count(accepted), count(dropped), count(leases),
                count(link_cycles));
    std::printf("conservation: %llu decision boundaries checked, %llu skipped for a boundary with no "
                "budgets shown, largest excess %lld mW at cycle %llu (accounted: %llu boundaries with a "
                "lost grant, %llu with an allocation below G_out), %llu violations\n",
                count(boundaries_checked), count(boundaries_skipped), static_cast<long long>(excess_max),
                count(excess_max_cycle), count(boundaries_lost_grant), count(boundaries_low_alloc),
                count(conservation_errors));
    LawTally law;
    for (auto &lane : lanes) {
      const LawTally &t = lane->law;
      law.box_ticks += t.box_ticks;
      law.box_misses += t.box_misses;
      law.box_mismatches += t.box_mismatches;
      law.box_worst_used = std::max(law.box_worst_used, t.box_worst_used);
      law.box_worst_rel = std::max(law.box_worst_rel, t.box_worst_rel);
      law.box_reads += t.box_reads;
    }
    std::printf("cap boxcar: %llu cap ticks with P100B against the harness boxcar (%llu differ) and its real "
                "average (%llu outside the bound, at most %.0f%% of it used, largest error %.4f%%); %llu "
                "POWER_BOX reads\n",
                count(law.box_ticks), count(law.box_mismatches), count(law.box_misses),
                100.0 * law.box_worst_used, 100.0 * law.box_worst_rel, count(law.box_reads));
    metric("cap_box_bound_misses", static_cast<double>(law.box_misses), "count", "0");
    require(law.box_misses == 0, "P100B outside the double-precision bound of the boxcar");
    metric("conservation_boundaries_checked", static_cast<double>(boundaries_checked), "count", ">0");
    metric("conservation_excess_max", static_cast<double>(excess_max), "mW", "accounted");
    if (borrowing) require(boundaries_checked > 0, "no decision boundary checked for conservation");
    metric("model_sequencer_requests_compared",
           static_cast<double>(total.reg_requests + total.fll_requests), "count", ">0");
    metric("model_sequencer_mismatches", static_cast<double>(total.sequencer_mismatches), "count", "0");
    metric("model_events_compared", static_cast<double>(total.events), "count", ">0");
    metric("model_commands_compared", static_cast<double>(total.commands), "count", ">0");
    metric("model_command_mismatches", static_cast<double>(total.mismatches), "count", "0");
    require(total.scheduled > 0, "no command compared with the model");
    require(total.reg_requests + total.fll_requests > 0, "no sequencer request compared with the model");
    require(total.events > 0, "no event record compared with the model");
    for (auto &lane : lanes)
      if (lane->errors() && reason.empty()) reason = lane->first_error();
    int errors = 0;
    for (auto &lane : lanes) errors += lane->errors();
    std::printf("harness: %llu cycles, %d check errors, %d target misses\n",
                static_cast<unsigned long long>(cycle), errors, failures);
    top->final();
    if (errors == 0 && failures == 0) {
      std::printf("TEST PASSED\n");
      return 0;
    }
    std::printf("TEST FAILED: %s\n", reason.c_str());
    return 1;
  }

  int errors() const {
    int e = 0;
    for (auto &lane : lanes) e += lane->errors();
    return e;
  }
  Lane &lane(int n) { return *lanes[n]; }
};

std::string plusarg(int argc, char **argv, const char *name, const std::string &fallback) {
  std::string key = std::string("+") + name + "=";
  for (int i = 1; i < argc; i++)
    if (std::strncmp(argv[i], key.c_str(), key.size()) == 0) return argv[i] + key.size();
  return fallback;
}

// Full activity and a generous budget, so the policy keeps raising
void busy_cluster(Lane &lane, double level) {
  // Edges of 1000 per bin, as at reset, read a fully loaded cluster at P2 as a high bin. The
  // event rate follows the cluster clock, so wider edges would keep the policy from raising.
  for (int j = 0; j < 7; j++) lane.write_cfg(ALB_UTIL_EDGE(j), 1000u * (j + 1));
  lane.write_cfg(ALB_UTIL_HYST, 100);
  lane.commit();
  Activity::Settings settings;
  settings.phases = false;
  lane.activity.configure(settings);
  lane.activity.set_level(level, 120);
}

void common_setup(Bench &bench) {
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    // An access whose setup phase is the first cycle after reset
    lane.read(ALB_ID, [&lane](uint32_t data, bool error, uint64_t at) {
      if (error || data != ALB_ID_VALUE) lane.fail(at, "ID read after reset wrong");
    });
  }
}

uint64_t us(double micro) { return static_cast<uint64_t>(micro * 400.0); }

// TESTS

int test_droop_latency(Bench &bench) {
  bench.sync_interval = 64 * kGridCycles * 4;
  common_setup(bench);
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    lane.write_cfg(ALB_DROOP_REL, (static_cast<uint32_t>(6 + 4 * n) << 16) | 2u);
    lane.commit();
    lane.enable_background_apb(true);
    lane.set_tel_ready_rate(0.7);
    MarginMonitors::Settings margins;
    margins.step_gain = 18.0;
    lane.margins.configure(margins);
    Activity::Settings activity;
    activity.idle_min = 400;
    activity.idle_max = 6000;
    activity.compute_min_cycles = 2000;
    activity.compute_max_cycles = 20000;
    lane.activity.configure(activity);
    lane.regulator.configure({4, 3, 12, false, 0.1});
  }

  // Directed droops on random monitors, brake and current-limit pulses. With trim on the directed
  // droops pause in the second half of every 100 us, because each of them backs the trim off and
  // restarts its clean count, and no trim could rise otherwise.
  bench.before = [&bench](uint64_t cycle) {
    bool quiet = bench.trim_mode && cycle % us(100) >= us(50);
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = bench.lane(n);
      std::mt19937_64 &rng = lane.rng();
      if (rng() % 97 == 0 && !quiet) {
        int monitor = static_cast<int>(rng() % 4);
        int margin = static_cast<int>(rng() % 26);
        int length = 1 + static_cast<int>(rng() % 12);
        lane.margins.force(monitor, margin, length);
      }
      if (cycle % 20000 == static_cast<uint64_t>(5000 * n)) lane.set_brake(true);
      if (cycle % 20000 == static_cast<uint64_t>(5000 * n + 300)) lane.set_brake(false);
      if (cycle % 30000 == static_cast<uint64_t>(7000 * n + 100)) lane.set_ilim(true);
      if (cycle % 30000 == static_cast<uint64_t>(7000 * n + 140)) lane.set_ilim(false);
      if (cycle % 6000 == static_cast<uint64_t>(1500 * n))
        lane.send_budget(12000 + static_cast<uint32_t>(rng() % 25000));
    }
  };
  bench.run(us(1500));

  DroopStats total;
  for (int n = 0; n < kInstances; n++) {
    const DroopStats &d = bench.lane(n).droop;
    total.crossings += d.crossings;
    total.stretch_measured += d.stretch_measured;
    total.throttle_measured += d.throttle_measured;
    total.stretch_min = std::min(total.stretch_min, d.stretch_min);
    total.stretch_max = std::max(total.stretch_max, d.stretch_max);
    total.throttle_min = std::min(total.throttle_min, d.throttle_min);
    total.throttle_max = std::max(total.throttle_max, d.throttle_max);
  }
  bench.metric("droop_crossings", static_cast<double>(total.crossings), "count", ">=1000");
  bench.metric("droop_stretch_latency_min", total.stretch_min, "cycles", "2");
  bench.metric("droop_stretch_latency_max", total.stretch_max, "cycles", "2");
  bench.metric("droop_throttle_latency_min", total.throttle_min, "cycles", "3");
  bench.metric("droop_throttle_latency_max", total.throttle_max, "cycles", "3");
  bench.require(total.crossings >= 1000, "too few droop crossings");
  bench.require(total.stretch_min == 2 && total.stretch_max == 2, "stretch latency not 2");
  bench.require(total.throttle_measured == 0 || (total.throttle_min == 3 && total.throttle_max == 3),
                "throttle latency not 3");
  bench.require(total.throttle_measured > 100, "too few level-2 crossings");
  if (bench.hint_mode == Bench::kHintsOn) {
    uint64_t inside = bench.hint_crossings_in_pre();
    bench.metric("droop_crossings_in_pre_stretch", static_cast<double>(inside), "count", ">=20");
    bench.require(inside >= 20, "too few crossings inside a pre-stretch");
  }
  return bench.finish();
}

int test_b16_shortest(Bench &bench) {
  const uint64_t periods = 2000;
  bench.sync_interval = 400 * kGridCycles;
  common_setup(bench);
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    lane.write_cfg(ALB_PERIOD, 1);
    lane.write_cfg(ALB_VISIT_CFG, ALB_VISIT_EN);
    lane.enable_background_apb(true);
    lane.enable_visit_reads(true);
    lane.mix_idle(50);
    lane.enable_patch_loads(true);
    lane.set_tel_ready_rate(n == 3 ? 0.3 : 1.0);
    if (bench.auth_mode) {
      std::array<uint8_t, 32> key;
      for (uint8_t &byte : key) byte = static_cast<uint8_t>(lane.rng()());
      lane.enable_auth(key, static_cast<uint32_t>(lane.rng()() % 5), 0.125, 0.125);
    }
  }
  bench.run(bench.first_sync + kGridCycles * periods + 40);

  uint64_t loads = 0, missed = 0, unexpected = 0, switches = 0, budgets = 0, ops = 0;
  int latency_min = 1 << 30, latency_max = -1;
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    loads += lane.loads_checked;
    missed += lane.loads_missed;
    unexpected += lane.loads_unexpected;
    switches += lane.patch_switches;
    budgets += lane.budgets_sent;
    ops += lane.apb_ops;
    latency_min = std::min(latency_min, lane.load_latency_min);
    latency_max = std::max(latency_max, lane.load_latency_max);
    bench.require(lane.period_active() == 1, "PERIOD 1 not active");
  }
  bench.metric("b16_commands", static_cast<double>(loads), "count", ">=8000");
  bench.metric("b16_latency_min", latency_min, "cycles", "16");
  bench.metric("b16_latency_max", latency_max, "cycles", "16");
  bench.metric("b16_missed", static_cast<double>(missed + unexpected), "count", "0");
  bench.metric("b16_patch_switches", static_cast<double>(switches), "count", ">=4");
  bench.metric("b16_budget_updates", static_cast<double>(budgets), "count", ">=100");
  bench.metric("b16_apb_ops", static_cast<double>(ops), "count", "info");
  bench.require(loads >= periods * kInstances, "fewer than 2,000 periods per instance checked");
  bench.require(latency_min == 16 && latency_max == 16, "command latency not exactly 16");
  bench.require(missed + unexpected == 0, "missed or unexpected commands");
  bench.require(switches >= 4, "too few patch switches under traffic");
  bench.require(budgets >= 100, "too few budget updates");
  if (bench.auth_mode) {
    uint64_t passes = 0, tag_refusals = 0, version_refusals = 0;
    for (int n = 0; n < kInstances; n++) {
      passes += bench.lane(n).auth_passes;
      tag_refusals += bench.lane(n).auth_tag_refusals;
      version_refusals += bench.lane(n).auth_version_refusals;
    }
    bench.metric("b16_auth_passes", static_cast<double>(passes), "count", ">=4");
    bench.metric("b16_auth_tag_refusals", static_cast<double>(tag_refusals), "count", ">=1");
    bench.metric("b16_auth_version_refusals", static_cast<double>(version_refusals), "count", ">=1");
    bench.require(passes >= 4, "too few authenticated switches");
    bench.require(tag_refusals >= 1 && version_refusals >= 1, "no load refused for its tag or its version");
  }
  return bench.finish();
}

// Budget tracking of the closed loop after load and budget steps
int test_cap_step(Bench &bench, int period, int argc, char **argv) {
  int kp = std::atoi(plusarg(argc, argv, "kp", "8192").c_str());
  int ki = std::atoi(plusarg(argc, argv, "ki", "26214").c_str());
  int eshift = std::atoi(plusarg(argc, argv, "eshift", "8").c_str());
  const double settle_us = 300, step_us = 600;
  const int steps = 3;
  bench.sync_interval = 64 * kGridCycles * 4;
  common_setup(bench);

  struct Plan {
    double level[steps];
    uint32_t budget[steps];
  };
  const Plan plans[kInstances] = {
      {{0.85, 1.0, 0.85}, {22000, 22000, 22000}},
      {{1.0, 0.85, 1.0}, {24000, 24000, 24000}},
      {{1.0, 1.0, 1.0}, {22000, 26000, 20000}},
      {{0.9, 0.9, 0.9}, {26000, 19000, 23000}},
  };
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    lane.write_cfg(ALB_PERIOD, static_cast<uint32_t>(period));
    if (kp != 8192 || ki != 26214 || eshift != 8) {
      lane.write_cfg(ALB_CAP_GAIN, (static_cast<uint32_t>(ki & 0xFFFF) << 16) |
                                       static_cast<uint32_t>(kp & 0xFFFF));
      lane.write_cfg(ALB_CAP_CFG, (static_cast<uint32_t>(eshift) << 4) | 1u);
      lane.commit();
    }
    busy_cluster(lane, plans[n].level[0]);
    lane.send_budget(plans[n].budget[0]);
    lane.thermal.set_junction(60);
    lane.thermal.set_sink(55);
  }

  uint64_t start = bench.first_sync + us(200);
  double worst_error[kInstances] = {0, 0, 0, 0};
  int worst_span[kInstances] = {0, 0, 0, 0};
  double worst_all = 0;
  int span_all = 0;
  bench.run(start);
  for (int s = 0; s < steps; s++) {
    uint64_t step_at = bench.cycle;
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = bench.lane(n);
      if (s > 0) {
        if (plans[n].level[s] != plans[n].level[s - 1]) lane.activity.set_level(plans[n].level[s], 120);
        if (plans[n].budget[s] != plans[n].budget[s - 1]) lane.send_budget(plans[n].budget[s]);
      }
    }
    bench.run(us(settle_us));

    // From 300 us after the step to the next step, sampled every microsecond
    std::vector<int> span_min(kInstances, 15), span_max(kInstances, 0);
    uint64_t end = step_at + us(step_us);
    uint64_t last_window = end - us(100);
    while (bench.cycle < end) {
      bench.run(kWindowCycles);
      for (int n = 0; n < kInstances; n++) {
        Lane &lane = bench.lane(n);
        double budget = plans[n].budget[s];
        double error = std::fabs(lane.power_avg_100us() - budget) / budget;
        if (s > 0 || bench.cycle > step_at + us(settle_us)) worst_error[n] = std::max(worst_error[n], error);
        if (bench.cycle >= last_window) {
          span_min[n] = std::min(span_min[n], lane.cmd());
          span_max[n] = std::max(span_max[n], lane.cmd());
        }
      }
    }
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = bench.lane(n);
      // Commands of the last 100 us, not only the samples
      for (const auto &change : lane.cmd_trace)
        if (change.first >= last_window && change.first < end) {
          span_min[n] = std::min(span_min[n], change.second);
          span_max[n] = std::max(span_max[n], change.second);
        }
      int span = span_max[n] - span_min[n];
      worst_span[n] = std::max(worst_span[n], span);
      std::printf("step %d inst %d: level %.2f budget %u avg100 %.0f mW error %.2f%% P%d..P%d", s,
                  n, plans[n].level[s], plans[n].budget[s], lane.power_avg_100us(),
                  100.0 * worst_error[n], span_min[n], span_max[n]);
      if (lane.activity.memory()) std::printf(", memory-bound share %.3f", lane.activity.share());
      std::printf("\n");
    }
  }
  for (int n = 0; n < kInstances; n++) {
    worst_all = std::max(worst_all, worst_error[n]);
    span_all = std::max(span_all, worst_span[n]);
  }
  std::string name = "cap_step_p" + std::to_string(period);
  bench.metric((name + "_power_error").c_str(), 100.0 * worst_all, "%", "<=3");
  bench.metric((name + "_pstate_span").c_str(), span_all, "pstates", "<=1");
  std::printf("cap gains KP %d KI %d ESHIFT %d\n", kp, ki, eshift);
  bench.require(worst_all <= 0.03, "100 us average power outside 3% of budget");
  bench.require(span_all <= 1, "sustained oscillation wider than one P-state");
  return bench.finish();
}

int test_est_accuracy(Bench &bench) {
  bench.sync_interval = 64 * kGridCycles * 4;
  bench.extra_syncs = {us(400) + 123, us(900) + 777};  // off-grid syncs never move windows
  common_setup(bench);
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    lane.enable_est_reads(true);
    if (n == 1) {
      for (int j = 0; j < 16; j++)
        lane.write_cfg(ALB_EST_W(j), (static_cast<uint32_t>(300 + 97 * j) << 16) |
                                         static_cast<uint32_t>(2000 - 61 * j));
      lane.write_cfg(ALB_EST_K, 0x2952);
      lane.commit();
    }
    if (n == 2) {
      lane.write_cfg(ALB_EST_EWMA0, 0xFFFF3039);  // M_p10 12345, M_p100 65535
      lane.write_cfg(ALB_EST_EWMA1, 0x9C40FFFF);  // M_p1ms 65535, M_util 40000
      lane.commit();
    }
    lane.thermal.set_junction(70 + 8 * n);
    lane.thermal.set_sink(60 + 8 * n);
  }
  bench.run(us(1400));

  uint64_t compared = 0, mismatch = 0;
  double worst = 0;
  for (int n = 0; n < kInstances; n++) {
    compared += bench.lane(n).est_compared;
    mismatch += bench.lane(n).est_mismatch;
    worst = std::max(worst, bench.lane(n).est_worst_rel);
  }
  bench.metric("est_reads_compared", static_cast<double>(compared), "count", ">=2000");
  bench.metric("est_fixed_mismatches", static_cast<double>(mismatch), "count", "0");
  bench.metric("est_double_error", 100.0 * worst, "%", "<=0.5");
  bench.require(compared >= 2000, "too few estimator reads");
  bench.require(mismatch == 0, "estimator not bit-exact to the fixed-point model");
  bench.require(worst <= 0.005, "estimator more than 0.5% from the double-precision model");
  return bench.finish();
}

int test_corner_droop_vraise(Bench &bench) {
  bench.sync_interval = 64 * kGridCycles * 4;
  common_setup(bench);
  int injected = 0, guard_only = 0;
  std::vector<uint64_t> armed(kInstances, 0);
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    busy_cluster(lane, 0.6);
    lane.send_budget(60000);
    MarginMonitors::Settings quiet;
    quiet.step_gain = 0;
    quiet.noise = 0;
    lane.margins.configure(quiet);
    lane.regulator.configure({4, 4, 12, n >= 2, 0});  // two instances settle by timeout
  }
  // Each VID raise gets one droop a few cycles in; margin 21 crosses only the guard set
  std::vector<int> last_vid(kInstances, 0);
  bench.after = [&](int n, uint64_t cycle, const Outputs &out, Inputs &) {
    Lane &lane = bench.lane(n);
    if (out.reg_req && out.reg_vid > lane.settled_vid() && lane.aligned()) armed[n] = cycle + 6 + lane.rng()() % 10;
    if (armed[n] && cycle == armed[n]) {
      armed[n] = 0;
      bool guard = (injected % 2) == 0;
      lane.margins.force(static_cast<int>(lane.rng()() % 4), guard ? 21 : 13, 3 + static_cast<int>(lane.rng()() % 30));
      injected++;
      if (guard) guard_only++;
    }
    if (cycle % us(150) == static_cast<uint64_t>(n) * 1000 && cycle > us(100)) {
      // Drop the load so the policy lowers, then raise it again
      lane.activity.set_level(lane.activity.intensity() > 0.3 ? 0.05 : 0.9, 100);
    }
  };
  bench.run(us(1600));
  bench.metric("vraise_droops", injected, "count", ">=40");
  bench.metric("vraise_guard_only_droops", guard_only, "count", ">=20");
  bench.require(injected >= 40, "too few droops during voltage raises");
  return bench.finish();
}

int test_corner_trip_before_fraise(Bench &bench) {
  bench.sync_interval = 64 * kGridCycles * 4;
  common_setup(bench);
  // Slow slew setting gives a long timeout, so the harness owns the settle acknowledge
  struct Trial {
    int offset = -3;
    uint64_t ack_at = 0, trip_at = 0, clear_at = 0;
    int tag = 0;
    bool active = false;
  };
  std::vector<Trial> trials(kInstances);
  int done = 0, overshoot = 0, raises_after_trip = 0;
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    lane.write_cfg(ALB_DVFS_CFG, (40u << 16) | 40u);
    lane.commit();
    busy_cluster(lane, 0.9);
    lane.send_budget(60000);
    lane.regulator.configure({4, 3, 12, true, 0});
    trials[n].offset = -3 + n;
  }
  bench.after = [&](int n, uint64_t cycle, const Outputs &out, Inputs &in) {
    Lane &lane = bench.lane(n);
    Trial &t = trials[n];
    int trip_ratio = lane.active().pstate[lane.active().trip_pstate].ratio;
    if (!t.active && out.reg_req && out.reg_vid > lane.settled_vid() && lane.aligned() &&
        lane.active().slew_cps == 40 && !lane.in_reset() && cycle > t.clear_at + us(20)) {
      t.active = true;
      t.tag = out.reg_tag;
      t.ack_at = cycle + 60 + lane.rng()() % 40;
      t.trip_at = t.ack_at + t.offset;
      lane.thermal.set_silent(true);  // keeps a sample request outstanding for the forced trip
    }
    if (!t.active) return;
    if (cycle == t.ack_at) {
      in.reg_ack = true;
      in.reg_ack_tag = t.tag;
    }
    if (cycle == t.trip_at) {
      in.therm_ack = true;
      in.therm_temp = 1760;
    }
    if (cycle >= t.trip_at + 2 && out.fll_ratio > trip_ratio && out.fll_req)
      raises_after_trip++;
    if (cycle == t.trip_at + 400) {
      if (out.fll_ratio > trip_ratio) {
        overshoot++;
        lane.fail(cycle, "FLL ratio above the trip ratio 400 cycles after a trip");
      }
      in.therm_ack = true;
      in.therm_temp = 900;
      t.active = false;
      lane.thermal.set_silent(false);
      t.clear_at = cycle;
      done++;
      t.offset = t.offset >= 3 ? -3 : t.offset + 1;
    }
  };
  bench.run_until([&] { return done >= 28; }, us(4000));
  bench.metric("trip_trials", done, "count", ">=28");
  bench.metric("trip_fraise_after_trip", raises_after_trip, "count", "0");
  bench.metric("trip_overshoot", overshoot, "count", "0");
  bench.require(done >= 28, "too few trip trials (each offset -3 to +3 four times)");
  bench.require(raises_after_trip == 0, "frequency raised after a trip");
  return bench.finish();
}

int test_corner_stale3(Bench &bench) {
  bench.sync_interval = 64 * kGridCycles * 4;
  common_setup(bench);
  int onsets = 0, onset_ok = 0, clears_ok = 0, clears = 0;
  struct Trial {
    int stage = 0;
    uint64_t third = 0, resume = 0;
  };
  std::vector<Trial> trials(kInstances);
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    busy_cluster(lane, 0.9);
    lane.send_budget(60000);
    if (n >= 2) lane.write_cfg(ALB_PERIOD, n == 2 ? 1 : 7);
  }
  bench.before = [&](uint64_t cycle) {
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = bench.lane(n);
      Trial &t = trials[n];
      if (t.stage == 0 && cycle > us(300) + static_cast<uint64_t>(n) * 3331 && lane.cmd() > 6 &&
          lane.aligned()) {
        lane.thermal.set_silent(true);
        t.stage = 1;
      } else if (t.stage == 1 && lane.stale_count() >= lane.active().stale_periods) {
        t.third = lane.boundaries().back().cycle;
        t.stage = 2;
      } else if (t.stage == 2 && cycle == t.third + 3) {
        // lane.cmd() is the command of the cycle before, B+2
        onsets++;
        bool ok = lane.cmd() <= lane.active().stale_pstate && lane.reason() == ALB_RSN_STALE;
        if (ok) onset_ok++;
        else lane.fail(cycle, "STALE limit not binding 2 cycles after the third silent period");
      } else if (t.stage == 2 && cycle == t.third + 3000) {
        lane.thermal.set_silent(false);
        t.stage = 3;
      } else if (t.stage == 3 && lane.stale_count() == 0) {
        t.resume = cycle;
        t.stage = 4;
      } else if (t.stage == 4 && lane.boundaries().back().cycle > t.resume &&
                 cycle == lane.boundaries().back().cycle + kCmdSlot + 1) {
        clears++;
        bool ok = lane.reason() != ALB_RSN_STALE;
        if (ok) clears_ok++;
        else lane.fail(cycle, "command still held by STALE after a fresh sample");
        t.stage = 0;
      }
    }
  };
  bench.run(us(900));
  bench.metric("stale_onsets", onsets, "count", ">=8");
  bench.metric("stale_onset_on_time", onset_ok, "count", std::to_string(onsets));
  bench.metric("stale_cleared_next_sample", clears_ok, "count", std::to_string(clears));
  bench.require(onsets >= 8 && onset_ok == onsets, "STALE onset not at the third silent boundary");
  bench.require(clears >= 8 && clears_ok == clears, "STALE not cleared by the next sample");
  return bench.finish();
}

int test_corner_reset_midslew(Bench &bench) {
  bench.sync_interval = 16 * kGridCycles;
  common_setup(bench);
  int resets = 0, midslew = 0;
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    lane.regulator.start_mid_slew(n % 2 ? 170 : 95, n % 2 ? 90 : 180);
    busy_cluster(lane, 0.8);
    lane.send_budget(n % 2 ? 60000 : 9000);
  }
  bench.before = [&](uint64_t cycle) {
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = bench.lane(n);
      if (lane.in_reset() || cycle < us(150)) continue;
      if (cycle % us(40) == static_cast<uint64_t>(n) * 997)
        lane.activity.set_level(lane.activity.intensity() > 0.3 ? 0.03 : 0.95, 100);
      // Reset in mid-period while the rail is moving, 60 us or more after the last one
      bool due = cycle > lane.reset_release() + us(60);
      if (due && lane.regulator.slewing() && lane.rng()() % 8 == 0) {
        int length = 1 + static_cast<int>(lane.rng()() % 40);
        uint64_t phase = (cycle + length - bench.first_sync) % bench.sync_interval;
        if (phase < 4 || phase + 4 > bench.sync_interval) length += 10;  // no sync at release
        lane.assert_reset(length);
        resets++;
        midslew++;
        lane.read(ALB_ID, [&lane](uint32_t data, bool error, uint64_t at) {
          if (error || data != ALB_ID_VALUE) lane.fail(at, "ID read after reset wrong");
        });
        busy_cluster(lane, 0.95);
        lane.send_budget(lane.rng()() % 2 ? 60000 : 9000);
      }
    }
  };
  bench.run(us(1600));
  uint64_t freq_checks = 0;
  for (int n = 0; n < kInstances; n++) freq_checks += bench.lane(n).freq_checked;
  bench.metric("midslew_resets", midslew, "count", ">=8");
  bench.metric("midslew_frequency_checks", static_cast<double>(freq_checks), "cycles", "info");
  bench.metric("midslew_alignment_errors", static_cast<double>(bench.alignment_errors), "count", "0");
  bench.require(midslew >= 8, "too few resets during a slew");
  return bench.finish();
}

// A reset whose boot meets the lock of a request made before it. The FLL runs on through the
// reset and locks a fixed time after it takes a request. Each instance goes between P3 and P4
// until its FLL tag is 0, raises to P15 (ratio 800, tag 1) and is reset for two cycles so that the
// lock of that ratio lands in the cycle of the boot's first request (instances 0 and 1) or one
// cycle later (2 and 3).
int test_corner_reset_stale_lock(Bench &bench) {
  constexpr int kFllLatency = 3;  // a request in r is taken in r+2 and locks in r+1+L
  const int lock_time[kInstances] = {186, 754, 186, 754};
  const int offset[kInstances] = {0, 0, 1, 1};
  struct Track {
    int stage = 0;
    int want = 3;
    int stable = 0;  // cycles settled at the wanted P-state
    uint64_t reset_at = 0, first = 0;
    int tag = -1;
    int64_t boot_request = -1, old_lock = -1;
  };
  std::array<Track, kInstances> track;
  auto limit_cfg = [](uint32_t vmax) { return 0x5200u | vmax; };
  bench.sync_interval = 16 * kGridCycles;
  common_setup(bench);
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    Fll::Settings settings;
    settings.latency = kFllLatency;
    settings.lock_min = settings.lock_max = lock_time[n];
    lane.fll.configure(settings);
    lane.keep_fll_in_reset(true);
    lane.write_cfg(ALB_QOS_FLOOR, 15);
    lane.write_cfg(ALB_LIMIT_CFG, limit_cfg(115));
    lane.commit();
  }
  bench.before = [&](uint64_t cycle) {
    for (int n = 0; n < kInstances; n++)
      if (track[n].stage == 2 && cycle == track[n].reset_at) {
        bench.lane(n).assert_reset(2);
        track[n].stage = 3;
      }
  };
  bench.after = [&](int n, uint64_t cycle, const Outputs &out, Inputs &in) {
    Track &t = track[n];
    Lane &lane = bench.lane(n);
    if (lane.in_reset()) return;
    t.stable = out.settled == t.want && out.cmd_pstate == t.want ? t.stable + 1 : 0;
    if (t.stage == 0 && t.stable >= 100 && lane.apb_idle()) {
      int next = out.fll_tag == 0 ? 15 : (t.want == 3 ? 4 : 3);
      lane.write_cfg(ALB_LIMIT_CFG, limit_cfg(next == 15 ? 255 : next == 4 ? 120 : 115));
      lane.commit();
      t.want = next;
      if (next == 15) t.stage = 1;
    } else if (t.stage == 1 && out.fll_req && out.fll_ratio == 800) {
      t.tag = out.fll_tag;
      t.first = cycle + (kFllLatency - 2) + lock_time[n] - 1 - offset[n];
      t.reset_at = t.first - 2;
      t.stage = 2;
    } else if (t.stage == 3) {
      if (out.fll_req && t.boot_request < 0) t.boot_request = static_cast<int64_t>(cycle - t.first);
      if (in.fll_lock && in.fll_lock_tag == 1 && t.old_lock < 0) t.old_lock = static_cast<int64_t>(cycle - t.first);
    }
  };
  bench.run(us(260));
  bool placed = true;
  for (int n = 0; n < kInstances; n++) {
    const Track &t = track[n];
    std::printf("harness: instance %d lock time %d: raise tag %d, boot request in cycle %lld and old lock in cycle %lld "
                "after reset\n",
                n, lock_time[n], t.tag, static_cast<long long>(t.boot_request), static_cast<long long>(t.old_lock));
    if (t.stage != 3 || t.tag != 1 || t.boot_request != 1 || t.old_lock != 1 + offset[n]) placed = false;
  }
  bench.require(placed, "stale lock not placed at the boot's first request");
  return bench.finish();
}

int test_dr9_period_skew(Bench &bench) {
  bench.sync_interval = 64 * kGridCycles;
  common_setup(bench);
  for (int n = 0; n < kInstances; n++) busy_cluster(bench.lane(n), 0.7);
  // Second sync at first_sync + 64 grid steps; the writes land at different times before it
  uint64_t next_sync = bench.first_sync + 2 * bench.sync_interval;
  const uint64_t write_at[kInstances] = {bench.first_sync + bench.sync_interval + 10,
                                         next_sync - 30000, next_sync - 200, next_sync - 40};
  int checked_before = 0, checked_after = 0;
  bench.before = [&](uint64_t cycle) {
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = bench.lane(n);
      if (cycle == write_at[n]) {
        if (n == 3) lane.write_cfg(ALB_PERIOD, 3);
        lane.write_cfg(ALB_PERIOD, 2);
      }
      if (cycle == next_sync - 8)
        lane.read(ALB_PERIOD_ACT, [&lane, &checked_before](uint32_t data, bool, uint64_t at) {
          checked_before++;
          if ((data & 0x7F) != 4) lane.fail(at, "PERIOD_ACT changed before the sync");
        });
      if (cycle == next_sync + 50)
        lane.read(ALB_PERIOD_ACT, [&lane, &checked_after](uint32_t data, bool, uint64_t at) {
          checked_after++;
          if ((data & 0x7F) != 2) lane.fail(at, "PERIOD_ACT not 2 after the sync");
        });
    }
  };
  bench.run(next_sync + 40 * kGridCycles);
  bool same = true;
  for (int n = 1; n < kInstances; n++) {
    const auto &a = bench.lane(0).boundaries(), &b = bench.lane(n).boundaries();
    same = same && a.size() == b.size() && bench.lane(n).period_active() == 2;
    for (size_t i = 0; same && i < a.size(); i++) same = a[i].cycle == b[i].cycle;
  }
  bench.metric("dr9_alignment_errors", static_cast<double>(bench.alignment_errors), "count", "0");
  bench.metric("dr9_period_act_reads", checked_before + checked_after, "count", "8");
  bench.require(same, "instances decide at different boundaries after the sync");
  bench.require(checked_before + checked_after == 8, "PERIOD_ACT reads missing");
  return bench.finish();
}

// Limits, floors, policy settings and patches changed under traffic, for the model comparison
int test_model_random(Bench &bench) {
  // A restart in B+5 of a cap tick, one in B+16, then a sync on a full boundary that changes nothing
  bench.sync_interval = 0;
  uint64_t restart = bench.first_sync + 200 * kGridCycles + 5;
  uint64_t late = restart + 300 * kGridCycles + 16;
  bench.extra_syncs = {restart, late, late + 20 * kGridCycles};
  common_setup(bench);
  const int periods[kInstances] = {1, 2, 4, 5};
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    lane.write_cfg(ALB_PERIOD, static_cast<uint32_t>(periods[n]));
    lane.set_patch_variation(0.3, 0.002, 0.25);
    lane.set_tel_ready_rate(0.6);
    lane.regulator.configure({4, 3, 12, n == 3, 0.1});
    MarginMonitors::Settings margins;
    margins.step_gain = 10.0;
    lane.margins.configure(margins);
    if (n < 2) busy_cluster(lane, 0.95);
  }
  int writes = 0;
  bench.before = [&](uint64_t cycle) {
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = bench.lane(n);
      std::mt19937_64 &rng = lane.rng();
      auto pick = [&rng](int low, int high) {
        return static_cast<uint32_t>(low + static_cast<int>(rng() % (high - low + 1)));
      };
      uint64_t phase = cycle + 6151 * static_cast<uint64_t>(n);
      if (rng() % 131 == 0)
        lane.margins.force(static_cast<int>(rng() % 4), static_cast<int>(rng() % 26), 1 + static_cast<int>(rng() % 12));
      if (phase % 40000 == 1000) lane.set_brake(true);
      if (phase % 40000 == 1000 + pick(2, 400)) lane.set_brake(false);
      if (phase % 30000 == 17000) lane.set_ilim(true);
      if (phase % 30000 == 17000 + pick(1, 60)) lane.set_ilim(false);
      if (phase % 9000 == 0) lane.send_budget(pick(8000, n < 2 ? 60000 : 40000));
      if (phase % 60000 == 20000) lane.thermal.force_reading(static_cast<int>(pick(900, 1800)));
      if (phase % 60000 == 32000) lane.thermal.release_reading();
      if (phase % 110000 == 50000) lane.thermal.set_silent(true);
      if (phase % 110000 == 50000 + pick(2000, 16000)) lane.thermal.set_silent(false);
      // Traffic starts after S0, whose reads are the open case of sync_cycle_access
      if (cycle == bench.first_sync + 1) {
        lane.enable_background_apb(true);
        lane.enable_patch_loads(n % 2 == 0);
      }
      if (lane.in_reset() || cycle <= bench.first_sync) continue;

      // Reads of live registers and histograms, freeze and clear, patch reverts and cancels
      static const uint32_t kLive[] = {ALB_LIVE,       ALB_TEMP,     ALB_BUDGET_ACT, ALB_POWER_1US,
                                       ALB_POWER_100US, ALB_UTIL,    ALB_TEL_DROPS,  ALB_PATCH_STATUS,
                                       ALB_PATCH_CRC_CALC, ALB_CTRL, ALB_PERIOD_ACT, ALB_STATUS};
      if (rng() % 500 == 0) lane.read(kLive[rng() % (sizeof(kLive) / sizeof(kLive[0]))], nullptr);
      if (rng() % 700 == 0) lane.read(rng() % 2 ? ALB_HIST_LO(rng() % 24) : ALB_HIST_HI(rng() % 24), nullptr);
      if (phase % 50000 == 7000) lane.write(ALB_CTRL, rng() % 3 ? ALB_CTRL_HIST_FREEZE : ALB_CTRL_HIST_CLEAR);
      if (phase % 50000 == 7000 + pick(1, 3000)) lane.write(ALB_CTRL, 0);
      if (phase % 70000 == 41000 && n % 2 == 0)
        lane.write(ALB_PATCH_CTRL, rng() % 2 ? ALB_PATCH_REVERT : ALB_PATCH_CANCEL);
      if (phase % 25000 != 3000) continue;

      // One to three shadow registers, then a commit
      int count = 1 + static_cast<int>(rng() % 3);
      for (int k = 0; k < count; k++) {
        uint32_t throt = pick(1000, 1500);
        switch (rng() % 8) {
          case 0: lane.write_cfg(ALB_QOS_FLOOR, rng() % 2 ? 0 : pick(1, 9)); break;
          case 1: lane.write_cfg(ALB_POLICY_CFG, pick(0, 3) | pick(2, 6) << 4 | pick(0, 3) << 8); break;
          case 2: lane.write_cfg(ALB_CAP_CFG, (rng() % 5 ? 1u : 0u) | pick(3, 5) << 4); break;
          case 3: lane.write_cfg(ALB_THERM_TEMP, throt | (throt + pick(100, 300)) << 16); break;
          case 4:
            lane.write_cfg(ALB_THERM_CFG, pick(8, 64) | pick(5, 10) << 16 | pick(2, 4) << 20 |
                                              pick(0, 4) << 24 | pick(3, 6) << 28);
            break;
          case 5: lane.write_cfg(ALB_ILIM_CFG, pick(4, 8) | pick(50, 4000) << 16); break;
          case 6: lane.write_cfg(ALB_PEAK_CFG, pick(2000, 30000) | pick(6, 12) << 24); break;
          default: lane.write_cfg(ALB_LIMIT_CFG, pick(130, 200) | 2u << 8 | pick(3, 6) << 12); break;
        }
        writes++;
      }
      lane.commit();
    }
  };
  bench.run(us(2000));
  bench.metric("model_random_config_writes", writes, "count", "info");
  return bench.finish();
}

// Register reads and writes completing in a sync cycle and in a boundary cycle
int test_sync_cycle_access(Bench &bench) {
  bench.sync_interval = 8 * kGridCycles;
  common_setup(bench);
  const uint64_t s0 = bench.first_sync, s1 = s0 + bench.sync_interval;
  const uint64_t s2 = s1 + bench.sync_interval;
  const uint64_t restart = s2 + 3 * kGridCycles + 7;
  int planned = 0, landed = 0;

  // Each access is queued one cycle before it must complete, with the driver idle
  auto access = [&](Lane &lane, bool write, uint32_t addr, uint32_t data, uint64_t at) {
    planned++;
    ApbDone done = [&lane, &landed, s0, write, at, addr](uint32_t value, bool, uint64_t cycle) {
      if (cycle != at) {
        lane.fail(cycle, "access to " + std::to_string(addr) + " missed its cycle");
        return;
      }
      landed++;
      std::printf("inst %d %s 0x%03x in cycle S%+lld: 0x%08x\n", lane.id(), write ? "write" : "read",
                  addr, static_cast<long long>(cycle) - static_cast<long long>(s0), value);
    };
    if (write) lane.write_cfg(addr, data, done);
    else lane.read(addr, done);
  };
  bench.before = [&](uint64_t cycle) {
    Lane &a = bench.lane(0), &b = bench.lane(1), &c = bench.lane(2), &d = bench.lane(3);
    if (cycle == 100) {
      for (int n = 0; n < kInstances; n++) bench.lane(n).write_cfg(ALB_PERIOD, 2);
      d.send_budget(12345);
    }
    if (cycle == s0 - 1) {
      access(a, false, ALB_LIVE, 0, s0);
      access(b, false, ALB_PERIOD_ACT, 0, s0);
      access(c, false, ALB_BUDGET_ACT, 0, s0);
      access(d, false, ALB_STATUS, 0, s0);
    }
    if (cycle == s0 + 1) access(c, false, ALB_LIVE, 0, s0 + 2);
    if (cycle == s0 + 100) {
      a.write_cfg(ALB_PERIOD, 4);
      d.write_cfg(ALB_QOS_FLOOR, 3);
      d.commit();
    }
    if (cycle == s1 - 1) {
      access(a, false, ALB_PERIOD_ACT, 0, s1);
      access(b, true, ALB_PERIOD, 1, s1);  // not active before the next sync
      access(d, true, ALB_QOS_FLOOR, 6, s1);  // not part of the commit at s1
    }
    if (cycle == s1 + 1) access(a, false, ALB_PERIOD_ACT, 0, s1 + 2);
    if (cycle == s2 - 1) access(b, false, ALB_PERIOD_ACT, 0, s2);
    if (cycle == restart - 1) {
      access(a, false, ALB_LIVE, 0, restart);
      access(c, false, ALB_STATUS, 0, restart);
    }
    if (cycle == restart + 1) access(c, false, ALB_STATUS, 0, restart + 2);
  };
  bench.extra_syncs = {restart};
  bench.run(restart + 20 * kGridCycles);
  bench.metric("sync_cycle_accesses", landed, "count", std::to_string(planned));
  bench.require(planned > 0 && landed == planned, "an access did not complete in its cycle");
  return bench.finish();
}

// A sync in the last cycle of a reset, in the first cycle after it and in the second
int test_reset_sync_edges(Bench &bench) {
  bench.sync_interval = 8 * kGridCycles;
  common_setup(bench);
  const uint64_t sync = bench.first_sync + bench.sync_interval;
  const uint64_t release[kInstances] = {0, sync, sync + 1, sync - 1};
  for (int n = 1; n < kInstances; n++) busy_cluster(bench.lane(n), 0.8);
  bench.before = [&](uint64_t cycle) {
    for (int n = 1; n < kInstances; n++)
      if (cycle + 10 == release[n]) bench.lane(n).assert_reset(10);
  };
  bench.run(sync + 6 * bench.sync_interval);
  bool released = true;
  for (int n = 1; n < kInstances; n++) released = released && bench.lane(n).reset_release() == release[n];
  bench.require(released, "a reset did not end in its cycle");
  return bench.finish();
}

// PATCH_CTRL requests meeting each other, written apart and together
int test_patch_ctrl_meet(Bench &bench, const std::string &cases) {
  bench.sync_interval = 64 * kGridCycles;
  common_setup(bench);
  struct Step {
    int round, instance, offset;
    uint32_t bits;
  };
  const uint32_t arm = ALB_PATCH_ARM, revert = ALB_PATCH_REVERT, cancel = ALB_PATCH_CANCEL;
  std::vector<Step> plan;
  if (cases == "together") {
    plan = {{0, 0, 137, revert | arm},    {0, 1, 137, cancel | revert | arm}, {0, 2, 137, cancel | arm},
            {0, 3, 137, cancel | revert}, {1, 0, 137, revert},                {1, 0, 300, revert | arm}};
  } else {
    plan = {{0, 0, 137, revert}, {0, 0, 300, cancel}, {0, 1, 137, arm},     {0, 1, 200, cancel},
            {0, 2, 137, arm},    {0, 2, 250, revert}, {0, 3, 137, revert},  {0, 3, 200, arm},
            {1, 0, 137, cancel}, {1, 1, 137, revert}, {1, 2, 137, cancel},  {1, 3, 137, arm},
            {1, 3, 1000, revert}, {2, 0, 137, arm},   {2, 1, 137, arm},     {2, 1, 2900, cancel},
            {2, 2, 137, revert}, {2, 3, 137, cancel}};
  }
  int reads = 0, planned = 0;
  auto status = [&](Lane &lane) {
    planned++;
    lane.read(ALB_PATCH_STATUS, [&reads](uint32_t, bool, uint64_t) { reads++; });
  };

  // Rounds of 8 grid steps, each starting 2 steps off a period boundary
  const uint64_t start = bench.first_sync + 2 * kGridCycles, round_cycles = 8 * kGridCycles;
  bench.before = [&](uint64_t cycle) {
    if (cycle < start) return;
    int round = static_cast<int>((cycle - start) / round_cycles);
    int offset = static_cast<int>((cycle - start) % round_cycles);
    for (const Step &step : plan) {
      if (step.round != round) continue;
      Lane &lane = bench.lane(step.instance);
      if (offset == step.offset) {
        lane.write(ALB_PATCH_CRC, 0x0BADC0DEu + static_cast<uint32_t>(round));
        lane.write(ALB_PATCH_CTRL, step.bits);
        status(lane);
      }
      if (offset == step.offset + 400 || offset == step.offset + 2500) status(lane);
    }
  };
  int rounds = 0;
  for (const Step &step : plan) rounds = std::max(rounds, step.round + 1);
  bench.run(start + rounds * round_cycles + kGridCycles);
  bench.metric("patch_status_reads", reads, "count", std::to_string(planned));
  bench.require(planned > 0 && reads == planned, "PATCH_STATUS reads missing");
  return bench.finish();
}

// BUDGET BORROWING

constexpr uint32_t kBothSides = ALB_BORROW_WEST_EN | ALB_BORROW_EAST_EN;

void borrow_config(Lane &lane, uint32_t enables, uint32_t request, uint32_t hyst, uint32_t margin,
                   uint32_t lend_max) {
  lane.write_cfg(ALB_BORROW_CFG, enables);
  lane.write_cfg(ALB_BORROW_REQ, request | hyst << ALB_BORROW_HYST_SHIFT);
  lane.write_cfg(ALB_LEND_CFG, margin | lend_max << ALB_LEND_MAX_SHIFT);
  lane.commit();
}

void steady_cluster(Lane &lane, double level) {
  Activity::Settings settings;
  settings.phases = false;
  lane.activity.configure(settings);
  lane.activity.set_level(level, 120);
}

void borrow_setup(Bench &bench) {
  bench.borrowing = true;
  bench.sync_interval = 64 * kGridCycles * 4;
  common_setup(bench);
  for (int n = 0; n < kInstances; n++) {
    bench.lane(n).thermal.set_junction(60);
    bench.lane(n).thermal.set_sink(55);
  }
}

uint32_t effective_budget(const Lane &lane) {
  if (lane.boundaries().empty()) return 0xFFFFF;
  const Boundary &b = lane.boundaries().back();
  int64_t e = static_cast<int64_t>(b.budget) - b.lease.out_sum() + b.lease.in_sum();
  return static_cast<uint32_t>(std::clamp<int64_t>(e, 0, 0xFFFFF));
}

// Tracks the 100 us average against E and the command span in 100 us blocks
struct Tracking {
  double worst_error = 0;
  int worst_span = 0;
  uint32_t e_min = 0xFFFFF, e_max = 0;
  uint64_t samples = 0;
  double worst_power = 0;
  uint64_t worst_cycle = 0;

  void run(Bench &bench, int n, uint64_t cycles) {
    Lane &lane = bench.lane(n);
    uint64_t end = bench.cycle + cycles;
    while (bench.cycle < end) {
      uint64_t block_end = bench.cycle + us(100);
      int low = lane.cmd(), high = lane.cmd();
      while (bench.cycle < block_end) {
        bench.run(kWindowCycles);
        uint32_t e = effective_budget(lane);
        e_min = std::min(e_min, e);
        e_max = std::max(e_max, e);
        double error = std::fabs(lane.power_avg_100us() - e) / e;
        if (error > worst_error) {
          worst_error = error;
          worst_power = lane.power_avg_100us();
          worst_cycle = bench.cycle;
        }
        low = std::min(low, lane.cmd());
        high = std::max(high, lane.cmd());
        samples++;
      }
      for (const auto &change : lane.cmd_trace)
        if (change.first + us(100) >= block_end && change.first < block_end) {
          low = std::min(low, change.second);
          high = std::max(high, change.second);
        }
      worst_span = std::max(worst_span, high - low);
    }
  }
};

// Block averages of the plant power against a fixed E, in 100 us blocks, with the command span of
// each block and the worst sliding 100 us average sampled every window
struct BlockAverages {
  double worst_block = 0, worst_sliding = 0, lowest = 1e9, highest = 0;
  int worst_span = 0;

  void run(Bench &bench, Lane &lane, double effective, int blocks, uint64_t first_loan,
           const char *name) {
    for (int k = 0; k < blocks; k++) {
      uint64_t block_start = bench.cycle;
      int low = lane.cmd(), high = lane.cmd();
      for (uint64_t w = 0; w < us(100) / kWindowCycles; w++) {
        bench.run(kWindowCycles);
        worst_sliding = std::max(worst_sliding, std::fabs(lane.power_avg_100us() - effective) / effective);
      }
      for (const auto &change : lane.cmd_trace)
        if (change.first >= block_start && change.first < bench.cycle) {
          low = std::min(low, change.second);
          high = std::max(high, change.second);
        }
      double average = lane.power_avg_100us();
      lowest = std::min(lowest, average);
      highest = std::max(highest, average);
      worst_block = std::max(worst_block, std::fabs(average - effective) / effective);
      worst_span = std::max(worst_span, high - low);
      std::printf("%s: block %d from %.0f us after the loan: average %.0f mW (%.2f%% from E), P%d..P%d\n",
                  name, k, (block_start - first_loan) / 400.0, average,
                  100.0 * (average - effective) / effective, low, high);
    }
  }
};

// Plant power of a steady load at P-state p and activity level, from the activity generator's
// counter mix, its memory-bound share and the harness's power and leakage formulas, at the
// present junction temperature. duty is the share of cycles with events.
double need_at(const Lane &lane, double level, int p, double duty = 1.0) {
  const Config &config = lane.active();
  double mix_weight = 0;
  for (int i = 0; i < kEvents; i++) mix_weight += (i < 16 ? 1.0 : (i < 24 ? 0.9 : 0.8)) * config.weight[i];
  double v = config.pstate[p].vid / static_cast<double>(kVidFull);
  double ratio = config.pstate[p].ratio / static_cast<double>(kRatioFull);
  const double share = lane.activity.share();
  const double events = ratio * (1.0 - share + share / std::max(ratio, 1e-3));
  double dynamic = p >= 2 ? 15.0 * level * events * mix_weight / 4096.0 * kWindowCycles * v * v : 0.0;
  double counts = std::clamp(lane.thermal.junction() * 16.0, 0.0, 4095.0);
  int seg = static_cast<int>(counts) >> 8;
  double leak = config.leak_base[seg] + config.leak_slope[seg] * (counts - seg * 256.0) / 256.0;
  return duty * dynamic + leak * v * v * v;
}

double steady_need(const Lane &lane, int p) { return need_at(lane, lane.activity.intensity(), p); }

// The same with the trim in force at p, which lowers the rail by that many VID steps
double need_trimmed(const Lane &lane, double level, int p) {
  const double vid = lane.active().pstate[p].vid;
  const double v = (vid - lane.trims_in_force()[p]) / vid;
  const Config &config = lane.active();
  double counts = std::clamp(lane.thermal.junction() * 16.0, 0.0, 4095.0);
  int seg = static_cast<int>(counts) >> 8;
  double leak = config.leak_base[seg] + config.leak_slope[seg] * (counts - seg * 256.0) / 256.0;
  const double untrimmed_leak = leak * std::pow(vid / kVidFull, 3);
  const double dynamic = need_at(lane, level, p) - untrimmed_leak;
  return dynamic * v * v + untrimmed_leak * v * v * v;
}

// Telemetry of one instance at every decision boundary from a start cycle, with the harness's
// own 100 us average and the steady need, for the cap-target diagnosis
struct CapTrace {
  int n = 0;
  uint64_t start = 0;
  bool print = false;
  uint64_t last_ts = ~0ull;
  uint64_t records = 0, cap = 0, policy_low = 0, cap_far = 0, policy_far = 0;
  double avg_min = 1e9;
  uint64_t avg_min_cycle = 0;

  void sample(Bench &bench) {
    const Outputs &o = bench.out[n];
    if (bench.cycle < start || !o.tel_valid) return;
    Telemetry t = unpack_telemetry(o.tel_words);
    if (t.ts == last_ts) return;
    last_ts = t.ts;
    Lane &lane = bench.lane(n);
    double average = lane.power_avg_100us();
    double after = (bench.cycle - start) / 400.0;
    bool far = average < 0.97 * t.budget;
    records++;
    if (t.reason == ALB_RSN_CAP) cap++;
    if (t.reason == ALB_RSN_POLICY && t.cmd < 15) policy_low++;
    if (after >= 300 && far && t.reason == ALB_RSN_CAP) cap_far++;
    if (after >= 300 && far && t.reason == ALB_RSN_POLICY) policy_far++;
    if (after >= 300 && average < avg_min) {
      avg_min = average;
      avg_min_cycle = bench.cycle;
    }
    if (!print) return;
    std::printf("trace %6.1f us E %u A %u avg100 %.0f p100 %u cmd %d %s ceil %d settled %d level "
                "%.3f need P%d %.0f P15 %.0f\n",
                after, t.budget, t.alloc, average, t.p100, t.cmd, reason_name(t.reason).c_str(),
                t.cap_ceil, t.settled, lane.activity.intensity(), t.cmd, steady_need(lane, t.cmd),
                steady_need(lane, 15));
  }

  void report(const std::string &name) const {
    std::printf("%s trace: %llu records, %llu CAP, %llu POLICY below P15; from 300 us, lowest "
                "average %.0f mW at cycle %llu, %llu CAP and %llu POLICY records with the average "
                "more than 3%% below E\n",
                name.c_str(), static_cast<unsigned long long>(records),
                static_cast<unsigned long long>(cap), static_cast<unsigned long long>(policy_low),
                avg_min, static_cast<unsigned long long>(avg_min_cycle),
                static_cast<unsigned long long>(cap_far), static_cast<unsigned long long>(policy_far));
  }
};

// A capped instance beside an idle one, needing between A and A + R. The need is measured
// uncapped first, and A is set 2.8 W below it, so the loan of 3 W leaves E just above the need.
int test_borrow_b1(Bench &bench, const std::string &name, double level, bool trace) {
  borrow_setup(bench);
  const uint32_t request = 3000;
  Lane &lender = bench.lane(0), &borrower = bench.lane(1);
  steady_cluster(lender, 0.05);
  lender.send_budget(30000);
  borrow_config(lender, ALB_LEND_EN | ALB_BORROW_EAST_EN, 0, 0, 1000, 4000);
  busy_cluster(borrower, level);
  borrower.send_budget(60000);
  for (int n = 2; n < kInstances; n++) {
    busy_cluster(bench.lane(n), 0.6);
    bench.lane(n).send_budget(22000);
  }
  bench.run(bench.first_sync + us(400));
  double need = borrower.power_avg_100us();
  const uint32_t alloc = static_cast<uint32_t>(need) - 2800;
  std::printf("%s: need %.0f mW uncapped, A %u, R %u\n", name.c_str(), need, alloc, request);
  borrower.send_budget(alloc);
  borrow_config(borrower, ALB_BORROW_EN | ALB_BORROW_WEST_EN, request, 500, 0, 0);

  // First CAP command, first REQ and first lease with a loan
  uint64_t first_cap = 0, first_req = 0, first_loan = 0;
  CapTrace cap_trace;
  cap_trace.n = 1;
  cap_trace.start = ~0ull;
  cap_trace.print = trace;
  bench.before = [&](uint64_t cycle) {
    if (!first_cap && borrower.reason() == ALB_RSN_CAP && borrower.active().borrow_en) first_cap = cycle;
    if (!first_req && borrower.leases().requests_sent) first_req = cycle;
    if (!first_loan && borrower.leases().lease().in_sum()) {
      first_loan = cycle;
      cap_trace.start = cycle;
    }
    cap_trace.sample(bench);
  };
  bench.run_until([&] { return first_loan != 0; }, us(300));
  std::printf("%s: first CAP command %llu, first REQ %llu, first loan %llu\n", name.c_str(),
              static_cast<unsigned long long>(first_cap), static_cast<unsigned long long>(first_req),
              static_cast<unsigned long long>(first_loan));
  bench.require(first_cap && first_loan, "borrower never capped or never granted");
  bench.require(first_req && first_req <= first_cap + kCapTickCycles + kExchangeSample,
                "no REQ at the first exchange after the borrower was capped");
  bench.require(first_loan && first_loan <= first_req + kExchangeReq + 2,
                "loan not in force from the cap tick of the first REQ");

  bench.run(us(300));
  Tracking tracking;
  tracking.run(bench, 1, us(1000));
  std::printf("%s: worst 100 us average %.0f mW at cycle %llu\n", name.c_str(), tracking.worst_power,
              static_cast<unsigned long long>(tracking.worst_cycle));
  cap_trace.report(name);
  bench.metric((name + "_power_error").c_str(), 100.0 * tracking.worst_error, "%", "<=3");
  bench.metric((name + "_pstate_span").c_str(), tracking.worst_span, "pstates", "<=1");
  bench.metric((name + "_effective_min").c_str(), tracking.e_min, "mW", "info");
  bench.metric((name + "_effective_max").c_str(), tracking.e_max, "mW", "equal to min");
  bench.require(tracking.worst_error <= 0.03, "100 us average outside 3% of E");
  bench.require(tracking.worst_span <= 1, "command wider than one P-state in a 100 us block");
  bench.require(tracking.e_min == tracking.e_max, "effective budget not steady");
  bench.require(tracking.e_min > alloc, "borrower runs without its loan");
  return bench.finish();
}

// The set-up of borrow_b1 with borrowing off: a raise reaches the borrower through the mailbox one
// cap tick after its first CAP command, as the loan would. The raise goes to A + R or to 1.5% below
// the need at P15, whichever is lower, so that the cap must hold the average just below the top
// P-state after a cut and a raise 10 us apart
int test_borrow_b1_direct(Bench &bench, bool trace) {
  borrow_setup(bench);
  const uint32_t request = 3000;
  Lane &lender = bench.lane(0), &borrower = bench.lane(1);
  steady_cluster(lender, 0.05);
  lender.send_budget(30000);
  busy_cluster(borrower, 0.8);
  borrower.send_budget(60000);
  for (int n = 2; n < kInstances; n++) {
    busy_cluster(bench.lane(n), 0.6);
    bench.lane(n).send_budget(22000);
  }
  bench.run(bench.first_sync + us(400));
  double need = borrower.power_avg_100us();
  const uint32_t alloc = static_cast<uint32_t>(need) - 2800;
  const uint32_t raised = std::min(alloc + request, static_cast<uint32_t>(0.985 * steady_need(borrower, 15)));
  std::printf("b1_direct: need %.0f mW uncapped, %.0f mW at P15, A %u, then %u\n", need,
              steady_need(borrower, 15), alloc, raised);
  borrower.send_budget(alloc);

  uint64_t first_cap = 0, raised_at = 0;
  CapTrace cap_trace;
  cap_trace.n = 1;
  cap_trace.start = ~0ull;
  cap_trace.print = trace;
  bench.before = [&](uint64_t cycle) {
    if (!first_cap && borrower.reason() == ALB_RSN_CAP) first_cap = cycle;
    if (!raised_at && effective_budget(borrower) == raised) {
      raised_at = cycle;
      cap_trace.start = cycle;
    }
    cap_trace.sample(bench);
  };
  bench.run_until([&] { return first_cap != 0; }, us(300));
  bench.require(first_cap != 0, "borrower never capped");
  bench.run(kCapTickCycles - kExchangeReq);
  borrower.send_budget(raised);
  bench.run_until([&] { return raised_at != 0; }, us(50));
  std::printf("b1_direct: first CAP command %llu, budget %u in force from %llu\n",
              static_cast<unsigned long long>(first_cap), raised,
              static_cast<unsigned long long>(raised_at));
  bench.require(raised_at != 0, "raised budget never committed");

  bench.run(us(300));
  Tracking tracking;
  tracking.run(bench, 1, us(1000));
  std::printf("b1_direct: worst 100 us average %.0f mW at cycle %llu\n", tracking.worst_power,
              static_cast<unsigned long long>(tracking.worst_cycle));
  cap_trace.report("b1_direct");
  bench.metric("b1_direct_power_error", 100.0 * tracking.worst_error, "%", "<=3");
  bench.metric("b1_direct_pstate_span", tracking.worst_span, "pstates", "<=1");
  bench.require(tracking.worst_error <= 0.03, "100 us average outside 3% of the budget");
  bench.require(tracking.worst_span <= 1, "command wider than one P-state in a 100 us block");
  bench.require(tracking.e_min == raised && tracking.e_max == raised, "budget not steady");
  return bench.finish();
}

// Row B-1 in steady state. The borrower's warm need at P15 lies between A and A + R, and it runs
// capped at A with borrowing off until the cap has settled, before BORROW_CFG is committed on it.
int test_borrow_b1_settled(Bench &bench, bool trace) {
  borrow_setup(bench);
  const uint32_t request = 3000;
  const int blocks = 10;
  Lane &lender = bench.lane(0), &borrower = bench.lane(1);
  steady_cluster(lender, 0.05);
  lender.send_budget(30000);
  borrow_config(lender, ALB_LEND_EN | ALB_BORROW_EAST_EN, 0, 0, 1000, 4000);
  busy_cluster(borrower, 0.8);
  borrower.send_budget(60000);
  for (int n = 2; n < kInstances; n++) {
    busy_cluster(bench.lane(n), 0.6);
    bench.lane(n).send_budget(22000);
  }

  // Warm need at P15
  // Leakage rises with the junction temperature, so a cold reading is low. The need is read after
  // 1 ms at load, five junction time constants.
  bench.run(bench.first_sync + us(1000));
  double need = borrower.power_avg_100us();
  const uint32_t alloc = static_cast<uint32_t>(need) - 2500;
  const uint32_t effective = alloc + request;
  std::printf("b1_settled: warm need %.0f mW at P%d (steady need P15 %.0f mW, junction %.1f degC), "
              "A %u, R %u, E %u\n",
              need, borrower.cmd(), steady_need(borrower, 15), borrower.thermal.junction(), alloc,
              request, effective);
  bench.require(borrower.cmd() == 15, "borrower not at P15 before the budget cut");
  borrower.send_budget(alloc);

  // Capped at A, borrowing off
  bench.run(us(500));
  uint64_t block_start = bench.cycle;
  int low = borrower.cmd(), high = borrower.cmd();
  bench.run(us(100));
  for (const auto &change : borrower.cmd_trace)
    if (change.first >= block_start && change.first < bench.cycle) {
      low = std::min(low, change.second);
      high = std::max(high, change.second);
    }
  double capped_average = borrower.power_avg_100us();
  std::printf("b1_settled: 500 to 600 us after the cut to A, average %.0f mW (%.2f%% from A), "
              "P%d..P%d, junction %.1f degC\n",
              capped_average, 100.0 * (capped_average - alloc) / alloc, low, high,
              borrower.thermal.junction());
  bench.metric("b1_settled_capped_error", 100.0 * std::fabs(capped_average - alloc) / alloc, "%",
               "info");
  bench.require(low < 15, "borrower not capped at A before borrowing");
  borrow_config(borrower, ALB_BORROW_EN | ALB_BORROW_WEST_EN, request, 500, 0, 0);

  // Commit, first REQ, first loan, then every lease
  uint64_t commit_at = 0, first_req = 0, first_loan = 0, last_lease = 0;
  uint64_t leases = 0, leases_short = 0, first_short = 0;
  uint32_t e_min = 0xFFFFF, e_max = 0, tel_min = 0xFFFFF, tel_max = 0;
  CapTrace cap_trace;
  cap_trace.n = 1;
  cap_trace.start = ~0ull;
  cap_trace.print = trace;
  std::string samples;
  bench.before = [&](uint64_t cycle) {
    if (!commit_at && borrower.active().borrow_en) commit_at = cycle;
    if (!first_req && borrower.leases().requests_sent) first_req = cycle;
    if (commit_at && !first_req && cycle > borrower.restart() &&
        (cycle - borrower.restart()) % kCapTickCycles == kCapTickCycles - kExchangeSample)
      samples += " P" + std::to_string(borrower.cmd()) + " " + reason_name(borrower.reason());
    const LeaseTracker &tracker = borrower.leases();
    if (!first_loan && tracker.lease().in_sum()) {
      first_loan = cycle;
      last_lease = tracker.lease_start();
      cap_trace.start = cycle;
      leases++;
    } else if (first_loan && tracker.lease_start() != last_lease) {
      last_lease = tracker.lease_start();
      leases++;
      if (tracker.lease().in_sum() != request) {
        leases_short++;
        if (!first_short) first_short = cycle;
      }
    }
    if (first_loan && cycle >= first_loan + kWindowCycles && cycle % kWindowCycles == 0) {
      uint32_t e = effective_budget(borrower);
      e_min = std::min(e_min, e);
      e_max = std::max(e_max, e);
    }
    uint64_t records = cap_trace.records;
    cap_trace.sample(bench);
    if (cap_trace.records != records) {
      Telemetry t = unpack_telemetry(bench.out[1].tel_words);
      tel_min = std::min(tel_min, t.budget);
      tel_max = std::max(tel_max, t.budget);
    }
  };
  bench.run_until([&] { return first_loan != 0; }, us(100));
  std::printf("b1_settled: BORROW_CFG active from %llu, first REQ %llu, first loan %llu\n",
              static_cast<unsigned long long>(commit_at), static_cast<unsigned long long>(first_req),
              static_cast<unsigned long long>(first_loan));
  std::printf("b1_settled: command at T-66 of each exchange from the commit to the first REQ:%s\n",
              samples.c_str());
  bench.require(commit_at != 0, "BORROW_CFG never committed");
  bench.require(first_req && first_req > commit_at && first_req <= commit_at + kCapTickCycles,
                "no REQ at the first exchange after the commit");
  bench.require(first_loan && first_loan <= first_req + kExchangeReq + 2,
                "loan not in force from the cap tick of the first REQ");
  if (!first_loan) return bench.finish();
  bench.require(borrower.leases().lease().in_sum() == request, "first loan not the full request");
  bench.run(first_loan + us(300) - bench.cycle);

  // Block averages from 300 us after the first loan
  BlockAverages averages;
  averages.run(bench, borrower, effective, blocks, first_loan, "b1_settled");
  const double worst_block = averages.worst_block, worst_sliding = averages.worst_sliding;
  const int worst_span = averages.worst_span;
  cap_trace.report("b1_settled");
  std::printf("b1_settled: %llu leases over %.0f us from the first loan, %llu without the full loan "
              "(first at %llu), E %u..%u mW, telemetry budget %u..%u mW\n",
              static_cast<unsigned long long>(leases), (bench.cycle - first_loan) / 400.0,
              static_cast<unsigned long long>(leases_short),
              static_cast<unsigned long long>(first_short), e_min, e_max, tel_min, tel_max);
  bench.metric("b1_settled_power_error", 100.0 * worst_block, "%", "<=3");
  bench.metric("b1_settled_pstate_span", worst_span, "pstates", "<=1");
  bench.metric("b1_settled_sliding_error", 100.0 * worst_sliding, "%", "info");
  bench.metric("b1_settled_leases_without_loan", static_cast<double>(leases_short), "count", "0");
  bench.require(worst_block <= 0.03, "100 us block average outside 3% of E");
  bench.require(worst_span <= 1, "command wider than one P-state in a 100 us block");
  bench.require(leases_short == 0, "a lease without the full loan after the first");
  bench.require(e_min == effective && e_max == effective, "effective budget not steady at A + R");
  bench.require(tel_min == effective && tel_max == effective, "telemetry budget not steady at A + R");
  return bench.finish();
}

// A borrower whose need stays above A + R, capped before and after its loan, beside an idle lender.
// The cap target is measured on E from 300 us after the first lease with a loan, in 100 us blocks.
int test_borrow_cap_target(Bench &bench, bool trace) {
  borrow_setup(bench);
  const uint32_t alloc = 38000, request = 3000;
  const int blocks = 10;
  Lane &lender = bench.lane(0), &borrower = bench.lane(1);
  steady_cluster(lender, 0.05);
  lender.send_budget(30000);
  borrow_config(lender, ALB_LEND_EN | ALB_BORROW_EAST_EN, 0, 0, 1000, 4000);
  busy_cluster(borrower, 1.0);
  borrower.send_budget(alloc);
  for (int n = 2; n < kInstances; n++) {
    busy_cluster(bench.lane(n), 0.6);
    bench.lane(n).send_budget(22000);
  }

  // Capped at A first, borrowing off
  bench.run(bench.first_sync + us(500));
  double need_low = steady_need(borrower, 14), need_top = steady_need(borrower, 15);
  std::printf("cap_target: A %u, R %u, steady need P14 %.0f P15 %.0f mW, average at A %.0f mW, "
              "command P%d %s\n",
              alloc, request, need_low, need_top, borrower.power_avg_100us(), borrower.cmd(),
              reason_name(borrower.reason()).c_str());
  bench.require(borrower.reason() == ALB_RSN_CAP || borrower.cmd() < 15, "borrower not capped at A");
  bench.require(need_top > (alloc + request) * 1.05, "need at P15 not clearly above A + R");
  borrow_config(borrower, ALB_BORROW_EN | ALB_BORROW_WEST_EN, request, 500, 0, 0);

  uint64_t first_loan = 0;
  uint32_t e_min = 0xFFFFF, e_max = 0;
  uint64_t ticks_capped = 0, ticks = 0;
  CapTrace cap_trace;
  cap_trace.n = 1;
  cap_trace.start = ~0ull;
  cap_trace.print = trace;
  bench.before = [&](uint64_t cycle) {
    if (!first_loan && borrower.leases().lease().in_sum()) {
      first_loan = cycle;
      cap_trace.start = cycle;
    }
    uint64_t before_records = cap_trace.records;
    cap_trace.sample(bench);
    if (first_loan && cap_trace.records != before_records) {
      Telemetry t = unpack_telemetry(bench.out[1].tel_words);
      e_min = std::min(e_min, t.budget);
      e_max = std::max(e_max, t.budget);
      ticks++;
      if (t.reason == ALB_RSN_CAP) ticks_capped++;
    }
  };
  bench.run_until([&] { return first_loan != 0; }, us(100));
  bench.require(first_loan != 0, "no loan within 100 us of enabling borrowing");
  if (!first_loan) return bench.finish();
  bench.run(first_loan + us(300) - bench.cycle);

  // Block averages of the plant power from 300 us after the first loan
  const uint32_t effective = alloc + request;
  BlockAverages averages;
  averages.run(bench, borrower, effective, blocks, first_loan, "cap_target");
  const double worst_block = averages.worst_block, worst_sliding = averages.worst_sliding;
  const double lowest = averages.lowest, highest = averages.highest;
  const int worst_span = averages.worst_span;
  cap_trace.report("cap_target");
  std::printf("cap_target: E %u..%u mW over %llu decisions from the first loan, %llu with reason CAP\n",
              e_min, e_max, static_cast<unsigned long long>(ticks),
              static_cast<unsigned long long>(ticks_capped));
  bench.metric("cap_target_power_error", 100.0 * worst_block, "%", "<=3");
  bench.metric("cap_target_pstate_span", worst_span, "pstates", "<=1");
  bench.metric("cap_target_sliding_error", 100.0 * worst_sliding, "%", "info");
  bench.metric("cap_target_block_low", lowest, "mW", "info");
  bench.metric("cap_target_block_high", highest, "mW", "info");
  bench.require(worst_block <= 0.03, "100 us block average outside 3% of E");
  bench.require(worst_span <= 1, "command wider than one P-state in a 100 us block");
  bench.require(e_min == effective && e_max == effective, "effective budget not steady at A + R");
  bench.require(ticks_capped > 0, "borrower never capped after its loan");
  return bench.finish();
}

// The lender's load steps up: it stops lending and holds its own budget
int test_borrow_lender_step(Bench &bench) {
  borrow_setup(bench);
  Lane &lender = bench.lane(1), &borrower = bench.lane(2);
  const uint32_t lender_budget = 20000;
  steady_cluster(lender, 0.05);
  lender.send_budget(lender_budget);
  borrow_config(lender, ALB_LEND_EN | ALB_BORROW_EAST_EN, 0, 0, 1500, 4000);
  busy_cluster(borrower, 1.0);
  borrower.send_budget(18000);
  borrow_config(borrower, ALB_BORROW_EN | ALB_BORROW_WEST_EN, 3000, 500, 0, 0);
  bench.run(bench.first_sync + us(300));
  bench.require(lender.leases().lease().out_sum() > 0, "lender not lending before the step");

  uint64_t step = bench.cycle;
  busy_cluster(lender, 1.0);

  // Lender's exchange values, read shortly before each T-66
  // The reads complete by T-72, so a 1 us window that closes in the last few cycles before T-66 is
  // not in them. They serve the printout only.
  struct Sample {
    bool read = false;
    uint32_t live = 0, p10 = 0, p100 = 0, alloc = 0;
  } sample;
  uint64_t last_lease = lender.leases().lease_start(), first_cap = 0;
  int exchange = 0;
  auto follow = [&](uint64_t cycle) {
    if (!first_cap && lender.reason() == ALB_RSN_CAP) first_cap = cycle;
    if (lender.aligned() && cycle > lender.restart() &&
        (cycle - lender.restart()) % kCapTickCycles == kCapTickCycles - kExchangeSample - 14) {
      lender.read(ALB_LIVE, [&sample](uint32_t data, bool, uint64_t) { sample.live = data; });
      lender.read(ALB_POWER_10US, [&sample](uint32_t data, bool, uint64_t) { sample.p10 = data; });
      lender.read(ALB_POWER_100US, [&sample](uint32_t data, bool, uint64_t) { sample.p100 = data; });
      lender.read(ALB_BUDGET_ACT, [&sample](uint32_t data, bool, uint64_t) {
        sample.alloc = data;
        sample.read = true;
      });
    }
    if (lender.leases().lease_start() == last_lease) return;
    last_lease = lender.leases().lease_start();
    if (last_lease >= step + kExchangeSample) exchange++;
    if (!sample.read) {
      std::printf("lender_step: lease from %.1f us after the step, exchange values not read; "
                  "G_out %u\n",
                  (last_lease - step) / 400.0, lender.leases().lease().out_sum());
      return;
    }
    sample.read = false;
    int reason = (sample.live >> ALB_LIVE_REASON_SHIFT) & 15;
    int64_t surplus = static_cast<int64_t>(sample.alloc) - std::max(sample.p10, sample.p100) - 1500;
    surplus = reason == ALB_RSN_CAP ? 0 : std::clamp<int64_t>(surplus, 0, 4000);
    std::printf("lender_step: exchange %d, lease from %.1f us after the step: before T-66 command "
                "P%u %s, ceiling P%u, P10 %u, P100 %u, A %u, surplus %lld; G_out %u\n",
                exchange, (last_lease - step) / 400.0, sample.live & 15, reason_name(reason).c_str(),
                (sample.live >> ALB_LIVE_CAP_CEIL_SHIFT) & 15, sample.p10, sample.p100, sample.alloc,
                static_cast<long long>(surplus), lender.leases().lease().out_sum());
  };
  bench.before = follow;
  uint64_t stopped = 0;
  bench.run_until([&] {
    if (lender.leases().lease_start() > step && lender.leases().lease().out_sum() == 0) stopped = bench.cycle;
    return stopped != 0;
  }, us(200));
  bench.before = nullptr;
  if (stopped) follow(bench.cycle);
  bench.metric("lender_step_exchanges_to_stop", stopped ? exchange : -1, "exchanges", "info");
  std::string ramp;
  for (const auto &change : lender.cmd_trace)
    if (change.first >= step && change.first <= stopped)
      ramp += " P" + std::to_string(change.second) + " at " +
              std::to_string(static_cast<int>((change.first - step) / 400.0)) + " us";
  std::printf("lender_step: first lease with G_out 0 at %.1f us after the step, first CAP command "
              "at %.1f us; command after the step:%s\n",
              stopped ? (lender.leases().lease_start() - step) / 400.0 : -1.0, first_cap ? (first_cap - step) / 400.0 : -1.0,
              ramp.c_str());
  if (!stopped)
    std::printf("lender_step: still lending %u mW\n", lender.leases().lease().out_sum());
  bench.require(stopped != 0, "lender still lending 200 us after its load step");
  uint32_t lent_after = 0;
  bench.run(us(300));
  uint64_t window = bench.cycle;
  double worst = 0;
  while (bench.cycle < window + us(600)) {
    bench.run(kWindowCycles);
    lent_after = std::max(lent_after, lender.leases().lease().out_sum());
    worst = std::max(worst, std::fabs(lender.power_avg_100us() - lender_budget) / lender_budget);
  }
  bench.metric("lender_step_power_error", 100.0 * worst, "%", "<=3");
  bench.require(lent_after == 0, "lender lent again while loaded");
  bench.require(worst <= 0.03, "loaded lender outside 3% of its own budget");
  return bench.finish();
}

// Both neighbours ask one lender
int test_borrow_two_ask(Bench &bench) {
  borrow_setup(bench);
  Lane &lender = bench.lane(1);
  steady_cluster(lender, 0.05);
  lender.send_budget(30000);
  borrow_config(lender, ALB_LEND_EN | kBothSides, 0, 0, 1000, 5000);
  for (int n : {0, 2}) {
    busy_cluster(bench.lane(n), 1.0);
    bench.lane(n).send_budget(17000);
    borrow_config(bench.lane(n), ALB_BORROW_EN | kBothSides, n == 0 ? 3000 : 2000, 500, 0, 0);
  }
  steady_cluster(bench.lane(3), 0.3);
  bench.lane(3).send_budget(25000);
  // The lease tracker fails a GRANT above floor(LEND_MAX/2) when both sides asked
  uint64_t both = 0;
  bench.before = [&](uint64_t) {
    const Lease &l = lender.leases().lease();
    if (lender.leases().lease_start() + 1 == bench.cycle && l.out[0] && l.out[1]) both++;
  };
  bench.run(bench.first_sync + us(600));
  bench.metric("two_ask_leases_to_both", static_cast<double>(both), "count", ">0");
  bench.require(both > 10, "lender never lent to both sides");
  return bench.finish();
}

// Every instance capped: requests only, nothing granted
int test_borrow_all_capped(Bench &bench) {
  borrow_setup(bench);
  for (int n = 0; n < kInstances; n++) {
    busy_cluster(bench.lane(n), 1.0);
    bench.lane(n).send_budget(16000 + 1000 * n);
    borrow_config(bench.lane(n), ALB_BORROW_EN | ALB_LEND_EN | kBothSides, 2000, 500, 500, 4000);
  }
  // Clusters climb from P2 and lend on the way up, so count from 300 us on
  bench.run(bench.first_sync + us(300));
  uint64_t requests = 0, grants = 0;
  for (int n = 0; n < kInstances; n++) {
    requests -= bench.lane(n).leases().requests_sent;
    grants -= bench.lane(n).leases().grants_sent;
  }
  bench.run(us(300));
  for (int n = 0; n < kInstances; n++) {
    requests += bench.lane(n).leases().requests_sent;
    grants += bench.lane(n).leases().grants_sent;
  }
  bench.metric("all_capped_requests", static_cast<double>(requests), "count", ">0");
  bench.metric("all_capped_grants", static_cast<double>(grants), "count", "0");
  bench.require(requests > 0 && grants == 0, "a capped instance granted, or none asked");
  return bench.finish();
}

// Chain of two lenders and two borrowers: 0 borrows from 1, 2 from 1 and 3
void borrow_chain(Bench &bench) {
  borrow_setup(bench);
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    if (n % 2) {
      steady_cluster(lane, 0.05);
      lane.send_budget(30000);
      borrow_config(lane, ALB_LEND_EN | kBothSides, 0, 0, 1000, 6000);
    } else {
      busy_cluster(lane, 1.0);
      lane.send_budget(17000);
      borrow_config(lane, ALB_BORROW_EN | kBothSides, 2500, 500, 0, 0);
    }
  }
}

// Resets one instance from start to end (exclusive); a sync on the grid realigns it later
void reset_window(Bench &bench, int n, uint64_t start, uint64_t end, uint32_t budget, bool lender) {
  auto previous = bench.before;
  bench.before = [&bench, n, start, end, budget, lender, previous](uint64_t cycle) {
    if (previous) previous(cycle);
    Lane &lane = bench.lane(n);
    if (cycle == start) lane.assert_reset(static_cast<int>(end - start));
    if (cycle == end + 10) {
      int sides = n == 0 ? ALB_BORROW_EAST_EN : n == 3 ? ALB_BORROW_WEST_EN : kBothSides;
      if (lender) {
        lane.send_budget(budget);
        borrow_config(lane, ALB_LEND_EN | sides, 0, 0, 1000, 6000);
      } else {
        lane.send_budget(budget);
        borrow_config(lane, ALB_BORROW_EN | sides, 2500, 500, 0, 0);
      }
    }
  };
}

// Each instance reset alone in mid-lease, each reset ending in the cycle a message reaches it
int test_borrow_reset_each(Bench &bench, int delay) {
  borrow_chain(bench);
  bench.sync_interval = 0;
  const uint64_t tick = kCapTickCycles;
  auto at = [&](int k) { return bench.first_sync + tick * static_cast<uint64_t>(k); };
  std::vector<uint64_t> syncs;
  // 1: lender reset after its GRANT, up to a REQ of the next exchange (first bounded case)
  reset_window(bench, 1, at(20) - 40, at(21) - kExchangeReq + delay, 30000, true);
  // 0: borrower reset after its REQ, up to the lender's GRANT
  reset_window(bench, 0, at(30) - 60, at(30) - kExchangeGrant + delay, 17000, false);
  // 2: borrower between two lenders, GRANTs from both sides in its first cycle
  reset_window(bench, 2, at(40) - 60, at(40) - kExchangeGrant + delay, 17000, false);
  // 3: lender reset mid-lease, up to the REQ of the next exchange
  reset_window(bench, 3, at(49) + 1500, at(50) - kExchangeReq + delay, 30000, true);
  for (int k : {24, 34, 44, 54}) syncs.push_back(at(k));
  bench.extra_syncs = syncs;
  bench.run(at(62));
  uint64_t lost = 0;
  for (int n = 0; n < kInstances; n++) lost += bench.lane(n).leases().lost.size();
  bench.metric("reset_each_lost_grants", static_cast<double>(lost), "count", ">=1");
  bench.require(lost >= 1, "no lender reset after its GRANT");
  bench.require(bench.boundaries_lost_grant >= 1, "bounded case of a lost grant never seen at a boundary");
  return bench.finish();
}

// One instance reset and realigned by a sync on the grid, then a FREE_START instance
int test_borrow_realign(Bench &bench) {
  borrow_setup(bench);
  bench.sync_interval = 0;
  auto at = [&](int k) { return bench.first_sync + kCapTickCycles * static_cast<uint64_t>(k); };
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    if (n == 0 || n == 2) {
      steady_cluster(lane, 0.05);
      lane.send_budget(30000);
      borrow_config(lane, ALB_LEND_EN | (n == 0 ? ALB_BORROW_EAST_EN : kBothSides), 0, 0, 1000, 6000);
    } else {
      busy_cluster(lane, 1.0);
      lane.send_budget(17000);
      borrow_config(lane, ALB_BORROW_EN | (n == 3 ? ALB_BORROW_WEST_EN : kBothSides), 2500, 500, 0, 0);
    }
  }
  bench.extra_syncs = {at(16)};
  reset_window(bench, 2, at(10) + 1000, at(10) + 3000, 30000, true);
  bool both_before = false, both_after = false;
  uint64_t free_exchanges = 0;
  auto previous = bench.before;
  bench.before = [&](uint64_t cycle) {
    if (previous) previous(cycle);
    const Lease &l = bench.lane(2).leases().lease();
    if (l.out[0] && l.out[1] && cycle < at(10)) both_before = true;
    if (l.out[0] && l.out[1] && cycle > at(17)) both_after = true;
    // FREE_START after a reset with no sync to follow
    Lane &first = bench.lane(0);
    if (cycle == at(22)) first.assert_reset(20);
    if (cycle == at(22) + 40) {
      first.write(ALB_CTRL, ALB_CTRL_FREE_START);
      free_exchanges = first.leases().exchanges;
    }
  };
  bench.run(at(30));
  uint64_t drops = bench.lane(2).leases().drops(0) + bench.lane(2).leases().drops(1);
  bench.metric("realign_drops_while_unaligned", static_cast<double>(drops), "count", "info");
  bench.require(both_before, "middle lender never lent on both links before its reset");
  bench.require(both_after, "lending on both links did not resume after the realigning sync");
  bench.require(bench.lane(0).aligned() && !bench.lane(0).synced(), "FREE_START instance not aligned by FREE_START");
  bench.require(bench.lane(0).leases().exchanges == free_exchanges, "FREE_START instance ran an exchange");
  int status = bench.finish();
  uint64_t link_err = bench.lane(2).model_tally().link_err_records;
  bench.metric("realign_link_err_records", static_cast<double>(link_err), "count", "<=2");
  if (status == 0 && (link_err == 0 || link_err > 2)) {
    std::printf("TEST FAILED: LINK_ERR logged %llu times for one run of drops\n",
                static_cast<unsigned long long>(link_err));
    return 1;
  }
  return status;
}

// A restarting sync during an exchange and one at a cap tick that is not a period boundary
int test_borrow_resync(Bench &bench) {
  borrow_chain(bench);
  bench.sync_interval = 0;
  for (int n = 0; n < kInstances; n++) bench.lane(n).write_cfg(ALB_PERIOD, 3);
  uint64_t first = bench.first_sync + 10 * kCapTickCycles - 40;
  uint64_t second = first + 5 * kCapTickCycles;
  bench.extra_syncs = {first, second};
  uint64_t empty_at_sync = 0, loans_after = 0;
  bench.before = [&](uint64_t cycle) {
    for (int n = 0; n < kInstances; n++) {
      const LeaseTracker &t = bench.lane(n).leases();
      if ((cycle == first + 1 || cycle == second + 1) && t.lease().in_sum() == 0 && t.lease().out_sum() == 0)
        empty_at_sync++;
      if (cycle > second + kCapTickCycles && t.lease_start() + 1 == cycle && t.lease().in_sum()) loans_after++;
    }
  };
  bench.run(second + 10 * kCapTickCycles);
  bench.metric("resync_leases_ended", static_cast<double>(empty_at_sync), "count", "8");
  bench.require(empty_at_sync == 2 * kInstances, "a lease survived a restarting sync");
  bench.require(loans_after > 0, "no loan after the restarting syncs");
  return bench.finish();
}

// Both bounded cases of conservation
int test_borrow_b3(Bench &bench) {
  borrow_setup(bench);
  bench.sync_interval = 0;
  auto at = [&](int k) { return bench.first_sync + kCapTickCycles * static_cast<uint64_t>(k); };
  Lane &lender = bench.lane(0), &borrower = bench.lane(1);
  steady_cluster(lender, 0.05);
  lender.write_cfg(ALB_PERIOD, 1);
  lender.send_budget(30000);
  borrow_config(lender, ALB_LEND_EN | ALB_BORROW_EAST_EN, 0, 0, 1000, 4000);
  busy_cluster(borrower, 1.0);
  borrower.send_budget(17000);
  borrow_config(borrower, ALB_BORROW_EN | ALB_BORROW_WEST_EN, 3000, 500, 0, 0);
  for (int n = 2; n < kInstances; n++) {
    busy_cluster(bench.lane(n), 0.6);
    bench.lane(n).send_budget(22000);
  }
  // Lender reset after its GRANT, realigned by a sync on the grid
  reset_window(bench, 0, at(12) - 30, at(12) + 200, 30000, true);
  bench.extra_syncs = {at(16)};
  auto previous = bench.before;
  bench.before = [&](uint64_t cycle) {
    if (previous) previous(cycle);
    // Allocation lowered below G_out at the cap tick that starts a lease, then inside one
    if (cycle == at(24) - 10) lender.send_budget(1000);
    if (cycle == at(26)) lender.send_budget(30000);
    if (cycle == at(29) + 1500) lender.send_budget(1500);
    if (cycle == at(31)) lender.send_budget(30000);
  };
  bench.run(at(34));
  bench.metric("b3_boundaries_lost_grant", static_cast<double>(bench.boundaries_lost_grant), "count", ">=1");
  bench.metric("b3_boundaries_low_allocation", static_cast<double>(bench.boundaries_low_alloc), "count", ">=1");
  bench.require(bench.boundaries_lost_grant >= 1, "lender reset after GRANT not seen at a boundary");
  bench.require(bench.boundaries_low_alloc >= 1, "allocation below G_out not seen at a boundary");
  return bench.finish();
}

// A partial lender over a long run: LEASE and LINK_ERR alone never overflow the log
int test_borrow_b4(Bench &bench) {
  borrow_setup(bench);
  Lane &lender = bench.lane(1);
  const uint32_t lender_budget = 20000;
  Activity::Settings settings;
  settings.phases = false;
  settings.jitter = 0.08;
  lender.activity.configure(settings);
  lender.activity.set_level(0.3, 120);
  lender.send_budget(lender_budget);
  for (int n : {0, 2}) {
    busy_cluster(bench.lane(n), 1.0);
    bench.lane(n).send_budget(17000);
    borrow_config(bench.lane(n), ALB_BORROW_EN | kBothSides, 3000, 500, 0, 0);
  }
  bench.run(bench.first_sync + us(200));

  // Margin that leaves a surplus of about 2 W, below the 3 W asked for
  double power = lender.power_avg_100us();
  uint32_t margin = static_cast<uint32_t>(std::max(0.0, lender_budget - power - 2000));
  borrow_config(lender, ALB_LEND_EN | kBothSides, 0, 0, margin, 6000);
  std::printf("b4: lender at %.0f mW, LEND_MARGIN %u\n", power, margin);
  uint32_t drops = 0;
  bench.run(us(3000));
  lender.read(ALB_EVT_COUNT, [&drops](uint32_t data, bool, uint64_t) { drops = data >> 16; });
  bench.run(10);
  int status = bench.finish();
  uint64_t lease_records = lender.model_tally().lease_records;
  bench.metric("b4_lender_grants", static_cast<double>(lender.leases().grants_sent), "count", "info");
  bench.metric("b4_lease_records", static_cast<double>(lease_records), "count", "info");
  bench.metric("b4_event_drops", drops, "count", "0");
  if (status == 0 && (drops != 0 || lender.leases().granted_max >= 3000 || lender.leases().granted_max == 0)) {
    std::printf("TEST FAILED: %u events dropped, largest grant %u\n", drops, lender.leases().granted_max);
    return 1;
  }
  return status;
}

// Lenders that must grant 0: no budget written, and CAP_CFG.EN clear
int test_borrow_b5(Bench &bench) {
  borrow_setup(bench);
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    if (n % 2) {
      steady_cluster(lane, 0.05);
      if (n == 3) {
        lane.send_budget(30000);
        lane.write_cfg(ALB_CAP_CFG, 0x40);
      }
      borrow_config(lane, ALB_LEND_EN | kBothSides, 0, 0, 0, 6000);
    } else {
      busy_cluster(lane, 1.0);
      lane.send_budget(17000);
      borrow_config(lane, ALB_BORROW_EN | kBothSides, 2500, 500, 0, 0);
    }
  }
  bench.run(bench.first_sync + us(400));
  for (int n : {1, 3}) {
    const LeaseTracker &t = bench.lane(n).leases();
    bench.metric(("b5_grants_inst" + std::to_string(n)).c_str(), static_cast<double>(t.grants_sent), "count", ">0");
    bench.require(t.grants_sent > 0, "lender answered no REQ");
    bench.require(t.granted_max == 0, "lender without a written budget or cap granted above 0");
  }
  return bench.finish();
}

// Batch launches from idle, each behind a level hint, so that droop entries at launches can be
// counted with HINT_EN set and clear on the same seed. The figure is measured, not a target.
// Each instance is reset once, so the counters read at the end cover the time since then.
int test_hint_launch(Bench &bench) {
  bench.sync_interval = 16 * kGridCycles;  // realigns a reset instance within 40 us
  common_setup(bench);
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    lane.enable_background_apb(true);
    lane.send_budget(60000);
    MarginMonitors::Settings margins;
    margins.step_gain = 18.0;
    lane.margins.configure(margins);
    Activity::Settings activity;
    activity.idle_min = 1000;
    activity.idle_max = 4000;
    activity.launch_min = 16;
    activity.launch_max = 64;
    activity.compute_min = 0.8;
    activity.compute_min_cycles = 3000;
    activity.compute_max_cycles = 10000;
    activity.drain_min = 400;
    activity.drain_max = 800;
    lane.activity.configure(activity);
  }
  // One reset of each instance in mid-traffic, at its own time, while its hints keep coming
  bench.before = [&bench](uint64_t cycle) {
    for (int n = 0; n < kInstances; n++) {
      if (cycle == us(300 + 150 * n)) bench.lane(n).assert_reset(5 + 3 * n);
      if (cycle == us(300 + 150 * n) + 20) bench.configure_hints(bench.lane(n));
    }
  };
  bench.run(us(1000));
  return bench.finish();
}

// Energy of a fixed inference workload with Vmin trim enabled or not on the same seed: compute
// phases of 500 us to 1 ms between idle spells of 20 to 100 us. Instances 0 and 1 run uncapped and 2
// and 3 under a binding cap, all warm. Energy and the mean trimmed VID per settled P-state are
// measured figures, not targets.
int test_trim_energy(Bench &bench, const std::string &mode) {
  if (mode != "on" && mode != "off") {
    std::printf("TEST FAILED: +trim must be on or off\n");
    return 2;
  }
  bool trim_on = mode == "on";
  bench.sync_interval = 64 * kGridCycles * 4;
  common_setup(bench);
  const uint32_t budgets[kInstances] = {60000, 60000, 22000, 17000};
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    lane.send_budget(budgets[n]);
    lane.thermal.set_junction(60);
    lane.thermal.set_sink(55);
    Activity::Settings activity;
    activity.idle_min = 8000;
    activity.idle_max = 40000;
    activity.compute_min_cycles = 200000;
    activity.compute_max_cycles = 400000;
    lane.activity.configure(activity);
    // TRIM_CFG keeps its reset fields but for TRIM_EN. With trim off no trim register is
    // written, as after reset.
    bench.configure_trims(lane, trim_on ? ALB_TRIM_CFG_RESET | ALB_TRIM_EN : 0, ALB_TRIM_CFG2_RESET);
  }
  const double run_us = 4000;
  bench.run(us(run_us));

  // Figures up to here, before the log drain
  std::printf("trim: Vmin trim %s, %.0f us of phased inference load, budgets %u %u %u %u mW\n",
              trim_on ? "enabled" : "disabled", run_us, budgets[0], budgets[1], budgets[2], budgets[3]);
  double energy = 0;
  TrimStats all;
  for (int n = 0; n < kInstances; n++) {
    const TrimStats &t = bench.lane(n).trim;
    energy += t.energy_pj;
    std::printf("trim: inst %d energy %.3f mJ, mean power %.1f mW\n", n, t.energy_pj * 1e-9,
                t.energy_pj / (bench.cycle * kCycleNs));
    bench.metric(("trim_energy_inst" + std::to_string(n)).c_str(), t.energy_pj * 1e-9, "mJ",
                 "measured");

    // Mean trim and mean rail below the table over the cycles settled at P2 to P15
    double active = 0, trimmed = 0, rail = 0;
    for (int k = 2; k < kPstates; k++) {
      double table = bench.lane(n).active().pstate[k].vid * static_cast<double>(t.cycles[k]);
      active += t.cycles[k];
      trimmed += table - t.trimmed_vid[k];
      rail += table - t.rail_vid[k];
    }
    if (active > 0)
      std::printf("trim: inst %d at P2 to P15 mean trim %.2f steps, mean rail %.2f steps below the "
                  "table\n",
                  n, trimmed / active, rail / active);
    for (int k = 0; k < kPstates; k++) {
      all.cycles[k] += t.cycles[k];
      all.trimmed_vid[k] += t.trimmed_vid[k];
      all.rail_vid[k] += t.rail_vid[k];
    }
  }
  bench.metric("trim_energy_total", energy * 1e-9, "mJ", "measured");
  uint64_t settled = 0;
  for (int k = 0; k < kPstates; k++) settled += all.cycles[k];
  for (int k = 0; k < kPstates; k++) {
    if (all.cycles[k] == 0) continue;
    double trimmed = all.trimmed_vid[k] / all.cycles[k];
    std::printf("trim: P%-2d %5.1f%% of settled cycles, table VID %d, mean trimmed VID %.2f, mean "
                "rail VID %.2f\n",
                k, 100.0 * all.cycles[k] / settled, bench.lane(0).active().pstate[k].vid, trimmed,
                all.rail_vid[k] / all.cycles[k]);
    bench.metric(("trim_mean_vid_p" + std::to_string(k)).c_str(), trimmed, "VID", "measured");
  }
  if (trim_on) bench.read_trims();
  return bench.finish();
}

// Visit counters over 1,500 us of phased inference load at PERIOD 1, with VISIT_EN set on every
// instance and budgets from uncapped to tightly capped. After the run each instance swaps, and
// every entry of its held bank is read through VISIT_DATA and compared with the count that the
// model accumulated at that index. The number of distinct states visited per instance is a
// measured figure, not a target.
int test_visit_counts(Bench &bench) {
  bench.sync_interval = 400 * kGridCycles;
  common_setup(bench);
  const uint32_t budgets[kInstances] = {60000, 30000, 22000, 17000};
  const double junctions[kInstances] = {45, 60, 75, 90};
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    lane.write_cfg(ALB_PERIOD, 1);
    lane.write_cfg(ALB_VISIT_CFG, ALB_VISIT_EN);
    lane.commit();
    lane.send_budget(budgets[n]);
    lane.thermal.set_junction(junctions[n]);
    lane.thermal.set_sink(junctions[n] - 5);
    Activity::Settings activity;
    activity.idle_min = 1000;
    activity.idle_max = 8000;
    activity.compute_min = 0.3;
    activity.compute_min_cycles = 4000;
    activity.compute_max_cycles = 40000;
    lane.activity.configure(activity);
  }
  const double run_us = 1500;
  bench.run(bench.first_sync + us(run_us));

  // Swap at the next period boundary and wait for the epoch to reach the readout
  std::vector<char> ready(kInstances, 0);
  for (int n = 0; n < kInstances; n++) bench.lane(n).write(ALB_VISIT_CTRL, ALB_VISIT_SWAP);
  for (int poll = 0; poll < 100; poll++) {
    for (int n = 0; n < kInstances; n++) {
      if (ready[n]) continue;
      char *flag = &ready[n];
      Lane &lane = bench.lane(n);
      lane.read(ALB_VISIT_STATUS, [flag, &lane](uint32_t data, bool error, uint64_t at) {
        if (error) lane.fail(at, "PSLVERR on VISIT_STATUS");
        if (data & ALB_VISIT_ST_EPOCH_READY) *flag = 1;
      });
    }
    bench.run(30);
  }
  for (int n = 0; n < kInstances; n++) bench.require(ready[n], "swap not taken within 3,000 cycles");

  // Expected counts from the model's held bank, then every entry read from VISIT_DATA
  struct Readout {
    std::vector<uint32_t> expected, read;
    uint32_t counted = 0;
    unsigned errors = 0;
    unsigned done = 0;
  };
  auto readouts = std::make_shared<std::vector<Readout>>(kInstances);
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    Readout &r = (*readouts)[n];
    const alb::VisitModel &model = lane.model().visit();
    r.expected.resize(alb::kVisitEntries);
    r.read.assign(alb::kVisitEntries, 0);
    for (unsigned i = 0; i < alb::kVisitEntries; i++)
      r.expected[i] = alb::visit_decode(model.word(model.readout(), i)).count;
    lane.read(ALB_VISIT_COUNTED, [&r](uint32_t data, bool, uint64_t) { r.counted = data; });
    lane.write(ALB_VISIT_ADDR, 0);
    for (unsigned i = 0; i < alb::kVisitEntries; i++) {
      lane.read(ALB_VISIT_DATA, [&r, i](uint32_t data, bool error, uint64_t) {
        r.read[i] = data;
        r.errors += error;
        r.done++;
      });
    }
  }
  auto idle = [&bench] {
    for (int n = 0; n < kInstances; n++)
      if (!bench.lane(n).apb_idle()) return false;
    return true;
  };
  bench.require(bench.run_until(idle, 4 * alb::kVisitEntries + 200), "held bank reads did not finish");

  uint64_t states_all = 0;
  for (int n = 0; n < kInstances; n++) {
    const Readout &r = (*readouts)[n];
    unsigned states = 0, mismatches = 0;
    uint64_t sum = 0, expected_sum = 0;
    for (unsigned i = 0; i < alb::kVisitEntries; i++) {
      if (r.read[i] != r.expected[i] && mismatches++ < 4)
        std::printf("visit: inst %d entry %u read %u, model %u\n", n, i, r.read[i], r.expected[i]);
      states += r.read[i] != 0;
      sum += r.read[i];
      expected_sum += r.expected[i];
    }
    states_all += states;
    std::printf("visit: inst %d budget %u mW, %u entries read (%u PSLVERR), %llu visits in %u states, "
                "VISIT_COUNTED %u, model %llu, %u entries differ\n",
                n, budgets[n], r.done, r.errors, static_cast<unsigned long long>(sum), states,
                r.counted, static_cast<unsigned long long>(expected_sum), mismatches);
    bench.metric(("visit_states_inst" + std::to_string(n)).c_str(), states, "states", "measured");
    bench.metric(("visit_counted_inst" + std::to_string(n)).c_str(), static_cast<double>(sum), "visits",
                 "info");
    bench.require(r.done == alb::kVisitEntries && r.errors == 0, "held bank not read in full");
    bench.require(mismatches == 0, "held bank count differs from the model");
    bench.require(sum == r.counted, "entries do not add up to VISIT_COUNTED");
    bench.require(states > 1, "fewer than two states visited");
  }
  bench.metric("visit_states_total", static_cast<double>(states_all), "states", "measured");
  return bench.finish();
}

int test_soak(Bench &bench, uint64_t cycles) {
  bench.sync_interval = 64 * kGridCycles * 4;
  common_setup(bench);
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    lane.enable_background_apb(true);
    lane.enable_est_reads(n == 0);
    lane.set_tel_ready_rate(0.8);
    lane.regulator.configure({4, 3, 12, n == 3, 0.2});
    Fll::Settings fll;
    fll.drop_lock_rate = n == 2 ? 0.05 : 0;
    lane.fll.configure(fll);
  }
  bench.before = [&bench](uint64_t cycle) {
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = bench.lane(n);
      if (lane.rng()() % 211 == 0) lane.margins.force(static_cast<int>(lane.rng()() % 4), static_cast<int>(lane.rng()() % 26), 1 + static_cast<int>(lane.rng()() % 20));
      if (cycle % 50000 == static_cast<uint64_t>(n) * 9000) lane.set_brake(true);
      if (cycle % 50000 == static_cast<uint64_t>(n) * 9000 + 500) lane.set_brake(false);
    }
  };
  bench.run(cycles);
  return bench.finish();
}


// CAP STEP CAMPAIGN

// Budget and load steps on fixed seeds. Each campaign lane starts from reset and then takes two
// pairs of steps 10 to 200 us apart. Every later stretch with one budget in force and one activity
// level that lasts 400 us or more is measured from 300 us on, if its budget is reachable.
struct CampaignSample {
  uint64_t cycle;
  double average;
  uint32_t budget;
  int level;  // index of the activity level set by the test
  double floor_need, top_need;
  int pair;           // lower P-state of the adjacent pair whose powers hold the budget, or -1
  double half_share;  // (P(b+1) - P(b)) / (20 P(b)) of that pair
  double share;       // memory-bound share of the activity
};

struct CampaignLane {
  int n = 0;
  uint64_t first_step = 0;  // the stretch before it starts from reset and is not a step
  std::vector<double> levels;  // activity levels set by the test, in order
  std::vector<CampaignSample> samples;
};

struct CampaignResult {
  int measured = 0, unreachable = 0, failed = 0;
  double worst_error = 0;
  int worst_span = 0;
  // Steps whose budget lies in a pair whose half tick share is over 3% (P1 and P2 of the reset
  // table), which the specification does not hold to 3%: measured and reported, not required
  int wide_measured = 0;
  double wide_worst = 0, wide_bound = 0;
};

// Pair of adjacent P-states whose steady powers at this level hold the budget, from the floor up,
// and its half tick share, the quantization bound of ten cap ticks at the pair's lowest budget
std::pair<int, double> budget_pair(const Lane &lane, double level, int floor_pstate, double budget) {
  for (int b = std::max(floor_pstate, 1); b < 15; b++) {
    double low = need_at(lane, level, b), high = need_at(lane, level, b + 1);
    if (budget >= low && budget < high) return {b, (high - low) / (20.0 * low)};
  }
  return {-1, 0.0};
}

void campaign_measure(Bench &bench, const CampaignLane &cl, int floor_pstate, CampaignResult &result) {
  const Lane &lane = bench.lane(cl.n);
  const uint64_t settle = us(300), hold = us(400), block = us(100);
  size_t i = 0;
  while (i < cl.samples.size()) {
    size_t j = i;
    while (j < cl.samples.size() && cl.samples[j].budget == cl.samples[i].budget &&
           cl.samples[j].level == cl.samples[i].level)
      j++;
    const CampaignSample &first = cl.samples[i];
    uint64_t start = first.cycle, end = cl.samples[j - 1].cycle;
    size_t from = i;
    i = j;
    if (end - start + kWindowCycles < hold || start < cl.first_step) continue;
    double budget = first.budget, worst = 0, lowest = 1e9, highest = 0, half_share = 0;
    int pair_low = 15, pair_high = -1;
    bool reachable = true;
    for (size_t k = from; k < j; k++) {
      const CampaignSample &sample = cl.samples[k];
      if (sample.cycle < start + settle) continue;
      reachable = reachable && budget > sample.floor_need && budget < sample.top_need;
      lowest = std::min(lowest, sample.floor_need);
      highest = std::max(highest, sample.top_need);
      worst = std::max(worst, std::fabs(sample.average - budget) / budget);
      if (sample.pair >= 0) {
        pair_low = std::min(pair_low, sample.pair);
        pair_high = std::max(pair_high, sample.pair);
        half_share = std::max(half_share, sample.half_share);
      }
    }
    int span = 0;
    for (uint64_t b = start + settle; b + block <= end + kWindowCycles; b += block) {
      int low = 15, high = 0;
      int at_start = -1;
      for (const auto &change : lane.cmd_trace) {
        if (change.first <= b) at_start = change.second;
        if (change.first > b && change.first < b + block) {
          low = std::min(low, change.second);
          high = std::max(high, change.second);
        }
      }
      if (at_start >= 0) {
        low = std::min(low, at_start);
        high = std::max(high, at_start);
      }
      span = std::max(span, high - low);
    }
    double level = cl.levels[first.level];
    char kind[48] = "";
    if (lane.activity.memory()) std::snprintf(kind, sizeof(kind), ", memory-bound share %.3f", first.share);
    if (!reachable) {
      result.unreachable++;
      std::printf("campaign inst %d from %.0f us: level %.2f budget %.0f mW not reachable (P%d %.0f "
                  "to P15 %.0f mW%s), not measured\n",
                  cl.n, start / 400.0, level, budget, floor_pstate, lowest, highest, kind);
      continue;
    }
    char pair[64] = "";
    if (pair_high >= 0)
      std::snprintf(pair, sizeof(pair), ", pair P%d/P%d half tick share %.2f%%", pair_low, pair_high + 1,
                    100.0 * half_share);
    if (half_share > 0.03) {
      // The specification does not hold such a pair to 3%: the figure is reported beside the bound,
      // and only the span is required
      result.wide_measured++;
      result.wide_worst = std::max(result.wide_worst, worst);
      result.wide_bound = std::max(result.wide_bound, half_share);
      result.worst_span = std::max(result.worst_span, span);
      if (span > 1) result.failed++;
      std::printf("campaign inst %d from %.0f us for %.0f us: level %.2f budget %.0f mW (P%d %.0f to "
                  "P15 %.0f mW%s), worst 100 us average %.2f%% from budget, span %d, not held to 3%% "
                  "by the specification%s%s\n",
                  cl.n, start / 400.0, (end - start + kWindowCycles) / 400.0, level, budget,
                  floor_pstate, lowest, highest, pair, 100.0 * worst, span, kind, span <= 1 ? "" : " MISSED");
      continue;
    }
    result.measured++;
    bool ok = worst <= 0.03 && span <= 1;
    if (!ok) result.failed++;
    result.worst_error = std::max(result.worst_error, worst);
    result.worst_span = std::max(result.worst_span, span);
    std::printf("campaign inst %d from %.0f us for %.0f us: level %.2f budget %.0f mW (P%d %.0f to "
                "P15 %.0f mW%s), worst 100 us average %.2f%% from budget, span %d%s%s\n",
                cl.n, start / 400.0, (end - start + kWindowCycles) / 400.0, level, budget,
                floor_pstate, lowest, highest, pair, 100.0 * worst, span, kind, ok ? "" : " MISSED");
  }
}

// Inference phases of 100 to 300 us at one level between idle gaps of 20 to 60 us, with their
// launch and drain ramps, under a budget inside a pair at that level. No load holds for 300 us, so
// the 3% target does not apply, and the largest excess of a 100 us average over the budget is
// reported. The model comparison, the budget taken and the launches are required.
int test_cap_idle_gap(Bench &bench) {
  bench.sync_interval = 64 * kGridCycles * 4;
  common_setup(bench);
  struct Plan {
    double level;
    int pair;
    double place;
  };
  const Plan plans[kInstances] = {{1.0, 3, 0.7}, {1.0, 6, 0.3}, {0.7, 10, 0.7}, {0.7, 3, 0.3}};
  uint32_t budget[kInstances];
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    // Low utilization edges, so that the policy asks for a raise at every level and the cap sets
    // the command
    lane.write_cfg(ALB_PERIOD, 4);
    for (int j = 0; j < 7; j++) lane.write_cfg(ALB_UTIL_EDGE(j), 100u * (j + 1));
    lane.write_cfg(ALB_UTIL_HYST, 10);
    lane.write_cfg(ALB_QOS_FLOOR, 2);
    lane.commit();
    lane.thermal.set_junction(60);
    lane.thermal.set_sink(55);
    Activity::Settings settings;
    settings.compute_min = settings.compute_max = plans[n].level;
    settings.idle_min = static_cast<int>(us(20));
    settings.idle_max = static_cast<int>(us(60));
    settings.compute_min_cycles = static_cast<int>(us(100));
    settings.compute_max_cycles = static_cast<int>(us(300));
    lane.activity.configure(settings);
    const double low = need_at(lane, plans[n].level, plans[n].pair);
    const double high = need_at(lane, plans[n].level, plans[n].pair + 1);
    budget[n] = static_cast<uint32_t>(low + plans[n].place * (high - low));
    lane.send_budget(budget[n]);
  }

  // Every 100 us average from 300 us after the budget to the end
  const uint64_t from = bench.first_sync + us(340), end = bench.first_sync + us(1540);
  bench.run(from);
  double excess[kInstances], excess_at[kInstances];
  int low_cmd[kInstances], high_cmd[kInstances];
  for (int n = 0; n < kInstances; n++) {
    excess[n] = -1.0;
    excess_at[n] = 0;
    low_cmd[n] = 15;
    high_cmd[n] = 0;
  }
  uint64_t samples = 0;
  while (bench.cycle < end) {
    bench.run(kWindowCycles);
    samples++;
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = bench.lane(n);
      const double over = (lane.power_avg_100us() - budget[n]) / budget[n];
      if (over > excess[n]) {
        excess[n] = over;
        excess_at[n] = bench.cycle / 400.0;
      }
      low_cmd[n] = std::min(low_cmd[n], lane.cmd());
      high_cmd[n] = std::max(high_cmd[n], lane.cmd());
    }
  }
  double worst = 0;
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    std::printf("idle gap inst %d: level %.2f budget %u mW in P%d/P%d, largest excess %.2f%% at %.0f us, "
                "%llu launches, commands P%d..P%d\n",
                n, plans[n].level, budget[n], plans[n].pair, plans[n].pair + 1, 100.0 * excess[n], excess_at[n],
                static_cast<unsigned long long>(lane.activity.launches()), low_cmd[n], high_cmd[n]);
    worst = std::max(worst, excess[n]);
    bench.require(lane.activity.launches() >= 3, "fewer than three launches on an instance");
    bench.require(effective_budget(lane) == budget[n], "budget not in effect at the end");
  }
  bench.metric("cap_idle_gap_excess", 100.0 * worst, "%", "info");
  bench.require(samples > 0, "no 100 us average measured");
  return bench.finish();
}

// Loads that stretch or briefly idle every window after a load step, with the budget held. The
// cluster runs without a budget until the table has learned the first load, the budget is then
// placed into the model's PRED of P8 and P9, and 400 us later the load steps while hints, droops
// or dips start. hint: a full-array hint about every 250 cycles, with HINT_EN and PSTATE_MIN 2 over
// the reset HINT_CFG committed before the step (at the reset PSTATE_MIN of 8 the hints stop once
// the command is below P8). droop: a level-1 droop of 2 to 10 cycles on one monitor about every 330
// cycles, released by the reset hysteresis and hold. dip: a gap of 70 to 90 cycles with work
// pending low and no events in every estimator window. Every 100 us average from 300 us to 900 us
// after the step is held to 3% of the budget.
//
// gap: the case of a queue that runs empty for a large share of every window. The reset
// configuration with POLICY_CFG 0x02F (POLICY_MIN 15, so the ceiling alone sets the command), a
// load of 4 events a cycle at P15 stepping to 15 at every instance, the budget midway between PRED
// of P8 and P9 as read over APB, and from the step one gap of gap_min to gap_max cycles in every
// estimator window, with work pending low and no events. Every 100 us average from 300 us to
// 600 us after the step is held to 3% of the budget.
int test_cap_stretch_load(Bench &bench, const std::string &kind, int gap_min = 0, int gap_max = 0,
                          const std::string &suffix = "") {
  bench.sync_interval = 64 * kGridCycles * 4;
  common_setup(bench);
  const bool dip = kind == "dip", gap = kind == "gap";
  double low = (dip ? 5.0 : 8.0) / 15, high = (dip ? 12.0 : 11.0) / 15;
  double duty = dip ? 0.8 : 1.0;  // dips of 80 cycles in 400 on average
  if (gap) {
    low = 4.0 / 15;
    high = 1.0;
    duty = 1.0 - 0.5 * (gap_min + gap_max) / kWindowCycles;
  }
  struct Plan {
    double from, to, place;
  };
  Plan plans[kInstances] = {{low, high, 0.5}, {low, high, 0.25}, {low, high, 0.75}, {high, dip ? 0.6 : low, 0.5}};
  if (gap)
    for (Plan &plan : plans) plan = {low, high, 0.5};
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    if (gap) {
      lane.write_cfg(ALB_POLICY_CFG, 0x02F);
    } else {
      for (int j = 0; j < 7; j++) lane.write_cfg(ALB_UTIL_EDGE(j), 100u * (j + 1));
      lane.write_cfg(ALB_UTIL_HYST, 10);
    }
    lane.commit();
    lane.thermal.set_junction(60);
    lane.thermal.set_sink(55);
    Activity::Settings settings;
    settings.phases = false;
    lane.activity.configure(settings);
    lane.activity.set_level(plans[n].from, 120);
  }

  // Budget from the learned table
  const uint64_t learned = bench.first_sync + us(500), step = learned + us(400);
  bench.run(learned);
  uint32_t budget[kInstances];
  uint32_t pred[kInstances][2] = {};
  int pred_reads = 0;
  if (gap) {
    for (int n = 0; n < kInstances; n++)
      for (int q = 0; q < 2; q++)
        bench.lane(n).read(ALB_PRED(8 + q), [&bench, &pred, &pred_reads, n, q](uint32_t data, bool error,
                                                                              uint64_t at) {
          if (error) bench.lane(n).fail(at, "PRED read error");
          pred[n][q] = data & 0xFFFFFu;
          pred_reads++;
        });
    for (int c = 0; c < 2000 && pred_reads < 2 * kInstances; c++) bench.run(1);
    bench.require(pred_reads == 2 * kInstances, "PRED reads not done");
  }
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    const alb::PredTable &table = lane.model().predictor().table();
    bench.require(table.valid, "no valid table before the budget");
    if (gap) {
      budget[n] = (pred[n][0] + pred[n][1]) / 2;
      std::printf("%s load inst %d: PRED(8) %u mW, PRED(9) %u mW, budget %u mW\n", kind.c_str(), n, pred[n][0],
                  pred[n][1], budget[n]);
    } else {
      budget[n] = static_cast<uint32_t>(table.pp[8] + plans[n].place * (table.pp[9] - table.pp[8]));
    }
    lane.send_budget(budget[n]);
  }
  bench.run(step - us(20) - bench.cycle);
  if (kind == "hint") {
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = bench.lane(n);
      const uint32_t cfg = lane.model().shadow_word(ALB_HINT_CFG) & ~(15u << ALB_HINT_PSTATE_MIN_SHIFT);
      lane.write_cfg(ALB_HINT_CFG, cfg | (2u << ALB_HINT_PSTATE_MIN_SHIFT) | ALB_HINT_EN);
      lane.commit();
    }
  }
  bench.run(step - bench.cycle);

  // The step
  std::vector<int> droop_left(kInstances, 330);
  const int phase = static_cast<int>((kWindowCycles - bench.first_sync % kWindowCycles) % kWindowCycles);
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    if (kind == "hint") {
      lane.activity.set_hints(true, true, 0);
      lane.activity.set_pulses(250);
    }
    if (dip) lane.activity.set_quiet_dips(kWindowCycles, 70, 90, phase);
    if (gap) lane.activity.set_quiet_dips(kWindowCycles, gap_min, gap_max, phase);
    lane.activity.set_level(plans[n].to, 120);
  }
  if (kind == "droop")
    bench.before = [&bench, &droop_left](uint64_t) {
      for (int n = 0; n < kInstances; n++) {
        Lane &lane = bench.lane(n);
        if (--droop_left[n] > 0) continue;
        std::mt19937_64 &rng = lane.rng();
        droop_left[n] = std::uniform_int_distribution<int>(297, 363)(rng);
        lane.margins.force(static_cast<int>(rng() % kMonitors), 18, std::uniform_int_distribution<int>(2, 10)(rng));
      }
    };

  // Every 100 us average from 300 us after the step, and the command span of each 100 us block
  bench.run(us(300));
  std::vector<uint64_t> entries(kInstances);
  for (int n = 0; n < kInstances; n++) entries[n] = bench.lane(n).model().predictor().entries();
  std::vector<double> worst(kInstances, 0.0);
  std::vector<int> span(kInstances, 0), cmd_low(kInstances, 15), cmd_high(kInstances, 0);
  const int blocks = gap ? 3 : 6;
  for (int block = 0; block < blocks; block++) {
    const uint64_t block_start = bench.cycle;
    std::vector<int> block_low(kInstances, 15), block_high(kInstances, 0);
    for (int w = 0; w < static_cast<int>(us(100) / kWindowCycles); w++) {
      bench.run(kWindowCycles);
      for (int n = 0; n < kInstances; n++) {
        Lane &lane = bench.lane(n);
        worst[n] = std::max(worst[n], std::fabs(lane.power_avg_100us() - budget[n]) / budget[n]);
      }
    }
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = bench.lane(n);
      block_low[n] = block_high[n] = lane.cmd();
      for (const auto &change : lane.cmd_trace)
        if (change.first >= block_start && change.first < bench.cycle) {
          block_low[n] = std::min(block_low[n], change.second);
          block_high[n] = std::max(block_high[n], change.second);
        }
      span[n] = std::max(span[n], block_high[n] - block_low[n]);
      cmd_low[n] = std::min(cmd_low[n], block_low[n]);
      cmd_high[n] = std::max(cmd_high[n], block_high[n]);
    }
  }

  double worst_all = 0;
  int span_all = 0;
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    const double floor_power = need_at(lane, plans[n].to, 2, duty), top_power = need_at(lane, plans[n].to, 15, duty);
    std::printf("%s load inst %d: level %.3f to %.3f, budget %u mW (P2 %.0f, P15 %.0f mW), worst 100 us average "
                "%.2f%% from the budget, span %d, P%d..P%d, %llu windows entered from 300 us after the step\n",
                kind.c_str(), n, plans[n].from, plans[n].to, budget[n], floor_power, top_power, 100.0 * worst[n],
                span[n], cmd_low[n], cmd_high[n],
                static_cast<unsigned long long>(lane.model().predictor().entries() - entries[n]));
    bench.require(budget[n] > floor_power && budget[n] < top_power, "budget outside the powers at P2 and P15");
    bench.require(effective_budget(lane) == budget[n], "budget not in effect at the end");
    worst_all = std::max(worst_all, worst[n]);
    span_all = std::max(span_all, span[n]);
  }
  if (kind == "hint") {
    uint64_t pulses = 0;
    for (int n = 0; n < kInstances; n++) pulses += bench.lane(n).activity.pulses();
    bench.metric("hint_pulses", static_cast<double>(pulses), "count", ">=4000");
    bench.require(pulses >= 4000, "too few hints presented");
  }
  const std::string name = "cap_step_p4_" + kind + "load" + suffix;
  bench.metric((name + "_power_error").c_str(), 100.0 * worst_all, "%", "<=3");
  bench.metric((name + "_pstate_span").c_str(), span_all, "pstates", "<=1");
  bench.require(worst_all <= 0.03, "100 us average power outside 3% of budget");
  bench.require(span_all <= 1, "sustained oscillation wider than one P-state");
  return bench.finish();
}

// Loads driven straight onto the event counters (see CounterLoad), with the sensor held at 60 C.
// gap: the level before the step runs 500 us from the first sync, the budget is placed, and 400 us
// later the level steps and every window holds a gap. alt and step: the level after the step runs
// 500 us, the budget is placed, the level before the step runs 500 us, then the step. A budget is
// placed in the pair of PRED as read over APB, unless the line fixes it. The 100 us average is the
// mean of POWER_1US as read over APB in the latest 100 windows, held to 3% of the budget at every
// window from 300 us to 600 us after the step.
struct CountLoadCase {
  std::string load;
  double before = 4, after = 15;  // levels
  CounterLoad::Shape shape;
  int policy_cfg = -1;  // -1 keeps the reset value
  int floor = -1;
  int pair = 8;
  double place = 0.5;
  uint32_t budget = 0;  // mW, 0 for a placed budget
  std::string suffix;
  bool trace = false;  // every window from the step
};

// Command range over [start, stop) from the trace of command changes
void command_range(const Lane &lane, uint64_t start, uint64_t stop, int &low, int &high) {
  int at_start = lane.cmd();
  for (const auto &change : lane.cmd_trace)
    if (change.first <= start) at_start = change.second;
  low = high = at_start;
  for (const auto &change : lane.cmd_trace)
    if (change.first > start && change.first < stop) {
      low = std::min(low, change.second);
      high = std::max(high, change.second);
    }
}

int test_cap_count_load(Bench &bench, const CountLoadCase &plan) {
  constexpr int kHeldTemp = 960;
  constexpr int kReadAt = 100;  // cycles into a window, after the last window's P1us is visible
  constexpr size_t kAveraged = 100;
  bench.sync_interval = 64 * kGridCycles * 4;
  common_setup(bench);
  const bool gap = plan.load == "gap";
  const uint64_t placed = bench.first_sync + us(500);
  const uint64_t step = placed + (gap ? us(400) : us(500));
  const uint64_t from = step + us(300), end = step + us(600);

  // Set-up
  std::vector<CounterLoad> loads;
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    if (plan.policy_cfg >= 0) lane.write_cfg(ALB_POLICY_CFG, static_cast<uint32_t>(plan.policy_cfg));
    if (plan.floor >= 0) lane.write_cfg(ALB_QOS_FLOOR, static_cast<uint32_t>(plan.floor));
    lane.commit();
    lane.thermal.force_reading(kHeldTemp);

    // The events come from the counter load alone, and the monitors read 31 ones whatever the rail
    // and current, so that no droop stretches the clock or lowers the command.
    Activity::Settings settings;
    settings.phases = false;
    lane.activity.configure(settings);
    lane.activity.set_level(0.0, 1);
    MarginMonitors::Settings margins;
    margins.nominal = {31, 31, 31, 31};
    margins.counts_per_step = 0;
    margins.step_gain = 0;
    margins.noise = 0;
    lane.margins.configure(margins);

    loads.emplace_back(plan.shape, bench.first_sync, bench.seed * 7331 + 101 * n + 5);
    loads.back().set_level(gap ? plan.before : plan.after);
  }
  bench.after = [&bench, &loads](int n, uint64_t cycle, const Outputs &out, Inputs &in) {
    const bool clock_on = in.rst_n && !out.clk_gate && !out.retain;
    loads[n].step(cycle, bench.lane(n).fll.ratio(), clock_on, in);
  };

  // POWER_1US of every window, averaged over the latest 100
  struct Average {
    std::deque<uint32_t> windows;
    double sum = 0;
    double worst = 0, worst_at = 0;
    uint64_t checked = 0;
  };
  std::vector<Average> averages(kInstances);
  std::vector<uint32_t> budget(kInstances, 0);
  bench.before = [&](uint64_t cycle) {
    if (cycle <= bench.first_sync + kWindowCycles || (cycle - bench.first_sync) % kWindowCycles != kReadAt) return;
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = bench.lane(n);
      lane.read(ALB_POWER_1US, [&, n, cycle](uint32_t data, bool error, uint64_t at) {
        if (error) {
          bench.lane(n).fail(at, "POWER_1US read error");
          return;
        }
        Average &average = averages[n];
        average.windows.push_back(data & 0xFFFFFu);
        average.sum += data & 0xFFFFFu;
        if (average.windows.size() > kAveraged) {
          average.sum -= average.windows.front();
          average.windows.pop_front();
        }
        const double mean = average.sum / average.windows.size();
        if (plan.trace && cycle >= step && budget[n])
          std::printf("trace inst %d %6.1f us P1us %u avg %.0f (%+.2f%%) cmd P%d\n", n,
                      static_cast<double>(cycle - step) / us(1), data & 0xFFFFFu, mean,
                      100.0 * (mean - budget[n]) / budget[n], bench.lane(n).cmd());
        if (cycle < from || cycle >= end || average.windows.size() < kAveraged || !budget[n]) return;
        const double deviation = std::fabs(mean - budget[n]) / budget[n];
        average.checked++;
        if (deviation > average.worst) {
          average.worst = deviation;
          average.worst_at = static_cast<double>(cycle - step) / us(1);
        }
      });
    }
  };

  // Budget placed in the pair as read then
  bench.run(placed);
  if (!gap)
    for (CounterLoad &load : loads) load.set_level(plan.before);
  std::vector<std::array<uint32_t, 2>> pred(kInstances, {0, 0});
  if (!plan.budget) {
    int reads = 0;
    for (int n = 0; n < kInstances; n++)
      for (int q = 0; q < 2; q++)
        bench.lane(n).read(ALB_PRED(plan.pair + q), [&bench, &pred, &reads, n, q](uint32_t data, bool error,
                                                                                  uint64_t at) {
          if (error) bench.lane(n).fail(at, "PRED read error");
          pred[n][q] = data & 0xFFFFFu;
          reads++;
        });
    bench.require(bench.run_until([&reads] { return reads == 2 * kInstances; }, 2000), "PRED reads not done");
  }
  for (int n = 0; n < kInstances; n++) {
    budget[n] = plan.budget ? plan.budget
                            : static_cast<uint32_t>(pred[n][0] + plan.place * (static_cast<double>(pred[n][1]) -
                                                                                pred[n][0]));
    bench.lane(n).send_budget(budget[n]);
  }

  // The step
  bench.run(step - bench.cycle);
  for (CounterLoad &load : loads) {
    load.set_level(plan.after);
    load.set_gaps(gap);
  }
  bench.run(end - bench.cycle);

  // Averages and the command span of each 100 us block from 300 us after the step
  const std::string name = "cap_step_p4_" + plan.load + "load" + plan.suffix;
  double worst_all = 0;
  int span_all = 0;
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    int span = 0, low_all = 15, high_all = 0;
    for (uint64_t start = from; start < end; start += us(100)) {
      int low = 0, high = 0;
      command_range(lane, start, start + us(100), low, high);
      span = std::max(span, high - low);
      low_all = std::min(low_all, low);
      high_all = std::max(high_all, high);
    }
    const Average &average = averages[n];
    char placement[96] = "fixed";
    if (!plan.budget)
      std::snprintf(placement, sizeof(placement), "%.2f into PRED(%d) %u mW to PRED(%d) %u mW", plan.place,
                    plan.pair, pred[n][0], plan.pair + 1, pred[n][1]);
    std::printf("%s inst %d: level %.2f to %.2f, budget %u mW (%s), worst 100 us average %.2f%% from the budget "
                "at %.1f us after the step, span %d, P%d..P%d, %llu averages\n",
                name.c_str(), n, plan.before, plan.after, budget[n], placement, 100.0 * average.worst,
                average.worst_at, span, low_all, high_all, static_cast<unsigned long long>(average.checked));
    bench.require(average.checked >= us(300) / kWindowCycles - 1, "too few 100 us averages checked");
    bench.require(effective_budget(lane) == budget[n], "budget not in effect at the end");
    worst_all = std::max(worst_all, average.worst);
    span_all = std::max(span_all, span);
  }
  bench.metric((name + "_power_error").c_str(), 100.0 * worst_all, "%", "<=3");
  bench.metric((name + "_pstate_span").c_str(), span_all, "pstates", "<=1");
  bench.require(worst_all <= 0.03, "100 us average power outside 3% of budget");
  bench.require(span_all <= 1, "sustained oscillation wider than one P-state");
  return bench.finish();
}

// Vmin trim under a binding cap, with margins that never limit the trim: every monitor reads 30
// to 32 ones whatever the rail, so every window at a state is clean and each trim rises as fast as
// TRIM_CLEAN lets it, up to TRIM_MAX. The cluster runs a held level of 0.6 (9 events a cycle at
// P15 on the MAC counters, following the core clock) under a budget above its P15 power for
// 500 us, then each instance takes a budget drawn between its powers at P3 and P13 (or the one of
// +budget, in mW) and, 600 us later, a load step drawn up or down with the budget held. Each step is
// measured from 300 us on.
int test_cap_trim_clean(Bench &bench, int clean, uint32_t fixed_budget) {
  const double start_us = 500, hold_us = 600, settle_us = 300;
  const double start_level = 0.6;
  bench.sync_interval = 64 * kGridCycles * 4;
  common_setup(bench);
  std::mt19937_64 rng(bench.seed * 104729 + 17);
  auto uniform = [&rng](double low, double high) {
    return std::uniform_real_distribution<double>(low, high)(rng);
  };
  const uint32_t trim_cfg = (ALB_TRIM_CFG_RESET & ~(0xFFu << ALB_TRIM_CLEAN_SHIFT) & ~(0xFu << ALB_TRIM_BACKOFF_SHIFT)) |
                            (static_cast<uint32_t>(clean) << ALB_TRIM_CLEAN_SHIFT) | (2u << ALB_TRIM_BACKOFF_SHIFT) |
                            ALB_TRIM_EN;
  const uint32_t trim_cfg2 = (1u << ALB_TRIM_BLANK_SHIFT) | (2u << ALB_TRIM_UP_HYST_SHIFT) |
                             (160u << ALB_TRIM_TEMP_BAND_SHIFT);
  std::printf("cap_trim_clean: TRIM_CFG 0x%08x, TRIM_CFG2 0x%08x, margins 30 to 32 on every monitor\n", trim_cfg,
              trim_cfg2);

  struct Plan {
    uint32_t budget;
    int pair;
    double place, level;
  };
  Plan plans[kInstances];
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    lane.write_cfg(ALB_PERIOD, 4);
    for (int j = 0; j < 7; j++) lane.write_cfg(ALB_UTIL_EDGE(j), 100u * (j + 1));
    lane.write_cfg(ALB_UTIL_HYST, 10);
    lane.write_cfg(ALB_QOS_FLOOR, 2);
    lane.write_cfg(ALB_TRIM_CFG2, trim_cfg2);
    lane.write_cfg(ALB_TRIM_CFG, trim_cfg);
    lane.commit();
    MarginMonitors::Settings margin;
    margin.nominal = {31, 31, 31, 31};
    margin.counts_per_step = 0;
    margin.step_gain = 0;
    lane.margins.configure(margin);
    lane.thermal.set_junction(60);
    lane.thermal.set_sink(55);
    Activity::Settings settings;
    settings.phases = false;
    lane.activity.configure(settings);
    lane.activity.set_level(start_level, 120);
    lane.send_budget(static_cast<uint32_t>(need_at(lane, start_level, 15) * 1.2));
    Plan &plan = plans[n];
    plan.pair = static_cast<int>(rng() % 10) + 3;
    plan.place = uniform(0.1, 0.9);
    const double low = need_at(lane, start_level, plan.pair), high = need_at(lane, start_level, plan.pair + 1);
    plan.budget = static_cast<uint32_t>(low + plan.place * (high - low));
    plan.level = rng() % 2 ? uniform(0.75, 0.95) : uniform(0.35, 0.5);

    // Budget given on the command line
    if (fixed_budget > 0) {
      plan.budget = fixed_budget;
      plan.pair = 2;
      while (plan.pair < 14 && need_at(lane, start_level, plan.pair + 1) <= fixed_budget) plan.pair++;
      const double below = need_at(lane, start_level, plan.pair), above = need_at(lane, start_level, plan.pair + 1);
      plan.place = (fixed_budget - below) / (above - below);
    }
  }

  double worst = 0;
  int span_all = 0, measured = 0;
  bench.run(bench.first_sync + us(start_us));
  for (int s = 0; s < 2; s++) {
    const uint64_t step_at = bench.cycle;
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = bench.lane(n);
      if (s == 0)
        lane.send_budget(plans[n].budget);
      else
        lane.activity.set_level(plans[n].level, 120);
    }
    bench.run(us(settle_us));

    double error[kInstances] = {0, 0, 0, 0}, low_avg[kInstances], high_avg[kInstances];
    bool reachable[kInstances];
    int span_min[kInstances], span_max[kInstances];
    for (int n = 0; n < kInstances; n++) {
      low_avg[n] = 1e9;
      high_avg[n] = 0;
      reachable[n] = true;
      span_min[n] = 15;
      span_max[n] = 0;
    }
    const uint64_t end = step_at + us(hold_us), last_block = end - us(100);
    while (bench.cycle < end) {
      bench.run(kWindowCycles);
      for (int n = 0; n < kInstances; n++) {
        Lane &lane = bench.lane(n);
        const double level = s == 0 ? start_level : plans[n].level, budget = plans[n].budget;
        const double average = lane.power_avg_100us();
        reachable[n] = reachable[n] && budget > need_trimmed(lane, level, 2) && budget < need_trimmed(lane, level, 15);
        error[n] = std::max(error[n], std::fabs(average - budget) / budget);
        low_avg[n] = std::min(low_avg[n], average);
        high_avg[n] = std::max(high_avg[n], average);
      }
    }
    for (int n = 0; n < kInstances; n++) {
      Lane &lane = bench.lane(n);
      int at_start = -1;
      for (const auto &change : lane.cmd_trace) {
        if (change.first <= last_block) at_start = change.second;
        if (change.first > last_block && change.first < end) {
          span_min[n] = std::min(span_min[n], change.second);
          span_max[n] = std::max(span_max[n], change.second);
        }
      }
      if (at_start >= 0) {
        span_min[n] = std::min(span_min[n], at_start);
        span_max[n] = std::max(span_max[n], at_start);
      }
      const int span = span_max[n] - span_min[n];
      const double level = s == 0 ? start_level : plans[n].level;
      // Half tick share of the pair that holds the budget with the trims in force at the end, for
      // the report only
      double share = 0;
      int pair = -1;
      for (int b = 2; b < 15 && pair < 0; b++) {
        const double low = need_trimmed(lane, level, b), high = need_trimmed(lane, level, b + 1);
        if (plans[n].budget >= low && plans[n].budget < high) {
          pair = b;
          share = (high - low) / (20.0 * low);
        }
      }
      std::printf("cap_trim_clean %s inst %d: level %.2f budget %u mW (%.0f%% into P%d/P%d at level %.2f), 100 us "
                  "average %.0f to %.0f mW from %.0f us, worst %.2f%% from budget, P%d..P%d in the last 100 us, "
                  "trimmed pair P%d/P%d half tick share %.2f%%%s\n",
                  s == 0 ? "budget step" : "load step", n, level, plans[n].budget, 100.0 * plans[n].place,
                  plans[n].pair, plans[n].pair + 1, start_level, low_avg[n], high_avg[n], settle_us, 100.0 * error[n],
                  span_min[n], span_max[n], pair, pair + 1, 100.0 * share,
                  !reachable[n] ? ", not reachable, not measured" : (error[n] > 0.03 || span > 1 ? " MISSED" : ""));
      if (!reachable[n]) continue;
      measured++;
      worst = std::max(worst, error[n]);
      span_all = std::max(span_all, span);
    }
  }
  bench.metric("cap_trim_clean_steps_measured", measured, "count", ">=6");
  bench.metric("cap_trim_clean_power_error", 100.0 * worst, "%", "<=3");
  bench.metric("cap_trim_clean_pstate_span", span_all, "pstates", "<=1");
  bench.require(measured >= 6, "too few steps measured");
  bench.require(worst <= 0.03, "100 us average power outside 3% of budget");
  bench.require(span_all <= 1, "sustained oscillation wider than one P-state");
  bench.stop_background_apb();
  const uint64_t rises = bench.read_trims();
  bench.metric("trim_rises", static_cast<double>(rises), "count", ">=1");
  bench.require(rises >= 1, "no trim rose");
  return bench.finish();
}

int test_cap_campaign(Bench &bench, int period, bool borrowing, int floor_pstate) {
  const uint32_t request = 3000;
  if (borrowing)
    borrow_setup(bench);
  else {
    bench.sync_interval = 64 * kGridCycles * 4;
    common_setup(bench);
  }
  std::mt19937_64 rng(bench.seed * 7919 + static_cast<uint64_t>(period) * 31 + (borrowing ? 1 : 0));
  auto uniform = [&rng](double low, double high) {
    return std::uniform_real_distribution<double>(low, high)(rng);
  };

  // With borrowing on, lane 0 lends from an idle cluster to lane 1, and lanes 2 and 3 step with
  // borrowing off. Otherwise all four step with borrowing off.
  std::vector<CampaignLane> lanes;
  for (int n = 0; n < kInstances; n++) {
    Lane &lane = bench.lane(n);
    lane.write_cfg(ALB_PERIOD, static_cast<uint32_t>(period));
    lane.thermal.set_junction(60);
    lane.thermal.set_sink(55);
    if (borrowing && n == 0) {
      steady_cluster(lane, 0.05);
      lane.send_budget(20000);
      borrow_config(lane, ALB_LEND_EN | ALB_BORROW_EAST_EN, 0, 0, 1000, request);
      continue;
    }
    // Low utilization edges, so that the policy asks for a raise at every activity level and the
    // cap sets the command; a QoS floor fixes the lowest P-state
    for (int j = 0; j < 7; j++) lane.write_cfg(ALB_UTIL_EDGE(j), 100u * (j + 1));
    lane.write_cfg(ALB_UTIL_HYST, 10);
    lane.write_cfg(ALB_QOS_FLOOR, floor_pstate);
    if (borrowing && n == 1)
      borrow_config(lane, ALB_BORROW_EN | ALB_BORROW_WEST_EN, request, 500, 0, 0);
    else
      lane.commit();
    Activity::Settings settings;
    settings.phases = false;
    lane.activity.configure(settings);
    CampaignLane cl;
    cl.n = n;
    lanes.push_back(cl);
  }

  // Budgets on a log scale from just above the floor P-state to just below P15
  const double levels[] = {0.25, 0.35, 0.5, 0.7, 1.0};
  auto pick_level = [&](double now) {
    for (;;) {
      double next = levels[rng() % 5];
      if (next != now && next <= 2.0 * now && next >= 0.5 * now) return next;
    }
  };
  auto budget_for = [&](const Lane &lane, double level, double place) {
    double low = need_at(lane, level, floor_pstate) * 1.06, high = need_at(lane, level, 15) * 0.985;
    return static_cast<uint32_t>(low * std::pow(high / low, place));
  };
  auto pick_place = [&]() {
    double draw = uniform(0, 1);
    if (draw < 0.2) return uniform(0.0, 0.05);  // near the floor
    if (draw < 0.4) return uniform(0.95, 1.0);  // just below the need at P15
    return uniform(0.05, 0.95);
  };

  struct Step {
    uint64_t at;
    double level;
    double place;  // of the budget between floor and top, or negative to keep the budget
  };
  std::vector<std::vector<Step>> plans(lanes.size());
  uint64_t start = bench.first_sync + us(40);
  uint64_t finish = 0;
  for (size_t k = 0; k < lanes.size(); k++) {
    double level = levels[rng() % 5];
    std::vector<Step> &plan = plans[k];
    plan.push_back({start, level, pick_place()});
    uint64_t at = start + us(500);
    lanes[k].first_step = at;
    for (int pair = 0; pair < 2; pair++) {
      uint64_t gap = us(uniform(10, 200));
      int kind = static_cast<int>(rng() % 4);
      double level_a = level, level_b = level;
      double place_a = -1, place_b = pick_place();
      if (kind == 0) {  // budget cut or raise, then another
        place_a = pick_place();
      } else if (kind == 1) {  // load step, then a budget step
        level_a = level_b = pick_level(level);
      } else if (kind == 2) {  // budget step, then a load step under that budget
        place_a = pick_place();
        place_b = -1;
        level_b = pick_level(level);
      } else {  // two load steps with a budget step at the second
        level_a = pick_level(level);
        level_b = pick_level(level_a);
      }
      plan.push_back({at, level_a, place_a});
      plan.push_back({at + gap, level_b, place_b});
      level = level_b;
      at += gap + us(uniform(550, 620));
    }
    finish = std::max(finish, at);
  }

  // Steps, and a sample of every campaign lane each microsecond
  std::vector<size_t> next_step(lanes.size(), 0);
  bench.run(start);
  uint64_t window_end = bench.cycle;
  bench.before = [&](uint64_t cycle) {
    for (size_t k = 0; k < lanes.size(); k++) {
      Lane &lane = bench.lane(lanes[k].n);
      while (next_step[k] < plans[k].size() && plans[k][next_step[k]].at <= cycle) {
        const Step &step = plans[k][next_step[k]++];
        if (lanes[k].levels.empty() || lanes[k].levels.back() != step.level) {
          lane.activity.set_level(step.level, 120);
          lanes[k].levels.push_back(step.level);
        }
        if (step.place < 0) continue;
        // A borrower asks for the request when capped, so its allocation lies that far below
        uint32_t budget = budget_for(lane, step.level, step.place);
        lane.send_budget(borrowing && lanes[k].n == 1 ? budget - std::min(budget, request) : budget);
      }
    }
    if (cycle < window_end + kWindowCycles) return;
    window_end = cycle;
    for (size_t k = 0; k < lanes.size(); k++) {
      Lane &lane = bench.lane(lanes[k].n);
      double level = lanes[k].levels.back();
      uint32_t budget = effective_budget(lane);
      std::pair<int, double> pair = budget_pair(lane, level, floor_pstate, budget);
      lanes[k].samples.push_back({cycle, lane.power_avg_100us(), budget,
                                  static_cast<int>(lanes[k].levels.size()) - 1,
                                  need_at(lane, level, floor_pstate), need_at(lane, level, 15),
                                  pair.first, pair.second, lane.activity.share()});
    }
  };
  bench.run(finish - start + us(5));

  CampaignResult result;
  for (const CampaignLane &cl : lanes) campaign_measure(bench, cl, floor_pstate, result);
  std::string name = std::string("campaign_p") + std::to_string(period) + (borrowing ? "_borrow" : "") +
                     "_floor" + std::to_string(floor_pstate);
  bench.metric((name + "_steps_measured").c_str(), result.measured, "count", ">=4");
  bench.metric((name + "_steps_unreachable").c_str(), result.unreachable, "count", "info");
  bench.metric((name + "_power_error").c_str(), 100.0 * result.worst_error, "%", "<=3");
  bench.metric((name + "_pstate_span").c_str(), result.worst_span, "pstates", "<=1");
  if (result.wide_measured) {
    bench.metric((name + "_wide_pair_steps").c_str(), result.wide_measured, "count", "info");
    bench.metric((name + "_wide_pair_power_error").c_str(), 100.0 * result.wide_worst, "%", "info");
    bench.metric((name + "_wide_pair_half_share").c_str(), 100.0 * result.wide_bound, "%", "info");
  }
  bench.require(result.measured >= 4, "too few campaign steps measured");
  bench.require(result.worst_error <= 0.03, "100 us average outside 3% of budget after a step");
  bench.require(result.worst_span <= 1, "sustained oscillation wider than one P-state after a step");
  return bench.finish();
}
}  // namespace

int main(int argc, char **argv) {
  std::string test = plusarg(argc, argv, "test", "");
  uint64_t seed = std::strtoull(plusarg(argc, argv, "seed", "1").c_str(), nullptr, 0);
  Bench bench(argc, argv, seed);
  bench.first_sync = 300 + seed % 700;
  bench.gtime0 = (seed % 3 == 0) ? ((1ull << 40) - 200000) : seed * 1000003ull;
  std::printf("harness: test %s seed %llu\n", test.c_str(), static_cast<unsigned long long>(seed));
  int link_delay = std::atoi(plusarg(argc, argv, "link_delay", "0").c_str());
  std::printf("harness: %d extra register stages on every link\n", link_delay);

  // trim_energy reads +trim itself
  std::string trim = plusarg(argc, argv, "trim", "");
  if (test != "trim_energy" && trim == "on") {
    bench.trim_mode = true;
    std::printf("harness: Vmin trim enabled, TRIM_CLEAN 1, TRIM_BLANK 1, TRIM_HOLDOFF 2\n");
  } else if (test != "trim_energy" && !trim.empty() && trim != "off") {
    std::printf("TEST FAILED: +trim must be on or off\n");
    return 2;
  }

  std::string hints = plusarg(argc, argv, "hints", "");
  if (hints == "on" || hints == "off") {
    bench.hint_mode = hints == "on" ? Bench::kHintsOn : Bench::kHintsOff;
    // PRE 12, HOLD 32, STEP_MIN 8, PSTATE_MIN 4, DUTY_MAX 120
    bench.hint_cfg = ALB_HINT_EN | (8u << ALB_HINT_STEP_MIN_SHIFT) | (4u << ALB_HINT_PSTATE_MIN_SHIFT) |
                     (12u << ALB_HINT_PRE_SHIFT) | (31u << ALB_HINT_HOLD_SHIFT);
    bench.hint_duty = 120;
    std::printf("harness: hints presented ahead of launches, HINT_EN %s\n", hints.c_str());
  } else if (!hints.empty()) {
    std::printf("TEST FAILED: +hints must be on or off\n");
    return 2;
  }

  std::string auth = plusarg(argc, argv, "auth", "off");
  if (auth == "on") {
    bench.auth_mode = true;
    std::printf("harness: authentication required, a key per instance\n");
  } else if (auth != "off") {
    std::printf("TEST FAILED: +auth must be on or off\n");
    return 2;
  }

  std::string gaps = plusarg(argc, argv, "gaps", "off");
  if (gaps == "on") {
    bench.gap_mode = true;
    std::printf("harness: held loads stop for 1 us every 10 us with work pending low\n");
  } else if (gaps != "off") {
    std::printf("TEST FAILED: +gaps must be on or off\n");
    return 2;
  }

  // Before the test's set-up, whose first level already starts a compute phase
  std::string memory = plusarg(argc, argv, "mem", "");
  if (memory == "on") {
    for (int n = 0; n < kInstances; n++) bench.lane(n).activity.set_memory(true, seed * 6151 + 17 * n + 1);
    std::printf("harness: memory-bound profile, a share drawn for every compute phase\n");
  } else if (!memory.empty() && memory != "off") {
    std::printf("TEST FAILED: +mem must be on or off\n");
    return 2;
  }

  if (test == "droop_latency") return test_droop_latency(bench);
  if (test == "b16_shortest") return test_b16_shortest(bench);
  if (test == "cap_step_p4") return test_cap_step(bench, 4, argc, argv);
  if (test == "cap_step_p64") return test_cap_step(bench, 64, argc, argv);
  if (test == "cap_campaign")
    return test_cap_campaign(bench, std::atoi(plusarg(argc, argv, "period", "4").c_str()),
                             plusarg(argc, argv, "borrow", "0") != "0",
                             std::atoi(plusarg(argc, argv, "floor", "4").c_str()));
  if (test == "cap_idle_gap") return test_cap_idle_gap(bench);
  if (test == "cap_trim_clean") {
    const std::string reset_clean = std::to_string((ALB_TRIM_CFG_RESET >> ALB_TRIM_CLEAN_SHIFT) & 0xFF);
    return test_cap_trim_clean(bench, std::atoi(plusarg(argc, argv, "trim_clean", reset_clean).c_str()),
                               static_cast<uint32_t>(std::atoi(plusarg(argc, argv, "budget", "0").c_str())));
  }
  if (test == "cap_step_load") {
    const std::string load = plusarg(argc, argv, "load", "");
    if (load != "hint" && load != "droop" && load != "dip" && load != "gap") {
      std::printf("TEST FAILED: +load must be hint, droop, dip or gap\n");
      return 2;
    }
    if (load == "gap") {
      const int gap_min = std::atoi(plusarg(argc, argv, "gap_min", "200").c_str());
      const int gap_max = std::atoi(plusarg(argc, argv, "gap_max", "260").c_str());
      if (gap_min < 1 || gap_max < gap_min || gap_max >= kWindowCycles) {
        std::printf("TEST FAILED: +gap_min and +gap_max must satisfy 1 <= min <= max < %d\n", kWindowCycles);
        return 2;
      }
      std::printf("harness: one gap of %d to %d cycles in every estimator window after the step\n", gap_min,
                  gap_max);
      return test_cap_stretch_load(bench, load, gap_min, gap_max, plusarg(argc, argv, "suffix", ""));
    }
    return test_cap_stretch_load(bench, load);
  }
  if (test == "cap_count_load") {
    CountLoadCase plan;
    plan.load = plusarg(argc, argv, "load", "");
    if (plan.load != "gap" && plan.load != "alt" && plan.load != "step") {
      std::printf("TEST FAILED: +load must be gap, alt or step\n");
      return 2;
    }
    auto number = [&](const char *name, double fallback) {
      return std::atof(plusarg(argc, argv, name, std::to_string(fallback)).c_str());
    };
    plan.before = number("from", 4);
    plan.after = number("to", 15);
    plan.shape.share = number("share", 0);
    plan.shape.factor = number("factor", 1);
    plan.shape.hold = std::atoi(plusarg(argc, argv, "hold", "0").c_str());
    plan.shape.offset = std::atoi(plusarg(argc, argv, "offset", "0").c_str());
    plan.shape.gap_min = std::atoi(plusarg(argc, argv, "gap_min", "300").c_str());
    plan.shape.gap_max = std::atoi(plusarg(argc, argv, "gap_max", "360").c_str());
    plan.policy_cfg = static_cast<int>(std::strtol(plusarg(argc, argv, "policy_cfg", "-1").c_str(), nullptr, 0));
    plan.floor = std::atoi(plusarg(argc, argv, "floor", "-1").c_str());
    plan.pair = std::atoi(plusarg(argc, argv, "pair", "8").c_str());
    plan.place = number("place", 0.5);
    plan.budget = static_cast<uint32_t>(std::atoi(plusarg(argc, argv, "budget", "0").c_str()));
    plan.suffix = plusarg(argc, argv, "suffix", "");
    plan.trace = plusarg(argc, argv, "trace", "0") != "0";
    const CounterLoad::Shape &shape = plan.shape;
    if (plan.pair < 0 || plan.pair > 14 || plan.place < 0 || plan.place > 1 || shape.hold < 0 ||
        shape.offset < 0 || shape.share < 0 || shape.share > 1 ||
        (plan.load == "gap" && (shape.gap_min < 1 || shape.gap_max < shape.gap_min ||
                                shape.gap_max > kWindowCycles - 20))) {
      std::printf("TEST FAILED: +pair, +place, +hold, +offset, +share, +gap_min or +gap_max out of range\n");
      return 2;
    }
    return test_cap_count_load(bench, plan);
  }
  if (test == "est_accuracy") return test_est_accuracy(bench);
  if (test == "corner_droop_vraise") return test_corner_droop_vraise(bench);
  if (test == "corner_trip_before_fraise") return test_corner_trip_before_fraise(bench);
  if (test == "corner_stale3") return test_corner_stale3(bench);
  if (test == "corner_reset_midslew") return test_corner_reset_midslew(bench);
  if (test == "corner_reset_stale_lock") return test_corner_reset_stale_lock(bench);
  if (test == "dr9_period_skew") return test_dr9_period_skew(bench);
  if (test == "model_random") return test_model_random(bench);
  if (test == "sync_cycle_access") return test_sync_cycle_access(bench);
  if (test == "reset_sync_edges") return test_reset_sync_edges(bench);
  if (test == "patch_ctrl_meet") return test_patch_ctrl_meet(bench, plusarg(argc, argv, "cases", "apart"));
  bool trace = plusarg(argc, argv, "trace", "0") != "0";
  if (test == "borrow_b1") return test_borrow_b1(bench, "b1", 0.8, trace);
  if (test == "borrow_latency")
    return test_borrow_b1(bench, "latency" + std::to_string(link_delay), 0.7, trace);
  if (test == "borrow_cap_target") return test_borrow_cap_target(bench, trace);
  if (test == "borrow_b1_direct") return test_borrow_b1_direct(bench, trace);
  if (test == "borrow_b1_settled") return test_borrow_b1_settled(bench, trace);
  if (test == "borrow_lender_step") return test_borrow_lender_step(bench);
  if (test == "borrow_two_ask") return test_borrow_two_ask(bench);
  if (test == "borrow_all_capped") return test_borrow_all_capped(bench);
  if (test == "borrow_reset_each") return test_borrow_reset_each(bench, link_delay);
  if (test == "borrow_realign") return test_borrow_realign(bench);
  if (test == "borrow_resync") return test_borrow_resync(bench);
  if (test == "borrow_b3") return test_borrow_b3(bench);
  if (test == "borrow_b4") return test_borrow_b4(bench);
  if (test == "borrow_b5") return test_borrow_b5(bench);
  if (test == "hint_launch") return test_hint_launch(bench);
  if (test == "trim_energy") return test_trim_energy(bench, plusarg(argc, argv, "trim", "off"));
  if (test == "visit_counts") return test_visit_counts(bench);
  if (test == "soak_random") return test_soak(bench, us(20000));
  std::printf("TEST FAILED: unknown test '%s'\n", test.c_str());
  return 2;
}
