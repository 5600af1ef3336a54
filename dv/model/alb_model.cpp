#include "alb_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace alb {

namespace {

// RESET P-STATE TABLE
const PstateEntry kResetTable[kNumPstate] = {
    {80, 50, 6473, 2877},     {100, 100, 10114, 5619},  {110, 150, 12237, 7478},
    {115, 200, 13375, 8545},  {120, 250, 14564, 9709},  {125, 300, 15802, 10974},
    {130, 350, 17092, 12344}, {135, 400, 18432, 13824}, {140, 450, 19823, 15418},
    {145, 500, 21264, 17129}, {150, 550, 22756, 18963}, {155, 600, 24298, 20923},
    {160, 650, 25891, 23014}, {165, 700, 27534, 25240}, {170, 750, 29228, 27604},
    {180, 800, 32768, 32768}};

constexpr unsigned kShadowBase = 0x080;
constexpr unsigned kBootPstate = 2;

bool sequencer_code(unsigned code) { return code >= ALB_EVT_DVFS_DONE && code <= ALB_EVT_TABLE_ADOPT; }
constexpr unsigned kShadowEnd = 0x300;

unsigned word_index(unsigned addr) { return (addr - kShadowBase) >> 2; }

// Writable bits of each shadowed register, 0 for a gap
uint32_t shadow_mask(unsigned addr) {
  if (addr >= 0x0C0 && addr < 0x0E0) return 0x003F3F3F;
  if (addr >= 0x100 && addr < 0x180) return (addr & 4) ? 0xFFFFFFFF : 0x03FF00FF;
  if (addr >= 0x180 && addr < 0x200) return 0xFFFFFFFF;
  if (addr >= 0x200 && addr < 0x220) return 0xFFFF;
  if (addr >= 0x220 && addr < 0x240) return 0xFFF;
  if (addr >= 0x240 && addr < 0x24C) return 0x1FFFFF;
  if (addr >= ALB_TRIM_RSQ(2) && addr <= ALB_TRIM_RSQ(15)) return 0xFFFFF;
  if (addr >= ALB_TRIM_LR(2) && addr <= ALB_TRIM_LR(15)) return 0xFFFF;
  switch (addr) {
    case ALB_POLICY_CFG: return 0x3FF;
    case ALB_QOS_FLOOR: return 0xF;
    case ALB_CAP_CFG: return 0xF1;
    case ALB_CAP_GAIN: return 0xFFFFFFFF;
    case ALB_THERM_TEMP: return 0x0FFF0FFF;
    case ALB_THERM_CFG: return 0xFFFF0FFF;
    case ALB_ILIM_CFG: return 0xFFFF000F;
    case ALB_PEAK_CFG: return 0x0F0FFFFF;
    case ALB_LIMIT_CFG: return 0xFFFF;
    case ALB_DVFS_CFG: return 0xFFFF00FF;
    case ALB_DVFS_LOCK: return 0xFFFF;
    case ALB_EST_K: return 0xFFFFF;
    case ALB_EST_EWMA0: return 0xFFFFFFFF;
    case ALB_EST_EWMA1: return 0xFFFFFFFF;
    case ALB_DROOP_REL: return 0xFFFF003F;
    case ALB_BORROW_CFG: return 0xF;
    case ALB_BORROW_REQ: return 0xFFFFFFFF;
    case ALB_LEND_CFG: return 0xFFFFFFFF;
    case ALB_HINT_CFG: return 0x001FFFF1;
    case ALB_HINT_DUTY: return ALB_HINT_AL_MASK;
    case ALB_HEAD_HYST: return 0xFFFFF;
    case ALB_TRIM_CFG: return 0xFFFFFFF1;
    case ALB_TRIM_CFG2: return 0xFFFFF1FF;
    case ALB_TRIM_TARGET: return 0x3F3F3F3F;
    case kPredCfgAddr: return 0xFFFFFF;
    case ALB_VISIT_CFG: return ALB_VISIT_EN;
    default: return 0;
  }
}

int64_t sign21(uint32_t value) {
  value &= 0x1FFFFF;
  return (value & 0x100000) ? static_cast<int64_t>(value) - 0x200000 : value;
}

int sign16(uint32_t value) {
  value &= 0xFFFF;
  return (value & 0x8000) ? static_cast<int>(value) - 0x10000 : static_cast<int>(value);
}

uint32_t merge_strobes(uint32_t old_value, uint32_t wdata, unsigned strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if (strb & (1u << b)) mask |= 0xFFu << (8 * b);
  return (old_value & ~mask) | (wdata & mask);
}

bool mapped(unsigned addr) {
  if (addr <= ALB_CAP_STATE) return true;
  if (TrimModel::owns(addr)) return true;
  if (addr >= 0x080 && addr <= ALB_LEND_CFG) return true;
  if (addr >= 0x0C0 && addr <= ALB_TRIM_TARGET) return true;
  if (addr == kPredCfgAddr) return true;
  if (addr == ALB_VISIT_CFG || VisitModel::owns(addr)) return true;
  if (HintModel::owns(addr)) return true;
  if (addr >= 0x100 && addr < 0x250) return true;
  if (addr == ALB_EST_EWMA0 || addr == ALB_EST_EWMA1) return true;
  if (addr >= ALB_TRIM_RSQ(2) && addr <= ALB_TRIM_RSQ(15)) return true;
  if (addr >= ALB_TRIM_LR(2) && addr <= ALB_TRIM_LR(15)) return true;
  if (addr >= 0x300 && addr <= 0x314) return true;
  if (addr >= kPatchVersionAddr && addr <= kAuthStatusAddr) return true;
  if (addr >= kPatchTagAddr && addr < kPatchTagAddr + 32) return true;
  if (addr >= 0x400 && addr <= 0x408) return true;
  if (addr >= 0x500 && addr < 0x500 + 8 * 24) return true;
  return false;
}

bool read_only(unsigned addr) {
  if (VisitModel::owns(addr)) return VisitModel::read_only(addr);
  switch (addr) {
    case ALB_ID:
    case ALB_VERSION:
    case ALB_INSTANCE:
    case ALB_LIVE:
    case ALB_TEMP:
    case ALB_PERIOD_ACT:
    case ALB_BUDGET_ACT:
    case ALB_POWER_1US:
    case ALB_POWER_10US:
    case ALB_POWER_100US:
    case ALB_POWER_1MS:
    case ALB_UTIL:
    case ALB_TEL_DROPS:
    case ALB_BUDGET_EFF:
    case ALB_LEASE_W:
    case ALB_LEASE_E:
    case ALB_LINK_DROPS:
    case ALB_HINT_STATUS:
    case ALB_POWER_BOX:
    case ALB_CAP_STATE:
    case ALB_PATCH_STATUS:
    case ALB_PATCH_CRC_CALC:
    case kAuthStatusAddr:
    case ALB_EVT_COUNT:
    case ALB_EVT_LO:
    case ALB_EVT_HI:
      return true;
    default:
      return addr >= 0x500 || TrimModel::owns(addr);
  }
}

}  // namespace

// CRC AND POLICY RULE
uint32_t crc32(const uint8_t *data, size_t length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < length; i++) {
    crc ^= data[i];
    for (int b = 0; b < 8; b++) crc = (crc >> 1) ^ ((crc & 1) ? 0xEDB88320u : 0);
  }
  return crc ^ 0xFFFFFFFFu;
}

uint8_t policy_rom_entry(unsigned index) {
  unsigned u = (index >> 9) & 7;
  unsigned t = (index >> 6) & 7;
  unsigned h = (index >> 4) & 3;
  unsigned p = index & 15;
  int delta;
  if (t == 7) delta = -3;
  else if (t == 6) delta = 0;
  else if (u <= 1 && p >= 3) delta = -1;
  else if (u >= 6) delta = 2;
  else if (u >= 4) delta = 1;
  else delta = 0;
  unsigned throttle = (t == 7) ? 2 : ((t == 6 || h == 0) ? 1 : 0);
  unsigned bits = (throttle << 3) | (static_cast<unsigned>(delta) & 7);
  unsigned parity = __builtin_popcount(bits) & 1;
  return static_cast<uint8_t>((parity << 5) | bits);
}

bool policy_entry_faulty(uint8_t entry) {
  return (__builtin_popcount(entry & 0x3F) & 1) || ((entry & 7) == 4);
}

int policy_entry_delta(uint8_t entry) {
  int delta = entry & 7;
  return delta >= 4 ? delta - 8 : delta;
}

int policy_entry_throttle(uint8_t entry) { return (entry >> 3) & 3; }

// ESTIMATOR
EstResult est_window_fixed(const EstConfig &config, const EstWindow &window) {
  uint64_t dynamic_sum = 0;
  uint64_t total = 0;
  for (int i = 0; i < kNumEvent; i++) {
    dynamic_sum += static_cast<uint64_t>(window.count[i]) * config.weight[i];
    total += window.count[i];
  }
  uint64_t scaled = std::min<uint64_t>(dynamic_sum >> 12, 0xFFFFFFFFull);
  uint64_t dyn = std::min<uint64_t>((scaled * window.v2) >> 15, 0xFFFFF);
  unsigned seg = (window.temp >> 8) & 15;
  unsigned off = window.temp & 0xFF;
  uint64_t lt = std::min<uint64_t>(config.leak_base[seg] + ((static_cast<uint64_t>(config.leak_slope[seg]) * off) >> 8), 65535);
  uint64_t leak = (lt * window.vleak) >> 15;
  EstResult result;
  result.p1us = static_cast<uint32_t>(std::min<uint64_t>(dyn + leak, 0xFFFFF));
  result.activity = static_cast<uint32_t>(std::min<uint64_t>(total / 4, 65535));
  result.s = static_cast<uint32_t>(scaled);
  result.lt = static_cast<uint32_t>(lt);
  return result;
}

uint32_t ewma_step(uint32_t state, uint32_t input, unsigned shift, unsigned coeff, unsigned state_bits) {
  int64_t diff = (static_cast<int64_t>(input) << 12) - static_cast<int64_t>(state);
  int64_t step = (diff * static_cast<int64_t>(coeff & 0xFFFF)) >> (shift + 16);  // rounds toward minus infinity
  int64_t next = static_cast<int64_t>(state) + step;
  uint64_t mask = (state_bits >= 64) ? ~0ull : ((1ull << state_bits) - 1);
  return static_cast<uint32_t>(static_cast<uint64_t>(next) & mask);
}

double est_window_double(const EstConfig &config, const EstWindow &window) {
  double dynamic_sum = 0;
  for (int i = 0; i < kNumEvent; i++) dynamic_sum += double(window.count[i]) * config.weight[i];
  double dyn = dynamic_sum / 4096.0 * window.v2 / 32768.0;
  unsigned seg = (window.temp >> 8) & 15;
  double lt = config.leak_base[seg] + config.leak_slope[seg] * double(window.temp & 0xFF) / 256.0;
  double leak = lt * window.vleak / 32768.0;
  return std::min(dyn + leak, 1048575.0);
}

uint32_t box_p100b(uint64_t bx) {
  bx &= (1ull << 27) - 1;
  return static_cast<uint32_t>(std::min<uint64_t>((bx * kBoxScale) >> 19, 0xFFFFF));
}

// QUANTIZER
unsigned quant_bin(int64_t value, const int64_t *edges, int n_edges, int64_t hyst, unsigned bin) {
  unsigned up = 0, dn = 0;
  for (int j = 0; j < n_edges; j++) {
    if (value > edges[j] + hyst) up++;
    if (value + hyst >= edges[j]) dn++;
  }
  if (up > bin) return up;
  if (dn < bin) return dn;
  return bin;
}

bool TelRecord::operator==(const TelRecord &o) const {
  return instance_id == o.instance_id && ts == o.ts && period_bnd == o.period_bnd &&
         cap_tick == o.cap_tick && emerg == o.emerg && reason == o.reason && cmd == o.cmd &&
         settled == o.settled && cap_ceil == o.cap_ceil && temp == o.temp && p100 == o.p100 &&
         budget == o.budget && drops == o.drops && alloc == o.alloc && g_in == o.g_in && g_out == o.g_out;
}

// LINK MESSAGES AND LEASES
LinkMsg LinkMsg::unpack(uint32_t bits) {
  LinkMsg m;
  m.valid = (bits & ALB_LINK_VALID) != 0;
  m.grant = (bits & ALB_LINK_GRANT) != 0;
  m.tag = (bits >> ALB_LINK_TAG_SHIFT) & 3;
  m.amount = bits & ALB_LINK_AMOUNT_MASK;
  return m;
}

uint32_t LinkMsg::pack() const {
  if (!valid) return 0;
  return ALB_LINK_VALID | (grant ? ALB_LINK_GRANT : 0u) | ((tag & 3) << ALB_LINK_TAG_SHIFT) |
         (amount & ALB_LINK_AMOUNT_MASK);
}

unsigned Lease::flags() const {
  return (g_in[kSideWest] ? ALB_LEASE_W_IN : 0u) | (g_out[kSideWest] ? ALB_LEASE_W_OUT : 0u) |
         (g_in[kSideEast] ? ALB_LEASE_E_IN : 0u) | (g_out[kSideEast] ? ALB_LEASE_E_OUT : 0u);
}

// MODEL
// Banks are not cleared at reset, so only the constructor forgets them
Model::Model() {
  for (auto &b : bank_) b.fill(0);
  for (auto &b : word_loaded_) b.fill(false);
  reset();
}

void Model::reset_config() {
  shadow_.fill(0);
  auto set = [this](unsigned addr, uint32_t value) { shadow_[word_index(addr)] = value; };
  set(ALB_POLICY_CFG, 0x021);
  set(ALB_QOS_FLOOR, 0);
  set(ALB_CAP_CFG, ALB_CAP_CFG_RESET);
  set(ALB_CAP_GAIN, ALB_CAP_GAIN_RESET);
  set(ALB_THERM_TEMP, 0x069005F0);
  set(ALB_THERM_CFG, 0x43280020);
  set(ALB_ILIM_CFG, 0x0FA00006);
  set(ALB_PEAK_CFG, 0x0A00EA60);
  set(ALB_LIMIT_CFG, 0x52FF);
  set(ALB_DVFS_CFG, 0x00280004);
  set(ALB_DVFS_LOCK, 0x07D0);
  set(ALB_EST_K, ALB_EST_K_RESET);
  set(ALB_EST_EWMA0, ALB_EST_EWMA0_RESET);
  set(ALB_EST_EWMA1, ALB_EST_EWMA1_RESET);
  set(ALB_DROOP_REL, 0x00400002);
  set(ALB_HINT_CFG, 0x00078880);
  set(ALB_HINT_DUTY, 0x50);
  for (unsigned s = 0; s < 4; s++) {
    set(ALB_DROOP_TH(s), 0x000C1014);
    set(ALB_DROOP_GTH(s), 0x000E1216);
  }
  for (unsigned n = 0; n < 16; n++) {
    set(ALB_PST_A(n), kResetTable[n].vid | (kResetTable[n].ratio << 16));
    set(ALB_PST_B(n), kResetTable[n].v2 | (kResetTable[n].vleak << 16));
  }
  for (unsigned j = 0; j < 16; j++) set(ALB_EST_W(j), 0x04000400);
  for (unsigned g = 0; g < 16; g++) set(ALB_LEAK(g), (1000 + 300 * g) | (300u << 16));
  for (unsigned j = 0; j < 7; j++) {
    set(ALB_UTIL_EDGE(j), 1000 * (j + 1));
    set(ALB_TEMP_EDGE(j), 640 + 160 * j);
  }
  set(ALB_UTIL_HYST, 100);
  set(ALB_TEMP_HYST, 16);
  set(ALB_HEAD_EDGE(0), static_cast<uint32_t>(-2000) & 0x1FFFFF);
  set(ALB_HEAD_EDGE(1), 0);
  set(ALB_HEAD_EDGE(2), 2000);
  set(ALB_HEAD_HYST, 200);
  set(ALB_TRIM_CFG, ALB_TRIM_CFG_RESET);
  set(ALB_TRIM_CFG2, ALB_TRIM_CFG2_RESET);
  set(ALB_TRIM_TARGET, ALB_TRIM_TARGET_RESET);
  set(kPredCfgAddr, kActInitReset);
  for (unsigned n = 2; n < 16; n++) {
    set(ALB_TRIM_RSQ(n), kTrimRsqReset[n]);
    set(ALB_TRIM_LR(n), kTrimLrReset[n]);
  }
  active_ = shadow_;
  decode_active();
}

void Model::decode_active() {
  for (unsigned n = 0; n < 16; n++) table_[n] = active_entry(n);
  for (unsigned j = 0; j < 16; j++) {
    uint32_t w = active_word(ALB_EST_W(j));
    est_cfg_.weight[2 * j] = w & 0xFFFF;
    est_cfg_.weight[2 * j + 1] = w >> 16;
    uint32_t l = active_word(ALB_LEAK(j));
    est_cfg_.leak_base[j] = l & 0xFFFF;
    est_cfg_.leak_slope[j] = l >> 16;
  }
  uint32_t k = active_word(ALB_EST_K);
  est_cfg_.k_p10 = k & 15;
  est_cfg_.k_p100 = (k >> 4) & 15;
  est_cfg_.k_p1ms = (k >> 8) & 15;
  est_cfg_.k_util = (k >> 12) & 15;
  uint32_t m0 = active_word(ALB_EST_EWMA0);
  uint32_t m1 = active_word(ALB_EST_EWMA1);
  est_cfg_.m_p10 = m0 & 0xFFFF;
  est_cfg_.m_p100 = m0 >> 16;
  est_cfg_.m_p1ms = m1 & 0xFFFF;
  est_cfg_.m_util = m1 >> 16;
}

PstateEntry Model::active_entry(unsigned p) const {
  uint32_t a = active_word(ALB_PST_A(p));
  uint32_t b = active_word(ALB_PST_B(p));
  return PstateEntry{a & 0xFF, (a >> 16) & 0x3FF, b & 0xFFFF, b >> 16};
}

uint32_t Model::active_word(unsigned addr) const { return active_[word_index(addr)]; }
uint32_t Model::shadow_word(unsigned addr) const { return shadow_[word_index(addr)]; }

bool Model::table_ordered(const uint32_t *words) const {
  for (unsigned n = 1; n < 16; n++) {
    uint32_t lo = words[word_index(ALB_PST_A(n - 1))];
    uint32_t hi = words[word_index(ALB_PST_A(n))];
    if ((hi & 0xFF) < (lo & 0xFF)) return false;
    if (((hi >> 16) & 0x3FF) < ((lo >> 16) & 0x3FF)) return false;
  }
  return true;
}

// Target rule of the shadow trim configuration, applied with the shadow TRIM_EN set
bool Model::trim_commit_ok(const std::array<uint32_t, kShadowWords> &words) const {
  const TrimConfig config = TrimConfig::decode(words[word_index(ALB_TRIM_CFG)], words[word_index(ALB_TRIM_CFG2)],
                                               words[word_index(ALB_TRIM_TARGET)]);
  if (!config.enable) return true;
  if (config.mask == 0) return false;
  const unsigned hyst = words[word_index(ALB_DROOP_REL)] & 0x3F;
  for (unsigned s = 0; s < 4; s++) {
    if (!(config.mask & (1u << s))) continue;
    const unsigned gth1 = words[word_index(ALB_DROOP_GTH(s))] & 0x3F;
    if (config.target[s] <= gth1 + hyst) return false;
  }
  return true;
}

unsigned Model::vmax_ceiling() const {
  unsigned vmax = active_word(ALB_LIMIT_CFG) & 0xFF;
  unsigned ceiling = 0;
  for (unsigned p = 0; p < 16; p++)
    if (table_[p].vid <= vmax) ceiling = p;
  return ceiling;
}

void Model::reset() {
  out_ = Outputs();
  reset_config();
  commit_req_ = false;
  hist_freeze_ = false;
  period_shadow_ = period_act_ = 4;
  aligned_ = false;
  free_start_pending_ = false;
  s0_ = 0;
  grid_pos_ = period_step_ = cap_step_ = window_pos_ = 0;
  boundary_now_ = false;
  bins_ = Bins();
  prop_ = 2;
  prop_reason_ = ALB_RSN_POLICY;
  prop_throttle_ = 0;
  held_raise_ = 0;
  pred_.reset();
  pred_cap_ = PredCapState();
  pred_started_ = false;
  decision_ = Decision();
  decision_age_ = -1;
  tel_pending_ = false;
  budget_pending_ = budget_active_ = 0xFFFFF;
  budget_written_ = alloc_from_transfer_ = false;
  borrow_reset();
  counts_.fill(0);
  est_result_pending_ = false;
  ewma_p10_ = ewma_p100_ = ewma_p1ms_ = ewma_util_ = 0;
  p1us_ = p10_ = p100_ = p1ms_ = util_ = 0;
  peak_update_ = false;
  block_sums_.fill(0);
  block_slot_ = 0;
  block_acc_ = 0;
  windows_closed_ = 0;
  box_pending_ = false;
  box_due_ = 0;
  box_next_ = 0;
  p100b_ = 0;
  therm_outstanding_ = false;
  temp_ = 0;
  temp_since_boundary_ = false;
  stale_count_ = 0;
  trip_ = throttle_ = false;
  limit_active_ = 0;
  limit_ceiling_.fill(15);
  brake_sync1_ = brake_sync2_ = false;
  ilim_count_ = 0;
  vmax_ceiling_ = vmax_ceiling();
  peak_active_ = false;
  code_reg_.fill(0xFFFFFFFF);
  droop_level_ = droop_level_prev_ = droop_hold_ = 0;
  vtrans_ = false;
  vtrans_end_ = false;
  vtrans_tag_ = 0;
  settled_vid_ = 0;
  requested_vid_ = 0;
  boot_wait_ = true;
  // A word written just before the reset may or may not have reached the macro
  if (bank_write_cycle_ + 2 >= cycle_) word_loaded_[bank_write_bank_][bank_write_addr_] = false;
  crc_known_ = true;
  patch_addr_ = patch_lane_ = 0;
  patch_word_.fill(0);
  patch_state_ = 0;
  patch_active_ = false;
  active_bank_ = 1;
  fallback_ = check_ok_ = check_fail_ = false;
  patch_crc_ = patch_crc_calc_ = 0;
  tel_drops_ = 0;
  auth_lock_ = false;
  auth_floor_ = 0;
  patch_version_ = 0;
  patch_tag_.fill(0);
  tag_check_ = tag_running_ = false;
  tag_calc_.fill(0);
  tag_key_valid_ = false;
  auth_flag_ = false;
  check_crc_match_ = false;
  auth_last_ = auth_reason_ = auth_fail_count_ = 0;
  next_cycle_events_.clear();
  policy_due_.clear();
  stamped_.clear();
  for (auto &q : pend_) q.clear();
  drops_since_overflow_ = 0;
  evt_drops = 0;
  expected_events.clear();
  epoch_due_ = false;
  first_cycle_ = true;
  ram_fetch_ = false;
  evt_high_ = 0;
  window_closed_ = false;
  est_due_ = 0;
  status_ = status_set_ = status_clear_ = 0;
  irq_en_ = 0;
  hist_.fill(0);
  hist_ovf_.fill(false);
  hist_clear_ = false;
  settled_seen_ = settled_prev_ = 0;
  tick_ceiling_shown_ = false;
  lock_wait_ = false;
  lock_tmo_next_ = false;
  therm_lost_next_ = false;
  seq_reset();
  hint_.reset();
  trim_.reset();
  visit_.reset();
  trim_now_.fill(0);
  adopt_copy_ = false;
  rise_slot_ = rise_slot_next_ = false;
  est_latch_ = TrimLatch();
  est_table_latch_ = TrimLatch();
  est_v2_used_ = est_vleak_used_ = 0;
}

uint32_t Model::live_word(uint32_t &mask) const {
  unsigned settled = seq_predict_ ? settled_p_ : settled_seen_;
  unsigned ceiling = pred_cap_.ceiling;
  if (tick_ceiling_shown_ && cycle_ <= tick_ceiling_end_) ceiling = tick_ceiling_;
  if (!(active_word(ALB_CAP_CFG) & 1)) ceiling = 15;
  uint32_t word = (out_.cmd_pstate & 15) | ((out_.cmd_reason & 15) << 4) | ((settled & 15) << 8) |
                  ((droop_level_ & 3) << 12) | (fallback_ ? 1u << 15 : 0u) | (aligned_ ? 1u << 16 : 0u) |
                  ((ceiling & 15) << 20) | ((limit_active_ & 0xFF) << 24);
  mask = 0xFFFFFFFFu;
  if (seq_predict_) {
    if (busy_ || adopt_run_) word |= ALB_LIVE_IN_FLIGHT;
  } else {
    mask &= ~ALB_LIVE_IN_FLIGHT;
  }
  return word;
}

// An event enters its pending queue at the end of the cycle it is stamped in, and the event log
// step of that cycle decides whether it is taken or dropped.
void Model::raise_event(int source, unsigned code, unsigned data, uint64_t ts, uint32_t status_bits) {
  status_set_ |= status_bits;
  EventRecord record{ts & 0xFFFFFFFFFFull, code, data & 0xFFFF};
  record.any_data = code == ALB_EVT_CRC_FAIL && !crc_known_;
  stamped_.push_back({source, record});
}

// APB
ReadResult Model::apb_peek(unsigned addr, bool write, uint32_t wdata, unsigned strb, unsigned prot) const {
  ReadResult r;
  addr &= 0xFFC;
  r.known = true;
  if (addr == kCapCorrAddr || (addr >= kPredAddr && addr < kPredAddr + 4 * kPredStates)) {
    if (write) r.slverr = true;
    else if (addr == kCapCorrAddr) r.data = static_cast<uint32_t>(pred_cap_.corr);
    else r.data = pred_.table().pp[(addr - kPredAddr) / 4];
    return r;
  }
  if (!mapped(addr)) {
    r.slverr = true;
    return r;
  }
  bool patch_locked = patch_state_ == 1 || patch_state_ == 2;
  if (write) {
    if (read_only(addr)) r.slverr = true;
    if (addr == ALB_PERIOD) {
      uint32_t value = merge_strobes(period_shadow_, wdata, strb) & 0x7F;
      if (value < 1 || value > 64) r.slverr = true;
    }
    if (addr == ALB_PATCH_DATA && (strb != 0xF || patch_locked)) r.slverr = true;
    if (addr == ALB_PATCH_ADDR && patch_locked) r.slverr = true;
    if (addr == ALB_PATCH_CTRL && (strb & 1) && (wdata & ALB_PATCH_ARM) && patch_locked) r.slverr = true;

    // Authentication registers
    const bool secure = (prot & 2) == 0;
    const bool tag_register = addr >= kPatchTagAddr && addr < kPatchTagAddr + 32;
    if ((addr == ALB_PATCH_CRC || addr == kPatchVersionAddr || tag_register) && tag_locked()) r.slverr = true;
    if ((addr == kAuthCtrlAddr || addr == kAuthFloorAddr) && !secure) r.slverr = true;
    if (addr == kAuthFloorAddr && merge_strobes(auth_floor_, wdata, strb) < auth_floor_) r.slverr = true;
    return r;
  }
  if (addr >= kShadowBase && addr < kShadowEnd) {
    r.data = shadow_[word_index(addr)];
    return r;
  }
  if (HintModel::owns(addr)) {
    r.data = hint_.read(addr, active_word(ALB_HINT_DUTY));
    return r;
  }
  if (TrimModel::owns(addr)) {
    r.data = trim_.read(addr, force_);
    r.known = seq_predict_;
    return r;
  }
  if (VisitModel::owns(addr)) {
    const VisitRead visit = visit_.read(addr);
    r.data = visit.data;
    r.slverr = visit.slverr;
    return r;
  }
  switch (addr) {
    case ALB_ID: r.data = ALB_ID_VALUE; break;
    case ALB_VERSION: r.data = ALB_VERSION_VALUE; break;
    case ALB_CTRL:
      r.data = (commit_req_ ? 1u : 0u) | (hist_freeze_ ? 4u : 0u) | (hint_.freeze() ? ALB_CTRL_HINT_FREEZE : 0u) |
               (trim_.freeze() ? ALB_CTRL_TRIM_FREEZE : 0u);
      break;
    case ALB_TEMP: r.data = temp_; break;
    case ALB_PERIOD: r.data = period_shadow_; break;
    case ALB_PERIOD_ACT: r.data = period_act_; break;
    case ALB_BUDGET_ACT: r.data = budget_active_; break;
    case ALB_POWER_1US: r.data = p1us_; break;
    case ALB_POWER_10US: r.data = p10_; break;
    case ALB_POWER_100US: r.data = p100_; break;
    case ALB_POWER_1MS: r.data = p1ms_; break;
    case ALB_POWER_BOX: r.data = p100b_; break;
    case ALB_CAP_STATE:
      r.data = pred_cap_.word() | (pred_.table().valid ? kCapStateValid : 0u);
      break;
    case ALB_UTIL: r.data = util_; break;
    case ALB_TEL_DROPS: r.data = tel_drops_; break;
    case ALB_BUDGET_EFF: r.data = budget_eff_; break;
    case ALB_LEASE_W: r.data = lease_.g_in[kSideWest] | (lease_.g_out[kSideWest] << ALB_LEASE_OUT_SHIFT); break;
    case ALB_LEASE_E: r.data = lease_.g_in[kSideEast] | (lease_.g_out[kSideEast] << ALB_LEASE_OUT_SHIFT); break;
    case ALB_LINK_DROPS:
      r.data = link_drops_[kSideWest] | (link_drops_[kSideEast] << ALB_LINK_DROPS_E_SHIFT);
      break;
    case ALB_PATCH_CTRL: r.data = 0; break;
    case ALB_PATCH_DATA: r.data = 0; break;
    case ALB_PATCH_ADDR: r.data = patch_addr_ | (patch_lane_ << 8); break;
    case ALB_PATCH_CRC: r.data = patch_crc_; break;
    case ALB_PATCH_CRC_CALC:
      r.data = patch_crc_calc_;
      if (!crc_known_) r.mask = 0;
      break;
    case ALB_PATCH_STATUS:
      r.data = patch_state_ | (patch_active_ ? 4u : 0u) | (active_bank_ << 3) | (fallback_ ? 16u : 0u) |
               (check_ok_ ? 32u : 0u) | (check_fail_ ? 64u : 0u);
      break;
    case kPatchVersionAddr: r.data = patch_version_; break;
    case kAuthCtrlAddr: r.data = auth_lock_ ? kAuthLock : 0u; break;
    case kAuthFloorAddr: r.data = auth_floor_; break;
    case kAuthStatusAddr: r.data = auth_status_word(); break;
    case ALB_INSTANCE: r.data = instance_id_; break;
    case ALB_STATUS: r.data = status_; break;
    case ALB_IRQ_EN: r.data = irq_en_; break;
    case ALB_LIVE: r.data = live_word(r.mask); break;
    case ALB_EVT_COUNT:
      r.data = (fifo_count() & 0xFF) | (evt_drops << 16);
      r.known = seq_predict_;
      break;
    case ALB_EVT_LO: r.data = expected_events.empty() ? 0u : expected_events.front().low(); break;
    case ALB_EVT_HI: r.data = evt_high_; break;
    default:
      if (addr >= 0x500) {
        unsigned bin = (addr - 0x500) >> 3;
        r.data = (addr & 4) ? static_cast<uint32_t>((hist_[bin] >> 32) & 0xFFFF) | (hist_ovf_[bin] ? ALB_HIST_OVF : 0u)
                            : static_cast<uint32_t>(hist_[bin]);
      } else if (addr >= kPatchTagAddr && addr < kPatchTagAddr + 32) {
        r.data = patch_tag_[(addr - kPatchTagAddr) / 4];
      } else {
        r.known = false;
      }
      break;
  }
  return r;
}

uint32_t Model::auth_status_word() const {
  const bool running = tag_check_ && patch_state_ == 1;
  return (auth_required() ? 1u : 0u) | (auth_lock_ ? 2u : 0u) | (key_valid_seen_ ? 4u : 0u) |
         (running ? 8u : 0u) | (patch_active_ && auth_flag_ ? 16u : 0u) | (auth_last_ << 5) |
         (auth_reason_ << 8) | (auth_fail_count_ << 16);
}

bool Model::apb_ready(unsigned addr, bool write) const {
  return write || (addr & 0xFFC) != ALB_VISIT_DATA || visit_.data_ready();
}

void Model::apb_write(const Inputs &in) {
  unsigned addr = in.apb_addr & 0xFFC;
  ReadResult check = apb_peek(addr, true, in.apb_wdata, in.apb_strb, in.apb_prot);
  if (check.slverr) return;
  uint32_t wdata = in.apb_wdata;
  unsigned strb = in.apb_strb;
  if (addr >= kShadowBase && addr < kShadowEnd) {
    uint32_t mask = shadow_mask(addr);
    if (mask == 0) return;
    uint32_t &word = shadow_[word_index(addr)];
    word = merge_strobes(word, wdata, strb) & mask;
    return;
  }
  uint32_t bits = merge_strobes(0, wdata, strb);
  switch (addr) {
    case ALB_CTRL:
      if (bits & ALB_CTRL_COMMIT_REQ) commit_req_ = true;
      if ((bits & ALB_CTRL_FREE_START) && !aligned_) free_start_pending_ = true;
      if (strb & 1) hist_freeze_ = (wdata & ALB_CTRL_HIST_FREEZE) != 0;
      if (bits & ALB_CTRL_HIST_CLEAR) hist_clear_ = true;
      hint_.ctrl_write(bits, strb);
      trim_.ctrl_write(bits, strb);
      break;
    case ALB_STATUS: status_clear_ |= bits; break;
    case ALB_IRQ_EN: irq_en_ = merge_strobes(irq_en_, wdata, strb) & 0x0FFFFFEFu; break;
    case ALB_PERIOD: period_shadow_ = merge_strobes(period_shadow_, wdata, strb) & 0x7F; break;
    case ALB_PATCH_CRC: patch_crc_ = merge_strobes(patch_crc_, wdata, strb); break;
    case kPatchVersionAddr: patch_version_ = merge_strobes(patch_version_, wdata, strb); break;
    case kAuthFloorAddr: auth_floor_ = std::max(auth_floor_, merge_strobes(auth_floor_, wdata, strb)); break;
    case kAuthCtrlAddr:
      if (bits & kAuthLock) {
        lock_request_ = true;
        lock_set();
      }
      break;
    case ALB_PATCH_ADDR:
      if (strb & 1) {
        patch_addr_ = wdata & 0xFF;
        patch_lane_ = 0;
      }
      break;
    case ALB_PATCH_DATA: {
      patch_word_[patch_lane_] = wdata;
      if (patch_lane_ == 3) {
        auto &bank = bank_[active_bank_ ^ 1];
        for (unsigned b = 0; b < 16; b++) bank[patch_addr_ * 16 + b] = (patch_word_[b / 4] >> (8 * (b % 4))) & 0xFF;
        word_loaded_[active_bank_ ^ 1][patch_addr_] = true;
        bank_write_cycle_ = cycle_;
        bank_write_bank_ = active_bank_ ^ 1;
        bank_write_addr_ = patch_addr_;
        patch_addr_ = (patch_addr_ + 1) & 0xFF;
        patch_lane_ = 0;
      } else {
        patch_lane_++;
      }
      break;
    }
    case ALB_PATCH_CTRL:
      patch_request(in, bits);
      request_bits_ = bits;
      break;
    default:
      if (addr >= kPatchTagAddr && addr < kPatchTagAddr + 32) {
        uint32_t &word = patch_tag_[(addr - kPatchTagAddr) / 4];
        word = merge_strobes(word, wdata, strb);
      }
      break;
  }
}

// Bits written together act in the order CANCEL, REVERT, ARM, and the newest wins
void Model::patch_request(const Inputs &in, uint32_t bits) {
  if (bits & ALB_PATCH_CANCEL) patch_state_ = 0;
  if (bits & ALB_PATCH_REVERT) patch_state_ = 3;
  if (bits & ALB_PATCH_ARM) {
    patch_state_ = 1;
    arm_cycle_ = cycle_;
    check_ok_ = check_fail_ = false;
    auth_last_ = kAuthResultNone;
    tag_check_ = in.auth_required || auth_lock_;
  }
  if (patch_state_ != 1) tag_running_ = false;
  if (bits & ALB_PATCH_ADDR_RST) {
    patch_addr_ = 0;
    patch_lane_ = 0;
  }
}

// A check or switch that began without a tag check may not finish once LOCK is set or the strap rises
void Model::lock_set(bool lock) {
  if (lock) auth_lock_ = true;
  if ((patch_state_ == 1 || patch_state_ == 2) && !tag_check_) patch_state_ = 0;
}

// TAG RESULT
void Model::auth_result() {
  tag_running_ = false;
  bool tag_ok = true;
  for (unsigned k = 0; k < 8; k++) tag_ok = tag_ok && digest_word(tag_calc_, k) == patch_tag_[k];
  tag_calc_.fill(0);

  unsigned reason = kAuthReasonNone;
  if (!tag_key_valid_) reason = kAuthReasonKey;
  else if (!tag_ok) reason = kAuthReasonTag;
  else if (patch_version_ < auth_floor_effective()) reason = kAuthReasonVersion;

  if (reason == kAuthReasonNone) {
    patch_state_ = 2;
    check_ok_ = true;
    check_fail_ = false;
    auth_last_ = kAuthResultPass;
    return;
  }
  patch_state_ = 0;
  check_ok_ = false;
  check_fail_ = true;
  auth_fail(reason);
}

void Model::auth_fail(unsigned reason) {
  auth_last_ = kAuthResultFail;
  auth_reason_ = reason;
  auth_fail_count_ = std::min(auth_fail_count_ + 1, kAuthFailCountMax);
  next_cycle_events_.push_back({kSrcPolicy, kEvtAuthFail, (reason << 12) | (patch_version_ & 0xFFF), kStAuthFail});
}

// DECISION START
void Model::start_decision(const Inputs &in, bool period, bool cap) {
  Decision d;
  d.live = true;
  d.boundary = cycle_;
  d.period = period;
  d.cap = cap;
  d.ts = in.gtime & 0xFFFFFFFFFFull;
  d.temp = temp_;
  d.p100 = p100_;
  d.budget = budget_eff_;
  d.alloc = budget_active_;
  d.g_in = lease_.in_total();
  d.g_out = lease_.out_total();
  d.bins = bins_;
  d.prop = prop_;
  d.prop_reason = prop_reason_;
  d.prop_throttle = prop_throttle_;
  d.held_raise = held_raise_;
  d.pred_state = pred_cap_;
  unsigned settled = settled_visible_;

  uint32_t pcfg = active_word(ALB_POLICY_CFG);
  unsigned policy_min = pcfg & 15, safe = (pcfg >> 4) & 15, safe_throttle = (pcfg >> 8) & 3;
  if (period) {
    int64_t util_edges[7], temp_edges[7], head_edges[3];
    for (unsigned j = 0; j < 7; j++) {
      util_edges[j] = active_word(ALB_UTIL_EDGE(j)) & 0xFFFF;
      temp_edges[j] = active_word(ALB_TEMP_EDGE(j)) & 0xFFF;
    }
    for (unsigned j = 0; j < 3; j++) head_edges[j] = sign21(active_word(ALB_HEAD_EDGE(j)));
    int64_t head = static_cast<int64_t>(budget_eff_) - static_cast<int64_t>(p100_);
    d.bins.util = quant_bin(util_, util_edges, 7, active_word(ALB_UTIL_HYST) & 0xFFFF, bins_.util);
    d.bins.temp = quant_bin(temp_, temp_edges, 7, active_word(ALB_TEMP_HYST) & 0xFFF, bins_.temp);
    d.bins.head = quant_bin(head, head_edges, 3, active_word(ALB_HEAD_HYST) & 0xFFFFF, bins_.head);
    d.index = (d.bins.util << 9) | (d.bins.temp << 6) | (d.bins.head << 4) | settled;

    uint8_t entry = policy_rom_entry(d.index);
    if (patch_active_) {
      uint8_t patch = bank_[active_bank_][d.index];
      if (patch & 0x80) entry = patch & 0x3F;
      d.patch_entry = (patch & 0x80) != 0;
    }
    d.settled = settled;
    d.policy_min = policy_min;
    d.safe = safe;
    d.safe_throttle = safe_throttle;
    d.work_pend = in.work_pend;
    apply_entry(d, entry);
  } else if (held_raise_ > 0) {
    // A raise follows the ceiling up at every cap tick, a lowering waits for the period
    int value = static_cast<int>(settled) + held_raise_;
    d.prop = static_cast<unsigned>(std::min(std::max(value, static_cast<int>(policy_min)), 15));
    if (in.work_pend) d.prop = std::max(d.prop, 2u);
  }

  PredCapConfig cap_config;
  uint32_t cap_cfg = active_word(ALB_CAP_CFG);
  uint32_t gain = active_word(ALB_CAP_GAIN);
  cap_config.enable = cap_cfg & 1;
  cap_config.eshift = (cap_cfg >> 4) & 15;
  cap_config.kp = sign16(gain);
  cap_config.ki = sign16(gain >> 16);
  if (cap) pred_.snap_tick();
  if (cap) {
    const int64_t error = pred_law().block_error ? static_cast<int64_t>(pred_.block_error())
                                                 : static_cast<int64_t>(pred_.ppb()) - static_cast<int64_t>(p100b_);
    d.pred_state = pred_cap_step_error(pred_cap_, cap_config, budget_eff_, pred_.table(), error);
  }
  d.ceiling = cap_config.enable ? d.pred_state.ceiling : 15;

  unsigned floor = active_word(ALB_QOS_FLOOR) & 15;
  d.floor = floor;
  unsigned capped = std::min(d.prop, d.ceiling);
  d.reason = d.ceiling < d.prop ? ALB_RSN_CAP : d.prop_reason;
  d.value = capped;
  if (floor > capped) {
    d.value = floor;
    d.reason = ALB_RSN_FLOOR;
  }
  decision_ = d;
  decision_age_ = 0;
}

// Proposal of a period boundary's entry, with the fallback as it stands
void Model::apply_entry(Decision &d, uint8_t entry) const {
  d.held_raise = 0;
  d.parity_event = false;
  d.policy_lookup = false;
  if (policy_entry_faulty(entry)) {
    d.prop = d.safe;
    d.prop_throttle = d.safe_throttle;
    d.prop_reason = ALB_RSN_SAFE;
    d.parity_event = true;
  } else if (fallback_) {
    d.prop = d.safe;
    d.prop_throttle = d.safe_throttle;
    d.prop_reason = ALB_RSN_SAFE;
  } else {
    int value = static_cast<int>(d.settled) + policy_entry_delta(entry);
    d.prop = static_cast<unsigned>(std::min(std::max(value, static_cast<int>(d.policy_min)), 15));
    d.prop_throttle = policy_entry_throttle(entry);
    d.prop_reason = ALB_RSN_POLICY;
    d.held_raise = std::max(policy_entry_delta(entry), 0);
    d.policy_lookup = true;
  }
  if (d.work_pend) d.prop = std::max(d.prop, 2u);
}

// PREDICTION HOOKS
std::array<unsigned, kPredStates> Model::table_ratios() const {
  std::array<unsigned, kPredStates> ratio{};
  for (unsigned q = 0; q < kPredStates; q++) ratio[q] = seq_predict_ ? seq_table_[q].ratio : table_[q].ratio;
  return ratio;
}

// The window closing now, with the factors that it would use for every state
void Model::pred_window(unsigned pstate) {
  PredWindow w;
  w.cycle = cycle_;
  w.index = windows_closed_ - 1;
  w.s = est_next_.s;
  w.lt = est_next_.lt;
  w.p1us = est_next_.p1us;
  w.pstate = pstate;
  w.k_act = (active_word(ALB_EST_K) >> 16) & 15;
  w.act_init = active_word(kPredCfgAddr) & 0xFFFFFF;
  w.corr = pred_corr_visible_;
  w.ratio = table_ratios();
  const TrimLatch &latch = trim_law.released ? est_latch_ : est_table_latch_;
  for (unsigned q = 0; q < kPredStates; q++) {
    w.v2[q] = table_[q].v2;
    w.vleak[q] = table_[q].vleak;
    if (latch.valid && q >= 2 && latch.g[q] >= 1) {
      w.v2[q] = latch.factor[q].v2;
      w.vleak[q] = latch.factor[q].vleak;
    }
  }
  pred_.window(w);
}

// CYCLE STEP
void Model::step(const Inputs &in) {
  key_valid_seen_ = in.auth_key_valid;
  if (!in.rst_n) {
    reset();
    strap_ = in.auth_required;
    fuse_floor_ = in.auth_floor;
    cycle_++;
    return;
  }
  const Outputs now = out_;
  pred_corr_visible_ = pred_cap_.corr;
  if (!pred_started_) {
    pred_.start_recip(cycle_, table_ratios());
    pred_started_ = true;
  }
  Outputs next = now;
  instance_id_ = in.instance_id & 0xFF;
  const unsigned level_now = droop_level_;
  const bool brake_now = brake_sync2_;

  // Trim unit inputs of this cycle, taken before any unit moves
  TrimCycle trim_cycle;
  trim_cycle.cfg = active_word(ALB_TRIM_CFG);
  trim_cycle.cfg2 = active_word(ALB_TRIM_CFG2);
  trim_cycle.target = active_word(ALB_TRIM_TARGET);
  trim_cycle.hint_en = (active_word(ALB_HINT_CFG) & ALB_HINT_EN) != 0;
  trim_cycle.duty_max = active_word(ALB_HINT_DUTY) & ALB_HINT_AL_MASK;
  trim_cycle.code = in.margin_code;
  trim_cycle.level = droop_level_;
  trim_cycle.level_prev = droop_level_prev_;
  trim_cycle.pre_stretch = now.pre_stretch;
  trim_cycle.stale = (limit_active_ >> kLimStale) & 1;
  trim_cycle.temp = temp_;
  trim_now_ = trim_.req_all();
  rise_slot_ = rise_slot_next_;
  rise_slot_next_ = false;
  trim_cycle.rise_slot = rise_slot_;
  trim_cycle.command = now.cmd_pstate & 15;
  trim_cycle.cap = now.cmd_reason == ALB_RSN_CAP;
  if (seq_predict_) {
    trim_cycle.busy = busy_ || adopt_run_;
    trim_cycle.target_pstate = target_;
    trim_cycle.settled = settled_p_;
    trim_cycle.clk_gate = gate_;
    for (unsigned p = 0; p < kNumPstate; p++) trim_cycle.vid[p] = seq_table_[p].vid;
    trim_cycle.force = force_;
  } else {
    // Observed sequencer: trims in force and the target are not known, so the requested ones stand in
    trim_cycle.busy = vtrans_ || (in.settled_pstate & 15) != out_.cmd_pstate;
    trim_cycle.target_pstate = in.settled_pstate & 15;
    trim_cycle.settled = in.settled_pstate & 15;
    trim_cycle.clk_gate = in.clk_gate;
    for (unsigned p = 0; p < kNumPstate; p++) trim_cycle.vid[p] = table_[p].vid;
    trim_cycle.force = trim_now_;
  }
  adopt_copy_ = false;

  // SEQUENCER PORTS OF THIS CYCLE
  if (seq_predict_) {
    seq_observe(in);
    settled_visible_ = settled_p_;
  } else {
    settled_visible_ = in.settled_pstate & 15;
  }

  // RESIDENCY HISTOGRAMS
  if (!hist_freeze_) {
    const unsigned bins[3] = {settled_visible_, 16 + droop_level_, 20 + (now.issue_throttle & 3)};
    for (unsigned bin : bins) {
      if (hist_[bin] == kHistMax) {
        if (!hist_ovf_[bin]) status_set_ |= ALB_ST_HIST_OVF;
        hist_ovf_[bin] = true;
      } else {
        hist_[bin]++;
      }
    }
  }
  if (now.cmd_emerg) status_set_ |= ALB_ST_EMERG;

  // LOCK TIMEOUT (observed handshake, when the sequencer is not predicted)
  if (!seq_predict_) {
    settled_prev_ = in.settled_pstate & 15;
    if (lock_tmo_next_) {
      status_set_ |= ALB_ST_LOCK_TMO;
      lock_tmo_next_ = false;
    }
    if (in.fll_req) {
      lock_wait_ = true;
      lock_tag_ = in.fll_tag & 15;
      lock_deadline_ = cycle_ + (active_word(ALB_DVFS_LOCK) & 0xFFFF);
    } else if (lock_wait_ && in.fll_lock && (in.fll_lock_tag & 15) == lock_tag_) {
      lock_wait_ = false;
    } else if (lock_wait_ && cycle_ >= lock_deadline_) {
      lock_wait_ = false;
      lock_tmo_next_ = true;
    }
  }
  next.cmd_valid = false;
  next.cmd_emerg = false;
  next.therm_req = false;
  next.budget_ready = true;

  // Events raised for this cycle by the previous one
  for (auto &e : next_cycle_events_) {
    if (e[0] == kSrcPolicy) policy_due_.push_back({e[1], e[2], e[3]});
    else raise_event(e[0], e[1], e[2], in.gtime, e[3]);
  }
  next_cycle_events_.clear();

  // TIMEBASE
  bool grid = false, period = false, cap = false, restart = false;
  if (!aligned_) {
    if (in.gsync || free_start_pending_) {
      aligned_ = true;
      s0_ = cycle_;
      grid = period = cap = true;
      window_pos_ = 0;
    }
  } else {
    grid = grid_pos_ == 0;
    period = grid && period_step_ == 0;
    cap = grid && cap_step_ == 0;
    if (in.gsync && !(grid && period && cap)) {
      restart = true;
      grid = period = cap = true;
    }
  }
  free_start_pending_ = false;
  if (in.gsync) period_act_ = period_shadow_;
  if (restart) {
    // The PARITY event of B+9 stands when the sync falls in B+9 itself
    if (decision_.live && decision_age_ == 8 && decision_.parity_event)
      policy_due_.push_back({ALB_EVT_PARITY, decision_.index, ALB_ST_PARITY_ERR});
    if (decision_.live) decision_.live = false;
    pred_cap_.j = 0;
    tick_ceiling_shown_ = false;
    next_cycle_events_.push_back({kSrcSched, ALB_EVT_RESYNC, 0, ALB_ST_RESYNC});
  }
  bool boundary = grid && (period || cap);
  boundary_now_ = boundary;
  if (grid) {
    grid_pos_ = 1;
    period_step_ = (period ? 0 : period_step_) + 1;
    if (period_step_ >= period_act_) period_step_ = 0;
    cap_step_ = ((cap ? 0 : cap_step_) + 1) % kCapTickSteps;
  } else if (aligned_) {
    grid_pos_ = (grid_pos_ + 1) % kGridCycles;
  }

  // COMMIT
  // The new copy is applied at the end of the step, so that every other unit sees the old one in B.
  bool commit_now = false;
  std::array<uint32_t, kShadowWords> committed{};
  if (period && commit_req_) {
    commit_req_ = false;
    if (table_ordered(shadow_.data()) && trim_commit_ok(shadow_)) {
      commit_now = true;
      committed = shadow_;
      next_cycle_events_.push_back({kSrcRegs, ALB_EVT_CFG_COMMIT, 0, 0});
    } else {
      // STATUS.CFG_ERR shows in B+1 with its record, not a cycle after it
      status_set_ |= ALB_ST_CFG_ERR;
      next_cycle_events_.push_back({kSrcRegs, ALB_EVT_CFG_ERR, 0, 0});
    }
  }

  // Budget commit and patch bank switch at boundaries
  if (boundary) {
    budget_active_ = budget_pending_;
    alloc_from_transfer_ = budget_written_;
  }

  // BUDGET BORROWING
  borrow_step(in, next, cap, restart, boundary);
  if (period) {
    const uint64_t switch_from = arm_cycle_ + (tag_check_ ? kAuthResultCycles : kCrcCheckCycles) + 1;
    bool due = patch_state_ == 2 && cycle_ >= switch_from;
    if (due && tag_check_ && patch_version_ < auth_floor_effective()) {
      // The floor rose between the pass and this boundary
      patch_state_ = 0;
      check_ok_ = false;
      check_fail_ = true;
      auth_fail(kAuthReasonVersion);
      due = false;
    }
    if (due) {
      active_bank_ ^= 1;
      patch_active_ = true;
      fallback_ = false;
      patch_state_ = 0;
      auth_flag_ = tag_check_;
      if (tag_check_) auth_floor_ = std::max(auth_floor_, patch_version_);
      next_cycle_events_.push_back({kSrcPolicy, ALB_EVT_PATCH_SWITCH, active_bank_, ALB_ST_PATCH_SWITCH});
    } else if (patch_state_ == 3 || (patch_active_ && !auth_flag_ && auth_required())) {
      // With AUTH required a table without a passing tag check reverts as if REVERT had been written
      patch_active_ = false;
      fallback_ = false;
      if (patch_state_ == 3) patch_state_ = 0;
      next_cycle_events_.push_back({kSrcPolicy, ALB_EVT_PATCH_REVERT, 0, 0});
    }
  }

  // STALE SENSOR COUNT
  bool ack_accepted = in.therm_ack && therm_outstanding_;
  if (period) {
    if (!temp_since_boundary_) stale_count_ = std::min(stale_count_ + 1, 15u);
    temp_since_boundary_ = false;
  }
  if (ack_accepted) {
    stale_count_ = 0;
    temp_since_boundary_ = true;
  }

  // DECISION SCHEDULE
  bool load = false;
  if (decision_.live) {
    decision_age_++;
    if (decision_age_ == 9 && decision_.parity_event)
      policy_due_.push_back({ALB_EVT_PARITY, decision_.index, ALB_ST_PARITY_ERR});
    // The tick's ceiling shows from B+10 to B+15, or until a restarting sync abandons the tick
    if (decision_age_ == 9 && decision_.cap) {
      tick_ceiling_ = decision_.pred_state.ceiling;
      tick_ceiling_end_ = cycle_ + 6;
      tick_ceiling_shown_ = true;
    }
    if (decision_age_ == 4 && decision_.patch_entry && auth_required() && !auth_flag_) {
      // LOCK set in B to B+3 moves this lookup to the ROM
      Decision &d = decision_;
      d.patch_entry = false;
      apply_entry(d, policy_rom_entry(d.index));
      const unsigned capped = std::min(d.prop, d.ceiling);
      d.reason = d.ceiling < d.prop ? ALB_RSN_CAP : d.prop_reason;
      d.value = capped;
      if (d.floor > capped) {
        d.value = d.floor;
        d.reason = ALB_RSN_FLOOR;
      }
    }
    if (decision_age_ == 4 && decision_.policy_lookup && fallback_) {
      // The lookup takes the patch state of B+4, so a CRC failure shown in B+1 to B+4 applies
      Decision &d = decision_;
      d.policy_lookup = false;
      d.prop = d.work_pend ? std::max(d.safe, 2u) : d.safe;
      d.prop_throttle = d.safe_throttle;
      d.prop_reason = ALB_RSN_SAFE;
      d.held_raise = 0;
      const unsigned capped = std::min(d.prop, d.ceiling);
      d.reason = d.ceiling < d.prop ? ALB_RSN_CAP : d.prop_reason;
      d.value = capped;
      if (d.floor > capped) {
        d.value = d.floor;
        d.reason = ALB_RSN_FLOOR;
      }
    }
    if (decision_age_ == 15) {
      load = true;
      bins_ = decision_.bins;
      prop_ = decision_.prop;
      prop_reason_ = decision_.prop_reason;
      prop_throttle_ = decision_.prop_throttle;
      held_raise_ = decision_.held_raise;
      pred_cap_ = decision_.pred_state;
      rise_slot_next_ = decision_.cap;
      next.issue_throttle = prop_throttle_;
      tel_decision_ = decision_;
      tel_pending_ = true;
      tel_due_ = cycle_ + 1;
      decision_.live = false;
      loads_++;
    }
  }
  if (boundary) {
    if (commit_now) std::swap(active_, committed);
    start_decision(in, period, cap);
    if (commit_now) std::swap(active_, committed);
    last_boundary_ = cycle_;
  }

  // POLICY EVENTS
  // Policy events due in one cycle are stamped one a cycle, in a fixed order of their codes
  if (!policy_due_.empty()) {
    auto rank = [](const std::array<unsigned, 3> &event) {
      switch (event[0]) {
        case ALB_EVT_PARITY: return 0;
        case ALB_EVT_CRC_FAIL: return 1;
        case ALB_EVT_PATCH_SWITCH: return 2;
        case ALB_EVT_PATCH_REVERT: return 3;
        default: return 4;
      }
    };
    auto first = std::min_element(policy_due_.begin(), policy_due_.end(),
                                  [&rank](const auto &a, const auto &b) { return rank(a) < rank(b); });
    raise_event(kSrcPolicy, (*first)[0], (*first)[1], in.gtime, (*first)[2]);
    policy_due_.erase(first);
  }

  // COMMAND REGISTER
  unsigned base = load ? tel_decision_.value : now.cmd_pstate;
  unsigned min_ceiling = 15;
  int binding = -1;
  for (int l = 0; l < 8; l++) {
    if (limit_ceiling_[l] < base && (binding < 0 || limit_ceiling_[l] < min_ceiling)) {
      binding = l;
      min_ceiling = limit_ceiling_[l];
    }
  }
  if (binding >= 0) {
    next.cmd_pstate = min_ceiling;
    next.cmd_reason = ALB_RSN_BRAKE + binding;
    next.cmd_emerg = next.cmd_pstate < now.cmd_pstate;
  } else {
    next.cmd_pstate = base;
    next.cmd_reason = load ? tel_decision_.reason : now.cmd_reason;
  }
  next.cmd_valid = load || next.cmd_emerg;

  // TELEMETRY
  if (now.tel_valid && in.tel_ready) next.tel_valid = false;
  if (tel_pending_ && cycle_ == tel_due_) {
    tel_pending_ = false;
    if (now.tel_valid && !in.tel_ready) {
      tel_drops_ = std::min(tel_drops_ + 1, 255u);
      next_cycle_events_.push_back({kSrcBtport, ALB_EVT_TEL_DROP, tel_drops_, ALB_ST_TEL_DROP});
    }
    TelRecord r;
    r.instance_id = in.instance_id & 0xFF;
    r.ts = tel_decision_.ts;
    r.period_bnd = tel_decision_.period;
    r.cap_tick = tel_decision_.cap;
    r.emerg = now.cmd_emerg;
    r.reason = now.cmd_reason;
    r.cmd = now.cmd_pstate;
    r.settled = settled_visible_;
    r.cap_ceil = tel_decision_.ceiling;
    r.temp = tel_decision_.temp;
    r.p100 = tel_decision_.p100;
    r.budget = tel_decision_.budget;
    r.drops = tel_drops_;
    r.alloc = tel_decision_.alloc;
    r.g_in = tel_decision_.g_in;
    r.g_out = tel_decision_.g_out;
    next.tel = r;
    next.tel_valid = true;
  }

  // LIMITS
  unsigned prev_active = limit_active_;
  uint32_t therm_temp = active_word(ALB_THERM_TEMP);
  uint32_t therm_cfg = active_word(ALB_THERM_CFG);
  uint32_t limit_cfg = active_word(ALB_LIMIT_CFG);
  uint32_t ilim_cfg = active_word(ALB_ILIM_CFG);
  uint32_t peak_cfg = active_word(ALB_PEAK_CFG);
  unsigned throt_temp = therm_temp & 0xFFF, trip_temp = (therm_temp >> 16) & 0xFFF;
  unsigned hyst = therm_cfg & 0xFFF;
  if (ack_accepted) {
    unsigned t = in.therm_temp & 0xFFF;
    if (t >= trip_temp) trip_ = true;
    else if (static_cast<int>(t) < std::max(static_cast<int>(trip_temp) - static_cast<int>(hyst), 0)) trip_ = false;
    if (t >= throt_temp) throttle_ = true;
    else if (static_cast<int>(t) < std::max(static_cast<int>(throt_temp) - static_cast<int>(hyst), 0)) throttle_ = false;
  }
  bool ilim_active = in.reg_ilim || ilim_count_ != 0;
  ilim_count_ = in.reg_ilim ? (ilim_cfg >> 16) : (ilim_count_ ? ilim_count_ - 1 : 0);
  if (peak_update_) peak_active_ = p1us_ > (peak_cfg & 0xFFFFF);
  peak_update_ = false;
  vmax_ceiling_ = vmax_ceiling();
  unsigned stale_periods = (therm_cfg >> 24) & 15;
  bool stale_active = stale_periods != 0 && stale_count_ >= stale_periods;

  bool active[8];
  unsigned ceilings[8];
  active[kLimBrake] = brake_sync2_;
  ceilings[kLimBrake] = (limit_cfg >> 8) & 15;
  active[kLimTrip] = trip_;
  ceilings[kLimTrip] = (therm_cfg >> 20) & 15;
  active[kLimDroop] = droop_level_ == 3;
  ceilings[kLimDroop] = (limit_cfg >> 12) & 15;
  active[kLimIlim] = ilim_active;
  ceilings[kLimIlim] = ilim_cfg & 15;
  active[kLimThrottle] = throttle_;
  ceilings[kLimThrottle] = (therm_cfg >> 16) & 15;
  active[kLimPeak] = peak_active_;
  ceilings[kLimPeak] = (peak_cfg >> 24) & 15;
  active[kLimVmax] = vmax_ceiling_ < 15;
  ceilings[kLimVmax] = vmax_ceiling_;
  active[kLimStale] = stale_active;
  ceilings[kLimStale] = (therm_cfg >> 28) & 15;
  limit_active_ = 0;
  for (int l = 0; l < 8; l++) {
    if (active[l]) limit_active_ |= 1u << l;
    limit_ceiling_[l] = active[l] ? ceilings[l] : 15;
  }
  unsigned rose = limit_active_ & ~prev_active;
  if (rose) next_cycle_events_.push_back({kSrcArb, ALB_EVT_LIMIT_ON, rose | (limit_active_ << 8), rose << ALB_ST_LIMIT_SHIFT});
  brake_sync2_ = brake_sync1_;
  brake_sync1_ = in.pwr_brake;

  // THERMAL SENSOR
  bool request_now = now.therm_req;
  // The replacement is flagged in the cycle after the request, so the bit shows one cycle later.
  if (therm_lost_next_) status_set_ |= ALB_ST_THERM_LOST;
  therm_lost_next_ = request_now && therm_outstanding_ && !in.therm_ack;
  therm_outstanding_ = request_now || (therm_outstanding_ && !in.therm_ack);

  // ESTIMATOR
  // Counts, P-state and temperature close in the last cycle of a window, and the weights,
  // shifts, coefficients and table entries are those of the next cycle, so a commit landing between
  // them counts.
  trim_cycle.aligned = aligned_;
  trim_cycle.window_pos = window_pos_;
  if (aligned_) {
    if (window_pos_ == 0) {
      next.therm_req = true;
      if (window_closed_) {
        PstateEntry entry = table_[window_pstate_];
        window_.v2 = entry.v2;
        window_.vleak = entry.vleak;
        // A trim in force at the window's first cycle selects the corrected factors of its latch
        if (est_latch_.valid && window_pstate_ >= 2 && est_latch_.g[window_pstate_] >= 1) {
          window_.v2 = est_latch_.factor[window_pstate_].v2;
          window_.vleak = est_latch_.factor[window_pstate_].vleak;
        }
        est_v2_used_ = window_.v2;
        est_vleak_used_ = window_.vleak;
        est_next_ = est_window_fixed(est_cfg_, window_);
        pred_window(window_pstate_);
        est_k_[0] = est_cfg_.k_p10;
        est_k_[1] = est_cfg_.k_p100;
        est_k_[2] = est_cfg_.k_p1ms;
        est_k_[3] = est_cfg_.k_util;
        est_m_[0] = est_cfg_.m_p10;
        est_m_[1] = est_cfg_.m_p100;
        est_m_[2] = est_cfg_.m_p1ms;
        est_m_[3] = est_cfg_.m_util;
        est_result_pending_ = true;
        est_due_ = cycle_ + kEstLatency - 1;
        window_closed_ = false;
        // Boxcar: a block ends with every window k, k mod 10 = 8
        const uint64_t k = windows_closed_ - 1;
        block_acc_ = (block_acc_ + est_next_.p1us) & 0xFFFFFF;
        if (k % 10 == 8) {
          block_sums_[block_slot_] = block_acc_;
          block_slot_ = (block_slot_ + 1) % kBoxBlocks;
          block_acc_ = 0;
          uint64_t bx = 0;
          for (uint32_t sum : block_sums_) bx += sum;
          box_next_ = box_p100b(bx);
          box_pending_ = true;
          box_due_ = cycle_ + kBoxLatency - 1;
        }
      }
      // Trim correction latch of the window that starts
      est_latch_.valid = true;
      est_table_latch_.valid = true;
      for (unsigned p = 2; p < kNumPstate; p++) {
        const unsigned vid = seq_predict_ ? seq_table_[p].vid : table_[p].vid;
        const unsigned g = seq_predict_ ? force_[p] : trim_now_[p];
        est_latch_.g[p] = g;
        est_latch_.factor[p] = trim_correct(vid, g, table_[p].v2, table_[p].vleak,
                                            active_word(ALB_TRIM_RSQ(p)), active_word(ALB_TRIM_LR(p)));
        est_table_latch_.g[p] = trim_now_[p];
        est_table_latch_.factor[p] = trim_correct(vid, trim_now_[p], table_[p].v2, table_[p].vleak,
                                                  active_word(ALB_TRIM_RSQ(p)), active_word(ALB_TRIM_LR(p)));
      }
    }
    // A stretched cycle runs the cores at half rate, so its window would understate the activity
    pred_.observe(window_pos_, trim_cycle.busy, trim_cycle.clk_gate, now.droop_stretch || now.pre_stretch,
                  trim_cycle.settled, in.work_pend);
    for (int i = 0; i < kNumEvent; i++) counts_[i] += in.event_inc[i] & 15;
    if (window_pos_ == kWindowCycles - 1) {
      window_.count = counts_;
      window_.temp = temp_;
      window_pstate_ = settled_visible_;
      window_closed_ = true;
      windows_closed_++;
      counts_.fill(0);
    }
    window_pos_ = (window_pos_ + 1) % kWindowCycles;
  }
  if (ack_accepted) temp_ = in.therm_temp & 0xFFF;
  if (est_result_pending_) {
    if (cycle_ == est_due_) {
      est_result_pending_ = false;
      ewma_p10_ = ewma_step(ewma_p10_, est_next_.p1us, est_k_[0], est_m_[0], 32);
      ewma_p100_ = ewma_step(ewma_p100_, est_next_.p1us, est_k_[1], est_m_[1], 32);
      ewma_p1ms_ = ewma_step(ewma_p1ms_, est_next_.p1us, est_k_[2], est_m_[2], 32);
      ewma_util_ = ewma_step(ewma_util_, est_next_.activity, est_k_[3], est_m_[3], 28);
      p1us_ = est_next_.p1us;
      p10_ = ewma_p10_ >> 12;
      p100_ = ewma_p100_ >> 12;
      p1ms_ = ewma_p1ms_ >> 12;
      util_ = ewma_util_ >> 12;
      peak_update_ = true;
    }
  }
  if (box_pending_ && cycle_ == box_due_) {
    box_pending_ = false;
    p100b_ = box_next_;
  }
  pred_.advance(cycle_);

  // VOLTAGE-TRANSITION FLAG (from the observed regulator handshake when not predicted)
  uint32_t dvfs_cfg = active_word(ALB_DVFS_CFG);
  unsigned slew = dvfs_cfg & 0xFF, margin = dvfs_cfg >> 16;
  if (!seq_predict_) {
  bool vtrans_now = vtrans_ && !vtrans_end_;
  if (vtrans_end_) {
    settled_vid_ = requested_vid_;
    boot_wait_ = false;
  }
  if (in.reg_req) {
    unsigned v = in.reg_vid & 0xFF;
    unsigned v0 = v > settled_vid_ ? settled_vid_ : requested_vid_;
    uint64_t wait = boot_wait_ ? 255ull * slew + margin
                               : static_cast<uint64_t>(std::abs(int(v) - int(v0))) * slew + margin;
    settled_vid_ = std::min(settled_vid_, v);
    requested_vid_ = v;
    vtrans_tag_ = in.reg_tag & 15;
    vtrans_deadline_ = cycle_ + wait;
    vtrans_now = true;
  }
  vtrans_ = vtrans_now;
  vtrans_end_ = vtrans_ && ((!boot_wait_ && in.reg_ack && (in.reg_ack_tag & 15) == vtrans_tag_) ||
                            cycle_ >= vtrans_deadline_);
  }

  // DROOP
  // The code of the previous cycle is compared with the set selected by this cycle's flag.
  uint32_t rel = active_word(ALB_DROOP_REL);
  unsigned droop_hyst = rel & 0x3F, hold = std::max(rel >> 16, 1u);
  unsigned raw = 0;
  unsigned margins[kNumMargin], th[kNumMargin][4];
  for (int s = 0; s < kNumMargin; s++) {
    margins[s] = __builtin_popcount(code_reg_[s]);
    uint32_t word = active_word(vtrans_ ? ALB_DROOP_GTH(s) : ALB_DROOP_TH(s));
    th[s][0] = 0;
    for (int l = 1; l <= 3; l++) th[s][l] = (word >> (8 * (l - 1))) & 0x3F;
    unsigned level = margins[s] < th[s][3] ? 3 : margins[s] < th[s][2] ? 2 : margins[s] < th[s][1] ? 1 : 0;
    raw = std::max(raw, level);
  }
  unsigned level_next = droop_level_;
  if (raw > droop_level_) {
    level_next = raw;
    droop_hold_ = 0;
  } else {
    bool clear = droop_level_ > 0;
    for (int s = 0; s < kNumMargin && clear; s++)
      if (margins[s] < th[s][droop_level_] + droop_hyst) clear = false;
    if (clear) {
      droop_hold_++;
      if (droop_hold_ >= hold) {
        level_next = droop_level_ - 1;
        droop_hold_ = 0;
      }
    } else {
      droop_hold_ = 0;
    }
  }
  if (level_next != droop_level_)
    next_cycle_events_.push_back({kSrcDroop, ALB_EVT_DROOP, level_next, droop_level_ == 0 ? ALB_ST_DROOP : 0u});
  droop_level_prev_ = droop_level_;
  droop_level_ = level_next;
  code_reg_ = in.margin_code;
  next.droop_stretch = droop_level_ >= 1;
  next.droop_throttle = droop_level_prev_ >= 2;

  // BUDGET
  if (in.budget_valid && now.budget_ready) {
    budget_pending_ = in.budget & 0xFFFFF;
    budget_written_ = true;
  }

  // ISSUE HINTS
  // Stepped ahead of the APB write, so that a HINT_CLEAR meeting an increment leaves 0
  HintCycle hint_cycle;
  hint_cycle.hint = in.issue_hint;
  hint_cycle.cfg = active_word(ALB_HINT_CFG);
  hint_cycle.duty = active_word(ALB_HINT_DUTY);
  hint_cycle.clk_gate = in.clk_gate;
  hint_cycle.settled = in.settled_pstate & 15;
  hint_cycle.command = now.cmd_pstate;
  hint_cycle.droop_stretch = now.droop_stretch;
  HintResult hint_result = hint_.step(hint_cycle);
  if (hint_result.clip_event)
    raise_event(kSrcHint, ALB_EVT_HINT_CLIP, hint_result.clip_data, in.gtime, ALB_ST_HINT_CLIP);
  next.pre_stretch = hint_.pre_stretch();

  // TAG CHECK
  // The result is taken ahead of this cycle's write, so that a CANCEL or REVERT in A+4959 acts on it
  if (tag_running_ && cycle_ + 1 == arm_cycle_ + kAuthResultCycles) auth_result();
  if (patch_state_ == 1 && tag_check_ && !tag_running_ && cycle_ == arm_cycle_ + kAuthStartCycles &&
      check_crc_match_) {
    tag_running_ = true;
    tag_key_valid_ = in.auth_key_valid;
    tag_calc_ = auth_tag(in.auth_key, patch_version_, patch_crc_, bank_[active_bank_ ^ 1].data());
  }

  // APB
  const unsigned state_before_write = patch_state_;
  const uint32_t crc_before_write = patch_crc_;
  request_bits_ = 0;
  lock_request_ = false;

  // A rising strap acts as a LOCK write of this cycle that leaves LOCK clear
  strap_rise_ = in.auth_required && !strap_;
  if (strap_rise_) lock_set(false);
  bool pop = false;
  if (in.apb_access) {
    unsigned addr = in.apb_addr & 0xFFC;
    if (in.apb_write) apb_write(in);
    else pop = addr == ALB_EVT_LO && !expected_events.empty();
  }

  // An overflow bit that a clear of the same cycle zeroes never rose
  if (hint_result.overflow && !hint_.cleared()) status_set_ |= ALB_ST_HINT_OVF;

  // PATCH CHECK
  // A request written in this cycle acts after the result, so it is taken again on the result's state.
  // PATCH_CRC is compared as it stands in A+263, without a write completing in that cycle.
  if (state_before_write == 1 && cycle_ + 1 == arm_cycle_ + kCrcCheckCycles) {
    patch_state_ = 1;
    auto &bank = bank_[active_bank_ ^ 1];
    patch_crc_calc_ = crc32(bank.data(), bank.size());
    // Banks are not cleared at reset, so the CRC of a bank not loaded in full is unknown
    const auto &loaded = word_loaded_[active_bank_ ^ 1];
    crc_known_ = std::all_of(loaded.begin(), loaded.end(), [](bool word) { return word; });
    check_crc_match_ = patch_crc_calc_ == crc_before_write;
    if (check_crc_match_ && !tag_check_) {
      patch_state_ = 2;
      check_ok_ = true;
      check_fail_ = false;
    } else if (!check_crc_match_) {
      patch_state_ = 0;
      check_ok_ = false;
      check_fail_ = true;
      fallback_ = true;
      next_cycle_events_.push_back({kSrcPolicy, ALB_EVT_CRC_FAIL, patch_crc_calc_ & 0xFFFF, ALB_ST_CRC_ERR});
    }
    if (request_bits_ != 0) patch_request(in, request_bits_);
    if (lock_request_) lock_set();
    if (strap_rise_) lock_set(false);
  }

  // SEQUENCER DECISIONS OF THIS CYCLE
  if (seq_predict_) seq_decide(next, level_now, brake_now);

  // VMIN TRIM
  // Stepped after the sequencer, which reads the trims of this cycle and may copy a table in it
  trim_cycle.adopt = adopt_copy_;
  TrimResult trim_result = trim_.step(trim_cycle);
  if (trim_result.backoff_event)
    next_cycle_events_.push_back({kSrcTrim, ALB_EVT_TRIM_BACKOFF, trim_result.backoff_data, ALB_ST_TRIM_BACKOFF});
  if (trim_result.overflow) status_set_ |= ALB_ST_TRIM_OVF;

  // VISIT COUNTERS
  // Stepped after every change of the patch state, which it takes as visible in the next cycle
  VisitCycle visit_cycle;
  visit_cycle.cycle = cycle_;
  visit_cycle.gtime = in.gtime;
  visit_cycle.period = period;
  visit_cycle.load = load && tel_decision_.period;
  visit_cycle.index = tel_decision_.index;
  visit_cycle.enable = (active_word(ALB_VISIT_CFG) & ALB_VISIT_EN) != 0;
  visit_cycle.access = in.apb_access;
  visit_cycle.write = in.apb_write;
  visit_cycle.addr = in.apb_addr;
  visit_cycle.wdata = in.apb_wdata;
  visit_cycle.strb = in.apb_strb;
  visit_cycle.patch_bits = (patch_active_ ? 1u : 0u) | (active_bank_ << 1) | (fallback_ ? 4u : 0u);
  visit_cycle.patch_crc = patch_crc_calc_;
  const VisitResult visit_result = visit_.step(visit_cycle);
  if (visit_result.ecc_event)
    raise_event(kSrcVisit, ALB_EVT_VISIT_ECC, visit_result.ecc_data, in.gtime, ALB_ST_VISIT_ECC);

  // EVENT LOG
  event_log_step(in, pop);

  if (commit_now) {
    const std::array<unsigned, kPredStates> ratio_before = table_ratios();
    active_ = committed;
    decode_active();
    if (!seq_predict_ && table_ratios() != ratio_before) pred_.adopt(cycle_, table_ratios());
    adopt_pending_ = true;
    adopt_from_ = cycle_ + 2;
  }
  if (hist_clear_) {
    hist_.fill(0);
    hist_ovf_.fill(false);
    hist_clear_ = false;
  }
  status_ = (status_ & ~status_clear_) | status_set_;
  status_set_ = status_clear_ = 0;

  // Strap and fuse floor registers, loaded last because every use in this cycle takes the pins of
  // the cycle before
  strap_ = in.auth_required;
  fuse_floor_ = in.auth_floor;
  out_ = next;
  cycle_++;
}

void Model::event_log_step(const Inputs &in, bool pop) {
  // Writer, from the state at the start of the cycle
  const size_t held = expected_events.size();
  bool queue_full = false;
  for (const auto &q : pend_) queue_full = queue_full || q.size() >= kPendDepth;
  EventRecord record{};
  int source = -1;
  bool due = true;
  if (epoch_due_) {
    record = EventRecord{epoch_ & 0xFFFFFF, ALB_EVT_EPOCH, 0};
  } else if (drops_since_overflow_ > 0 && !queue_full) {
    record = EventRecord{in.gtime & 0xFFFFFFFFFFull, ALB_EVT_OVERFLOW, drops_since_overflow_};
  } else {
    due = false;
    for (int s = 0; s < kNumSource && source < 0; s++) {
      if (pend_[s].empty()) continue;
      source = s;
      record = pend_[s].front();
      due = true;
    }
  }
  const bool room = held < static_cast<size_t>(kEvtDepth) || pop;
  const bool write = due && room && !ram_fetch_;

  // The read fetches the next oldest record in the following cycle, which takes the RAM port
  ram_fetch_ = pop && held >= 2;
  if (pop) {
    evt_high_ = expected_events.front().high();
    expected_events.pop_front();
  }
  if (write) {
    if (record.code == ALB_EVT_EPOCH && source < 0) epoch_due_ = false;
    else if (record.code == ALB_EVT_OVERFLOW && source < 0) drops_since_overflow_ = 0;
    else pend_[source].pop_front();
    expected_events.push_back(record);
  }

  // Events stamped in this cycle
  for (const auto &stamped : stamped_) {
    auto &queue = pend_[stamped.first];
    if (queue.size() < kPendDepth) {
      queue.push_back(stamped.second);
      continue;
    }
    status_set_ |= ALB_ST_EVT_OVF;
    evt_drops = std::min(evt_drops + 1, 0xFFFFu);
    drops_since_overflow_ = std::min(drops_since_overflow_ + 1, 0xFFFFu);
  }
  stamped_.clear();

  // EPOCH due from the next cycle, after reset and after a change of the high time bits
  const uint64_t epoch = in.gtime >> 40;
  if (first_cycle_ || epoch != epoch_seen_) {
    epoch_due_ = true;
    epoch_ = epoch;
  }
  epoch_seen_ = epoch;
  first_cycle_ = false;
}

// BUDGET BORROWING
void Model::borrow_reset() {
  budget_eff_ = 0xFFFFF;
  lease_ = Lease();
  taking_part_ = false;
  cap_seen_ = false;
  cap_pos_ = 0;
  tick_count_ = 0;
  xchg_ = Exchange();
  link_drops_.fill(0);
  link_err_armed_.fill(true);
  link_held_.fill(0);
  link_held_to_tick_ = 0;
}

void Model::borrow_step(const Inputs &in, Outputs &next, bool cap, bool restart, bool boundary) {
  if (in.gsync) {
    taking_part_ = true;
    tick_count_ = 0;
  } else if (cap) {
    tick_count_++;
  }
  if (cap) cap_pos_ = 0;
  else if (aligned_) cap_pos_++;
  const unsigned to_tick = kCapTickCycles - cap_pos_;

  // Lease switch
  // A restart abandons the exchange and ends the lease without a successor.
  const bool complete = cap && !restart && xchg_.live;
  std::array<bool, kNumSide> rearm{};
  for (int side = 0; side < kNumSide; side++) rearm[side] = complete && xchg_.clean[side];
  if (cap) {
    unsigned before = lease_.flags();
    lease_ = complete ? xchg_.next : Lease();
    xchg_ = Exchange();
    unsigned after = lease_.flags();
    if (after != before) next_cycle_events_.push_back({kSrcLease, ALB_EVT_LEASE, after | (before << 4), 0});
  }

  // Effective budget
  if (boundary) {
    int64_t eff = static_cast<int64_t>(budget_active_) - lease_.out_total() + lease_.in_total();
    budget_eff_ = static_cast<uint32_t>(std::clamp<int64_t>(eff, 0, 0xFFFFF));
  }

  // Exchange sample, with the reason CAP seen in any cycle since the last sample
  const bool sample = aligned_ && taking_part_ && to_tick == kXchgSample;
  const bool cap_now = out_.cmd_reason == ALB_RSN_CAP;
  if (sample) {
    uint32_t cfg = active_word(ALB_BORROW_CFG);
    uint32_t req = active_word(ALB_BORROW_REQ);
    uint32_t lend = active_word(ALB_LEND_CFG);
    xchg_ = Exchange();
    xchg_.live = true;
    xchg_.clean.fill(true);
    xchg_.tag = (tick_count_ + 1) & 3;
    xchg_.side_en[kSideWest] = (cfg & ALB_BORROW_WEST_EN) != 0;
    xchg_.side_en[kSideEast] = (cfg & ALB_BORROW_EAST_EN) != 0;
    xchg_.request = req & 0xFFFF;
    const int64_t alloc = budget_active_;
    const int64_t need = std::max(p10_, p100_);
    const int64_t hyst = req >> 16;
    const bool capped = cap_seen_ || out_.cmd_reason == ALB_RSN_CAP;
    bool asks = (cfg & ALB_BORROW_EN) && (capped || (lease_.in_total() > 0 && need > alloc - hyst));
    xchg_.borrower = asks && (xchg_.side_en[kSideWest] || xchg_.side_en[kSideEast]);
    bool lends = (cfg & ALB_LEND_EN) && (active_word(ALB_CAP_CFG) & 1) && alloc_from_transfer_ && !capped;
    if (lends) {
      int64_t margin = lend & 0xFFFF, most = lend >> 16;
      xchg_.surplus = static_cast<unsigned>(std::clamp<int64_t>(alloc - need - margin, 0, most));
    }
  }
  cap_seen_ = !sample && (cap_seen_ || cap_now);

  // Messages of the previous port cycle, judged in this one against the flags before the re-arm
  unsigned dropped = borrow_judge(restart);
  for (int side = 0; side < kNumSide; side++)
    if (rearm[side] && !(dropped & (1u << side))) link_err_armed_[side] = true;
  link_held_ = {in.link_w, in.link_e};
  link_held_to_tick_ = to_tick;

  // Link outputs of the next cycle
  next.link_w = next.link_e = 0;
  if (!xchg_.live) return;
  std::array<uint32_t *, kNumSide> port = {&next.link_w, &next.link_e};
  if (to_tick == kXchgReq + 1 && xchg_.borrower) {
    for (int side = 0; side < kNumSide; side++) {
      if (!xchg_.side_en[side]) continue;
      *port[side] = LinkMsg{true, false, xchg_.tag, xchg_.request}.pack();
    }
  }
  if (to_tick == kXchgGrant + 1 && !xchg_.borrower) {
    bool both = xchg_.req_seen[kSideWest] && xchg_.req_seen[kSideEast];
    unsigned share = both ? xchg_.surplus / 2 : xchg_.surplus;
    for (int side = 0; side < kNumSide; side++) {
      if (!xchg_.req_seen[side]) continue;
      unsigned amount = std::min(xchg_.req_amount[side], share);
      xchg_.next.g_out[side] = amount;
      *port[side] = LinkMsg{true, true, xchg_.tag, amount}.pack();
    }
  }
}

// Windows count in port cycles, one before the judging cycle. A restart abandons the exchange in
// its own cycle, so a message judged there is dropped.
unsigned Model::borrow_judge(bool restart) {
  const unsigned to_tick = link_held_to_tick_;
  unsigned log_bits = 0, dropped = 0;
  for (int side = 0; side < kNumSide; side++) {
    LinkMsg m = LinkMsg::unpack(link_held_[side]);
    if (!m.valid) continue;
    bool accept = false;
    if (!restart && xchg_.live && xchg_.side_en[side] && m.tag == xchg_.tag) {
      if (!m.grant && to_tick <= kXchgReq && to_tick >= kXchgReqLast && !xchg_.req_seen[side]) {
        accept = true;
        xchg_.req_seen[side] = true;
        xchg_.req_amount[side] = m.amount;
      } else if (m.grant && to_tick <= kXchgGrant && to_tick >= kXchgGrantLast && xchg_.borrower &&
                 !xchg_.grant_seen[side]) {
        accept = true;
        xchg_.grant_seen[side] = true;
        xchg_.next.g_in[side] = std::min(m.amount, xchg_.request);
      }
    }
    if (accept) continue;
    dropped |= 1u << side;
    link_drops_[side] = std::min(link_drops_[side] + 1, 0xFFFFu);
    if (link_err_armed_[side]) log_bits |= 1u << side;
    link_err_armed_[side] = false;
    if (xchg_.live) xchg_.clean[side] = false;
  }
  if (log_bits) next_cycle_events_.push_back({kSrcLink, ALB_EVT_LINK_ERR, log_bits, ALB_ST_LINK_ERR});
  return dropped;
}

// SEQUENCER
// Out of reset a transition to the boot P-state is in flight, and the first cycle requests P0's ratio.
void Model::seq_reset() {
  boot_phase_ = kBootFirst;
  seq_table_ = table_;
  brake_ratio_ = seq_table_[(active_word(ALB_LIMIT_CFG) >> 8) & 15].ratio;
  fll_req_ = reg_req_ = false;
  req_ratio_ = seq_table_[0].ratio;
  fll_tag_ = reg_tag_ = 0;
  gate_ = retain_ = true;
  settled_p_ = 0;
  busy_ = true;
  target_ = kBootPstate;
  target_entry_ = seq_table_[kBootPstate];
  adopt_run_ = adopt_pending_ = false;
  adopt_from_ = 0;
  start_due_ = false;
  lock_open_ = lock_now_ = false;
  lock_start_ = 0;
  settle_open_ = settle_end_ = false;
  settle_start_ = settle_length_ = 0;
  settled_visible_ = 0;
  force_.fill(0);
  seq_u_ = 0;
}

void Model::seq_report(int check, int64_t expected, int64_t seen) {
  seq_mismatches.push_back(SeqMismatch{cycle_, check, expected, seen});
}

unsigned Model::seq_maxratio(const std::array<PstateEntry, kNumPstate> &table, unsigned vid) const {
  unsigned ratio = table[0].ratio;
  for (unsigned p = 0; p < kNumPstate; p++)
    if (table[p].vid <= vid) ratio = table[p].ratio;
  return ratio;
}

// maxratio over the copy's VIDs lowered by the trims in force
unsigned Model::seq_maxratio_trimmed(unsigned vid) const {
  unsigned ratio = seq_table_[0].ratio;
  for (unsigned p = 0; p < kNumPstate; p++)
    if (seq_table_[p].vid - std::min(force_[p], seq_table_[p].vid) <= vid) ratio = seq_table_[p].ratio;
  return ratio;
}

void Model::seq_start(unsigned target) {
  busy_ = true;
  start_due_ = false;
  seq_latch(target, trim_now_[target & 15]);
}

// Target and trim of a transition; P0 and P1 carry no trim
void Model::seq_latch(unsigned target, unsigned trim) {
  target_ = target & 15;
  seq_u_ = target_ >= 2 ? trim : 0;
  target_entry_ = seq_table_[target_];
  target_entry_.vid -= std::min(seq_u_, target_entry_.vid);
}

// Compares the sequencer ports of this cycle with the prediction, and finds the ends of the waits.
void Model::seq_observe(const Inputs &in) {
  const unsigned ratio = in.fll_ratio & 0x3FF, fll_tag = in.fll_tag & 15;
  const unsigned vid = in.reg_vid & 0xFF, reg_tag = in.reg_tag & 15;
  const unsigned settled = in.settled_pstate & 15;
  if (in.fll_req != fll_req_) seq_report(kChkFllReq, fll_req_, in.fll_req);
  if (ratio != req_ratio_) seq_report(kChkFllRatio, req_ratio_, ratio);
  if (fll_tag != fll_tag_) seq_report(kChkFllTag, fll_tag_, fll_tag);
  if (in.reg_req != reg_req_) seq_report(kChkRegReq, reg_req_, in.reg_req);
  if (vid != requested_vid_) seq_report(kChkRegVid, requested_vid_, vid);
  if (reg_tag != reg_tag_) seq_report(kChkRegTag, reg_tag_, reg_tag);
  if (in.clk_gate != gate_) seq_report(kChkGate, gate_, in.clk_gate);
  if (in.retain != retain_) seq_report(kChkRetain, retain_, in.retain);
  if (settled != settled_p_) seq_report(kChkSettled, settled_p_, settled);
  if (fll_req_ && in.fll_req && ratio == req_ratio_ && fll_tag == fll_tag_) seq_steps_++;
  if (reg_req_ && in.reg_req && vid == requested_vid_ && reg_tag == reg_tag_) seq_steps_++;

  // Handshakes count only with the tag of the latest request, and acknowledges not during the boot
  lock_now_ = lock_open_ && in.fll_lock && (in.fll_lock_tag & 15) == fll_tag_;
  const bool ack = !boot_wait_ && in.reg_ack && (in.reg_ack_tag & 15) == reg_tag_;
  settle_end_ = settle_open_ && (ack || cycle_ >= settle_start_ + settle_length_);
  vtrans_ = settle_open_;
  vtrans_end_ = settle_end_;
}

// One decision a cycle, from the state and inputs of this cycle. What it decides shows in the next.
void Model::seq_decide(const Outputs &next, unsigned level_now, bool brake_now) {
  const uint64_t c = cycle_;
  const unsigned cmd = out_.cmd_pstate & 15;
  const unsigned cmd_next = next.cmd_pstate & 15;
  const bool brake_acts = brake_now && req_ratio_ > brake_ratio_;
  const bool was_busy = busy_, was_adopting = adopt_run_;
  const unsigned target_start = target_, trim_start = seq_u_, vid_start = target_entry_.vid;
  const bool settle_open_start = settle_open_;
  const unsigned lock_timeout = active_word(ALB_DVFS_LOCK) & 0xFFFF;
  const uint32_t dvfs_cfg = active_word(ALB_DVFS_CFG);
  const unsigned slew = dvfs_cfg & 0xFF, margin = dvfs_cfg >> 16;
  const unsigned brake_ratio_next = seq_table_[(active_word(ALB_LIMIT_CFG) >> 8) & 15].ratio;

  enum Step { kNone, kFll, kVid, kGate, kUngate, kRetain, kRelease, kDone };
  int step = kNone;
  bool fll_load = false;
  unsigned fll_value = 0;

  if (first_cycle_) {
    fll_load = true;
    fll_value = seq_table_[0].ratio;
  } else if (busy_) {
    // Steps
    const PstateEntry &e = target_entry_;
    const bool waits = (lock_open_ && e.ratio >= req_ratio_) || (settle_open_ && e.vid == requested_vid_);
    bool held = false;
    if (!waits && !brake_acts && boot_phase_ == kBootDone) {
      if (req_ratio_ > e.ratio) {
        step = kFll;
      } else if (target_ <= 1 && !gate_) {
        step = kGate;
      } else if (target_ == 0 && !retain_) {
        step = kRetain;
      } else if (requested_vid_ != e.vid || settled_vid_ != e.vid) {
        // No VID request may show in the cycle in which the open settle wait ends
        const bool ending = settle_open_ && (settle_end_ || c + 1 == settle_start_ + settle_length_);
        if (!ending) step = kVid;
      } else if (target_ != 0 && retain_) {
        step = kRelease;
      } else if (req_ratio_ < e.ratio) {
        const bool allowed = seq_maxratio_trimmed(settled_vid_) >= e.ratio && level_now == 0 &&
                             cmd_next >= target_ && (e.ratio <= brake_ratio_ || !brake_now);
        if (allowed) step = kFll;
        else held = true;
      } else if (target_ >= 2 && gate_) {
        step = kUngate;
      } else {
        step = kDone;
      }
    }

    // Redirect
    bool redirected = false;
    if (step != kDone && (cmd < target_ || (held && cmd != target_))) {
      next_cycle_events_.push_back({kSrcDvfs, ALB_EVT_REDIRECT, (target_ << 4) | cmd, 0});
      if (cmd < target_) step = kNone;
      seq_latch(cmd, trim_now_[cmd]);
      redirected = true;
      if (target_entry_.ratio < req_ratio_) {
        fll_load = true;
        fll_value = target_entry_.ratio;
      }
    }
    // Trim redirect: the target's trim fell below the latched one, so the higher VID is requested
    if (step != kDone && !redirected && trim_now_[target_] < seq_u_) {
      next_cycle_events_.push_back({kSrcDvfs, ALB_EVT_REDIRECT, (target_ << 4) | target_, 0});
      step = kNone;
      seq_latch(target_, trim_now_[target_]);
    }
    if (step == kFll) {
      fll_load = true;
      fll_value = target_entry_.ratio;
    }
  } else if (adopt_run_) {
    // Adoption: ratio drop under the old table, then the copy
    if (!lock_open_ && !brake_acts) {
      const unsigned drop = seq_maxratio(table_, settled_vid_);
      if (req_ratio_ > drop) {
        fll_load = true;
        fll_value = drop;
      } else {
        seq_table_ = table_;
        adopt_run_ = false;
        pred_.adopt(cycle_, table_ratios());
        next_cycle_events_.push_back({kSrcDvfs, ALB_EVT_TABLE_ADOPT, 0, 0});
        seq_start(cmd);
        seq_latch(cmd, 0);
        adopt_copy_ = true;
      }
    }
  }

  // Boot: a lock of a request made before the reset can end the first wait but not the second
  BootPhase boot_next = boot_phase_;
  if (boot_phase_ == kBootFirst && lock_now_) boot_next = kBootDue;
  if (boot_phase_ == kBootDue) {
    fll_load = true;
    fll_value = seq_table_[0].ratio;
    boot_next = kBootSecond;
  }
  if (boot_phase_ == kBootSecond && lock_now_) boot_next = kBootDone;
  boot_phase_ = boot_next;

  // Brake
  if (brake_acts) {
    fll_load = true;
    fll_value = brake_ratio_;
  }

  // Lock timeout: the retry is the one request of this cycle
  if (lock_open_ && !lock_now_ && c - lock_start_ >= lock_timeout) {
    next_cycle_events_.push_back({kSrcDvfsLock, ALB_EVT_LOCK_TMO, fll_tag_, ALB_ST_LOCK_TMO});
    if (!fll_load) {
      fll_load = true;
      fll_value = req_ratio_;
    }
  }

  // Idle
  if (!first_cycle_ && !was_busy && !was_adopting) {
    bool differs = false;
    for (unsigned p = 0; p < kNumPstate; p++)
      if (seq_table_[p].vid != table_[p].vid || seq_table_[p].ratio != table_[p].ratio) differs = true;
    const bool pending = adopt_pending_ && c >= adopt_from_;
    bool started = false;
    if (pending && differs) {
      adopt_run_ = true;
      adopt_pending_ = false;
    } else {
      if (pending) adopt_pending_ = false;
      const unsigned k = settled_p_;
      const bool trim_due = k >= 2 && cmd == k && trim_now_[k] != force_[k] &&
                            (trim_now_[k] < force_[k] || level_now == 0);
      if (cmd != settled_p_ || start_due_ || trim_due) {
        seq_start(cmd);
        started = true;
      }
    }
    if (brake_acts && !started) start_due_ = true;
  }

  // Trims in force of the next cycle
  std::array<unsigned, kNumPstate> force_next = force_;
  if (step == kVid) force_next[target_] = std::max(force_[target_], seq_u_);
  if (was_busy && settle_end_ && requested_vid_ == vid_start) force_next[target_start] = trim_start;
  if (was_busy && !settle_open_start && requested_vid_ == vid_start && settled_vid_ == vid_start)
    force_next[target_start] = trim_start;
  if (!first_cycle_ && !was_busy && !was_adopting)
    for (unsigned j = 0; j < kNumPstate; j++)
      if (j != settled_p_) force_next[j] = std::min(force_[j], trim_now_[j]);
  if (adopt_copy_) force_next.fill(0);
  force_next[0] = force_next[1] = 0;
  force_ = force_next;

  // Port values of the next cycle
  fll_req_ = fll_load;
  reg_req_ = step == kVid;
  if (lock_now_) lock_open_ = false;
  if (settle_end_) {
    settle_open_ = false;
    settled_vid_ = requested_vid_;
    boot_wait_ = false;
  }
  if (fll_load) {
    req_ratio_ = fll_value;
    fll_tag_ = (fll_tag_ + 1) & 15;
    lock_open_ = true;
    lock_start_ = c + 1;
  }
  if (step == kVid) {
    const unsigned v = target_entry_.vid;
    const unsigned v0 = v > settled_vid_ ? settled_vid_ : requested_vid_;
    settle_length_ = boot_wait_ ? 255ull * slew + margin
                                : static_cast<uint64_t>(v > v0 ? v - v0 : v0 - v) * slew + margin;
    settled_vid_ = std::min(settled_vid_, v);
    requested_vid_ = v;
    reg_tag_ = (reg_tag_ + 1) & 15;
    settle_open_ = true;
    settle_start_ = c + 1;
  }
  if (step == kGate) gate_ = true;
  if (step == kUngate) gate_ = false;
  if (step == kRetain) retain_ = true;
  if (step == kRelease) retain_ = false;
  if (step == kDone) {
    settled_p_ = target_;
    busy_ = false;
    next_cycle_events_.push_back({kSrcDvfs, ALB_EVT_DVFS_DONE, target_, 0});
  }
  brake_ratio_ = brake_ratio_next;
}

// CHECKERS
const char *seq_check_name(int check) {
  switch (check) {
    case kChkFllReq: return "o_fll_req";
    case kChkFllRatio: return "o_fll_ratio";
    case kChkFllTag: return "o_fll_tag";
    case kChkRegReq: return "o_reg_req";
    case kChkRegVid: return "o_reg_vid";
    case kChkRegTag: return "o_reg_tag";
    case kChkGate: return "o_clk_gate";
    case kChkRetain: return "o_retain";
    case kChkSettled: return "o_settled_pstate";
    default: return "sequencer port";
  }
}

void LogChecker::read_lo(const Model &model, uint32_t lo, std::vector<Finding> &found) {
  if (model.expected_events.empty()) {
    if (lo != 0) found.push_back({"event record (log expected empty)", 0, lo});
    return;
  }
  const EventRecord &e = model.expected_events.front();
  const unsigned code = (lo >> 16) & 0xFF, data = lo & 0xFFFF, ts_low = lo >> 24;
  records_++;
  if (sequencer_code(e.code)) sequencer_records_++;
  char text[96];
  if (code != e.code) {
    std::snprintf(text, sizeof(text), "event code (record with data 0x%04x, ts[7:0] 0x%02x expected)", e.data,
                  static_cast<unsigned>(e.ts & 0xFF));
    found.push_back({text, e.code, code});
    return;
  }
  if (data != e.data && !e.any_data) {
    std::snprintf(text, sizeof(text), "event 0x%02x data", e.code);
    found.push_back({text, e.data, data});
  }
  if (ts_low != (e.ts & 0xFF)) {
    std::snprintf(text, sizeof(text), "event 0x%02x ts[7:0]", e.code);
    found.push_back({text, static_cast<int64_t>(e.ts & 0xFF), ts_low});
  }
}

void LogChecker::read_hi(const Model &model, uint32_t hi, std::vector<Finding> &found) {
  if (hi != model.evt_high()) found.push_back({"EVT_HI", model.evt_high(), hi});
}

}  // namespace alb
