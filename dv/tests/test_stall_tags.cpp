#include <algorithm>

#include "tb.h"
#include "tdy_rc_regs.h"

namespace tdy {

constexpr int STALL_TICK = 4;  // cycles per microsecond tick
constexpr uint32_t STALL_US = 40;
constexpr uint64_t STALL_CYCLES = STALL_US * STALL_TICK;
constexpr int PARTNER_P_HEADERS = 2;
constexpr int STALL_WRITES = 24;  // bursts of 256 bytes behind the held credits
constexpr uint64_t AREA_A = 0x20000;
constexpr uint64_t AREA_B = 0x30000;
constexpr uint64_t AREA_W = 0x40000;
constexpr uint64_t STALL_SETTLE = 40000;

// TAGS AFTER A TRANSMIT STALL FLUSH
// Reads at A are held by the device when a stall of the posted queue flushes
// the port with the link up. The flush answers them, but the device still
// holds them and answers them later. New reads at B must not go out with a
// tag the device still holds, and must never return the data of A.

namespace {

struct TagMode {
  const char *name;
  int tag_bits;
  int port;
  int held_reads;     // reads at A, all flushed
  uint64_t a_delay;   // device delay of A
  uint64_t b_delay;   // device delay of B
  int b_reads;        // reads at B
  bool one_at_a_time;  // and A's completion sent when its tag comes back
};

struct Finding {
  int reuses = 0;
  int foreign_data = 0;
  std::string first_reuse, first_data;
};

}  // namespace

static Bytes device_line(const Endpoint &ep, uint64_t offset) {
  return Bytes(ep.memory.begin() + long(offset), ep.memory.begin() + long(offset) + AXI_BYTES);
}

// Completions the device still holds for one request go out at once.
static void release_now(Sim &sim, Endpoint &ep, uint32_t transaction) {
  std::vector<std::pair<Bytes, bool>> moved;
  for (auto it = ep.tl_out.begin(); it != ep.tl_out.end();) {
    Tlp t = Tlp::unpack(it->second.first, false);
    bool completion = t.kind() == K_CPL || t.kind() == K_CPLD;
    if (completion && Endpoint::transaction(t) == transaction && it->first > sim.cycle) {
      moved.push_back(it->second);
      it = ep.tl_out.erase(it);
    } else {
      ++it;
    }
  }
  for (auto &entry : moved) ep.tl_out.emplace(sim.cycle, entry);
}

static void set_tag_mode(Sim &sim, int port, int bits) {
  Bridge &bridge = sim.ref->bridge[port];
  uint32_t control = uint32_t(((__builtin_ctz(bridge.mrrs) - 7) << 12) | ((__builtin_ctz(bridge.mps) - 7) << 5));
  if (bits > 5) control |= 0x0100;  // Extended Tag Field Enable
  cfg_write(sim, 0, port, 0, ROOT_PCIE_CAP + 0x08, control, 0x3);
  uint32_t control2 = cfg_read(sim, 0, port, 0, ROOT_PCIE_CAP + 0x28).data;
  control2 = bits == 10 ? (control2 | (1u << 12)) : (control2 & ~(1u << 12));
  cfg_write(sim, 0, port, 0, ROOT_PCIE_CAP + 0x28, control2, 0x3);
  bridge.ext_tag = bits > 5;
  bridge.tag10 = bits == 10;
}

// The partner holds its posted credits while 24 writes of 256 bytes queue
// behind them.
static void hold_credits(Sim &sim, const TagMode &mode) {
  sim.eps[mode.port]->return_credits = false;
  sim.ref->lossy[mode.port] = true;
  for (int i = 0; i < STALL_WRITES; i++)
    axi_write(sim, 0x30, port_mem_base(mode.port) + AREA_W + 0x100 * uint64_t(i), 4, 6, 1.0);
}

// The credits stay held until every write has its B and one more stall limit
// has passed, so that the last flush has emptied the posted queue and no
// write is left ahead of the reads at B.
static void return_credits(Sim &sim, const TagMode &mode) {
  sim.run_until([&] { return sim.cpu->idle(); }, STALL_SETTLE, strf("%s: writes behind the held credits answered", mode.name));
  sim.step(2 * STALL_CYCLES + 100);
  sim.eps[mode.port]->return_credits = true;
}

static void run_mode(Sim &sim, const TagMode &mode, Finding &finding) {
  const int port = mode.port;
  Endpoint &ep = *sim.eps[port];
  MacPort &mac = *sim.macs[port];
  const uint64_t base = port_mem_base(port);
  const uint16_t requester = uint16_t(sim.ref->root_bus << 8 | port << 3);
  regs_set_tx_stall(sim, port, STALL_US);
  regs_clear_status(sim, port);
  ep.regions = {{AREA_A, AREA_A + 0x1000, Behaviour::DELAY, mode.a_delay},
                {AREA_B, AREA_B + 0x1000, Behaviour::DELAY, mode.b_delay}};

  // reuse check at the device
  std::vector<uint32_t> held_a;
  std::vector<uint16_t> tags_a, tags_b;
  bool watching_b = false;
  auto prior = ep.on_request;
  ep.on_request = [&, prior](int p, const Tlp &tlp) {
    if (tlp.kind() == K_MRD && tlp.requester_id == requester) {
      uint32_t key = Endpoint::transaction(tlp);
      if (watching_b) {
        tags_b.push_back(tlp.tag);
        if (ep.tags_open.count(key)) {
          if (!finding.reuses++)
            finding.first_reuse = strf("%s: tag %03xh sent again for %llx while the device still held a flushed read with it; "
                                       "expected no reuse until its completion or one completion timeout",
                                       mode.name, tlp.tag, (unsigned long long)tlp.addr);
          if (mode.one_at_a_time) release_now(sim, ep, key);
        }
      } else {
        tags_a.push_back(tlp.tag);
        held_a.push_back(key);
      }
    }
    if (prior) prior(p, tlp);
  };

  // reads at A, held by the device
  std::vector<std::shared_ptr<AxiTxn>> reads_a;
  for (int i = 0; i < mode.held_reads; i++) {
    auto txn = std::make_shared<AxiTxn>();
    txn->id = uint8_t(0x20 + i);
    txn->addr = base + AREA_A + AXI_BYTES * uint64_t(i);
    txn->forced = int(Outcome::UR);
    sim.cpu->submit(txn);
    reads_a.push_back(txn);
  }
  sim.run_until([&] { return int(held_a.size()) == mode.held_reads; }, 4000, strf("%s: reads at A at the device", mode.name));
  sim.step(100);

  // posted credits held until the stall flushes
  uint64_t downs = mac.downs;
  uint64_t stall_start = sim.cycle;
  hold_credits(sim, mode);
  auto answered = [&] {
    for (auto &txn : reads_a)
      if (txn->resp.empty()) return false;
    return true;
  };
  sim.run_until(answered, 20 * STALL_CYCLES, strf("%s: reads at A answered by the stall flush", mode.name));
  uint64_t flush_cycle = sim.cycle;
  int still_held = 0;
  for (uint32_t key : held_a) still_held += ep.tags_open.count(key) ? 1 : 0;
  if (still_held != mode.held_reads)
    fail(strf("testbench: %s: only %d of %d reads at A still held by the device at the flush", mode.name, still_held, mode.held_reads));
  return_credits(sim, mode);
  uint32_t unc = regs_unc_status(sim, port);
  sim.check(unc & TDY_RC_UNC_TX_STALL, strf("%s: transmit stall not logged (UNC_STATUS %08x)", mode.name, unc));
  sim.check(mac.up() && mac.downs == downs && ep.dl_state == 3, strf("%s: link went down at the stall flush", mode.name));
  sim.note(strf("%s: reads at A answered %llu cycles after the writes began, %d still held by the device", mode.name,
                (unsigned long long)(flush_cycle - stall_start), still_held));

  // reads at B
  sim.step(50);
  watching_b = true;
  // A single read at A starts at offset 0, and the reads at B that follow it
  // one at a time keep address[6:0] at 0, so a completion of A fits them.
  auto read_b = [&](int i) {
    uint64_t offset = AREA_B + (mode.one_at_a_time ? 2 : 1) * AXI_BYTES * uint64_t(i);
    auto txn = std::make_shared<AxiTxn>();
    txn->id = uint8_t(0x28 + (mode.one_at_a_time ? 0 : i));
    txn->addr = base + offset;
    txn->forced = int(Outcome::OK_OR_SLVERR);
    txn->done = [&, i, offset](const AxiTxn &t, const std::vector<Bytes> &data, const std::vector<int> &resp) {
      if (resp[0] != OKAY) return;
      if (data[0] == device_line(ep, offset)) return;
      std::string whose = "data of no read";
      for (int j = 0; j < mode.held_reads; j++)
        if (data[0] == device_line(ep, AREA_A + AXI_BYTES * uint64_t(j))) whose = strf("the data of A line %d", j);
      if (!finding.foreign_data++)
        finding.first_data = strf("%s: read of B line %d (addr %llx) got OKAY with %s; expected the data of B or an error response",
                                  mode.name, i, (unsigned long long)t.addr, whose.c_str());
    };
    sim.cpu->submit(txn);
    return txn;
  };
  if (mode.one_at_a_time) {
    for (int i = 0; i < mode.b_reads; i++) {
      auto txn = read_b(i);
      sim.run_until([&] { return !txn->resp.empty(); }, mode.b_delay + 8000, strf("%s: read %d at B answered", mode.name, i));
    }
  } else {
    for (int i = 0; i < mode.b_reads; i++) read_b(i);
    wait_idle(sim, mode.b_delay + 8000);
  }

  // late completions of A reach the block, then the port is left clean
  sim.run_until([&] { return ep.tags_open.empty(); }, mode.a_delay + STALL_SETTLE,
                strf("%s: device to send every completion", mode.name));
  sim.step(500);
  wait_idle(sim, 4000);
  unc = regs_unc_status(sim, port);
  sim.check(!(unc & ~(TDY_RC_UNC_UNEXPECTED_CPL | TDY_RC_UNC_TX_STALL)), strf("%s: UNC_STATUS %08x", mode.name, unc));
  std::string list_a, list_b;
  for (uint16_t tag : tags_a) list_a += strf(" %03xh", tag);
  for (uint16_t tag : tags_b) list_b += strf(" %03xh", tag);
  sim.note(strf("%s: tags of A%s, of B%s; UNC_STATUS %08x", mode.name, list_a.c_str(), list_b.c_str(), unc));
  ep.on_request = prior;
  ep.regions.clear();
  regs_clear_status(sim, port);
}

static void stall_flush_tags(Sim &sim) {
  const TagMode modes[] = {
      {"5-bit tags", 5, 0, 4, 2500, 2000, 4, false},
      {"8-bit tags", 8, 1, 1, 12000, 300, 6, true},
      {"10-bit tags", 10, 2, 1, 12000, 300, 14, true},
  };
  for (const TagMode &mode : modes) {
    sim.eps[mode.port]->finite_credits = true;
    sim.eps[mode.port]->advertise[FC_P] = {PARTNER_P_HEADERS, 64};
  }
  setup_fabric(sim);
  sim.tick_period = STALL_TICK;
  Finding finding;
  for (const TagMode &mode : modes) {
    set_tag_mode(sim, mode.port, mode.tag_bits);
    run_mode(sim, mode, finding);
  }
  if (finding.reuses || finding.foreign_data) {
    std::string first = finding.first_reuse.empty() ? finding.first_data
                        : finding.first_data.empty() ? finding.first_reuse
                                                     : finding.first_reuse + ". " + finding.first_data;
    fail(strf("%s (%d tags reused, %d reads with foreign data)", first.c_str(), finding.reuses, finding.foreign_data));
  }
}

static RegisterTest reg_stall_flush_tags("stall_flush_tags", stall_flush_tags);

// THREE STALL FLUSHES IN A ROW
// Port 0 runs with 5-bit tags. In each of three rounds eight reads are held
// by the device, a posted stall flushes them with the link up, and reads of
// another area follow while the device still holds the flushed ones, which
// it answers late but within the quarantine. The third round runs with CTO
// DISABLE set. Once the last quarantine has ended the port must again carry
// 32 reads at the device at once, the whole 5-bit tag space, and every read
// of the test is answered once.

constexpr int REPEAT_PORT = 0;
constexpr int REPEAT_ROUNDS = 3;
constexpr int REPEAT_HELD = 8;            // reads flushed per round
constexpr int REPEAT_FOLLOW = 6;          // reads right after each flush
constexpr uint32_t REPEAT_CTO_US = 3000;  // 12,000 cycles at the stall test's tick
constexpr uint64_t REPEAT_CTO_CYCLES = REPEAT_CTO_US * STALL_TICK;
constexpr uint64_t REPEAT_LATE = 5000;    // device delay of the flushed reads, inside the quarantine
constexpr uint64_t REPEAT_FOLLOW_DELAY = 300;
constexpr uint64_t REPEAT_DEEP_DELAY = 3000;
constexpr int REPEAT_DEEP_READS = 40;
constexpr int TAGS_5BIT = 32;
constexpr uint64_t AREA_HELD = 0x50000;    // one 4 KB page per round
constexpr uint64_t AREA_FOLLOW = 0x58000;
constexpr uint64_t AREA_DEEP = 0x5C000;
// The scan visits every entry within 64 cycles and frees a quarantined entry
// once its interval has passed, so a margin of 1,000 cycles covers the scan
// and the answer path.
constexpr uint64_t QUARANTINE_MARGIN = 1000;

namespace {

struct DeepWatch {
  bool on = false;
  int open_max = 0;
};

struct ReadCount {
  bool expect_okay = true;
  int answers = 0;
  int okay = 0;
  bool own_data = true;
  std::string seen;
};

}  // namespace

static void stall_flush_repeat(Sim &sim) {
  watchdog(sim, 600000);
  const int port = REPEAT_PORT;
  Endpoint &ep = *sim.eps[port];
  MacPort &mac = *sim.macs[port];
  ep.finite_credits = true;
  ep.advertise[FC_P] = {PARTNER_P_HEADERS, 64};
  setup_fabric(sim);
  sim.tick_period = STALL_TICK;
  set_tag_mode(sim, port, 5);
  regs_set_cto(sim, port, REPEAT_CTO_US);
  regs_set_tx_stall(sim, port, STALL_US);
  regs_clear_status(sim, port);
  const uint64_t base = port_mem_base(port);
  const uint16_t requester = uint16_t(sim.ref->root_bus << 8 | port << 3);
  const TagMode mode = {"5-bit tags, repeated", 5, port, REPEAT_HELD, REPEAT_LATE, REPEAT_FOLLOW_DELAY, REPEAT_FOLLOW, false};

  ep.regions.clear();
  for (int r = 0; r < REPEAT_ROUNDS; r++) {
    uint64_t lo = AREA_HELD + 0x1000 * uint64_t(r);
    ep.regions.push_back({lo, lo + 0x1000, Behaviour::DELAY, REPEAT_LATE});
  }
  ep.regions.push_back({AREA_FOLLOW, AREA_FOLLOW + 0x4000, Behaviour::DELAY, REPEAT_FOLLOW_DELAY});
  ep.regions.push_back({AREA_DEEP, AREA_DEEP + 0x1000, Behaviour::DELAY, REPEAT_DEEP_DELAY});

  // every read the port sends, and the flushed ones the device still holds
  std::set<uint32_t> held;
  std::vector<uint16_t> tags_seen;
  int reuses = 0;
  std::string first_reuse;
  auto deep = std::make_shared<DeepWatch>();
  auto prior = ep.on_request;
  ep.on_request = [&, prior](int p, const Tlp &tlp) {
    if (tlp.kind() == K_MRD && tlp.requester_id == requester) {
      tags_seen.push_back(tlp.tag);
      uint64_t offset = tlp.addr - ep.bar0();
      uint32_t key = Endpoint::transaction(tlp);
      if (held.count(key) && ep.tags_open.count(key) && !reuses++)
        first_reuse = strf("tag %02xh sent again for offset %llxh at cycle %llu while the device still held a flushed read "
                           "with it",
                           tlp.tag, (unsigned long long)offset, (unsigned long long)sim.cycle);
      if (offset >= AREA_HELD && offset < AREA_FOLLOW) held.insert(key);
    }
    if (prior) prior(p, tlp);
  };
  Endpoint *device = &ep;
  sim.monitors.push_back([deep, device, requester] {
    if (!deep->on) return;
    int open = 0;
    for (auto &entry : device->tags_open)
      if ((entry.first >> 10) == requester) open++;
    deep->open_max = std::max(deep->open_max, open);
  });

  std::vector<std::unique_ptr<ReadCount>> counts;
  auto read_line = [&](uint8_t id, uint64_t offset, int forced) {
    auto txn = std::make_shared<AxiTxn>();
    txn->id = id;
    txn->addr = base + offset;
    txn->forced = forced;
    counts.emplace_back(new ReadCount);
    ReadCount *count = counts.back().get();
    count->expect_okay = forced != int(Outcome::UR);
    txn->done = [&ep, count, offset](const AxiTxn &, const std::vector<Bytes> &data, const std::vector<int> &resp) {
      count->answers++;
      if (resp[0] != OKAY) return;
      count->okay++;
      if (data[0] == device_line(ep, offset)) return;
      count->own_data = false;
      std::string whose = "data of no read";
      for (uint64_t o = AREA_HELD; o < AREA_FOLLOW; o += AXI_BYTES)
        if (data[0] == device_line(ep, o)) whose = strf("the data of flushed line %llxh", (unsigned long long)o);
      count->seen = whose;
    };
    sim.cpu->submit(txn);
    return txn;
  };

  std::vector<std::string> problems;
  uint64_t follow_offset = AREA_FOLLOW;
  uint64_t last_flush = 0;
  for (int r = 0; r < REPEAT_ROUNDS; r++) {
    // The last round runs with completion timeouts disabled, which must not
    // keep its tags in quarantine.
    if (r == REPEAT_ROUNDS - 1)
      sim.apb->write(uint16_t(TDY_RC_PORT_REG(port, TDY_RC_PORT_CTO)), REPEAT_CTO_US | TDY_RC_PORT_CTO_DISABLE_MASK);

    // reads held by the device
    size_t held_before = held.size();
    std::set<uint32_t> before(held);
    std::vector<std::shared_ptr<AxiTxn>> flushed;
    for (int i = 0; i < REPEAT_HELD; i++)
      flushed.push_back(read_line(uint8_t(0x20 + i), AREA_HELD + 0x1000 * uint64_t(r) + AXI_BYTES * uint64_t(i),
                                  int(Outcome::UR)));
    sim.run_until([&] { return held.size() == held_before + REPEAT_HELD; }, 4000, strf("round %d: held reads at the device", r));
    sim.step(100);

    // posted credits held until the stall flushes
    uint64_t downs = mac.downs;
    hold_credits(sim, mode);
    auto answered = [&] {
      for (auto &txn : flushed)
        if (txn->resp.empty()) return false;
      return true;
    };
    sim.run_until(answered, 20 * STALL_CYCLES, strf("round %d: held reads answered by the stall flush", r));
    last_flush = sim.cycle;
    int still_held = 0;
    for (uint32_t key : held) still_held += !before.count(key) && ep.tags_open.count(key) ? 1 : 0;
    if (still_held != REPEAT_HELD)
      fail(strf("testbench: round %d: %d reads still held by the device at the flush, expected %d", r, still_held,
                REPEAT_HELD));
    return_credits(sim, mode);
    uint32_t unc = regs_unc_status(sim, port);
    sim.check(unc & TDY_RC_UNC_TX_STALL, strf("round %d: transmit stall not logged (UNC_STATUS %08x)", r, unc));
    sim.check(mac.up() && mac.downs == downs && ep.dl_state == 3, strf("round %d: link went down at the stall flush", r));
    sim.note(strf("round %d: flush at %llu, %d flushed reads held by the device", r, (unsigned long long)last_flush, still_held));

    // reads right after the flush
    for (int i = 0; i < REPEAT_FOLLOW; i++) {
      read_line(uint8_t(0x30 + i), follow_offset, int(Outcome::BY_TEST));
      follow_offset += AXI_BYTES;
    }
    wait_idle(sim, REPEAT_FOLLOW_DELAY + 8000);
  }

  // more reads while the device sends its late completions
  auto late_left = [&] {
    for (uint32_t key : held)
      if (ep.tags_open.count(key)) return true;
    return false;
  };
  uint64_t late_start = sim.cycle;
  while (late_left()) {
    if (sim.cycle - late_start > REPEAT_LATE + STALL_SETTLE) fail("device to send its late completions");
    if (sim.cpu->outstanding() < 8 && follow_offset + AXI_BYTES <= AREA_FOLLOW + 0x4000) {
      read_line(uint8_t(0x30 + (follow_offset / AXI_BYTES) % 8), follow_offset, int(Outcome::BY_TEST));
      follow_offset += AXI_BYTES;
    }
    sim.step(40);
  }
  wait_idle(sim, REPEAT_FOLLOW_DELAY + 8000);

  // after the last quarantine
  uint64_t free_at = last_flush + REPEAT_CTO_CYCLES + QUARANTINE_MARGIN;
  if (sim.cycle < free_at) sim.step(free_at - sim.cycle);
  regs_set_tx_stall(sim, port, 0);
  uint32_t unc = regs_unc_status(sim, port);
  sim.check(!(unc & ~(TDY_RC_UNC_UNEXPECTED_CPL | TDY_RC_UNC_TX_STALL)), strf("UNC_STATUS %08x after the rounds", unc));
  sim.note(strf("UNC_STATUS %08x after the rounds", unc));
  regs_clear_status(sim, port);
  size_t tags_before = tags_seen.size();
  deep->on = true;
  for (int i = 0; i < REPEAT_DEEP_READS; i++)
    axi_read(sim, uint8_t(0x40 + i % 8), base + AREA_DEEP + AXI_BYTES * uint64_t(i), 1, 6);
  wait_idle(sim, 4 * REPEAT_DEEP_DELAY + 20000);
  deep->on = false;
  int open_max = deep->open_max;
  std::set<uint16_t> deep_tags(tags_seen.begin() + long(tags_before), tags_seen.end());
  std::string tag_list;
  for (uint16_t tag : deep_tags) tag_list += strf(" %02xh", tag);
  sim.note(strf("%d reads after the quarantine: at most %d at the device at once, tags%s", REPEAT_DEEP_READS, open_max,
                tag_list.c_str()));
  if (open_max != TAGS_5BIT)
    problems.push_back(strf("after three stall flushes (the last with CTO DISABLE set) and the end of their quarantine, at "
                            "most %d reads at the device at once with %zu distinct tags, expected %d (every 5-bit tag)",
                            open_max, deep_tags.size(), TAGS_5BIT));

  // one answer each, and never the data of another read
  int wrong = 0, unanswered = 0, failed = 0;
  std::string first_wrong;
  for (auto &count : counts) {
    if (count->answers != 1) unanswered++;
    if (!count->own_data && !wrong++) first_wrong = count->seen;
  }
  if (reuses) problems.push_back(strf("%d reads reused a tag of a flushed read the device still held, the first: %s", reuses,
                                     first_reuse.c_str()));
  if (unanswered) problems.push_back(strf("%d reads not answered exactly once", unanswered));
  if (wrong) problems.push_back(strf("%d reads answered OKAY with foreign data, the first with %s", wrong, first_wrong.c_str()));
  for (auto &count : counts)
    if (count->expect_okay && count->answers == 1 && count->okay == 0) failed++;
  int follow_total = int(counts.size());
  if (failed > 0) problems.push_back(strf("%d reads that followed a flush got an error response, expected OKAY", failed));
  sim.note(strf("%d reads tracked by the test, %zu MRd sent", follow_total, tags_seen.size()));
  unc = regs_unc_status(sim, port);
  sim.check(unc == 0, strf("UNC_STATUS %08x after the reads of the quarantine's end", unc));
  regs_set_cto(sim, port, REPEAT_CTO_US);
  ep.on_request = prior;
  ep.regions.clear();
  if (!problems.empty()) {
    std::string all;
    for (const std::string &p : problems) all += (all.empty() ? "" : "; ") + p;
    fail(all);
  }
}

static RegisterTest reg_stall_flush_repeat("stall_flush_repeat", stall_flush_repeat);

}  // namespace tdy
