#ifndef ALB_HARNESS_PORTS_H
#define ALB_HARNESS_PORTS_H

#include <array>
#include <cstdint>

#include "spec.h"

namespace harness {

struct Outputs {
  uint32_t prdata;
  bool pready, pslverr, irq;
  bool therm_req;
  bool reg_req;
  int reg_vid, reg_tag;
  bool fll_req;
  int fll_ratio, fll_tag;
  bool clk_gate, retain, stretch, throttle;
  bool pre_stretch;
  int issue_throttle;
  bool budget_ready, tel_valid;
  uint32_t tel_words[kTelWords];
  bool cmd_valid;
  int cmd_pstate, cmd_reason;
  bool cmd_emerg;
  int settled;
  uint32_t link_w, link_e;        // o_link_w, o_link_e
  uint32_t link_w_rx, link_e_rx;  // what i_link_w, i_link_e carry this cycle
};

struct Inputs {
  bool rst_n = false;
  bool psel = false, penable = false, pwrite = false;
  uint32_t paddr = 0, pwdata = 0, pstrb = 0;
  std::array<uint32_t, kMonitors> margin_code = {~0u, ~0u, ~0u, ~0u};
  std::array<int, kEvents> event_inc = {};
  bool therm_ack = false;
  int therm_temp = 0;
  bool reg_ack = false;
  int reg_ack_tag = 0;
  bool reg_ilim = false;
  bool fll_lock = false;
  int fll_lock_tag = 0;
  bool brake = false, work_pend = false;
  bool hint_valid = false;
  int hint_lead = 0, hint_step = 0;
  bool budget_valid = false;
  uint32_t budget = 0;
  bool tel_ready = true;
  bool auth_required = false, auth_key_valid = false;
  std::array<uint8_t, 32> auth_key = {};  // byte 0 in bits 255:248
  uint32_t auth_floor = 0;
};

}  // namespace harness

#endif
