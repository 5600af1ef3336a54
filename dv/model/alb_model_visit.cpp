#include "alb_model_visit.h"

#include <algorithm>

#include "alb_model.h"

namespace alb {

namespace {

unsigned parity(uint64_t value) { return static_cast<unsigned>(__builtin_popcountll(value) & 1); }

uint32_t saturate32(uint32_t value) { return value == kVisitCountMax ? value : value + 1; }

unsigned saturate16(unsigned value) { return std::min(value + 1, 0xFFFFu); }

uint32_t merge_strobes(uint32_t old_value, uint32_t wdata, unsigned strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if (strb & (1u << b)) mask |= 0xFFu << (8 * b);
  return (old_value & ~mask) | (wdata & mask);
}

// H[k] is the k-th 6-bit value with two or more bits set
const std::array<unsigned, 32> &columns() {
  static const std::array<unsigned, 32> table = [] {
    std::array<unsigned, 32> t{};
    unsigned k = 0;
    for (unsigned value = 1; value < 64 && k < 32; value++)
      if (__builtin_popcount(value) >= 2) t[k++] = value;
    return t;
  }();
  return table;
}

unsigned check_bits(uint32_t count) {
  unsigned c = 0;
  for (unsigned k = 0; k < 32; k++)
    if ((count >> k) & 1) c ^= columns()[k];
  return c;
}

}  // namespace

// SECDED
unsigned visit_column(unsigned bit) { return columns()[bit & 31]; }

uint64_t visit_encode(uint32_t count) {
  const uint64_t c = check_bits(count);
  const uint64_t p = parity(count) ^ parity(c);
  return (p << 38) | (c << 32) | count;
}

VisitCheck visit_decode(uint64_t word) {
  VisitCheck result;
  const uint32_t d = static_cast<uint32_t>(word & 0xFFFFFFFFu);
  const unsigned syndrome = static_cast<unsigned>((word >> 32) & 0x3F) ^ check_bits(d);
  const unsigned q = parity(word & kVisitWordMask);
  result.count = d;
  if (syndrome == 0 && q == 0) return result;
  if (q == 1) {
    if ((syndrome & (syndrome - 1)) == 0) {
      result.error = kVisitSingle;
      return result;
    }
    for (unsigned k = 0; k < 32; k++) {
      if (columns()[k] != syndrome) continue;
      result.error = kVisitSingle;
      result.count = d ^ (1u << k);
      return result;
    }
  }
  result.error = kVisitDouble;
  return result;
}

// RESET
void VisitModel::reset() {
  epoch_.fill(VisitEpoch());
  epoch_[0].table = 2;  // PATCH_STATUS after reset: ROM, bank 1 marked active
  live_ = 0;
  readout_ = 1;
  held_clear_ = false;
  epoch_ready_ = false;
  swap_pend_ = false;
  refused_ = 0;
  swap_taken_ = false;
  swap_at_ = 0;
  sweep_ = true;
  sweep_all_ = true;
  sweep_bank_ = 0;
  sweep_addr_ = 0;
  clear_deferred_ = false;
  addr_ = 0;
  entry_valid_ = false;
  fetch_live_ = false;
  fetch_next_ = false;
  latch_bank_ = 0;
  latch_gtime_ = 0;
  inc_ = Increment();
  patch_bits_ = 2;
  crc_active_ = 0;
}

void VisitModel::drop_entry() {
  entry_valid_ = false;
  fetch_live_ = false;
}

// The sweep of the held bank runs from the next cycle, which already reads its fields as 0
void VisitModel::start_clear() {
  sweep_ = true;
  sweep_all_ = false;
  sweep_bank_ = readout_;
  sweep_addr_ = 0;
  held_clear_ = false;
  epoch_ready_ = false;
  epoch_[readout_] = VisitEpoch();
  drop_entry();
}

// CYCLE STEP
VisitResult VisitModel::step(const VisitCycle &c) {
  VisitResult result;
  const uint64_t now = c.cycle;
  const bool sweep_now = sweep_;
  bool fetch_now = fetch_next_;
  bool fetch_next = false;

  // New live epoch of a taken swap starts in B+4 with the table visible then
  if (swap_taken_ && now == swap_at_ + 4) {
    VisitEpoch &e = epoch_[live_];
    e = VisitEpoch();
    e.table = patch_bits_;
    e.crc = (patch_bits_ & 1) ? crc_active_ : 0;
    fetch_now = true;
  }

  // SWAP JUDGED AT A PERIOD BOUNDARY
  bool swap_now = false;
  if (c.period) {
    if (swap_pend_) {
      if (held_clear_ && !sweep_now) {
        swap_now = true;
        live_ ^= 1;
        held_clear_ = false;
        swap_taken_ = true;
        swap_at_ = now;
        swaps_taken++;
      } else {
        refused_ = std::min(refused_ + 1, 0xFFFFu);
        swaps_refused++;
      }
      swap_pend_ = false;
    }
    latch_bank_ = live_;
    latch_gtime_ = c.gtime;
  }

  // SWEEP WRITE OF THIS CYCLE
  bool sweep_end = false;
  if (sweep_now) {
    for (unsigned bank = 0; bank < kVisitBanks; bank++) {
      if (!sweep_all_ && bank != sweep_bank_) continue;
      mem_[bank][sweep_addr_] = 0;
      mem_[bank][sweep_addr_ + kVisitWords] = 0;
    }
    if (sweep_addr_ == kVisitWords - 1) sweep_end = true;
    else sweep_addr_++;
  }

  // INCREMENT
  if (inc_.live) {
    VisitEpoch &e = epoch_[inc_.bank];
    if (now == inc_.read_at) {
      if (inc_.counted) {
        inc_.word = mem_[inc_.bank][inc_.index];
        if (e.counted == 0) e.first = inc_.gtime;
        e.last = inc_.gtime;
        e.counted = saturate32(e.counted);
        increments++;
      } else {
        e.missed = saturate32(e.missed);
        missed_total++;
        inc_.live = false;
      }
    } else if (now == inc_.read_at + 2) {
      const VisitCheck check = visit_decode(inc_.word);
      if (check.error == kVisitSingle) {
        e.single = saturate16(e.single);
        errors_found++;
      }
      if (check.error == kVisitDouble) {
        e.double_bit = saturate16(e.double_bit);
        errors_found++;
        result.ecc_event = true;
        result.ecc_data = (inc_.bank << 12) | inc_.index;
        inc_.next = 1;
      } else if (check.count == kVisitCountMax) {
        e.saturating = saturate16(e.saturating);
        inc_.next = kVisitCountMax;
      } else {
        inc_.next = check.count + 1;
      }
    } else if (now == inc_.read_at + 3) {
      mem_[inc_.bank][inc_.index] = visit_encode(inc_.next);
      inc_.live = false;
    }
  }
  if (c.load) {
    inc_ = Increment();
    inc_.live = true;
    inc_.counted = c.enable && !(sweep_now && sweep_all_);
    inc_.read_at = now + 1;
    inc_.bank = latch_bank_;
    inc_.index = c.index % kVisitEntries;
    inc_.gtime = latch_gtime_;
  }

  // APB
  if (c.access) {
    const unsigned addr = c.addr & 0xFFC;
    if (!c.write && addr == ALB_VISIT_DATA && !sweep_now && entry_valid_) {
      const VisitCheck check = visit_decode(entry_word_);
      VisitEpoch &e = epoch_[readout_];
      if (check.error == kVisitSingle) e.single = saturate16(e.single);
      if (check.error == kVisitDouble) e.double_bit = saturate16(e.double_bit);
      if (check.error != kVisitClean) errors_found++;
      data_reads++;
      addr_ = (addr_ + 1) % kVisitEntries;
      entry_valid_ = false;
      fetch_now = true;
    }
    if (c.write && addr == ALB_VISIT_ADDR && (c.strb & 3) != 0) {
      addr_ = merge_strobes(addr_, c.wdata, c.strb) % kVisitEntries;
      drop_entry();
      fetch_now = false;
      fetch_next = true;
    }
    if (c.write && addr == ALB_VISIT_CTRL) {
      const uint32_t bits = merge_strobes(0, c.wdata, c.strb);
      if (bits & ALB_VISIT_SWAP) swap_pend_ = true;
      if ((bits & ALB_VISIT_CLEAR) && !sweep_now && !clear_deferred_) {
        if (in_swap_window(now, 0, 3)) clear_deferred_ = true;
        else start_clear();
      }
    }
  }

  // A taken swap drops the entry and every fetch from B to B+3
  if (swap_now) drop_entry();

  // FETCH OF THIS CYCLE
  if (fetch_now && !sweep_now && !in_swap_window(now, 0, 3)) {
    fetch_live_ = true;
    fetch_due_ = now + 2;
    fetch_word_ = mem_[readout_][addr_];
  }

  if (sweep_end) {
    sweep_ = false;
    held_clear_ = true;
    fetch_next = true;
    sweeps++;
  }

  // Old live bank passes to the readout in B+4, after the last increment in it has written back
  if (swap_taken_ && now == swap_at_ + 3) {
    readout_ = live_ ^ 1;
    epoch_ready_ = true;
    if (clear_deferred_) {
      clear_deferred_ = false;
      start_clear();
    }
  }
  fetch_next_ = fetch_next;

  // TABLE CHANGES visible in the next cycle
  const unsigned bits = c.patch_bits & 7;
  if (bits != patch_bits_) {
    if (!in_swap_window(now + 1, 1, 4)) {
      VisitEpoch &e = epoch_[live_];
      e.changes = saturate16(e.changes);
    }
    if (((bits ^ patch_bits_) & 3) && (bits & 1)) crc_active_ = c.patch_crc;
    patch_bits_ = bits;
  }

  if (fetch_live_ && fetch_due_ <= now + 1) {
    entry_valid_ = true;
    entry_word_ = fetch_word_;
    fetch_live_ = false;
  }
  return result;
}

// REGISTER READS
VisitRead VisitModel::read(unsigned addr) const {
  VisitRead r;
  const VisitEpoch &e = epoch_[readout_];
  switch (addr & 0xFFC) {
    case ALB_VISIT_STATUS:
      r.data = (sweep_ ? ALB_VISIT_ST_SWEEP : 0u) | (held_clear_ ? ALB_VISIT_ST_HELD_CLEAR : 0u) |
               (epoch_ready_ ? ALB_VISIT_ST_EPOCH_READY : 0u) | (swap_pend_ ? ALB_VISIT_ST_SWAP_PEND : 0u) |
               (live_ ? ALB_VISIT_ST_LIVE_BANK : 0u) | (refused_ << ALB_VISIT_ST_REFUSED_SHIFT);
      break;
    case ALB_VISIT_ADDR: r.data = addr_; break;
    case ALB_VISIT_DATA:
      if (sweep_) {
        r.slverr = true;
      } else if (entry_valid_) {
        const VisitCheck check = visit_decode(entry_word_);
        r.data = check.count;
        r.slverr = check.error == kVisitDouble;
      }
      break;
    case ALB_VISIT_COUNTED: r.data = e.counted; break;
    case ALB_VISIT_MISSED: r.data = e.missed; break;
    case ALB_VISIT_FIRST_LO: r.data = static_cast<uint32_t>(e.first); break;
    case ALB_VISIT_FIRST_HI: r.data = static_cast<uint32_t>(e.first >> 32); break;
    case ALB_VISIT_LAST_LO: r.data = static_cast<uint32_t>(e.last); break;
    case ALB_VISIT_LAST_HI: r.data = static_cast<uint32_t>(e.last >> 32); break;
    case ALB_VISIT_TABLE: r.data = (e.table & ALB_VISIT_TABLE_START_MASK) | (e.changes << ALB_VISIT_TABLE_CHANGES_SHIFT); break;
    case ALB_VISIT_CRC: r.data = e.crc; break;
    case ALB_VISIT_ERRS: r.data = e.single | (e.double_bit << ALB_VISIT_ERRS_DOUBLE_SHIFT); break;
    case ALB_VISIT_SAT: r.data = e.saturating; break;
    default: break;
  }
  return r;
}

// SELF-TEST
// One instance held at settled P4 with no activity, so every period boundary looks up index
// {0, 0, 3, 4} = 0x34 (headroom far above the top edge). Reset ends at cycle 2, the reset sweep
// runs from 2 to 2049, and the sync at 40 aligns with the default PERIOD of 4 grid steps.
namespace {

struct VisitBench {
  Model model;
  Inputs in;

  VisitBench() {
    in.settled_pstate = 4;
    in.margin_code.fill(0xFFFFFFFFu);
    in.clk_gate = false;
    in.retain = false;
    in.rst_n = false;
    step();
    step();
    in.rst_n = true;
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
  void write_at(uint64_t cycle, unsigned addr, uint32_t data) {
    run_to(cycle);
    write(addr, data);
    step();
  }
  ReadResult peek(unsigned addr) const { return model.apb_peek(addr, false, 0, 0); }
  uint32_t read(unsigned addr) const { return peek(addr).data; }
  // Read completing in the current cycle, stepped past
  ReadResult take(unsigned addr) {
    ReadResult r = peek(addr);
    in.apb_access = true;
    in.apb_write = false;
    in.apb_addr = addr;
    step();
    return r;
  }
  // Read whose access phase starts now, waiting as the design would; returns the wait states
  unsigned wait_read(unsigned addr, ReadResult &r) {
    unsigned waits = 0;
    while (!model.apb_ready(addr, false) && waits < 10) {
      step();
      waits++;
    }
    r = take(addr);
    return waits;
  }
};

}  // namespace

int visit_selftest() {
  int failures = 0;
  auto check = [&failures](bool condition) {
    if (!condition) failures++;
  };

  // Code: columns, hand-worked words, every single and double flip of some counts
  check(visit_column(0) == 3 && visit_column(3) == 7 && visit_column(4) == 9 && visit_column(11) == 17);
  check(visit_column(25) == 31 && visit_column(26) == 33 && visit_column(31) == 38);
  check(visit_encode(0) == 0);
  check(visit_encode(1) == ((1ull << 38) | (3ull << 32) | 1));
  check(visit_encode(0x80000000u) == ((38ull << 32) | 0x80000000u));
  check(visit_encode(3) == ((6ull << 32) | 3));
  for (uint32_t count : {0u, 1u, 1234u, 0x12345678u, 0xFFFFFFFEu, 0xFFFFFFFFu}) {
    const uint64_t word = visit_encode(count);
    const VisitCheck clean = visit_decode(word);
    check(clean.error == kVisitClean && clean.count == count);
    for (unsigned i = 0; i < 39; i++) {
      const VisitCheck one = visit_decode(word ^ (1ull << i));
      check(one.error == kVisitSingle && one.count == count);
      for (unsigned j = i + 1; j < 39; j++)
        check(visit_decode(word ^ (1ull << i) ^ (1ull << j)).error == kVisitDouble);
    }
  }

  VisitBench bench;
  check(bench.read(ALB_VISIT_STATUS) == ALB_VISIT_ST_SWEEP);
  ReadResult r = bench.take(ALB_VISIT_DATA);
  check(r.slverr && r.data == 0);
  bench.write(ALB_VISIT_CFG, ALB_VISIT_EN);
  bench.step();
  bench.write(ALB_CTRL, ALB_CTRL_COMMIT_REQ);
  bench.step();
  bench.run_to(40);
  bench.in.gsync = true;
  bench.step();

  // Boundary 40 falls in the reset sweep: missed in bank 0, nothing written
  bench.run_to(56);
  check(bench.model.visit().epoch(0).missed == 0);
  bench.step();
  check(bench.model.visit().epoch(0).missed == 1 && bench.model.visit().epoch(0).counted == 0);
  bench.run_to(2049);
  check(bench.read(ALB_VISIT_STATUS) == ALB_VISIT_ST_SWEEP);
  bench.step();
  check(bench.read(ALB_VISIT_STATUS) == ALB_VISIT_ST_HELD_CLEAR);

  // Boundary 4040 counts at 0x34: counted in 4056, written back in 4059
  bench.run_to(4056);
  check(bench.model.visit().epoch(0).counted == 0);
  bench.step();
  check(bench.model.visit().epoch(0).counted == 1 && bench.model.visit().epoch(0).first == 4040);
  bench.run_to(4059);
  check(bench.model.visit().word(0, 0x34) == 0);
  bench.step();
  check(bench.model.visit().word(0, 0x34) == visit_encode(1));

  // A single-bit error in the live entry is corrected by the next increment (count 2)
  bench.model.deposit_visit(0, 0x34, visit_encode(1) ^ (1ull << 35));
  bench.run_to(8060);
  check(bench.model.visit().word(0, 0x34) == visit_encode(2) && bench.model.visit().epoch(0).single == 1);

  // SWAP at 9000 is taken at 12040: live bank 1 from 12041, readout of bank 0 from 12044
  bench.write_at(9000, ALB_VISIT_CTRL, ALB_VISIT_SWAP);
  check(bench.read(ALB_VISIT_STATUS) == (ALB_VISIT_ST_HELD_CLEAR | ALB_VISIT_ST_SWAP_PEND));
  bench.write_at(9100, ALB_VISIT_ADDR, 0x34);
  bench.run_to(12040);
  check(bench.model.visit().entry_valid());
  check(bench.read(ALB_VISIT_STATUS) == (ALB_VISIT_ST_HELD_CLEAR | ALB_VISIT_ST_SWAP_PEND));
  bench.step();
  check(bench.read(ALB_VISIT_STATUS) == ALB_VISIT_ST_LIVE_BANK && !bench.model.visit().entry_valid());
  bench.run_to(12043);
  check(bench.read(ALB_VISIT_STATUS) == ALB_VISIT_ST_LIVE_BANK && bench.read(ALB_VISIT_COUNTED) == 0);
  check(!bench.model.apb_ready(ALB_VISIT_DATA, false));
  bench.step();
  check(bench.read(ALB_VISIT_STATUS) == (ALB_VISIT_ST_LIVE_BANK | ALB_VISIT_ST_EPOCH_READY));
  check(bench.read(ALB_VISIT_COUNTED) == 2 && bench.read(ALB_VISIT_MISSED) == 1);
  check(bench.read(ALB_VISIT_FIRST_LO) == 4040 && bench.read(ALB_VISIT_LAST_LO) == 8040);
  check(bench.read(ALB_VISIT_ERRS) == 1 && bench.read(ALB_VISIT_TABLE) == 2 && bench.read(ALB_VISIT_CRC) == 0);
  // The read in B+4 waits for the fetch of B+4
  check(bench.wait_read(ALB_VISIT_DATA, r) == 2 && r.data == 2 && !r.slverr);
  check(bench.read(ALB_VISIT_ADDR) == 0x35 && !bench.model.apb_ready(ALB_VISIT_DATA, false));
  bench.step();
  check(bench.model.apb_ready(ALB_VISIT_DATA, false));
  r = bench.take(ALB_VISIT_DATA);
  check(r.data == 0 && !bench.model.apb_ready(ALB_VISIT_DATA, false));
  bench.step();
  check(bench.model.apb_ready(ALB_VISIT_DATA, false));

  // A VISIT_ADDR write, then a read in the next access phase: one wait state
  bench.write(ALB_VISIT_ADDR, 0x34);
  bench.step();
  bench.step();
  check(bench.wait_read(ALB_VISIT_DATA, r) == 1 && r.data == 2);

  // The visit of 12040 counts in bank 1; a double-bit error there restarts at 1 and logs
  bench.run_to(12060);
  check(bench.model.visit().word(1, 0x34) == visit_encode(1));
  bench.model.deposit_visit(1, 0x34, visit_encode(5) ^ 3);
  bench.run_to(16058);
  check((bench.read(ALB_STATUS) & ALB_ST_VISIT_ECC) == 0);
  bench.step();
  check((bench.read(ALB_STATUS) & ALB_ST_VISIT_ECC) != 0);
  bench.step();
  check(bench.model.visit().word(1, 0x34) == visit_encode(1));
  bool logged = false;
  for (const auto &record : bench.model.expected_events)
    logged = logged || (record.code == ALB_EVT_VISIT_ECC && record.data == ((1u << 12) | 0x34) && record.ts == 16058);
  check(logged);

  // A second swap is refused while the held bank is not clear
  bench.write_at(17000, ALB_VISIT_CTRL, ALB_VISIT_SWAP);
  bench.run_to(20041);
  check(bench.read(ALB_VISIT_STATUS) == (ALB_VISIT_ST_LIVE_BANK | ALB_VISIT_ST_EPOCH_READY | (1u << 16)));

  // CLEAR at 23000 sweeps bank 0 from 23001 to 25048; a SWAP written with it is refused at 24040
  bench.model.deposit_visit(0, 100, visit_encode(7));
  bench.write_at(23000, ALB_VISIT_CTRL, ALB_VISIT_CLEAR | ALB_VISIT_SWAP);
  check(bench.read(ALB_VISIT_STATUS) ==
        (ALB_VISIT_ST_SWEEP | ALB_VISIT_ST_LIVE_BANK | ALB_VISIT_ST_SWAP_PEND | (1u << 16)));
  check(bench.read(ALB_VISIT_COUNTED) == 0 && bench.take(ALB_VISIT_DATA).slverr);
  bench.run_to(24041);
  check(bench.read(ALB_VISIT_STATUS) == (ALB_VISIT_ST_SWEEP | ALB_VISIT_ST_LIVE_BANK | (2u << 16)));
  bench.run_to(25048);
  check(bench.read(ALB_VISIT_STATUS) & ALB_VISIT_ST_SWEEP);
  bench.step();
  check(bench.model.visit().word(0, 100) == 0);
  check(bench.read(ALB_VISIT_STATUS) == (ALB_VISIT_ST_HELD_CLEAR | ALB_VISIT_ST_LIVE_BANK | (2u << 16)));
  check(!bench.model.apb_ready(ALB_VISIT_DATA, false));
  bench.step();
  bench.step();
  check(bench.model.apb_ready(ALB_VISIT_DATA, false) && bench.read(ALB_VISIT_DATA) == 0);

  // The next swap is taken at 28040 and shows bank 1: visits of 12040 to 24040, one double-bit error
  bench.write_at(26000, ALB_VISIT_CTRL, ALB_VISIT_SWAP);
  bench.run_to(28044);
  check(bench.read(ALB_VISIT_STATUS) == (ALB_VISIT_ST_EPOCH_READY | (2u << 16)));
  check(bench.read(ALB_VISIT_COUNTED) == 4 && bench.read(ALB_VISIT_ERRS) == (1u << 16));
  check(bench.read(ALB_VISIT_MISSED) == 0 && bench.read(ALB_VISIT_TABLE) == 2);
  check(bench.read(ALB_VISIT_FIRST_LO) == 12040 && bench.read(ALB_VISIT_LAST_LO) == 24040);
  check(bench.model.visit().word(1, 0x34) == visit_encode(3));
  return failures;
}

}  // namespace alb
