#include <deque>
#include <map>

#include "tb.h"
#include "tdy_rc_regs.h"

namespace tdy {

constexpr uint64_t READ_AREA = 0x800000;  // offset of the read-only half of a port's host area
constexpr double LINK_CAPACITY = 24.6;     // TLP bytes per cycle of a x4 Gen4 link
constexpr uint64_t IO_WINDOW = 0x380000000ull;
constexpr uint32_t IO_BASE = 0x1000;  // port p decodes 4 KB from IO_BASE + 1000h x p
constexpr uint32_t GEN_EN = TDY_RC_PORT_ECRC_CTL_GEN_EN;

static void finish(Sim &sim, uint64_t timeout = 40000) {
  wait_dma_idle(sim, timeout);
  wait_idle(sim, timeout);
  sim.run_until([&] { return sim.ref->writes_drained(); }, timeout, "CPU writes to reach the endpoints");
  sim.dma->check_memory();
}

// Every TLP the block sends must have TD set (or clear), and every digest
// must be good, which the endpoints check on receipt.
static void expect_digests(Sim &sim, int expect) {
  for (auto &ep : sim.eps) ep->ecrc_expect = expect;
}

static uint64_t digests_seen(Sim &sim) {
  uint64_t total = 0;
  for (auto &ep : sim.eps) total += ep->digests_seen;
  return total;
}

static uint64_t digests_absent(Sim &sim) {
  uint64_t total = 0;
  for (auto &ep : sim.eps) total += ep->digests_absent;
  return total;
}

static void crc_self_check(Sim &sim) {
  sim.check(crc32_check_value() == 0xCBF43926u, strf("CRC-32 check value %08x", crc32_check_value()));

  // The ECRC of a TLP equals the CRC of its bytes with the variant bits set,
  // so flipping Type bit 0 or EP must leave it unchanged.
  Bytes tlp = random_bytes(sim, 64);
  tlp[0] = 0x40;  // MWr, 3 DW
  tlp[2] = 0x00;
  Bytes variant = tlp;
  variant[0] |= 0x01;
  variant[2] |= 0x40;
  sim.check(ecrc32(tlp.data(), tlp.size()) == ecrc32(variant.data(), variant.size()), "ECRC depends on a variant bit");
  Bytes other = tlp;
  other[5] ^= 0x01;
  sim.check(ecrc32(tlp.data(), tlp.size()) != ecrc32(other.data(), other.size()), "ECRC misses a header bit");
  Bytes sealed = tlp;
  ecrc_append(sealed);
  sim.check(ecrc_good(sealed) && (sealed[2] & 0x80), "appended digest does not check");
  Bytes broken = tlp;
  ecrc_append(broken, true);
  sim.check(!ecrc_good(broken), "corrupted digest checks");
}

// RECEIVED DIGESTS

// Ports 0 and 1 send posted writes and reads with good and corrupted digests,
// port 2 completes CPU reads with good and corrupted digests, and port 3
// sends every TLP with a good digest. Where ECRC is built a corrupted digest
// logs UNC_ECRC, the write is dropped, the read gets UR and the completion
// ends its CPU read with SLVERR. Without ECRC the digest is ignored.
static void ecrc_rx(Sim &sim) {
  crc_self_check(sim);
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) {
    regs_clear_status(sim, p);
    regs_check_error_bit(sim, p, TDY_RC_UNC_ECRC, "ECRC");
  }
  if (!sim.full_build) expect_digests(sim, 0);
  bool checked = sim.full_build;
  DmaAttr good, bad;
  good.digest = true;
  bad.digest = bad.bad_digest = true;

  // port 0: posted writes
  Endpoint &ep0 = *sim.eps[0];
  ep0.dma_write(host_pcie(0, 0x000), random_bytes(sim, 64), good);
  ep0.dma_write(host_pcie(0, 0x104), random_bytes(sim, 100), bad);
  ep0.dma_write(host_pcie(0, 0x200), random_bytes(sim, 128), good);
  ep0.dma_write(host_pcie(0, 0x300), random_bytes(sim, 64));
  ep0.dma_write(host_pcie(0, 0x1000), random_bytes(sim, 4), bad);
  ep0.dma_write(host_pcie(0, 0x1040), random_bytes(sim, 32), good);
  DmaAttr poisoned = good;  // EP is a variant bit, so the digest stays good
  poisoned.poisoned = true;
  ep0.dma_write(host_pcie(0, 0x1080), random_bytes(sim, 48), poisoned);

  // port 1: reads, then a write behind them
  Endpoint &ep1 = *sim.eps[1];
  ep1.dma_read(host_pcie(1, READ_AREA), 256, good);
  ep1.dma_read(host_pcie(1, READ_AREA + 0x404), 60, bad);
  ep1.dma_read(host_pcie(1, READ_AREA + 0x800), 128, good);
  ep1.dma_read(host_pcie(1, READ_AREA + 0xC00), 512, bad);
  ep1.dma_read(host_pcie(1, READ_AREA + 0x1000), 32);
  ep1.dma_write(host_pcie(1, 0x40), random_bytes(sim, 64), good);

  // port 1: one DW more than Length says, without and with a good digest over
  // every DW, both malformed
  for (bool digest : {false, true}) {
    Tlp longer;
    longer.fmt = 3;
    longer.length = 8;
    longer.first_be = longer.last_be = 0xF;
    longer.addr = host_pcie(1, digest ? 0x140 : 0x100);
    longer.requester_id = ep1.dma_requester_id(DmaAttr());
    longer.payload = random_bytes(sim, 36);
    Bytes bytes = longer.pack();
    if (digest) ecrc_append(bytes);
    ep1.tl_out.emplace(sim.cycle, std::make_pair(bytes, false));
  }

  // port 2: completions of CPU reads, the first corrupted one logged
  Endpoint &ep2 = *sim.eps[2];
  ep2.ecrc_send = true;
  ep2.regions = {{0x2000, 0x3000, Behaviour::BAD_ECRC, 0}};
  Bytes bad_cpl_header;
  uint64_t bad_cpls = 0, good_cpls = 0;
  auto inbound = ep2.on_sent;
  ep2.on_sent = [&](int port, const Bytes &tlp) {
    Tlp t = Tlp::unpack(tlp, false);
    if (t.kind() == K_CPL || t.kind() == K_CPLD) {
      bool intact = ecrc_good(tlp);
      (intact ? good_cpls : bad_cpls)++;
      if (!intact && bad_cpl_header.empty()) bad_cpl_header.assign(tlp.begin(), tlp.begin() + 12);
    }
    if (inbound) inbound(port, tlp);
  };
  uint64_t base2 = port_mem_base(2);
  axi_read(sim, 1, base2 + 0x1000, 4, 6);
  wait_idle(sim, 20000);
  axi_read(sim, 2, base2 + 0x2000, 1, 6);  // one split
  wait_idle(sim, 20000);
  axi_read(sim, 3, base2 + 0x1100, 2, 6);
  axi_read(sim, 4, base2 + 0x2100, 1, 6);
  axi_read(sim, 5, base2 + 0x1200, 8, 6);
  wait_idle(sim, 20000);

  // port 3: digests both ways, every TLP from the endpoint with a good one,
  // and a poisoned completion among them
  Endpoint &ep3 = *sim.eps[3];
  ep3.ecrc_send = true;
  sim.apb->write(uint16_t(TDY_RC_PORT_REG(3, TDY_RC_PORT_ECRC_CTL)), GEN_EN);
  ep3.ecrc_expect = checked ? 1 : 0;
  ep3.regions = {{0x3000, 0x4000, Behaviour::POISON, 0}};
  Bytes poisoned_cpl_header;
  auto inbound3 = ep3.on_sent;
  ep3.on_sent = [&](int port, const Bytes &tlp) {
    Tlp t = Tlp::unpack(tlp, false);
    if ((t.kind() == K_CPL || t.kind() == K_CPLD) && t.ep && poisoned_cpl_header.empty())
      poisoned_cpl_header.assign(tlp.begin(), tlp.begin() + 12);
    if (inbound3) inbound3(port, tlp);
  };
  axi_read(sim, 6, port_mem_base(3) + 0x3000, 1, 6);
  wait_idle(sim, 20000);
  for (int i = 0; i < 24; i++) {
    uint64_t offset = 0x2000 + 0x100 * uint64_t(i);
    ep3.dma_write(host_pcie(3, offset + sim.rand_range(0, 3)), random_bytes(sim, int(sim.rand_range(1, 124))));
    ep3.dma_read(host_pcie(3, READ_AREA + offset), int(sim.rand_range(1, 256)));
    axi_read(sim, uint8_t(8 + i % 4), port_mem_base(3) + 0x4000 + 0x200 * uint64_t(i), 2, 6);
    axi_write(sim, uint8_t(12 + i % 4), port_mem_base(3) + 0x8000 + 0x200 * uint64_t(i), 2, 6, 0.8);
  }
  finish(sim);

  // errors logged
  uint32_t unc2 = checked ? TDY_RC_UNC_ECRC : 0;
  sim.dma->unc_expected[2] = unc2;
  sim.dma->unc_expected[3] = TDY_RC_UNC_POISONED;
  for (int p = 0; p < NUM_PORTS; p++) sim.dma->check_errors(p);

  // pointer and header of the first bad and the first poisoned completion,
  // HDR_LOG3 zero
  if (checked) regs_check_first_error(sim, 2, TDY_RC_UNC_ECRC_SHIFT, bad_cpl_header);
  regs_check_first_error(sim, 3, TDY_RC_UNC_POISONED_SHIFT, poisoned_cpl_header);
  ep3.on_sent = inbound3;
  sim.check(sim.dma->unc_expected[0] == (unc2 | TDY_RC_UNC_POISONED) &&
                sim.dma->unc_expected[1] == (unc2 | TDY_RC_UNC_MALFORMED),
            "reference model: expected error bits");
  sim.check(bad_cpls == 2 && good_cpls >= 4, strf("port 2 sent %llu completions with a bad digest and %llu with a good one",
                                                  (unsigned long long)bad_cpls, (unsigned long long)good_cpls));
  sim.note(strf("%llu bursts and %llu completions checked, %llu TLPs from the block with a digest",
                (unsigned long long)sim.dma->bursts_checked, (unsigned long long)sim.dma->completions_checked,
                (unsigned long long)digests_seen(sim)));
}

static RegisterTest reg_ecrc_rx("ecrc_rx", ecrc_rx);

// GENERATED DIGESTS

static uint32_t gen_en(Sim &sim, int port) {
  return sim.apb->read(uint16_t(TDY_RC_PORT_REG(port, TDY_RC_PORT_ECRC_CTL))) & GEN_EN;
}

// Switches GEN_EN on every port while nothing is in flight, so that every
// TLP after the write is sent in the new form.
static void set_generation(Sim &sim, bool on) {
  wait_dma_idle(sim, 40000);
  wait_idle(sim, 40000);
  sim.step(500);
  expect_digests(sim, -1);
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.apb->write(uint16_t(TDY_RC_PORT_REG(p, TDY_RC_PORT_ECRC_CTL)), on ? GEN_EN : 0);
    uint32_t seen = gen_en(sim, p);
    uint32_t want = on && sim.full_build ? GEN_EN : 0;
    sim.check(seen == want, strf("port %d: GEN_EN reads %u after writing %d", p, seen, int(on)));
  }
  expect_digests(sim, on && sim.full_build ? 1 : 0);
}

// Counts what reaches the endpoints, by kind, while passing every TLP on to
// the reference models.
struct KindCount {
  std::map<std::string, uint64_t> seen;
  void add(const Tlp &t) {
    static const char *names[] = {"MRd", "MWr", "CfgRd0", "CfgWr0", "CfgRd1", "CfgWr1", "IORd", "IOWr", "Cpl", "CplD", "Msg", "?"};
    std::string name = names[t.kind()];
    if (t.kind() == K_MSG) name += strf(" %02x", message_code(t));
    seen[name]++;
  }
  std::string str() const {
    std::string out;
    for (auto &entry : seen) out += strf("%s%s %llu", out.empty() ? "" : ", ", entry.first.c_str(), (unsigned long long)entry.second);
    return out;
  }
};

static void hook_counts(Sim &sim, KindCount &count) {
  for (auto &ep : sim.eps) {
    auto request = ep->on_request;
    ep->on_request = [&count, request](int port, const Tlp &t) {
      count.add(t);
      // The reference model has no I/O requests, whose UR answer it predicts from the window.
      if (t.kind() == K_IORD || t.kind() == K_IOWR) return;
      if (request) request(port, t);
    };
    auto completion = ep->on_completion;
    ep->on_completion = [&count, completion](int port, const Tlp &t) {
      count.add(t);
      if (completion) completion(port, t);
    };
  }
}

// Every kind of TLP the block originates: memory, configuration (Type 0 and
// 1) and I/O requests of the CPU, completions of inbound reads with data and
// with UR, and PME_Turn_Off and Set_Slot_Power_Limit messages.
static void originate_all(Sim &sim) {
  for (int p = 0; p < NUM_PORTS; p++) {
    uint64_t base = port_mem_base(p);
    uint8_t id = uint8_t(0x10 + 4 * p);
    axi_write(sim, id, base + 0x3000 + sim.rand_range(0, 15), 3, 6, 0.9);
    axi_read(sim, uint8_t(id + 1), base + 0x4000, 4, 6);
    axi_write(sim, id, base + 0x5000, 8, 6, 1.0);
    axi_read(sim, uint8_t(id + 2), base + 0x6004, 1, 2);

    Endpoint &ep = *sim.eps[p];
    for (int i = 0; i < 4; i++) {
      ep.dma_read(host_pcie(p, READ_AREA + 0x1000 * uint64_t(i) + sim.rand_range(0, 63)), int(sim.rand_range(1, 512 - 63)));
      ep.dma_write(host_pcie(p, 0x1000 * uint64_t(i) + 0x80), random_bytes(sim, 200));
    }
    Tlp io;
    io.fmt = 0;
    io.type = 0x02;
    io.length = 1;
    io.first_be = 0xF;
    io.addr = 0x2000;
    io.requester_id = ep.dma_requester_id(DmaAttr());
    ep.dma_raw(io);
    ep.dma_read(HOST_PCIE_BASE + (1ull << 36), 64);  // no inbound window: UR
  }
  wait_idle(sim, 40000);

  for (int p = 0; p < NUM_PORTS; p++) {
    int bus = sim.ref->bridge[p].sec;
    cfg_read(sim, bus, 0, 0, 0x00);
    cfg_write(sim, bus, 0, 0, 0x04, 0x2, 0x3);
    cfg_read(sim, bus + 1, 0, 0, 0x00);  // Type 1, answered with UR by the endpoint
  }

  // I/O through the bridge I/O window of each port
  for (int p = 0; p < NUM_PORTS; p++) {
    uint64_t io = IO_WINDOW + IO_BASE + 0x1000 * uint64_t(p);
    axi_read(sim, 0x30, io + 0x10, 1, 2);
    wait_idle(sim, 20000);
    axi_write(sim, 0x31, io + 0x14, 1, 2, 1.0);
    wait_idle(sim, 20000);
  }

  // messages
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.apb->write(uint16_t(TDY_RC_PORT_REG(p, TDY_RC_PORT_PM_CTL)), TDY_RC_PORT_PM_CTL_TURN_OFF_MASK);
    if (sim.full_build) cfg_write(sim, 0, p, 0, ROOT_PCIE_CAP + 0x14, 0x19u << 7, 0xF);  // Slot Capabilities
  }
  wait_dma_idle(sim, 40000);
  wait_idle(sim, 40000);
  sim.step(2000);
}

static void open_io_window(Sim &sim) {
  Window io;
  io.type = TDY_RC_WIN_TYPE_IO;
  io.base = IO_WINDOW;
  io.size_log2 = 16;
  regs_set_window(sim, 2, io);
  for (int p = 0; p < NUM_PORTS; p++) {
    uint32_t base = IO_BASE + 0x1000 * uint32_t(p);
    cfg_write(sim, 0, p, 0, 0x1C, ((base >> 8) & 0xF0) | (base & 0xF000), 0x3);  // base and limit of one 4 KB page
    cfg_write(sim, 0, p, 0, 0x30, 0);
    cfg_write(sim, 0, p, 0, 0x04, 0x7, 0x3);
  }
}

static void check_kinds(Sim &sim, const KindCount &count) {
  std::vector<std::string> wanted = {"MRd", "MWr", "CfgRd0", "CfgWr0", "CfgRd1", "IORd", "IOWr", "Cpl", "CplD",
                                     strf("Msg %02x", MSG_PME_TURN_OFF)};
  if (sim.full_build) wanted.push_back("Msg 50");
  for (const std::string &name : wanted)
    sim.check(count.seen.count(name) && count.seen.at(name) > 0, strf("no %s reached an endpoint", name.c_str()));
  sim.note("TLPs at the endpoints: " + count.str());
}

// The read workload of dma_rd_tput with digests on: MPS 256, 512-byte reads,
// 300-cycle read latency and 64 reads open per port.
static void read_throughput(Sim &sim) {
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, 256);
  sim.mem->set_latency(200, 300);
  sim.mem->set_backpressure(1.0, 0);
  for (auto &ep : sim.eps) ep->dma_tag_limit = 64;
  uint64_t next[NUM_PORTS] = {};
  sim.monitors.push_back([&] {
    for (int p = 0; p < NUM_PORTS; p++) {
      if (sim.eps[p]->dma_reads_open() >= 64) continue;
      if (sim.eps[p]->dma_read(host_pcie(p, READ_AREA + next[p] % 0x400000), 512) >= 0) next[p] += 512;
    }
  });
  const uint64_t warmup = 2000, window = 4000;
  sim.step(warmup);
  uint64_t wire[NUM_PORTS], digests[NUM_PORTS];
  for (int p = 0; p < NUM_PORTS; p++) {
    wire[p] = sim.macs[p]->tx_tlp_bytes;
    digests[p] = sim.eps[p]->digests_seen;
  }
  sim.step(window);
  for (int p = 0; p < NUM_PORTS; p++) {
    double rate = double(sim.macs[p]->tx_tlp_bytes - wire[p]) / double(window);
    uint64_t with_digest = sim.eps[p]->digests_seen - digests[p];
    sim.note(strf("512-byte MemRd with ECRC port %d: %.2f TLP bytes per cycle from the block, %.1f %% of link capacity, "
                  "%llu TLPs with a digest",
                  p, rate, 100.0 * rate / LINK_CAPACITY, (unsigned long long)with_digest));
    sim.check(rate / LINK_CAPACITY >= 0.85, strf("port %d: %.1f %% is below 85 %%", p, 100.0 * rate / LINK_CAPACITY));
  }
  sim.monitors.clear();
}

// GEN_EN of one port in turn flips every few hundred cycles while CPU and
// inbound traffic runs on every port. Each TLP must leave whole in one form,
// so the endpoints accept TD either way and check the digest and the size.
static void toggle_under_traffic(Sim &sim, uint64_t cycles) {
  set_generation(sim, false);
  expect_digests(sim, -1);
  uint64_t seen = digests_seen(sim), absent = digests_absent(sim);
  uint64_t serial = 0;
  std::deque<std::shared_ptr<AxiTxn>> open;
  auto answered = [](const std::shared_ptr<AxiTxn> &t) {
    return !t->resp.empty() && (t->write || t->rdata.size() == size_t(t->len) + 1);
  };
  sim.monitors.push_back([&] {
    int p = int(serial % NUM_PORTS);
    while (!open.empty() && answered(open.front())) open.pop_front();
    if (open.size() < 24) {
      uint64_t slot = (serial / NUM_PORTS) % 128;
      if (serial % 2)
        open.push_back(axi_write(sim, uint8_t(0x20 + p), port_mem_base(p) + 0x20000 + 0x200 * slot, 4, 6, 0.8));
      else
        open.push_back(axi_read(sim, uint8_t(0x28 + p), port_mem_base(p) + 0x40000 + 0x200 * slot, 4, 6));
      serial++;
    }
    Endpoint &ep = *sim.eps[p];
    if (ep.dma_reads_open() < 16 && ep.tl_out.size() < 8)
      ep.dma_read(host_pcie(p, READ_AREA + 0x200 * (serial % 64) + sim.rand_range(0, 7)), int(sim.rand_range(1, 500)));
  });
  uint64_t end = sim.cycle + cycles;
  bool on[NUM_PORTS] = {};
  int flips = 0;
  while (sim.cycle < end) {
    sim.step(sim.rand_range(50, 400));
    int p = int(sim.rand_range(0, NUM_PORTS - 1));
    on[p] = !on[p];
    sim.apb->write(uint16_t(TDY_RC_PORT_REG(p, TDY_RC_PORT_ECRC_CTL)), on[p] ? GEN_EN : 0);
    flips++;
  }
  sim.monitors.clear();
  finish(sim);
  set_generation(sim, false);
  uint64_t with = digests_seen(sim) - seen, without = digests_absent(sim) - absent;
  sim.note(strf("%d flips of GEN_EN under traffic: %llu TLPs with a digest, %llu without", flips,
                (unsigned long long)with, (unsigned long long)without));
  if (sim.full_build)
    sim.check(with > 100 && without > 100, "toggling GEN_EN did not give both forms");
  else
    sim.check(with == 0, "a TLP with a digest in the reduced build");
}

// GEN_EN on ports 1 and 3 only
static void per_port(Sim &sim) {
  set_generation(sim, false);
  for (int p = 1; p < NUM_PORTS; p += 2) {
    sim.apb->write(uint16_t(TDY_RC_PORT_REG(p, TDY_RC_PORT_ECRC_CTL)), GEN_EN);
    sim.eps[p]->ecrc_expect = sim.full_build ? 1 : 0;
  }
  uint64_t seen[NUM_PORTS];
  for (int p = 0; p < NUM_PORTS; p++) seen[p] = sim.eps[p]->digests_seen;
  originate_all(sim);
  for (int p = 0; p < NUM_PORTS; p++) {
    bool want = sim.full_build && p % 2;
    sim.check((sim.eps[p]->digests_seen > seen[p]) == want,
              strf("port %d: %llu TLPs with a digest while GEN_EN is %d", p,
                   (unsigned long long)(sim.eps[p]->digests_seen - seen[p]), p % 2));
  }
}

static void ecrc_gen(Sim &sim) {
  setup_dma(sim);
  open_io_window(sim);
  KindCount off, on, off_again;
  for (int p = 0; p < NUM_PORTS; p++) sim.check(gen_en(sim, p) == 0, strf("port %d: GEN_EN set after reset", p));

  // generation off after reset
  expect_digests(sim, 0);
  hook_counts(sim, off);
  originate_all(sim);
  check_kinds(sim, off);
  sim.check(digests_seen(sim) == 0, "a TLP with a digest while GEN_EN is 0");

  // generation on, then the read throughput
  set_generation(sim, true);
  hook_counts(sim, on);
  uint64_t absent = digests_absent(sim);
  originate_all(sim);
  check_kinds(sim, on);
  uint64_t seen = digests_seen(sim);
  sim.note(strf("%llu TLPs with a digest, %llu without", (unsigned long long)seen,
                (unsigned long long)(digests_absent(sim) - absent)));
  if (sim.full_build) sim.check(seen > 0, "no TLP with a digest while GEN_EN is 1");
  read_throughput(sim);
  finish(sim);

  per_port(sim);
  toggle_under_traffic(sim, 12000);

  // off again
  set_generation(sim, false);
  uint64_t before = digests_seen(sim);
  hook_counts(sim, off_again);
  originate_all(sim);
  sim.check(digests_seen(sim) == before, "a TLP with a digest after GEN_EN was cleared");
  finish(sim);
}

static RegisterTest reg_ecrc_gen("ecrc_gen", ecrc_gen);

// DIGESTS ACROSS REPLAYS

// GEN_EN is set on every port and every endpoint TLP carries a digest, while
// the links corrupt TLPs both ways, drop DLLPs and nullify endpoint TLPs. A
// replayed TLP must carry the digest of its first transmission, and a TLP
// replayed by the endpoint must pass the block's check.
static void ecrc_replay(Sim &sim) {
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) {
    regs_clear_status(sim, p);
    sim.apb->write(uint16_t(TDY_RC_PORT_REG(p, TDY_RC_PORT_ECRC_CTL)), GEN_EN);
    uint32_t want = sim.full_build ? GEN_EN : 0;
    sim.check(gen_en(sim, p) == want, strf("port %d: GEN_EN reads %u after writing 1, expected %u", p, gen_en(sim, p), want));
    sim.eps[p]->ecrc_send = true;
    sim.macs[p]->cfg.tx_corrupt_rate = 1.0 / 100;
    sim.macs[p]->cfg.rx_corrupt_rate = 1.0 / 100;
    sim.macs[p]->cfg.dllp_drop_rate = 0.02;
    sim.eps[p]->nullify_rate = 1.0 / 200;
  }
  expect_digests(sim, sim.full_build ? 1 : 0);

  uint64_t serial = 0;
  std::deque<std::shared_ptr<AxiTxn>> open;
  auto answered = [](const std::shared_ptr<AxiTxn> &t) {
    return !t->resp.empty() && (t->write || t->rdata.size() == size_t(t->len) + 1);
  };
  sim.monitors.push_back([&] {
    int p = int(serial % NUM_PORTS);
    while (!open.empty() && answered(open.front())) open.pop_front();
    if (open.size() < 16) {
      uint64_t slot = (serial / NUM_PORTS) % 128;
      if (serial % 2)
        open.push_back(axi_write(sim, uint8_t(0x20 + p), port_mem_base(p) + 0x20000 + 0x200 * slot, 2, 6, 0.9));
      else
        open.push_back(axi_read(sim, uint8_t(0x28 + p), port_mem_base(p) + 0x40000 + 0x200 * slot, 2, 6));
      serial++;
    }
    Endpoint &ep = *sim.eps[p];
    if (ep.tl_out.size() < 4) {
      uint64_t offset = 0x200 * (serial % 64);
      if (serial % 3)
        ep.dma_write(host_pcie(p, 0x10000 + offset + sim.rand_range(0, 3)), random_bytes(sim, int(sim.rand_range(1, 250))));
      else if (ep.dma_reads_open() < 16)
        ep.dma_read(host_pcie(p, READ_AREA + offset + sim.rand_range(0, 7)), int(sim.rand_range(1, 500)));
    }
  });
  sim.step(15000);
  sim.monitors.clear();
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.macs[p]->cfg.tx_corrupt_rate = sim.macs[p]->cfg.rx_corrupt_rate = sim.macs[p]->cfg.dllp_drop_rate = 0;
    sim.eps[p]->nullify_rate = 0;
  }
  finish(sim);
  for (int p = 0; p < NUM_PORTS; p++) sim.dma->check_errors(p);

  uint64_t to_endpoints = 0, to_block = 0, endpoint_replays = 0;
  for (int p = 0; p < NUM_PORTS; p++) {
    to_endpoints += sim.macs[p]->tx_corrupted;
    to_block += sim.macs[p]->rx_corrupted;
    endpoint_replays += sim.eps[p]->replays;
  }
  sim.note(strf("%llu TLPs corrupted towards the endpoints, %llu towards the block, %llu endpoint replays, "
                "%llu TLPs from the block with a digest",
                (unsigned long long)to_endpoints, (unsigned long long)to_block, (unsigned long long)endpoint_replays,
                (unsigned long long)digests_seen(sim)));
  sim.check(to_endpoints > 0 && to_block > 0, "no TLP was corrupted, the run proves nothing");
  if (sim.full_build) sim.check(digests_seen(sim) > 0, "no TLP with a digest while GEN_EN is 1");
}

static RegisterTest reg_ecrc_replay("ecrc_replay", ecrc_replay);

}  // namespace tdy
