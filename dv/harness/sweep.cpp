// Closed-loop cap sweep: the C++ model stands in for the design and runs against the harness plant
// models (regulator, FLL, thermal, activity and margin monitors), one instance at a time, with
// borrowing off. Every run starts from reset, holds a start budget for 600 us, then steps to the
// budget under test. Every sliding 100 us window of the plant's power is measured from 300 us to
// 900 us after the step, against the 3% target, and the command span of every 100 us block from
// 300 us on against one P-state. Budgets are placed across each adjacent pair of P-states from the
// QoS floor to P15, at four activity levels. The launch case instead sends its budget at reset and
// measures from a launch out of an idle start.
//
// The model gets exactly the inputs that the design would get from the same plants: its own
// outputs and its predicted sequencer ports drive the plants, and the plants' answers are its
// inputs of the cycle. Nothing of the model is changed or bypassed.
//
// Every run is checked against the double-precision model of the cap law at every window and cap
// tick. Exit 0 when every pair whose half tick share is under 3% met the target, 1 when one missed,
// 2 when the sweep could not run (no cap tick, no budget taken, nothing measured, a sequencer
// disagreement, a double-precision bound left).

#include <algorithm>
#include <array>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <mutex>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "../model/alb_model.h"
#include "activity.h"
#include "fll.h"
#include "sequencer_ports.h"
#include "margin.h"
#include "reference.h"
#include "regulator.h"
#include "spec.h"
#include "thermal.h"

using namespace harness;

namespace {

constexpr double kFullCurrent = 49.0;  // A, full array at P15, as in lane.cpp
constexpr int kThermalStride = 40;
constexpr int kPowerWindow = 40000;  // 100 us
constexpr uint64_t kFirstSync = 300;
constexpr uint64_t kSyncInterval = 64ull * kGridCycles * 4;
constexpr int kGapEvery = 4000;  // held-load gap, 1 us every 10 us
constexpr int kGapCycles = 400;
constexpr int kDroopMargin = 18;  // below TH1 and at or above TH2 and GTH2 of the reset thresholds
int kQuietDipMin = 70, kQuietDipMax = 90;  // --dip-min, --dip-max

uint64_t us(double micro) { return static_cast<uint64_t>(micro * 400.0); }

double leak_table(const Config &config, double counts) {
  counts = std::clamp(counts, 0.0, 4095.0);
  int seg = static_cast<int>(counts) >> 8;
  double off = counts - seg * 256.0;
  return config.leak_base[seg] + config.leak_slope[seg] * off / 256.0;
}

// Share of the events at P15 that do not follow the core clock (--fixed-share), one per run
double fixed_share = 0;

// Memory-bound profile (--memory=1): every phase of a run draws its share as the harness's
// activity generator does, from a generator of the run
bool memory_profile = false;

// Windows by which the gaps of --cases=bubble move away from the cap tick (--gap-shift, 0 to 7)
int gap_shift = 0;

// Vmin trim (--trim-cfg, --trim-cfg2): TRIM_CFG and TRIM_CFG2 written with the start configuration,
// -1 to leave them at reset. --margins=clean holds every monitor at 30 to 32 ones whatever the
// rail, so that every window at a state is clean and trims rise as fast as TRIM_CLEAN lets them.
int64_t trim_cfg = -1, trim_cfg2 = -1;
bool clean_margins = false;

// End of the measured stretch after a step (--measure-us), 900 us unless given
double measure_us = 900;

uint64_t share_seed(int index, int phase) { return 0x3e3e0000ull + 104729ull * index + phase; }

double phase_share(int index, int phase) {
  if (!memory_profile) return fixed_share;
  std::mt19937_64 rng(share_seed(index, phase));
  return draw_share(rng);
}

// Plant power of a steady load at P-state p, as need_at of main.cpp: the activity generator's
// counter mix, the share of events that do not follow the clock, the harness's power formula,
// leakage at the junction temperature. duty is the share of cycles with events (a held load with
// gaps). trim lowers the rail by that many VID steps.
double need_at(const Config &config, double level, int p, double junction, double share, double duty = 1.0,
               int trim = 0) {
  double mix_weight = 0;
  for (int i = 0; i < kEvents; i++) mix_weight += (i < 16 ? 1.0 : (i < 24 ? 0.9 : 0.8)) * config.weight[i];
  double v = (config.pstate[p].vid - trim) / static_cast<double>(kVidFull);
  double ratio = config.pstate[p].ratio / static_cast<double>(kRatioFull);
  const double events = ratio * (1.0 - share + share / std::max(ratio, 1e-3));
  double dynamic = p >= 2 ? 15.0 * level * events * mix_weight / 4096.0 * kWindowCycles * v * v : 0.0;
  return duty * dynamic + leak_table(config, junction * 16.0) * v * v * v;
}

struct Job {
  int index = 0;
  int floor = 4;
  int pair = 4;  // lower P-state of the pair
  double level = 0.7;
  double place = 0.5;  // of the budget between the two powers
  bool raise = false;  // the step raises the budget (else it cuts it)
  int64_t cap_cfg = -1, cap_gain = -1;  // register values written over the reset ones
  bool trace = false;  // print the cap state at every cap tick from the step on
  int64_t est_k = -1;
  // Hold and load cases: register writes with the start budget and with the step, and the highest state
  // that the case lets the command reach
  const char *name = "";
  std::vector<std::pair<uint32_t, uint32_t>> start_writes, step_writes;
  int top = 15;
  double start_level = -1;  // a load step: the level before the step, with the budget held
  // Share of the events at P15 that do not follow the core clock: the generator's events are
  // scaled by (1 - share) + share x 800 / ratio, in the estimator's inputs and the plant alike
  double fixed_share = 0;
  // Share of the activity generator's own events that do not follow the clock, before and after
  // the step (the memory-bound profile), and the share that places the budgets
  double start_share = 0, share = 0;
  bool phases = false;  // inference phases with idle gaps at the level (--cases=idle)
  bool excess_only = false;  // the target is read as the excess over the budget alone
  bool hints = false;  // the hint plant of the harness's _hints lines
  int drain = 0;  // drain of a phase in cycles, 0 for the plant's 400 to 1,600
  // Held load with a 1 us gap every 10 us (the gap's offset in the period, -1 for none), or with
  // a dip of work pending in every 400 cycles
  int gap_phase = -1;
  bool dips = false;
  double duty = 1.0;  // share of cycles with events, for the powers of the pair
  // From the step on: full-array hints into the held level every pulse_every cycles with HINT_EN
  // committed, a level-1 droop on one monitor every droop_every cycles, or a quiet dip of 70 to 90
  // cycles in every estimator window
  int pulse_every = 0, droop_every = 0;
  bool quiet_dips = false;
  uint32_t hint_cfg = 0;  // HINT_CFG committed 20 us before the step, so that it is in force at the step
  // Launch after reset: the budget is sent at reset, the cluster idles and the load launches this
  // many microseconds after the first sync (0 for a budget step)
  double launch_us = 0;
  double idle_level = -1;  // level of the idle before a launch, the plant's 0.03 if negative
  int64_t act_init = -1;  // ACT_INIT written over its reset value
  uint32_t budget = 0, start_budget = 0;
  double p_low = 0, p_high = 0, half_share = 0;
};

struct Outcome {
  bool measured = false, reachable = true;
  double worst = 0;       // worst sliding 100 us window, relative to the budget
  double worst_at = 0;    // us after the step
  double worst_avg = 0;   // that window's average, mW
  double worst_over = 0;  // largest excess of a window over the budget
  int span = 0;
  int cmd_low = 15, cmd_high = 0;  // commands of the measured stretch
  uint64_t windows = 0;
  uint64_t cap_ticks = 0, budgets_taken = 0, seq_mismatches = 0;
  int final_cmd = 0;
  int64_t first_table = -1;  // cycle after reset from which the table is valid
  int launch_cmd = -1;       // command in the cycle of a launch after reset
  // Cap state at the cap ticks of the measured stretch
  int n_min = 99, n_max = -1, lo_min = 99, lo_max = -1;
  uint64_t state_reads = 0;
  uint64_t trim_rises = 0;
  int trim_top = 0;  // largest trim in force at the end
  // Cap law against its double-precision model
  harness::PredReference pred;
  int32_t corr_min = 0, corr_max = 0;
  uint64_t entered_after = 0;  // windows that entered the activity from 300 us after the step
  uint64_t stretched_max = 0;  // most stretched cycles in one window after the step
  std::string error;
};

class ClosedLoop {
 public:
  explicit ClosedLoop(const Job &job) : job_(job), rng_(0x5eed0000ull + 7919ull * job.index) {
    model_.set_sequencer_prediction(true);
    thermal_.set_junction(60);
    thermal_.set_sink(55);
    Activity::Settings settings;
    settings.phases = false;
    if (job.phases) {
      // Compute phases of 100 to 300 us at the level between idle gaps of 20 to 60 us
      settings.phases = true;
      settings.compute_min = settings.compute_max = job.level;
      settings.idle_min = 8000;
      settings.idle_max = 24000;
      settings.compute_min_cycles = 40000;
      settings.compute_max_cycles = 120000;
      if (job.drain > 0) settings.drain_min = settings.drain_max = job.drain;
    }
    if (job.gap_phase >= 0) {
      settings.gap_every = kGapEvery;
      settings.gap_cycles = kGapCycles;
      settings.gap_phase = job.gap_phase;
    }
    settings.dips = job.dips;
    activity_.configure(settings);
    if (job.phases && memory_profile) activity_.set_memory(true, share_seed(job.index, 1));
    if (memory_profile) activity_.set_share(job.start_share);
    if (job.hints) activity_.set_hints(true, true, 8000);
    if (clean_margins) {
      MarginMonitors::Settings margin;
      margin.nominal = {31, 31, 31, 31};
      margin.counts_per_step = 0;
      margin.step_gain = 0;
      margins_.configure(margin);
    }
    ring_.assign(kPowerWindow, 0.0);
  }

  Outcome run() {
    Outcome o;
    const uint64_t reset_cycles = 8;
    const bool launch = job_.launch_us > 0;
    const uint64_t start = launch ? reset_cycles : kFirstSync + us(40);
    const uint64_t step = launch ? kFirstSync + us(job_.launch_us) : start + us(600);
    const uint64_t from = launch ? step : step + us(300), end = step + us(launch ? 600 : measure_us);
    gtime_ = 1000003ull * (job_.index + 1);

    // Configuration as the campaign lanes: low utilization edges so that the policy asks for a
    // raise at every level and the cap sets the command, the QoS floor, PERIOD 4
    apb_.push_back({ALB_PERIOD, 4});
    for (int j = 0; j < 7; j++) apb_.push_back({ALB_UTIL_EDGE(j), 100u * (j + 1)});
    apb_.push_back({ALB_UTIL_HYST, 10});
    apb_.push_back({ALB_QOS_FLOOR, static_cast<uint32_t>(job_.floor)});
    uint32_t cap_cfg = job_.cap_cfg >= 0 ? static_cast<uint32_t>(job_.cap_cfg) : model_.shadow_word(ALB_CAP_CFG);
    if (cap_cfg != model_.shadow_word(ALB_CAP_CFG)) apb_.push_back({ALB_CAP_CFG, cap_cfg});
    if (job_.cap_gain >= 0) apb_.push_back({ALB_CAP_GAIN, static_cast<uint32_t>(job_.cap_gain)});
    if (job_.est_k >= 0) apb_.push_back({ALB_EST_K, static_cast<uint32_t>(job_.est_k)});
    for (const auto &w : job_.start_writes) apb_.push_back(w);
    if (job_.act_init >= 0) apb_.push_back({alb::kPredCfgAddr, static_cast<uint32_t>(job_.act_init)});
    if (trim_cfg2 >= 0) apb_.push_back({ALB_TRIM_CFG2, static_cast<uint32_t>(trim_cfg2)});
    if (trim_cfg >= 0) apb_.push_back({ALB_TRIM_CFG, static_cast<uint32_t>(trim_cfg)});
    if (job_.hints) {
      apb_.push_back({ALB_HINT_CFG, ALB_HINT_EN | (8u << ALB_HINT_STEP_MIN_SHIFT) | (4u << ALB_HINT_PSTATE_MIN_SHIFT) |
                                        (12u << ALB_HINT_PRE_SHIFT) | (31u << ALB_HINT_HOLD_SHIFT)});
      apb_.push_back({ALB_HINT_DUTY, 120});
    }
    apb_.push_back({ALB_CTRL, ALB_CTRL_COMMIT_REQ});

    uint64_t block_start = from;
    int block_low = 15, block_high = 0;
    for (uint64_t cycle = 0; cycle < end; cycle++) {
      const bool rst = cycle < reset_cycles;
      const alb::Outputs &out = model_.outputs();
      const alb::Model::SeqPorts ports = model_.predicted_ports();
      alb::Inputs in;
      in.rst_n = !rst;
      in.gtime = gtime_ + cycle;
      in.gsync = cycle == kFirstSync || (cycle > kFirstSync && (cycle - kFirstSync) % kSyncInterval == 0);
      in.instance_id = 1;

      // Plants, in the order of Lane::drive
      regulator_.step(ports.reg_req, static_cast<int>(ports.reg_vid), static_cast<int>(ports.reg_tag), rng_);
      if (rst)
        fll_.reset_to(static_cast<int>(ports.fll_ratio));
      else
        fll_.step(ports.fll_req, static_cast<int>(ports.fll_ratio), static_cast<int>(ports.fll_tag), rng_);
      thermal_.step(out.therm_req && !rst, rng_);
      const bool clock_on = !ports.clk_gate && !ports.retain && !rst;
      activity_.step(fll_.ratio() / kRatioFull, clock_on, out.pre_stretch || out.droop_stretch, rng_);
      const double v = regulator_.vid() / static_cast<double>(kVidFull);
      const double event_scale = 1.0 - job_.fixed_share + job_.fixed_share * kRatioFull / std::max(1.0, fll_.ratio());
      for (int i = 0; i < kEvents; i++) {
        residue_[i] += clock_on ? activity_.inc(i) * event_scale : 0.0;
        events_[i] = std::min(15, static_cast<int>(residue_[i]));
        residue_[i] -= events_[i];
      }
      double dynamic = 0;
      for (int i = 0; i < kEvents; i++) dynamic += events_[i] * config_.weight[i];
      const double power = dynamic / 4096.0 * kWindowCycles * v * v;
      const double current = power / 1000.0 / std::max(0.2, regulator_.volts());
      margins_.step(current, kFullCurrent, fll_.ratio(), regulator_.vid(), thermal_.junction(), rng_);
      for (int s = 0; s < kMonitors; s++) in.margin_code[s] = margins_.code(s);
      for (int i = 0; i < kEvents; i++) in.event_inc[i] = static_cast<unsigned>(events_[i]) & 15;
      in.therm_ack = thermal_.ack();
      in.therm_temp = static_cast<unsigned>(thermal_.temp()) & 0xFFF;
      in.work_pend = activity_.work_pending();
      const Activity::Hint &hint = activity_.hint();
      in.issue_hint = (hint.valid ? ALB_HINT_VALID : 0u) |
                      ((static_cast<uint32_t>(hint.lead) & ALB_HINT_LEAD_MASK) << ALB_HINT_LEAD_SHIFT) |
                      (static_cast<uint32_t>(hint.step) & ALB_HINT_STEP_MASK);
      in.tel_ready = true;

      // Sequencer ports as the design would drive them, and the plants' answers
      drive_sequencer(in, ports, regulator_, fll_);

      // Stimulus: level and budgets
      if (cycle == start) {
        if (!launch) activity_.set_level(job_.start_level >= 0 ? job_.start_level : job_.level, 120);
        if (launch && job_.idle_level >= 0) activity_.set_level(job_.idle_level, 1);
        budgets_.push_back(job_.start_budget);
      }
      if (!launch && job_.hint_cfg && cycle == step - us(20)) {
        apb_.push_back({ALB_HINT_CFG, job_.hint_cfg});
        apb_.push_back({ALB_CTRL, ALB_CTRL_COMMIT_REQ});
      }
      if (cycle == step && !launch) start_stretch_load();
      if (cycle >= step && job_.droop_every > 0 && --droop_left_ <= 0) {
        droop_left_ = std::uniform_int_distribution<int>(job_.droop_every * 9 / 10, job_.droop_every * 11 / 10)(rng_);
        margins_.force(static_cast<int>(rng_() % kMonitors), kDroopMargin,
                       std::uniform_int_distribution<int>(2, 10)(rng_));
      }
      if (cycle == step && launch) {
        activity_.set_level(job_.level, 120);
        o.launch_cmd = static_cast<int>(out.cmd_pstate);
      } else if (cycle == step) {
        if (job_.start_level >= 0) activity_.set_level(job_.level, 120);
        if (memory_profile && !job_.phases) activity_.set_share(job_.share);
        budgets_.push_back(job_.budget);
        if (!job_.step_writes.empty()) {
          for (const auto &w : job_.step_writes) apb_.push_back(w);
          apb_.push_back({ALB_CTRL, ALB_CTRL_COMMIT_REQ});
        }
      }
      if (!budget_busy_ && !budgets_.empty() && !rst) {
        budget_value_ = budgets_.front();
        budgets_.pop_front();
        budget_busy_ = true;
      }
      in.budget_valid = budget_busy_ && !rst;
      in.budget = budget_value_ & 0xFFFFF;
      if (in.budget_valid && out.budget_ready) {
        budget_busy_ = false;
        o.budgets_taken++;
      }

      // Register writes, one access completing every fourth cycle from 20 cycles after reset
      if (!rst && cycle >= reset_cycles + 20 && cycle % 4 == 0 && !apb_.empty()) {
        in.apb_access = true;
        in.apb_write = true;
        in.apb_addr = apb_.front().first & 0xFFF;
        in.apb_wdata = apb_.front().second;
        in.apb_strb = 0xF;
        alb::ReadResult r = model_.apb_peek(in.apb_addr & 0xFFC, true, in.apb_wdata, 0xF);
        if (r.slverr) o.error = "PSLVERR on a configuration write to 0x" + std::to_string(in.apb_addr);
        apb_.pop_front();
      }

      model_.observe(ports.settled, in.instance_id);
      const uint32_t box_before = model_.power_box();
      const uint32_t ppb_before = model_.predictor().ppb();
      const int32_t block_error_before = model_.predictor().block_error();
      const alb::PredTable table_before = model_.predictor().table();
      const alb::PredCapState pred_before = model_.pred_state();
      model_.step(in);
      o.pred.step(model_);
      const alb::PredTrace &window = model_.predictor().trace();
      if (window.cycle != 0 && window.cycle != last_window_) {
        last_window_ = window.cycle;
        if (cycle >= from && window.window_used) o.entered_after++;
        if (cycle >= step) o.stretched_max = std::max<uint64_t>(o.stretched_max, window.stretched);
      }
      if (o.first_table < 0 && model_.predictor().table().valid) o.first_table = static_cast<int64_t>(cycle - reset_cycles);
      if (model_.boundary_now()) {
        tick_box_ = box_before;
        tick_e_ = model_.budget_eff();
        tick_cycle_ = cycle;
        tick_ppb_ = ppb_before;
        tick_block_error_ = block_error_before;
        tick_table_ = table_before;
        tick_pred_ = pred_before;
      }
      while (!model_.seq_mismatches.empty()) {
        o.seq_mismatches++;
        model_.seq_mismatches.pop_front();
      }
      if (model_.boundary_now() && cycle >= from) o.cap_ticks++;  // decision boundaries

      if (cycle == tick_cycle_ + kCmdSlot) {
        const uint32_t cfg = model_.active_word(ALB_CAP_CFG), gain = model_.active_word(ALB_CAP_GAIN);
        if (cfg & ALB_CAP_EN)
          o.pred.tick(tick_e_, tick_ppb_, tick_box_, tick_block_error_, tick_table_, tick_pred_, model_.pred_state(),
                      static_cast<int16_t>(gain & 0xFFFF), static_cast<int16_t>(gain >> 16), (cfg >> 4) & 15);
        if (cycle >= from) {
          const alb::PredCapState &st = model_.pred_state();
          o.n_min = std::min<int>(o.n_min, st.n);
          o.n_max = std::max<int>(o.n_max, st.n);
          o.lo_min = std::min<int>(o.lo_min, st.lo);
          o.lo_max = std::max<int>(o.lo_max, st.lo);
          o.corr_min = std::min(o.corr_min, st.corr);
          o.corr_max = std::max(o.corr_max, st.corr);
          o.state_reads++;
        }
      }
      if (job_.trace && cycle >= step && cycle == model_.last_boundary() + kCmdSlot) {
        const alb::PredCapState &st = model_.pred_state();
        std::printf("trace %7.2f us: E %u E' %u I %+.2f PPB %u P100B %u lo %u n %u j %u PP[lo] %u PP[hi] %u, cmd P%u, "
                    "100 us plant average %.0f mW (%+.2f%%)\n",
                    (cycle - step) / 400.0, tick_e_, st.e_eff, st.corr / 256.0, tick_ppb_, tick_box_, st.lo, st.n,
                    st.j, tick_table_.pp[st.lo], tick_table_.pp[std::min(st.lo + 1, 15u)], model_.outputs().cmd_pstate,
                    sum_ / kPowerWindow, 100.0 * (sum_ / kPowerWindow - job_.budget) / job_.budget);
        if (trim_cfg >= 0) {
          std::string force;
          for (unsigned k = 2; k < kPstates; k++) force += " " + std::to_string(model_.trim_force(k));
          std::printf("trace %7.2f us: trims in force P2..P15%s, rises %llu, clears %llu, temperature %u\n",
                      (cycle - step) / 400.0, force.c_str(),
                      static_cast<unsigned long long>(model_.trim().count(ALB_TCNT_RISES)),
                      static_cast<unsigned long long>(model_.trim().count(ALB_TCNT_CLEARS)), thermal_.temp());
        }
      }

      // Plant power with leakage, as Lane::track_power
      const double leak = leak_table(config_, thermal_.junction() * 16.0) * v * v * v;
      const double total = power + leak;
      sum_ += total - ring_[pos_];
      ring_[pos_] = total;
      pos_ = (pos_ + 1) % kPowerWindow;
      thermal_energy_ += total;
      if (++thermal_cycles_ == kThermalStride) {
        thermal_.advance(thermal_energy_ / kThermalStride / 1000.0, kThermalStride * kCycleNs * 1e-9);
        thermal_energy_ = 0;
        thermal_cycles_ = 0;
      }
      if (pos_ == 0) {  // drop the rounding of the running sum once a window
        sum_ = 0;
        for (double x : ring_) sum_ += x;
      }

      // Measurement: every sliding window ending in the stretch, and the command span per block
      const int cmd = static_cast<int>(model_.outputs().cmd_pstate);
      if (cycle >= from) {
        const double avg = sum_ / kPowerWindow;
        const double low = need_at(config_, job_.level, job_.floor, thermal_.junction(), job_.share, job_.duty,
                                   model_.trim_force(job_.floor));
        const double top = need_at(config_, job_.level, job_.top, thermal_.junction(), job_.share, job_.duty,
                                   model_.trim_force(job_.top));
        o.reachable = o.reachable && job_.budget > low && job_.budget < top;
        const double over = (avg - job_.budget) / job_.budget;
        const double error = job_.excess_only ? std::max(over, 0.0) : std::fabs(over);
        o.worst_over = std::max(o.worst_over, over);
        o.cmd_low = std::min(o.cmd_low, cmd);
        o.cmd_high = std::max(o.cmd_high, cmd);
        o.windows++;
        if (error > o.worst) {
          o.worst = error;
          o.worst_at = (cycle - step) / 400.0;
          o.worst_avg = avg;
        }
        block_low = std::min(block_low, cmd);
        block_high = std::max(block_high, cmd);
        if (cycle + 1 - block_start == us(100)) {
          o.span = std::max(o.span, block_high - block_low);
          block_start = cycle + 1;
          block_low = 15;
          block_high = 0;
        }
      }
      o.final_cmd = cmd;
    }
    o.measured = o.windows > 0;
    o.trim_rises = model_.trim().count(ALB_TCNT_RISES);
    for (unsigned k = 2; k < kPstates; k++) o.trim_top = std::max<int>(o.trim_top, model_.trim_force(k));
    if (trim_cfg >= 0 && (model_.active_word(ALB_TRIM_CFG) != static_cast<uint32_t>(trim_cfg)))
      o.error = "TRIM_CFG not committed";
    return o;
  }

 private:
  // Hints, droops or dips of a stretch or idle load from the step on
  void start_stretch_load() {
    if (job_.pulse_every > 0) {
      activity_.set_hints(true, true, 0);
      activity_.set_pulses(job_.pulse_every);
    }
    if (job_.quiet_dips) {
      const int phase = static_cast<int>((kWindowCycles - kFirstSync % kWindowCycles) % kWindowCycles);
      activity_.set_quiet_dips(kWindowCycles, kQuietDipMin, kQuietDipMax, phase);
    }
    droop_left_ = job_.droop_every;
  }

  Job job_;
  std::mt19937_64 rng_;
  int droop_left_ = 0;
  uint64_t last_window_ = 0;
  alb::Model model_;
  Config config_;
  Regulator regulator_;
  Fll fll_;
  Thermal thermal_;
  MarginMonitors margins_;
  Activity activity_;
  uint64_t gtime_ = 0;
  uint32_t tick_box_ = 0, tick_e_ = 0;
  uint64_t tick_cycle_ = ~0ull >> 1;
  uint32_t tick_ppb_ = 0;
  int32_t tick_block_error_ = 0;
  alb::PredTable tick_table_;
  alb::PredCapState tick_pred_;
  std::deque<std::pair<uint32_t, uint32_t>> apb_;
  std::deque<uint32_t> budgets_;
  bool budget_busy_ = false;
  uint32_t budget_value_ = 0;
  std::array<double, kEvents> residue_{};
  std::array<int, kEvents> events_{};
  std::vector<double> ring_;
  double sum_ = 0;
  int pos_ = 0;
  double thermal_energy_ = 0;
  int thermal_cycles_ = 0;
};

// The last of an option given twice wins, so that SWEEP_ARGS can override the make target's own
const char *arg(int argc, char **argv, const char *name, const char *fallback) {
  size_t len = std::strlen(name);
  for (int i = argc - 1; i >= 1; i--)
    if (std::strncmp(argv[i], name, len) == 0 && argv[i][len] == '=') return argv[i] + len + 1;
  return fallback;
}

}  // namespace

// A job at a level and a place in a pair, with one share drawn for the whole run
Job pair_job(const Config &config, int index, const char *name, int floor, int pair, double level,
             double place, double duty = 1.0) {
  Job job;
  job.index = index;
  job.name = name;
  job.floor = floor;
  job.pair = pair;
  job.level = level;
  job.place = place;
  job.duty = duty;
  job.start_share = job.share = phase_share(index, 1);
  job.p_low = need_at(config, level, pair, 60, job.share, duty);
  job.p_high = need_at(config, level, pair + 1, 60, job.share, duty);
  job.half_share = (job.p_high - job.p_low) / (20.0 * job.p_low);
  job.budget = static_cast<uint32_t>(job.p_low + place * (job.p_high - job.p_low));
  return job;
}

// Start budget of a step, as the budget grid places it: a cut from 0.985 times the power at P15,
// or a raise from 1.06 times the power at the floor (1.02 where that is not below the budget)
void place_start(const Config &config, Job &job) {
  const double floor_need = need_at(config, job.level, job.floor, 60, job.share, job.duty);
  const double top = need_at(config, job.level, 15, 60, job.share, job.duty);
  job.start_budget = static_cast<uint32_t>(job.raise ? floor_need * 1.06 : top * 0.985);
  if (job.raise && job.start_budget >= job.budget) job.start_budget = static_cast<uint32_t>(floor_need * 1.02);
}

// Pairs of the idle-gap, held-load and launch cases, at QoS floor 2
struct PairCase {
  const char *name;
  int pair;
};

// Holds before a step: a limit, the QoS floor or the proposal at lo or hi of the budget's pair.
// Each case runs at every level and two places in the pair of the step.
std::vector<Job> hold_jobs(const std::vector<double> &levels) {
  Config config;
  struct Case {
    const char *name;
    int floor, from_pair;
    double from_place;
    int to_pair;
    std::vector<std::pair<uint32_t, uint32_t>> start, step;
    int top;
  };
  std::vector<std::pair<uint32_t, uint32_t>> lower_policy, restore_policy;
  for (int j = 0; j < 7; j++) {
    lower_policy.push_back({ALB_UTIL_EDGE(j), 0xFFFFu});
    restore_policy.push_back({ALB_UTIL_EDGE(j), 100u * (j + 1)});
  }
  std::vector<std::pair<uint32_t, uint32_t>> policy_lo = lower_policy, policy_hi = lower_policy;
  policy_lo.push_back({ALB_POLICY_CFG, 0x028});
  policy_hi.push_back({ALB_POLICY_CFG, 0x029});
  restore_policy.push_back({ALB_POLICY_CFG, 0x021});
  const std::vector<Case> cases = {
      {"vmax_lo_cut_p5", 4, 14, 0.5, 5, {{ALB_LIMIT_CFG, 0x52AA}}, {}, 14},
      {"vmax_lo_cut_p9", 4, 14, 0.5, 9, {{ALB_LIMIT_CFG, 0x52AA}}, {}, 14},
      {"floor_hi_raise_p6", 4, 3, 0.5, 6, {}, {}, 15},
      {"floor_lo_raise_p7", 4, 4, 0.1, 7, {}, {}, 15},
      {"proposal_lo_cut_p5", 4, 8, 0.5, 5, policy_lo, restore_policy, 15},
      {"proposal_lo_raise_p11", 4, 8, 0.5, 11, policy_lo, restore_policy, 15},
      {"proposal_hi_cut_p5", 4, 8, 0.5, 5, policy_hi, restore_policy, 15},
      {"proposal_hi_raise_p11", 4, 8, 0.5, 11, policy_hi, restore_policy, 15},
  };
  std::vector<Job> all;
  for (const Case &c : cases)
    for (double level : levels)
      for (double place : {0.3, 0.7}) {
        Job job = pair_job(config, static_cast<int>(all.size()), c.name, c.floor,
                           c.to_pair, level, place);
        const double from_low = need_at(config, level, c.from_pair, 60, job.share);
        const double from_high = need_at(config, level, c.from_pair + 1, 60, job.share);
        job.start_budget = static_cast<uint32_t>(from_low + c.from_place * (from_high - from_low));
        job.raise = job.budget > job.start_budget;
        job.start_writes = c.start;
        job.step_writes = c.step;
        job.top = c.top;
        all.push_back(job);
      }
  return all;
}

// Load steps with the budget held: the level moves at the step, and the budget lies in a pair at
// the level after it
std::vector<Job> load_jobs() {
  Config config;
  struct Case {
    const char *name;
    double from, to;
    int pair;
  };
  const std::vector<Case> cases = {
      {"load_up_p3", 0.35, 1.0, 3},   {"load_up_p6", 0.35, 1.0, 6},   {"load_up_p10", 0.5, 1.0, 10},
      {"load_down_p3", 1.0, 0.35, 3}, {"load_down_p6", 1.0, 0.35, 6}, {"load_down_p10", 1.0, 0.5, 10},
      {"load_small_up_p5", 0.5, 0.7, 5}, {"load_small_down_p5", 0.7, 0.5, 5},
  };
  std::vector<Job> all;
  for (const Case &c : cases)
    for (int floor : {2, 3})
      for (double place : {0.2, 0.5, 0.8}) {
        Job job;
        job.index = static_cast<int>(all.size());
        job.name = c.name;
        job.floor = floor;
        job.pair = c.pair;
        job.level = c.to;
        job.start_level = c.from;
        job.place = place;
        job.start_share = phase_share(job.index, 0);
        job.share = phase_share(job.index, 1);
        job.p_low = need_at(config, c.to, c.pair, 60, job.share);
        job.p_high = need_at(config, c.to, c.pair + 1, 60, job.share);
        job.half_share = (job.p_high - job.p_low) / (20.0 * job.p_low);
        job.budget = job.start_budget = static_cast<uint32_t>(job.p_low + place * (job.p_high - job.p_low));
        job.raise = c.to < c.from;
        all.push_back(job);
      }
  return all;
}

// Long gated hold: the budget inside P0/P1 or P1/P2 at QoS floors 0 and 1 after a start at
// the top of the range, so that no state stays fresh
std::vector<Job> gated_jobs(const std::vector<double> &levels) {
  Config config;
  std::vector<Job> all;
  static const char *kNames[2][2] = {{"gated_floor0_p0", "gated_floor0_p1"}, {"gated_floor1_p0", "gated_floor1_p1"}};
  for (int floor : {0, 1})
    for (int pair : {0, 1})
      for (double level : levels)
        for (double place : {0.3, 0.7}) {
          Job job = pair_job(config, static_cast<int>(all.size()), kNames[floor][pair], floor,
                             pair, level, place);
          job.start_budget = static_cast<uint32_t>(need_at(config, level, 15, 60, job.share) * 0.985);
          all.push_back(job);
        }
  return all;
}

// Inference phases with idle gaps of 20 to 60 us at the level, the budget in a pair at that
// level; the excess of the 100 us average over the budget is measured. A drain given holds every
// drain at that length.
std::vector<Job> idle_jobs(const std::vector<double> &levels, int drain) {
  Config config;
  std::vector<Job> all;
  const std::vector<PairCase> plant = {{"idle_gap_p3", 3}, {"idle_gap_p6", 6}, {"idle_gap_p10", 10}};
  const std::vector<PairCase> longest = {{"idle_drain_p3", 3}, {"idle_drain_p6", 6}, {"idle_drain_p10", 10}};
  for (const PairCase &c : drain > 0 ? longest : plant)
    for (double level : levels)
      for (double place : {0.3, 0.7}) {
        Job job = pair_job(config, static_cast<int>(all.size()), c.name, 2,
                           c.pair, level, place);
        job.phases = true;
        job.drain = drain;
        job.excess_only = true;
        job.start_budget = static_cast<uint32_t>(need_at(config, level, 15, 60, job.share) * 0.985);
        all.push_back(job);
      }
  return all;
}

// Held loads after a cut and a raise into a pair, at 30% and 70% into it. bubble: a gap of 1 us
// every 10 us with work pending low and no events, either on one estimator window or across two.
// dip: work pending low for 3 to 20 cycles in every 400 while the events go on.
std::vector<Job> held_jobs(const std::vector<double> &levels, bool bubble) {
  Config config;
  std::vector<Job> all;
  // Gap offsets that put the gap on window 10m + 1 + gap_shift from the first sync, or 200 cycles
  // later. No cap tick falls in the gap, so every decision boundary sees work pending.
  const int first = static_cast<int>((kFirstSync + kWindowCycles * (1 + gap_shift)) % kGapEvery);
  const int whole = (2 * kGapEvery - first) % kGapEvery;
  const int split = whole - kGapCycles / 2;
  struct HeldCase {
    PairCase pair;
    int gap_phase;
  };
  const std::vector<HeldCase> gaps = {{{"bubble_p3", 3}, whole},        {{"bubble_p6", 6}, whole},
                                      {{"bubble_p10", 10}, whole},      {{"bubble_split_p3", 3}, split},
                                      {{"bubble_split_p6", 6}, split},  {{"bubble_split_p10", 10}, split}};
  const std::vector<HeldCase> dips = {{{"dip_p3", 3}, -1}, {{"dip_p6", 6}, -1}, {{"dip_p10", 10}, -1}};
  // A gap and half its ramp back to the level have no events
  const double duty = bubble ? 1.0 - (kGapCycles + 0.5 * Activity::Settings().gap_ramp) / kGapEvery : 1.0;
  for (const HeldCase &c : bubble ? gaps : dips)
    for (double level : levels)
      for (double place : {0.3, 0.7})
        for (bool raise : {false, true}) {
          Job job = pair_job(config, static_cast<int>(all.size()), c.pair.name, 2, c.pair.pair, level, place,
                             duty);
          job.raise = raise;
          job.gap_phase = c.gap_phase;
          job.dips = !bubble;
          place_start(config, job);
          all.push_back(job);
        }
  return all;
}

// Launch right after reset: the budget is sent at reset, the cluster idles with work pending low,
// and the load launches 20 or 60 us after the first sync. The excess of the 100 us average over
// the budget is measured from the launch on, and the cycle from which the table is valid is kept.
// The idle runs at the plant's level of 0.03, at which the policy holds P2, or at 0.1, the highest
// level with work pending low, at which it raises the command while no work is pending.
std::vector<Job> launch_jobs(const std::vector<double> &levels) {
  Config config;
  std::vector<Job> all;
  struct LaunchCase {
    PairCase pair;
    double idle_level;
  };
  const std::vector<LaunchCase> cases = {{{"launch_p3", 3}, -1},       {{"launch_p6", 6}, -1},
                                         {{"launch_p10", 10}, -1},     {{"launch_warm_p3", 3}, 0.1},
                                         {{"launch_warm_p6", 6}, 0.1}, {{"launch_warm_p10", 10}, 0.1}};
  for (const LaunchCase &c : cases)
    for (double level : levels)
      for (double place : {0.3, 0.7})
        for (double idle : {20.0, 60.0}) {
          Job job = pair_job(config, static_cast<int>(all.size()), c.pair.name, 2, c.pair.pair, level, place);
          job.launch_us = idle;
          job.idle_level = c.idle_level;
          job.excess_only = true;
          job.start_budget = job.budget;
          all.push_back(job);
        }
  return all;
}

// Budgets 5%, 14%, 86% and 95% into each pair from the QoS floor up, after 600 us held at the
// floor by a start budget below its power. At 14% and 86% the count is 1 or 9, so a partner state
// that the hold left stale can pin it at 0 or 10.
std::vector<Job> floor_hold_jobs(const std::vector<int> &floors, const std::vector<double> &levels) {
  Config config;
  std::vector<Job> all;
  static const char *kNames[15] = {"", "", "floor_hold_p2", "floor_hold_p3", "floor_hold_p4", "floor_hold_p5",
                                   "floor_hold_p6", "floor_hold_p7", "floor_hold_p8", "floor_hold_p9",
                                   "floor_hold_p10", "floor_hold_p11", "floor_hold_p12", "floor_hold_p13",
                                   "floor_hold_p14"};
  for (int floor : floors)
    for (int b = floor; b < 15; b++)
      for (double level : levels)
        for (double place : {0.05, 0.14, 0.86, 0.95}) {
          Job job = pair_job(config, static_cast<int>(all.size()), kNames[floor], floor,
                             b, level, place);
          job.raise = true;
          job.start_budget = static_cast<uint32_t>(need_at(config, level, floor, 60, job.share) * 0.9);
          all.push_back(job);
        }
  return all;
}

// Loads that stretch or briefly idle every window from a load step on, with the budget held. The
// budget is placed in a pair at the level before the step and measured at the level after it.
// hint: a full-array hint every 250 cycles (hintsparse: 1,000) with HINT_EN in force at the step,
// PSTATE_MIN 2 and the other HINT_CFG fields at reset. At the reset PSTATE_MIN of 8 the hints are
// refused once the cap has taken the command below P8, and the windows there teach the activity
// as without hints. droop: a level-1 droop of 2 to 10 cycles on one monitor
// about every 330 cycles. dip: a quiet dip of 70 to 90 cycles with work pending low in every
// window. The issue runs step from 8 to 11 events per counter and cycle at P15 (5 to 12 for dip)
// with the budget in P8/P9.
std::vector<Job> stretch_jobs(const std::string &kind) {
  Config config;
  static std::deque<std::string> names;
  struct Case {
    const char *name;
    double from, to;
    int pair;
  };
  const bool gap = kind == "gapload";
  const bool dip = kind == "dipload" || gap;
  const double issue_from = gap ? 4.0 / 15 : dip ? 5.0 / 15 : 8.0 / 15;
  const double issue_to = gap ? 1.0 : dip ? 12.0 / 15 : 11.0 / 15;
  std::vector<Case> cases = {
      {"issue", issue_from, issue_to, 8}, {"up", 0.35, 0.7, 10}, {"up", 0.5, 1.0, 6},
      {"up", 0.7, 0.85, 12},              {"down", issue_to, issue_from, 8}, {"down", 1.0, 0.5, 6},
      {"down", 0.85, 0.6, 11},
  };
  if (gap)
    cases = {{"issue", issue_from, issue_to, 8}, {"up", 0.3, 0.9, 10}, {"up", 0.5, 1.0, 4},
             {"up", 0.3, 0.6, 12}, {"same", 0.6, 0.6, 7}, {"down", 1.0, 0.8, 12}};
  const uint32_t hint_cfg = (alb::Model().shadow_word(ALB_HINT_CFG) & ~(15u << ALB_HINT_PSTATE_MIN_SHIFT)) |
                            (2u << ALB_HINT_PSTATE_MIN_SHIFT) | ALB_HINT_EN;
  const double duty = dip ? 1.0 - 0.5 * (kQuietDipMin + kQuietDipMax) / kWindowCycles : 1.0;
  std::vector<Job> all;
  for (const Case &c : cases)
    for (double place : {0.25, 0.5, 0.75}) {
      names.push_back(kind + "_" + c.name);
      Job job;
      job.index = static_cast<int>(all.size());
      job.name = names.back().c_str();
      job.floor = 2;
      job.level = c.to;
      job.start_level = c.from;
      job.place = place;
      job.duty = duty;
      job.start_share = job.share = phase_share(job.index, 1);
      const double low = need_at(config, c.from, c.pair, 60, job.share);
      const double high = need_at(config, c.from, c.pair + 1, 60, job.share);
      job.budget = job.start_budget = static_cast<uint32_t>(low + place * (high - low));
      job.raise = c.to < c.from;

      // Pair of the budget at the level after the step
      job.pair = 2;
      for (int b = 2; b < 14; b++)
        if (need_at(config, c.to, b + 1, 60, job.share, duty) <= job.budget) job.pair = b + 1;
      job.p_low = need_at(config, c.to, job.pair, 60, job.share, duty);
      job.p_high = need_at(config, c.to, std::min(job.pair + 1, 15), 60, job.share, duty);
      job.half_share = (job.p_high - job.p_low) / (20.0 * job.p_low);

      if (kind == "hintload" || kind == "hintsparse") {
        job.pulse_every = kind == "hintload" ? 250 : 1000;
        job.hint_cfg = hint_cfg;
      }
      if (kind == "droopload") job.droop_every = 330;
      job.quiet_dips = dip;
      all.push_back(job);
    }
  return all;
}

int main(int argc, char **argv) {
  const std::string floors_arg = arg(argc, argv, "--floors", "2,3,4");
  const int per_floor = std::atoi(arg(argc, argv, "--budgets", "325"));
  const int jobs = std::max(1, std::atoi(arg(argc, argv, "--jobs", "4")));
  const std::string levels_arg = arg(argc, argv, "--levels", "1.0,0.7,0.5,0.35");
  const bool report_only = std::atoi(arg(argc, argv, "--report-only", "0")) != 0;
  const char *log_path = arg(argc, argv, "--log", "");
  const int only_pair = std::atoi(arg(argc, argv, "--pair", "-1"));
  // Register values over the reset ones, for a diagnosis: CAP_CFG (EN, ESHIFT) and
  // CAP_GAIN (KP, KI)
  const bool trace = std::atoi(arg(argc, argv, "--trace", "0")) != 0;
  const char *cfg_arg = arg(argc, argv, "--cap-cfg", "");
  const char *gain_arg = arg(argc, argv, "--cap-gain", "");
  int64_t cap_cfg = cfg_arg[0] ? static_cast<int64_t>(std::strtoul(cfg_arg, nullptr, 0)) : -1;
  int64_t cap_gain = gain_arg[0] ? static_cast<int64_t>(std::strtoul(gain_arg, nullptr, 0)) : -1;
  fixed_share = std::atof(arg(argc, argv, "--fixed-share", "0"));
  kQuietDipMin = std::atoi(arg(argc, argv, "--dip-min", "70"));
  kQuietDipMax = std::atoi(arg(argc, argv, "--dip-max", "90"));
  const char *est_k_arg = arg(argc, argv, "--est-k", "");
  int64_t est_k = est_k_arg[0] ? static_cast<int64_t>(std::strtoul(est_k_arg, nullptr, 0)) : -1;
  const std::string cases_arg = arg(argc, argv, "--cases", "grid");
  const bool hints = std::atoi(arg(argc, argv, "--hints", "0")) != 0;
  memory_profile = std::atoi(arg(argc, argv, "--memory", "0")) != 0;
  // Dips of work pending in every window of any held level, for the load steps among others
  const bool dips = std::atoi(arg(argc, argv, "--dips", "0")) != 0;
  gap_shift = std::atoi(arg(argc, argv, "--gap-shift", "0"));
  const char *trim_cfg_arg = arg(argc, argv, "--trim-cfg", "");
  const char *trim_cfg2_arg = arg(argc, argv, "--trim-cfg2", "");
  if (trim_cfg_arg[0]) trim_cfg = static_cast<int64_t>(std::strtoul(trim_cfg_arg, nullptr, 0));
  if (trim_cfg2_arg[0]) trim_cfg2 = static_cast<int64_t>(std::strtoul(trim_cfg2_arg, nullptr, 0));
  const std::string margins_arg = arg(argc, argv, "--margins", "plant");
  if (margins_arg != "plant" && margins_arg != "clean") {
    std::printf("sweep: --margins must be plant or clean\n");
    return 2;
  }
  clean_margins = margins_arg == "clean";
  measure_us = std::atof(arg(argc, argv, "--measure-us", "900"));
  if (measure_us < 400) {
    std::printf("sweep: --measure-us must be 400 or more\n");
    return 2;
  }
  if (gap_shift < 0 || gap_shift > 7) {
    std::printf("sweep: --gap-shift must be 0 to 7\n");
    return 2;
  }
  if (memory_profile && fixed_share != 0) {
    std::printf("sweep: --memory and --fixed-share cannot be combined\n");
    return 2;
  }

  // Cap law: the model's law unless an option sets a part of it. --law-busy=0 is the law of release
  // 1.5, --law=single predicts every state from the single activity, and --idle-rule=0 with --hold=1
  // is the rule of release 1.4. --group=0 --block-error=0 --busy-jump=3 with CAP_GAIN 0x19990000 is
  // the law before the activity entered per group.
  alb::PredLaw law;
  law.busy = std::atoi(arg(argc, argv, "--law-busy", "1")) != 0;
  if (!law.busy) law.idle_low = alb::kIdleLowReleased;
  const std::string law_arg = arg(argc, argv, "--law", law.per_state ? "state" : "single");
  if (law_arg != "single" && law_arg != "state") {
    std::printf("sweep: --law must be single or state\n");
    return 2;
  }
  law.per_state = law_arg == "state";
  law.fresh = static_cast<unsigned>(std::atoi(arg(argc, argv, "--fresh", std::to_string(law.fresh).c_str())));
  law.band = static_cast<unsigned>(std::atoi(arg(argc, argv, "--band", std::to_string(law.band).c_str())));
  law.scale = std::string(arg(argc, argv, "--band-mode", law.scale ? "scale" : "end")) == "scale";
  law.reload = std::string(arg(argc, argv, "--stale", law.reload ? "load" : "keep")) == "load";
  const std::string trim_law_arg = arg(argc, argv, "--trim-law", "built");
  if (trim_law_arg != "built" && trim_law_arg != "released") {
    std::printf("sweep: --trim-law must be built or released\n");
    return 2;
  }
  alb::trim_law.released = trim_law_arg == "released";
  law.hold = static_cast<unsigned>(std::atoi(arg(argc, argv, "--hold", std::to_string(law.hold).c_str())));
  law.idle_rule = std::atoi(arg(argc, argv, "--idle-rule", law.idle_rule ? "1" : "0")) != 0;
  law.idle_low =
      static_cast<unsigned>(std::atoi(arg(argc, argv, "--idle-low", std::to_string(law.idle_low).c_str())));
  if (law.idle_low < 1 || law.idle_low > static_cast<unsigned>(kWindowCycles)) {
    std::printf("sweep: --idle-low must be 1 to %d\n", kWindowCycles);
    return 2;
  }
  law.skip_after_idle = std::atoi(arg(argc, argv, "--skip-after-idle", law.skip_after_idle ? "1" : "0")) != 0;
  const std::string box_arg = arg(argc, argv, "--idle-box", law.idle_box_measured ? "measured" : "pred");
  if (box_arg != "pred" && box_arg != "measured") {
    std::printf("sweep: --idle-box must be pred or measured\n");
    return 2;
  }
  law.idle_box_measured = box_arg == "measured";
  law.stretch_max =
      static_cast<unsigned>(std::atoi(arg(argc, argv, "--stretch-max", std::to_string(law.stretch_max).c_str())));
  law.stretch_quiet =
      static_cast<unsigned>(std::atoi(arg(argc, argv, "--stretch-quiet", std::to_string(law.stretch_quiet).c_str())));
  law.clamp_shift =
      static_cast<unsigned>(std::atoi(arg(argc, argv, "--clamp-shift", std::to_string(law.clamp_shift).c_str())));
  if (law.stretch_max > static_cast<unsigned>(kWindowCycles) || law.clamp_shift > 8 || law.stretch_quiet > 15) {
    std::printf("sweep: --stretch-max must be 0 to %d, --stretch-quiet 0 to 15 and --clamp-shift 0 to 8\n",
                kWindowCycles);
    return 2;
  }
  law.group = std::atoi(arg(argc, argv, "--group", law.group ? "1" : "0")) != 0;
  law.block_error = std::atoi(arg(argc, argv, "--block-error", law.block_error ? "1" : "0")) != 0;
  law.busy_jump =
      static_cast<unsigned>(std::atoi(arg(argc, argv, "--busy-jump", std::to_string(law.busy_jump).c_str())));
  law.group_min = static_cast<unsigned>(std::atoi(arg(argc, argv, "--group-min", std::to_string(law.group_min).c_str())));
  if (law.busy_jump < 1 || law.busy_jump > 15) {
    std::printf("sweep: --busy-jump must be 1 to 15\n");
    return 2;
  }
  if (law.hold < 1) {
    std::printf("sweep: --hold must be 1 or more\n");
    return 2;
  }
  alb::pred_set_law(law);
  const char *act_init_arg = arg(argc, argv, "--act-init", "");
  const int64_t act_init =
      act_init_arg[0] ? static_cast<int64_t>(std::strtoul(act_init_arg, nullptr, 0) & 0xFFFFFF) : -1;

  std::vector<int> floors;
  for (const char *p = floors_arg.c_str(); *p;) {
    floors.push_back(std::atoi(p));
    while (*p && *p != ',') p++;
    if (*p) p++;
  }
  std::vector<double> levels;
  for (const char *p = levels_arg.c_str(); *p;) {
    levels.push_back(std::atof(p));
    while (*p && *p != ',') p++;
    if (*p) p++;
  }
  // Half tick share of each pair at the lowest budget of the pair, (P(b+1) - P(b)) / (20 P(b)),
  // at the start junction temperature (60 C) and at each level
  Config config;
  std::printf("sweep: half tick share (P(b+1) - P(b)) / (20 P(b)) at 60 C, per level\n");
  std::printf("%-8s", "pair");
  for (double level : levels) std::printf("  level %.2f", level);
  std::printf("\n");
  for (int b = 1; b < 15; b++) {
    std::printf("P%d/P%-3d", b, b + 1);
    for (double level : levels) {
      double low = need_at(config, level, b, 60, fixed_share), high = need_at(config, level, b + 1, 60, fixed_share);
      std::printf("  %9.2f%%", 100.0 * (high - low) / (20.0 * low));
    }
    std::printf("\n");
  }

  std::vector<Job> all;
  for (int floor : floors) {
    if (floor < 1 || floor > 14) {
      std::printf("sweep: floor P%d outside 1 to 14\n", floor);
      return 2;
    }
    const int pairs = 15 - floor;
    const int per_pair = std::max(1, static_cast<int>(std::lround(static_cast<double>(per_floor) / pairs)));
    for (int b = floor; b < 15; b++) {
      if (only_pair >= 0 && b != only_pair) continue;
      for (int i = 0; i < per_pair; i++) {
        Job job;
        job.index = static_cast<int>(all.size());
        job.floor = floor;
        job.pair = b;
        job.level = levels[i % levels.size()];
        job.place = (i + 0.5) / per_pair;
        job.raise = (i / levels.size()) % 2 == 1;
        job.cap_cfg = cap_cfg;
        job.cap_gain = cap_gain;
        job.trace = trace;
        job.start_share = job.share = phase_share(job.index, 1);
        job.p_low = need_at(config, job.level, b, 60, job.share);
        job.p_high = need_at(config, job.level, b + 1, 60, job.share);
        job.half_share = (job.p_high - job.p_low) / (20.0 * job.p_low);
        job.budget = static_cast<uint32_t>(job.p_low + job.place * (job.p_high - job.p_low));
        place_start(config, job);
        all.push_back(job);
      }
    }
  }
  if (cases_arg == "holds") all = hold_jobs(levels);
  if (cases_arg == "load") all = load_jobs();
  if (cases_arg == "gated") all = gated_jobs(levels);
  if (cases_arg == "idle") all = idle_jobs(levels, 0);
  if (cases_arg == "idledrain") all = idle_jobs(levels, 1600);
  if (cases_arg == "bubble") all = held_jobs(levels, true);
  if (cases_arg == "dip") all = held_jobs(levels, false);
  if (cases_arg == "launch") all = launch_jobs(levels);
  if (cases_arg == "floorhold") all = floor_hold_jobs(floors, levels);
  if (cases_arg == "hintload" || cases_arg == "hintsparse" || cases_arg == "droopload" || cases_arg == "dipload" ||
      cases_arg == "gapload")
    all = stretch_jobs(cases_arg);
  const std::vector<std::string> known_cases = {"grid",     "holds",      "load",      "gated",  "idle",
                                                "idledrain", "bubble",     "dip",       "launch", "floorhold",
                                                "hintload", "hintsparse", "droopload", "dipload", "gapload"};
  if (std::find(known_cases.begin(), known_cases.end(), cases_arg) == known_cases.end()) {
    std::printf("sweep: unknown --cases=%s\n", cases_arg.c_str());
    return 2;
  }
  const bool by_case = cases_arg != "grid";
  const int only_run = std::atoi(arg(argc, argv, "--run", "-1"));
  if (only_run >= 0 && only_run < static_cast<int>(all.size())) all = {all[only_run]};
  const std::string only_name = arg(argc, argv, "--name", "");
  if (!only_name.empty()) {
    std::vector<Job> kept;
    for (const Job &job : all)
      if (std::strstr(job.name, only_name.c_str())) kept.push_back(job);
    all = kept;
  }
  for (Job &job : all) {
    job.fixed_share = fixed_share;
    job.cap_cfg = cap_cfg;
    job.cap_gain = cap_gain;
    job.est_k = est_k;
    job.trace = trace;
    job.hints = hints;
    job.act_init = act_init;
    job.dips = job.dips || dips;
  }
  if (all.empty()) {
    std::printf("sweep: no budget to run\n");
    return 2;
  }
  std::printf("sweep: %zu budgets, %d jobs", all.size(), jobs);
  {
    alb::Model reset_model;
    const auto shown = [](int64_t given, uint32_t reset) { return given >= 0 ? static_cast<uint32_t>(given) : reset; };
    std::printf(", CAP_CFG 0x%08x, CAP_GAIN 0x%08x, EST_K 0x%05x%s", shown(cap_cfg, reset_model.shadow_word(ALB_CAP_CFG)),
                shown(cap_gain, reset_model.shadow_word(ALB_CAP_GAIN)), shown(est_k, reset_model.shadow_word(ALB_EST_K)),
                cap_cfg < 0 && cap_gain < 0 && est_k < 0 ? " (reset values)" : "");
  }
  std::printf("\n");
  if (law.per_state)
    std::printf("sweep: per-state activity, FRESH %u ticks, band %u/256, other states %s, a stale state %s\n",
                law.fresh, law.band, law.scale ? "scaled" : "stale", law.reload ? "loaded" : "averaged");
  else
    std::printf("sweep: single activity\n");
  if (memory_profile) std::printf("sweep: memory-bound profile, a share drawn per phase\n");
  if (trim_cfg >= 0 || trim_cfg2 >= 0)
    std::printf("sweep: TRIM_CFG 0x%08x, TRIM_CFG2 0x%08x%s\n",
                static_cast<uint32_t>(trim_cfg >= 0 ? trim_cfg : ALB_TRIM_CFG_RESET),
                static_cast<uint32_t>(trim_cfg2 >= 0 ? trim_cfg2 : ALB_TRIM_CFG2_RESET),
                clean_margins ? ", margins 30 to 32 on every monitor" : "");
  if (law.busy)
    std::printf("sweep: activity per busy cycle, busy share U from blocks without an idle window, PPB from the "
                "cap tick's table\n");
  else
    std::printf("sweep: release 1.5 law, activity per window, PPB from the live table\n");
  std::printf("sweep: %s, e %s, U loads v beyond U/%u\n",
              law.group ? "the activity enters per group of ten windows" : "every window enters the activity",
              law.block_error ? "the block error EB" : "PPB - P100B", 1u << law.busy_jump);
  if (law.skip_after_idle) std::printf("sweep: the window after an idle window is not used\n");
  std::printf("sweep: a used window enters after %u clean windows (%u stretched cycles or fewer, or a stretched "
              "window 2 to %u windows before), idle windows (work pending low in %u of %d cycles) %s, an idle window "
              "enters PPB %s, ACT_INIT %s, |I| up to E/%u\n",
              law.hold, law.stretch_max, law.stretch_quiet + 1, law.idle_low, kWindowCycles,
              law.idle_rule ? "left out of the activity" : "used as any other",
              law.idle_box_measured ? "as measured" : "as predicted",
              act_init >= 0 ? std::to_string(act_init).c_str() : "at its reset value", 1u << law.clamp_shift);
  std::fflush(stdout);

  std::vector<Outcome> outcomes(all.size());
  std::atomic<size_t> next{0};
  std::vector<std::thread> threads;
  for (int t = 0; t < jobs; t++)
    threads.emplace_back([&]() {
      for (size_t k; (k = next++) < all.size();) {
        ClosedLoop loop(all[k]);
        outcomes[k] = loop.run();
      }
    });
  for (std::thread &t : threads) t.join();

  FILE *log = log_path[0] ? std::fopen(log_path, "w") : nullptr;
  int broken = 0;
  for (size_t k = 0; k < all.size(); k++) {
    const Job &j = all[k];
    const Outcome &o = outcomes[k];
    char line[640];
    int used = 0;
    if (j.name[0]) used = std::snprintf(line, sizeof(line), "%s ", j.name);
    used += std::snprintf(line + used, sizeof(line) - used, "I %+.1f..%+.1f mW, ", o.corr_min / 256.0,
                          o.corr_max / 256.0);
    std::snprintf(line + used, sizeof(line) - used,
                  "floor P%d pair P%d/P%d level %.2f place %.3f %s budget %u mW (start %u): worst %.2f%% "
                  "at %.0f us (%.0f mW), span %d, bound %.2f%%, lo %d..%d, n %d..%d, share %.3f, trim rises %llu, "
                  "largest trim %d%s%s",
                  j.floor, j.pair, j.pair + 1, j.level, j.place, j.raise ? "raise" : "cut", j.budget,
                  j.start_budget, 100.0 * o.worst, o.worst_at, o.worst_avg, o.span, 100.0 * j.half_share,
                  o.lo_min, o.lo_max, o.n_min, o.n_max, j.share, static_cast<unsigned long long>(o.trim_rises),
                  o.trim_top, o.reachable ? "" : " (not reachable)",
                  o.worst > 0.03 && o.reachable ? " MISSED" : "");
    if (log) std::fprintf(log, "%s\n", line);
    if (o.worst > 0.03 && o.reachable) std::printf("%s\n", line);
    if (o.pred.misses)
      std::printf("sweep: run %zu: %llu checks outside the double-precision bound of the predicted law, first %s\n",
                  k, static_cast<unsigned long long>(o.pred.misses), o.pred.first.c_str());
    if (!o.error.empty() || o.seq_mismatches || o.budgets_taken < (j.launch_us > 0 ? 1u : 2u) || !o.measured ||
        o.cap_ticks == 0) {
      broken++;
      std::printf("sweep: run %zu broken: %s, %llu sequencer mismatches, %llu budgets taken, %llu cap ticks\n",
                  k, o.error.c_str(), static_cast<unsigned long long>(o.seq_mismatches),
                  static_cast<unsigned long long>(o.budgets_taken), static_cast<unsigned long long>(o.cap_ticks));
    }
  }
  if (log) std::fclose(log);

  // Double-precision bounds of the cap law
  uint64_t windows = 0, groups = 0, block_errors = 0, tables = 0, ticks = 0, misses = 0;
  double worst_a = 0, worst_pp = 0, worst_corr = 0, worst_n = 0, drift = 0;
  for (const Outcome &o : outcomes) {
    windows += o.pred.windows;
    groups += o.pred.groups;
    block_errors += o.pred.block_errors;
    tables += o.pred.tables;
    ticks += o.pred.ticks;
    misses += o.pred.misses;
    worst_a = std::max(worst_a, o.pred.worst_a);
    worst_pp = std::max(worst_pp, o.pred.worst_pp);
    worst_corr = std::max(worst_corr, o.pred.worst_corr);
    worst_n = std::max(worst_n, o.pred.worst_n);
    drift = std::max(drift, o.pred.drift);
  }
  std::printf("sweep: double-precision bounds: %llu windows and %llu groups (a), %llu block errors (EB), %llu "
              "tables (PP), %llu cap ticks (I, E', n), %llu outside; largest share of a bound used: a %.0f%%, "
              "PP %.0f%%, I %.0f%%, n %.0f%%; I against a real integrator %.3f mW\n",
              static_cast<unsigned long long>(windows), static_cast<unsigned long long>(groups),
              static_cast<unsigned long long>(block_errors), static_cast<unsigned long long>(tables),
              static_cast<unsigned long long>(ticks), static_cast<unsigned long long>(misses), 100.0 * worst_a,
              100.0 * worst_pp, 100.0 * worst_corr, 100.0 * worst_n, drift);
  if (misses) broken++;

  // Summary per hold or load case
  if (by_case) {
    bool missed = false;
    for (size_t k = 0; k < all.size();) {
      const char *name = all[k].name;
      double worst = 0, excess = 0;
      int over = 0, runs = 0, span = 0, unreachable = 0, low = 15, high = 0;
      int64_t table_first = -1, table_last = -1;
      bool no_table = false;
      int launch_low = 15, launch_high = -1;
      uint64_t entered_min = ~0ull, stretched_max = 0;
      for (; k < all.size() && std::strcmp(all[k].name, name) == 0; k++) {
        runs++;
        entered_min = std::min(entered_min, outcomes[k].entered_after);
        stretched_max = std::max(stretched_max, outcomes[k].stretched_max);
        if (all[k].launch_us > 0) {
          const int64_t t = outcomes[k].first_table;
          no_table = no_table || t < 0;
          table_first = t >= 0 && (table_first < 0 || t < table_first) ? t : table_first;
          table_last = std::max(table_last, t);
          launch_low = std::min(launch_low, outcomes[k].launch_cmd);
          launch_high = std::max(launch_high, outcomes[k].launch_cmd);
        }
        low = std::min(low, outcomes[k].cmd_low);
        high = std::max(high, outcomes[k].cmd_high);
        span = std::max(span, all[k].excess_only ? 0 : outcomes[k].span);
        if (!outcomes[k].reachable) {
          unreachable++;
          continue;
        }
        worst = std::max(worst, outcomes[k].worst);
        excess = std::max(excess, outcomes[k].worst_over);
        // A pair whose half tick share is over 3% is held to its span alone
        over += outcomes[k].worst > 0.03 && all[k].half_share < 0.03;
      }
      missed = missed || over > 0 || span > 1;
      std::printf("sweep case %-22s %d runs, %d not reachable, %d over 3%%, worst %.2f%%, largest excess %.2f%%, "
                  "largest span %d, commands P%d..P%d\n",
                  name, runs, unreachable, over, 100.0 * worst, 100.0 * std::max(excess, 0.0), span, low, high);
      if (all[k - 1].pulse_every || all[k - 1].droop_every || all[k - 1].quiet_dips)
        std::printf("sweep case %-22s at least %llu windows entered from 300 us after the step, up to %llu "
                    "stretched cycles in a window\n",
                    name, static_cast<unsigned long long>(entered_min), static_cast<unsigned long long>(stretched_max));
      if (launch_high >= 0) {
        missed = missed || no_table;
        if (no_table)
          std::printf("sweep case %-22s a run ended with no valid table\n", name);
        else
          std::printf("sweep case %-22s table valid from %.2f to %.2f us after reset, command at the launch "
                      "P%d..P%d\n",
                      name, table_first / 400.0, table_last / 400.0, launch_low, launch_high);
      }
    }
    if (broken) return 2;
    return missed && !report_only ? 1 : 0;
  }

  // Summary per floor and per pair
  bool missed_meetable = false;
  for (int floor : floors) {
    int measured = 0, unreachable = 0, over = 0, span_over = 0;
    double worst = 0;
    const Job *where = nullptr;
    const Outcome *what = nullptr;
    for (size_t k = 0; k < all.size(); k++) {
      if (all[k].floor != floor) continue;
      const Outcome &o = outcomes[k];
      if (!o.reachable) {
        unreachable++;
        continue;
      }
      measured++;
      if (o.worst > 0.03) over++;
      if (o.span > 1) span_over++;
      if (o.worst > 0.03 && all[k].half_share < 0.03) missed_meetable = true;
      if (o.span > 1) missed_meetable = true;
      if (o.worst >= worst) {
        worst = o.worst;
        where = &all[k];
        what = &o;
      }
    }
    std::printf("sweep floor P%d: %d budgets measured, %d not reachable, %d over 3%%, %d with a span over "
                "one P-state, worst %.2f%%",
                floor, measured, unreachable, over, span_over, 100.0 * worst);
    if (where)
      std::printf(" (pair P%d/P%d, level %.2f, budget %u mW, %.1f%% into the pair, %s, at %.0f us after the step)",
                  where->pair, where->pair + 1, where->level, where->budget, 100.0 * where->place,
                  where->raise ? "raise" : "cut", what->worst_at);
    std::printf("\n");
    for (int b = floor; b < 15; b++) {
      double pair_worst = 0, bound = 0;
      int n = 0, pair_over = 0;
      for (size_t k = 0; k < all.size(); k++) {
        if (all[k].floor != floor || all[k].pair != b || !outcomes[k].reachable) continue;
        n++;
        pair_worst = std::max(pair_worst, outcomes[k].worst);
        bound = std::max(bound, all[k].half_share);
        pair_over += outcomes[k].worst > 0.03;
      }
      if (n) std::printf("  pair P%d/P%d: %d budgets, worst %.2f%%, %d over 3%%, half tick share up to %.2f%%\n",
                         b, b + 1, n, 100.0 * pair_worst, pair_over, 100.0 * bound);
    }
  }
  if (broken) {
    std::printf("sweep: %d runs could not be measured\n", broken);
    return 2;
  }
  if (missed_meetable && !report_only) {
    std::printf("sweep: MISSED, a budget of a pair whose half tick share is under 3%% missed the target\n");
    return 1;
  }
  std::printf("sweep: done\n");
  return 0;
}
