#ifndef ALB_HARNESS_REGULATOR_H
#define ALB_HARNESS_REGULATOR_H

#include <cstdint>
#include <random>

namespace harness {

// Rail in VID steps (5 mV). The rail moves one step every cycles_per_step
// after a response latency, then settles and acknowledges with the tag.
class Regulator {
 public:
  struct Settings {
    int latency = 4;
    int cycles_per_step = 3;
    int settle = 12;
    bool drop_acks = false;     // force the sequencer onto its timeout
    double stale_ack_rate = 0;  // chance of acknowledging a superseded request late
  };

  Regulator();
  void configure(const Settings &settings) { settings_ = settings; }
  void start_mid_slew(int vid, int target);

  // One cycle: request ports of the cycle in, acknowledge of the cycle out
  void step(bool req, int vid, int tag, std::mt19937_64 &rng);
  bool ack() const { return ack_; }
  int ack_tag() const { return ack_tag_; }
  int vid() const { return vid_; }
  int target() const { return target_; }
  double volts() const { return vid_ * 0.005; }
  bool slewing() const { return vid_ != target_; }

 private:
  Settings settings_;
  int vid_ = 110;
  int target_ = 110;
  int tag_ = 0;
  int pending_vid_ = -1, pending_tag_ = 0, pending_wait_ = 0;
  int step_wait_ = 0;
  int settle_wait_ = -1;
  bool ack_ = false;
  int ack_tag_ = 0;
  int stale_tag_ = -1, stale_wait_ = 0;
};

}  // namespace harness

#endif
