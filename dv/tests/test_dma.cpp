#include <algorithm>

#include "tb.h"
#include "tdy_rc_regs.h"

namespace tdy {

constexpr double LINK_CAPACITY = 24.6;      // TLP bytes per cycle of a x4 Gen4 link
constexpr uint64_t READ_AREA = 0x800000;    // offset of the read-only half of a port's host area
constexpr uint64_t STATUS_OFFSET = 0x100;   // endpoint BAR0 status word read by the CPU

static void finish(Sim &sim, uint64_t timeout = 30000) {
  wait_dma_idle(sim, timeout);
  wait_idle(sim, timeout);
  sim.dma->check_memory();
  for (int p = 0; p < NUM_PORTS; p++) sim.dma->check_errors(p);
}

// Unaligned write of up to max_bytes that stays inside its 4 KB page
static void random_write(Sim &sim, int port, uint64_t area, int max_bytes, const DmaAttr &attr = DmaAttr()) {
  uint64_t offset = area + sim.rand_range(0, 0xFFFF);
  uint64_t room = 4096 - offset % 4096;
  int bytes = int(std::min<uint64_t>(room, sim.rand_range(1, max_bytes)));
  sim.eps[port]->dma_write(host_pcie(port, offset), random_bytes(sim, bytes), attr);
}

static int random_read(Sim &sim, int port, int max_bytes, const DmaAttr &attr = DmaAttr()) {
  uint64_t offset = READ_AREA + sim.rand_range(0, 0xFFFF);
  uint64_t room = 4096 - offset % 4096;
  int bytes = int(std::min<uint64_t>(room, sim.rand_range(1, max_bytes)));
  return sim.eps[port]->dma_read(host_pcie(port, offset), bytes, attr);
}

// Every endpoint has put its queued TLPs on the link
static void wait_endpoints_sent(Sim &sim, const char *what) {
  sim.run_until([&] {
    for (auto &ep : sim.eps)
      if (!ep->tl_out.empty()) return false;
    return true;
  }, 20000, what);
}

static void set_mps_all(Sim &sim, int bytes) {
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, bytes);
}

// SPLITS

static void dma_split(Sim &sim) {
  setup_dma(sim);
  regs_set_mps(sim, 0, 256, 4096);
  regs_set_mps(sim, 1, 256, 4096);
  regs_set_mps(sim, 2, 128, 4096);
  regs_set_mps(sim, 3, 128, 4096);
  sim.mem->set_latency(20, 40);
  for (int max_burst = 0; max_burst < 4; max_burst++) {
    regs_set_axi_ctl(sim, max_burst, false);
    for (int p = 0; p < NUM_PORTS; p++) {
      Endpoint &ep = *sim.eps[p];
      int mps = sim.ref->bridge[p].mps;
      for (int i = 0; i < 40; i++) random_write(sim, p, 0x10000 * max_burst, mps);

      // ends on a 4 KB boundary, and one DW patterns
      ep.dma_write(host_pcie(p, 0x100000 + 0x2000 * max_burst + 4096 - mps), random_bytes(sim, mps));
      DmaAttr holes;
      holes.first_be = 0x5;
      ep.dma_write(host_pcie(p, 0x100000 + 0x2000 * max_burst + 0x40), random_bytes(sim, 4), holes);
      DmaAttr pair;
      pair.first_be = 0x5;
      pair.last_be = 0xA;
      ep.dma_write(host_pcie(p, 0x100000 + 0x2000 * max_burst + 0x80), random_bytes(sim, 8), pair);
      DmaAttr nothing;
      nothing.first_be = 0;
      Tlp empty;
      empty.fmt = 3;
      empty.length = 1;
      empty.addr = host_pcie(p, 0x100000 + 0x2000 * max_burst + 0xC0);
      empty.requester_id = ep.dma_requester_id(nothing);
      empty.payload = {1, 2, 3, 4};
      ep.dma_raw(empty);

      // reads up to a whole page, and the empty read
      for (int i = 0; i < 12; i++) random_read(sim, p, i % 3 ? 512 : 4096);
      ep.dma_read(host_pcie(p, READ_AREA + 0x10000), 4096);
      Tlp zero;
      zero.fmt = 1;
      zero.length = 1;
      zero.addr = host_pcie(p, READ_AREA + 0x20010);
      zero.requester_id = ep.dma_requester_id(nothing);
      zero.tag = 0xF0;
      ep.dma_raw(zero);
    }
    finish(sim);
  }
  sim.note(strf("%llu bursts and %llu completions checked", (unsigned long long)sim.dma->bursts_checked,
                (unsigned long long)sim.dma->completions_checked));
}

static RegisterTest reg_dma_split("dma_split", dma_split);

// MALFORMED

static void dma_malformed(Sim &sim) {
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_clear_status(sim, p);
  for (int p = 0; p < NUM_PORTS; p++) {
    Endpoint &ep = *sim.eps[p];
    uint64_t base = host_pcie(p, 0x1000 * (p + 1));
    auto good = [&](int i) { ep.dma_write(base + 0x8000 + 0x40 * i, random_bytes(sim, 64)); };

    // the first malformed TLP differs per port, so each header log is known
    std::vector<Tlp> bad;
    Tlp over_mps;
    over_mps.fmt = 3;
    over_mps.length = 64;  // 256 bytes against MPS 128
    over_mps.addr = base;
    over_mps.first_be = over_mps.last_be = 0xF;
    over_mps.requester_id = ep.dma_requester_id(DmaAttr());
    over_mps.payload = random_bytes(sim, 256);
    bad.push_back(over_mps);

    Tlp wrong_length = over_mps;
    wrong_length.length = 8;
    wrong_length.payload = random_bytes(sim, 64);  // 16 DWs behind a Length of 8
    bad.push_back(wrong_length);

    Tlp cross = over_mps;
    cross.length = 16;
    cross.addr = base + 4096 - 32;
    cross.payload = random_bytes(sim, 64);
    bad.push_back(cross);

    Tlp read_cross;
    read_cross.fmt = 1;
    read_cross.length = 32;
    read_cross.addr = host_pcie(p, READ_AREA + 4096 - 64);
    read_cross.first_be = read_cross.last_be = 0xF;
    read_cross.requester_id = ep.dma_requester_id(DmaAttr());
    read_cross.tag = 0x80;
    bad.push_back(read_cross);

    Tlp over_mrrs = read_cross;
    over_mrrs.length = 256;  // 1 KB against MRRS 512
    over_mrrs.addr = host_pcie(p, READ_AREA);
    bad.push_back(over_mrrs);

    Tlp holes = over_mps;
    holes.length = 3;
    holes.first_be = 0x5;
    holes.payload = random_bytes(sim, 12);
    bad.push_back(holes);

    Tlp one_dw = over_mps;
    one_dw.length = 1;
    one_dw.first_be = 0xF;
    one_dw.last_be = 0x1;
    one_dw.payload = random_bytes(sim, 4);
    bad.push_back(one_dw);

    Tlp traffic_class = over_mps;
    traffic_class.length = 4;
    traffic_class.tc = 1;
    traffic_class.payload = random_bytes(sim, 16);
    bad.push_back(traffic_class);

    std::rotate(bad.begin(), bad.begin() + p, bad.end());
    for (size_t i = 0; i < bad.size(); i++) {
      ep.dma_raw(bad[i]);
      good(int(i));
    }
  }

  // the check stage logs before any AXI traffic is needed
  wait_endpoints_sent(sim, "endpoints to send");
  sim.step(500);
  for (int p = 0; p < NUM_PORTS; p++) sim.dma->check_errors(p);
  finish(sim);
  for (int p = 0; p < NUM_PORTS; p++)
    sim.check(sim.dma->unc_expected[p] == TDY_RC_UNC_MALFORMED, "reference model: only malformed TLPs expected");

  // TLP prefixes: a write and a read behind one are malformed, and the
  // requests after them are still served
  for (int p = 0; p < NUM_PORTS; p++) {
    regs_clear_status(sim, p);
    sim.dma->unc_expected[p] = 0;
    sim.dma->first_header[p].clear();
  }
  for (int p = 0; p < NUM_PORTS; p++) {
    Endpoint &ep = *sim.eps[p];
    Tlp write;
    write.fmt = 3;
    write.length = 16;
    write.addr = host_pcie(p, 0x20000);
    write.first_be = write.last_be = 0xF;
    write.requester_id = ep.dma_requester_id(DmaAttr());
    write.payload = random_bytes(sim, 64);
    write.prefixes = {PREFIX_TPH | uint32_t(sim.rand_range(0, 0xFF)) << 16};
    Tlp read = write;
    read.fmt = 1;
    read.addr = host_pcie(p, READ_AREA + 0x3000);
    read.payload.clear();
    read.prefixes = {PREFIX_PASID | uint32_t(sim.rand_range(1, 0x7FFF))};  // bit 15 clear, see dma_prefix_td

    // the read goes first on odd ports, so both header logs are compared
    if (p % 2) std::swap(write, read);
    ep.dma_raw(write);
    ep.dma_write(host_pcie(p, 0x20040), random_bytes(sim, 64));
    ep.dma_raw(read);
    ep.dma_read(host_pcie(p, READ_AREA + 0x3040), 64);
  }
  wait_endpoints_sent(sim, "endpoints to send the prefixed TLPs");
  sim.step(500);
  for (int p = 0; p < NUM_PORTS; p++) sim.dma->check_errors(p);
  finish(sim);
  for (int p = 0; p < NUM_PORTS; p++)
    sim.check(sim.dma->unc_expected[p] == TDY_RC_UNC_MALFORMED, strf("port %d: reference model expects MALFORMED only", p));
  sim.note(strf("%llu TLPs sent, %llu bursts checked", (unsigned long long)sim.dma->tlps_seen,
                (unsigned long long)sim.dma->bursts_checked));
}

static RegisterTest reg_dma_malformed("dma_malformed", dma_malformed);

// PREFIX BITS WHERE A HEADER HAS TD
// Bit 15 of a PASID prefix lies where DW0 of a header has TD. The TLP behind
// the prefix has no digest, so it must be malformed only.

static void dma_prefix_td(Sim &sim) {
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_clear_status(sim, p);
  for (int p = 0; p < NUM_PORTS; p++) {
    Endpoint &ep = *sim.eps[p];
    Tlp read;
    read.fmt = 1;
    read.length = 16;
    read.addr = host_pcie(p, READ_AREA + 0x3000);
    read.first_be = read.last_be = 0xF;
    read.requester_id = ep.dma_requester_id(DmaAttr());
    read.prefixes = {PREFIX_PASID | 0x8000u | uint32_t(sim.rand_range(0, 0x7FFF))};
    Tlp write = read;
    write.fmt = 3;
    write.addr = host_pcie(p, 0x20000);
    write.payload = random_bytes(sim, 64);
    ep.dma_raw(p % 2 ? write : read);
    ep.dma_write(host_pcie(p, 0x20040), random_bytes(sim, 64));
    ep.dma_read(host_pcie(p, READ_AREA + 0x3040), 64);
  }
  wait_endpoints_sent(sim, "endpoints to send");
  sim.step(500);
  finish(sim);
  for (int p = 0; p < NUM_PORTS; p++)
    sim.check(sim.dma->unc_expected[p] == TDY_RC_UNC_MALFORMED, strf("port %d: reference model expects MALFORMED only", p));
}

static RegisterTest reg_dma_prefix_td("dma_prefix_td", dma_prefix_td);

// UR AND CA

static void dma_ur_ca(Sim &sim) {
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_clear_status(sim, p);
  uint64_t nowhere = HOST_PCIE_BASE + (1ull << 36);

  // port 0: no inbound window
  Endpoint &ep0 = *sim.eps[0];
  ep0.dma_write(nowhere, random_bytes(sim, 64));
  ep0.dma_read(nowhere + 0x1004, 200);
  ep0.dma_write(host_pcie(0, 0x40), random_bytes(sim, 32));
  ep0.dma_read(host_pcie(0, READ_AREA), 64);

  // port 1: poisoned write, then translated (AT) read and an I/O read
  Endpoint &ep1 = *sim.eps[1];
  DmaAttr poisoned;
  poisoned.poisoned = true;
  ep1.dma_write(host_pcie(1, 0x80), random_bytes(sim, 64), poisoned);
  ep1.dma_read(host_pcie(1, READ_AREA + 0x100), 32, poisoned);
  DmaAttr translated;
  translated.at = 2;
  ep1.dma_read(host_pcie(1, READ_AREA + 0x200), 16, translated);
  Tlp io;
  io.fmt = 0;
  io.type = 0x02;
  io.length = 1;
  io.first_be = 0xF;
  io.addr = 0x1000;
  io.tag = 0x90;
  io.requester_id = ep1.dma_requester_id(DmaAttr());
  ep1.dma_raw(io);
  ep1.dma_write(host_pcie(1, 0x100), random_bytes(sim, 64));

  // port 2: SLVERR and DECERR on read bursts end the request with CA
  sim.mem->errors.push_back({HOST_AXI_BASE + (2ull << 24) + READ_AREA + 0x200, HOST_AXI_BASE + (2ull << 24) + READ_AREA + 0x240,
                             false, SLVERR, -1});
  sim.mem->errors.push_back({HOST_AXI_BASE + (2ull << 24) + READ_AREA + 0x1000, HOST_AXI_BASE + (2ull << 24) + READ_AREA + 0x1040,
                             false, DECERR, -1});
  Endpoint &ep2 = *sim.eps[2];
  ep2.dma_read(host_pcie(2, READ_AREA + 0x100), 512);   // second completion at MPS 128 holds the failed line
  ep2.dma_read(host_pcie(2, READ_AREA + 0x1000), 64);
  ep2.dma_read(host_pcie(2, READ_AREA + 0x2000), 256);  // good afterwards

  // port 3: SLVERR on the B of a write is logged and the write is lost
  sim.mem->errors.push_back({HOST_AXI_BASE + (3ull << 24) + 0x400, HOST_AXI_BASE + (3ull << 24) + 0x440, true, SLVERR, 1});
  Endpoint &ep3 = *sim.eps[3];
  ep3.dma_write(host_pcie(3, 0x400), random_bytes(sim, 64));
  ep3.dma_write(host_pcie(3, 0x800), random_bytes(sim, 64));
  ep3.dma_read(host_pcie(3, READ_AREA), 128);

  // the UR and poisoned errors are the check stage's own
  sim.run_until([&] { return sim.eps[0]->tl_out.empty() && sim.eps[1]->tl_out.empty(); }, 20000, "endpoints to send");
  sim.step(500);
  sim.dma->check_errors(0);
  sim.dma->check_errors(1);
  finish(sim);
  sim.note(strf("%llu bursts and %llu completions checked", (unsigned long long)sim.dma->bursts_checked,
                (unsigned long long)sim.dma->completions_checked));
  sim.check(sim.dma->unc_expected[0] == TDY_RC_UNC_UR && sim.dma->unc_expected[2] == TDY_RC_UNC_CA &&
                sim.dma->unc_expected[3] == TDY_RC_UNC_CA,
            "reference model: expected error bits");
}

static RegisterTest reg_dma_ur_ca("dma_ur_ca", dma_ur_ca);

// THROUGHPUT

// Keeps every endpoint's transmit queue fed, measures the TLP bytes that a
// per-port counter moves over the window, and compares with link capacity.
static void measure(Sim &sim, const char *what, double target, uint64_t warmup, uint64_t window,
                    const std::function<void(int)> &feed, const std::function<uint64_t(int)> &wire_bytes) {
  sim.monitors.push_back([&] {
    for (int p = 0; p < NUM_PORTS; p++) feed(p);
  });
  sim.step(warmup);
  uint64_t start[NUM_PORTS], link_start[NUM_PORTS];
  for (int p = 0; p < NUM_PORTS; p++) {
    start[p] = wire_bytes(p);
    link_start[p] = sim.macs[p]->rx_tlp_bytes + sim.macs[p]->tx_tlp_bytes;
  }
  sim.step(window);
  for (int p = 0; p < NUM_PORTS; p++) {
    double rate = double(wire_bytes(p) - start[p]) / double(window);
    double share = rate / LINK_CAPACITY;
    double link = double(sim.macs[p]->rx_tlp_bytes + sim.macs[p]->tx_tlp_bytes - link_start[p]) / double(window);
    sim.note(strf("%s port %d: %.2f TLP bytes per cycle, %.1f %% of link capacity (%.2f TLP bytes per cycle on the link, both ways)",
                  what, p, rate, 100.0 * share, link));
    sim.check(share >= target, strf("%s port %d: %.1f %% is below %.0f %%", what, p, 100.0 * share, 100.0 * target));
  }
  sim.monitors.clear();
}

static void dma_wr_tput(Sim &sim) {
  setup_dma(sim);
  set_mps_all(sim, 256);
  if (sim.options.updatefc_cycles) {
    sim.note(strf("UPDATEFC_TIMER set to %u cycles", sim.options.updatefc_cycles));
    for (int p = 0; p < NUM_PORTS; p++)
      sim.apb->write(uint16_t(TDY_RC_PORT_REG(p, TDY_RC_PORT_UPDATEFC_TIMER)), sim.options.updatefc_cycles);
  }
  sim.mem->set_latency(200, 300);
  sim.mem->set_backpressure(1.0, 0);
  uint64_t next[NUM_PORTS] = {};
  measure(
      sim, "256-byte MemWr", 0.90, 1500, 4000,
      [&](int p) {
        if (sim.eps[p]->tl_out.size() >= 8) return;
        sim.eps[p]->dma_write(host_pcie(p, next[p] % 0x400000), random_bytes(sim, 256));
        next[p] += 256;
      },
      [&](int p) { return sim.mem->write_bytes[p] / 256 * 280; });
  finish(sim);
}

static RegisterTest reg_dma_wr_tput("dma_wr_tput", dma_wr_tput);

static void dma_rd_tput(Sim &sim) {
  setup_dma(sim);
  set_mps_all(sim, 256);
  sim.mem->set_latency(200, 300);
  sim.mem->set_backpressure(1.0, 0);
  uint64_t next[NUM_PORTS] = {};
  for (auto &ep : sim.eps) ep->dma_tag_limit = 64;
  measure(
      sim, "512-byte MemRd", 0.85, 2000, 4000,
      [&](int p) {
        if (sim.eps[p]->dma_reads_open() >= 64) return;
        if (sim.eps[p]->dma_read(host_pcie(p, READ_AREA + next[p] % 0x400000), 512) >= 0) next[p] += 512;
      },
      [&](int p) { return sim.dma->completion_wire_bytes[p]; });
  finish(sim);
}

static RegisterTest reg_dma_rd_tput("dma_rd_tput", dma_rd_tput);

// POSTED WRITES PASS BLOCKED READS

static void dma_wr_pass_rd(Sim &sim) {
  setup_dma(sim);
  sim.mem->set_latency(40, 40);
  const uint64_t hold = 8000;
  sim.mem->hold_ar_until = sim.cycle + hold;
  uint64_t released = sim.mem->hold_ar_until;
  for (int p = 0; p < NUM_PORTS; p++) {
    for (int i = 0; i < 32; i++) sim.eps[p]->dma_read(host_pcie(p, READ_AREA + 0x200 * i), 512);
    for (int i = 0; i < 64; i++) sim.eps[p]->dma_write(host_pcie(p, 0x80 * i), random_bytes(sim, 128));
  }
  uint64_t expected_bytes = 64 * 128;
  sim.run_until(
      [&] {
        for (int p = 0; p < NUM_PORTS; p++)
          if (sim.mem->write_bytes[p] < expected_bytes || !sim.dma->writes_retired(p, sim.dma->posted_sent(p))) return false;
        return true;
      },
      hold - 500, "posted writes to finish while AR is held");
  sim.note(strf("every write had its B %llu cycles before AR was released", (unsigned long long)(released - sim.cycle)));
  sim.check(sim.mem->ar_count == 0, "an AR was taken while AR was held");
  finish(sim, 30000);
}

static RegisterTest reg_dma_wr_pass_rd("dma_wr_pass_rd", dma_wr_pass_rd);

// PRODUCER AND CONSUMER

// The device writes a buffer and only then completes the CPU read of its
// status word. Writes become visible at their B, so the CPU must find the
// whole buffer in memory when the read data arrives.
enum class Flavour { PLAIN, RO, IDO };

static void producer_consumer(Sim &sim, Flavour flavour) {
  setup_dma(sim);
  sim.mem->visibility = Visibility::AT_B;
  sim.mem->set_latency(200, 100);
  sim.mem->set_backpressure(0.8, 0.1);
  const int rounds = 12;
  const int buffer = 1024;
  int checked = 0;
  for (int p = 0; p < NUM_PORTS; p++) {
    Endpoint &ep = *sim.eps[p];
    uint16_t own_id = ep.dma_requester_id(DmaAttr());
    if (flavour == Flavour::IDO) {
      ep.completion_attr = 4;
      ep.completion_id = own_id;
    }
    auto round = std::make_shared<int>(0);
    auto seq_at = std::make_shared<uint64_t>(0);
    ep.on_memory_read = [&, p, round, seq_at, own_id](const Tlp &req) {
      Endpoint &e = *sim.eps[p];
      if (req.addr != e.bar0() + STATUS_OFFSET) return true;
      DmaAttr data;
      data.ro = flavour == Flavour::RO;
      uint64_t area = uint64_t(*round % 8) * 0x1000;
      for (int i = 0; i < buffer / 128; i++) e.dma_write(host_pcie(p, area + 128 * i), random_bytes(sim, 128), data);
      if (flavour == Flavour::IDO) {
        // writes of another function need not be visible
        DmaAttr other;
        other.requester_id = own_id + 1;
        e.dma_write(host_pcie(p, 0x10000 + area), random_bytes(sim, 128), other);
      }
      (*round)++;
      return true;
    };
  }
  for (int r = 0; r < rounds; r++) {
    std::vector<std::shared_ptr<AxiTxn>> reads;
    for (int p = 0; p < NUM_PORTS; p++) {
      auto txn = axi_read(sim, uint8_t(0x10 + p), port_mem_base(p) + STATUS_OFFSET, 1, 3);
      uint64_t area = uint64_t(r % 8) * 0x1000;
      txn->done = [&, p, area](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) {
        // the buffer of this round, as the reference model expects it
        uint64_t axi = sim.dma->expect_host(host_pcie(p, area));
        int missing = 0;
        for (uint64_t i = 0; i < uint64_t(buffer); i++) {
          auto want = sim.dma->image.find(axi + i);
          if (want != sim.dma->image.end() && sim.mem->peek(axi + i) != want->second) missing++;
        }
        sim.check(missing == 0, strf("port %d: status read returned while %d buffer bytes were not in memory", p, missing));
        checked++;
      };
      reads.push_back(txn);
    }
    wait_idle(sim, 30000);
  }
  sim.check(checked == rounds * NUM_PORTS, "status reads missing");
  finish(sim);
  sim.note(strf("%d status reads found their buffer in memory", checked));
}

static void dma_prodcons(Sim &sim) { producer_consumer(sim, Flavour::PLAIN); }
static void dma_prodcons_ro(Sim &sim) { producer_consumer(sim, Flavour::RO); }
static void dma_prodcons_ido(Sim &sim) { producer_consumer(sim, Flavour::IDO); }
static RegisterTest reg_dma_prodcons("dma_prodcons", dma_prodcons);
static RegisterTest reg_dma_prodcons_ro("dma_prodcons_ro", dma_prodcons_ro);
static RegisterTest reg_dma_prodcons_ido("dma_prodcons_ido", dma_prodcons_ido);

// STRICT WRITE ORDERING

// The memory makes writes of one AWID visible out of order. Without strict
// mode that breaks the order a flag write relies on, and the test counts it.
// With strict mode a write without RO becomes visible only after every
// earlier write of its port.
static void dma_strict(Sim &sim) {
  setup_dma(sim);
  sim.mem->visibility = Visibility::OUT_OF_ORDER;
  sim.mem->write_latency_min = 30;
  sim.mem->write_latency_max = 300;
  struct Seen {
    std::set<uint64_t> pending;  // AW serials not yet visible
    bool ro_expected = false;
  };
  std::vector<Seen> ports(NUM_PORTS);
  std::map<uint64_t, bool> is_flag;  // AW serial of each flag write
  uint64_t inversions = 0;
  bool checking = false;
  auto on_aw = sim.mem->on_aw;
  auto on_visible = [&](const MemBurst &b) {
    Seen &s = ports[b.port];
    s.pending.erase(b.serial);
    bool flag = is_flag[b.serial];
    if (flag && !s.pending.empty() && *s.pending.begin() < b.serial) {
      inversions++;
      if (checking) sim.check(false, strf("port %d: flag write visible before an earlier write", b.port));
    }
  };
  sim.mem->on_aw = [&](const MemBurst &b) {
    on_aw(b);
    ports[b.port].pending.insert(b.serial);
    uint64_t flag_line = sim.dma->expect_host(host_pcie(b.port, 0x40000)) & ~0xFFFull;
    is_flag[b.serial] = (b.addr & ~0xFFFull) == flag_line;
  };
  sim.mem->on_visible = on_visible;

  auto traffic = [&](int rounds) {
    for (int r = 0; r < rounds; r++)
      for (int p = 0; p < NUM_PORTS; p++) {
        DmaAttr data;
        data.ro = r % 2;
        for (int i = 0; i < 4; i++) sim.eps[p]->dma_write(host_pcie(p, 0x1000 * (r % 16) + 0x80 * i), random_bytes(sim, 128), data);
        sim.eps[p]->dma_write(host_pcie(p, 0x40000 + 4 * (r % 16)), random_bytes(sim, 4));
      }
    wait_dma_idle(sim, 40000);
  };

  traffic(24);
  sim.note(strf("without strict mode %llu flag writes became visible ahead of earlier writes",
                (unsigned long long)inversions));
  sim.check(inversions > 0, "the memory model never reordered visibility, so strict mode cannot be shown");
  checking = true;
  regs_set_axi_ctl(sim, 3, true);
  traffic(24);
  regs_set_axi_ctl(sim, 3, false);
  sim.mem->on_aw = on_aw;
  sim.mem->on_visible = nullptr;
  finish(sim);
}

static RegisterTest reg_dma_strict("dma_strict", dma_strict);

// LINK ERRORS

static void link_workload(Sim &sim, uint64_t area, int rounds) {
  for (int r = 0; r < rounds; r++)
    for (int p = 0; p < NUM_PORTS; p++) {
      Endpoint &ep = *sim.eps[p];
      if (r % 4 == 3)
        ep.dma_read(host_pcie(p, READ_AREA + area + 0x200 * (r % 64)), 512);
      else
        ep.dma_write(host_pcie(p, area + 0x100 * (r % 256)), random_bytes(sim, 256));
    }
}

static uint64_t timed_link_workload(Sim &sim, uint64_t area, int rounds) {
  uint64_t start = sim.cycle;
  link_workload(sim, area, rounds);
  wait_dma_idle(sim, 40000);
  return sim.cycle - start;
}

static void dma_link_err(Sim &sim) {
  setup_dma(sim);
  set_mps_all(sim, 256);
  sim.mem->set_latency(100, 150);
  sim.mem->set_backpressure(1.0, 0);
  const int rounds = 160;
  uint64_t clean = timed_link_workload(sim, 0, rounds);
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.macs[p]->cfg.tx_corrupt_rate = 1.0 / 500;
    sim.macs[p]->cfg.rx_corrupt_rate = 1.0 / 500;
    sim.macs[p]->cfg.dllp_drop_rate = 0.02;
    sim.eps[p]->nullify_rate = 1.0 / 500;
  }
  const int passes = 6;
  uint64_t noisy = 0;
  for (int pass = 0; pass < passes; pass++) noisy += timed_link_workload(sim, 0x10000 * (pass + 1), rounds);
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.macs[p]->cfg.tx_corrupt_rate = sim.macs[p]->cfg.rx_corrupt_rate = sim.macs[p]->cfg.dllp_drop_rate = 0;
    sim.eps[p]->nullify_rate = 0;
  }
  uint64_t corrupted = 0, dropped = 0;
  for (int p = 0; p < NUM_PORTS; p++) corrupted += sim.macs[p]->tx_corrupted + sim.macs[p]->rx_corrupted, dropped += sim.macs[p]->dllps_dropped;
  double goodput = double(clean) * passes / double(noisy);
  sim.note(strf("%llu TLPs corrupted, %llu DLLPs dropped, goodput %.1f %% of the error-free run (%llu cycles clean, %llu per noisy pass)",
                (unsigned long long)corrupted, (unsigned long long)dropped, 100.0 * goodput, (unsigned long long)clean,
                (unsigned long long)(noisy / passes)));
  sim.check(corrupted > 0, "no TLP was corrupted, the run proves nothing");
  sim.check(goodput >= 0.85, strf("goodput %.1f %% is below 85 %%", 100.0 * goodput));
  finish(sim);
}

static RegisterTest reg_dma_link_err("dma_link_err", dma_link_err);

// FULL RECEIVE REGIONS

static void dma_rx_full(Sim &sim) {
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_clear_status(sim, p);
  sim.mem->set_latency(30, 30);

  // AXI held: posted and non-posted regions fill, Acks to the endpoints get lost
  auto hold_all = [&](uint64_t cycles) {
    sim.mem->hold_aw_until = sim.mem->hold_w_until = sim.mem->hold_ar_until = sim.cycle + cycles;
  };
  // Acks are lost for the first 3,000 cycles, so every endpoint replays into its full regions.
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.macs[p]->cfg.dllp_drop_rate = 0.2;
    sim.macs[p]->cfg.tx_dllps_lost_until = sim.cycle + 3000;
  }
  hold_all(6000);
  for (int p = 0; p < NUM_PORTS; p++) {
    for (int i = 0; i < 96; i++) sim.eps[p]->dma_write(host_pcie(p, 0x80 * i), random_bytes(sim, 128));
    for (int i = 0; i < 32; i++) sim.eps[p]->dma_read(host_pcie(p, READ_AREA + 0x40 * i), 64);
  }
  sim.step(5000);
  for (int p = 0; p < NUM_PORTS; p++)
    sim.check(!sim.eps[p]->tl_out.empty(), strf("port %d: the endpoint never ran out of credits, so the regions never filled", p));
  uint64_t replays = 0;
  for (auto &ep : sim.eps) replays += ep->replays;
  sim.note(strf("%llu endpoint replays while the regions were full", (unsigned long long)replays));
  sim.check(replays > 0, "no replay reached the full regions");
  wait_dma_idle(sim, 40000);

  // one-beat TLPs right behind long ones, with AXI held again
  hold_all(3000);
  for (int p = 0; p < NUM_PORTS; p++) {
    for (int i = 0; i < 8; i++) sim.eps[p]->dma_write(host_pcie(p, 0x10000 + 0x80 * i), random_bytes(sim, 128));
    for (int i = 0; i < 200; i++) sim.eps[p]->dma_write(host_pcie(p, 0x20000 + 4 * i), random_bytes(sim, 4));
  }
  wait_dma_idle(sim, 30000);
  for (int p = 0; p < NUM_PORTS; p++) sim.macs[p]->cfg.dllp_drop_rate = 0;
  finish(sim);
}

static RegisterTest reg_dma_rx_full("dma_rx_full", dma_rx_full);

// BLOCK RESET IN MID-DMA

static void dma_reset(Sim &sim) {
  setup_dma(sim);
  sim.mem->set_latency(100, 100);
  for (int p = 0; p < NUM_PORTS; p++) {
    for (int i = 0; i < 32; i++) sim.eps[p]->dma_write(host_pcie(p, 0x100 * i), random_bytes(sim, 128));
    for (int i = 0; i < 16; i++) sim.eps[p]->dma_read(host_pcie(p, READ_AREA + 0x200 * i), 256);
  }
  sim.run_until([&] { return sim.mem->aw_count > 8 && sim.mem->ar_count > 8; }, 20000, "DMA under way");

  // everything in flight is forgotten by the block, so the models forget it too
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.dma->lenient[p] = true;
    sim.ref->quiet[p] = true;
  }
  uint64_t downs_before[NUM_PORTS];
  for (int p = 0; p < NUM_PORTS; p++) downs_before[p] = sim.macs[p]->downs;
  sim.ref->reset_model();
  sim.in_reset = true;
  sim.cpu->reset_model();
  sim.mem->reset_model();
  uint64_t requests_at_reset = sim.mem->aw_count + sim.mem->ar_count;
  sim.step(16);
  sim.in_reset = false;
  sim.reset_release_cycle = sim.cycle;
  sim.cpu->valid_gap = 0;
  auto first = axi_read(sim, 0x11, ECAM_BASE, 1, 2);
  first->forced = int(Outcome::DECERR);
  wait_idle(sim, 5000);
  sim.check(first->issue_cycle <= sim.reset_release_cycle + 4,
            strf("AR presented after reset taken %llu cycles later", (unsigned long long)(first->issue_cycle - sim.reset_release_cycle)));
  sim.check(sim.mem->aw_count + sim.mem->ar_count == requests_at_reset, "manager request while every link was down");

  // links come back through the disable-until-link-down rule
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.run_until([&] { return sim.macs[p]->downs > downs_before[p]; }, 20000, strf("port %d: link taken down after reset", p));
    wait_link_active(sim, p, 40000);
    sim.ref->quiet[p] = false;
  }
  sim.dma->reset_model();
  for (int p = 0; p < NUM_PORTS; p++) sim.dma->lenient[p] = false;
  uint64_t bursts_before = sim.dma->bursts_checked, completions_before = sim.dma->completions_checked;
  program_fabric(sim);
  program_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_clear_status(sim, p);
  for (int p = 0; p < NUM_PORTS; p++) {
    for (int i = 0; i < 16; i++) sim.eps[p]->dma_write(host_pcie(p, 0x10000 + 0x100 * i), random_bytes(sim, 128));
    for (int i = 0; i < 8; i++) sim.eps[p]->dma_read(host_pcie(p, READ_AREA + 0x10000 + 0x200 * i), 256);
  }
  finish(sim);
  sim.note(strf("after the reset %llu bursts and %llu completions checked",
                (unsigned long long)(sim.dma->bursts_checked - bursts_before),
                (unsigned long long)(sim.dma->completions_checked - completions_before)));
  sim.check(sim.dma->bursts_checked > bursts_before, "no DMA after the reset");
}

static RegisterTest reg_dma_reset("dma_reset", dma_reset);

// RANDOM MIXED TRAFFIC

static void dma_random(Sim &sim) {
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, p % 2 ? 256 : 128, 4096);
  regs_set_axi_ctl(sim, int(sim.rand_range(1, 3)), false);
  sim.mem->write_latency_min = sim.mem->read_latency_min = 20;
  sim.mem->write_latency_max = sim.mem->read_latency_max = 300;
  sim.mem->set_backpressure(0.6, 0.2);
  for (auto &ep : sim.eps) ep->dma_tag_limit = 48;
  for (int i = 0; i < 600; i++) {
    int p = int(sim.rand_range(0, NUM_PORTS - 1));
    DmaAttr attr;
    attr.ro = sim.chance(0.3);
    attr.no_snoop = sim.chance(0.2);
    attr.ido = sim.chance(0.2);
    int pick = int(sim.rand_range(0, 9));
    if (pick < 5) {
      random_write(sim, p, 0, sim.ref->bridge[p].mps, attr);
    } else if (pick < 8) {
      random_read(sim, p, sim.chance(0.2) ? 2048 : 512, attr);
    } else if (pick < 9) {
      axi_write(sim, uint8_t(0x20 + p), port_mem_base(p) + 0x1000 * sim.rand_range(0, 63), int(sim.rand_range(1, 4)), 6, 0.8);
    } else {
      axi_read(sim, uint8_t(0x30 + p), port_mem_base(p) + 0x40000 + 0x1000 * sim.rand_range(0, 63), int(sim.rand_range(1, 4)), 6);
    }
    if (i % 50 == 49) sim.step(sim.rand_range(100, 1500));
  }
  finish(sim, 60000);
  sim.run_until([&] { return sim.ref->writes_drained(); }, 100000, "posted CPU writes to reach the endpoints");
  sim.note(strf("%llu bursts and %llu completions checked", (unsigned long long)sim.dma->bursts_checked,
                (unsigned long long)sim.dma->completions_checked));
}

static RegisterTest reg_dma_random("dma_random", dma_random);

// RO COMPLETIONS PAST HELD POSTED WRITES
// The endpoint grants two posted headers and returns none while CPU writes
// wait for them. The completion of its read with RO may pass the held writes,
// and the completion of its read without RO must wait for them.

constexpr int HELD_WRITES = 8;
constexpr int POSTED_GRANT = 2;

static void dma_cpl_ro_posted(Sim &sim) {
  watchdog(sim, 400000);
  for (auto &ep : sim.eps) {
    ep->finite_credits = true;
    ep->advertise[FC_P] = {POSTED_GRANT, 64};
  }
  setup_dma(sim);
  for (int port : {0, 1}) {
    Endpoint &ep = *sim.eps[port];
    uint64_t area = port_mem_base(port) + 0x20000;
    std::string name = strf("port %d", port);
    sim.run_until([&] { return sim.cpu->idle() && sim.ref->writes_drained() && ep.tl_out.empty(); }, 40000,
                  name + ": quiet before the hold");
    sim.step(200);
    ep.return_credits = false;

    int writes_seen = 0;
    auto prior_request = ep.on_request;
    ep.on_request = [&, prior_request](int p, const Tlp &tlp) {
      if (tlp.kind() == K_MWR && tlp.addr >= area && tlp.addr < area + 0x1000) writes_seen++;
      if (prior_request) prior_request(p, tlp);
    };
    int tag_ro = -1, tag_plain = -1;
    int writes_at_ro = -1, writes_at_plain = -1;
    auto prior_cpl = ep.on_completion;
    ep.on_completion = [&, prior_cpl](int p, const Tlp &tlp) {
      if (int(tlp.tag) == tag_ro && writes_at_ro < 0) writes_at_ro = writes_seen;
      if (int(tlp.tag) == tag_plain && writes_at_plain < 0) writes_at_plain = writes_seen;
      if (prior_cpl) prior_cpl(p, tlp);
    };

    for (int i = 0; i < HELD_WRITES; i++) axi_write(sim, 5, area + 64 * uint64_t(i), 1, 2, 1.0);
    sim.step(400);
    DmaAttr ro;
    ro.ro = true;
    tag_ro = ep.dma_read(host_pcie(port, READ_AREA + 0x3040), 64, ro);
    tag_plain = ep.dma_read(host_pcie(port, READ_AREA + 0x3080), 64);
    sim.step(2000);
    int writes_in_hold = writes_seen;
    bool ro_in_hold = writes_at_ro >= 0;
    bool plain_in_hold = writes_at_plain >= 0;
    ep.return_credits = true;
    sim.run_until([&] { return writes_at_plain >= 0 && writes_seen == HELD_WRITES; }, 20000,
                  name + ": held writes and the read without RO");
    ep.on_request = prior_request;
    ep.on_completion = prior_cpl;

    sim.note(strf("%s: %d of %d writes through in the hold, RO completion after %d writes, plain completion after %d",
                  name.c_str(), writes_in_hold, HELD_WRITES, writes_at_ro, writes_at_plain));
    sim.check(tag_ro >= 0 && tag_plain >= 0, name + ": the endpoint had no free tag");
    sim.check(writes_in_hold == POSTED_GRANT,
              strf("%s: %d writes reached the endpoint on %d posted credits", name.c_str(), writes_in_hold, POSTED_GRANT));
    sim.check(ro_in_hold, name + ": the completion with RO waited for the held posted writes, expected it to pass them");
    sim.check(!plain_in_hold && writes_at_plain == HELD_WRITES,
              strf("%s: the completion without RO came after %d of %d earlier writes, expected after all", name.c_str(),
                   writes_at_plain, HELD_WRITES));
  }
  finish(sim);
}

static RegisterTest reg_dma_cpl_ro_posted("dma_cpl_ro_posted", dma_cpl_ro_posted);

}  // namespace tdy
