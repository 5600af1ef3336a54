// Closed-loop cap cases of the model on a counter stimulus: the C++ model stands in for the design,
// with the harness's regulator and FLL answering its sequencer and the temperature held at 60 C.
// In every cycle in which the cluster clock runs and work is pending, each of the 32 counters gets
// floor(r) or floor(r) + 1 events at random with mean r = L x ratio / 800 (L the load level, ratio
// the FLL ratio in force), or with --fixed-share=f, r = L x ((1 - f) x ratio / 800 + f). The 100 us
// average is the mean of POWER_1US over the latest 100 windows, checked at every window end from
// 300 us to 600 us after the step, and the command span is checked per 100 us block from 300 us.
//
// Families (--family):
//   gap    : load L0 for 500 us, budget placed in a pair of PRED as read then, 400 us later the level
//            steps to L1 and every window holds one gap of G cycles (G from --gmin to --gmax, drawn
//            per window, placed at random, starting 20 or more cycles after the window's first cycle)
//   alt    : the load alternates between L and a x L every h windows, the level changing --offset
//            cycles after a window's first cycle; 500 us at the level after the step, budget placed
//            in a pair of PRED as read then, 500 us at the level before, then the step
//   step   : 500 us at L1, budget placed in a pair, 500 us at L0, then back to L1
//   bubble : a gap of 400 cycles every 4,000 (1 us every 10 us) at both levels, steps as step
// Each run prints its worst 100 us average against the budget and its widest command span.
// Exit 0 when every run met 3% and one P-state, 1 otherwise.

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <thread>
#include <vector>
#include <mutex>
#include <atomic>

#include "../model/alb_model.h"
#include "fll.h"
#include "sequencer_ports.h"
#include "regulator.h"

namespace {

constexpr int kWin = 400;
constexpr uint64_t kFirstSync = 300;
constexpr uint64_t kSyncInterval = 64ull * 1000 * 4;

uint64_t us(double micro) { return static_cast<uint64_t>(micro * 400.0); }

struct Case {
  std::string family = "gap";
  int seed = 1;
  double l0 = 4, l1 = 15;  // level before and after the step
  double a = 0.5;          // alt: second level factor
  int h = 5;               // alt: windows per level
  int offset = 0;          // alt: cycles into the window at which the level changes
  int gmin = 200, gmax = 260;
  bool gaps_before = false;  // gap: same gaps before the step
  int floor = -1;            // QOS_FLOOR written, -1 for reset
  uint32_t policy_cfg = 0x02F;
  bool policy = true;  // write POLICY_CFG
  int pair = 8;        // budget between PRED[pair] and PRED[pair+1]
  double place = 0.5;
  double fixed = 0;  // share of events that do not follow the clock
  uint32_t budget = 0;  // fixed budget instead of a placed one
  bool trace = false;
  int64_t est_k = -1, cap_gain = -1;
};

struct Result {
  double worst = 0, worst_at = 0;
  int span = 0;
  uint32_t budget = 0;
  int lo_min = 99, lo_max = -1;
  int32_t corr_min = 1 << 30, corr_max = -(1 << 30);
  bool reachable = true;
  std::string error;
};

class Runner {
 public:
  explicit Runner(const Case &c) : c_(c), rng_(0xca5e0000ull + 7919ull * c.seed), srng_(0x5717ull * c.seed + 11) {
    model_.set_sequencer_prediction(true);
  }

  Result run() {
    Result r;
    const uint64_t reset = 8;
    const uint64_t t0 = kFirstSync;  // first sync
    uint64_t budget_at = 0, step_at = 0;
    double before = c_.l0, first = c_.l0;
    if (c_.family == "gap") {
      budget_at = t0 + us(500);
      step_at = budget_at + us(400);
      first = c_.l0;
    } else {  // alt, step, bubble: the level after the step first
      budget_at = t0 + us(500);
      step_at = budget_at + us(500);
      first = c_.l1;
      before = c_.l0;
    }
    const uint64_t from = step_at + us(300), end = step_at + us(600);
    if (c_.policy) apb_.push_back({ALB_POLICY_CFG, c_.policy_cfg});
    apb_.push_back({ALB_PERIOD, 4});
    if (c_.cap_gain >= 0) apb_.push_back({ALB_CAP_GAIN, static_cast<uint32_t>(c_.cap_gain)});
    if (c_.est_k >= 0) apb_.push_back({ALB_EST_K, static_cast<uint32_t>(c_.est_k)});
    if (c_.floor >= 0) apb_.push_back({ALB_QOS_FLOOR, static_cast<uint32_t>(c_.floor)});
    apb_.push_back({ALB_CTRL, ALB_CTRL_COMMIT_REQ});

    std::vector<double> ring(100, 0.0);
    double ring_sum = 0;
    int ring_pos = 0, ring_n = 0;
    uint64_t block_start = from;
    int block_low = 15, block_high = 0;
    double level = first;
    unsigned therm_wait = 0;
    bool therm_ack = false;
    uint64_t last_power_read = 0;
    int gap_start = -1, gap_len = 0;
    for (uint64_t cycle = 0; cycle < end; cycle++) {
      const bool rst = cycle < reset;
      const alb::Outputs &out = model_.outputs();
      const alb::Model::SeqPorts ports = model_.predicted_ports();
      alb::Inputs in;
      in.rst_n = !rst;
      in.gtime = 1000003ull + cycle;
      in.gsync = cycle == kFirstSync || (cycle > kFirstSync && (cycle - kFirstSync) % kSyncInterval == 0);
      in.instance_id = 1;
      regulator_.step(ports.reg_req, static_cast<int>(ports.reg_vid), static_cast<int>(ports.reg_tag), rng_);
      if (rst)
        fll_.reset_to(static_cast<int>(ports.fll_ratio));
      else
        fll_.step(ports.fll_req, static_cast<int>(ports.fll_ratio), static_cast<int>(ports.fll_tag), rng_);
      // Thermal: answer 3 cycles after a request with 960 (60 C)
      therm_ack = false;
      if (therm_wait > 0 && --therm_wait == 0) therm_ack = true;
      if (out.therm_req && !rst) therm_wait = 3;
      in.therm_ack = therm_ack;
      in.therm_temp = 960;

      // Level of the cycle
      if (cycle == step_at) level = (c_.family == "gap") ? c_.l1 : c_.l1;
      if (c_.family != "gap" && cycle == budget_at) level = before;
      const bool aligned = cycle >= kFirstSync;
      const int pos = aligned ? static_cast<int>((cycle - kFirstSync) % kWin) : 0;
      const uint64_t widx = aligned ? (cycle - kFirstSync) / kWin : 0;
      double lv = level;
      bool pend = true;
      if (c_.family == "alt" && aligned) {
        // level changes offset cycles after the first cycle of window m x h
        const uint64_t shifted = cycle - kFirstSync >= static_cast<uint64_t>(c_.offset) ? cycle - kFirstSync - c_.offset : 0;
        const uint64_t half = shifted / (static_cast<uint64_t>(kWin) * c_.h);
        if (half % 2 == 1) lv = level * c_.a;
      }
      if (c_.family == "gap" && aligned && (cycle >= step_at || c_.gaps_before)) {
        if (pos == 0) {
          gap_len = std::uniform_int_distribution<int>(c_.gmin, c_.gmax)(srng_);
          gap_start = std::uniform_int_distribution<int>(20, kWin - gap_len)(srng_);
        }
        if (pos >= gap_start && pos < gap_start + gap_len) pend = false;
      }
      if (c_.family == "bubble" && aligned && cycle >= us(100) && (cycle - kFirstSync) % 4000 < 400) pend = false;
      (void)widx;
      const bool clock_on = !ports.clk_gate && !ports.retain && !rst;
      const double ratio = fll_.ratio();
      const double rate = lv * ((1.0 - c_.fixed) * ratio / 800.0 + c_.fixed);
      const int base = static_cast<int>(std::floor(rate));
      const double frac = rate - base;
      std::uniform_real_distribution<double> u01(0.0, 1.0);
      for (int i = 0; i < 32; i++) {
        int e = 0;
        if (clock_on && pend) e = base + (u01(srng_) < frac ? 1 : 0);
        in.event_inc[i] = static_cast<unsigned>(std::min(15, e)) & 15;
      }
      in.work_pend = pend;
      for (int s = 0; s < 4; s++) in.margin_code[s] = (1u << 31) - 1u;  // 31 ones: no droop
      in.tel_ready = true;
      harness::drive_sequencer(in, ports, regulator_, fll_);

      // Budget: placed from PRED as read in this cycle
      if (cycle == budget_at) {
        const alb::PredTable &t = model_.predictor().table();
        uint32_t b = c_.budget;
        if (!b) {
          const int p = std::clamp(c_.pair, 0, 14);
          b = static_cast<uint32_t>(t.pp[p] + c_.place * (static_cast<double>(t.pp[p + 1]) - t.pp[p]));
        }
        budgets_.push_back(b);
        r.budget = b;
      }
      if (!budget_busy_ && !budgets_.empty() && !rst) {
        budget_value_ = budgets_.front();
        budgets_.pop_front();
        budget_busy_ = true;
      }
      in.budget_valid = budget_busy_ && !rst;
      in.budget = budget_value_ & 0xFFFFF;
      if (in.budget_valid && out.budget_ready) budget_busy_ = false;

      if (!rst && cycle >= reset + 20 && cycle % 4 == 0 && !apb_.empty()) {
        in.apb_access = true;
        in.apb_write = true;
        in.apb_addr = apb_.front().first & 0xFFF;
        in.apb_wdata = apb_.front().second;
        in.apb_strb = 0xF;
        apb_.pop_front();
      }
      model_.observe(ports.settled, in.instance_id);
      model_.step(in);

      // POWER_1US at every window end + 100
      if (aligned && cycle > kFirstSync + kWin && pos == 100) {
        const uint32_t p1 = model_.apb_peek(ALB_POWER_1US, false, 0, 0).data & 0xFFFFF;
        (void)last_power_read;
        ring_sum += p1 - ring[ring_pos];
        ring[ring_pos] = p1;
        ring_pos = (ring_pos + 1) % 100;
        ring_n++;
        if (cycle >= from && ring_n >= 100) {
          double avg = ring_sum / 100.0;
          samples_.push_back(avg);
          double err = std::fabs(avg - r.budget) / r.budget;
          if (err > r.worst) {
            r.worst = err;
            r.worst_at = (cycle - step_at) / 400.0;
          }
        }
      }
      if (cycle >= from && (cycle - kFirstSync) % 4000 == 16 + 1) {
        const alb::PredCapState &st = model_.pred_state();
        r.lo_min = std::min<int>(r.lo_min, st.lo);
        r.lo_max = std::max<int>(r.lo_max, st.lo);
        r.corr_min = std::min(r.corr_min, st.corr);
        r.corr_max = std::max(r.corr_max, st.corr);
      }
      if (c_.trace && cycle >= budget_at && (cycle - kFirstSync) % 4000 == 17) {
        const alb::PredCapState &st = model_.pred_state();
        const alb::PredTable &t = model_.predictor().table();
        std::printf("t %7.1f E' %u I %+8.1f e %+6d lo %2u n %2u cmd P%-2u PP[lo] %u PP[hi] %u P100B %u avg %.0f (%+.2f%%)\n",
                    (static_cast<double>(cycle) - step_at) / 400.0, st.e_eff, st.corr / 256.0, st.error, st.lo,
                    st.n, out.cmd_pstate, t.pp[st.lo], t.pp[std::min(15u, st.lo + 1)], model_.power_box(),
                    ring_sum / 100.0, r.budget ? 100.0 * (ring_sum / 100.0 - r.budget) / r.budget : 0.0);
      }
      const int cmd = static_cast<int>(model_.outputs().cmd_pstate);
      if (cycle >= from) {
        block_low = std::min(block_low, cmd);
        block_high = std::max(block_high, cmd);
        if (cycle + 1 - block_start == us(100)) {
          r.span = std::max(r.span, block_high - block_low);
          block_start = cycle + 1;
          block_low = 15;
          block_high = 0;
        }
      }
    }
    if (self_ && !samples_.empty()) {
      double m = 0;
      for (double x : samples_) m += x;
      m /= samples_.size();
      r.worst = 0;
      for (double x : samples_) r.worst = std::max(r.worst, std::fabs(x - m) / m);
    }
    return r;
  }
  bool self_ = false;
  std::vector<double> samples_;

 private:
  Case c_;
  std::mt19937_64 rng_, srng_;
  alb::Model model_;
  harness::Regulator regulator_;
  harness::Fll fll_;
  std::deque<std::pair<uint32_t, uint32_t>> apb_;
  std::deque<uint32_t> budgets_;
  bool budget_busy_ = false;
  uint32_t budget_value_ = 0;
};

const char *arg(int argc, char **argv, const char *name, const char *fallback) {
  size_t len = std::strlen(name);
  for (int i = argc - 1; i >= 1; i--)
    if (std::strncmp(argv[i], name, len) == 0 && argv[i][len] == '=') return argv[i] + len + 1;
  return fallback;
}

bool self_mode = false;
}  // namespace

int main(int argc, char **argv) {
  Case base;
  base.family = arg(argc, argv, "--family", "gap");
  base.l0 = std::atof(arg(argc, argv, "--l0", base.family == "gap" ? "4" : "15"));
  base.l1 = std::atof(arg(argc, argv, "--l1", "15"));
  base.a = std::atof(arg(argc, argv, "--a", "0.5"));
  base.h = std::atoi(arg(argc, argv, "--h", "5"));
  base.offset = std::atoi(arg(argc, argv, "--offset", "0"));
  base.gmin = std::atoi(arg(argc, argv, "--gmin", "200"));
  base.gmax = std::atoi(arg(argc, argv, "--gmax", "260"));
  base.gaps_before = std::atoi(arg(argc, argv, "--gaps-before", "0")) != 0;
  base.floor = std::atoi(arg(argc, argv, "--floor", "-1"));
  base.policy = std::atoi(arg(argc, argv, "--policy", "1")) != 0;
  base.policy_cfg = static_cast<uint32_t>(std::strtoul(arg(argc, argv, "--policy-cfg", "0x02F"), nullptr, 0));
  base.pair = std::atoi(arg(argc, argv, "--pair", "8"));
  base.place = std::atof(arg(argc, argv, "--place", "0.5"));
  base.fixed = std::atof(arg(argc, argv, "--fixed-share", "0"));
  base.budget = static_cast<uint32_t>(std::atoi(arg(argc, argv, "--budget", "0")));
  base.trace = std::atoi(arg(argc, argv, "--trace", "0")) != 0;
  base.est_k = std::strtoll(arg(argc, argv, "--est-k", "-1"), nullptr, 0);
  base.cap_gain = std::strtoll(arg(argc, argv, "--cap-gain", "-1"), nullptr, 0);
  self_mode = std::atoi(arg(argc, argv, "--self", "0")) != 0;
  const int seeds = std::atoi(arg(argc, argv, "--seeds", "12"));
  const int seed0 = std::atoi(arg(argc, argv, "--seed0", "1"));
  const bool randomize = std::atoi(arg(argc, argv, "--random", "0")) != 0;
  const int jobs = std::atoi(arg(argc, argv, "--jobs", "8"));
  alb::PredLaw law = alb::pred_law();
  law.busy = std::atoi(arg(argc, argv, "--law-busy", law.busy ? "1" : "0")) != 0;
  law.group = std::atoi(arg(argc, argv, "--group", law.group ? "1" : "0")) != 0;
  law.block_error = std::atoi(arg(argc, argv, "--block-error", law.block_error ? "1" : "0")) != 0;
  law.busy_jump = static_cast<unsigned>(std::atoi(arg(argc, argv, "--busy-jump", std::to_string(law.busy_jump).c_str())));
  law.group_min = static_cast<unsigned>(std::atoi(arg(argc, argv, "--group-min", std::to_string(law.group_min).c_str())));
  law.fresh = static_cast<unsigned>(std::atoi(arg(argc, argv, "--fresh", std::to_string(law.fresh).c_str())));
  law.reload = std::string(arg(argc, argv, "--stale", law.reload ? "load" : "keep")) == "load";
  law.band = static_cast<unsigned>(std::atoi(arg(argc, argv, "--band", std::to_string(law.band).c_str())));
  alb::pred_set_law(law);

  std::vector<Case> cases;
  for (int s = 0; s < seeds; s++) {
    Case c = base;
    c.seed = seed0 + s;
    if (randomize) {
      std::mt19937_64 g(0xabcdull * c.seed + 3);
      std::uniform_real_distribution<double> u(0, 1);
      if (c.family == "alt") {
        c.offset = static_cast<int>(u(g) * 400);
        if (base.h == 0) c.h = std::array<int, 3>{1, 2, 5}[g() % 3];
      }
      if (c.family == "gap" && base.gaps_before) {
        c.l0 = c.l1 * (2.0 / 3.0 + u(g) * 2.0 / 3.0);
        c.pair = 4 + static_cast<int>(g() % 9);
      }
      c.place = 0.1 + 0.8 * u(g);
    }
    cases.push_back(c);
  }
  std::vector<Result> results(cases.size());
  std::atomic<size_t> next{0};
  std::vector<std::thread> pool;
  for (int t = 0; t < std::max(1, jobs); t++)
    pool.emplace_back([&] {
      for (size_t i; (i = next++) < cases.size();) { Runner rn(cases[i]); rn.self_ = self_mode; results[i] = rn.run(); }
    });
  for (auto &t : pool) t.join();
  int miss = 0;
  double worst = 0;
  for (size_t i = 0; i < cases.size(); i++) {
    const Result &r = results[i];
    const bool bad = r.worst > 0.03 || r.span > 1;
    miss += bad;
    worst = std::max(worst, r.worst);
    std::printf("seed %2d h %d off %3d pair %2d place %.2f budget %6u worst %5.2f%% at %5.1f us span %d lo %d..%d I %+.0f..%+.0f%s\n",
                cases[i].seed, cases[i].h, cases[i].offset, cases[i].pair, cases[i].place, r.budget, 100 * r.worst,
                r.worst_at, r.span, r.lo_min, r.lo_max, r.corr_min / 256.0, r.corr_max / 256.0, bad ? "  MISS" : "");
  }
  std::printf("capcases %s: %d of %zu miss, worst %.2f%%\n", base.family.c_str(), miss, cases.size(), 100 * worst);
  return miss ? 1 : 0;
}
