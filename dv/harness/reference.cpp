#include "reference.h"

#include <cstdio>

namespace harness {

std::string reason_name(int reason) {
  static const char *kNames[16] = {"POLICY", "CAP",   "FLOOR",    "SAFE", "BOOT", "5",
                                   "6",      "7",     "BRAKE",    "TRIP", "DROOP", "ILIM",
                                   "THROTTLE", "PEAK", "VMAX",    "STALE"};
  return kNames[reason & 15];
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

  // APB access phase that completes in this cycle
  m.apb_access = in.psel && in.penable && out.pready;
  m.apb_write = in.pwrite;
  m.apb_addr = in.paddr & 0xFFF;
  m.apb_wdata = in.pwdata;
  m.apb_strb = in.pstrb & 15;

  // Sequencer ports as observed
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
}

std::vector<std::string> Reference::cycle(uint64_t cycle, uint64_t gtime, bool gsync,
                                          const Inputs &in, const Outputs &out) {
  std::vector<std::string> errors;

  // The design's outputs are defined from the cycle after its first reset cycle
  if (reset_seen_) {
    const alb::Outputs &e = model_.outputs();
    tally_.cycles++;
    bool expected_valid = e.cmd_valid;
    bool differs = out.cmd_valid != expected_valid ||
                   out.cmd_pstate != static_cast<int>(e.cmd_pstate) ||
                   out.cmd_reason != static_cast<int>(e.cmd_reason) ||
                   out.cmd_emerg != e.cmd_emerg;
    if (expected_valid || out.cmd_valid) tally_.commands++;
    if (load_due_) {
      tally_.scheduled++;
      if (cycle != load_boundary_ + kCmdSlot) {
        char text[160];
        std::snprintf(text, sizeof(text), "model loads the decision of boundary %llu at B+%lld",
                      static_cast<unsigned long long>(load_boundary_),
                      static_cast<long long>(cycle - load_boundary_));
        errors.push_back(text);
      }
    } else if (expected_valid) {
      tally_.lowered++;
    }
    if (differs) {
      tally_.mismatches++;
      char text[320];
      std::snprintf(text, sizeof(text),
                    "command differs from the model at B+%lld: expected valid %d P%u %s emerg %d, "
                    "seen valid %d P%d %s emerg %d (settled P%d, limits 0x%02x)",
                    static_cast<long long>(cycle - model_.last_boundary()), expected_valid,
                    e.cmd_pstate, reason_name(static_cast<int>(e.cmd_reason)).c_str(), e.cmd_emerg,
                    out.cmd_valid, out.cmd_pstate, reason_name(out.cmd_reason).c_str(),
                    out.cmd_emerg, out.settled, model_.limit_active());
      errors.push_back(text);
    }
  }
  if (!in.rst_n) reset_seen_ = true;

  // Step with the inputs of this cycle
  feed(gtime, gsync, in, out);
  unsigned loads_before = model_.boundaries_loaded();
  model_.observe(inputs_.settled_pstate, inputs_.instance_id);
  model_.step(inputs_);
  load_due_ = in.rst_n && model_.boundaries_loaded() != loads_before;
  load_boundary_ = model_.last_boundary();
  if (model_.cycle() != cycle + 1) errors.push_back("model cycle count out of step");
  return errors;
}

}  // namespace harness
