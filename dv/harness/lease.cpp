#include "lease.h"

#include <algorithm>
#include <cstdio>

namespace harness {

namespace {

std::string at_tick(int side, uint64_t cycle, uint64_t tick, const char *what) {
  char text[200];
  std::snprintf(text, sizeof(text), "o_link_%c at T%+lld: %s", side ? 'e' : 'w',
                static_cast<long long>(cycle) - static_cast<long long>(tick), what);
  return text;
}

}  // namespace

LinkMsg unpack_link(uint32_t word) {
  LinkMsg m;
  m.valid = (word & ALB_LINK_VALID) != 0;
  m.grant = (word & ALB_LINK_GRANT) != 0;
  m.tag = static_cast<int>((word >> ALB_LINK_TAG_SHIFT) & 3);
  m.amount = word & ALB_LINK_AMOUNT_MASK;
  return m;
}

unsigned Lease::flags() const {
  return (in[0] ? ALB_LEASE_W_IN : 0) | (out[0] ? ALB_LEASE_W_OUT : 0) | (in[1] ? ALB_LEASE_E_IN : 0) |
         (out[1] ? ALB_LEASE_E_OUT : 0);
}

void LeaseTracker::step(const LinkCycle &now, std::vector<std::string> &errors) {
  const uint64_t c = now.cycle;

  // Reset clears the lease, the exchange and the counters
  if (now.rst) {
    if (lease_.out_sum()) lost.push_back({c, lease_start_ + kCapTickCycles, lease_.out_sum()});
    uint32_t sent = exchange_.open ? exchange_.grant_out[0] + exchange_.grant_out[1] : 0;
    if (sent) lost.push_back({exchange_.tick, exchange_.tick + kCapTickCycles, sent});
    exchange_ = Exchange();
    lease_ = Lease();
    synced_ = false;
    drops_[0] = drops_[1] = 0;
    held_[0] = held_[1] = 0;
    return;
  }
  west_en_ = now.config->west_en;
  east_en_ = now.config->east_en;

  // Syncs
  if (now.gsync) {
    last_sync_ = c;
    synced_ = now.synced;
    if (now.restart) {
      exchange_.open = false;
      lease_ = Lease();
      lease_start_ = c;
    }
  }

  // Messages of the cycle before, judged in this one, against the exchange of their own cycle
  for (int s = 0; s < kSides; s++) {
    if (now.restart) {
      if (unpack_link(held_[s]).valid) count_drop(s);
    } else {
      judge(held_cycle_, s, unpack_link(held_[s]));
    }
    held_[s] = now.seen[s];
  }
  held_cycle_ = c;

  // Lease switch at the cap tick
  if (exchange_.open && c == exchange_.tick) {
    for (int s = 0; s < kSides; s++) {
      lease_.in[s] = exchange_.grant_seen[s] ? exchange_.grant_in[s] : 0;
      lease_.out[s] = exchange_.grant_sent[s] ? exchange_.grant_out[s] : 0;
    }
    lease_start_ = c;
    exchange_.open = false;
    if (lease_.flags()) leases++;
  } else if (!exchange_.open && synced_ && c >= now.restart_cycle &&
             (c - now.restart_cycle) % kCapTickCycles == kCapTickCycles - kExchangeSample) {
    // Values of the exchange sampled at T-66
    const Config &cfg = *now.config;
    exchange_ = Exchange();
    exchange_.open = true;
    exchange_.tick = c + kExchangeSample;
    exchange_.tag = static_cast<int>(((exchange_.tick - last_sync_) / kCapTickCycles) & 3);
    exchange_.borrow_en = cfg.borrow_en;
    exchange_.lend_en = cfg.lend_en;
    exchange_.cap_en = cfg.cap_en;
    exchange_.transferred = now.transferred;
    exchange_.side_en[0] = cfg.west_en;
    exchange_.side_en[1] = cfg.east_en;
    exchange_.req_amount = static_cast<uint32_t>(cfg.borrow_req);
    exchange_.lend_max = static_cast<uint32_t>(cfg.lend_max);
    exchanges++;
  }

  check_sent(now, errors);
}

void LeaseTracker::check_sent(const LinkCycle &now, std::vector<std::string> &errors) {
  const uint64_t c = now.cycle;
  Exchange &x = exchange_;
  const uint64_t req_at = x.tick - kExchangeReq, grant_at = x.tick - kExchangeGrant;
  for (int s = 0; s < kSides; s++) {
    LinkMsg m = unpack_link(now.sent[s]);
    if (!m.valid) continue;
    if (!x.open) {
      errors.push_back(std::string("message on o_link_") + (s ? "e" : "w") +
                       " outside an exchange (not aligned by a sync, or no exchange before this tick)");
      continue;
    }
    if (m.tag != x.tag) errors.push_back(at_tick(s, c, x.tick, "wrong tag"));
    if (c == req_at) {
      if (m.grant) errors.push_back(at_tick(s, c, x.tick, "GRANT in the REQ slot"));
      if (!x.borrow_en || !x.side_en[s]) errors.push_back(at_tick(s, c, x.tick, "REQ with the side or BORROW_EN off"));
      if (m.amount != x.req_amount) errors.push_back(at_tick(s, c, x.tick, "REQ amount is not BORROW_REQ"));
      x.req_sent[s] = true;
      x.req_r[s] = m.amount;
      requests_sent++;
    } else if (c == grant_at) {
      if (!m.grant) errors.push_back(at_tick(s, c, x.tick, "REQ in the GRANT slot"));
      if (x.req_sent[0] || x.req_sent[1]) errors.push_back(at_tick(s, c, x.tick, "GRANT from a borrower"));
      if (!x.req_seen[s]) errors.push_back(at_tick(s, c, x.tick, "GRANT to a side whose REQ was not accepted"));
      bool may_lend = x.lend_en && x.cap_en && x.transferred;
      if (!may_lend && m.amount)
        errors.push_back(at_tick(s, c, x.tick, "GRANT above 0 without LEND_EN, CAP_CFG.EN and a transferred budget"));
      uint32_t share = (x.req_seen[0] && x.req_seen[1]) ? x.lend_max / 2 : x.lend_max;
      if (m.amount > share || m.amount > x.req_seen_r[s])
        errors.push_back(at_tick(s, c, x.tick, "GRANT above LEND_MAX, its share or the REQ"));
      x.grant_sent[s] = true;
      x.grant_out[s] = m.amount;
      granted_max = std::max(granted_max, m.amount);
      grants_sent++;
    } else {
      errors.push_back(at_tick(s, c, x.tick, "message outside the REQ and GRANT slots"));
    }
  }
  if (!x.open) return;

  // A borrower asks on every enabled side, a lender answers every accepted REQ
  if (c == req_at && (x.req_sent[0] || x.req_sent[1]))
    for (int s = 0; s < kSides; s++)
      if (x.side_en[s] && !x.req_sent[s]) errors.push_back(at_tick(s, c, x.tick, "no REQ on an enabled side"));
  if (c == grant_at && !x.req_sent[0] && !x.req_sent[1])
    for (int s = 0; s < kSides; s++)
      if (x.req_seen[s] && !x.grant_sent[s]) errors.push_back(at_tick(s, c, x.tick, "accepted REQ not answered"));
}

uint32_t LeaseTracker::lost_at(uint64_t cycle) const {
  uint32_t sum = 0;
  for (const Lost &loss : lost)
    if (cycle >= loss.from && cycle < loss.until) sum += loss.amount;
  return sum;
}

void LeaseTracker::judge(uint64_t c, int side, const LinkMsg &m) {
  if (!m.valid) return;
  Exchange &x = exchange_;
  bool enabled = x.open ? x.side_en[side] : (side ? east_en_ : west_en_);
  bool accepted = false;
  if (synced_ && enabled && x.open && m.tag == x.tag) {
    if (!m.grant && c >= x.tick - kExchangeReq && c <= x.tick - kExchangeReqLast && !x.req_seen[side]) {
      x.req_seen[side] = true;
      x.req_seen_r[side] = m.amount;
      accepted = true;
    }
    if (m.grant && c >= x.tick - kExchangeGrant && c <= x.tick - kExchangeGrantLast && !x.grant_seen[side] &&
        x.req_sent[side]) {
      x.grant_seen[side] = true;
      x.grant_in[side] = std::min(m.amount, x.req_r[side]);
      grants_accepted++;
      accepted = true;
    }
  }
  if (!accepted) count_drop(side);
}

void LeaseTracker::count_drop(int side) {
  dropped++;
  if (drops_[side] < 0xFFFF) drops_[side]++;
}

}  // namespace harness
