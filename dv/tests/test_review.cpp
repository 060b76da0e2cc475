#include <algorithm>

#include "tb_dpc.h"
#include "tb_p2p.h"
#include "tdy_rc_regs.h"

namespace tdy {

namespace {

constexpr uint64_t READ_AREA = 0x800000;   // read-only half of a port's host area
constexpr uint64_t STATUS_OFFSET = 0x100;  // endpoint BAR0 status word read by the CPU
constexpr uint64_t PEER_AREA = 0x80000;    // BAR offset of the peer reads
constexpr uint64_t SETTLE = 60000;

void watchdog(Sim &sim, uint64_t cycles) { sim.cycle_limit = std::min(sim.cycle_limit, sim.cycle + cycles); }

int random_read(Sim &sim, int port, int max_bytes, const DmaAttr &attr = DmaAttr()) {
  uint64_t offset = READ_AREA + sim.rand_range(0, 0xFFFF);
  uint64_t room = 4096 - offset % 4096;
  int bytes = int(std::min<uint64_t>(room, sim.rand_range(1, max_bytes)));
  return sim.eps[port]->dma_read(host_pcie(port, offset), bytes, attr);
}

void wait_port_back(Sim &sim, int port, const std::string &what) {
  sim.run_until([&] { return sim.macs[port]->up() && sim.eps[port]->dl_state == 3; }, 40000, what + ": link back");
  sim.run_until([&] { return block_dl_active(sim, port); }, 20000, what + ": block in DL_Active");
}

// Own requests of every endpoint with 10-bit tags, Tag[9:8] never 00b, so a
// completion that lost the upper bits matches no read.
void use_tag10(Sim &sim) {
  for (auto &ep : sim.eps) {
    ep->dma_tag_first = 256;
    ep->dma_tag_count = 768;
  }
}

void run_named(Sim &sim, const char *name) {
  for (const TestEntry &t : tests())
    if (std::string(t.name) == name) return t.body(sim);
  fail(strf("no test named %s", name));
}

}  // namespace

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

// PEER READS AT A TARGET THAT GOES DOWN
// Ports 0 and 3 send 64-byte peer reads to port 2, and port 2 goes down a
// chosen number of cycles later. A monitor on port 2's MAC takes the
// sequence number of each read that leaves and the Acks that reach the
// block. At the event a read is queued (not left), left without an Ack, or
// acknowledged. The first two must get exactly one completion, the last its
// real completion or none, and no read gets two.

namespace {

enum class PeerMode { QUEUED, WIRE, UNACKED };

struct PeerRun {
  PeerMode mode;
  uint64_t drop_after;
  bool contain;
};

struct PeerRead {
  int source = 0;
  int seq = -1;
  uint64_t ack_cycle = 0;
  int completions = 0, synthesized = 0;
};

}  // namespace

static void p2p_rd_linkdown(Sim &sim) {
  watchdog(sim, 1500000);
  const int target = 2;
  const int sources[2] = {0, 3};
  Endpoint &ep = *sim.eps[target];
  ep.finite_credits = true;
  ep.advertise[FC_P] = {8, 128};
  ep.advertise[FC_NP] = {4, 4};
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, 256);
  for (int p = 0; p < NUM_PORTS; p++) sim.eps[p]->completion_id = sim.ref->bridge[p].sec << 8;
  PeerModel peer(sim);
  peer.answer_left_reads = true;
  DpcModel dpc(sim);

  // the target endpoint's tag check does not tell requesters apart
  sim.eps[0]->dma_tag_first = 0;
  sim.eps[0]->dma_tag_count = 64;
  sim.eps[3]->dma_tag_first = 192;
  sim.eps[3]->dma_tag_count = 64;

  std::map<uint32_t, PeerRead> reads;
  bool watching = false;
  uint16_t root = peer.root_id(target);
  for (int s : sources) {
    Endpoint &from = *sim.eps[s];
    auto prior = from.on_completion;
    from.on_completion = [&, prior](int p, const Tlp &c) {
      auto it = reads.find((uint32_t(c.requester_id) << 10) | c.tag);
      if (it != reads.end()) {
        it->second.completions++;
        if (c.completer_id == root) it->second.synthesized++;
      }
      prior(p, c);
    };
  }
  sim.monitors.push_back([&] {
    if (!watching || sim.in_reset) return;
    Vtdy_rc &top = *sim.top;
    int p = target;
    if (get_bit(top.o_mac_tx_valid, p) && get_bit(top.i_mac_tx_ready, p) && get_bit(top.o_mac_tx_sop, p) &&
        !get_bit(top.o_mac_tx_dllp, p)) {
      uint8_t h[16];
      for (int i = 0; i < 16; i++) h[i] = get_wide_byte(top.o_mac_tx_data, p * BEAT_BYTES + i);
      bool read = (h[4] & 0x1F) == 0 && !((h[4] >> 5) & 2);
      uint16_t requester = uint16_t((h[8] << 8) | h[9]);
      uint16_t tag = uint16_t(h[10] | (((h[5] >> 7) & 1) << 9) | (((h[5] >> 3) & 1) << 8));
      auto it = reads.find((uint32_t(requester) << 10) | tag);
      if (read && it != reads.end() && it->second.seq < 0) it->second.seq = ((h[2] & 0xF) << 8) | h[3];
    }
    if (get_bit(top.i_mac_rx_valid, p) && get_bit(top.i_mac_rx_dllp, p)) {
      uint8_t type = get_wide_byte(top.i_mac_rx_data, p * BEAT_BYTES);
      if (type != 0x00) return;
      int acked = ((get_wide_byte(top.i_mac_rx_data, p * BEAT_BYTES + 2) & 0xF) << 8) |
                  get_wide_byte(top.i_mac_rx_data, p * BEAT_BYTES + 3);
      for (auto &entry : reads) {
        PeerRead &r = entry.second;
        if (r.seq >= 0 && !r.ack_cycle && (acked - r.seq + SEQ_MOD) % SEQ_MOD < SEQ_MOD / 2) r.ack_cycle = sim.cycle;
      }
    }
  });

  std::vector<PeerRun> runs = {{PeerMode::QUEUED, 300, false}};
  if (sim.full_build) {
    for (uint64_t d : {60, 100, 140, 180, 220, 260, 320, 400}) runs.push_back({PeerMode::WIRE, d, false});
    for (uint64_t d : {150, 300, 600, 1200}) runs.push_back({PeerMode::UNACKED, d, false});
    runs.push_back({PeerMode::UNACKED, 400, true});
  } else {
    runs.push_back({PeerMode::UNACKED, 300, false});
  }

  uint64_t queued_total = 0, unacked_total = 0, acked_total = 0, refused_total = 0, real_total = 0;
  uint64_t base = port_mem_base(target) + PEER_AREA;
  int index = 0;
  for (const PeerRun &run : runs) {
    const char *names[] = {"queued", "wire", "unacked"};
    std::string what = strf("run %d (%s, event %llu cycles after the reads%s)", index++, names[int(run.mode)],
                            (unsigned long long)run.drop_after, run.contain ? ", containment with CPL_CA" : "");

    // completions of acknowledged reads come 150 cycles after the read, so
    // their Ack is always ahead of them
    ep.regions = {{PEER_AREA, 2 * PEER_AREA, Behaviour::DELAY, run.mode == PeerMode::UNACKED ? 1000000u : 150u}};
    ep.hold_np_credits = run.mode == PeerMode::QUEUED;
    ep.send_acks = run.mode != PeerMode::UNACKED;
    reads.clear();
    watching = true;
    for (int i = 0; i < 10; i++)
      for (int s : sources) {
        uint64_t addr = base + 0x1000 * uint64_t(s) + 0x40 * uint64_t((index * 10 + i) % 64);
        int tag = sim.eps[s]->dma_read(addr, 64);
        if (tag < 0) fail(what + ": no free tag");
        PeerRead r;
        r.source = s;
        reads[(uint32_t(sim.eps[s]->dma_requester_id(DmaAttr())) << 10) | uint32_t(tag)] = r;
      }
    sim.step(run.drop_after);

    uint64_t event = sim.cycle;
    if (run.contain) {
      dpc.set_ctl(target, TDY_RC_DPC_TRIGGER_FATAL, true);
      dpc.sw_trigger(target);
      sim.ref->contained[target] = true;
    } else {
      sim.macs[target]->drop_link(400);
    }
    peer.target_down(target, run.contain, run.contain);
    watching = false;
    std::map<uint32_t, int> state;  // 0 queued, 1 left without Ack, 2 acknowledged, 3 Ack within 8 cycles
    int counts[4] = {};
    for (auto &entry : reads) {
      const PeerRead &r = entry.second;
      int s = r.seq < 0 ? 0 : !r.ack_cycle ? 1 : r.ack_cycle + 8 < event ? 2 : 3;
      state[entry.first] = s;
      counts[s]++;
    }

    peer.wait_idle(SETTLE);
    sim.step(3000);
    ep.hold_np_credits = false;
    ep.send_acks = true;
    if (run.contain) {
      dpc.wait_not_busy(target, SETTLE);
      sim.check(dpc.release(target), what + ": BUSY at the release");
      sim.ref->contained[target] = false;
      dpc.set_ctl(target, TDY_RC_DPC_TRIGGER_OFF);
    }
    wait_port_back(sim, target, what);
    sim.step(300);
    peer.target_up(target);

    int refused = 0, real = 0;
    for (auto &entry : reads) {
      const PeerRead &r = entry.second;
      int s = state[entry.first];
      std::string read = strf("%s: read %04x tag %03x from port %d", what.c_str(), entry.first >> 10, entry.first & 0x3FF,
                              r.source);
      sim.check(r.completions <= 1, strf("%s got %d completions", read.c_str(), r.completions));
      if (s == 0 || s == 1)
        sim.check(r.completions == 1, strf("%s, %s at the event, got %d completions, expected one", read.c_str(),
                                           s ? "sent without an Ack" : "queued", r.completions));
      if (s == 2)
        sim.check(r.synthesized == 0, strf("%s, acknowledged at the event, got a completion from the root complex",
                                           read.c_str()));
      refused += r.synthesized;
      real += r.completions - r.synthesized;
    }
    queued_total += counts[0];
    unacked_total += counts[1];
    acked_total += counts[2];
    refused_total += refused;
    real_total += real;
    sim.note(strf("%s: %d queued, %d sent without an Ack, %d acknowledged, %d acknowledged in the last 8 cycles; "
                  "%d answered by the root complex, %d by the target",
                  what.c_str(), counts[0], counts[1], counts[2], counts[3], refused, real));

    uint32_t unc = regs_unc_status(sim, target);
    uint32_t allowed = run.contain ? 0 : TDY_RC_UNC_SURPRISE_DOWN;
    sim.check(!(unc & ~allowed), strf("%s: port %d UNC_STATUS %08x", what.c_str(), target, unc));
    for (int s : sources) {
      uint32_t own = regs_unc_status(sim, s);
      sim.check(!(own & ~TDY_RC_UNC_UR), strf("%s: port %d UNC_STATUS %08x", what.c_str(), s, own));
    }
    for (int p = 0; p < NUM_PORTS; p++) {
      regs_clear_status(sim, p);
      sim.dma->unc_expected[p] = 0;
      sim.dma->first_header[p].clear();
      peer.ur_allowed[p] = false;
    }
  }

  if (sim.full_build)
    sim.check(queued_total && unacked_total && acked_total,
              strf("the runs did not meet every state (%llu queued, %llu unacknowledged, %llu acknowledged)",
                   (unsigned long long)queued_total, (unsigned long long)unacked_total, (unsigned long long)acked_total));
  peer.wait_idle(SETTLE);
  wait_dma_idle(sim, SETTLE);
  peer.check_end();
  sim.note(strf("%llu reads queued, %llu sent without an Ack and %llu acknowledged at the events; %llu answered by the "
                "root complex, %llu by the target",
                (unsigned long long)queued_total, (unsigned long long)unacked_total, (unsigned long long)acked_total,
                (unsigned long long)refused_total, (unsigned long long)real_total));
  sim.note(peer.summary());
}

static RegisterTest reg_p2p_rd_linkdown("p2p_rd_linkdown", p2p_rd_linkdown);

// READ TRACKER SHARED BETWEEN PORTS
// Containment is off and the endpoint of port 1 never answers reads of
// 40000h to 80000h, so CPU reads to it hold its 64 tags and then wait in the
// tracker until their completion timeout (30 us). The other ports carry the
// same read workload with and without that stall.

namespace {

constexpr int STALLED = 1;
constexpr uint64_t STALL_AREA = 0x40000;

struct Workload {
  uint64_t start = 0;
  uint64_t last[NUM_PORTS] = {};
  uint64_t bytes[NUM_PORTS] = {};
  int left = 0;
};

void start_workload(Sim &sim, Workload &w, int reads) {
  w.start = sim.cycle;
  for (int i = 0; i < reads; i++)
    for (int p = 0; p < NUM_PORTS; p++) {
      if (p == STALLED) continue;
      auto txn = axi_read(sim, uint8_t(0x20 + 4 * p + i % 4), port_mem_base(p) + 0x1000 * uint64_t(i % 60), 8, 6);
      w.left++;
      w.bytes[p] += 512;
      txn->done = [&sim, &w, p](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) {
        w.last[p] = sim.cycle;
        w.left--;
      };
    }
}

}  // namespace

static void rd_tracker_share(Sim &sim) {
  watchdog(sim, 1000000);
  setup_fabric(sim);
  DpcModel dpc(sim);
  for (int p = 0; p < NUM_PORTS; p++) dpc.set_ctl(p, TDY_RC_DPC_TRIGGER_OFF);
  Endpoint &ep = *sim.eps[STALLED];
  ep.regions = {{STALL_AREA, 2 * STALL_AREA, Behaviour::DROP, 0}};
  regs_set_cto(sim, STALLED, 30);
  sim.ref->cto_us[STALLED] = 30;
  sim.cpu->r_backpressure = 0;
  sim.cpu->valid_gap = 0;
  sim.cpu->max_reads = 512;

  uint64_t seen = 0;
  auto prior = ep.on_request;
  ep.on_request = [&, prior](int p, const Tlp &t) {
    if (t.kind() == K_MRD && t.addr >= ep.bar0() + STALL_AREA && t.addr < ep.bar0() + 2 * STALL_AREA) seen++;
    prior(p, t);
  };
  // Every read to the stalled port ends in SLVERR: past its 96 outstanding
  // splits at once without a TLP, the others at their completion timeout.
  int stall_done = 0, stall_okay = 0;
  auto stall_reads = [&](int count) {
    for (int i = 0; i < count; i++) {
      auto txn = axi_read(sim, uint8_t(0x41 + i % 4), port_mem_base(STALLED) + STALL_AREA + 0x40 * uint64_t(i), 1, 6);
      txn->done = [&](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &resp) {
        stall_done++;
        for (int r : resp)
          if (r != 2) stall_okay++;
      };
    }
  };

  // one port alone keeps all 64 tags busy
  stall_reads(96);
  sim.run_until([&] { return seen >= 64; }, 8000, "64 reads held at port 1 alone");
  sim.step(1000);
  sim.check(seen == 64, strf("port 1 alone has %llu reads at its endpoint, expected all 64 tags busy", (unsigned long long)seen));
  sim.note(strf("port 1 alone: %llu reads held at the endpoint", (unsigned long long)seen));
  wait_idle(sim, 100000);

  // baseline
  const int reads = 96;
  Workload base;
  start_workload(sim, base, reads);
  sim.run_until([&] { return base.left == 0; }, 100000, "baseline workload");
  wait_idle(sim, 100000);

  // the same workload behind 256 reads that port 1 never answers
  seen = 0;
  uint64_t issued = 0;
  auto prior_issue = sim.cpu->on_issue;
  sim.cpu->on_issue = [&, prior_issue](const std::shared_ptr<AxiTxn> &txn) {
    issued++;
    prior_issue(txn);
  };
  stall_reads(256);
  for (uint64_t wait = 0; issued < 256 && wait < 3000; wait++) sim.step();
  sim.cpu->on_issue = prior_issue;
  sim.note(strf("%llu of the 256 reads to port 1 taken on AR before the workload", (unsigned long long)issued));
  Workload stalled;
  start_workload(sim, stalled, reads);
  sim.run_until([&] { return stalled.left == 0; }, 200000, "workload beside the stalled port");

  for (int p = 0; p < NUM_PORTS; p++) {
    if (p == STALLED) continue;
    double before = double(base.bytes[p]) / double(base.last[p] - base.start);
    double after = double(stalled.bytes[p]) / double(stalled.last[p] - stalled.start);
    sim.note(strf("port %d: %.2f bytes per cycle without the stall, %.2f with it, %.1f %%", p, before, after,
                  100.0 * after / before));
    sim.check(after >= 0.95 * before, strf("port %d keeps %.1f %% of its baseline read throughput, expected 95 %%", p,
                                           100.0 * after / before));
  }
  sim.note(strf("port 1 held %llu reads at its endpoint during the stall", (unsigned long long)seen));
  wait_idle(sim, 400000);
  sim.check(stall_done == 96 + 256, strf("%d of %d reads to port 1 answered", stall_done, 96 + 256));
  sim.check(stall_okay == 0, strf("%d beats of reads to port 1 not answered SLVERR", stall_okay));
}

static RegisterTest reg_rd_tracker_share("rd_tracker_share", rd_tracker_share);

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
