#ifndef ALB_HARNESS_SPEC_H
#define ALB_HARNESS_SPEC_H

#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

#include "../../sw/include/alb_pcu_regs.h"

namespace harness {

constexpr int kInstances = 4;
constexpr int kPstates = 16;
constexpr int kMonitors = 4;
constexpr int kEvents = 32;
constexpr int kGridCycles = 1000;
constexpr int kWindowCycles = 400;
constexpr int kCapTickSteps = 4;
constexpr int kEstLatency = 64;
constexpr int kBoxLatency = 72;  // window end + 1 to P100B visible
constexpr int kCmdSlot = 16;
constexpr double kCycleNs = 2.5;
constexpr int kVidFull = 180;  // 0.9 V
constexpr int kRatioFull = 800;

struct PstateEntry {
  int vid;
  int ratio;
  int v2;
  int vleak;
};

// Harness copy of the active configuration, in register units
struct Config {
  std::array<PstateEntry, kPstates> pstate;
  int policy_min = 1, safe_pstate = 2, safe_throttle = 0;
  int qos_floor = 0;
  bool cap_en = true;
  int eshift = 8, kp = 8192, ki = 26214;
  int throt_temp = 1520, trip_temp = 1680, therm_hyst = 32;
  int throt_pstate = 8, trip_pstate = 2, stale_periods = 3, stale_pstate = 4;
  int ilim_pstate = 6, ilim_hold = 4000;
  int peak_power = 60000, peak_pstate = 10;
  int vmax = 255, brake_pstate = 2, droop_pstate = 5;
  int slew_cps = 4, settle_margin = 40, lock_timeout = 2000;
  int k_p10 = 3, k_p100 = 6, k_p1ms = 9, k_util = 3;
  int m_p10 = 49893, m_p100 = 41734, m_p1ms = 33538, m_util = 49893;  // EWMA coefficients
  int droop_hyst = 2, droop_hold = 64;
  bool borrow_en = false, lend_en = false, west_en = false, east_en = false;
  int borrow_req = 0, borrow_hyst = 0, lend_margin = 0, lend_max = 0;
  int th[kMonitors][3];   // level 1 to 3
  int gth[kMonitors][3];  // guard set
  std::array<int, kEvents> weight;
  std::array<int, 16> leak_base, leak_slope;
  std::array<uint32_t, kPstates> trim_rsq, trim_lr;  // entries 0 and 1 unused

  Config();
  void apply_write(uint32_t addr, uint32_t data);  // shadow register decode
};

int maxratio(const Config &config, int vid);
// Ratio of the highest P-state whose VID less its trim in force is at most vid
int maxratio(const Config &config, int vid, const std::array<int, kPstates> &trims);
int vid_pstate(const Config &config, int vid);  // highest P-state whose VID <= vid, or 0

uint32_t crc32(const uint8_t *data, size_t length);
uint8_t policy_rom_entry(unsigned index);

// Telemetry record fields (tel_rec_t, 192 bits)
constexpr int kTelWords = 6;
struct Telemetry {
  int instance_id;
  uint64_t ts;
  bool period_bnd, cap_tick, emerg;
  int reason, cmd, settled, cap_ceil, temp;
  uint32_t p100, budget;
  int drops;
  uint32_t alloc, g_in, g_out;
};

Telemetry unpack_telemetry(const uint32_t *words);

}  // namespace harness

#endif
