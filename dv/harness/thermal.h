#ifndef ALB_HARNESS_THERMAL_H
#define ALB_HARNESS_THERMAL_H

#include <random>

namespace harness {

// Two-node RC network (junction and heat sink to ambient) with a sampling
// sensor that answers each request after a latency.
class Thermal {
 public:
  struct Settings {
    double ambient = 40.0;       // degC
    double r_junction = 0.4;     // K/W, junction to sink
    double tau_junction = 200e-6;
    double r_sink = 0.6;         // K/W, sink to ambient
    double tau_sink = 5e-3;
    int latency_min = 20;
    int latency_max = 120;
  };

  void configure(const Settings &settings) { settings_ = settings; }
  void set_junction(double degc) { junction_ = degc; }
  void set_sink(double degc) { sink_ = degc; }

  // Power in watts over the last dt seconds
  void advance(double watts, double dt);

  // Sensor port; a forced reading replaces the junction temperature, silence drops answers
  void step(bool req, std::mt19937_64 &rng);
  void force_reading(int counts) { forced_ = counts; }
  void release_reading() { forced_ = -1; }
  void set_silent(bool silent) { silent_ = silent; }
  bool ack() const { return ack_; }
  int temp() const { return temp_; }
  double junction() const { return junction_; }
  int counts() const;

 private:
  Settings settings_;
  double junction_ = 50.0;
  double sink_ = 45.0;
  int wait_ = -1;
  int forced_ = -1;
  bool silent_ = false;
  bool ack_ = false;
  int temp_ = 0;
};

}  // namespace harness

#endif
