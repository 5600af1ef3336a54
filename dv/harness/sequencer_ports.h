#ifndef ALB_HARNESS_SEQUENCER_PORTS_H
#define ALB_HARNESS_SEQUENCER_PORTS_H

#include "../model/alb_model.h"
#include "fll.h"
#include "regulator.h"

namespace harness {

// Sequencer ports as the design would drive them, and the plants' answers, for the model alone
inline void drive_sequencer(alb::Inputs &in, const alb::Model::SeqPorts &ports, const Regulator &regulator,
                            const Fll &fll) {
  in.settled_pstate = ports.settled;
  in.reg_req = ports.reg_req;
  in.reg_vid = ports.reg_vid;
  in.reg_tag = ports.reg_tag;
  in.reg_ack = regulator.ack();
  in.reg_ack_tag = static_cast<unsigned>(regulator.ack_tag()) & 15;
  in.fll_req = ports.fll_req;
  in.fll_tag = ports.fll_tag;
  in.fll_lock = fll.lock();
  in.fll_lock_tag = static_cast<unsigned>(fll.lock_tag()) & 15;
  in.fll_ratio = ports.fll_ratio;
  in.clk_gate = ports.clk_gate;
  in.retain = ports.retain;
}

}  // namespace harness

#endif
