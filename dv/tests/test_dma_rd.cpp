#include <algorithm>

#include "tb_dpc.h"
#include "tdy_rc_regs.h"

namespace tdy {

namespace {

constexpr uint64_t READ_AREA = 0x800000;   // read-only half of a port's host area
constexpr uint64_t STATUS_OFFSET = 0x100;  // endpoint BAR0 status word read by the CPU

int random_read(Sim &sim, int port, int max_bytes, const DmaAttr &attr = DmaAttr()) {
  uint64_t offset = READ_AREA + sim.rand_range(0, 0xFFFF);
  uint64_t room = 4096 - offset % 4096;
  int bytes = int(std::min<uint64_t>(room, sim.rand_range(1, max_bytes)));
  return sim.eps[port]->dma_read(host_pcie(port, offset), bytes, attr);
}

// Own requests of every endpoint with 10-bit tags, Tag[9:8] never 00b, so a
// completion that lost the upper bits matches no read.
void use_tag10(Sim &sim) {
  for (auto &ep : sim.eps) {
    ep->dma_tag_first = 256;
    ep->dma_tag_count = 768;
  }
}

}  // namespace

// INBOUND READ DEPTH

constexpr int READ_SLOTS = 128;          // AXI reads outstanding per port
constexpr int RDBUF_LINES = 65536 / 64;  // read-return buffer of a port (RDBUF_BYTES), in 64-byte lines
constexpr uint64_t DEPTH_AREA = 0x800000;

// Counts the port's ARs between their handshake and their last R beat at the
// manager, on top of the inbound model's own hooks.
struct ArDepth {
  ArDepth(Sim &sim, int port) : sim_(sim), port_(port) {
    prior_ar_ = sim.mem->on_ar;
    prior_r_ = sim.mem->on_r_last;
    sim.mem->on_ar = [this](const MemBurst &b) {
      prior_ar_(b);
      if (b.port != port_) return;
      open++;
      if (open > peak) {
        peak = open;
        peak_cycle = sim_.cycle;
      }
    };
    sim.mem->on_r_last = [this](const MemBurst &b) {
      prior_r_(b);
      if (b.port == port_) open--;
    };
  }
  ~ArDepth() {
    sim_.mem->on_ar = prior_ar_;
    sim_.mem->on_r_last = prior_r_;
  }
  int open = 0, peak = 0;
  uint64_t peak_cycle = 0;

 private:
  Sim &sim_;
  int port_;
  std::function<void(const MemBurst &)> prior_ar_, prior_r_;
};

// One pass: count reads of the given size, each one AXI burst, from one
// endpoint. The inbound model checks every burst and every completion's
// fields and data; this pass checks the depth and the order of completions.
static void depth_pass(Sim &sim, int port, int count, int bytes, int expect_peak) {
  Endpoint &ep = *sim.eps[port];
  ArDepth depth(sim, port);
  std::vector<int> issued;
  std::vector<int> returned;  // tag of every completion, in arrival order
  auto prior = ep.on_completion;
  ep.on_completion = [&](int p, const Tlp &c) {
    prior(p, c);
    returned.push_back(c.tag);
  };
  uint64_t base = host_pcie(port, DEPTH_AREA + 0x100000 * uint64_t(bytes == 64 ? 0 : 1));
  for (int i = 0; i < count; i++) {
    int tag = ep.dma_read(base + uint64_t(bytes) * i, bytes);
    if (tag < 0) fail("no free tag for a read");
    issued.push_back(tag);
  }
  uint64_t start = sim.cycle;
  wait_dma_idle(sim, 200000);
  ep.on_completion = prior;
  sim.note(strf("FIGURE %d-byte reads: at most %d ARs of port %d outstanding at once (at cycle %llu, %llu cycles after the "
                "first read was queued), %d expected",
                bytes, depth.peak, port, (unsigned long long)depth.peak_cycle, (unsigned long long)(depth.peak_cycle - start),
                expect_peak));
  sim.check(depth.peak == expect_peak,
            strf("%d-byte reads: %d ARs of port %d outstanding at once, expected %d", bytes, depth.peak, port, expect_peak));
  sim.check(depth.open == 0, strf("%d ARs of port %d without their last R", depth.open, port));

  // completions in request order, each request's completions together
  size_t next = 0;
  int out_of_order = 0;
  for (int tag : returned) {
    if (next < issued.size() && tag == issued[next]) continue;
    if (next + 1 < issued.size() && tag == issued[next + 1]) {
      next++;
      continue;
    }
    if (out_of_order++ < 4) sim.check(false, strf("%d-byte reads: completion with tag %02x after request %zu (tag %02x)", bytes, tag, next,
                                                  issued[next]));
  }
  sim.check(next + 1 == issued.size(), strf("%d-byte reads: completions of %zu of %d requests seen in order", bytes, next + 1, count));
}

static void dma_rd_depth(Sim &sim) {
  const int port = 1;
  setup_dma(sim);
  sim.mem->set_latency(200, 6000);
  sim.mem->set_backpressure(1.0, 0);

  // 64-byte reads take one slot and one line each, and 512-byte reads (the
  // largest that is one burst at MAX_BURST 3) a slot and eight lines, so the
  // read slots are the bound for both
  int small = std::min(READ_SLOTS, RDBUF_LINES), large = std::min(READ_SLOTS, RDBUF_LINES / 8);
  depth_pass(sim, port, small + 32, 64, small);
  depth_pass(sim, port, large + 32, 512, large);
  wait_idle(sim, 20000);
  sim.dma->check_memory();
  for (int p = 0; p < NUM_PORTS; p++) sim.dma->check_errors(p);
}

static RegisterTest reg_dma_rd_depth("dma_rd_depth", dma_rd_depth);

// INBOUND READS ACROSS LINK EPOCHS
// Reads stay within 508 bytes, so their DWs never exceed MRRS. The host
// answers reads after 1,500 to 9,000 cycles, far longer than a link
// loss and retrain, so reads of one link still wait for their data four link
// epochs later. Containment comes first, because its BUSY waits for every
// burst of the port. Each link draws its tags from its own range of 40, so a
// completion of a read of an earlier link cannot pass for a live one.

static void dma_rd_epoch(Sim &sim) {
  watchdog(sim, 600000);
  setup_dma(sim);
  const int port = 1;
  const int events = 5, contain_at = 0, tags = 40, reads = 12;
  Endpoint &ep = *sim.eps[port];
  DpcModel dpc(sim);
  regs_set_mps(sim, port, 256);
  sim.mem->read_latency_min = 1500;
  sim.mem->read_latency_max = 9000;

  // AR bursts of the port open on the manager, and how many events lie
  // between a burst's AR and its data arriving on a live link
  int link = 0;
  int open = 0;
  uint64_t ars = 0;
  std::map<uint8_t, std::deque<int>> ar_link;
  std::map<int, int> late;
  auto prior_ar = sim.mem->on_ar;
  auto prior_r = sim.mem->on_r_last;
  sim.mem->on_ar = [&, prior_ar](const MemBurst &b) {
    if (b.port == port) {
      open++, ars++;
      ar_link[b.id].push_back(link);
    }
    prior_ar(b);
  };
  sim.mem->on_r_last = [&, prior_r](const MemBurst &b) {
    if (b.port == port) {
      open--;
      auto &links = ar_link[b.id];
      if (!links.empty()) {
        if (sim.macs[port]->up() && !sim.dma->lenient[port] && link > links.front()) late[link - links.front()]++;
        links.pop_front();
      }
    }
    prior_r(b);
  };

  // every completion belongs to a read of the current link
  uint64_t stale = 0, received = 0;
  auto prior_cpl = ep.on_completion;
  ep.on_completion = [&, prior_cpl](int p, const Tlp &c) {
    received++;
    int from = c.tag / tags;
    if (from != link) {
      stale++;
      sim.check(false, strf("completion of a read of link %d received on link %d: %s", from, link, c.str().c_str()));
    }
    prior_cpl(p, c);
  };

  std::string opened;
  for (link = 0; link <= events; link++) {
    ep.dma_tag_first = tags * link;
    ep.dma_tag_count = tags;
    uint64_t ars_before = ars;
    for (int i = 0; i < reads; i++)
      sim.check(random_read(sim, port, 508) >= 0, strf("link %d: no free tag for read %d", link, i));
    if (link == events) break;
    sim.run_until([&] { return ep.tl_out.empty(); }, 20000, strf("link %d: reads sent", link));
    sim.step(sim.rand_range(100, 400));
    sim.check(open > 0, strf("link %d: no AR of the port open at the event", link));
    opened += strf(" %d (%llu new) at %llu,", open, (unsigned long long)(ars - ars_before), (unsigned long long)sim.cycle);

    bool contain = link == contain_at;
    if (contain) {
      dpc.set_ctl(port, TDY_RC_DPC_TRIGGER_FATAL);
      dpc.sw_trigger(port);
    } else {
      sim.macs[port]->drop_link(sim.rand_range(100, 400));
    }
    sim.dma->forget_port(port);
    sim.dma->lenient[port] = true;
    std::string what = strf("link %d %s", link, contain ? "containment" : "link loss");
    sim.run_until([&] { return !sim.macs[port]->up(); }, 2000, what + ": link down");
    if (contain) {
      dpc.wait_not_busy(port, 40000);
      sim.check(dpc.release(port), what + ": BUSY at the release");
      dpc.set_ctl(port, TDY_RC_DPC_TRIGGER_OFF);
    }
    wait_port_back(sim, port, what);
    sim.dma->lenient[port] = false;
  }

  // the last link's reads complete, and every older read's data comes back
  // while the link is up
  wait_dma_idle(sim, 40000);
  sim.run_until([&] { return open == 0; }, 40000, "R data of every earlier read");
  sim.step(2000);
  wait_dma_idle(sim, 10000);
  uint32_t unc = regs_unc_status(sim, port);
  std::string logged;
  for (int i = 0; i < 4; i++)
    logged += strf(" %08x", sim.apb->read(uint16_t(TDY_RC_PORT_REG(port, TDY_RC_PORT_HDR_LOG(i)))));
  sim.check(unc == TDY_RC_UNC_SURPRISE_DOWN,
            strf("port %d: UNC_STATUS %08x, expected surprise down only (header log%s)", port, unc, logged.c_str()));
  std::string spread;
  for (auto &entry : late) spread += strf(" %d after %d events,", entry.second, entry.first);
  sim.note(strf("AR bursts open at each event:%s; read data of earlier links on a live link:%s %llu completions "
                "received, %llu from an earlier link",
                opened.c_str(), spread.c_str(), (unsigned long long)received, (unsigned long long)stale));
  sim.check(late.lower_bound(4) != late.end(), "no read's data arrived on a live link four or more events after its AR");
}

static RegisterTest reg_dma_rd_epoch("dma_rd_epoch", dma_rd_epoch);

// INBOUND READS WITH 10-BIT TAGS
// Every endpoint draws its own tags from 100h to 3FFh and runs through all of
// them. Reads hit the host window, miss every inbound window (UR) or are
// poisoned (UR), with random sizes up to 1 KB and random attributes.

static void dma_rd_tag10(Sim &sim) {
  watchdog(sim, 800000);
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, p % 2 ? 256 : 128, 4096);
  use_tag10(sim);
  sim.mem->read_latency_min = 20;
  sim.mem->read_latency_max = 400;
  std::vector<std::set<uint16_t>> done(NUM_PORTS);
  uint64_t short_tags = 0;
  for (int p = 0; p < NUM_PORTS; p++) {
    Endpoint &ep = *sim.eps[p];
    ep.dma_tag_limit = 96;
    auto prior = ep.on_completion;
    ep.on_completion = [&, prior](int port, const Tlp &c) {
      if (c.tag < 256) {
        if (!short_tags++) sim.check(false, strf("port %d: completion with Tag[9:8] 00b: %s", port, c.str().c_str()));
      }
      done[port].insert(c.tag);
      prior(port, c);
    };
  }

  const int per_port = 1000;
  int sent[NUM_PORTS] = {};
  int ur = 0;
  sim.run_until(
      [&] {
        bool all = true;
        for (int p = 0; p < NUM_PORTS; p++) {
          if (sent[p] >= per_port) continue;
          all = false;
          DmaAttr attr;
          attr.ro = sim.chance(0.3);
          attr.ido = sim.chance(0.2);
          attr.no_snoop = sim.chance(0.2);
          int pick = int(sim.rand_range(0, 19));
          int tag;
          if (pick == 0) {
            tag = sim.eps[p]->dma_read(HOST_PCIE_BASE + (1ull << HOST_WINDOW_LOG2) + 0x1000 * uint64_t(p), 64, attr);
          } else if (pick == 1) {
            attr.poisoned = true;
            tag = random_read(sim, p, 256, attr);
          } else {
            tag = random_read(sim, p, sim.chance(0.1) ? 1024 : 256, attr);
          }
          if (tag >= 0) {
            sent[p]++;
            if (pick < 2) ur++;
          }
        }
        return all;
      },
      600000, "10-bit tag reads to be sent");
  wait_dma_idle(sim, 60000);
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.check(done[p].size() == 768, strf("port %d: completions for %zu of the 768 tags 100h to 3FFh", p, done[p].size()));
    sim.dma->check_errors(p);
  }
  sim.note(strf("%d reads per port, %d UR in all, %llu completions checked, every tag 100h to 3FFh completed on "
                "every port",
                per_port, ur, (unsigned long long)sim.dma->completions_checked));
}

static RegisterTest reg_dma_rd_tag10("dma_rd_tag10", dma_rd_tag10);

static void dma_rd_tput_tag10(Sim &sim) {
  watchdog(sim, 400000);
  use_tag10(sim);
  run_named(sim, "dma_rd_tput");
}

static RegisterTest reg_dma_rd_tput_tag10("dma_rd_tput_tag10", dma_rd_tput_tag10);

static void dma_random_tag10(Sim &sim) {
  watchdog(sim, 400000);
  use_tag10(sim);
  run_named(sim, "dma_random");
}

static RegisterTest reg_dma_random_tag10("dma_random_tag10", dma_random_tag10);

// A RELAXED ORDERING COMPLETION BEHIND A WAITING WRITE
// The endpoint answers a CPU read of its status word only after a 128-byte
// host write without RO, whose B comes 3,000 cycles after its W. Writes
// become visible at their B. A completion without RO must wait for the B,
// and one with RO does not.

static void dma_cpl_ro_pass(Sim &sim) {
  watchdog(sim, 800000);
  setup_dma(sim);
  sim.mem->visibility = Visibility::AT_B;
  sim.mem->set_latency(3000, 100);
  sim.mem->set_backpressure(0.8, 0.1);
  const int rounds = 6;
  int checked = 0, passed = 0, waited = 0;
  uint64_t latest_ro = 0;

  for (bool ro : {false, true}) {
    for (int p = 0; p < NUM_PORTS; p++) {
      Endpoint &ep = *sim.eps[p];
      ep.completion_attr = ro ? 2 : 0;
      ep.on_memory_read = [&sim, p](const Tlp &req) {
        Endpoint &e = *sim.eps[p];
        if (req.addr != e.bar0() + STATUS_OFFSET) return true;
        uint64_t area = 0x1000 * (e.dma_sent % 16);
        e.dma_write(host_pcie(p, area), random_bytes(sim, 128));
        return true;
      };
    }
    for (int r = 0; r < rounds; r++) {
      for (int p = 0; p < NUM_PORTS; p++) {
        auto txn = axi_read(sim, uint8_t(0x10 + p), port_mem_base(p) + STATUS_OFFSET, 1, 3);
        auto area = std::make_shared<uint64_t>(0x1000 * (sim.eps[p]->dma_sent % 16));
        uint64_t issued = sim.cycle;
        txn->done = [&, p, ro, area, issued](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) {
          uint64_t axi = sim.dma->expect_host(host_pcie(p, *area));
          int missing = 0;
          for (uint64_t i = 0; i < 128; i++) {
            auto want = sim.dma->image.find(axi + i);
            if (want == sim.dma->image.end() || sim.mem->peek(axi + i) != want->second) missing++;
          }
          checked++;
          if (!ro) {
            sim.check(missing == 0, strf("port %d: status read without RO returned while %d bytes of the write ahead "
                                         "of its completion were not visible", p, missing));
            waited++;
          } else {
            sim.check(missing > 0, strf("port %d: the RO completion waited %llu cycles for the B of the write ahead of it",
                                        p, (unsigned long long)(sim.cycle - issued)));
            if (missing > 0) passed++;
            latest_ro = std::max(latest_ro, sim.cycle - issued);
          }
        };
      }
      wait_idle(sim, 30000);
    }
    wait_dma_idle(sim, 30000);
  }
  sim.check(checked == 2 * rounds * NUM_PORTS, strf("%d of %d status reads answered", checked, 2 * rounds * NUM_PORTS));
  wait_dma_idle(sim, 30000);
  sim.dma->check_memory();
  for (int p = 0; p < NUM_PORTS; p++) sim.dma->check_errors(p);
  sim.note(strf("%d status reads without RO found the write visible, %d with RO passed it (the slowest %llu cycles "
                "after the read)",
                waited, passed, (unsigned long long)latest_ro));
}

static RegisterTest reg_dma_cpl_ro_pass("dma_cpl_ro_pass", dma_cpl_ro_pass);

}  // namespace tdy
