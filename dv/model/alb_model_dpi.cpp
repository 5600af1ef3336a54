#include <cstdint>
#include <algorithm>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "alb_model.h"

namespace {

alb::Model model;
alb::Inputs inputs;
alb::LogChecker log_checker;
std::deque<alb::Finding> findings;
alb::Finding finding_shown;  // keeps the text of the latest finding alive for the caller

// Authentication ports and i_pprot, kept across alb_model_reset because a test sets them rarely.
// i_pprot starts at 3'b010, the value that tb_top has always driven.
struct AuthPorts {
  bool required = false;
  alb::AuthKey key{};
  bool key_valid = false;
  uint32_t floor = 0;
  unsigned prot = 2;
} auth_ports;

void apply_auth_ports() {
  inputs.auth_required = auth_ports.required;
  inputs.auth_key = auth_ports.key;
  inputs.auth_key_valid = auth_ports.key_valid;
  inputs.auth_floor = auth_ports.floor;
  inputs.apb_prot = auth_ports.prot;
}

int check(int &failures, bool condition) {
  if (!condition) failures++;
  return condition;
}


// BORROWING SELF-TEST BENCH
// Instances joined in a chain, east of instance i to west of instance i+1, with the given number
// of extra register stages per link. Hand-made messages can be added on any input.
struct Chain {
  struct Node {
    alb::Model model;
    alb::Inputs in;
  };
  std::vector<Node> nodes;
  unsigned delay = 0;
  std::deque<std::vector<std::array<uint32_t, 2>>> history;
  std::vector<std::array<uint32_t, 2>> inject;

  explicit Chain(size_t count, unsigned stages = 0) : nodes(count), delay(stages), inject(count) {
    for (size_t i = 0; i < count; i++) nodes[i].in.instance_id = static_cast<unsigned>(i);
  }
  uint64_t cycle() const { return nodes[0].model.cycle(); }

  void step() {
    std::vector<std::array<uint32_t, 2>> now(nodes.size());
    for (size_t i = 0; i < nodes.size(); i++)
      now[i] = {nodes[i].model.outputs().link_w, nodes[i].model.outputs().link_e};
    history.push_front(now);
    if (history.size() > delay + 1) history.pop_back();
    const auto &seen = history.back();
    for (size_t i = 0; i < nodes.size(); i++) {
      alb::Inputs &in = nodes[i].in;
      in.link_w = (i > 0 && history.size() == delay + 1 ? seen[i - 1][1] : 0) | inject[i][0];
      in.link_e = (i + 1 < nodes.size() && history.size() == delay + 1 ? seen[i + 1][0] : 0) | inject[i][1];
      in.gtime = nodes[i].model.cycle();
      nodes[i].model.step(in);
      in.apb_access = in.apb_write = false;
      in.budget_valid = false;
      in.gsync = false;
      inject[i] = {0, 0};
    }
  }
  void run_to(uint64_t target) {
    while (cycle() < target) step();
  }
  void write(size_t i, unsigned addr, uint32_t data) {
    alb::Inputs &in = nodes[i].in;
    in.apb_access = in.apb_write = true;
    in.apb_addr = addr;
    in.apb_wdata = data;
    in.apb_strb = 0xF;
  }
  uint32_t read(size_t i, unsigned addr) const { return nodes[i].model.apb_peek(addr, false, 0, 0).data; }

  // Full load at P2 from reset on
  void run_flat_out(size_t i) {
    alb::Inputs &in = nodes[i].in;
    in.settled_pstate = 2;
    in.clk_gate = false;
    in.work_pend = true;
    in.margin_code.fill(0xFFFFFFFFu);
    in.event_inc.fill(15);
  }

  alb::LinkMsg out(size_t i, int side) const {
    const alb::Outputs &o = nodes[i].model.outputs();
    return alb::LinkMsg::unpack(side == alb::kSideWest ? o.link_w : o.link_e);
  }
  bool logged(size_t i, unsigned code, unsigned data, uint64_t ts) const {
    for (const auto &e : nodes[i].model.expected_events)
      if (e.code == code && e.data == data && e.ts == ts) return true;
    return false;
  }
  unsigned count(size_t i, unsigned code) const {
    unsigned n = 0;
    for (const auto &e : nodes[i].model.expected_events) n += e.code == code;
    return n;
  }

  // Reset, configuration writes and commit, an optional budget transfer, then a sync at cycle 40
  // that aligns every instance and commits the configuration. Returns the sync cycle.
  uint64_t start(const std::vector<std::vector<std::pair<unsigned, uint32_t>>> &config,
                 const std::vector<int64_t> &budget) {
    for (auto &n : nodes) n.in.rst_n = false;
    step();
    step();
    for (auto &n : nodes) n.in.rst_n = true;
    step();
    step();
    size_t longest = 0;
    for (const auto &c : config) longest = std::max(longest, c.size());
    for (size_t k = 0; k <= longest; k++) {
      for (size_t i = 0; i < nodes.size(); i++) {
        if (k < config[i].size()) write(i, config[i][k].first, config[i][k].second);
        else if (k == config[i].size()) write(i, ALB_CTRL, ALB_CTRL_COMMIT_REQ);
        if (k == 0 && budget[i] >= 0) {
          nodes[i].in.budget_valid = true;
          nodes[i].in.budget = static_cast<unsigned>(budget[i]);
        }
      }
      step();
    }
    run_to(40);
    for (auto &n : nodes) n.in.gsync = true;
    step();
    return 40;
  }
};

uint32_t req_bits(unsigned tag, unsigned amount) { return alb::LinkMsg{true, false, tag, amount}.pack(); }
uint32_t grant_bits(unsigned tag, unsigned amount) { return alb::LinkMsg{true, true, tag, amount}.pack(); }
bool is_msg(const alb::LinkMsg &m, bool grant, unsigned tag, unsigned amount) {
  return m.valid && m.grant == grant && m.tag == tag && m.amount == amount;
}

// Capped borrower. Flat out at P2 with the reset weights and no temperature, every window has
// s = 48000 and a = 327679. From S0+592 the table is formed from ACT_INIT (PP[2] = 2854 mW). Group 0
// (windows 0 to 9) enters at S0+6400, and from S0+6592 the table holds PP[1] = 171, PP[2] = 18157
// and PP[3] = 26379 mW, while the window power is 18153 mW. The tick at S0 has no table yet, the
// tick at S0+4000 copies the ACT_INIT table and the tick at S0+8000 the first measured one. From
// the tick at S0+4000 on U10 is above the top edge and the proposal is P4.
// A budget of 1000 mW is capped from the tick at S0+4000, so the first exchange with a capped
// borrower ends at S0+8000 with tag 2. Its windows at P2 enter 2854 mW against 18153 mW in PPB, so
// I reaches -E/8 at the tick at S0+8000. A budget of 20000 mW is capped only from the tick at
// S0+8000, and there the prediction and the estimate differ by rounding only, so I moves by less
// than 1 mW a tick. E' of 1000 to 4000 gives lo = 1 and n = 0 to 2 on the measured table, and
// E' = 20000 gives lo = 2 and n = 2.
// A budget near 0xFFFFF needs every weight at 0xFFFF. Then a saturates at 2^24-1, PP[2] = 918243
// and PP[3] to PP[15] saturate, so lo = 2, n = 10 and the ceiling is 3.
// No temperature is ever acknowledged, so the stale-sensor limit (ceiling 4) is active from the
// third period boundary on. A cap ceiling of at most 3 keeps the reason CAP.
std::vector<std::pair<unsigned, uint32_t>> heaviest_weights() {
  std::vector<std::pair<unsigned, uint32_t>> weights;
  for (unsigned j = 0; j < 16; j++) weights.push_back({ALB_EST_W(j), 0xFFFFFFFFu});
  return weights;
}

std::vector<std::pair<unsigned, uint32_t>> with(std::vector<std::pair<unsigned, uint32_t>> base,
                                                 std::initializer_list<std::pair<unsigned, uint32_t>> more) {
  base.insert(base.end(), more.begin(), more.end());
  return base;
}

// EWMA registers on the whole model: reset values, a constant load from reset and a commit of
// M = 0 for P10, P100 and U10, which then hold while P1ms follows a new load
int ewma_selftest() {
  int failures = 0;
  alb::Model m;
  alb::Inputs in;
  auto step = [&m, &in]() {
    m.step(in);
    in.apb_access = in.apb_write = false;
    in.gsync = false;
  };
  auto write = [&in](unsigned addr, uint32_t data) {
    in.apb_access = in.apb_write = true;
    in.apb_addr = addr;
    in.apb_wdata = data;
    in.apb_strb = 0xF;
  };
  auto read = [&m](unsigned addr) { return m.apb_peek(addr, false, 0, 0).data; };
  step();
  step();
  in.rst_n = true;
  in.settled_pstate = 2;
  in.margin_code.fill(0xFFFFFFFFu);
  in.event_inc.fill(1);
  step();
  check(failures, read(ALB_EST_K) == 0x13963u);
  check(failures, read(ALB_EST_EWMA0) == 0xA306C2E5u);
  check(failures, read(ALB_EST_EWMA1) == 0xC2E58302u);
  write(0x258, 0xFFFFFFFFu);
  check(failures, m.apb_peek(0x258, true, 0xFFFFFFFFu, 0xF).slverr);
  step();

  // P1us 1423 mW at P2 and 0 degC, A 3200; results of windows 0 and 1
  while (m.cycle() < 40) step();
  in.gsync = true;
  step();
  const uint64_t s0 = m.s0();
  auto results = [&](uint64_t k) {
    while (m.cycle() < s0 + 400 * (k + 1) + 64) step();
    return std::array<uint32_t, 5>{read(ALB_POWER_1US), read(ALB_POWER_10US), read(ALB_POWER_100US),
                                   read(ALB_POWER_1MS), read(ALB_UTIL)};
  };
  std::array<uint32_t, 5> r = results(0);
  check(failures, r == (std::array<uint32_t, 5>{1423, 135, 14, 1, 304}));
  r = results(1);
  check(failures, r == (std::array<uint32_t, 5>{1423, 257, 28, 2, 580}));

  // M = 0 for P10, P100 and U10, committed at the boundary S0+4000 and so first used by window 10;
  // twice the load from window 10 on
  write(ALB_EST_EWMA0, 0);
  step();
  write(ALB_EST_EWMA1, 0x8302u);
  step();
  write(ALB_CTRL, ALB_CTRL_COMMIT_REQ);
  step();
  check(failures, m.cycle() < s0 + 4000);
  const std::array<uint32_t, 5> before_last = results(8);
  const std::array<uint32_t, 5> before = results(9);
  check(failures, before[1] > before_last[1] && before[2] > before_last[2] && before[4] > before_last[4]);
  in.event_inc.fill(2);
  for (uint64_t k = 10; k < 22; k++) {
    r = results(k);
    check(failures, r[1] == before[1] && r[2] == before[2] && r[4] == before[4]);
  }
  check(failures, r[0] == 2618);
  check(failures, r[3] > before[3]);
  return failures;
}

int borrow_selftest() {
  int failures = 0;
  constexpr uint32_t kBorrowAll = ALB_BORROW_EN | ALB_BORROW_WEST_EN | ALB_BORROW_EAST_EN;
  constexpr uint32_t kLendAll = ALB_LEND_EN | ALB_BORROW_WEST_EN | ALB_BORROW_EAST_EN;

  // Lone grant over the longest link: borrower west of the lender, R 3000, and S = LEND_MAX = 5000
  // because the lender draws at most its P0 leakage of 87 mW
  {
    Chain chain(2, 4);
    chain.run_flat_out(0);
    uint64_t s = chain.start({{{ALB_BORROW_CFG, kBorrowAll}, {ALB_BORROW_REQ, 3000}},
                              {{ALB_BORROW_CFG, kLendAll}, {ALB_LEND_CFG, 100u | (5000u << 16)}}},
                             {1000, 20000});
    // Not capped yet at the first exchange
    chain.run_to(s + 4000 - 64);
    check(failures, !chain.out(0, alb::kSideEast).valid && !chain.out(0, alb::kSideWest).valid);
    uint64_t t = s + 8000;
    chain.run_to(t - 64);
    check(failures, is_msg(chain.out(0, alb::kSideEast), false, 2, 3000));
    check(failures, is_msg(chain.out(0, alb::kSideWest), false, 2, 3000));
    check(failures, !chain.out(1, alb::kSideWest).valid);
    chain.step();
    check(failures, !chain.out(0, alb::kSideEast).valid);
    chain.run_to(t - 48);
    check(failures, is_msg(chain.out(1, alb::kSideWest), true, 2, 3000));
    check(failures, !chain.out(1, alb::kSideEast).valid);
    chain.run_to(t);
    check(failures, chain.read(1, ALB_BUDGET_EFF) == 20000 && chain.read(0, ALB_BUDGET_EFF) == 1000);
    chain.step();
    check(failures, chain.read(1, ALB_BUDGET_EFF) == 17000);
    check(failures, chain.read(1, ALB_LEASE_W) == 3000u << 16 && chain.read(1, ALB_LEASE_E) == 0);
    check(failures, chain.read(0, ALB_BUDGET_EFF) == 4000);
    check(failures, chain.read(0, ALB_LEASE_E) == 3000 && chain.read(0, ALB_LEASE_W) == 0);
    check(failures, chain.read(0, ALB_LINK_DROPS) == 0 && chain.read(1, ALB_LINK_DROPS) == 0);
    chain.run_to(t + 4);
    check(failures, chain.logged(1, ALB_EVT_LEASE, ALB_LEASE_W_OUT, t + 1));
    check(failures, chain.logged(0, ALB_EVT_LEASE, ALB_LEASE_E_IN, t + 1));
    chain.run_to(t + 17);
    const alb::TelRecord &lender = chain.nodes[1].model.outputs().tel;
    check(failures, chain.nodes[1].model.outputs().tel_valid && lender.ts == t);
    check(failures, lender.budget == 17000 && lender.alloc == 20000 && lender.g_in == 0 && lender.g_out == 3000);
    const alb::TelRecord &borrower = chain.nodes[0].model.outputs().tel;
    check(failures, borrower.budget == 4000 && borrower.alloc == 1000 && borrower.g_in == 3000 && borrower.g_out == 0);
    // The borrower still is capped, and with P100 far above A it also uses its loan, so the lease
    // is renewed with tag 3
    chain.run_to(t + 4000 - 48);
    check(failures, is_msg(chain.out(1, alb::kSideWest), true, 3, 3000));
  }

  // Two requesters: S = LEND_MAX = 4999, floor(S/2) = 2499
  {
    Chain chain(3, 2);
    chain.run_flat_out(0);
    chain.run_flat_out(2);
    uint64_t s = chain.start({{{ALB_BORROW_CFG, ALB_BORROW_EN | ALB_BORROW_EAST_EN}, {ALB_BORROW_REQ, 3000}},
                              {{ALB_BORROW_CFG, kLendAll}, {ALB_LEND_CFG, 4999u << 16}},
                              {{ALB_BORROW_CFG, ALB_BORROW_EN | ALB_BORROW_WEST_EN}, {ALB_BORROW_REQ, 1000}}},
                             {1000, 20000, 1000});
    uint64_t t = s + 8000;
    chain.run_to(t - 48);
    check(failures, is_msg(chain.out(1, alb::kSideWest), true, 2, 2499));
    check(failures, is_msg(chain.out(1, alb::kSideEast), true, 2, 1000));
    chain.run_to(t + 1);
    check(failures, chain.read(1, ALB_LEASE_W) == 2499u << 16 && chain.read(1, ALB_LEASE_E) == 1000u << 16);
    check(failures, chain.read(1, ALB_BUDGET_EFF) == 20000 - 3499);
    check(failures, chain.read(0, ALB_BUDGET_EFF) == 3499 && chain.read(2, ALB_BUDGET_EFF) == 2000);
    chain.run_to(t + 4);
    check(failures, chain.logged(1, ALB_EVT_LEASE, ALB_LEASE_W_OUT | ALB_LEASE_E_OUT, t + 1));

    // Restart during the next exchange, after the grants: both leases end, none starts
    uint64_t restart = t + 4000 - 40;
    chain.run_to(restart);
    for (auto &n : chain.nodes) n.in.gsync = true;
    chain.step();
    check(failures, chain.read(1, ALB_LEASE_W) == 0 && chain.read(1, ALB_LEASE_E) == 0);
    check(failures, chain.read(1, ALB_BUDGET_EFF) == 20000 && chain.read(0, ALB_BUDGET_EFF) == 1000);
    chain.run_to(restart + 8);
    check(failures, chain.logged(1, ALB_EVT_LEASE, (ALB_LEASE_W_OUT | ALB_LEASE_E_OUT) << 4, restart + 1));
    check(failures, chain.logged(0, ALB_EVT_LEASE, ALB_LEASE_E_IN << 4, restart + 1));
    // The borrowers' REQ of the abandoned exchange shows nowhere after it, and the tag restarts at 1
    chain.run_to(restart + 4000 - 64);
    check(failures, is_msg(chain.out(0, alb::kSideEast), false, 1, 3000));
    chain.run_to(restart + 4000 + 1);
    check(failures, chain.read(1, ALB_LEASE_W) == 2499u << 16);
    for (size_t i = 0; i < 3; i++) check(failures, chain.read(i, ALB_LINK_DROPS) == 0);
  }

  // Windows and tags, lender alone with hand-made requests on its west side.
  // Exchange k ends at s + 4000k with tag k mod 4.
  {
    Chain chain(1);
    uint64_t s = chain.start({{{ALB_BORROW_CFG, kLendAll}, {ALB_LEND_CFG, 5000u << 16}}}, {20000});
    auto lend_at = [&](uint64_t t, unsigned tag, uint64_t port, int side) {
      chain.run_to(port);
      chain.inject[0][side] = req_bits(tag, 700);
      chain.run_to(t - 48);
      return chain.out(0, side);
    };
    uint64_t t1 = s + 4000;
    check(failures, !lend_at(t1, 1, t1 - 65, alb::kSideWest).valid);
    chain.run_to(t1 - 65 + 2);
    check(failures, chain.read(0, ALB_LINK_DROPS) == 1);
    check(failures, chain.logged(0, ALB_EVT_LINK_ERR, 1, t1 - 63));
    check(failures, (chain.read(0, ALB_STATUS) & ALB_ST_LINK_ERR) != 0);
    uint64_t t2 = t1 + 4000;
    check(failures, is_msg(lend_at(t2, 2, t2 - 64, alb::kSideWest), true, 2, 700));
    uint64_t t3 = t2 + 4000;
    check(failures, is_msg(lend_at(t3, 3, t3 - 50, alb::kSideWest), true, 3, 700));
    uint64_t t4 = t3 + 4000;
    check(failures, !lend_at(t4, 0, t4 - 49, alb::kSideWest).valid);
    uint64_t t5 = t4 + 4000;
    check(failures, !lend_at(t5, 0, t5 - 64, alb::kSideWest).valid);  // tag 1 expected
    check(failures, chain.read(0, ALB_LINK_DROPS) == 3);
    // The west flag was re-armed at t3 (clean exchanges t2, t3), so t4's drop logs again, t5's not
    check(failures, chain.count(0, ALB_EVT_LINK_ERR) == 2);
    check(failures, chain.logged(0, ALB_EVT_LINK_ERR, 1, t4 - 49 + 2));
    // A second REQ on a side is dropped, the first is answered
    uint64_t t6 = t5 + 4000;
    chain.run_to(t6 - 60);
    chain.inject[0][alb::kSideEast] = req_bits(2, 900);
    chain.step();
    chain.inject[0][alb::kSideEast] = req_bits(2, 100);
    chain.run_to(t6 - 48);
    check(failures, is_msg(chain.out(0, alb::kSideEast), true, 2, 900));
    check(failures, chain.read(0, ALB_LINK_DROPS) == (3u | (1u << 16)));
    check(failures, chain.logged(0, ALB_EVT_LINK_ERR, 2, t6 - 59 + 2));
    // A drop judged in the cap tick itself leaves the flag clear although the exchange was clean
    uint64_t t7 = t6 + 4000, t8 = t7 + 4000;
    chain.run_to(t8 - 1);
    chain.inject[0][alb::kSideEast] = req_bits(3, 1);
    chain.run_to(t8 + 200);
    chain.inject[0][alb::kSideEast] = req_bits(3, 1);
    chain.run_to(t8 + 210);
    check(failures, chain.count(0, ALB_EVT_LINK_ERR) == 4);
    check(failures, chain.logged(0, ALB_EVT_LINK_ERR, 2, t8 + 1));
    check(failures, chain.read(0, ALB_LINK_DROPS) == (3u | (3u << 16)));
    check(failures, !chain.nodes[0].model.link_err_armed(alb::kSideEast));
    // A REQ in its window in the cycle before a restarting sync is judged in the restart cycle and
    // dropped, and the exchange sends nothing
    uint64_t t9 = t8 + 4000, restart = t9 - 55;
    chain.run_to(restart - 1);
    chain.inject[0][alb::kSideWest] = req_bits(1, 700);
    chain.step();
    chain.nodes[0].in.gsync = true;
    bool sent = false;
    while (chain.cycle() < t9 + 10) {
      chain.step();
      sent = sent || chain.out(0, alb::kSideWest).valid;
    }
    check(failures, !sent && chain.read(0, ALB_LINK_DROPS) == (4u | (3u << 16)));
    check(failures, chain.logged(0, ALB_EVT_LINK_ERR, 1, restart + 1));
    check(failures, is_msg(lend_at(restart + 4000, 1, restart + 4000 - 64, alb::kSideWest), true, 1, 700));
    // The west flag is clear before the tick that would re-arm it, so a drop judged in that tick
    // logs nothing and keeps it clear
    uint64_t t10 = restart + 4000;
    unsigned logged_before = chain.count(0, ALB_EVT_LINK_ERR);
    chain.run_to(t10 - 1);
    chain.inject[0][alb::kSideWest] = req_bits(1, 1);
    chain.run_to(t10 + 300);
    chain.inject[0][alb::kSideWest] = req_bits(1, 1);
    chain.run_to(t10 + 310);
    check(failures, chain.count(0, ALB_EVT_LINK_ERR) == logged_before);
    check(failures, chain.read(0, ALB_LINK_DROPS) == (6u | (3u << 16)));
  }

  // Grant windows, borrower alone with hand-made grants on its west side. Exchange k ends at
  // s + 4000(k+1) with tag (k+1) mod 4, from the first one with the borrower capped.
  {
    Chain chain(1);
    chain.run_flat_out(0);
    uint64_t s = chain.start({{{ALB_BORROW_CFG, ALB_BORROW_EN | ALB_BORROW_WEST_EN},
                               {ALB_BORROW_REQ, 2000u | (0xFFFFu << 16)}}},
                             {1000});
    auto grant_at = [&](uint64_t t, unsigned tag, uint64_t port, unsigned amount) {
      chain.run_to(port);
      chain.inject[0][alb::kSideWest] = grant_bits(tag, amount);
      chain.run_to(t + 1);
      return chain.read(0, ALB_LEASE_W);
    };
    uint64_t t1 = s + 8000;
    check(failures, grant_at(t1, 2, t1 - 49, 500) == 0);
    uint64_t t2 = t1 + 4000;
    check(failures, grant_at(t2, 3, t2 - 48, 2500) == 2000);
    check(failures, chain.read(0, ALB_BUDGET_EFF) == 3000);
    uint64_t t3 = t2 + 4000;
    check(failures, grant_at(t3, 0, t3 - 34, 800) == 800);
    uint64_t t4 = t3 + 4000;
    check(failures, grant_at(t4, 1, t4 - 33, 800) == 0);
    check(failures, chain.read(0, ALB_BUDGET_EFF) == 1000);
    check(failures, chain.read(0, ALB_LINK_DROPS) == 2);
    // GRANT on the east side, to which no REQ was sent
    uint64_t t5 = t4 + 4000;
    chain.run_to(t5 - 40);
    chain.inject[0][alb::kSideEast] = grant_bits(2, 800);
    chain.run_to(t5 + 1);
    check(failures, chain.read(0, ALB_LEASE_E) == 0 && chain.read(0, ALB_LINK_DROPS) == (2u | (1u << 16)));

    // Reset clears the lease and the counters, and a message in the first cycle after reset is
    // counted from the third
    uint64_t t6 = t5 + 4000;
    grant_at(t6, 3, t6 - 40, 600);
    check(failures, chain.read(0, ALB_LEASE_W) == 600);
    chain.run_to(t6 + 100);
    chain.nodes[0].in.rst_n = false;
    chain.step();
    chain.nodes[0].in.rst_n = true;
    check(failures, chain.read(0, ALB_LEASE_W) == 0 && chain.read(0, ALB_LINK_DROPS) == 0);
    check(failures, chain.read(0, ALB_BUDGET_EFF) == 0xFFFFF);
    uint64_t first = chain.cycle();
    chain.inject[0][alb::kSideWest] = grant_bits(2, 600);
    chain.step();
    check(failures, chain.read(0, ALB_LINK_DROPS) == 0);
    chain.step();
    check(failures, chain.read(0, ALB_LINK_DROPS) == 1);
    chain.run_to(first + 6);
    check(failures, chain.logged(0, ALB_EVT_LINK_ERR, 1, first + 2));
    check(failures, chain.count(0, ALB_EVT_LEASE) == 0);
  }

  // E clamps at 0 when A falls below G_out inside a lease, and at 0xFFFFF. PERIOD 2 puts a
  // decision boundary inside the lease and keeps the borrower at P2 for windows 0 to 4, so group 0
  // enters and the borrower is capped from the tick at S0+8000.
  {
    Chain chain(2);
    chain.run_flat_out(0);
    uint64_t s = chain.start({with(heaviest_weights(), {{ALB_BORROW_CFG, kBorrowAll}, {ALB_BORROW_REQ, 2000}, {ALB_PERIOD, 2}}),
                              {{ALB_BORROW_CFG, kLendAll}, {ALB_LEND_CFG, 1500u << 16}, {ALB_PERIOD, 2}}},
                             {0xFFFFF - 500, 2000});
    uint64_t t = s + 12000;
    chain.run_to(t - 48);
    check(failures, is_msg(chain.out(1, alb::kSideWest), true, 3, 1500));
    chain.run_to(t + 1);
    check(failures, chain.read(1, ALB_BUDGET_EFF) == 500 && chain.read(0, ALB_BUDGET_EFF) == 0xFFFFF);
    chain.nodes[1].in.budget_valid = true;
    chain.nodes[1].in.budget = 1000;
    chain.run_to(t + 2000);
    check(failures, chain.read(1, ALB_BUDGET_ACT) == 2000 && chain.read(1, ALB_BUDGET_EFF) == 500);
    chain.step();
    check(failures, chain.read(1, ALB_BUDGET_ACT) == 1000 && chain.read(1, ALB_BUDGET_EFF) == 0);
    check(failures, chain.read(1, ALB_LEASE_W) == 1500u << 16);
  }

  // A lender whose mailbox was never written grants 0, and FREE_START alone takes no part
  {
    Chain chain(2);
    chain.run_flat_out(0);
    uint64_t s = chain.start({{{ALB_BORROW_CFG, kBorrowAll}, {ALB_BORROW_REQ, 2000}},
                              {{ALB_BORROW_CFG, kLendAll}, {ALB_LEND_CFG, 1500u << 16}}},
                             {1000, -1});
    chain.run_to(s + 8000 - 48);
    check(failures, is_msg(chain.out(1, alb::kSideWest), true, 2, 0));
    chain.run_to(s + 8001);
    check(failures, chain.read(1, ALB_LEASE_W) == 0 && chain.read(0, ALB_BUDGET_EFF) == 1000);
    check(failures, chain.count(1, ALB_EVT_LEASE) == 0);
  }
  // A lender whose command's reason is CAP has no surplus. It is capped from the tick at S0+8000,
  // the first with group 0 in the table, and its own power stays at or below 18153 mW, so without
  // the reason term it would lend min(20000 - 18153, 1500).
  {
    Chain chain(1);
    chain.run_flat_out(0);
    uint64_t s = chain.start({{{ALB_BORROW_CFG, kLendAll}, {ALB_LEND_CFG, 1500u << 16}}}, {20000});
    chain.run_to(s + 8000 - 64);
    check(failures, ((chain.read(0, ALB_LIVE) >> ALB_LIVE_REASON_SHIFT) & 15) != ALB_RSN_CAP);
    chain.run_to(s + 12000 - 64);
    check(failures, ((chain.read(0, ALB_LIVE) >> ALB_LIVE_REASON_SHIFT) & 15) == ALB_RSN_CAP);
    check(failures, std::max(chain.read(0, ALB_POWER_10US), chain.read(0, ALB_POWER_100US)) <= 18153);
    chain.inject[0][alb::kSideEast] = req_bits(3, 900);
    chain.run_to(s + 12000 - 48);
    check(failures, is_msg(chain.out(0, alb::kSideEast), true, 3, 0));
  }
  {
    Chain chain(1);
    chain.nodes[0].in.rst_n = false;
    chain.step();
    chain.nodes[0].in.rst_n = true;
    chain.step();
    chain.write(0, ALB_BORROW_CFG, kBorrowAll);
    chain.step();
    chain.write(0, ALB_CTRL, ALB_CTRL_COMMIT_REQ | ALB_CTRL_FREE_START);
    chain.step();
    uint64_t s = chain.cycle();
    bool sent = false;
    while (chain.cycle() < s + 12000) {
      sent = sent || chain.out(0, alb::kSideWest).valid || chain.out(0, alb::kSideEast).valid;
      chain.step();
    }
    check(failures, chain.nodes[0].model.aligned() && !sent && !chain.nodes[0].model.borrow_taking_part());
  }
  return failures;
}

// ISSUE HINT SELF-TEST
// One instance with the clock running at settled P8, hints configured and committed by the sync at
// cycle 40. Each case is worked by hand from the window, allowance and counter rules.
struct HintBench {
  alb::Model model;
  alb::Inputs in;

  uint64_t start(uint32_t cfg, uint32_t duty) {
    in = alb::Inputs();
    in.clk_gate = false;
    in.settled_pstate = 8;
    in.rst_n = false;
    step();
    step();
    in.rst_n = true;
    write(ALB_HINT_CFG, cfg);
    step();
    write(ALB_HINT_DUTY, duty);
    step();
    write(ALB_CTRL, ALB_CTRL_COMMIT_REQ);
    step();
    while (model.cycle() < 40) step();
    in.gsync = true;
    step();
    return 40;
  }
  void step() {
    in.gtime = model.cycle();
    model.step(in);
    in.apb_access = in.apb_write = false;
    in.gsync = false;
  }
  void run_to(uint64_t cycle) {
    while (model.cycle() < cycle) step();
  }
  void write(unsigned addr, uint32_t data) {
    in.apb_access = in.apb_write = true;
    in.apb_addr = addr;
    in.apb_wdata = data;
    in.apb_strb = 0xF;
  }
  uint32_t read(unsigned addr) const { return model.apb_peek(addr, false, 0, 0).data; }
  void hint(bool valid, unsigned lead, unsigned size) {
    in.issue_hint = (valid ? ALB_HINT_VALID : 0u) | ((lead & 31) << ALB_HINT_LEAD_SHIFT) | (size & 15);
  }
  // o_pre_stretch over cycles [from, to), as a list of the high ones
  std::vector<uint64_t> stretch(uint64_t from, uint64_t to) {
    std::vector<uint64_t> high;
    run_to(from);
    while (model.cycle() < to) {
      if (model.outputs().pre_stretch) high.push_back(model.cycle());
      step();
    }
    return high;
  }
  static std::vector<uint64_t> span(uint64_t first, uint64_t last) {
    std::vector<uint64_t> cycles;
    for (uint64_t c = first; c <= last; c++) cycles.push_back(c);
    return cycles;
  }
  unsigned count(unsigned counter) const { return read(ALB_HINT_CNT_LO(counter)); }
};

constexpr uint32_t hint_cfg(unsigned step_min, unsigned pstate_min, unsigned pre, unsigned hold) {
  return ALB_HINT_EN | (step_min << ALB_HINT_STEP_MIN_SHIFT) | (pstate_min << ALB_HINT_PSTATE_MIN_SHIFT) |
         (pre << ALB_HINT_PRE_SHIFT) | ((hold - 1) << ALB_HINT_HOLD_SHIFT);
}

int hint_selftest() {
  int failures = 0;

  // Lone hint at h = 100, lead 20, PRE 8, HOLD 8: issue at 120, window 112 to 127, 16 cycles
  {
    HintBench bench;
    bench.start(hint_cfg(8, 8, 8, 8), 80);
    check(failures, bench.read(ALB_HINT_STATUS) == (80u | (80u << 16)));
    bench.run_to(100);
    bench.hint(true, 20, 15);
    bench.step();
    bench.hint(false, 0, 0);
    bench.run_to(102);
    check(failures, bench.count(ALB_HCNT_VALID) == 0 && bench.read(ALB_HINT_STATUS) == (80u | (80u << 16)));
    bench.step();
    check(failures, bench.count(ALB_HCNT_VALID) == 1 && bench.count(ALB_HCNT_TAKEN) == 1);
    check(failures, bench.read(ALB_HINT_STATUS) == (64u | (80u << 16)));
    check(failures, bench.stretch(103, 200) == HintBench::span(112, 127));
    check(failures, bench.count(ALB_HCNT_PRE_CYCLES) == 16);
    // Reset ends at cycle 2, so allowance windows start at 2 + 400k
    check(failures, bench.model.hint().window_phase() == 198);
  }

  // Lead 1 with HOLD 2 is late. Lead 0 with HOLD 4 keeps h+3 alone. Lead 5 below PRE 8 + 3 starts
  // at h+3 and ends at h+5+HOLD-1.
  {
    HintBench bench;
    bench.start(hint_cfg(0, 0, 8, 2), 80);
    bench.run_to(100);
    bench.hint(true, 1, 15);
    bench.step();
    bench.hint(false, 0, 0);
    check(failures, bench.stretch(101, 140).empty());
    check(failures, bench.count(ALB_HCNT_LATE) == 1 && bench.count(ALB_HCNT_TAKEN) == 0);
    HintBench other;
    other.start(hint_cfg(0, 0, 8, 4), 80);
    other.run_to(100);
    other.hint(true, 0, 15);
    other.step();
    other.hint(false, 0, 0);
    check(failures, other.stretch(101, 200) == std::vector<uint64_t>({103}));
    other.hint(true, 5, 15);
    other.step();
    other.hint(false, 0, 0);
    check(failures, other.stretch(201, 300) == HintBench::span(203, 208));
  }

  // Level hint counting down from lead 20 to 0: taken once, absorbed 20 times
  {
    HintBench bench;
    bench.start(hint_cfg(8, 8, 8, 8), 80);
    bench.run_to(100);
    for (unsigned lead = 20;; lead--) {
      bench.hint(true, lead, 15);
      bench.step();
      if (lead == 0) break;
    }
    bench.hint(false, 0, 0);
    check(failures, bench.stretch(121, 200) == HintBench::span(121, 127));
    check(failures, bench.count(ALB_HCNT_TAKEN) == 1 && bench.count(ALB_HCNT_ABSORBED) == 20);
    check(failures, bench.read(ALB_HINT_STATUS) == (64u | (80u << 16)));
  }

  // Refusals: gated, P-state (settled P3 and command P2 below PSTATE_MIN 8), step below STEP_MIN
  {
    HintBench bench;
    bench.start(hint_cfg(8, 8, 8, 8), 80);
    bench.run_to(100);
    check(failures, bench.model.outputs().cmd_pstate < 8);
    bench.hint(true, 20, 15);
    bench.step();
    bench.in.clk_gate = true;
    bench.step();
    bench.in.clk_gate = false;
    bench.in.settled_pstate = 3;
    bench.hint(true, 20, 7);
    bench.step();
    bench.in.settled_pstate = 8;
    bench.hint(false, 0, 0);
    bench.run_to(110);
    check(failures, bench.count(ALB_HCNT_VALID) == 3 && bench.count(ALB_HCNT_GATED) == 1);
    check(failures, bench.count(ALB_HCNT_PSTATE) == 1 && bench.count(ALB_HCNT_STEP) == 1);
    check(failures, bench.count(ALB_HCNT_TAKEN) == 0 && bench.stretch(110, 160).empty());
  }

  // Allowance: DUTY_MAX 20. A 16-cycle window is taken (AL 4), the next hint with 11 new cycles is
  // clipped and a third with exactly 4 new cycles is taken. The DUTY_MAX committed at 40 is taken at
  // 402, the start of allowance window 1. HINT_CLIP with data 1 is stamped at 802, the start of
  // window 2, which restores AL to 20.
  {
    HintBench bench;
    bench.start(hint_cfg(8, 8, 8, 8), 20);
    check(failures, bench.read(ALB_HINT_STATUS) == (80u | (80u << 16)));
    bench.run_to(402);
    check(failures, bench.read(ALB_HINT_STATUS) == (20u | (20u << 16)));
    bench.run_to(500);
    bench.hint(true, 20, 15);
    bench.step();
    bench.hint(true, 30, 15);
    bench.step();
    bench.hint(true, 22, 15);
    bench.step();
    bench.hint(false, 0, 0);
    bench.run_to(506);
    check(failures, bench.count(ALB_HCNT_TAKEN) == 2 && bench.count(ALB_HCNT_CLIPPED) == 1);
    check(failures, bench.read(ALB_HINT_STATUS) == (0u | (20u << 16)));
    check(failures, bench.stretch(506, 600) == HintBench::span(512, 531));
    bench.run_to(801);
    check(failures, bench.read(ALB_HINT_STATUS) == (0u | (20u << 16)));
    bench.step();
    check(failures, bench.read(ALB_HINT_STATUS) == (20u | (20u << 16)));
    check(failures, (bench.read(ALB_STATUS) & ALB_ST_HINT_CLIP) == 0);
    bench.step();
    check(failures, (bench.read(ALB_STATUS) & ALB_ST_HINT_CLIP) != 0);
    bench.run_to(810);
    unsigned logged = 0;
    for (const auto &e : bench.model.expected_events)
      logged += e.code == ALB_EVT_HINT_CLIP && e.data == 1 && e.ts == 802;
    check(failures, logged == 1);
  }

  // HINT_CLEAR meeting an increment, and HINT_FREEZE
  {
    HintBench bench;
    bench.start(hint_cfg(8, 8, 8, 8), 80);
    bench.run_to(100);
    bench.hint(true, 20, 15);
    bench.step();
    bench.hint(false, 0, 0);
    bench.step();
    bench.write(ALB_CTRL, ALB_CTRL_HINT_CLEAR);
    bench.step();
    check(failures, bench.count(ALB_HCNT_VALID) == 0 && bench.count(ALB_HCNT_TAKEN) == 0);
    bench.write(ALB_CTRL, ALB_CTRL_HINT_FREEZE);
    bench.step();
    bench.run_to(140);
    check(failures, bench.count(ALB_HCNT_PRE_CYCLES) == 0 && bench.read(ALB_CTRL) == ALB_CTRL_HINT_FREEZE);
    bench.write(ALB_CTRL, 0);
    bench.step();
    bench.run_to(150);
    check(failures, bench.count(ALB_HCNT_PRE_CYCLES) == 0);
  }
  return failures;
}


// TRIM SELF-TEST BENCH
// The trim unit alone, aligned from cycle 0 and idle at P4, with a sequencer that puts every trim
// in force at once and a cap tick every 4,000 cycles.
struct TrimBench {
  alb::TrimModel unit;
  alb::TrimCycle in;
  uint64_t cycle = 0;
  alb::TrimResult last;
  unsigned events = 0;

  TrimBench(uint32_t cfg, uint32_t cfg2) {
    in.cfg = cfg;
    in.cfg2 = cfg2;
    in.aligned = true;
    in.settled = in.target_pstate = 4;
    in.command = 3;  // every cap tick leaves P4 unless a check holds it there
    in.clk_gate = false;
    in.temp = 800;
    const unsigned vids[16] = {80, 100, 110, 115, 120, 125, 130, 135, 140, 145, 150, 155, 160, 165, 170, 180};
    for (unsigned p = 0; p < 16; p++) in.vid[p] = vids[p];
    margin(32);
  }
  void margin(unsigned ones) {
    for (auto &code : in.code) code = ones >= 32 ? 0xFFFFFFFFu : (1u << ones) - 1;
  }
  void step() {
    in.window_pos = cycle % 400;
    in.rise_slot = cycle % 4000 == 16;
    last = unit.step(in);
    events += last.backoff_event;
    in.level_prev = in.level;
    in.force = unit.req_all();
    cycle++;
  }
  void run_to(uint64_t target) {
    while (cycle < target) step();
  }
};

int trim_selftest() {
  int failures = 0;

  // Factors of P4 (VID 120) and P2 against hand-computed values and the real-valued forms
  alb::TrimFactors p4 = alb::trim_correct(120, 15, 14564, 9709, 298262, 31931);
  check(failures, p4.v2 == 11151 && p4.vleak == 6586);
  check(failures, std::abs(p4.v2 - alb::trim_v2_double(120, 15, 14564)) < 2.0);
  check(failures, std::abs(p4.vleak - alb::trim_vleak_double(15, 9709, 31931)) < 2.0);
  alb::TrimFactors one = alb::trim_correct(120, 1, 14564, 9709, 298262, 31931);
  check(failures, one.v2 == 14322 && one.vleak == 9461);
  alb::TrimFactors p2 = alb::trim_correct(110, 10, 12237, 7478, 354956, 31853);
  check(failures, p2.v2 == 10113 && p2.vleak == 5634);
  alb::TrimFactors none = alb::trim_correct(120, 0, 14564, 9709, 298262, 31931);
  check(failures, none.v2 == 14564 && none.vleak == 9709);

  // TRIM_EN, CLEAN 3, BLANK 0: n_4 steps at E_w+2, the rise at the cap tick's B+16 = 4016
  const uint32_t cfg = ALB_TRIM_EN | 0xF0u | (15u << ALB_TRIM_MAX_SHIFT) | (2u << ALB_TRIM_BACKOFF_SHIFT) |
                       (100u << ALB_TRIM_VID_MIN_SHIFT) | (3u << ALB_TRIM_CLEAN_SHIFT);
  const uint32_t cfg2 = (2u << ALB_TRIM_UP_HYST_SHIFT) | (160u << ALB_TRIM_TEMP_BAND_SHIFT) |
                        (4u << ALB_TRIM_HOLDOFF_SHIFT);
  {
    TrimBench bench(cfg, cfg2);
    bench.run_to(401);
    check(failures, bench.unit.clean_count(4) == 0);
    bench.step();
    check(failures, bench.unit.clean_count(4) == 1);
    bench.run_to(1203);
    check(failures, bench.unit.clean_count(4) == 3);
    bench.run_to(4016);
    check(failures, bench.unit.req(4) == 0);
    bench.step();
    check(failures, bench.unit.req(4) == 1 && bench.unit.clean_count(4) == 0 && bench.unit.trim_temp(4) == 800);
    check(failures, bench.unit.count(ALB_TCNT_RISES) == 1);
    bench.run_to(8018);
    check(failures, bench.unit.req(4) == 2);

    // Level 1 in cycle 8500: backoff by 2 from 8501, one record with data 4 x 16 + 1, hold-off 4
    bench.run_to(8500);
    bench.in.level = 1;
    bench.step();
    check(failures, bench.last.backoff_event && bench.last.backoff_data == 0x41);
    check(failures, bench.unit.req(4) == 0 && bench.unit.holdoff() == 4);
    bench.in.level = 2;
    bench.step();
    check(failures, !bench.last.backoff_event && bench.unit.count(ALB_TCNT_BACKOFFS) == 2);
    bench.in.level = 0;
    bench.run_to(8801);
    check(failures, bench.unit.holdoff() == 3);

    // The hold-off runs out at 10001, the next rise is at 12016, and a window at 20 ones
    // (headroom -6) from there is a fall
    bench.run_to(12017);
    check(failures, bench.unit.req(4) == 1 && bench.unit.holdoff() == 0);
    bench.margin(20);
    bench.run_to(12400);
    bench.margin(32);
    bench.run_to(12401);
    check(failures, bench.unit.req(4) == 1);
    bench.step();
    check(failures, bench.unit.req(4) == 0 && bench.unit.count(ALB_TCNT_FALLS) == 1);
    check(failures, bench.unit.last_headroom() == -6 && bench.unit.last_window_state() == 4);

    // A temperature past the band clears, TRIM_EN clear clears and zeroes the hold-off
    bench.run_to(16018);
    check(failures, bench.unit.req(4) == 1);
    bench.in.temp = 961;
    bench.step();
    check(failures, bench.unit.req(4) == 0 && bench.unit.count(ALB_TCNT_CLEARS) == 1);
    bench.in.temp = 800;
    bench.in.level = 1;
    bench.step();
    bench.in.level = 0;
    bench.in.cfg = cfg & ~ALB_TRIM_EN;
    bench.step();
    check(failures, bench.unit.holdoff() == 0 && bench.events == 2);
  }

  // Held at P4 by the policy: the stay count reaches 10 at the tenth rise slot (36016), and with
  // the reason not CAP the trim passes t_5 = 0
  {
    TrimBench bench(cfg, cfg2);
    bench.in.command = 4;
    bench.run_to(16);
    check(failures, bench.unit.stay() == 0);
    bench.step();
    check(failures, bench.unit.stay() == 1);
    bench.run_to(32017);
    check(failures, bench.unit.stay() == 9 && bench.unit.req(4) == 0);
    bench.run_to(36017);
    check(failures, bench.unit.req(4) == 1 && bench.unit.stay() == 0);
    bench.run_to(40017);
    check(failures, bench.unit.stay() == 1);
    bench.run_to(76016);
    check(failures, bench.unit.req(4) == 1 && bench.unit.stay() == 9);
    bench.step();
    check(failures, bench.unit.req(4) == 2);
    bench.run_to(116017);
    check(failures, bench.unit.req(4) == 3 && bench.unit.count(ALB_TCNT_RISES) == 3);

    // Under CAP the adjacency bound holds t_4 = 3 against t_5 = 0, and the count stays at 10
    bench.in.cap = true;
    bench.run_to(156017);
    check(failures, bench.unit.req(4) == 3 && bench.unit.stay() == 10);
    bench.run_to(160017);
    check(failures, bench.unit.req(4) == 3 && bench.unit.stay() == 10);

    // A rise slot at another settled state restarts the count at 1
    bench.in.settled = bench.in.target_pstate = 5;
    bench.in.command = 5;
    bench.run_to(164017);
    check(failures, bench.unit.stay() == 1 && bench.unit.req(5) == 0);
  }

  // The cap leaves P4 for P5: the first leaving tick rises (t_4 = t_5 = 0), the next one under CAP
  // does not, and one with the reason not CAP does
  {
    TrimBench bench(cfg, cfg2);
    bench.in.cap = true;
    bench.in.command = 5;
    bench.run_to(4017);
    check(failures, bench.unit.req(4) == 1 && bench.unit.stay() == 0);
    bench.run_to(8017);
    check(failures, bench.unit.req(4) == 1 && bench.unit.stay() == 1);
    bench.in.cap = false;
    bench.run_to(12017);
    check(failures, bench.unit.req(4) == 2 && bench.unit.stay() == 0);
  }

  // The released rule rises at every tick held at P4
  {
    alb::trim_law.released = true;
    TrimBench bench(cfg, cfg2);
    bench.in.command = 4;
    bench.in.cap = true;
    bench.run_to(8017);
    check(failures, bench.unit.req(4) == 2);
    alb::trim_law.released = false;
  }
  return failures;
}

// AUTHENTICATION SELF-TEST BENCH
// One instance started by a sync, strap high and a valid key, with a table of random bytes
// loaded into bank 0. Periods are 4,000 cycles unless given.
struct AuthBench {
  alb::Model model;
  alb::Inputs in;
  std::array<uint8_t, alb::kAuthTableBytes> table{};
  uint32_t crc = 0;
  unsigned period = 4000;

  explicit AuthBench(unsigned steps = 4) : period(1000 * steps) {
    in.margin_code.fill(0xFFFFFFFFu);
    in.auth_required = true;
    in.auth_key_valid = true;
    for (unsigned i = 0; i < alb::kAuthKeyBytes; i++) in.auth_key[i] = static_cast<uint8_t>(0xA5 ^ (7 * i));
    step();
    in.rst_n = true;
    step();
    write(ALB_PERIOD, steps);
    step();
    in.gsync = true;
    step();
    uint32_t draw = 12345;
    for (auto &entry : table) {
      draw = draw * 1103515245u + 12345u;
      entry = static_cast<uint8_t>(draw >> 16);
    }
    load(0);
  }
  void step() {
    in.gtime = model.cycle();
    model.step(in);
    in.apb_access = in.apb_write = false;
    in.apb_prot = 0;
    in.gsync = false;
  }
  void run_to(uint64_t cycle) {
    while (model.cycle() < cycle) step();
  }
  void write(unsigned addr, uint32_t data, unsigned prot = 0) {
    in.apb_access = in.apb_write = true;
    in.apb_addr = addr;
    in.apb_wdata = data;
    in.apb_strb = 0xF;
    in.apb_prot = prot;
  }
  void write_at(uint64_t cycle, unsigned addr, uint32_t data) {
    run_to(cycle);
    write(addr, data);
    step();
  }
  // Loads the table turned by the given number of entries into the inactive bank
  void load(unsigned turn) {
    std::rotate(table.begin(), table.begin() + turn % alb::kAuthTableBytes, table.end());
    crc = alb::crc32(table.data(), table.size());
    write(ALB_PATCH_ADDR, 0);
    step();
    for (unsigned word = 0; word < 1024; word++) {
      uint32_t value = 0;
      for (unsigned b = 0; b < 4; b++) value |= static_cast<uint32_t>(table[4 * word + b]) << (8 * b);
      write(ALB_PATCH_DATA, value);
      step();
    }
  }
  // Header and tag registers for the table, then ARM, with the strap changed in the ARM's cycle if
  // given; returns the ARM cycle
  uint64_t arm(uint32_t version, unsigned bad_word = 8, int strap = -1) {
    alb::Digest tag = alb::auth_tag(in.auth_key, version, crc, table.data());
    write(ALB_PATCH_CRC, crc);
    step();
    write(alb::kPatchVersionAddr, version);
    step();
    for (unsigned k = 0; k < 8; k++) {
      write(alb::kPatchTagAddr + 4 * k, alb::digest_word(tag, k) ^ (k == bad_word ? 0x100u : 0u));
      step();
    }
    uint64_t at = model.cycle();
    if (strap >= 0) in.auth_required = strap != 0;
    write(ALB_PATCH_CTRL, ALB_PATCH_ARM);
    step();
    return at;
  }
  uint32_t read(unsigned addr) const { return model.apb_peek(addr, false, 0, 0).data; }
  bool refused(unsigned addr, uint32_t data, unsigned prot) const {
    return model.apb_peek(addr, true, data, 0xF, prot).slverr;
  }
  unsigned state() const { return read(ALB_PATCH_STATUS) & 3; }
  unsigned result() const { return (read(alb::kAuthStatusAddr) >> 5) & 3; }
  unsigned reason() const { return (read(alb::kAuthStatusAddr) >> 8) & 3; }
  unsigned fails() const { return (read(alb::kAuthStatusAddr) >> 16) & 0xFF; }
  uint64_t next_period(uint64_t from) const {
    uint64_t start = model.s0();
    return start + (from > start ? (from - start + period - 1) / period * period : 0);
  }
  bool logged(unsigned code, uint64_t at, unsigned data) const {
    for (const auto &record : model.expected_events)
      if (record.code == code && record.ts == at && record.data == data) return true;
    return false;
  }
};

int auth_selftest() {
  int failures = 0;

  // Tag of an all-zero table, version 1, key bytes equal to their index
  {
    alb::AuthKey key;
    for (unsigned i = 0; i < alb::kAuthKeyBytes; i++) key[i] = static_cast<uint8_t>(i);
    const std::array<uint8_t, alb::kAuthTableBytes> zero{};
    const uint32_t words[8] = {0xB2014E79, 0x4C686BCD, 0x5571DD28, 0x6D3751B3,
                               0xD08110B1, 0xDD4110E7, 0x1D0B2286, 0xA0A2DAC6};
    check(failures, alb::crc32(zero.data(), zero.size()) == 0xC71C0011u);
    const alb::Digest tag = alb::auth_tag(key, 1, 0xC71C0011u, zero.data());
    for (unsigned k = 0; k < 8; k++) check(failures, alb::digest_word(tag, k) == words[k]);
  }

  // Pass and switch
  {
    AuthBench bench;
    uint64_t a = bench.arm(5);
    bench.run_to(a + 264);
    check(failures, bench.state() == 1 && (bench.read(ALB_PATCH_STATUS) & 0x60) == 0);
    check(failures, bench.read(ALB_PATCH_CRC_CALC) == bench.crc);
    check(failures, bench.refused(ALB_PATCH_CRC, 0, 0) && bench.refused(alb::kPatchVersionAddr, 0, 0));
    check(failures, bench.refused(alb::kPatchTagAddr + 28, 0, 0));
    bench.run_to(a + 265);
    check(failures, !bench.model.tag_running());
    bench.step();
    check(failures, bench.model.tag_running() && (bench.read(alb::kAuthStatusAddr) & 8));
    bench.run_to(a + 4959);
    check(failures, bench.state() == 1 && bench.result() == alb::kAuthResultNone);
    bench.step();
    check(failures, bench.state() == 2 && (bench.read(ALB_PATCH_STATUS) & 0x20));
    check(failures, bench.result() == alb::kAuthResultPass && !bench.model.tag_running());
    uint64_t boundary = bench.next_period(a + 4961);
    bench.run_to(boundary);
    check(failures, bench.state() == 2 && !bench.model.auth_flag());
    bench.step();
    check(failures, bench.state() == 0 && (bench.read(ALB_PATCH_STATUS) & 0xC) == 0x4);
    check(failures, bench.model.auth_flag() && bench.read(alb::kAuthFloorAddr) == 5);
    bench.run_to(boundary + 10);
    check(failures, bench.logged(ALB_EVT_PATCH_SWITCH, boundary + 1, 0));
    check(failures, bench.refused(alb::kAuthFloorAddr, 4, 0) && !bench.refused(alb::kAuthFloorAddr, 6, 0));
    check(failures, bench.refused(alb::kAuthFloorAddr, 6, 2) && bench.refused(alb::kAuthCtrlAddr, 1, 2));
  }

  // A flipped tag bit, a key not valid in the start cycle, a version below the fuse floor
  for (unsigned reason : {alb::kAuthReasonTag, alb::kAuthReasonKey, alb::kAuthReasonVersion}) {
    AuthBench bench;
    if (reason == alb::kAuthReasonVersion) bench.in.auth_floor = 9;
    uint64_t a = bench.arm(5, reason == alb::kAuthReasonTag ? 3 : 8);
    if (reason == alb::kAuthReasonKey) {
      bench.run_to(a + 265);
      bench.in.auth_key_valid = false;
      bench.step();
      bench.in.auth_key_valid = true;
    }
    bench.run_to(a + 4960);
    check(failures, bench.state() == 0 && (bench.read(ALB_PATCH_STATUS) & 0x70) == 0x40);
    check(failures, bench.result() == alb::kAuthResultFail && bench.reason() == reason && bench.fails() == 1);
    check(failures, (bench.model.status() & alb::kStAuthFail) == 0);
    bench.step();
    check(failures, (bench.model.status() & alb::kStAuthFail) != 0);
    bench.step();
    check(failures, bench.logged(alb::kEvtAuthFail, a + 4960, (reason << 12) | 5));
  }

  // KEY wins over TAG, TAG over VERSION
  {
    AuthBench bench;
    bench.in.auth_key_valid = false;
    bench.in.auth_floor = 9;
    uint64_t a = bench.arm(5, 0);
    bench.run_to(a + 4960);
    check(failures, bench.reason() == alb::kAuthReasonKey);
    bench.in.auth_key_valid = true;
    a = bench.arm(5, 0);
    bench.run_to(a + 4960);
    check(failures, bench.reason() == alb::kAuthReasonTag && bench.fails() == 2);
  }

  // CANCEL in A+4958 hides the result, in A+4959 it comes too late and drops the pending switch
  for (unsigned late : {0u, 1u}) {
    AuthBench bench;
    uint64_t a = bench.arm(5);
    bench.write_at(a + 4958 + late, ALB_PATCH_CTRL, ALB_PATCH_CANCEL);
    bench.run_to(a + 4960);
    check(failures, bench.state() == 0 && bench.result() == (late ? alb::kAuthResultPass : alb::kAuthResultNone));
    bench.run_to(bench.next_period(a + 4961) + 1);
    check(failures, (bench.read(ALB_PATCH_STATUS) & 4) == 0);
  }

  // CANCEL in A+263 still shows the CRC result, then drops the tag check
  {
    AuthBench bench;
    uint64_t a = bench.arm(5);
    bench.write_at(a + 263, ALB_PATCH_CTRL, ALB_PATCH_CANCEL);
    check(failures, bench.read(ALB_PATCH_CRC_CALC) == bench.crc && bench.state() == 0);
    bench.run_to(a + 4961);
    check(failures, bench.result() == alb::kAuthResultNone && bench.fails() == 0);
  }

  // The same in a CRC-only check, by CANCEL and by LOCK: the pass shows and the pending switch is dropped
  for (unsigned addr : {ALB_PATCH_CTRL, alb::kAuthCtrlAddr}) {
    AuthBench bench;
    bench.in.auth_required = false;
    bench.step();
    uint64_t a = bench.arm(5);
    bench.write_at(a + 263, addr, addr == ALB_PATCH_CTRL ? ALB_PATCH_CANCEL : alb::kAuthLock);
    check(failures, (bench.read(ALB_PATCH_STATUS) & 0x63) == 0x20);
  }

  // A floor raise between the pass and the switch refuses the switch
  {
    AuthBench bench;
    uint64_t a = bench.arm(5);
    bench.run_to(a + 4960);
    check(failures, bench.state() == 2);
    bench.write_at(a + 4961, alb::kAuthFloorAddr, 6);
    uint64_t boundary = bench.next_period(a + 4961);
    bench.run_to(boundary + 10);
    check(failures, bench.state() == 0 && (bench.read(ALB_PATCH_STATUS) & 4) == 0);
    check(failures, bench.reason() == alb::kAuthReasonVersion && bench.fails() == 1);
    check(failures, bench.logged(alb::kEvtAuthFail, boundary + 1, (alb::kAuthReasonVersion << 12) | 5));
  }

  // Strap low: a table switched in by CRC only, then LOCK moves the lookup to the ROM
  {
    AuthBench bench;
    bench.in.auth_required = false;
    bench.step();
    uint64_t a = bench.arm(5);
    bench.write_at(a + 10, ALB_PATCH_CRC, bench.crc);
    bench.run_to(a + 264);
    check(failures, bench.state() == 2);
    uint64_t boundary = bench.next_period(a + 265);
    bench.run_to(boundary + 1);
    check(failures, (bench.read(ALB_PATCH_STATUS) & 4) && !bench.model.auth_flag());
    check(failures, bench.read(alb::kAuthFloorAddr) == 0);
    bench.write_at(boundary + 100, alb::kAuthCtrlAddr, alb::kAuthLock);
    check(failures, bench.read(alb::kAuthCtrlAddr) == 1 && (bench.read(alb::kAuthStatusAddr) & 3) == 3);
    bench.write_at(boundary + 200, ALB_PATCH_CTRL, ALB_PATCH_CANCEL);
    bench.run_to(boundary + 4000);
    check(failures, (bench.read(ALB_PATCH_STATUS) & 4) != 0);
    bench.step();
    check(failures, (bench.read(ALB_PATCH_STATUS) & 4) == 0);
    bench.run_to(boundary + 8002);
    unsigned reverts = 0;
    for (const auto &record : bench.model.expected_events) reverts += record.code == ALB_EVT_PATCH_REVERT;
    check(failures, reverts == 1 && bench.logged(ALB_EVT_PATCH_REVERT, boundary + 4001, 0));
  }

  // A refusal and the authenticated-flag revert at one boundary: PATCH_REVERT first, AUTH_FAIL next
  {
    AuthBench bench(16);
    bench.in.auth_required = false;
    bench.step();
    uint64_t a = bench.arm(5);
    uint64_t boundary = bench.next_period(a + 265);
    bench.run_to(boundary + 1);
    check(failures, (bench.read(ALB_PATCH_STATUS) & 0xC) == 0x4);
    bench.write_at(boundary + 10, alb::kAuthCtrlAddr, alb::kAuthLock);
    bench.load(1);
    a = bench.arm(7);
    bench.run_to(a + 4960);
    check(failures, bench.state() == 2 && a + 4961 < boundary + bench.period);
    bench.write_at(a + 5000, alb::kAuthFloorAddr, 8);
    check(failures, bench.read(alb::kAuthFloorAddr) == 8);
    boundary += bench.period;
    bench.run_to(boundary + 20);
    check(failures, (bench.read(ALB_PATCH_STATUS) & 0x7F) == 0x40 && bench.reason() == alb::kAuthReasonVersion);
    check(failures, bench.logged(ALB_EVT_PATCH_REVERT, boundary + 1, 0));
    check(failures, bench.logged(alb::kEvtAuthFail, boundary + 2, (alb::kAuthReasonVersion << 12) | 7));
  }

  // LOCK drops a CRC-only check
  {
    AuthBench bench;
    bench.in.auth_required = false;
    bench.step();
    uint64_t a = bench.arm(5);
    bench.write_at(a + 100, alb::kAuthCtrlAddr, alb::kAuthLock);
    check(failures, bench.state() == 0);
    bench.run_to(a + 265);
    check(failures, (bench.read(ALB_PATCH_STATUS) & 0x60) == 0);
  }

  // The strap acts one cycle late: risen in A it makes a tag check, risen in A+1 it drops the
  // CRC-only check as LOCK would, and fallen in A or A+1 the check keeps its kind
  for (unsigned rise : {0u, 1u}) {
    AuthBench bench;
    bench.in.auth_required = false;
    bench.step();
    uint64_t a = bench.arm(5, 8, rise == 0 ? 1 : 0);
    bench.in.auth_required = true;
    bench.run_to(a + 3);
    check(failures, bench.state() == (rise == 0 ? 1u : 0u) && (bench.read(alb::kAuthStatusAddr) & 1));
    bench.run_to(a + 300);
    check(failures, bench.model.tag_running() == (rise == 0));
  }
  for (unsigned fall : {0u, 1u}) {
    AuthBench bench;
    uint64_t a = bench.arm(5, 8, fall == 0 ? 0 : 1);
    bench.in.auth_required = false;
    bench.run_to(a + 300);
    check(failures, bench.model.tag_running() == (fall == 1) && bench.state() == (fall == 1 ? 1u : 2u));
  }

  // A fuse floor first presented in A+4958 refuses at the result, in A+4959 at the switch boundary
  for (unsigned late : {0u, 1u}) {
    AuthBench bench;
    uint64_t a = bench.arm(5);
    bench.run_to(a + 4958 + late);
    bench.in.auth_floor = 6;
    bench.run_to(a + 4960);
    check(failures, bench.result() == (late ? alb::kAuthResultPass : alb::kAuthResultFail));
    const uint64_t boundary = bench.next_period(a + 4961);
    bench.run_to(boundary + 10);
    check(failures, bench.reason() == alb::kAuthReasonVersion && (bench.read(ALB_PATCH_STATUS) & 4) == 0);
    check(failures, bench.logged(alb::kEvtAuthFail, late ? boundary + 1 : a + 4960, (alb::kAuthReasonVersion << 12) | 5));
  }
  return failures;
}


// BOOT SELF-TEST BENCH
// One model out of reset, no sync, with the sequencer ports fed back from its own prediction and
// FLL locks placed by the test. Ports are those of the cycle about to be stepped.
struct BootBench {
  std::unique_ptr<alb::Model> model = std::make_unique<alb::Model>();
  alb::Inputs in;
  uint64_t cycle = 0;  // cycles after reset

  BootBench() {
    model->set_sequencer_prediction(true);
    in.margin_code.fill(0xFFFFFFFFu);
    in.rst_n = false;
    model->step(in);
    model->step(in);
    in.rst_n = true;
  }
  alb::Model::SeqPorts ports() const { return model->predicted_ports(); }
  void step(bool lock = false, unsigned tag = 0) {
    const alb::Model::SeqPorts now = ports();
    in.settled_pstate = now.settled;
    in.fll_req = now.fll_req;
    in.fll_tag = now.fll_tag;
    in.fll_ratio = now.fll_ratio;
    in.reg_req = now.reg_req;
    in.reg_vid = now.reg_vid;
    in.reg_tag = now.reg_tag;
    in.clk_gate = now.clk_gate;
    in.retain = now.retain;
    in.fll_lock = lock;
    in.fll_lock_tag = tag;
    model->step(in);
    model->seq_mismatches.clear();
    cycle++;
  }
  // Steps to the given cycle and returns the first cycle with a VID request, or 0
  uint64_t run_to(uint64_t target) {
    uint64_t vid_request = 0;
    while (cycle < target) {
      if (ports().reg_req && vid_request == 0) vid_request = cycle;
      step();
    }
    return vid_request;
  }
};

int boot_selftest() {
  int failures = 0;

  // A lock with tag 1 in cycle 1, from a request made before the reset, ends the first wait only
  {
    BootBench bench;
    check(failures, !bench.ports().fll_req && bench.ports().fll_ratio == 50);
    bench.step();
    check(failures, bench.ports().fll_req && bench.ports().fll_tag == 1 && bench.ports().fll_ratio == 50);
    bench.step(true, 1);
    bench.step();
    check(failures, bench.ports().fll_req && bench.ports().fll_tag == 2 && bench.ports().fll_ratio == 50);
    check(failures, bench.run_to(40) == 0);
    bench.step(true, 1);
    check(failures, bench.run_to(60) == 0);
    bench.step(true, 2);
    bench.step();
    check(failures, bench.ports().reg_req && bench.ports().reg_vid == 110 && bench.ports().reg_tag == 1);
  }

  // A lock in cycle 0, before the first request shows, ends no wait
  {
    BootBench bench;
    bench.step(true, 1);
    check(failures, bench.ports().fll_req && bench.ports().fll_tag == 1);
    check(failures, bench.run_to(30) == 0);
    bench.step(true, 1);
    bench.step();
    check(failures, bench.ports().fll_req && bench.ports().fll_tag == 2);
  }

  // A lock timeout in the second wait re-issues P0's ratio with tag 3, and only its lock counts
  {
    BootBench bench;
    bench.step();
    bench.step(true, 1);
    bench.step();
    check(failures, bench.ports().fll_tag == 2);
    bench.run_to(3 + 2000);
    check(failures, !bench.ports().fll_req);
    bench.step();
    check(failures, bench.ports().fll_req && bench.ports().fll_tag == 3 && bench.ports().fll_ratio == 50);
    bench.step(true, 2);
    check(failures, bench.run_to(2100) == 0);
    bench.step(true, 3);
    bench.step();
    check(failures, bench.ports().reg_req && bench.ports().reg_vid == 110);
  }
  return failures;
}

}  // namespace

extern "C" {

// INPUTS OF ONE CYCLE
void alb_model_set_misc(int rst_n, long long gtime, int gsync, int instance_id, int work_pend,
                        int pwr_brake, int reg_ilim, int tel_ready) {
  inputs.rst_n = rst_n != 0;
  inputs.gtime = static_cast<uint64_t>(gtime);
  inputs.gsync = gsync != 0;
  inputs.instance_id = instance_id & 0xFF;
  inputs.work_pend = work_pend != 0;
  inputs.pwr_brake = pwr_brake != 0;
  inputs.reg_ilim = reg_ilim != 0;
  inputs.tel_ready = tel_ready != 0;
}

void alb_model_set_margin(int sensor, int code) { inputs.margin_code[sensor & 3] = static_cast<uint32_t>(code); }

void alb_model_set_events(int word, int nibbles) {
  for (int k = 0; k < 8; k++) inputs.event_inc[(word & 3) * 8 + k] = (static_cast<uint32_t>(nibbles) >> (4 * k)) & 15;
}

void alb_model_set_sensor(int therm_ack, int therm_temp, int budget_valid, int budget) {
  inputs.therm_ack = therm_ack != 0;
  inputs.therm_temp = therm_temp & 0xFFF;
  inputs.budget_valid = budget_valid != 0;
  inputs.budget = budget & 0xFFFFF;
}

void alb_model_set_apb(int access, int write, int addr, int wdata, int strb) {
  inputs.apb_access = access != 0;
  inputs.apb_write = write != 0;
  inputs.apb_addr = addr & 0xFFF;
  inputs.apb_wdata = static_cast<uint32_t>(wdata);
  inputs.apb_strb = strb & 15;
}

void alb_model_set_seq(int settled, int reg_req, int reg_vid, int reg_tag, int reg_ack, int reg_ack_tag) {
  inputs.settled_pstate = settled & 15;
  inputs.reg_req = reg_req != 0;
  inputs.reg_vid = reg_vid & 0xFF;
  inputs.reg_tag = reg_tag & 15;
  inputs.reg_ack = reg_ack != 0;
  inputs.reg_ack_tag = reg_ack_tag & 15;
}

void alb_model_set_fll(int fll_req, int fll_tag, int fll_lock, int fll_lock_tag) {
  inputs.fll_req = fll_req != 0;
  inputs.fll_tag = fll_tag & 15;
  inputs.fll_lock = fll_lock != 0;
  inputs.fll_lock_tag = fll_lock_tag & 15;
}

void alb_model_set_seq_out(int fll_ratio, int clk_gate, int retain) {
  inputs.fll_ratio = static_cast<unsigned>(fll_ratio) & 0x3FF;
  inputs.clk_gate = clk_gate != 0;
  inputs.retain = retain != 0;
}

void alb_model_set_link(int link_w, int link_e) {
  inputs.link_w = static_cast<uint32_t>(link_w) & 0xFFFFF;
  inputs.link_e = static_cast<uint32_t>(link_e) & 0xFFFFF;
}

void alb_model_set_hint(int hint) { inputs.issue_hint = static_cast<uint32_t>(hint) & 0x3FF; }

void alb_model_predict_seq(int on) { model.set_sequencer_prediction(on != 0); }

void alb_model_observe(int settled, int instance_id) {
  model.observe(static_cast<unsigned>(settled), static_cast<unsigned>(instance_id));
}

// Authentication ports. Key word k is i_auth_key[255-32k:224-32k], as PATCH_TAGk holds a tag.
void alb_model_set_auth(int required, int key_valid, int floor) {
  auth_ports.required = required != 0;
  auth_ports.key_valid = key_valid != 0;
  auth_ports.floor = static_cast<uint32_t>(floor);
}

void alb_model_set_auth_key(int k, int word) {
  for (unsigned i = 0; i < 4; i++) auth_ports.key[4 * (k & 7) + i] = static_cast<uint8_t>(static_cast<uint32_t>(word) >> (24 - 8 * i));
}

// i_pprot of the access that the next alb_model_apb or alb_model_apb_masked answers and the next step takes
void alb_model_set_prot(int prot) { auth_ports.prot = static_cast<unsigned>(prot) & 7; }

void alb_model_step() {
  apply_auth_ports();
  model.step(inputs);
}

void alb_model_reset() {
  model.reset();
  inputs = alb::Inputs();
}

// PREDICTED OUTPUTS OF THE CURRENT CYCLE
void alb_model_get_cmd(int *valid, int *pstate, int *reason, int *emerg) {
  const alb::Outputs &o = model.outputs();
  *valid = o.cmd_valid;
  *pstate = static_cast<int>(o.cmd_pstate);
  *reason = static_cast<int>(o.cmd_reason);
  *emerg = o.cmd_emerg;
}

void alb_model_get_misc(int *stretch, int *throttle, int *issue, int *therm_req, int *budget_ready,
                        int *tel_valid) {
  const alb::Outputs &o = model.outputs();
  *stretch = o.droop_stretch;
  *throttle = o.droop_throttle;
  *issue = static_cast<int>(o.issue_throttle);
  *therm_req = o.therm_req;
  *budget_ready = o.budget_ready;
  *tel_valid = o.tel_valid;
}

void alb_model_get_tel(int *instance_id, long long *ts, int *kind, int *emerg, int *reason, int *cmd,
                       int *settled, int *cap_ceil, int *temp, int *p100, int *budget, int *drops) {
  const alb::TelRecord &r = model.outputs().tel;
  *instance_id = static_cast<int>(r.instance_id);
  *ts = static_cast<long long>(r.ts);
  *kind = (r.period_bnd ? 2 : 0) | (r.cap_tick ? 1 : 0);
  *emerg = r.emerg;
  *reason = static_cast<int>(r.reason);
  *cmd = static_cast<int>(r.cmd);
  *settled = static_cast<int>(r.settled);
  *cap_ceil = static_cast<int>(r.cap_ceil);
  *temp = static_cast<int>(r.temp);
  *p100 = static_cast<int>(r.p100);
  *budget = static_cast<int>(r.budget);
  *drops = static_cast<int>(r.drops);
}

void alb_model_get_link(int *link_w, int *link_e) {
  const alb::Outputs &o = model.outputs();
  *link_w = static_cast<int>(o.link_w);
  *link_e = static_cast<int>(o.link_e);
}

void alb_model_get_tel_lease(int *alloc, int *g_in, int *g_out) {
  const alb::TelRecord &r = model.outputs().tel;
  *alloc = static_cast<int>(r.alloc);
  *g_in = static_cast<int>(r.g_in);
  *g_out = static_cast<int>(r.g_out);
}

int alb_model_apb(int addr, int write, int wdata, int strb, int *rdata, int *slverr) {
  alb::ReadResult r = model.apb_peek(static_cast<unsigned>(addr), write != 0, static_cast<uint32_t>(wdata),
                                     static_cast<unsigned>(strb), auth_ports.prot);
  *rdata = static_cast<int>(r.data);
  *slverr = r.slverr;
  return r.known;
}

int alb_model_apb_masked(int addr, int write, int wdata, int strb, int *rdata, int *slverr, int *mask) {
  alb::ReadResult r = model.apb_peek(static_cast<unsigned>(addr), write != 0, static_cast<uint32_t>(wdata),
                                     static_cast<unsigned>(strb), auth_ports.prot);
  *rdata = static_cast<int>(r.data);
  *slverr = r.slverr;
  *mask = static_cast<int>(r.mask);
  return r.known;
}

// Event log reads, checked by the shared log checker
void alb_model_evt_lo(int lo) {
  std::vector<alb::Finding> found;
  log_checker.read_lo(model, static_cast<uint32_t>(lo), found);
  findings.insert(findings.end(), found.begin(), found.end());
}

void alb_model_evt_hi(int hi) {
  std::vector<alb::Finding> found;
  log_checker.read_hi(model, static_cast<uint32_t>(hi), found);
  findings.insert(findings.end(), found.begin(), found.end());
}

int alb_model_finding(const char **what, long long *expected, long long *seen) {
  if (findings.empty()) return 0;
  finding_shown = findings.front();
  findings.pop_front();
  *what = finding_shown.what.c_str();
  *expected = static_cast<long long>(finding_shown.expected);
  *seen = static_cast<long long>(finding_shown.seen);
  return 1;
}

int alb_model_evt_checked() { return static_cast<int>(log_checker.records()); }

const char *alb_model_seq_check_name(int check) { return alb::seq_check_name(check); }

int alb_model_seq_mismatch(long long *cycle, int *check, long long *expected, long long *seen) {
  if (model.seq_mismatches.empty()) return 0;
  alb::SeqMismatch m = model.seq_mismatches.front();
  model.seq_mismatches.pop_front();
  *cycle = static_cast<long long>(m.cycle);
  *check = m.check;
  *expected = static_cast<long long>(m.expected);
  *seen = static_cast<long long>(m.seen);
  return 1;
}

int alb_model_settled() { return static_cast<int>(model.settled_pstate()); }
int alb_model_seq_busy() { return model.sequencer_busy(); }
int alb_model_seq_steps() { return static_cast<int>(model.sequencer_steps()); }
int alb_model_evt_pending() { return static_cast<int>(model.events_pending()); }
int alb_model_evt_drops() { return static_cast<int>(model.evt_drops); }
int alb_model_fifo_count() { return static_cast<int>(model.fifo_count()); }
int alb_model_vtrans() { return model.vtrans(); }
int alb_model_settle_pending() { return model.settle_pending(); }
int alb_model_status() { return static_cast<int>(model.status()); }
int alb_model_irq() { return model.irq(); }
int alb_model_budget_eff() { return static_cast<int>(model.budget_eff()); }
int alb_model_allocation() { return static_cast<int>(model.allocation()); }
int alb_model_lease_in(int side) { return static_cast<int>(model.lease().g_in[side & 1]); }
int alb_model_lease_out(int side) { return static_cast<int>(model.lease().g_out[side & 1]); }
int alb_model_link_drops(int side) { return static_cast<int>(model.link_drops(side)); }
long long alb_model_hist(int bin) { return static_cast<long long>(model.hist_count(static_cast<unsigned>(bin))); }


// COUNTER DEPOSITS
void alb_model_deposit_hist(int bin, long long count) {
  model.deposit_hist(static_cast<unsigned>(bin), static_cast<uint64_t>(count));
}
void alb_model_deposit_evt_drops(int total, int since_overflow) {
  model.deposit_evt_drops(static_cast<unsigned>(total), static_cast<unsigned>(since_overflow));
}
void alb_model_deposit_tel_drops(int drops) { model.deposit_tel_drops(static_cast<unsigned>(drops)); }

// STATE FOR THE TESTBENCH
int alb_model_aligned() { return model.aligned(); }
int alb_model_boundary() { return model.boundary_now(); }
long long alb_model_last_boundary() { return static_cast<long long>(model.last_boundary()); }
long long alb_model_s0() { return static_cast<long long>(model.s0()); }
long long alb_model_cycle() { return static_cast<long long>(model.cycle()); }
int alb_model_loads() { return static_cast<int>(model.boundaries_loaded()); }
int alb_model_limit_ceiling(int limit) { return static_cast<int>(model.limit_ceiling(limit & 7)); }
int alb_model_limit_active() { return static_cast<int>(model.limit_active()); }
int alb_model_droop_level() { return static_cast<int>(model.droop_level()); }
int alb_model_period_act() { return static_cast<int>(model.period_act()); }

// CAP_STATE after the write-back of the latest cap tick, and P100B
int alb_model_cap_state() {
  return static_cast<int>(model.pred_state().word() | (model.predictor().table().valid ? alb::kCapStateValid : 0u));
}
int alb_model_power_box() { return static_cast<int>(model.power_box()); }
int alb_model_cap_corr() { return static_cast<int>(model.pred_state().corr); }

// Predicted-power cap state after the latest cap tick, and the table in use
void alb_model_pred_cap(int *corr, int *lo, int *n, int *j, int *ceiling, int *valid) {
  const alb::PredCapState &state = model.pred_state();
  *corr = state.corr;
  *lo = static_cast<int>(state.lo);
  *n = static_cast<int>(state.n);
  *j = static_cast<int>(state.j);
  *ceiling = static_cast<int>(state.ceiling);
  *valid = model.predictor().table().valid;
}
int alb_model_pred_pp(int q) { return static_cast<int>(model.predictor().table().pp[q & 15]); }

// Activities and ages after the latest window end: q = 16 gives the single activity (ACT_INIT is
// not substituted), the source is that of the latest table formed, -1 if the latest window end
// formed none
int alb_model_pred_activity(int q) {
  const alb::Predictor &p = model.predictor();
  return static_cast<int>(q >= 16 ? p.activity() : p.state_activity(static_cast<unsigned>(q) & 15));
}
int alb_model_pred_age(int q) { return static_cast<int>(model.predictor().age(static_cast<unsigned>(q) & 15)); }
int alb_model_pred_entered() { return model.predictor().entered() ? 1 : 0; }
int alb_model_pred_held() { return static_cast<int>(model.predictor().held()); }
int alb_model_pred_source(int q) {
  const alb::PredTrace &t = model.predictor().trace();
  return t.formed ? static_cast<int>(t.source[q & 15]) : -1;
}

int alb_model_pst_vid(int p) { return static_cast<int>(model.active_entry(p & 15).vid); }
int alb_model_pst_ratio(int p) { return static_cast<int>(model.active_entry(p & 15).ratio); }

// ISSUE HINTS
// VMIN TRIM
int alb_model_trim_req(int p) { return static_cast<int>(model.trim().req(static_cast<unsigned>(p))); }
int alb_model_trim_force(int p) { return static_cast<int>(model.trim_force(static_cast<unsigned>(p))); }
int alb_model_trim_clean(int p) { return static_cast<int>(model.trim().clean_count(static_cast<unsigned>(p))); }
int alb_model_trim_holdoff() { return static_cast<int>(model.trim().holdoff()); }
int alb_model_trim_latched() { return static_cast<int>(model.trim_latched()); }
long long alb_model_trim_count(int counter) {
  return static_cast<long long>(model.trim().count(static_cast<unsigned>(counter)));
}
int alb_model_trim_headroom() { return model.trim().last_headroom(); }
int alb_model_trim_window_state() { return model.trim().last_window_state(); }
void alb_model_trim_correct(int vid, int g, int v2, int vleak, int rsq, int lr, int *v2_out, int *vleak_out) {
  alb::TrimFactors f = alb::trim_correct(static_cast<unsigned>(vid), static_cast<unsigned>(g), static_cast<unsigned>(v2),
                                         static_cast<unsigned>(vleak), static_cast<uint32_t>(rsq),
                                         static_cast<uint32_t>(lr));
  *v2_out = static_cast<int>(f.v2);
  *vleak_out = static_cast<int>(f.vleak);
}
int alb_model_est_v2() { return static_cast<int>(model.est_v2_used()); }
int alb_model_est_vleak() { return static_cast<int>(model.est_vleak_used()); }

int alb_model_pre_stretch() { return model.outputs().pre_stretch; }
long long alb_model_hint_count(int counter) {
  return static_cast<long long>(model.hint().count(static_cast<unsigned>(counter)));
}
int alb_model_hint_duty() { return static_cast<int>(model.hint().duty_in_force()); }
int alb_model_hint_phase() { return static_cast<int>(model.hint().window_phase()); }
void alb_model_deposit_hint(int counter, long long count) {
  model.deposit_hint(static_cast<unsigned>(counter), static_cast<uint64_t>(count));
}

// VISIT COUNTERS
int alb_model_apb_ready(int addr, int write) { return model.apb_ready(static_cast<unsigned>(addr), write != 0); }
long long alb_model_visit_word(int bank, int entry) {
  return static_cast<long long>(model.visit().word(static_cast<unsigned>(bank), static_cast<unsigned>(entry)));
}
void alb_model_visit_deposit(int bank, int entry, long long word) {
  model.deposit_visit(static_cast<unsigned>(bank), static_cast<unsigned>(entry), static_cast<uint64_t>(word));
}
long long alb_model_visit_encode(int count) {
  return static_cast<long long>(alb::visit_encode(static_cast<uint32_t>(count)));
}
// 0 live bank, 1 readout bank, 2 sweep, 3 reset sweep, 4 HELD_CLEAR, 5 EPOCH_READY, 6 SWAP_PEND,
// 7 increment in flight, 8 VISIT_ADDR, 9 entry valid, 10 and 11 entry and bank of the latest
// completed period boundary
int alb_model_visit_state(int what) {
  const alb::VisitModel &v = model.visit();
  switch (what) {
    case 0: return static_cast<int>(v.live());
    case 1: return static_cast<int>(v.readout());
    case 2: return v.sweep();
    case 3: return v.reset_sweep();
    case 4: return v.held_clear();
    case 5: return v.epoch_ready();
    case 6: return v.swap_pending();
    case 7: return v.increment_busy();
    case 8: return static_cast<int>(v.address());
    case 9: return v.entry_valid();
    case 10: return static_cast<int>(v.last_index());
    case 11: return static_cast<int>(v.last_bank());
    default: return -1;
  }
}
// 0 increments, 1 missed, 2 swaps taken, 3 swaps refused, 4 sweeps, 5 VISIT_DATA reads, 6 errors found
long long alb_model_visit_total(int what) {
  const alb::VisitModel &v = model.visit();
  const uint64_t totals[7] = {v.increments, v.missed_total, v.swaps_taken, v.swaps_refused, v.sweeps, v.data_reads, v.errors_found};
  return what >= 0 && what < 7 ? static_cast<long long>(totals[what]) : -1;
}
// Counted visits of a bank's current epoch
long long alb_model_visit_counted(int bank) { return model.visit().epoch(static_cast<unsigned>(bank)).counted; }

// SELF-TEST AGAINST HAND-COMPUTED VALUES
// AUTHENTICATED PATCH TABLES
int alb_model_auth_status() { return static_cast<int>(model.auth_status_word()); }
int alb_model_auth_floor() { return static_cast<int>(model.auth_floor()); }
int alb_model_auth_floor_effective() { return static_cast<int>(model.auth_floor_effective()); }
int alb_model_auth_required() { return model.auth_required(); }
int alb_model_auth_flag() { return model.auth_flag(); }
int alb_model_tag_running() { return model.tag_running(); }
int alb_model_tag_locked() { return model.tag_locked(); }
int alb_model_active_bank() { return static_cast<int>(model.active_bank()); }

// Word k of the tag of a bank's present contents under the key on the ports, as PATCH_TAGk takes it
int alb_model_bank_tag(int bank, int version, int crc, int k) {
  const alb::Digest tag = alb::auth_tag(auth_ports.key, static_cast<uint32_t>(version), static_cast<uint32_t>(crc),
                                        model.bank(static_cast<unsigned>(bank)).data());
  return static_cast<int>(alb::digest_word(tag, static_cast<unsigned>(k) & 7));
}

int alb_model_bank_crc(int bank) {
  const auto &contents = model.bank(static_cast<unsigned>(bank));
  return static_cast<int>(alb::crc32(contents.data(), contents.size()));
}

int alb_model_selftest() {
  int failures = 0;

  // CRC-32 check value
  const char *text = "123456789";
  check(failures, alb::crc32(reinterpret_cast<const uint8_t *>(text), std::strlen(text)) == 0xCBF43926u);

  // Policy rule entries
  check(failures, alb::policy_rom_entry((7u << 9) | (0u << 6) | (3u << 4) | 5u) == 0x22);
  check(failures, alb::policy_rom_entry((0u << 9) | (7u << 6) | (2u << 4) | 9u) == 0x35);
  check(failures, alb::policy_rom_entry((3u << 9) | (2u << 6) | (0u << 4) | 4u) == 0x28);
  check(failures, alb::policy_rom_entry((6u << 9) | (2u << 6) | (0u << 4) | 4u) == 0x0A);
  check(failures, alb::policy_rom_entry((5u << 9) | (1u << 6) | (1u << 4) | 4u) == 0x21);
  check(failures, alb::policy_rom_entry((0u << 9) | (6u << 6) | (0u << 4) | 5u) == 0x28);
  check(failures, alb::policy_rom_entry((1u << 9) | (2u << 6) | (2u << 4) | 3u) == 0x27);
  check(failures, alb::policy_rom_entry((1u << 9) | (2u << 6) | (2u << 4) | 2u) == 0x00);
  check(failures, alb::policy_rom_entry((2u << 9) | (2u << 6) | (2u << 4) | 3u) == 0x00);
  int faulty = 0;
  for (unsigned i = 0; i < 4096; i++) faulty += alb::policy_entry_faulty(alb::policy_rom_entry(i));
  check(failures, faulty == 0);
  check(failures, alb::policy_entry_faulty(0x04));
  check(failures, alb::policy_entry_faulty(0x01));

  // One window at one event per cycle on every counter, P2, 80 degC
  alb::EstConfig config{};
  config.weight.fill(1024);
  for (int g = 0; g < 16; g++) {
    config.leak_base[g] = 1000 + 300 * g;
    config.leak_slope[g] = 300;
  }
  alb::EstWindow window{};
  window.count.fill(400);
  window.temp = 0x500;
  window.v2 = 12237;
  window.vleak = 7478;
  alb::EstResult result = alb::est_window_fixed(config, window);
  check(failures, result.p1us == 1765);
  check(failures, result.activity == 3200);

  // EWMA steps at the reset coefficients, a fall rounded toward minus infinity, and M = 0
  check(failures, alb::ewma_step(0, 1765, 3, 49893, 32) == 687977);
  check(failures, alb::ewma_step(687977, 0, 3, 49893, 32) == 622506);
  check(failures, alb::ewma_step(5, 0, 3, 49893, 32) == 4);
  check(failures, alb::ewma_step(0, 1765, 6, 41734, 32) == 71934);
  check(failures, alb::ewma_step(0, 1765, 9, 33538, 32) == 7225);
  check(failures, alb::ewma_step(903680, 0, 3, 0, 32) == 903680);
  check(failures, alb::ewma_step(0, 0xFFFFF, 0, 65535, 32) == 4294897664u);
  check(failures, alb::ewma_step(0xFFFFFu << 12, 0, 0, 65535, 32) == 65535);
  double real = alb::est_window_double(config, window);
  check(failures, real > 1765.0 && real < 1766.5);

  // Boxcar scaling: 1/100 of the sum, and the clamp
  check(failures, alb::box_p100b(100 * 1765) == 1765);
  check(failures, alb::box_p100b(176496) == 1765 && alb::box_p100b(176495) == 1764);
  check(failures, alb::box_p100b(10 * 10 * 0xFFFFFull) == 0xFFFFF);
  check(failures, alb::box_p100b(104855000) == 1048573 && alb::box_p100b(104857000) == 0xFFFFF);

  // Predicted-power table arithmetic
  check(failures, alb::pred_recip(64) == 65535 && alb::pred_recip(65) == 64527);
  check(failures, alb::pred_recip(250) == 16777 && alb::pred_recip(800) == 5242);
  check(failures, alb::pred_recip(1023) == 4100);
  check(failures, alb::pred_factor(250, 14564) == 3556 && alb::pred_factor(800, 32768) == 25600);
  check(failures, alb::pred_window_activity(8192, 5242) == 10484);
  check(failures, alb::pred_ewma(0, 100, 1) == 12800 && alb::pred_ewma(12800, 0, 1) == 6400);
  check(failures, alb::pred_ewma(1, 0, 1) == 0);
  check(failures, alb::pred_power(4096, 25600, 2000, 32768, true) == 5200);
  check(failures, alb::pred_power(4096, 25600, 2000, 32768, false) == 2000);
  check(failures, alb::pred_power(0xFFFFFF, 0xFFFF, 0, 0, true) == 0xFFFFF);

  // Count of upper ticks, rounded half up
  check(failures, alb::pred_count(3300, 3000, 4000) == 3 && alb::pred_count(3250, 3000, 4000) == 3);
  check(failures, alb::pred_count(3249, 3000, 4000) == 2 && alb::pred_count(4000, 3000, 4000) == 10);
  check(failures, alb::pred_count(2999, 3000, 4000) == 0);

  // Cap ticks on a table of 1000 + 500q mW, KI 0.1 at ESHIFT 8
  alb::PredTable table;
  for (unsigned q = 0; q < alb::kPredStates; q++) table.pp[q] = 1000 + 500 * q;
  table.valid = true;
  const alb::PredCapConfig pred{true, 0, 6553, 8};
  alb::PredCapState settled = alb::pred_cap_step(alb::PredCapState(), pred, 4200, table, 4000, 4000);
  check(failures, settled.corr == 0 && settled.e_eff == 4200);
  check(failures, settled.lo == 6 && settled.n == 4 && settled.ceiling == 7 && settled.j == 1);
  check(failures, settled.word() == 0x146u);
  alb::PredCapState under = alb::pred_cap_step(alb::PredCapState(), pred, 4200, table, 5000, 4000);
  check(failures, under.corr == 25597 && under.e_eff == 4299 && under.lo == 6 && under.n == 6);
  alb::PredCapState over = alb::pred_cap_step(alb::PredCapState(), pred, 4200, table, 4000, 5000);
  check(failures, over.corr == -25598 && over.e_eff == 4100 && over.lo == 6 && over.n == 2);
  alb::PredCapState clamped = alb::pred_cap_step(alb::PredCapState(), pred, 4200, table, 200000, 0);
  check(failures, clamped.error == 32767 && clamped.corr == 134400 && clamped.e_eff == 4725);
  check(failures, clamped.lo == 7 && clamped.n == 5);
  alb::PredCapState last = settled;
  last.j = 9;
  last = alb::pred_cap_step(last, pred, 4200, table, 4000, 4000);
  check(failures, last.ceiling == 6 && last.j == 0);
  alb::PredCapState top = alb::pred_cap_step(alb::PredCapState(), pred, 9000, table, 4000, 4000);
  check(failures, top.lo == 15 && top.n == 0 && top.ceiling == 15);
  alb::PredCapState bottom = alb::pred_cap_step(alb::PredCapState(), pred, 500, table, 4000, 4000);
  check(failures, bottom.lo == 0 && bottom.n == 0 && bottom.ceiling == 0);

  // EN clear or no valid table: the ceiling is 15 and the state holds
  const alb::PredCapConfig off{false, 0, 6553, 8};
  alb::PredCapState held = alb::pred_cap_step(under, off, 4200, table, 9000, 4000);
  check(failures, held.ceiling == 15 && held.corr == under.corr && held.lo == 6 && held.j == under.j);
  alb::PredTable empty = table;
  empty.valid = false;
  held = alb::pred_cap_step(under, pred, 4200, empty, 9000, 4000);
  check(failures, held.ceiling == 15 && held.corr == under.corr && held.n == 6 && held.j == under.j);

  // Quantizer hysteresis
  const int64_t edges[3] = {-2000, 0, 2000};
  check(failures, alb::quant_bin(150, edges, 3, 200, 1) == 1);
  check(failures, alb::quant_bin(201, edges, 3, 200, 1) == 2);
  check(failures, alb::quant_bin(-150, edges, 3, 200, 2) == 2);
  check(failures, alb::quant_bin(-201, edges, 3, 200, 2) == 1);

  failures += ewma_selftest();
  failures += borrow_selftest();
  failures += hint_selftest();
  failures += trim_selftest();
  failures += alb::pred_selftest();
  failures += alb::visit_selftest();
  failures += auth_selftest();
  failures += boot_selftest();
  return failures;
}
}
