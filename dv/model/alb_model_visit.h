#ifndef ALB_MODEL_VISIT_H
#define ALB_MODEL_VISIT_H

#include <array>
#include <cstdint>

#include "alb_pcu_regs.h"

namespace alb {

// VISIT COUNTER CONSTANTS
constexpr unsigned kVisitBanks = 2;
constexpr unsigned kVisitEntries = ALB_VISIT_ENTRIES;
constexpr unsigned kVisitWords = kVisitEntries / 2;  // words of one macro
constexpr uint64_t kVisitWordMask = (1ull << 39) - 1;
constexpr uint32_t kVisitCountMax = 0xFFFFFFFFu;

// SECDED CODE
// Word layout {p, c[5:0], d[31:0]}
enum VisitError { kVisitClean, kVisitSingle, kVisitDouble };
struct VisitCheck {
  VisitError error = kVisitClean;
  uint32_t count = 0;  // corrected count, or the raw one after a double-bit error
};
unsigned visit_column(unsigned bit);  // H[bit]
uint64_t visit_encode(uint32_t count);
VisitCheck visit_decode(uint64_t word);

// Fields of one epoch
struct VisitEpoch {
  uint32_t counted = 0;
  uint32_t missed = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  unsigned table = 0;  // PATCH_STATUS bits 4:2 at the start
  uint32_t crc = 0;
  unsigned changes = 0;
  unsigned saturating = 0;
  unsigned single = 0;
  unsigned double_bit = 0;
};

// Values of one cycle out of reset
struct VisitCycle {
  uint64_t cycle = 0;
  uint64_t gtime = 0;
  bool period = false;   // a period boundary in this cycle
  bool load = false;     // B+15 of a period boundary whose decision completes
  unsigned index = 0;    // with load, the index looked up for B
  bool enable = false;   // VISIT_EN active in this cycle
  bool access = false;   // APB access completing in this cycle
  bool write = false;
  unsigned addr = 0;
  uint32_t wdata = 0;
  unsigned strb = 0xF;
  unsigned patch_bits = 2;  // PATCH_STATUS bits 4:2 visible in the next cycle
  uint32_t patch_crc = 0;   // PATCH_CRC_CALC visible in the next cycle
};

struct VisitResult {
  bool ecc_event = false;  // VISIT_ECC stamped in this cycle
  unsigned ecc_data = 0;
};

struct VisitRead {
  uint32_t data = 0;
  bool slverr = false;
};

// The visit counters, stepped once a cycle before the event log. reset() stands for a cycle with
// i_rst_n low.
class VisitModel {
 public:
  VisitModel() { reset(); }
  void reset();
  VisitResult step(const VisitCycle &cycle);

  static bool owns(unsigned addr) { return addr >= ALB_VISIT_CTRL && addr <= ALB_VISIT_SAT; }
  static bool read_only(unsigned addr) { return addr != ALB_VISIT_CTRL && addr != ALB_VISIT_ADDR; }
  // Result of a read whose access phase is the current cycle, if it completes in it
  VisitRead read(unsigned addr) const;
  // A VISIT_DATA read whose access phase is the current cycle completes in it
  bool data_ready() const { return sweep_ || entry_valid_; }

  // Macro contents as the testbench deposits or sees them, {p, c, d}
  uint64_t word(unsigned bank, unsigned entry) const { return mem_[bank & 1][entry % kVisitEntries]; }
  void deposit(unsigned bank, unsigned entry, uint64_t word) {
    mem_[bank & 1][entry % kVisitEntries] = word & kVisitWordMask;
  }

  unsigned live() const { return live_; }
  unsigned readout() const { return readout_; }
  bool sweep() const { return sweep_; }
  bool reset_sweep() const { return sweep_ && sweep_all_; }
  bool held_clear() const { return held_clear_; }
  bool epoch_ready() const { return epoch_ready_; }
  bool swap_pending() const { return swap_pend_; }
  unsigned address() const { return addr_; }
  bool entry_valid() const { return entry_valid_; }
  bool increment_busy() const { return inc_.live; }
  // Entry and bank of the latest completed period boundary
  unsigned last_index() const { return inc_.index; }
  unsigned last_bank() const { return inc_.bank; }
  const VisitEpoch &epoch(unsigned bank) const { return epoch_[bank & 1]; }

  // Totals since construction, for test reports
  uint64_t increments = 0;
  uint64_t missed_total = 0;
  uint64_t swaps_taken = 0;
  uint64_t swaps_refused = 0;
  uint64_t sweeps = 0;
  uint64_t data_reads = 0;
  uint64_t errors_found = 0;

 private:
  void drop_entry();
  void start_clear();
  bool in_swap_window(uint64_t cycle, uint64_t from, uint64_t to) const {
    return swap_taken_ && cycle >= swap_at_ + from && cycle <= swap_at_ + to;
  }

  std::array<std::array<uint64_t, kVisitEntries>, kVisitBanks> mem_{};
  std::array<VisitEpoch, kVisitBanks> epoch_{};

  unsigned live_ = 0;
  unsigned readout_ = 1;
  bool held_clear_ = false;
  bool epoch_ready_ = false;
  bool swap_pend_ = false;
  unsigned refused_ = 0;
  bool swap_taken_ = false;  // a swap was taken since reset, at swap_at_
  uint64_t swap_at_ = 0;

  // sweep running in the current cycle, and the address it writes
  bool sweep_ = false;
  bool sweep_all_ = false;
  unsigned sweep_bank_ = 0;
  unsigned sweep_addr_ = 0;
  bool clear_deferred_ = false;

  // readout
  unsigned addr_ = 0;
  bool entry_valid_ = false;
  uint64_t entry_word_ = 0;
  bool fetch_live_ = false;
  uint64_t fetch_due_ = 0;
  uint64_t fetch_word_ = 0;
  bool fetch_next_ = false;  // a fetch of VISIT_ADDR is due in the next cycle

  // bank and time latched at the latest period boundary
  unsigned latch_bank_ = 0;
  uint64_t latch_gtime_ = 0;

  // increment in flight
  struct Increment {
    bool live = false;
    bool counted = false;
    uint64_t read_at = 0;  // B+16
    unsigned bank = 0;
    unsigned index = 0;
    uint64_t gtime = 0;
    uint64_t word = 0;
    uint32_t next = 0;
  } inc_;

  // table of the policy
  unsigned patch_bits_ = 2;
  uint32_t crc_active_ = 0;
};

// Cases worked by hand from the specification, run by the model's self-test
int visit_selftest();

}  // namespace alb

#endif
