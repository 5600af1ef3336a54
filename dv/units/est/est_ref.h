#ifndef EST_REF_H
#define EST_REF_H

#include <cstdint>

namespace est_ref {

constexpr int kEvents = 32;
constexpr int kLeakSegments = 16;
constexpr int kPStates = 16;
constexpr int kEwmaFracBits = 12;
constexpr uint32_t kPowerMax = (1u << 20) - 1;
constexpr uint32_t kUtilMax = 65535;

// Configuration in force for one window.
struct Config {
  uint16_t weight[kEvents];
  uint16_t leak_base[kLeakSegments];
  uint16_t leak_slope[kLeakSegments];
  uint16_t v2[kPStates];
  uint16_t vleak[kPStates];
  unsigned k_p10;
  unsigned k_p100;
  unsigned k_p1ms;
  unsigned k_util;
  unsigned m_p10;  // EWMA coefficients
  unsigned m_p100;
  unsigned m_p1ms;
  unsigned m_util;
};

// Counts of one window with the P-state and temperature of its last cycle.
struct Window {
  uint16_t count[kEvents];
  unsigned pstate;
  unsigned temp;
};

struct Result {
  uint32_t p1us;
  uint32_t p10;
  uint32_t p100;
  uint32_t p1ms;
  uint32_t util;
};

struct RealResult {
  double p1us;
  double p10;
  double p100;
  double p1ms;
  double util;
};

// Windows that reached each case of the arithmetic
struct Coverage {
  uint32_t d_wide;       // D of 2^32 or more
  uint32_t events_wide;  // event sum of 2^16 or more
  uint32_t dyn_clamp;
  uint32_t leak_clamp;
  uint32_t p1us_clamp;
  uint32_t segment[kLeakSegments];  // with a non-zero slope term
  uint32_t pstate[kPStates];        // with a non-zero dynamic sum
  uint32_t rounded_up[4];           // EWMA rising, division remainder non-zero
  uint32_t rounded_down[4];         // EWMA falling, division remainder non-zero
  uint32_t shift[4][16];
  uint32_t held[4];                 // M = 0 with the input away from the state
  uint32_t coeff_top[4];            // M of 2^15 or more
};

// Bit-exact model of the fixed-point arithmetic.
class Fixed {
 public:
  Fixed() { reset(); }
  void reset();
  Result window(const Window &w, const Config &c);

  // EWMA states with 12 fraction bits
  uint32_t y_p10() const { return y_p10_; }
  uint32_t y_p100() const { return y_p100_; }
  uint32_t y_p1ms() const { return y_p1ms_; }
  uint32_t y_util() const { return y_util_; }

  // True when 2^-12 more on the input of the last update of an EWMA (1 P10,
  // 2 P100, 3 P1ms, 4 U10) would have changed its output.
  bool at_carry(int which) const;

  const Coverage &coverage() const { return coverage_; }
  void clear_coverage() { coverage_ = {}; }

 private:
  uint32_t y_p10_;
  uint32_t y_p100_;
  uint32_t y_p1ms_;
  uint32_t y_util_;

  // last update of each EWMA
  uint32_t before_[4];
  uint32_t input_[4];
  unsigned shift_[4];
  unsigned coeff_[4];

  Coverage coverage_ = {};
};

// 100 us boxcar of P1us for the cap controller. Blocks end with every window
// k for which k mod 10 = 8, k counted from the first window after reset.
// At a block end BX is the sum of the ten latest block sums (27 bits) and
// P100B = min(floor(BX x 5243 / 2^19), 2^20 - 1).
constexpr int kBoxBlocks = 10;
constexpr uint32_t kBoxScale = 5243;
constexpr int kBoxLatency = 72;  // window end to P100B

uint32_t box_p100b(uint64_t bx);

class Boxcar {
 public:
  Boxcar() { reset(); }
  void reset();
  // Adds the P1us of the next window; true when that window ends a block,
  // and then p100b() is the new value.
  bool window(uint32_t p1us);
  uint32_t p100b() const { return p100b_; }
  uint32_t block_sum() const { return block_sum_; }  // of the latest block
  uint64_t windows() const { return windows_; }
  uint32_t clamps() const { return clamps_; }
  uint32_t blocks() const { return blocks_; }

 private:
  uint32_t sums_[kBoxBlocks];
  int slot_;
  uint32_t acc_;
  uint32_t block_sum_;
  uint64_t windows_;
  uint32_t p100b_;
  uint32_t clamps_ = 0;  // kept across resets, like the coverage
  uint32_t blocks_ = 0;
};

// Block error of the cap at a block end, EB = floor((XS - PS) / 16), with XS the
// block sum of the PPB input and PS that of P1us, both 24 bits. EB shows with PPB.
constexpr unsigned kBlockErrorShift = 4;

int32_t block_error(uint32_t x_sum, uint32_t p_sum);

// Busy share U of the power prediction, UQ1.15. Blocks are those of the boxcar. A block counts
// when it holds ten windows and none of them had work pending in no cycle. At the end of a block
// that counts, v = min(floor(BS x 8389 / 2^10), 2^15) from the block's busy cycles BS; U loads v
// at the first such block after reset and whenever |v - U| > floor(U / 4), and otherwise steps
// by floor((v - U) / 8).
constexpr uint32_t kShareOne = 1u << 15;
constexpr uint32_t kShareScale = 8389;
constexpr unsigned kShareShift = 3;
constexpr unsigned kShareJump = 2;

class BusyShare {
 public:
  BusyShare() { reset(); }
  void reset();
  // Busy cycles of the next window; true when U was set at its end
  bool window(unsigned busy);
  uint32_t u() const { return u_; }
  uint32_t updates() const { return updates_; }
  uint32_t jumps() const { return jumps_; }

 private:
  uint64_t windows_;
  unsigned sum_;
  unsigned count_;
  bool idle_;
  bool seen_;
  uint32_t u_;
  uint32_t updates_ = 0;  // kept across resets, like the coverage
  uint32_t jumps_ = 0;
};

// FU = floor(F x U / 2^15)
uint32_t share_factor(uint32_t f, uint32_t u);

// Activity of the power prediction. The single activity A and an activity A[q] for every active
// state q (P2 to P15) carry 8 fraction bits, and every active state has an age of 0 to FRESH + 1
// cap ticks. A group that enters at p with ab steps A by floor((ab x 2^8 - A) / 2^K) and loads it
// at the first group after reset. A[p] takes the same step, and is loaded by the first group at p
// after reset and by a group that finds p stale. A table takes a_q from the fresh state nearest to
// q, the lower one on a tie, or from A when no state is fresh.
constexpr unsigned kActiveMin = 2;
constexpr unsigned kFresh = 20;
constexpr unsigned kBandNum = 32;  // band of floor(A[p] x 32 / 2^8)
constexpr unsigned kActFrac = 8;
constexpr int kNoSource = -1;

class Activity {
 public:
  Activity() { reset(); }
  void reset();
  // A group enters at p; ages before this window end decide the load and the band.
  void enter(unsigned p, uint32_t ab, unsigned k);
  // Ages rise after the entry of the same window end
  void block_end();

  bool entered() const { return entered_; }
  bool fresh(unsigned q) const { return age_[q & 15] <= kFresh; }
  unsigned age(unsigned q) const { return age_[q & 15]; }
  uint32_t single() const { return single_; }
  uint32_t state(unsigned q) const { return act_[q & 15]; }
  int source(unsigned q) const;
  // a_q of the table, or a when source() is kNoSource
  uint32_t table_activity(unsigned q, uint32_t act_init) const;

  uint32_t loads_stale() const { return loads_stale_; }
  uint32_t steps_at_fresh_limit() const { return steps_at_limit_; }

 private:
  uint32_t single_;
  bool entered_;
  uint32_t act_[kPStates];
  bool seen_[kPStates];
  unsigned age_[kPStates];
  uint32_t loads_stale_ = 0;  // kept across resets, like the coverage
  uint32_t steps_at_limit_ = 0;  // entries at a state aged exactly FRESH
};

// The same estimate in double precision, without truncation.
class Real {
 public:
  Real() { reset(); }
  void reset();
  RealResult window(const Window &w, const Config &c);

 private:
  double y_p10_;
  double y_p100_;
  double y_p1ms_;
  double y_util_;
};

// One EWMA step on a state with 12 fraction bits: y + floor((x * 2^12 - y) * M / 2^(k+16)).
uint32_t ewma_step(uint32_t y, uint32_t x, unsigned k, unsigned m);

// The same step towards a target that already carries 12 fraction bits.
uint32_t ewma_step_scaled(uint32_t y, int64_t target, unsigned k, unsigned m);

}  // namespace est_ref

#endif
