#include "spec.h"

namespace harness {

namespace {

const PstateEntry kResetTable[kPstates] = {
    {80, 50, 6473, 2877},      {100, 100, 10114, 5619},   {110, 150, 12237, 7478},
    {115, 200, 13375, 8545},   {120, 250, 14564, 9709},   {125, 300, 15802, 10974},
    {130, 350, 17092, 12344},  {135, 400, 18432, 13824},  {140, 450, 19823, 15418},
    {145, 500, 21264, 17129},  {150, 550, 22756, 18963},  {155, 600, 24298, 20923},
    {160, 650, 25891, 23014},  {165, 700, 27534, 25240},  {170, 750, 29228, 27604},
    {180, 800, 32768, 32768}};

// TRIM_RSQ and TRIM_LR after reset, for P2 to P15
const uint32_t kTrimRsqReset[kPstates] = {0,      0,      354956, 324761, 298262, 274878,
                                          254140, 235664, 219131, 204279, 190887, 178771,
                                          167772, 157758, 148615, 132561};
const uint32_t kTrimLrReset[kPstates] = {0,     0,     31853, 31894, 31931, 31965, 31997, 32026,
                                         32053, 32078, 32101, 32123, 32144, 32163, 32181, 32214};

int bits(uint32_t value, int lsb, int width) {
  return static_cast<int>((value >> lsb) & ((1u << width) - 1u));
}

}  // namespace

Config::Config() {
  for (int p = 0; p < kPstates; p++) pstate[p] = kResetTable[p];
  for (int s = 0; s < kMonitors; s++) {
    th[s][0] = 20;
    th[s][1] = 16;
    th[s][2] = 12;
    gth[s][0] = 22;
    gth[s][1] = 18;
    gth[s][2] = 14;
  }
  weight.fill(1024);
  for (int g = 0; g < 16; g++) {
    leak_base[g] = 1000 + 300 * g;
    leak_slope[g] = 300;
  }
  for (int p = 0; p < kPstates; p++) {
    trim_rsq[p] = kTrimRsqReset[p];
    trim_lr[p] = kTrimLrReset[p];
  }
}

void Config::apply_write(uint32_t addr, uint32_t data) {
  if (addr >= ALB_TRIM_RSQ(2) && addr <= ALB_TRIM_RSQ(15)) {
    trim_rsq[(addr - ALB_TRIM_RSQ(0)) / 4] = data & 0xFFFFFu;
    return;
  }
  if (addr >= ALB_TRIM_LR(2) && addr <= ALB_TRIM_LR(15)) {
    trim_lr[(addr - ALB_TRIM_LR(0)) / 4] = data & 0xFFFFu;
    return;
  }
  if (addr >= 0x100 && addr < 0x180) {
    int n = (addr - 0x100) / 8;
    if (addr & 4) {
      pstate[n].v2 = bits(data, 0, 16);
      pstate[n].vleak = bits(data, 16, 16);
    } else {
      pstate[n].vid = bits(data, 0, 8);
      pstate[n].ratio = bits(data, 16, 10);
    }
    return;
  }
  if (addr >= ALB_EST_W(0) && addr < ALB_LEAK(0)) {
    int j = (addr - ALB_EST_W(0)) / 4;
    weight[2 * j] = bits(data, 0, 16);
    weight[2 * j + 1] = bits(data, 16, 16);
    return;
  }
  if (addr >= ALB_LEAK(0) && addr < ALB_UTIL_EDGE(0)) {
    int g = (addr - ALB_LEAK(0)) / 4;
    leak_base[g] = bits(data, 0, 16);
    leak_slope[g] = bits(data, 16, 16);
    return;
  }
  if (addr >= ALB_DROOP_TH(0) && addr < ALB_DROOP_TH(4)) {
    int s = (addr - ALB_DROOP_TH(0)) / 4;
    th[s][0] = bits(data, 0, 6);
    th[s][1] = bits(data, 8, 6);
    th[s][2] = bits(data, 16, 6);
    return;
  }
  if (addr >= ALB_DROOP_GTH(0) && addr < ALB_DROOP_GTH(4)) {
    int s = (addr - ALB_DROOP_GTH(0)) / 4;
    gth[s][0] = bits(data, 0, 6);
    gth[s][1] = bits(data, 8, 6);
    gth[s][2] = bits(data, 16, 6);
    return;
  }
  switch (addr) {
    case ALB_BORROW_CFG:
      borrow_en = bits(data, 0, 1);
      lend_en = bits(data, 1, 1);
      west_en = bits(data, 2, 1);
      east_en = bits(data, 3, 1);
      break;
    case ALB_BORROW_REQ:
      borrow_req = bits(data, 0, 16);
      borrow_hyst = bits(data, 16, 16);
      break;
    case ALB_LEND_CFG:
      lend_margin = bits(data, 0, 16);
      lend_max = bits(data, 16, 16);
      break;
    case ALB_POLICY_CFG:
      policy_min = bits(data, 0, 4);
      safe_pstate = bits(data, 4, 4);
      safe_throttle = bits(data, 8, 2);
      break;
    case ALB_QOS_FLOOR:
      qos_floor = bits(data, 0, 4);
      break;
    case ALB_CAP_CFG:
      cap_en = data & 1;
      eshift = bits(data, 4, 4);
      break;
    case ALB_CAP_GAIN:
      kp = static_cast<int16_t>(data & 0xFFFF);
      ki = static_cast<int16_t>(data >> 16);
      break;
    case ALB_THERM_TEMP:
      throt_temp = bits(data, 0, 12);
      trip_temp = bits(data, 16, 12);
      break;
    case ALB_THERM_CFG:
      therm_hyst = bits(data, 0, 12);
      throt_pstate = bits(data, 16, 4);
      trip_pstate = bits(data, 20, 4);
      stale_periods = bits(data, 24, 4);
      stale_pstate = bits(data, 28, 4);
      break;
    case ALB_ILIM_CFG:
      ilim_pstate = bits(data, 0, 4);
      ilim_hold = bits(data, 16, 16);
      break;
    case ALB_PEAK_CFG:
      peak_power = bits(data, 0, 20);
      peak_pstate = bits(data, 24, 4);
      break;
    case ALB_LIMIT_CFG:
      vmax = bits(data, 0, 8);
      brake_pstate = bits(data, 8, 4);
      droop_pstate = bits(data, 12, 4);
      break;
    case ALB_DVFS_CFG:
      slew_cps = bits(data, 0, 8);
      settle_margin = bits(data, 16, 16);
      break;
    case ALB_DVFS_LOCK:
      lock_timeout = bits(data, 0, 16);
      break;
    case ALB_EST_K:
      k_p10 = bits(data, 0, 4);
      k_p100 = bits(data, 4, 4);
      k_p1ms = bits(data, 8, 4);
      k_util = bits(data, 12, 4);
      break;
    case ALB_EST_EWMA0:
      m_p10 = bits(data, 0, 16);
      m_p100 = bits(data, 16, 16);
      break;
    case ALB_EST_EWMA1:
      m_p1ms = bits(data, 0, 16);
      m_util = bits(data, 16, 16);
      break;
    case ALB_DROOP_REL:
      droop_hyst = bits(data, 0, 6);
      droop_hold = bits(data, 16, 16);
      break;
    default:
      break;
  }
}

int vid_pstate(const Config &config, int vid) {
  int best = -1;
  for (int p = 0; p < kPstates; p++)
    if (config.pstate[p].vid <= vid) best = p;
  return best < 0 ? 0 : best;
}

int maxratio(const Config &config, int vid) {
  int best = -1;
  for (int p = 0; p < kPstates; p++)
    if (config.pstate[p].vid <= vid) best = p;
  return best < 0 ? config.pstate[0].ratio : config.pstate[best].ratio;
}

int maxratio(const Config &config, int vid, const std::array<int, kPstates> &trims) {
  int best = -1;
  for (int p = 0; p < kPstates; p++)
    if (config.pstate[p].vid - trims[p] <= vid) best = p;
  return best < 0 ? config.pstate[0].ratio : config.pstate[best].ratio;
}

uint32_t crc32(const uint8_t *data, size_t length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < length; i++) {
    crc ^= data[i];
    for (int b = 0; b < 8; b++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return crc ^ 0xFFFFFFFFu;
}

uint8_t policy_rom_entry(unsigned index) {
  unsigned u = (index >> 9) & 7, t = (index >> 6) & 7, h = (index >> 4) & 3, p = index & 15;
  int delta;
  if (t == 7)
    delta = -3;
  else if (t == 6)
    delta = 0;
  else if (u <= 1 && p >= 3)
    delta = -1;
  else if (u >= 6)
    delta = 2;
  else if (u >= 4)
    delta = 1;
  else
    delta = 0;
  unsigned throttle = t == 7 ? 2 : (t == 6 || h == 0) ? 1 : 0;
  unsigned low = (throttle << 3) | (static_cast<unsigned>(delta) & 7u);
  unsigned parity = __builtin_popcount(low) & 1u;
  return static_cast<uint8_t>((parity << 5) | low);
}

Telemetry unpack_telemetry(const uint32_t *words) {
  auto field = [words](int lsb, int width) -> uint64_t {
    uint64_t value = 0;
    for (int b = 0; b < width; b++) {
      int bit = lsb + b;
      value |= static_cast<uint64_t>((words[bit / 32] >> (bit % 32)) & 1u) << b;
    }
    return value;
  };
  Telemetry t;
  t.g_out = static_cast<uint32_t>(field(12, 16));
  t.g_in = static_cast<uint32_t>(field(28, 17));
  t.alloc = static_cast<uint32_t>(field(45, 20));
  t.drops = static_cast<int>(field(65, 8));
  t.budget = static_cast<uint32_t>(field(73, 20));
  t.p100 = static_cast<uint32_t>(field(93, 20));
  t.temp = static_cast<int>(field(113, 12));
  t.cap_ceil = static_cast<int>(field(125, 4));
  t.settled = static_cast<int>(field(129, 4));
  t.cmd = static_cast<int>(field(133, 4));
  t.reason = static_cast<int>(field(137, 4));
  t.emerg = field(141, 1);
  t.cap_tick = field(142, 1);
  t.period_bnd = field(143, 1);
  t.ts = field(144, 40);
  t.instance_id = static_cast<int>(field(184, 8));
  return t;
}

}  // namespace harness
