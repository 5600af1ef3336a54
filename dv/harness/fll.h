#ifndef ALB_HARNESS_FLL_H
#define ALB_HARNESS_FLL_H

#include <random>

namespace harness {

// Frequency-locked loop in ratio units (2 MHz). The output moves linearly to
// a new ratio over the lock time and then reports lock with the request tag.
class Fll {
 public:
  struct Settings {
    int latency = 2;
    int lock_min = 80;
    int lock_max = 300;
    double drop_lock_rate = 0;  // chance of never locking, to exercise LOCK_TIMEOUT
  };

  void configure(const Settings &settings) { settings_ = settings; }
  void reset_to(int ratio);
  void step(bool req, int ratio, int tag, std::mt19937_64 &rng);
  bool lock() const { return lock_; }
  int lock_tag() const { return lock_tag_; }
  double ratio() const { return ratio_; }
  int target() const { return target_; }

 private:
  Settings settings_;
  double ratio_ = 50;
  double start_ = 50;
  int target_ = 50;
  int tag_ = 0;
  int pending_ratio_ = -1, pending_tag_ = 0, pending_wait_ = 0;
  int lock_time_ = 0, elapsed_ = 0;
  bool locking_ = false;
  bool drop_ = false;
  bool lock_ = false;
  int lock_tag_ = 0;
};

}  // namespace harness

#endif
