#include "fll.h"

namespace harness {

void Fll::reset_to(int ratio) {
  ratio_ = ratio;
  start_ = ratio;
  target_ = ratio;
  locking_ = false;
  pending_ratio_ = -1;
  lock_ = false;
}

void Fll::step(bool req, int ratio, int tag, std::mt19937_64 &rng) {
  lock_ = false;

  if (req) {
    pending_ratio_ = ratio;
    pending_tag_ = tag;
    pending_wait_ = settings_.latency;
  }
  if (pending_ratio_ >= 0 && --pending_wait_ <= 0) {
    start_ = ratio_;
    target_ = pending_ratio_;
    tag_ = pending_tag_;
    pending_ratio_ = -1;
    std::uniform_int_distribution<int> time(settings_.lock_min, settings_.lock_max);
    std::uniform_real_distribution<double> coin(0.0, 1.0);
    lock_time_ = time(rng);
    elapsed_ = 0;
    locking_ = true;
    drop_ = coin(rng) < settings_.drop_lock_rate;
  }

  // RELOCK
  if (locking_) {
    elapsed_++;
    double progress = elapsed_ >= lock_time_ ? 1.0 : static_cast<double>(elapsed_) / lock_time_;
    ratio_ = start_ + (target_ - start_) * progress;
    if (elapsed_ >= lock_time_) {
      ratio_ = target_;
      locking_ = false;
      if (!drop_) {
        lock_ = true;
        lock_tag_ = tag_;
      }
    }
  }
}

}  // namespace harness
