#ifndef ALB_HARNESS_LANE_H
#define ALB_HARNESS_LANE_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "activity.h"
#include "droop_model.h"
#include "estimator.h"
#include "fll.h"
#include "lease.h"
#include "margin.h"
#include "ports.h"
#include "reference.h"
#include "regulator.h"
#include "spec.h"
#include "thermal.h"

namespace harness {

using ApbDone = std::function<void(uint32_t data, bool error, uint64_t cycle)>;

struct ApbOp {
  bool write;
  uint32_t addr, data, strb;
  ApbDone done;
};

class ApbDriver {
 public:
  void push(const ApbOp &op) { queue_.push_back(op); }
  bool idle() const { return state_ == kIdle && queue_.empty(); }
  size_t depth() const { return queue_.size(); }
  void drive(Inputs &in, bool in_reset);
  void sample(const Outputs &out, uint64_t cycle, bool in_reset);
  // A queued transfer follows the last one back to back with this share, else after 1 to 3 idle
  // cycles. Without it every queued transfer follows back to back.
  void mix_idle(int back_to_back_pct, uint64_t seed) {
    back_to_back_pct_ = back_to_back_pct;
    rng_.seed(seed);
  }

 private:
  enum State { kIdle, kSetup, kAccess };
  State state_ = kIdle;
  ApbOp current_;
  std::deque<ApbOp> queue_;
  int back_to_back_pct_ = 100;
  int idle_left_ = 0;
  std::mt19937_64 rng_;
};

struct Boundary {
  uint64_t cycle;
  uint64_t gtime;
  bool period, cap;
  bool abandoned;
  uint32_t budget, p100;  // snapshot of cycle B
  int temp;
  int cmd, reason, settled;  // command register in B+16
  bool emerg;
  bool transferred;          // A has come from a budget transfer since reset
  Lease lease;               // lease in force from B, from the link traffic
  uint32_t box = 0;          // P100B of the model in cycle B
};

// Budgets of a decision boundary, for the conservation check. A reset record marks the start of a
// reset, and an unknown one a boundary whose budgets were never shown (abandoned, or cut by a reset).
struct BudgetRecord {
  enum Kind { kBoundary, kUnknown, kReset };
  uint64_t cycle;
  Kind kind;
  bool transferred;
  uint32_t alloc;      // handed out by the harness and committed at the boundary
  uint32_t effective;  // telemetry budget field
  uint32_t lent;       // G_out of the lease in force from the boundary, from the link traffic
};

struct EstResult {
  uint64_t visible;
  EstimateFixed fixed;
  EstimateDouble exact;
};

struct BoxVisible {
  uint64_t visible;
  BoxResult box;
};

// The model's P100B at every cap tick against the harness's own fixed-point boxcar and the real
// average of the same windows (see BoxResult)
struct LawTally {
  uint64_t box_ticks = 0, box_misses = 0, box_mismatches = 0;
  double box_worst_used = 0;  // largest |P100B - real| / tolerance
  double box_worst_rel = 0;   // largest |P100B - real| / real, real of 1000 mW or more
  uint64_t box_reads = 0;     // POWER_BOX reads compared with the harness's boxcar
};

struct DroopStats {
  uint64_t crossings = 0;
  uint64_t crossings_in_pre = 0;  // crossing cycle with o_pre_stretch high
  uint64_t stretch_measured = 0, throttle_measured = 0;
  int stretch_min = 1 << 30, stretch_max = -1;
  int throttle_min = 1 << 30, throttle_max = -1;
};

// Droop entries (rises of o_droop_stretch) and stretch cycles since the last reset, from the ports,
// and the entries of the whole run
struct HintStats {
  struct Entry {
    uint64_t cycle;
    bool pre;     // o_pre_stretch high in the entry cycle
  };
  std::vector<Entry> entries;
  std::vector<uint64_t> pre_cycles;  // cycles with o_pre_stretch high
  uint64_t run_entries[2][2] = {};  // whole run, [at a launch][o_pre_stretch high]
  uint64_t counters_read = 0, counters_checked = 0;
  uint64_t counter[ALB_N_HINT_CNT] = {};  // last values read
};

// Plant energy over the whole run and, per settled P-state, the cycles, the table VID less the
// trim in force and the rail's actual VID, summed over the cycles settled there. Trim moves are
// counted as VID requests made while the command is the settled active P-state, within four cycles
// of a cycle in which the model's sequencer was idle.
struct TrimStats {
  double energy_pj = 0;
  uint64_t moves = 0;
  uint64_t cycles_in_force = 0;  // settled at a P-state with a trim in force
  uint64_t windows_corrected = 0;  // estimator windows with corrected factors
  std::array<uint64_t, kPstates> cycles{};
  std::array<double, kPstates> trimmed_vid{};
  std::array<double, kPstates> rail_vid{};
};

class Lane {
 public:
  Lane(int id, uint64_t seed);

  // CYCLE
  void drive(uint64_t cycle, uint64_t gtime, bool gsync, const Outputs &out, Inputs &in);
  void check(uint64_t cycle, uint64_t gtime, bool gsync, const Outputs &out, const Inputs &in);

  // STIMULUS
  void write(uint32_t addr, uint32_t data, ApbDone done = nullptr);
  void write_strb(uint32_t addr, uint32_t data, uint32_t strb, ApbDone done = nullptr);
  void read(uint32_t addr, ApbDone done);
  void write_cfg(uint32_t addr, uint32_t data, ApbDone done = nullptr);  // shadow register
  void commit();
  void send_budget(uint32_t milliwatts) { budgets_.push_back(milliwatts); }
  void assert_reset(int cycles) { reset_left_ = cycles; }
  // The FLL runs on through a reset of the block, ramp and pending lock included
  void keep_fll_in_reset(bool keep) { keep_fll_ = keep; }
  void set_brake(bool level) { brake_ = level; }
  void set_ilim(bool level) { ilim_ = level; }
  void set_tel_ready_rate(double rate) { tel_ready_rate_ = rate; }
  void enable_est_reads(bool enable) { est_reads_ = enable; }
  void enable_background_apb(bool enable) { background_apb_ = enable; }
  // VISIT_ADDR writes followed by VISIT_DATA reads in the background traffic
  void enable_visit_reads(bool enable) { visit_reads_ = enable; }
  void mix_idle(int back_to_back_pct) { apb_.mix_idle(back_to_back_pct, rng_()); }
  void enable_patch_loads(bool enable) { patch_loads_ = enable; }
  // Share of patch entries changed or made faulty, and of loads armed with a wrong CRC
  void set_patch_variation(double changed, double faulty, double bad_crc) {
    patch_changed_ = changed;
    patch_faulty_ = faulty;
    patch_bad_crc_ = bad_crc;
  }
  // Authenticated loads: the strap high, a key and the fuse floor, and shares of the loads that carry
  // a tag with one bit flipped or a version below the floor
  void enable_auth(const std::array<uint8_t, 32> &key, uint32_t fuse_floor, double bad_tag, double old_version);
  void fail(uint64_t cycle, const std::string &message);
  // Reads EVT_LO until the log and the model's are empty together, then STATUS and EVT_COUNT
  static constexpr int kDrainReads = 600;
  void drain_log();
  // Reads the eleven hint counters and checks DROOP_PRE, DROOP_BARE and PRE_CYCLES against the
  // harness's own counts
  void read_hint_counters();
  bool drain_done() const { return drain_done_; }
  bool apb_idle() const { return apb_.idle(); }

  // STATE SEEN BY TESTS
  int id() const { return id_; }
  bool in_reset() const { return reset_left_ > 0 || !reset_released_; }
  bool aligned() const { return aligned_; }
  uint64_t restart() const { return restart_; }
  int period_active() const { return period_act_; }
  const Config &active() const { return active_; }
  const Config &shadow() const { return shadow_; }
  const std::deque<Boundary> &boundaries() const { return boundaries_; }
  int errors() const { return errors_; }
  const std::string &first_error() const { return first_error_; }
  double power_mw() const { return power_mw_; }
  double power_avg_100us() const;
  int cmd() const { return cmd_; }
  int reason() const { return reason_; }
  int settled() const { return settled_; }
  uint32_t budget_active() const { return budget_active_; }
  int stale_count() const { return stale_count_; }
  bool settle_in_flight() const { return settle_wait_; }
  int requested_vid() const { return req_vid_; }
  int settled_vid() const { return settled_vid_; }
  uint64_t reset_release() const { return reset_release_cycle_; }
  std::mt19937_64 &rng() { return rng_; }
  const ModelTally &model_tally() const { return reference_.tally(); }
  const LeaseTracker &leases() const { return lease_tracker_; }
  LeaseTracker &leases() { return lease_tracker_; }
  bool synced() const { return synced_; }
  bool transferred() const { return budget_transferred_; }
  std::deque<BudgetRecord> budget_records;
  const BudgetRecord *budget_record_at(uint64_t cycle) const;  // latest at or before the cycle
  bool model_sequencer_busy() const { return reference_.model().sequencer_busy(); }
  const alb::Model &model() const { return reference_.model(); }
  // Trims in force in the cycle being checked, in VID steps per P-state, as the model predicts
  const std::array<int, kPstates> &trims_in_force() const { return trims_now_; }

  // PLANTS
  Regulator regulator;
  Fll fll;
  Thermal thermal;
  MarginMonitors margins;
  Activity activity;

  // FIGURES
  DroopStats droop;
  HintStats hints;
  TrimStats trim;
  uint64_t loads_checked = 0, loads_missed = 0, loads_unexpected = 0;
  int load_latency_min = 1 << 30, load_latency_max = -1;
  uint64_t tel_checked = 0;
  LawTally law;
  uint64_t est_compared = 0, est_mismatch = 0;
  double est_worst_rel = 0;
  std::string est_worst_field;
  uint64_t freq_checked = 0, limit_checked = 0;
  uint64_t patch_switches = 0, apb_ops = 0, budgets_sent = 0;
  uint64_t auth_passes = 0, auth_tag_refusals = 0, auth_version_refusals = 0;
  int brake_latency_max = -1;
  std::vector<std::pair<uint64_t, int>> cmd_trace;  // cycle, command on every change

 private:
  static constexpr int kPowerWindow = 40000;  // 100 us

  void predict_timebase(uint64_t cycle, uint64_t gtime, bool gsync, const Outputs &out);
  void track_links(uint64_t cycle, bool gsync, const Outputs &out);
  void check_commands(uint64_t cycle, const Outputs &out);
  void check_limits(uint64_t cycle, const Outputs &out, const Inputs &in);
  void check_sequencer(uint64_t cycle, const Outputs &out, const Inputs &in);
  void check_droop(uint64_t cycle, const Outputs &out, const Inputs &in);
  void track_estimator(uint64_t cycle, const Outputs &out, const Inputs &in);
  void track_power(const Inputs &in);
  void track_hints(uint64_t cycle, const Outputs &out, const Inputs &in);
  void track_trim(uint64_t cycle, const Outputs &out);
  void background(uint64_t cycle);
  void start_patch_load();
  void poll_patch();
  void check_auth_status(uint32_t data, uint64_t at);
  void reset_state();
  void record_budget(const BudgetRecord &record);
  void drain_read();
  DroopModel::Flag transition_flag(uint64_t cycle) const;
  const EstResult *est_visible(uint64_t cycle) const;
  const BoxResult *box_visible(uint64_t cycle) const;
  void check_cap_law(uint64_t cycle);

  int id_;
  std::mt19937_64 rng_;
  Reference reference_;
  LeaseTracker lease_tracker_;
  ApbDriver apb_;
  Config active_, shadow_;
  Config ceiling_config_;  // active copy of the cycle before
  bool commit_pending_ = false;
  uint64_t commit_written_ = 0;

  // Stimulus
  int reset_left_ = 8;
  bool keep_fll_ = false;
  bool reset_released_ = false;
  bool in_reset_before_ = false;
  uint64_t reset_release_cycle_ = 0;
  bool brake_ = false, ilim_ = false;
  std::deque<uint32_t> budgets_;
  bool budget_busy_ = false;
  uint32_t budget_value_ = 0;
  double tel_ready_rate_ = 1.0;
  bool est_reads_ = false, background_apb_ = false, patch_loads_ = false, visit_reads_ = false;
  int patch_stage_ = 0;
  double patch_changed_ = 0, patch_faulty_ = 0, patch_bad_crc_ = 0;
  bool patch_crc_wrong_ = false;
  bool auth_ = false;
  std::array<uint8_t, 32> auth_key_{};
  uint32_t auth_fuse_ = 0, auth_floor_ = 0;  // fuse input, AUTH_FLOOR as the switches raise it
  double auth_bad_tag_ = 0, auth_old_version_ = 0;
  uint32_t auth_version_ = 0;  // of the load in flight
  int auth_expect_ = 0;        // reason code of the load in flight, 0 for a pass
  unsigned auth_fails_ = 0;    // refusals since reset
  bool auth_flag_ = false;     // a pass has switched in since reset

  // Timebase prediction
  bool aligned_ = false;
  uint64_t restart_ = 0, window_origin_ = 0;
  int period_act_ = 4, period_shadow_ = 4;
  std::deque<Boundary> boundaries_;

  // Command and limits
  int cmd_ = 2, settled_ = 0, reason_ = ALB_RSN_BOOT;
  int ceiling_prev_ = 15;
  int stale_ceiling_prev_[2] = {15, 15};
  std::deque<bool> brake_pin_;
  bool trip_ = false, throt_ = false;
  int ilim_count_ = 0;
  bool ilim_prev_ = false;
  bool therm_outstanding_ = false;
  int latest_temp_ = 0;           // visible this cycle
  int latest_temp_next_ = 0;
  bool accepted_since_boundary_ = false;
  int stale_count_ = 0;
  uint32_t budget_pending_ = 0xFFFFF, budget_active_ = 0xFFFFF;
  uint32_t budget_pending_next_ = 0xFFFFF;
  bool transfer_pending_ = false, transfer_pending_next_ = false, budget_transferred_ = false;

  // Alignment by sync or FREE_START, and restarts
  bool synced_ = false;
  bool restart_now_ = false;
  uint64_t free_start_at_ = 0;

  // Sequencer ports
  int req_vid_ = 0, req_ratio_ = 50, settled_vid_ = 0;
  bool settle_wait_ = false, boot_wait_ = false, boot_acked_ = false;
  bool req_trimmed_ = false;  // the latest VID request carried a trim
  uint64_t settle_req_ = 0, settle_lo_ = 0, settle_hi_ = 0, settle_done_ = 0;
  bool lock_wait_ = false;
  uint64_t lock_req_ = 0;
  bool prev_gate_ = true, prev_retain_ = true;
  int prev_cmd_ = 2;
  uint64_t brake_pin_high_since_ = 0;
  bool brake_pin_level_ = false;

  // Droop
  DroopModel droop_model_;
  std::array<int, kMonitors> margin_now_ = {32, 32, 32, 32};
  int droop_level_prev_ = 0;
  std::vector<uint64_t> stretch_pending_, throttle_pending_;
  struct DroopTrace {
    std::array<int, kMonitors> margin;
    bool stretch, throttle;
    int flag;
  };
  std::deque<DroopTrace> droop_history_;
  bool stretch_prev_ = false, pre_prev_ = false;
  bool launch_open_ = false;
  uint64_t launch_until_ = 0;

  // Trims in force and the VIDs of the sequencer's table copy, from the model, in this cycle
  std::array<int, kPstates> trims_now_{};
  std::array<int, kPstates> seq_vid_now_{};
  uint64_t idle_cycle_ = 0;  // latest cycle with the model's sequencer idle
  int trim_latched_now_ = 0;  // trim latched by the model's transition in flight

  // Estimator
  EstimatorModel est_model_;
  std::array<uint32_t, kEvents> counts_ = {};
  std::deque<EstResult> est_results_;
  std::deque<BoxVisible> box_results_;
  uint32_t box_now_ = 0;  // the model's P100B in the cycle being checked

  // Plant power
  std::vector<float> power_ring_;
  double power_sum_ = 0;
  int power_pos_ = 0, power_count_ = 0;
  double power_mw_ = 0;
  double thermal_energy_ = 0;
  int thermal_cycles_ = 0;

  // Log drain at the end of a test
  int drain_reads_ = 0;
  bool drain_done_ = false;

  int errors_ = 0;
  std::string first_error_;
};

}  // namespace harness

#endif
