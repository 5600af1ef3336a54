#include "regulator.h"

namespace harness {

Regulator::Regulator() {}

void Regulator::start_mid_slew(int vid, int target) {
  vid_ = vid;
  target_ = target;
  step_wait_ = settings_.cycles_per_step;
  settle_wait_ = -1;
  pending_vid_ = -1;
}

void Regulator::step(bool req, int vid, int tag, std::mt19937_64 &rng) {
  ack_ = false;

  // LATE ACK OF A SUPERSEDED REQUEST
  if (stale_tag_ >= 0 && --stale_wait_ <= 0) {
    ack_ = true;
    ack_tag_ = stale_tag_;
    stale_tag_ = -1;
  }

  // REQUEST PIPELINE
  if (req) {
    if (settle_wait_ >= 0 || slewing()) {
      std::uniform_real_distribution<double> coin(0.0, 1.0);
      if (coin(rng) < settings_.stale_ack_rate) {
        stale_tag_ = tag_;
        stale_wait_ = 20 + static_cast<int>(rng() % 200);
      }
    }
    pending_vid_ = vid;
    pending_tag_ = tag;
    pending_wait_ = settings_.latency;
  }
  if (pending_vid_ >= 0 && --pending_wait_ <= 0) {
    target_ = pending_vid_;
    tag_ = pending_tag_;
    pending_vid_ = -1;
    step_wait_ = settings_.cycles_per_step;
    settle_wait_ = vid_ == target_ ? settings_.settle : -1;
  }

  // SLEW
  if (vid_ != target_) {
    if (--step_wait_ <= 0) {
      vid_ += vid_ < target_ ? 1 : -1;
      step_wait_ = settings_.cycles_per_step;
      if (vid_ == target_) settle_wait_ = settings_.settle;
    }
  } else if (settle_wait_ > 0) {
    if (--settle_wait_ == 0) {
      settle_wait_ = -1;
      if (!settings_.drop_acks && !ack_) {
        ack_ = true;
        ack_tag_ = tag_;
      }
    }
  }
}

}  // namespace harness
