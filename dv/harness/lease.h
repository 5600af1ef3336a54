#ifndef ALB_HARNESS_LEASE_H
#define ALB_HARNESS_LEASE_H

#include <cstdint>
#include <string>
#include <vector>

#include "spec.h"

namespace harness {

constexpr int kSides = 2;  // west, east
constexpr int kCapTickCycles = kCapTickSteps * kGridCycles;
constexpr int kExchangeSample = 66;
constexpr int kExchangeReq = 64;
constexpr int kExchangeReqLast = 50;
constexpr int kExchangeGrant = 48;
constexpr int kExchangeGrantLast = 34;

struct LinkMsg {
  bool valid = false, grant = false;
  int tag = 0;
  uint32_t amount = 0;
};

LinkMsg unpack_link(uint32_t word);

struct Lease {
  uint32_t in[kSides] = {0, 0};
  uint32_t out[kSides] = {0, 0};
  uint32_t in_sum() const { return in[0] + in[1]; }
  uint32_t out_sum() const { return out[0] + out[1]; }
  unsigned flags() const;  // {east out, east in, west out, west in}
};

// What one side of one instance saw in a cycle, for the tracker
struct LinkCycle {
  uint64_t cycle = 0;
  bool rst = false;
  bool gsync = false, restart = false;  // restart: a restarting sync of an aligned instance
  bool synced = false;                  // aligned by a sync since reset, from this cycle
  uint64_t restart_cycle = 0;           // latest restart of the grid
  bool transferred = false;             // A has come from a budget transfer since reset
  const Config *config = nullptr;
  uint32_t sent[kSides] = {0, 0};
  uint32_t seen[kSides] = {0, 0};
};

// Leases of one instance from the link traffic at its ports, judged by the exchange rules
class LeaseTracker {
 public:
  void step(const LinkCycle &now, std::vector<std::string> &errors);

  const Lease &lease() const { return lease_; }
  uint64_t lease_start() const { return lease_start_; }
  uint32_t drops(int side) const { return drops_[side]; }
  bool exchange_open() const { return exchange_.open; }
  uint64_t exchange_tick() const { return exchange_.tick; }

  // Lent amounts that a reset took away: the lease in force from the reset, and a lease whose
  // GRANT was sent from its tick, each to the cap tick that ends it
  struct Lost {
    uint64_t from, until;  // [from, until)
    uint32_t amount;
  };
  std::vector<Lost> lost;
  uint32_t lost_at(uint64_t cycle) const;

  // FIGURES
  uint64_t requests_sent = 0, grants_sent = 0, grants_accepted = 0, leases = 0;
  uint64_t exchanges = 0, dropped = 0;
  uint32_t granted_max = 0;

 private:
  struct Exchange {
    bool open = false;
    uint64_t tick = 0;
    int tag = 0;
    bool borrow_en = false, lend_en = false, cap_en = false, transferred = false;
    bool side_en[kSides] = {false, false};
    uint32_t req_amount = 0, lend_max = 0;
    bool req_sent[kSides] = {false, false};
    uint32_t req_r[kSides] = {0, 0};
    bool req_seen[kSides] = {false, false};
    uint32_t req_seen_r[kSides] = {0, 0};
    bool grant_sent[kSides] = {false, false};
    uint32_t grant_out[kSides] = {0, 0};
    bool grant_seen[kSides] = {false, false};
    uint32_t grant_in[kSides] = {0, 0};
  };

  void judge(uint64_t cycle, int side, const LinkMsg &msg);
  void count_drop(int side);
  void check_sent(const LinkCycle &now, std::vector<std::string> &errors);

  bool synced_ = false;
  uint64_t last_sync_ = 0;
  Exchange exchange_;
  Lease lease_;
  uint64_t lease_start_ = 0;
  uint32_t drops_[kSides] = {0, 0};
  uint32_t held_[kSides] = {0, 0};  // i_link of the cycle before
  uint64_t held_cycle_ = 0;
  bool west_en_ = false, east_en_ = false;
};

}  // namespace harness

#endif
