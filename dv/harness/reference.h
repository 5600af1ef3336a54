#ifndef ALB_HARNESS_REFERENCE_H
#define ALB_HARNESS_REFERENCE_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "../model/alb_model.h"
#include "ports.h"

namespace harness {

struct ModelTally {
  uint64_t cycles = 0;       // cycles in which the command register was compared
  uint64_t commands = 0;     // cycles in which the model or the design issued a command
  uint64_t scheduled = 0;    // loads of a decision, each at B+16
  uint64_t lowered = 0;      // lowerings by a limit outside a load
  uint64_t mismatches = 0;
  uint64_t other_mismatches = 0;  // droop, issue throttle, thermal request, mailbox, telemetry, IRQ
  uint64_t telemetry = 0;         // records compared field by field, each once
  uint64_t apb = 0;               // accesses whose PSLVERR, and read data where fixed, were compared
  uint64_t apb_mismatches = 0;
  uint64_t by_reason[16] = {};    // commands issued, by the design's reason code
  // Sequencer, predicted by the model
  uint64_t reg_requests = 0;      // regulator requests compared (VID and tag)
  uint64_t fll_requests = 0;      // FLL requests compared (ratio and tag)
  uint64_t gate_changes = 0;      // changes of o_clk_gate and o_retain
  uint64_t settled_changes = 0;   // changes of o_settled_pstate
  uint64_t sequencer_steps = 0;   // port steps that matched the prediction
  uint64_t sequencer_mismatches = 0;
  uint64_t events = 0;            // event records popped and compared
  uint64_t sequencer_events = 0;  // of which sequencer records
  uint64_t event_mismatches = 0;
  uint64_t overflow_records = 0;  // OVERFLOW records read, and the drops they count
  uint64_t events_dropped = 0;
  uint64_t drains = 0;            // logs read until empty with nothing predicted left
  uint64_t link_cycles = 0;       // cycles of o_link_w and o_link_e compared, per side
  uint64_t lease_records = 0;     // LEASE and LINK_ERR records read from the design's log
  uint64_t link_err_records = 0;
  uint64_t apb_ready_checked = 0;  // access phases whose PREADY was compared
  uint64_t apb_back_to_back = 0;   // setup phases in the cycle after a completed access phase
  uint64_t visit_reads_waited = 0;
  uint64_t pops_meeting_write = 0;  // EVT_LO pops in a cycle in which the model writes a record
};

// Transaction-level model of one instance, stepped with the port traffic of that instance
class Reference {
 public:
  explicit Reference(int instance) : instance_(instance) { model_.set_sequencer_prediction(true); }

  // Compares the outputs of this cycle, then steps the model with its inputs.
  // Returns one line per disagreement.
  std::vector<std::string> cycle(uint64_t cycle, uint64_t gtime, bool gsync, const Inputs &in,
                                 const Outputs &out);

  const ModelTally &tally() const { return tally_; }
  const alb::Model &model() const { return model_; }

  // An EVT_LO read of the latest cycle found no record and the model's FIFO is empty as well
  bool log_drained() const { return log_empty_ && model_.events_pending() == 0; }
  // Records held in the model's FIFO
  unsigned events_unread() const { return model_.events_pending(); }

 private:
  void feed(uint64_t gtime, bool gsync, const Inputs &in, const Outputs &out);
  void compare_command(uint64_t cycle, const Outputs &out, std::vector<std::string> &errors);
  void compare_outputs(const Inputs &in, const Outputs &out, std::vector<std::string> &errors);
  void compare_apb(const Inputs &in, const Outputs &out, std::vector<std::string> &errors);
  void count_sequencer(const Outputs &out, bool in_reset);
  void compare_ready(const Inputs &in, const Outputs &out, std::vector<std::string> &errors);

  int instance_;
  alb::Model model_;
  alb::LogChecker log_checker_;
  bool log_empty_ = false;
  bool gate_prev_ = true, retain_prev_ = true;
  int settled_prev_ = 0;
  alb::Inputs inputs_;
  bool reset_seen_ = false;
  uint64_t since_reset_ = 0;  // 1 in the first cycle after reset
  bool access_prev_ = false;
  int wait_cycles_ = 0;        // of the access phase in progress
  bool load_due_ = false;    // the model loads a decision for this cycle
  uint64_t load_boundary_ = 0;
  bool tel_held_ = false;  // the record of the cycle before was not taken
  uint64_t tel_ts_ = 0;
  ModelTally tally_;
};

std::string reason_name(int reason);

// Double-precision model of the predicted-power law. The activity is kept as a real EWMA over the
// groups that the estimator entered: each group's activity is (sum of s x 1024 / ratio) x 400 / (sum
// of busy) over the same windows that the fixed-point model added to it, and the group rules (one
// group and one state, GROUP_MIN windows, the close one window end after the last add) are applied
// here again from the windows added. Per state as well under the per-state law, which takes its
// freshness and fill decisions from the predictor's trace. With the group law off every used window
// enters on its own with s x 1024 / ratio x 400 / busy. U is a real EWMA of v / 32768 over the blocks
// that counted, loaded where the fixed-point U loaded. Every table formed is recomputed from them
// with the same temperature and factors, and with F x U. EB is checked at every block end against
// (sum of x - sum of P1us) / 16 of the block's windows. At every cap tick the correction, E' and n
// are recomputed in real arithmetic from the fixed-point error of the tick (EB, or PPB - P100B with
// the block error off) and the state before the tick. Each check has its bound:
//  - a: 0.05% of the real activity plus 3 units (the reciprocal's floor, the window floor and the
//    EWMA floor);
//  - PP: 0.1% of the real power plus 3 mW (a, the rounding of F and the two floors);
//  - EB: the floor of the real quotient, below it by less than 1 mW;
//  - I: 1/256 mW (the floor of the product); E': 1 mW plus 2/256 (the two products and the
//    floor to whole mW);
//  - n: 0.5 of the real count 10 (E' - PP[lo]) / (PP[hi] - PP[lo]) clamped to [0, 10].
class PredReference {
 public:
  // After every model step: takes a new window or table from the predictor's trace
  void step(const alb::Model &model);
  // At B+16 of a cap tick, with the snapshot of B (budget, PPB, P100B, EB, table) and the state
  // before and after the tick
  void tick(uint32_t budget, uint32_t ppb, uint32_t p100b, int32_t block_error, const alb::PredTable &table,
            const alb::PredCapState &before, const alb::PredCapState &after, int kp, int ki, unsigned eshift);

  uint64_t windows = 0, groups = 0, blocks = 0, block_errors = 0, tables = 0, ticks = 0, misses = 0;
  double worst_a = 0, worst_pp = 0, worst_corr = 0, worst_n = 0;  // share of each bound used
  double drift = 0;  // largest |I - I_real| with I_real integrated in real arithmetic since reset
  std::string first;

 private:
  void miss(const char *what, double fixed, double real);
  void enter(const alb::Model &model, const alb::PredTrace &t, double x);
  double a_real_ = 0;
  bool seen_ = false;
  std::array<double, alb::kPredStates> a_state_real_{};  // per-state law
  std::array<bool, alb::kPredStates> state_seen_{};
  uint64_t last_cycle_ = 0;
  double corr_real_ = 0;
  double u_real_ = 1.0;

  // Group sums in real arithmetic
  double group_x_ = 0;
  unsigned group_busy_ = 0, group_count_ = 0, group_state_ = 0;
  uint64_t group_id_ = 0;

  // Block sum of x for EB
  uint64_t block_x_ = 0;
};

}  // namespace harness

#endif
