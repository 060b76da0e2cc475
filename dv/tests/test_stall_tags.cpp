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

}  // namespace tdy
