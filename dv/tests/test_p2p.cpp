#include "tb_dpc.h"
#include "tb_p2p.h"
#include "tb_switch.h"
#include "tdy_rc_regs.h"

namespace tdy {

constexpr double LINK_CAPACITY = 24.6;        // TLP bytes per cycle of a x4 Gen4 link
constexpr int SWITCH_PORT = 3;
constexpr uint64_t PEER_AREA = 0x80000;       // BAR offset of the peer areas
constexpr uint64_t REQUESTER_AREA = 0x10000;  // one per requester in every target
constexpr uint64_t WRITE_AREA = 0x8000;       // written only; the blocks above it are written, then read
constexpr uint64_t BLOCK = 512;
constexpr int BLOCKS = int((REQUESTER_AREA - WRITE_AREA) / BLOCK);
constexpr int SPARE_BLOCKS = 8;  // at the top of each area, never written
constexpr uint64_t FUNCTION_OFFSET = 0x400000;  // BAR of the first function below the switch
constexpr uint64_t HOST_READ_AREA = 0x800000;
constexpr uint64_t SETTLE = 60000;

// BENCH
// Ports 0 to 2 have their endpoint. With the switch, port 3 has two
// functions below a switch, and their requests go out on the switch's link
// with their own requester IDs.

struct Requester {
  int port;
  int id;     // requester ID, -1 for the endpoint's own
  int index;  // area in every target
};

struct Target {
  int port;
  uint64_t bar;
  Endpoint *ep;
};

struct P2pBench {
  P2pBench(Sim &sim, bool with_switch, int limited_port = -1);
  void config_below(bool write, int bus, int dev, int reg, uint32_t data);
  uint64_t area(const Target &to, const Requester &from) const { return to.bar + PEER_AREA + REQUESTER_AREA * from.index; }
  uint16_t requester_id(const Requester &r) const;
  void write(const Requester &from, uint64_t addr, int bytes, bool ro = false, uint8_t at = 0, bool ido = false);
  int read(const Requester &from, uint64_t addr, int bytes, uint8_t at = 0);
  void settle();
  void check_errors(int port, bool ur_optional = false);
  void finish();

  Sim &sim;
  int sec = 0;  // secondary bus of the switch port
  std::unique_ptr<PcieSwitch> sw;
  std::unique_ptr<Endpoint> below[2];
  std::unique_ptr<PeerModel> peer;
  std::vector<Requester> requesters;
  std::vector<Target> targets;
  uint64_t serial = 1ull << 52;
};

static uint32_t bridge_window(uint64_t base, uint64_t limit) {
  return uint32_t(((base >> 16) & 0xFFF0) | (((limit >> 16) & 0xFFF0) << 16));
}

// Each source endpoint draws tags from its own quarter.
static void split_tags(Sim &sim) {
  for (int p = 0; p < NUM_PORTS; p++) {
    Endpoint &ep = *sim.eps[p];
    for (int tag = 0; tag < 256; tag++)
      if (tag / 64 != p) ep.dma_tag_busy[tag] = true;
    ep.dma_tag_limit = 256;
  }
}

// A limited port's endpoint advertises few credits, so that a test can stop
// its queues by holding the credit returns.
P2pBench::P2pBench(Sim &s, bool with_switch, int limited_port) : sim(s) {
  if (limited_port >= 0) {
    Endpoint &ep = *sim.eps[limited_port];
    ep.finite_credits = true;
    ep.advertise[FC_P] = {8, 128};
    ep.advertise[FC_NP] = {4, 4};
  }
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, 256);
  for (int p = 0; p < NUM_PORTS; p++) sim.eps[p]->completion_id = sim.ref->bridge[p].sec << 8;

  if (with_switch) {
    int port = SWITCH_PORT;
    uint64_t base = port_mem_base(port);
    sw.reset(new PcieSwitch(sim, 0x1D5C, 0x8000));
    for (int d = 0; d < 2; d++) {
      below[d].reset(new Endpoint(sim, port));
      below[d]->device_id = uint16_t(0x7100 + 0x100 * d);
      sw->add_downstream(d, 0x1D5C, uint16_t(0x8001 + d));
      sw->attach(d, *below[d]);
    }
    sw->connect(*sim.eps[port]);
    PcieSwitch *model = sw.get();
    sim.monitors.push_back([model] { model->tick(); });

    // The reference model of the CPU path knows one endpoint per port, so
    // the configuration below the switch is told as local accesses.
    sec = sim.ref->bridge[port].sec;
    int sub = sim.ref->bridge[port].sub;
    sim.ref->bridge[port].sec = sim.ref->bridge[port].sub = 0;
    config_below(true, sec, 0, 0x18, uint32_t(sec | ((sec + 1) << 8) | ((sec + 3) << 16)));
    config_below(true, sec, 0, 0x20, bridge_window(base, base + PORT_MEM_STRIDE - 1));
    config_below(true, sec, 0, 0x04, 0x6);
    for (int d = 0; d < 2; d++) {
      int bus = sec + 2 + d;
      uint64_t bar = base + FUNCTION_OFFSET + 0x100000 * uint64_t(d);
      config_below(true, sec + 1, d, 0x18, uint32_t((sec + 1) | (bus << 8) | (bus << 16)));
      config_below(true, sec + 1, d, 0x20, bridge_window(bar, bar + 0xFFFFF));
      config_below(true, sec + 1, d, 0x04, 0x6);
      config_below(true, bus, 0, 0x10, uint32_t(bar));
      config_below(true, bus, 0, 0x04, 0x6);
      below[d]->completion_id = bus << 8;
    }
    wait_idle(sim, 20000);
    sim.ref->bridge[port].sec = uint8_t(sec);
    sim.ref->bridge[port].sub = uint8_t(sub);
    for (int d = 0; d < 2; d++)
      sim.check(below[d]->bar0() == base + FUNCTION_OFFSET + 0x100000 * uint64_t(d) && (below[d]->config[0x04] & 2),
                strf("function %d below the switch not set up", d));
  }

  peer.reset(new PeerModel(sim));
  split_tags(sim);
  int index = 0;
  for (int p = 0; p < NUM_PORTS; p++) {
    if (with_switch && p == SWITCH_PORT) {
      peer->add_switch(p, *sim.eps[p]);
      for (int d = 0; d < 2; d++) {
        peer->add_function(p, *below[d]);
        requesters.push_back({p, (sec + 2 + d) << 8, index++});
        targets.push_back({p, port_mem_base(p) + FUNCTION_OFFSET + 0x100000 * uint64_t(d), below[d].get()});
      }
    } else {
      requesters.push_back({p, -1, index++});
      targets.push_back({p, port_mem_base(p), sim.eps[p].get()});
    }
  }
}

void P2pBench::config_below(bool write, int bus, int dev, int reg, uint32_t data) {
  auto txn = std::make_shared<AxiTxn>();
  txn->write = write;
  txn->id = 0xD0;
  txn->addr = ecam_addr(sim, bus, dev, 0, reg);
  txn->size = 2;
  txn->serial = serial++;
  txn->forced = int(Outcome::LOCAL);
  if (write) {
    int lane = txn->addr % AXI_BYTES;
    txn->wdata.assign(1, Bytes(AXI_BYTES, 0));
    for (int i = 0; i < 4; i++) txn->wdata[0][lane + i] = uint8_t(data >> (8 * i));
    txn->wstrb.assign(1, 0xFull << lane);
  }
  sim.cpu->submit(txn);
  wait_idle(sim, 20000);  // a port holds at most four configuration writes
}

uint16_t P2pBench::requester_id(const Requester &r) const {
  return r.id >= 0 ? uint16_t(r.id) : uint16_t(sim.eps[r.port]->captured_bus << 8);
}

void P2pBench::write(const Requester &from, uint64_t addr, int bytes, bool ro, uint8_t at, bool ido) {
  DmaAttr attr;
  attr.requester_id = from.id;
  attr.ro = ro;
  attr.at = at;
  attr.ido = ido;
  sim.eps[from.port]->dma_write(addr, random_bytes(sim, size_t(bytes)), attr);
}

int P2pBench::read(const Requester &from, uint64_t addr, int bytes, uint8_t at) {
  DmaAttr attr;
  attr.requester_id = from.id;
  attr.at = at;
  Endpoint &ep = *sim.eps[from.port];
  int tag = ep.dma_read(addr, bytes, attr);
  if (tag >= 0) return tag;
  sim.run_until([&] { return (tag = ep.dma_read(addr, bytes, attr)) >= 0; }, SETTLE, "a free tag");
  return tag;
}

void P2pBench::settle() {
  peer->wait_idle(SETTLE);
  wait_dma_idle(sim, SETTLE);
  peer->wait_idle(SETTLE);
}

// UNC_STATUS, FIRST_ERR and the header log against the inbound model, then
// cleared for the next step. UNC_UR is left out where a request met a target
// going down, and the first error is then not compared.
void P2pBench::check_errors(int port, bool ur_optional) {
  uint32_t unc = regs_unc_status(sim, port);
  peer->check_unrouted_ur(port, unc, ur_optional);
  uint32_t want = sim.dma->unc_expected[port];
  const Bytes &header = sim.dma->first_header[port];
  if (ur_optional) {
    sim.check((unc & ~TDY_RC_UNC_UR) == (want & ~TDY_RC_UNC_UR),
              strf("port %d: UNC_STATUS %08x, expected %08x with UR optional", port, unc, want));
  } else {
    sim.check(unc == want, strf("port %d: UNC_STATUS %08x, expected %08x", port, unc, want));
    if (unc == want && want && !header.empty()) regs_check_first_error(sim, port, sim.dma->first_error[port], header);
  }
  regs_clear_status(sim, port);
  sim.dma->unc_expected[port] = 0;
  sim.dma->first_header[port].clear();
  peer->ur_allowed[port] = false;
}

void P2pBench::finish() {
  settle();
  for (int p = 0; p < NUM_PORTS; p++) check_errors(p);
  peer->check_end();
  peer->check_memory();
  sim.dma->check_memory();
  sim.note(peer->summary());
  sim.note(strf("inbound: %llu bursts and %llu completions checked", (unsigned long long)sim.dma->bursts_checked,
                (unsigned long long)sim.dma->completions_checked));
}

// TRAFFIC
// A write lies inside one 4 KB page and one MPS. Reads go to blocks that
// their requester wrote just before and never writes again, so the data is
// known whatever the order between requesters.

// The DWs a write touches, not its bytes, must fit in MPS.
static int fit_mps(uint64_t start, int bytes, int mps) { return std::min(bytes, mps - int(start & 3)); }

static void random_write(P2pBench &b, const Requester &from, const Target &to, int mps, double ro_rate, double ido_rate = 0) {
  uint64_t page = b.area(to, from) + 4096 * b.sim.rand_range(0, WRITE_AREA / 4096 - 1);
  int bytes = int(b.sim.rand_range(1, uint64_t(mps)));
  uint64_t start = page + b.sim.rand_range(0, 4096 - uint64_t(bytes));
  bool ro = b.sim.chance(ro_rate);
  b.write(from, start, fit_mps(start, bytes, mps), ro, 0, b.sim.chance(ido_rate));
}

struct BlockCursor {
  int next[16][16] = {};
};

static void write_then_read(P2pBench &b, BlockCursor &cursor, const Requester &from, const Target &to, size_t target_index) {
  int &n = cursor.next[from.index][target_index];
  if (n >= BLOCKS - SPARE_BLOCKS) fail("test uses more read blocks than an area holds");
  uint64_t block = b.area(to, from) + WRITE_AREA + BLOCK * uint64_t(n++);
  int pieces = int(b.sim.rand_range(1, 2));
  for (int i = 0; i < pieces; i++) {
    uint64_t start = block + b.sim.rand_range(0, BLOCK - 8);
    int bytes = int(b.sim.rand_range(1, std::min<uint64_t>(256, block + BLOCK - start)));
    b.write(from, start, fit_mps(start, bytes, 256), false);
  }
  int reads = int(b.sim.rand_range(1, 2));
  for (int i = 0; i < reads; i++) {
    uint64_t start = block + b.sim.rand_range(0, BLOCK - 1);
    int bytes = int(b.sim.rand_range(1, block + BLOCK - start));
    b.read(from, start, bytes);
  }
}

static size_t target_of_port(const P2pBench &b, int port, int which = 0) {
  for (size_t i = 0; i < b.targets.size(); i++)
    if (b.targets[i].port == port && which-- == 0) return i;
  fail(strf("no target on port %d", port));
}

static const Requester &requester_on(const P2pBench &b, int port, int which = 0) {
  for (const Requester &r : b.requesters)
    if (r.port == port && which-- == 0) return r;
  fail(strf("no requester on port %d", port));
}

// Both directions between ports 0 and 1, and between port 2 and the
// functions below the switch on port 3.
static std::vector<std::pair<int, size_t>> standard_pairs(const P2pBench &b) {
  std::vector<std::pair<int, size_t>> pairs;
  auto add = [&](const Requester &from, size_t to) {
    int index = 0;
    for (size_t i = 0; i < b.requesters.size(); i++)
      if (&b.requesters[i] == &from) index = int(i);
    pairs.push_back({index, to});
  };
  add(requester_on(b, 0), target_of_port(b, 1));
  add(requester_on(b, 1), target_of_port(b, 0));
  add(requester_on(b, 2), target_of_port(b, 3, 0));
  add(requester_on(b, 2), target_of_port(b, 3, 1));
  add(requester_on(b, 3, 0), target_of_port(b, 2));
  add(requester_on(b, 3, 1), target_of_port(b, 2));
  return pairs;
}

// PEER WRITES

// A third of the writes carry IDO, which every target must see unchanged.
static void p2p_wr(Sim &sim) {
  P2pBench b(sim, true);
  uint64_t ido_arrived[NUM_PORTS] = {};
  for (const Target &t : b.targets) {
    auto prior = t.ep->on_request;
    t.ep->on_request = [&ido_arrived, prior](int port, const Tlp &tlp) {
      if (tlp.kind() == K_MWR && (tlp.attr & 4)) ido_arrived[port]++;
      if (prior) prior(port, tlp);
    };
  }
  auto pairs = standard_pairs(b);
  for (int round = 0; round < 40; round++) {
    for (auto &pair : pairs) {
      int writes = int(sim.rand_range(1, 3));
      for (int i = 0; i < writes; i++) random_write(b, b.requesters[pair.first], b.targets[pair.second], 256, 0.3, 0.3);
    }
    sim.step(sim.rand_range(0, 150));
  }
  b.finish();
  for (int p = 0; p < NUM_PORTS; p++) {
    if (sim.full_build)
      sim.check(ido_arrived[p] > 0, strf("port %d: no peer write arrived with IDO", p));
    else
      sim.check(ido_arrived[p] == 0, strf("port %d: %llu writes with IDO went down the link in the reduced build", p,
                                          (unsigned long long)ido_arrived[p]));
  }
  sim.note(strf("peer writes with IDO at ports 0 to 3: %llu %llu %llu %llu", (unsigned long long)ido_arrived[0],
                (unsigned long long)ido_arrived[1], (unsigned long long)ido_arrived[2], (unsigned long long)ido_arrived[3]));
}

static RegisterTest reg_p2p_wr("p2p_wr", p2p_wr);

// PEER REQUESTS ABOVE 4 GB
// Every port gets a 64-bit prefetchable window, so peer requests carry 4-DW
// headers. No BAR lies there: the endpoints drop the writes and answer the
// reads UR, and the switch answers UR for its port, so the checks are on the
// TLPs and completions as they arrive.

constexpr uint64_t PREF_BASE = 0x1000000000ull;

static void p2p_wr64(Sim &sim) {
  P2pBench b(sim, true);
  PeerModel &peer = *b.peer;
  for (int p = 0; p < NUM_PORTS; p++) {
    uint64_t base = PREF_BASE + PORT_MEM_STRIDE * uint64_t(p), limit = base + PORT_MEM_STRIDE - 1;
    cfg_write(sim, 0, p, 0, 0x24, bridge_window(base, limit));
    cfg_write(sim, 0, p, 0, 0x28, uint32_t(base >> 32));
    cfg_write(sim, 0, p, 0, 0x2C, uint32_t(limit >> 32));
    peer.pref_base[p] = base;
    peer.pref_limit[p] = limit;
  }
  auto pairs = standard_pairs(b);
  for (int round = 0; round < 30; round++) {
    for (auto &pair : pairs) {
      const Requester &from = b.requesters[pair.first];
      uint64_t area = PREF_BASE + PORT_MEM_STRIDE * uint64_t(b.targets[pair.second].port) + REQUESTER_AREA * from.index;
      uint64_t page = area + 4096 * sim.rand_range(0, 3);
      int bytes = int(sim.rand_range(1, 256));
      uint64_t start = page + sim.rand_range(0, 4096 - uint64_t(bytes));
      b.write(from, start, fit_mps(start, bytes, 256), sim.chance(0.3));
      if (sim.chance(0.5)) {
        int length = int(sim.rand_range(1, 512));
        b.read(from, page + sim.rand_range(0, 4096 - uint64_t(length)), length);
      }
    }
    sim.step(sim.rand_range(0, 150));
  }
  b.finish();
  if (sim.full_build) sim.check(peer.writes_arrived > 0 && peer.completions_forwarded > 0, "no 4-DW peer request forwarded");
}

static RegisterTest reg_p2p_wr64("p2p_wr64", p2p_wr64);

// PEER READS
// Reads follow writes of their own requester to the same bytes. Ports 0 and
// 1 answer some peer reads only after a peer write of their own to the
// requester, which the completion must not pass.

static void p2p_rd(Sim &sim) {
  P2pBench b(sim, true);
  auto pairs = standard_pairs(b);
  BlockCursor cursor;
  uint64_t producer_writes = 0;
  for (int p = 0; p < 2; p++) {
    sim.eps[p]->on_memory_read = [&, p](const Tlp &req) {
      int from = req.requester_id >> 8;
      int q = 1 - p;
      if (from != sim.ref->bridge[q].sec || !sim.chance(0.5)) return true;
      const Requester &me = requester_on(b, p);
      const Target &them = b.targets[target_of_port(b, q)];
      uint64_t flag = b.area(them, me) + 4096 * sim.rand_range(0, WRITE_AREA / 4096 - 1) + 64 * sim.rand_range(0, 63);
      b.write(me, flag, 64);
      producer_writes++;
      return true;
    };
  }
  for (int round = 0; round < 24; round++) {
    for (auto &pair : pairs) {
      const Requester &from = b.requesters[pair.first];
      const Target &to = b.targets[pair.second];
      write_then_read(b, cursor, from, to, pair.second);
      if (sim.chance(0.5)) {
        uint64_t spare = b.area(to, from) + WRITE_AREA + BLOCK * (BLOCKS - SPARE_BLOCKS);
        b.read(from, spare + sim.rand_range(0, BLOCK * (SPARE_BLOCKS - 1)), int(sim.rand_range(1, 512)));
      }
    }
    sim.step(sim.rand_range(0, 300));
  }
  b.settle();
  for (int p = 0; p < 2; p++) sim.eps[p]->on_memory_read = nullptr;
  sim.note(strf("%llu completions sent behind a peer write to their requester", (unsigned long long)producer_writes));
  b.finish();
  sim.check(b.peer->reads_completed > 0 || !sim.full_build, "no peer read completed");
}

static RegisterTest reg_p2p_rd("p2p_rd", p2p_rd);

// PEER TRAFFIC WITH HOST DMA

static void p2p_mix(Sim &sim) {
  P2pBench b(sim, true);
  BlockCursor cursor;
  uint64_t next_host[NUM_PORTS] = {};
  for (int round = 0; round < 60; round++) {
    for (size_t r = 0; r < b.requesters.size(); r++) {
      const Requester &from = b.requesters[r];
      size_t t = size_t(sim.rand_range(0, b.targets.size() - 1));
      if (b.targets[t].port == from.port) t = (t + 2) % b.targets.size();
      if (b.targets[t].port == from.port) continue;
      const Target &to = b.targets[t];
      switch (sim.rand_range(0, 4)) {
        case 0:
          random_write(b, from, to, 256, 0.3);
          break;
        case 1:
          write_then_read(b, cursor, from, to, t);
          break;
        case 2: {
          DmaAttr attr;
          attr.requester_id = from.id;
          attr.ro = sim.chance(0.3);
          int bytes = int(sim.rand_range(4, 256));
          uint64_t start = host_pcie(from.port, (next_host[from.port] += 0x200) % 0x400000);
          sim.eps[from.port]->dma_write(start, random_bytes(sim, size_t(bytes)), attr);
          break;
        }
        case 3: {
          uint64_t start = host_pcie(from.port, HOST_READ_AREA + 0x200 * sim.rand_range(0, 1023));
          b.read(from, start, int(sim.rand_range(4, 512)));
          break;
        }
        default:
          random_write(b, from, to, 64, 0);
      }
    }
    sim.step(sim.rand_range(0, 120));
  }
  b.finish();
}

static RegisterTest reg_p2p_mix("p2p_mix", p2p_mix);

// THROUGHPUT OF PEER POSTED WRITES
// Port p writes 256-byte MemWr to port p xor 1, as fast as its link and
// credits take them. The figure is the TLP rate that reaches each target
// endpoint; no target is set for it.

static void p2p_tput(Sim &sim) {
  P2pBench b(sim, false);
  sim.mem->set_latency(200, 300);
  uint64_t next[NUM_PORTS] = {};
  bool feeding = true;
  sim.monitors.push_back([&] {
    if (!feeding) return;
    for (int p = 0; p < NUM_PORTS; p++) {
      if (sim.eps[p]->tl_out.size() >= 8) continue;
      const Target &to = b.targets[target_of_port(b, p ^ 1)];
      b.write(b.requesters[size_t(p)], b.area(to, b.requesters[size_t(p)]) + next[p] % WRITE_AREA, 256);
      next[p] += 256;
    }
  });
  const uint64_t warmup = 1500, window = 4000;
  sim.step(warmup);
  uint64_t start[NUM_PORTS];
  for (int p = 0; p < NUM_PORTS; p++) start[p] = b.peer->payload_arrived[p];
  sim.step(window);
  feeding = false;
  if (!sim.full_build) sim.note("no peer route in the reduced build, every peer write is dropped as UR");
  for (int p = 0; p < NUM_PORTS && sim.full_build; p++) {
    double tlps = double(b.peer->payload_arrived[p] - start[p]) / 256.0;
    double rate = tlps * 280.0 / double(window);
    sim.note(strf("256-byte peer MemWr from port %d to port %d: %.2f TLP bytes per cycle, %.1f %% of link capacity", p ^ 1, p,
                  rate, 100.0 * rate / LINK_CAPACITY));
  }
  b.finish();
  if (sim.full_build) sim.check(b.peer->writes_arrived == b.peer->writes_sent, "peer writes lost");
}

static RegisterTest reg_p2p_tput("p2p_tput", p2p_tput);

// ACCESS CONTROL

static void acs_pair(P2pBench &b, const Requester &from, const Target &to, int id, uint8_t at = 0) {
  Requester as = from;
  as.id = id;
  uint64_t area = b.area(to, from);
  b.write(as, area + 0x100 * b.sim.rand_range(0, 15), 64, false, at);
  b.read(as, area + WRITE_AREA + BLOCK * b.sim.rand_range(BLOCKS - SPARE_BLOCKS, BLOCKS - 1), 64, at);
}

static void p2p_acs(Sim &sim) {
  P2pBench b(sim, false);
  PeerModel &peer = *b.peer;
  const Requester &r0 = b.requesters[0], &r1 = b.requesters[1], &r2 = b.requesters[2];
  const Target &t0 = b.targets[0], &t1 = b.targets[1], &t2 = b.targets[2], &t3 = b.targets[3];
  int own0 = b.requester_id(r0);
  auto step_done = [&](const char *what) {
    b.settle();
    sim.note(strf("%s: UNC_STATUS of ports 0 to 3 %08x %08x %08x %08x", what, sim.dma->unc_expected[0],
                  sim.dma->unc_expected[1], sim.dma->unc_expected[2], sim.dma->unc_expected[3]));
    for (int p = 0; p < NUM_PORTS; p++) b.check_errors(p);
  };

  // registers: every field stored in the full build, zero in the reduced one
  for (int p = 0; p < NUM_PORTS; p++) {
    peer.set_acs(p, TDY_RC_PORT_ACS_CTL_MASK, TDY_RC_PORT_ACS_EGRESS_PORT_MASK);
    peer.set_acs(p, 0, 0);
    regs_check_error_bit(sim, p, TDY_RC_UNC_ACS, "ACS");
  }

  // source validation: bus 55h lies outside port 0's range, 15h inside
  peer.set_acs(0, TDY_RC_ACS_SOURCE_VALIDATION, 0);
  acs_pair(b, r0, t1, 0x5500);
  acs_pair(b, r0, t1, 0x1500);
  acs_pair(b, r0, t1, own0);
  DmaAttr outside;
  outside.requester_id = 0x5500;
  sim.eps[0]->dma_write(host_pcie(0, 0x1000), random_bytes(sim, 128), outside);
  sim.eps[0]->dma_read(host_pcie(0, HOST_READ_AREA), 128, outside);
  step_done("source validation on");
  peer.set_acs(0, 0, 0);
  Requester stray = r0;
  stray.id = 0x5500;
  b.write(stray, b.area(t1, r0) + 0x800, 64);
  sim.eps[0]->dma_write(host_pcie(0, 0x2000), random_bytes(sim, 128), outside);
  step_done("source validation off");

  // translation blocking: AT 10b is UR without it and an ACS violation with it
  for (bool blocking : {false, true}) {
    peer.set_acs(1, blocking ? TDY_RC_ACS_TRANSLATION_BLOCKING : 0, 0);
    acs_pair(b, r1, t0, -1, 2);
    DmaAttr translated;
    translated.at = 2;
    sim.eps[1]->dma_write(host_pcie(1, 0x1000), random_bytes(sim, 64), translated);
    acs_pair(b, r1, t0, -1, 0);
    step_done(blocking ? "translation blocking on" : "translation blocking off");
  }
  peer.set_acs(1, 0, 0);

  // request redirect: peer addresses go to the inbound windows, where window
  // 1 maps the bridge windows of every port to host memory
  InWindow bridges;
  bridges.enable = true;
  bridges.base = MEM_BASE;
  bridges.size_log2 = 26;
  bridges.translation = 0x0300000000ull;
  regs_set_inbound_window(sim, 1, bridges);
  for (bool redirect : {true, false}) {
    peer.set_acs(2, redirect ? TDY_RC_ACS_REQ_REDIRECT : 0, 0);
    acs_pair(b, r2, t3, -1);
    acs_pair(b, r2, t0, -1);
    b.write(r2, t2.bar + PEER_AREA, 32);  // own window, UR either way
    step_done(redirect ? "request redirect on" : "request redirect off");
  }
  bridges.enable = false;
  regs_set_inbound_window(sim, 1, bridges);
  peer.set_acs(2, TDY_RC_ACS_REQ_REDIRECT, 0);
  acs_pair(b, r2, t3, -1);
  step_done("request redirect without an inbound window");
  peer.set_acs(2, 0, 0);

  // egress control: port 0 may not reach port 1, still reaches port 2; the
  // vector alone does nothing; completions routed by ID are never blocked
  peer.set_acs(0, TDY_RC_ACS_EGRESS_CONTROL, 1u << 1);
  acs_pair(b, r0, t1, -1);
  acs_pair(b, r0, t2, -1);
  step_done("egress control on, port 1 blocked");
  peer.set_acs(0, 0, 1u << 1);
  acs_pair(b, r0, t1, -1);
  step_done("egress vector without egress control");
  peer.set_acs(0, 0, 0);
  peer.set_acs(1, TDY_RC_ACS_EGRESS_CONTROL, 1u << 0);
  acs_pair(b, r0, t1, -1);
  acs_pair(b, r1, t0, -1);
  step_done("egress control on port 1, port 0 blocked");
  peer.set_acs(1, 0, 0);

  // the stored-only fields change nothing
  uint32_t stored = TDY_RC_ACS_CPL_REDIRECT | TDY_RC_ACS_UPSTREAM_FORWARDING | TDY_RC_ACS_DIRECT_TRANSLATED;
  for (int p = 0; p < NUM_PORTS; p++) peer.set_acs(p, stored, TDY_RC_PORT_ACS_EGRESS_PORT_MASK);
  for (int p = 0; p < NUM_PORTS; p++) {
    const Target &to = b.targets[size_t((p + 1) % NUM_PORTS)];
    acs_pair(b, b.requesters[size_t(p)], to, -1);
    acs_pair(b, b.requesters[size_t(p)], to, -1, 2);
  }
  step_done("completion redirect, upstream forwarding and direct translated set");
  for (int p = 0; p < NUM_PORTS; p++) peer.set_acs(p, 0, 0);
  b.finish();
}

static RegisterTest reg_p2p_acs("p2p_acs", p2p_acs);

// COMPLETIONS ROUTED BY ID

static void p2p_cpl(Sim &sim) {
  P2pBench b(sim, false);
  const int from = 2;
  auto completion = [&](uint16_t requester, uint16_t tag) {
    Tlp c;
    c.fmt = 2;
    c.type = 0x0A;
    c.length = 1;
    c.completer_id = uint16_t(sim.ref->bridge[from].sec << 8);
    c.requester_id = requester;
    c.tag = tag;
    c.byte_count = 4;
    c.payload = random_bytes(sim, 4);
    sim.eps[from]->queue_tlp(c);
  };

  // completions as they first leave the completer's endpoint
  std::vector<Bytes> sent;
  Endpoint &completer = *sim.eps[from];
  auto prior_sent = completer.on_sent;
  completer.on_sent = [&sent, prior_sent](int port, const Bytes &bytes) {
    TlpKind kind = Tlp::unpack(bytes, false).kind();
    if (kind == K_CPL || kind == K_CPLD) sent.push_back(bytes);
    if (prior_sent) prior_sent(port, bytes);
  };

  // The log holds one error until its status bit is cleared, so every step
  // below ends with check_errors, which compares FIRST_ERR and the header log
  // and clears.
  auto expect_logged = [&](const Bytes *tlp, uint32_t shift, const char *what) {
    if (!tlp) {
      sim.check(false, strf("port %d: no completion left the endpoint for %s", from, what));
      return;
    }
    sim.dma->expect_error(from, 1u << shift, *tlp);
  };
  auto first_since = [&](size_t mark) -> const Bytes * { return sent.size() > mark ? &sent[mark] : nullptr; };

  // peer reads and their completions, one with Byte Count 51 (33h, the
  // code of ERR_FATAL where a message has it), then completions nobody asked
  // for: for port 0's range, for no port's range, for port 2's own range and
  // for the root port itself
  b.read(b.requesters[1], b.area(b.targets[from], b.requesters[1]) + WRITE_AREA, 256);
  b.read(b.requesters[1], b.area(b.targets[from], b.requesters[1]) + WRITE_AREA + BLOCK, 51);
  b.settle();
  for (int p = 0; p < NUM_PORTS; p++) {
    uint32_t root = sim.apb->read(port_reg_addr(p, TDY_RC_PORT_ROOT_ERR_STATUS));
    sim.check(root == 0, strf("port %d: ROOT_ERR_STATUS %08x after peer reads and their completions", p, root));
  }

  // completions with CA and with EP from the completer go on unchanged; the
  // first poisoned one logs UNC_POISONED and its header in the completer's port
  uint64_t spare = b.area(b.targets[from], b.requesters[1]) + WRITE_AREA + BLOCK * (BLOCKS - SPARE_BLOCKS);
  uint64_t offset = spare - b.targets[from].bar;
  size_t mark = sent.size();
  sim.eps[from]->regions = {{offset, offset + BLOCK, Behaviour::CA, 0}, {offset + BLOCK, offset + 2 * BLOCK, Behaviour::POISON, 0}};
  b.read(b.requesters[1], spare + 0x40, 128);
  b.read(b.requesters[1], spare + BLOCK + 0x40, 128);
  b.settle();
  sim.eps[from]->regions.clear();
  auto poisoned = std::find_if(sent.begin() + std::ptrdiff_t(mark), sent.end(), [](const Bytes &c) { return Tlp::unpack(c, false).ep; });
  if (sim.full_build) {
    expect_logged(poisoned == sent.end() ? nullptr : &*poisoned, TDY_RC_UNC_POISONED_SHIFT, "a poisoned peer completion");
  } else {
    sim.check(poisoned == sent.end(), "reduced build: the endpoint sent a poisoned completion for a read it never got");
  }
  for (int p = 0; p < NUM_PORTS; p++) b.check_errors(p);

  mark = sent.size();
  completion(uint16_t(sim.ref->bridge[0].sec << 8 | 0x08), 0x21);
  b.settle();
  sim.step(2000);
  if (!sim.full_build) {
    // no peer route, so the completion for port 0's range is unexpected where it arrived
    uint32_t stray = regs_unc_status(sim, from);
    sim.check(stray == TDY_RC_UNC_UNEXPECTED_CPL,
              strf("port %d: UNC_STATUS %08x after a completion for port 0's range, expected UNEXPECTED_CPL only", from, stray));
    expect_logged(first_since(mark), TDY_RC_UNC_UNEXPECTED_CPL_SHIFT, "a completion for port 0's range");
  }
  for (int p = 0; p < NUM_PORTS; p++) b.check_errors(p);

  // three unexpected ones back to back, the first of them logged
  mark = sent.size();
  completion(0x7700, 0x22);
  completion(uint16_t(sim.ref->bridge[from].sec << 8 | 0x10), 0x23);
  completion(b.peer->root_id(from), 0x3F);
  sim.step(3000);
  b.settle();
  uint32_t unc = regs_unc_status(sim, from);
  uint32_t cor = regs_cor_status(sim, from);
  sim.note(strf("port %d after completions for no requester: UNC_STATUS %08x, COR_STATUS %08x, %llu sent", from, unc, cor,
                (unsigned long long)b.peer->unexpected_sent[from]));
  sim.check(unc == TDY_RC_UNC_UNEXPECTED_CPL, strf("port %d: UNC_STATUS %08x, expected UNEXPECTED_CPL only", from, unc));
  sim.check(cor & TDY_RC_COR_ADVISORY_NF, strf("port %d: COR_STATUS %08x lacks ADVISORY_NF", from, cor));
  expect_logged(first_since(mark), TDY_RC_UNC_UNEXPECTED_CPL_SHIFT, "three unexpected completions");
  for (int p = 0; p < NUM_PORTS; p++) b.check_errors(p);

  // the same three alone, so that each logs its own header
  const struct {
    uint16_t requester;
    uint16_t tag;
    const char *what;
  } lone[] = {{0x7700, 0x24, "a completion for bus 77h"},
              {uint16_t(sim.ref->bridge[from].sec << 8 | 0x10), 0x25, "a completion for the completer's own range"},
              {b.peer->root_id(from), 0x3E, "a completion for the root port with an unknown tag"}};
  for (const auto &c : lone) {
    mark = sent.size();
    completion(c.requester, c.tag);
    sim.step(2000);
    b.settle();
    cor = regs_cor_status(sim, from);
    sim.check(cor & TDY_RC_COR_ADVISORY_NF, strf("port %d: COR_STATUS %08x lacks ADVISORY_NF after %s", from, cor, c.what));
    expect_logged(first_since(mark), TDY_RC_UNC_UNEXPECTED_CPL_SHIFT, c.what);
    b.check_errors(from);
  }
  b.finish();
  completer.on_sent = prior_sent;
  if (sim.full_build)
    sim.check(b.peer->strays_forwarded == 1, strf("%llu completions forwarded to port 0, expected 1",
                                                 (unsigned long long)b.peer->strays_forwarded));
}

static RegisterTest reg_p2p_cpl("p2p_cpl", p2p_cpl);

// DIGESTS ON PEER TRAFFIC
// Peer MemWr, MemRd and the CplD of a peer read cross the block with and
// without a digest while GEN_EN is set on ports 1 and 3, then on ports 0 and
// 2. The block forwards a peer TLP as a switch does, so it must arrive with
// the TD and the digest it was sent with, while the block's own TLPs follow
// GEN_EN of their port.

constexpr uint32_t GEN_EN = TDY_RC_PORT_ECRC_CTL_GEN_EN;
constexpr uint64_t ECRC_WATCHDOG = 400000;

struct DigestWatch {
  struct Sent {
    bool td;
    Bytes digest;
  };
  std::map<Bytes, std::deque<Sent>> peer[NUM_PORTS];  // at the target, by the TLP with TD clear and no digest
  bool gen_en[NUM_PORTS] = {};
  uint64_t peer_with[K_OTHER] = {}, peer_without[K_OTHER] = {}, plain_at_gen_en = 0;
  uint64_t own_with[NUM_PORTS] = {}, own_without[NUM_PORTS] = {};
};

static Bytes digest_removed(const Bytes &tlp, Bytes *digest) {
  Tlp t = Tlp::unpack(tlp, false);
  size_t body = ((t.fmt & 1) ? 16 : 12) + size_t(t.data_dws()) * 4;
  Bytes out = tlp;
  if (t.td && tlp.size() == body + 4) {
    digest->assign(tlp.end() - 4, tlp.end());
    out.resize(body);
  }
  out[2] &= 0x7F;
  return out;
}

static void watch_digests(P2pBench &b, DigestWatch &w) {
  Sim &sim = b.sim;
  PeerModel &peer = *b.peer;
  for (int p = 0; p < NUM_PORTS; p++) {
    Endpoint &ep = *sim.eps[p];
    auto prior = ep.on_sent;
    ep.on_sent = [&sim, &peer, &w, prior](int port, const Bytes &bytes) {
      Tlp t = Tlp::unpack(bytes, false);
      TlpKind kind = t.kind();
      bool routed = sim.full_build && (!t.td || ecrc_good(bytes));
      int target = -1;
      if (routed && (kind == K_MWR || kind == K_MRD)) {
        PeerModel::Decision d = peer.classify(port, t);
        if (d.route == Route::PEER) target = d.target;
      } else if (routed && (kind == K_CPL || kind == K_CPLD)) {
        int q = peer.port_of_bus(t.requester_id >> 8);
        if (q != port) target = q;
      }
      if (target >= 0) {
        Bytes digest;
        Bytes key = digest_removed(bytes, &digest);
        w.peer[target][key].push_back({t.td, digest});
      }
      if (prior) prior(port, bytes);
    };

    ep.on_received = [&sim, &w](int port, const Bytes &bytes) {
      Tlp t = Tlp::unpack(bytes, false);
      TlpKind kind = t.kind();
      bool completion = kind == K_CPL || kind == K_CPLD;
      int source_bus = (completion ? t.completer_id : t.requester_id) >> 8;
      std::string what = strf("port %d: %s", port, t.str().c_str());

      // own TLPs
      if (source_bus == sim.ref->root_bus) {
        (t.td ? w.own_with : w.own_without)[port]++;
        sim.check(t.td == w.gen_en[port], strf("%s: from the block with TD %d while GEN_EN is %d", what.c_str(), t.td,
                                               w.gen_en[port]));
        if (t.td) sim.check(ecrc_good(bytes), strf("%s: own digest does not check", what.c_str()));
        return;
      }

      // forwarded TLPs
      Bytes digest;
      Bytes key = digest_removed(bytes, &digest);
      auto it = w.peer[port].find(key);
      if (it == w.peer[port].end()) {
        sim.check(false, strf("%s: reached the port but was never sent to it as a peer TLP", what.c_str()));
        return;
      }
      DigestWatch::Sent sent = it->second.front();
      it->second.pop_front();
      if (it->second.empty()) w.peer[port].erase(it);
      sim.check(t.td == sent.td && digest == sent.digest,
                strf("%s: forwarded with TD %d and digest %s, sent with TD %d and digest %s", what.c_str(), t.td,
                     hex(digest).c_str(), sent.td, hex(sent.digest).c_str()));
      (sent.td ? w.peer_with : w.peer_without)[kind]++;
      if (!sent.td && w.gen_en[port]) w.plain_at_gen_en++;
    };
    ep.digest_like_read = true;
  }
}

static void set_gen_en(Sim &sim, DigestWatch &w, uint32_t ports) {
  for (int p = 0; p < NUM_PORTS; p++) {
    bool on = (ports >> p) & 1;
    sim.apb->write(uint16_t(TDY_RC_PORT_REG(p, TDY_RC_PORT_ECRC_CTL)), on ? GEN_EN : 0);
    uint32_t seen = sim.apb->read(uint16_t(TDY_RC_PORT_REG(p, TDY_RC_PORT_ECRC_CTL))) & GEN_EN;
    uint32_t want = on && sim.full_build ? GEN_EN : 0;
    sim.check(seen == want, strf("port %d: GEN_EN reads %u after writing %d", p, seen, int(on)));
    w.gen_en[p] = want != 0;
  }
}

static int digest_read(P2pBench &b, int port, uint64_t addr, int bytes, const DmaAttr &attr) {
  Endpoint &ep = *b.sim.eps[port];
  int tag = ep.dma_read(addr, bytes, attr);
  if (tag < 0) b.sim.run_until([&] { return (tag = ep.dma_read(addr, bytes, attr)) >= 0; }, SETTLE, "a free tag");
  return tag;
}

// Peer writes, then reads of blocks the same requester wrote, each with and
// without a digest, and the block's own requests and completions beside them.
static void digest_round(P2pBench &b, BlockCursor &cursor, int round) {
  Sim &sim = b.sim;
  const int pairs[4][2] = {{0, 1}, {1, 0}, {2, 3}, {3, 2}};
  for (int i = 0; i < 6; i++) {
    for (auto &pair : pairs) {
      const Requester &from = requester_on(b, pair[0]);
      size_t to_index = target_of_port(b, pair[1]);
      const Target &to = b.targets[to_index];
      DmaAttr attr;
      attr.digest = (i + pair[0]) % 2;

      uint64_t page = b.area(to, from) + 4096 * sim.rand_range(0, WRITE_AREA / 4096 - 1);
      int bytes = int(sim.rand_range(1, 256));
      uint64_t start = page + sim.rand_range(0, 4096 - uint64_t(bytes));
      sim.eps[from.port]->dma_write(start, random_bytes(sim, size_t(fit_mps(start, bytes, 256))), attr);

      int &n = cursor.next[from.index][to_index];
      uint64_t block = b.area(to, from) + WRITE_AREA + BLOCK * uint64_t(n++);
      uint64_t offset = sim.rand_range(0, BLOCK / 2);
      sim.eps[from.port]->dma_write(block + offset, random_bytes(sim, size_t(fit_mps(block + offset, 256, 256))), attr);
      DmaAttr read_attr;
      read_attr.digest = !attr.digest;
      digest_read(b, from.port, block + offset, int(sim.rand_range(1, 256)), read_attr);
    }
  }
  for (int p = 0; p < NUM_PORTS; p++) {
    uint64_t base = port_mem_base(p);
    uint8_t id = uint8_t(0x40 + 4 * p);
    axi_write(sim, id, base + 0x1000 + 0x200 * uint64_t(round), 2, 6, 0.9);
    axi_read(sim, uint8_t(id + 1), base + 0x4000 + 0x200 * uint64_t(round), 2, 6);
    Endpoint &ep = *sim.eps[p];
    ep.dma_write(host_pcie(p, 0x1000 * uint64_t(round) + 0x40), random_bytes(sim, 100));
    digest_read(b, p, host_pcie(p, HOST_READ_AREA + 0x1000 * uint64_t(round)), int(sim.rand_range(1, 256)), DmaAttr());
  }
  wait_idle(sim, SETTLE);
  b.settle();
}

static void p2p_ecrc(Sim &sim) {
  sim.cycle_limit = std::min(sim.cycle_limit, sim.cycle + ECRC_WATCHDOG);
  P2pBench b(sim, false);
  DigestWatch w;
  watch_digests(b, w);
  for (auto &ep : sim.eps) ep->ecrc_expect = sim.full_build ? -1 : 0;
  BlockCursor cursor;

  // good digests, GEN_EN on ports 1 and 3
  set_gen_en(sim, w, 0xA);
  digest_round(b, cursor, 0);

  // GEN_EN on ports 0 and 2, then one corrupted peer write from port 0 and
  // one corrupted peer read from port 2
  set_gen_en(sim, w, 0x5);
  digest_round(b, cursor, 1);
  DmaAttr bad;
  bad.digest = bad.bad_digest = true;
  const Requester &writer = requester_on(b, 0), &reader = requester_on(b, 2);
  const Target &write_target = b.targets[target_of_port(b, 1)], &read_target = b.targets[target_of_port(b, 3)];
  uint64_t bad_write = b.area(write_target, writer) + 0x40;
  sim.eps[0]->dma_write(bad_write, random_bytes(sim, 64), bad);
  uint16_t reader_id = b.requester_id(reader);
  int bad_tag = -1, answers = 0;
  auto inbound = sim.eps[2]->on_completion;
  sim.eps[2]->on_completion = [&, inbound](int port, const Tlp &c) {
    if (c.requester_id == reader_id && c.tag == bad_tag) {
      answers++;
      sim.check(c.kind() == K_CPL && c.status == CPL_UR,
                strf("port 2: %s answers the read with the bad digest, expected a UR Cpl", c.str().c_str()));
    }
    if (inbound) inbound(port, c);
  };
  bad_tag = digest_read(b, 2, b.area(read_target, reader) + 0x80, 32, bad);
  sim.eps[0]->dma_write(b.area(write_target, writer) + 0x100, random_bytes(sim, 32));
  digest_read(b, 2, b.area(read_target, reader) + WRITE_AREA - 0x100, 16, DmaAttr());
  b.settle();
  sim.step(2000);
  sim.eps[2]->on_completion = inbound;
  sim.check(answers == 1, strf("port 2: %d completions for the read with the bad digest, expected 1", answers));
  uint32_t logged = sim.full_build ? TDY_RC_UNC_ECRC : TDY_RC_UNC_UR;
  sim.check(sim.dma->unc_expected[0] == logged && sim.dma->unc_expected[2] == logged,
            strf("reference model: UNC %08x on port 0 and %08x on port 2, expected %08x", sim.dma->unc_expected[0],
                 sim.dma->unc_expected[2], logged));

  // every peer TLP arrived, in both forms, and the own TLPs in both forms
  size_t missing = 0;
  for (auto &at : w.peer)
    for (auto &entry : at) missing += entry.second.size();
  sim.check(missing == 0, strf("%zu peer TLPs never reached their target", missing));
  if (sim.full_build) {
    for (TlpKind kind : {K_MWR, K_MRD, K_CPLD})
      sim.check(w.peer_with[kind] > 0 && w.peer_without[kind] > 0,
                strf("kind %d: %llu forwarded with a digest and %llu without", int(kind),
                     (unsigned long long)w.peer_with[kind], (unsigned long long)w.peer_without[kind]));
    sim.check(w.plain_at_gen_en > 0, "no peer TLP without a digest reached a port with GEN_EN set");
    for (int p = 0; p < NUM_PORTS; p++)
      sim.check(w.own_with[p] > 0 && w.own_without[p] > 0,
                strf("port %d: %llu own TLPs with a digest and %llu without", p, (unsigned long long)w.own_with[p],
                     (unsigned long long)w.own_without[p]));
  } else {
    uint64_t forwarded = 0;
    for (int k = 0; k < K_OTHER; k++) forwarded += w.peer_with[k] + w.peer_without[k];
    sim.check(forwarded == 0 && b.peer->writes_sent == 0 && b.peer->reads_sent == 0,
              "a peer request in the reduced build");
  }
  sim.note(strf("peer TLPs forwarded with a digest: %llu MWr, %llu MRd, %llu CplD; without: %llu MWr, %llu MRd, %llu CplD",
                (unsigned long long)w.peer_with[K_MWR], (unsigned long long)w.peer_with[K_MRD],
                (unsigned long long)w.peer_with[K_CPLD], (unsigned long long)w.peer_without[K_MWR],
                (unsigned long long)w.peer_without[K_MRD], (unsigned long long)w.peer_without[K_CPLD]));
  b.finish();
  for (auto &ep : sim.eps) ep->on_received = nullptr;
}

static RegisterTest reg_p2p_ecrc("p2p_ecrc", p2p_ecrc);

// DESIGN REVIEW S1: PEER WRITE BEHIND A HOST WRITE WAITING FOR ITS B

static void p2p_s1(Sim &sim) {
  P2pBench b(sim, false);
  const Requester &from = b.requesters[0];
  const Target &to = b.targets[1];
  sim.mem->set_latency(1500, 200);
  for (int round = 0; round < 8; round++) {
    bool ro = round >= 4;
    uint64_t b_before = sim.mem->b_count, arrived_before = b.peer->writes_arrived;
    uint64_t host_b = 0, peer_seen = 0;
    sim.eps[0]->dma_write(host_pcie(0, 0x1000 * uint64_t(round)), random_bytes(sim, 256));
    b.write(from, b.area(to, from) + 0x100 * uint64_t(round), 64, ro);
    sim.run_until(
        [&] {
          if (!host_b && sim.mem->b_count > b_before) host_b = sim.cycle;
          if (!peer_seen && b.peer->writes_arrived > arrived_before) peer_seen = sim.cycle;
          return (host_b && peer_seen) || (!sim.full_build && host_b);
        },
        SETTLE, "host write B and peer write");
    if (!sim.full_build) continue;
    long long gap = (long long)peer_seen - (long long)host_b;
    sim.note(strf("peer write %s RO reached the target %lld cycles %s the host write's B", ro ? "with" : "without",
                  gap < 0 ? -gap : gap, gap < 0 ? "before" : "after"));
    if (!ro) sim.check(gap > 0, "peer write without RO reached the target before the host write's B");
  }

  // a peer read waits for the B in the same way
  sim.eps[0]->dma_write(host_pcie(0, 0x9000), random_bytes(sim, 256));
  b.read(from, b.area(to, from) + WRITE_AREA, 64);
  b.settle();
  sim.note(strf("%llu peer writes with RO passed a host write waiting for its B", (unsigned long long)b.peer->writes_before_b));
  sim.mem->set_latency(20, 200);
  b.finish();
}

static RegisterTest reg_p2p_s1("p2p_s1", p2p_s1);

// DESIGN REVIEW R8: PEER READS QUEUED AT A TARGET THAT GOES DOWN
// Ports 0 and 3 send peer writes and reads to the target port, which stops
// returning credits, so reads wait in its NP queue and writes in its P queue.
// Containment (p2p_r8) or a link loss (p2p_linkdown) then takes the target
// down. Every read that never left for the target gets one completion, the
// writes that arrived form a prefix of each source's stream, none arrives
// on the returned link, and the sources keep working.

static void queue_for_target(P2pBench &b, int target, int writes, int reads) {
  const Target &to = b.targets[target_of_port(b, target)];
  for (const Requester &from : b.requesters) {
    if (from.port == target || from.port == 1 || from.port == 2) continue;
    for (int i = 0; i < std::max(writes, reads); i++) {
      if (i < writes) b.write(from, b.area(to, from) + 0x100 * uint64_t(i % 64), 128);
      if (i < reads) {
        DmaAttr attr;
        attr.requester_id = from.id;
        if (b.sim.eps[from.port]->dma_read(b.area(to, from) + WRITE_AREA + BLOCK * uint64_t(i % BLOCKS), 64, attr) < 0)
          fail("no free tag for a queued peer read");
      }
    }
  }
}

static void host_traffic(P2pBench &b, int port, int count) {
  for (int i = 0; i < count; i++) {
    b.sim.eps[port]->dma_write(host_pcie(port, 0x100000 + 0x200 * b.sim.rand_range(0, 2047)), random_bytes(b.sim, 128));
    b.read(b.requesters[size_t(port)], host_pcie(port, HOST_READ_AREA + 0x200 * b.sim.rand_range(0, 1023)), 128);
  }
}

static void wait_back(P2pBench &b, int port) {
  Sim &sim = b.sim;
  sim.run_until([&] { return sim.macs[port]->up() && sim.eps[port]->dl_state == 3; }, 40000, "target link back");
  sim.run_until([&] { return block_dl_active(sim, port); }, 20000, "target in DL_Active");
  sim.step(300);
  b.peer->target_up(port);
}

static void after_outage(P2pBench &b, int target, const char *what) {
  Sim &sim = b.sim;
  PeerModel &peer = *b.peer;
  sim.note(strf("%s: %s", what, peer.summary().c_str()));
  queue_for_target(b, target, 8, 8);
  host_traffic(b, 0, 8);
  b.settle();
  for (int p = 0; p < NUM_PORTS; p++)
    if (p != target) b.check_errors(p, true);

  // a link loss of the target logs a surprise down there, containment nothing
  uint32_t unc = regs_unc_status(sim, target);
  sim.note(strf("%s: UNC_STATUS of the target port %08x", what, unc));
  sim.check(!(unc & ~TDY_RC_UNC_SURPRISE_DOWN), strf("port %d: UNC_STATUS %08x after the %s", target, unc, what));
  regs_clear_status(sim, target);
}

static void p2p_r8(Sim &sim) {
  P2pBench b(sim, true, 1);
  DpcModel dpc(sim);
  PeerModel &peer = *b.peer;
  const int target = 1;
  Endpoint &ep = *sim.eps[target];
  for (bool cpl_ca : {false, true}) {
    dpc.set_ctl(target, TDY_RC_DPC_TRIGGER_FATAL, cpl_ca);
    queue_for_target(b, target, 4, 4);
    b.settle();

    // the target stops returning credits while the sources keep sending
    ep.return_credits = false;
    queue_for_target(b, target, 24, 24);
    host_traffic(b, 0, 12);
    sim.step(5000);
    uint64_t completed = peer.reads_completed, refused = peer.reads_refused;
    uint64_t trigger = sim.cycle;
    dpc.sw_trigger(target);
    peer.target_down(target, true, cpl_ca);
    sim.ref->contained[target] = true;
    peer.wait_idle(SETTLE);
    sim.note(strf("CPL_CA %d: %llu peer reads answered %s within %llu cycles of the trigger, %llu completed before", cpl_ca,
                  (unsigned long long)(peer.reads_refused - refused), cpl_ca ? "CA" : "UR",
                  (unsigned long long)(sim.cycle - trigger), (unsigned long long)completed));
    sim.check(sim.full_build ? peer.reads_refused > refused : true, "no queued peer read was answered by the root complex");
    wait_dma_idle(sim, SETTLE);
    dpc.wait_not_busy(target, SETTLE);
    dpc.check_status(target, "after the trigger");

    ep.return_credits = true;
    sim.check(dpc.release(target), "BUSY at the release");
    sim.ref->contained[target] = false;
    wait_back(b, target);
    after_outage(b, target, cpl_ca ? "containment with CPL_CA" : "containment");
  }
  dpc.set_ctl(target, TDY_RC_DPC_TRIGGER_OFF);
  b.finish();
}

static RegisterTest reg_p2p_r8("p2p_r8", p2p_r8);

static void p2p_linkdown(Sim &sim) {
  P2pBench b(sim, true, 2);
  PeerModel &peer = *b.peer;
  const int target = 2;
  Endpoint &ep = *sim.eps[target];

  // writes keep flowing, reads stay queued
  ep.hold_np_credits = true;
  const Target &to = b.targets[target_of_port(b, target)];
  bool feeding = true;
  uint64_t next = 0;
  sim.monitors.push_back([&] {
    if (!feeding || peer.writes_sent - peer.writes_arrived - peer.writes_lost >= 6 || next >= 0x80 * 400) return;
    b.write(b.requesters[0], b.area(to, b.requesters[0]) + (next += 0x80) % WRITE_AREA, 128);
  });
  queue_for_target(b, target, 0, 20);
  host_traffic(b, 0, 12);
  sim.step(4000);
  uint64_t arrived = peer.writes_arrived;
  feeding = false;
  sim.macs[target]->drop_link(3000);
  peer.target_down(target, false, false);
  uint64_t dropped = sim.cycle;
  sim.note(strf("link of port %d lost", target));
  peer.wait_idle(SETTLE);
  sim.note(strf("%llu peer writes arrived before the link loss, %llu peer reads answered UR within %llu cycles",
                (unsigned long long)arrived, (unsigned long long)peer.reads_refused, (unsigned long long)(sim.cycle - dropped)));
  wait_dma_idle(sim, SETTLE);
  ep.hold_np_credits = false;
  wait_back(b, target);
  after_outage(b, target, "link loss");
  b.finish();
}

static RegisterTest reg_p2p_linkdown("p2p_linkdown", p2p_linkdown);


// A TRANSMIT STALL OF THE TARGET WITHOUT CONTAINMENT
// Port 1 stops returning credits with its link up and containment off. The
// stall timer flushes its queues: queued peer reads are answered UR, the
// link stays up, and traffic flows again once credits return.

static void p2p_stall(Sim &sim) {
  P2pBench b(sim, true, 1);
  PeerModel &peer = *b.peer;
  const int target = 1;
  Endpoint &ep = *sim.eps[target];
  sim.tick_period = 4;
  regs_set_tx_stall(sim, target, 500);  // 2,000 cycles
  queue_for_target(b, target, 4, 4);
  b.settle();

  ep.return_credits = false;
  uint64_t refused = peer.reads_refused, stopped = sim.cycle;
  queue_for_target(b, target, 24, 24);
  host_traffic(b, 0, 12);
  peer.target_flush(target);
  uint64_t stall = 0;
  if (!sim.full_build) stall = stopped;  // nothing reaches the target in the reduced build
  while (!stall) {
    if (sim.cycle - stopped > 20000)
      fail(strf("no transmit stall logged by the target (UNC_STATUS %08x %08x %08x %08x)", regs_unc_status(sim, 0),
                regs_unc_status(sim, 1), regs_unc_status(sim, 2), regs_unc_status(sim, 3)));
    sim.step(50);
    if (regs_unc_status(sim, target) & TDY_RC_UNC_TX_STALL) stall = sim.cycle;
  }
  sim.step(2000);
  ep.return_credits = true;
  b.settle();
  sim.note(strf("transmit stall logged %llu cycles after the credits stopped; %llu peer reads answered UR by the root "
                "complex, %llu writes lost", (unsigned long long)(stall - stopped),
                (unsigned long long)(peer.reads_refused - refused), (unsigned long long)peer.writes_lost));
  if (sim.full_build) sim.check(peer.reads_refused > refused, "no queued peer read was answered by the root complex");
  sim.check(sim.macs[target]->up() && block_dl_active(sim, target), "the target's link went down");
  peer.target_up(target);
  uint32_t unc = regs_unc_status(sim, target);
  sim.check(!(unc & ~TDY_RC_UNC_TX_STALL), strf("port %d: UNC_STATUS %08x after the stall", target, unc));
  regs_clear_status(sim, target);
  after_outage(b, target, "transmit stall");
  b.finish();
}

static RegisterTest reg_p2p_stall("p2p_stall", p2p_stall);

// A SOURCE THAT IS CONTAINED
// Port 0 sends peer writes and reads to ports 1 and 2 and is itself the
// target of the requesters below the switch on port 3 when software
// contains it. The other ports keep working, the writes of port 0 that
// arrive form a prefix of its streams, and none arrives after the release.

static void p2p_source_dpc(Sim &sim) {
  P2pBench b(sim, true);
  DpcModel dpc(sim);
  PeerModel &peer = *b.peer;
  // reads of the other ports to port 0 that its partner had not acknowledged
  // are answered by the block when port 0 is contained
  peer.answer_unacked = true;
  const int source = 0;
  BlockCursor cursor;
  const Requester &r0 = b.requesters[0], &r1 = b.requesters[1];
  const Requester &below = requester_on(b, SWITCH_PORT);
  size_t t0 = target_of_port(b, 0), t1 = target_of_port(b, 1), t2 = target_of_port(b, 2);
  dpc.set_ctl(source, TDY_RC_DPC_TRIGGER_FATAL);
  for (bool released : {false, true}) {
    bool contained = false;
    for (int round = 0; round < 24; round++) {
      if (!contained) {
        random_write(b, r0, b.targets[t1], 256, 0.3);
        write_then_read(b, cursor, r0, b.targets[t2], t2);
      }
      random_write(b, r1, b.targets[t0], 128, 0);
      write_then_read(b, cursor, below, b.targets[t0], t0);
      write_then_read(b, cursor, r1, b.targets[t2], t2);
      host_traffic(b, 3, 1);
      sim.step(sim.rand_range(0, 60));
      if (round == 12 && !released) {
        dpc.sw_trigger(source);
        sim.dma->lenient[source] = true;  // UR completions of port 0 may be lost with its link
        sim.dma->forget_port(source);
        split_tags(sim);
        peer.target_down(source, true, false);
        peer.source_down(source);
        sim.ref->contained[source] = true;
        contained = true;
        sim.note(strf("port %d contained: %s", source, peer.summary().c_str()));
      }
    }
    if (released) break;
    peer.wait_idle(SETTLE);
    wait_dma_idle(sim, SETTLE);
    dpc.wait_not_busy(source, SETTLE);
    dpc.check_status(source, "after the trigger");
    sim.check(dpc.release(source), "BUSY at the release");
    sim.ref->contained[source] = false;
    wait_back(b, source);
    peer.source_up(source);
    sim.dma->lenient[source] = false;
    sim.note(strf("port %d released: %s", source, peer.summary().c_str()));
    for (int p = 0; p < NUM_PORTS; p++) b.check_errors(p, true);
  }
  b.finish();
}

static RegisterTest reg_p2p_source_dpc("p2p_source_dpc", p2p_source_dpc);

// HOST WRITES QUEUED BEHIND A HELD PEER WRITE
// Port 1's partner holds its posted credits and CPU writes fill its P queue,
// so the peer writes of port 0 stop at port 0's P head with six host writes
// behind them. Port 0 is then contained or loses its link, and comes back.
// None of those host writes may reach AXI after the trigger, and the four
// writes of the new link must reach AXI without waiting for port 1 to drain.

namespace {

enum class HeldTrigger { CONTAIN, LINK_LOSS };
enum class HeldDrain { CREDITS, STALL_FLUSH, CONTAIN };

struct HeldWatch {
  int port = 0;
  uint64_t old_lo = 0, old_hi = 0, new_lo = 0, new_hi = 0;
  struct Seen {
    uint64_t addr;
    int beats;
    uint64_t cycle;
  };
  std::vector<Seen> old_aw;
  std::map<uint64_t, uint64_t> new_aw;  // AXI address to AW cycle
  uint64_t trigger = UINT64_MAX;
  std::set<uint64_t> old_passed;  // old bursts whose AW came before the trigger
};

}  // namespace

constexpr int HELD_SOURCE = 0;
constexpr int HELD_TARGET = 1;
constexpr uint64_t HELD_OLD_AREA = 0x30000;  // host offsets of the writes queued at the trigger
constexpr uint64_t HELD_NEW_AREA = 0x38000;  // host offsets of the new link's writes
constexpr uint64_t HELD_ROUND_STRIDE = 0x1000;
constexpr int HELD_OLD_WRITES = 6;
constexpr int HELD_NEW_WRITES = 4;
constexpr uint64_t HELD_WRITE_STRIDE = 0x200;
constexpr uint64_t HELD_DRAIN_DELAY = 1500;  // from the new writes to the target's drain
constexpr uint64_t HELD_LINK_HOLD = 500;
// A TLP reaches the output of tdy_ord_rx eight cycles after its end beat, and
// a 128-byte write is staged whole before its AW. The rest of the bound covers
// the link model's 40 cycles, the endpoint's queue and AWREADY of the memory
// model, and it stays below the drain delay so that a write held until the
// target drains cannot meet it.
constexpr uint64_t HELD_NEW_BOUND = 1000;

static const char *drain_name(HeldDrain drain) {
  switch (drain) {
    case HeldDrain::CREDITS:
      return "credits returned";
    case HeldDrain::STALL_FLUSH:
      return "stall flush";
    default:
      return "contained";
  }
}

// Bursts of the old writes whose AW comes at or after the trigger go no
// further than this monitor, because the inbound model has forgotten them by
// then and would only repeat the test's own result.
static void watch_held(Sim &sim, HeldWatch &w) {
  AxiMemory &mem = *sim.mem;
  auto next_aw = mem.on_aw;
  auto next_w = mem.on_w_last;
  auto next_b = mem.on_b;
  auto old_write = [&w](const MemBurst &m) {
    return m.port == w.port && m.addr >= w.old_lo && m.addr < w.old_hi && !w.old_passed.count(m.addr);
  };
  mem.on_aw = [&sim, &w, next_aw, old_write](const MemBurst &m) {
    if (old_write(m)) {
      w.old_aw.push_back({m.addr, m.beats, sim.cycle});
      if (sim.cycle >= w.trigger) return;
      w.old_passed.insert(m.addr);
    }
    if (m.port == w.port && m.addr >= w.new_lo && m.addr < w.new_hi && !w.new_aw.count(m.addr)) w.new_aw[m.addr] = sim.cycle;
    if (next_aw) next_aw(m);
  };
  mem.on_w_last = [next_w, old_write](const MemBurst &m) {
    if (!old_write(m) && next_w) next_w(m);
  };
  mem.on_b = [next_b, old_write](const MemBurst &m) {
    if (!old_write(m) && next_b) next_b(m);
  };
}

// UNC_STATUS of the source and the target may hold what their events log,
// the other ports nothing.
static void check_held_errors(P2pBench &b, HeldTrigger trigger, HeldDrain drain, const char *what) {
  Sim &sim = b.sim;
  for (int p = 0; p < NUM_PORTS; p++) {
    if (p != HELD_SOURCE && p != HELD_TARGET) {
      b.check_errors(p);
      continue;
    }
    uint32_t allowed = 0;
    if (p == HELD_SOURCE) allowed = TDY_RC_UNC_UR | (trigger == HeldTrigger::LINK_LOSS ? TDY_RC_UNC_SURPRISE_DOWN : 0);
    if (p == HELD_TARGET && drain == HeldDrain::STALL_FLUSH) allowed = TDY_RC_UNC_TX_STALL;
    uint32_t unc = regs_unc_status(sim, p);
    sim.note(strf("%s: UNC_STATUS of port %d %08x", what, p, unc));
    sim.check(!(unc & ~allowed), strf("%s: port %d UNC_STATUS %08x, expected no bit outside %08x", what, p, unc, allowed));
    b.peer->check_unrouted_ur(p, unc, true);
    regs_clear_status(sim, p);
    sim.dma->unc_expected[p] = 0;
    sim.dma->first_header[p].clear();
    b.peer->ur_allowed[p] = false;
  }
}

// The source port is contained by software or loses its link, and the models
// drop what it had outstanding
static void source_event(Sim &sim, DpcModel &dpc, PeerModel &peer, int s, HeldTrigger trigger) {
  if (trigger == HeldTrigger::CONTAIN) {
    dpc.sw_trigger(s);
    sim.ref->contained[s] = true;
  } else {
    sim.macs[s]->drop_link(HELD_LINK_HOLD);
  }
  sim.dma->forget_port(s);
  sim.dma->lenient[s] = true;
  peer.source_down(s);
}

static void held_round(P2pBench &b, DpcModel &dpc, HeldWatch &w, HeldTrigger trigger, HeldDrain drain, int round) {
  Sim &sim = b.sim;
  PeerModel &peer = *b.peer;
  const int s = HELD_SOURCE, x = HELD_TARGET;
  Endpoint &source = *sim.eps[s];
  Endpoint &target = *sim.eps[x];
  const Requester &from = requester_on(b, s);
  const Target &to = b.targets[target_of_port(b, x)];
  std::string what = strf("%s of port %d, port %d %s", trigger == HeldTrigger::CONTAIN ? "containment" : "link loss", s, x,
                          drain_name(drain));
  uint64_t old_area = HELD_OLD_AREA + HELD_ROUND_STRIDE * uint64_t(round);
  uint64_t new_area = HELD_NEW_AREA + HELD_ROUND_STRIDE * uint64_t(round);
  uint64_t host_base = sim.dma->expect_host(host_pcie(s, 0));
  w.port = s;
  w.old_lo = host_base + old_area;
  w.old_hi = w.old_lo + HELD_WRITE_STRIDE * HELD_OLD_WRITES;
  w.new_lo = host_base + new_area;
  w.new_hi = w.new_lo + HELD_WRITE_STRIDE * HELD_NEW_WRITES;
  w.old_aw.clear();
  w.new_aw.clear();
  w.old_passed.clear();
  w.trigger = UINT64_MAX;

  // target P queue full
  target.return_credits = false;
  int answered = 0;
  const int cpu_writes = 40;
  for (int i = 0; i < cpu_writes; i++) {
    auto txn = axi_write(sim, 0x50, port_mem_base(x) + 0x10000 + 0x4000 * uint64_t(round) + 0x100 * uint64_t(i), 4, 6, 1.0);
    txn->done = [&answered](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) { answered++; };
  }
  sim.step(1500);
  sim.note(strf("%s: %d of %d CPU writes to port %d answered, its endpoint took %llu TLPs", what.c_str(), answered, cpu_writes,
                x, (unsigned long long)target.tlps_in));
  if (answered >= cpu_writes) fail(strf("%s: every CPU write to port %d was taken, so its P queue is not full", what.c_str(), x));

  // peer writes, then host writes behind them
  uint64_t peer_base = b.area(to, from) + 0x1000 * uint64_t(round);
  uint64_t arrived = peer.writes_arrived;
  b.write(from, peer_base, 4);
  b.write(from, peer_base + 0x100, 64);
  b.write(from, peer_base + 0x200, 124);
  sim.step(300);
  for (int i = 0; i < HELD_OLD_WRITES; i++)
    source.dma_write(host_pcie(s, old_area + HELD_WRITE_STRIDE * uint64_t(i)), random_bytes(sim, 128));
  if (!sim.full_build) wait_dma_idle(sim, SETTLE);  // without peer routes nothing holds them
  sim.step(sim.rand_range(100, 400));
  if (sim.full_build)
    sim.check(peer.writes_arrived == arrived, strf("%s: %llu peer writes reached port %d while its partner held its credits",
                                                   what.c_str(), (unsigned long long)(peer.writes_arrived - arrived), x));

  // trigger at the source
  uint64_t trigger_cycle = sim.cycle;
  w.trigger = trigger_cycle;
  source_event(sim, dpc, peer, s, trigger);
  sim.note(strf("%s: trigger at the source, %s", what.c_str(), peer.summary().c_str()));

  // release and retrain
  if (trigger == HeldTrigger::CONTAIN) {
    uint64_t busy = dpc.wait_not_busy(s, 20000);
    dpc.check_status(s, "after the trigger");
    sim.check(dpc.release(s), strf("port %d: BUSY at the release", s));
    sim.ref->contained[s] = false;
    sim.note(strf("%s: BUSY clear %llu cycles after the trigger", what.c_str(), (unsigned long long)busy));
  }
  wait_port_back(sim, s, what);
  sim.dma->lenient[s] = false;

  // new link
  uint64_t sent = sim.cycle;
  for (int i = 0; i < HELD_NEW_WRITES; i++)
    source.dma_write(host_pcie(s, new_area + HELD_WRITE_STRIDE * uint64_t(i)), random_bytes(sim, 128));
  while (sim.cycle < sent + HELD_DRAIN_DELAY) sim.step();
  size_t new_before_drain = w.new_aw.size();

  // target drains
  uint64_t drained = sim.cycle;
  switch (drain) {
    case HeldDrain::CREDITS:
      target.return_credits = true;
      break;
    case HeldDrain::STALL_FLUSH: {
      sim.ref->lossy[x] = true;
      peer.target_flush(x);
      regs_set_tx_stall(sim, x, 1);
      uint64_t start = sim.cycle;
      while (!(regs_unc_status(sim, x) & TDY_RC_UNC_TX_STALL)) {
        if (sim.cycle - start > 4 * CYCLES_PER_US) fail(strf("%s: no transmit stall logged by port %d", what.c_str(), x));
        sim.step(20);
      }
      regs_set_tx_stall(sim, x, 0);
      target.return_credits = true;
      break;
    }
    case HeldDrain::CONTAIN:
      dpc.sw_trigger(x);
      sim.ref->contain_port(x, Outcome::SLVERR);
      sim.ref->contained[x] = true;
      peer.target_down(x, true, false);
      target.return_credits = true;
      break;
  }

  // settle
  uint64_t start = sim.cycle;
  while (w.new_aw.size() < size_t(HELD_NEW_WRITES) && sim.cycle - start < SETTLE) sim.step();
  if (drain == HeldDrain::CONTAIN) {
    dpc.wait_not_busy(x, 20000);
    sim.check(dpc.release(x), strf("port %d: BUSY at the release", x));
    sim.ref->contained[x] = false;
    wait_back(b, x);
  }
  wait_idle(sim, SETTLE);
  sim.run_until([&] { return sim.ref->writes_drained(); }, SETTLE, "CPU writes to reach port 1's endpoint");
  wait_dma_idle(sim, SETTLE);
  peer.wait_idle(SETTLE);
  sim.step(2000);
  if (drain == HeldDrain::STALL_FLUSH) peer.target_up(x);
  peer.source_up(s);

  // results
  uint64_t worst = 0, first_new = UINT64_MAX;
  int within = 0;
  for (auto &entry : w.new_aw) {
    worst = std::max(worst, entry.second - sent);
    first_new = std::min(first_new, entry.second);
    if (entry.second - sent <= HELD_NEW_BOUND) within++;
  }
  bool all_new = w.new_aw.size() == size_t(HELD_NEW_WRITES);
  sim.note(strf("%s: port %d back %llu cycles after the trigger; new writes on AW at most %llu cycles after they were sent, "
                "%zu of %d before port %d drained; %zu old writes on AW; %llu peer writes arrived, %llu lost",
                what.c_str(), s, (unsigned long long)(sent - trigger_cycle), (unsigned long long)worst, new_before_drain,
                HELD_NEW_WRITES, x, w.old_aw.size(), (unsigned long long)peer.writes_arrived,
                (unsigned long long)peer.writes_lost));

  std::vector<std::string> problems;
  if (within < HELD_NEW_WRITES) {
    std::string last = all_new ? strf("%llu cycles", (unsigned long long)worst) : std::string("never");
    problems.push_back(strf("%d of %d new host writes of port %d on AW within %llu cycles of being sent (the last one: %s), "
                            "expected all %d without waiting for port %d, which drained %llu cycles after they were sent",
                            within, HELD_NEW_WRITES, s, (unsigned long long)HELD_NEW_BOUND, last.c_str(), HELD_NEW_WRITES, x,
                            (unsigned long long)(drained - sent)));
  }
  for (const HeldWatch::Seen &seen : w.old_aw) {
    bool after = seen.cycle >= trigger_cycle;
    if (!after && !sim.full_build) continue;
    std::string when = after ? strf("%llu cycles after the trigger", (unsigned long long)(seen.cycle - trigger_cycle))
                             : std::string("before the trigger, past the held peer writes");
    problems.push_back(strf("old host write of port %d at host offset %llxh (%d beats) on AW %s%s, expected none after the "
                            "trigger",
                            s, (unsigned long long)(seen.addr - host_base), seen.beats, when.c_str(),
                            seen.cycle < first_new ? ", ahead of the new link's writes" : ""));
  }
  if (!problems.empty()) {
    std::string all;
    for (const std::string &p : problems) all += (all.empty() ? "" : "; ") + p;
    fail(strf("%s: %s", what.c_str(), all.c_str()));
  }

  // the old writes never land, so memory must keep their bytes unwritten
  if (sim.full_build)
    for (uint64_t a = w.old_lo; a < w.old_hi; a++) sim.dma->image.erase(a);
  check_held_errors(b, trigger, drain, what.c_str());
}

static void held_test(Sim &sim, HeldTrigger trigger, std::initializer_list<HeldDrain> drains) {
  P2pBench b(sim, false, HELD_TARGET);
  DpcModel dpc(sim);
  HeldWatch w;
  watch_held(sim, w);
  sim.cpu->max_writes = 128;
  regs_set_tx_stall(sim, HELD_TARGET, 0);
  if (trigger == HeldTrigger::CONTAIN) dpc.set_ctl(HELD_SOURCE, TDY_RC_DPC_TRIGGER_FATAL);
  for (HeldDrain drain : drains)
    if (drain == HeldDrain::CONTAIN) dpc.set_ctl(HELD_TARGET, TDY_RC_DPC_TRIGGER_FATAL);
  int round = 0;
  for (HeldDrain drain : drains) held_round(b, dpc, w, trigger, drain, round++);
  dpc.set_ctl(HELD_SOURCE, TDY_RC_DPC_TRIGGER_OFF);
  dpc.set_ctl(HELD_TARGET, TDY_RC_DPC_TRIGGER_OFF);
  b.finish();
}

static void p2p_held_contain(Sim &sim) { held_test(sim, HeldTrigger::CONTAIN, {HeldDrain::CREDITS, HeldDrain::STALL_FLUSH}); }

static RegisterTest reg_p2p_held_contain("p2p_held_contain", p2p_held_contain);

static void p2p_held_linkdown(Sim &sim) { held_test(sim, HeldTrigger::LINK_LOSS, {HeldDrain::CONTAIN, HeldDrain::CREDITS}); }

static RegisterTest reg_p2p_held_linkdown("p2p_held_linkdown", p2p_held_linkdown);

// PEER TLPS OF A LOST LINK, THEN NEW TRAFFIC
// Port 1's partner holds every credit while CPU writes and reads fill its P
// and NP queues, so the peer writes and reads of port 0 to port 1 wait on
// their way. Port 0 then loses its link (first round) or is contained by
// software (second round) and comes back, and sends new peer writes and reads
// to port 1 and host traffic of its own. Port 1's device must see only the
// new peer TLPs, in order and with their data, and port 0's device gets no
// completion for the reads from before the event. A third round takes port
// 0's link down while its peer writes stream to port 1, so a TLP can be cut
// on its way, and port 1's device must see whole TLPs only.

constexpr int CUT_SOURCE = 0;
constexpr int CUT_TARGET = 1;
constexpr int CUT_CPU_WRITES = 40;
constexpr int CUT_CPU_READS = 16;
constexpr int CUT_OLD_READS = 4;
constexpr int CUT_NEW_ROUNDS = 4;
constexpr uint64_t CUT_ROUND_STRIDE = 0x4000;  // inside the write area of port 0 in port 1's BAR
constexpr uint64_t CUT_NEW_AREA = 0x2000;      // from the round's base, the old writes below it
constexpr uint64_t CUT_HOLD_AFTER_NEW = 1500;
constexpr int CUT_STREAM_WRITES = 24;  // 256 bytes each, inside the old area of a round

namespace {

struct CutArrival {
  bool write;
  uint64_t addr;
  uint64_t cycle;
};

struct CutWatch {
  std::vector<CutArrival> arrivals;
  std::set<uint16_t> old_tags;
  uint64_t trigger = UINT64_MAX;
  std::vector<std::string> old_answers;
};

}  // namespace

static void cut_round(P2pBench &b, DpcModel &dpc, CutWatch &w, HeldTrigger trigger, bool stream, int round) {
  Sim &sim = b.sim;
  PeerModel &peer = *b.peer;
  const int s = CUT_SOURCE, x = CUT_TARGET;
  Endpoint &source = *sim.eps[s];
  Endpoint &target = *sim.eps[x];
  const Requester &from = requester_on(b, s);
  const Target &to = b.targets[target_of_port(b, x)];
  const uint64_t area = b.area(to, from);
  const uint64_t base = area + CUT_ROUND_STRIDE * uint64_t(round);
  const uint64_t old_lo = base;
  const uint64_t old_read_lo = area + WRITE_AREA + BLOCK * uint64_t(BLOCKS - 1 - round);
  const std::string what = strf("%s of port %d with peer TLPs to port %d %s",
                                trigger == HeldTrigger::CONTAIN ? "containment" : "link loss", s, x,
                                stream ? "streaming" : "held");
  w.arrivals.clear();
  w.old_tags.clear();
  w.old_answers.clear();
  w.trigger = UINT64_MAX;

  // port 1's queues full
  target.return_credits = stream;
  int writes_answered = 0;
  for (int i = 0; i < (stream ? 0 : CUT_CPU_WRITES); i++) {
    auto txn = axi_write(sim, 0x50, port_mem_base(x) + 0x10000 * uint64_t(round + 1) + 0x100 * uint64_t(i), 4, 6, 1.0);
    txn->done = [&writes_answered](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) { writes_answered++; };
  }
  for (int i = 0; i < (stream ? 0 : CUT_CPU_READS); i++)
    axi_read(sim, uint8_t(0x58 + i % 4), port_mem_base(x) + 0x40000 + 0x1000 * uint64_t(round) + 0x40 * uint64_t(i), 1, 6);
  sim.step(1500);
  if (!stream && writes_answered >= CUT_CPU_WRITES)
    fail(strf("%s: every CPU write to port %d was taken, so its P queue is not full", what.c_str(), x));

  // peer TLPs from before the event; in the reduced build they have no peer
  // route and are refused at once
  uint64_t arrived_before = peer.writes_arrived;
  b.write(from, old_lo, 4);
  b.write(from, old_lo + 0x100, 64);
  for (int i = 0; i < CUT_OLD_READS; i++) {
    w.old_tags.insert(uint16_t(b.read(from, old_read_lo + 0x40 * uint64_t(i), 64)));
    if (i == 1) b.write(from, old_lo + 0x200, 124);
  }
  if (stream) {
    // writes of 256 bytes that stream to port 1, and the loss during them
    for (int i = 0; i < CUT_STREAM_WRITES; i++) b.write(from, old_lo + 0x400 + 0x100 * uint64_t(i), 256);
    if (sim.full_build) sim.run_until([&] { return !w.arrivals.empty(); }, SETTLE, what + ": first peer TLP at port 1");
    sim.step(sim.rand_range(20, 200));
  } else {
    sim.step(sim.rand_range(300, 600));
  }
  if (!stream && !w.arrivals.empty())
    fail(strf("testbench: %s: %zu peer TLPs reached port %d while its partner held its credits", what.c_str(),
              w.arrivals.size(), x));
  if (!stream)
    sim.check(peer.writes_arrived == arrived_before, strf("%s: peer writes arrived during the hold", what.c_str()));
  size_t arrived_at_event = w.arrivals.size();

  // the event at the source, release and retrain
  w.trigger = sim.cycle;
  source_event(sim, dpc, peer, s, trigger);
  if (trigger == HeldTrigger::CONTAIN) {
    dpc.wait_not_busy(s, 20000);
    dpc.check_status(s, "after the trigger");
    sim.check(dpc.release(s), strf("port %d: BUSY at the release", s));
    sim.ref->contained[s] = false;
  }
  wait_port_back(sim, s, what);
  sim.step(stream ? 1000 : 300);
  sim.dma->lenient[s] = false;
  peer.source_up(s);
  // the old tags stay out of use, so a late completion names only an old read
  for (uint16_t tag : w.old_tags) source.dma_tag_busy[tag] = true;
  uint64_t back = sim.cycle;

  // new peer traffic and the source's own traffic
  std::vector<uint64_t> new_writes;
  for (int i = 0; i < CUT_NEW_ROUNDS; i++) {
    uint64_t block = base + CUT_NEW_AREA + 0x400 * uint64_t(i);
    int bytes = int(sim.rand_range(4, 256)) & ~3;
    b.write(from, block, bytes);
    b.read(from, block, bytes);
    b.write(from, block + 0x200, 32);
    if (!sim.full_build) continue;
    new_writes.push_back(block);
    new_writes.push_back(block + 0x200);
  }
  host_traffic(b, s, 8);
  for (int i = 0; i < 4; i++) {
    uint64_t offset = 0x60000 + 0x1000 * uint64_t(round) + 0x100 * uint64_t(i);
    axi_write(sim, 0x70, port_mem_base(s) + offset, 2, 6, 1.0);
    axi_read(sim, 0x71, port_mem_base(s) + offset + 0x8000, 2, 6);
  }
  sim.step(CUT_HOLD_AFTER_NEW);
  target.return_credits = true;

  // settle
  wait_idle(sim, SETTLE);
  sim.run_until([&] { return sim.ref->writes_drained(); }, SETTLE, "CPU writes to reach both endpoints");
  wait_dma_idle(sim, SETTLE);
  peer.wait_idle(SETTLE);
  sim.step(2000);
  for (uint16_t tag : w.old_tags) source.dma_tag_busy[tag] = false;

  // results
  std::vector<std::string> problems;
  std::vector<uint64_t> writes_seen;
  int new_reads = 0;
  size_t old_arrivals = 0;
  for (const CutArrival &a : w.arrivals) {
    bool old = false;
    for (int r = 0; r <= round; r++) {
      uint64_t lo = area + CUT_ROUND_STRIDE * uint64_t(r), read_lo = area + WRITE_AREA + BLOCK * uint64_t(BLOCKS - 1 - r);
      old = old || (a.addr >= lo && a.addr < lo + CUT_NEW_AREA) || (a.addr >= read_lo && a.addr < read_lo + BLOCK);
    }
    old_arrivals += old ? 1 : 0;
    // A streaming TLP that port 1's queue holds whole may still leave after
    // the event. The peer model checks that those are whole and in order.
    if (old && stream) continue;
    if (old)
      problems.push_back(strf("peer %s from before the event at offset %llxh reached port %d %llu cycles after it (%llu after "
                              "port %d was back), expected none",
                              a.write ? "write" : "read", (unsigned long long)(a.addr - area), x,
                              (unsigned long long)(a.cycle - w.trigger), (unsigned long long)(a.cycle - back), s));
    else if (a.write)
      writes_seen.push_back(a.addr);
    else
      new_reads++;
  }
  if (writes_seen != new_writes) {
    std::string seen_list, want_list;
    for (uint64_t addr : writes_seen) seen_list += strf(" %llxh", (unsigned long long)(addr - area));
    for (uint64_t addr : new_writes) want_list += strf(" %llxh", (unsigned long long)(addr - area));
    problems.push_back(strf("new peer writes reached port %d at offsets%s, expected%s in that order", x, seen_list.c_str(),
                            want_list.c_str()));
  }
  if (sim.full_build && new_reads != CUT_NEW_ROUNDS)
    problems.push_back(strf("%d new peer reads reached port %d, expected %d", new_reads, x, CUT_NEW_ROUNDS));
  for (const std::string &answer : w.old_answers)
    if (!stream) problems.push_back(strf("port %d's device got %s for a read from before the event, expected no completion", s,
                            answer.c_str()));
  sim.note(strf("%s: port %d back %llu cycles after the event; %zu peer TLPs of port %d reached port %d (%zu before the "
                "event, %zu from before it in all), %zu old reads, %zu of them answered after the event; %s",
                what.c_str(), s, (unsigned long long)(back - w.trigger), w.arrivals.size(), s, x, arrived_at_event,
                old_arrivals, w.old_tags.size(), w.old_answers.size(), peer.summary().c_str()));
  if (!problems.empty()) {
    std::string all;
    for (const std::string &p : problems) all += (all.empty() ? "" : "; ") + p;
    fail(strf("%s: %s", what.c_str(), all.c_str()));
  }
  check_held_errors(b, trigger, HeldDrain::CREDITS, what.c_str());
}

static void p2p_cut_then_live(Sim &sim) {
  watchdog(sim, 1000000);
  P2pBench b(sim, false, CUT_TARGET);
  DpcModel dpc(sim);
  sim.cpu->max_writes = 128;
  regs_set_tx_stall(sim, CUT_TARGET, 0);
  Endpoint &source = *sim.eps[CUT_SOURCE];
  Endpoint &target = *sim.eps[CUT_TARGET];
  const uint16_t requester = b.requester_id(requester_on(b, CUT_SOURCE));

  // peer TLPs of port 0 at port 1's device, and completions at port 0's
  // device for the reads from before the event
  CutWatch w;
  auto prior_request = target.on_request;
  target.on_request = [&sim, &w, requester, prior_request](int p, const Tlp &tlp) {
    if ((tlp.kind() == K_MWR || tlp.kind() == K_MRD) && tlp.requester_id == requester)
      w.arrivals.push_back({tlp.kind() == K_MWR, tlp.addr, sim.cycle});
    if (prior_request) prior_request(p, tlp);
  };
  auto prior_completion = source.on_completion;
  source.on_completion = [&sim, &w, requester, prior_completion](int p, const Tlp &tlp) {
    if (sim.cycle >= w.trigger && tlp.requester_id == requester && w.old_tags.count(tlp.tag))
      w.old_answers.push_back(
          strf("%s %llu cycles after the event", tlp.str().c_str(), (unsigned long long)(sim.cycle - w.trigger)));
    if (prior_completion) prior_completion(p, tlp);
  };

  cut_round(b, dpc, w, HeldTrigger::LINK_LOSS, false, 0);
  dpc.set_ctl(CUT_SOURCE, TDY_RC_DPC_TRIGGER_FATAL);
  cut_round(b, dpc, w, HeldTrigger::CONTAIN, false, 1);
  dpc.set_ctl(CUT_SOURCE, TDY_RC_DPC_TRIGGER_OFF);
  cut_round(b, dpc, w, HeldTrigger::LINK_LOSS, true, 2);
  target.on_request = prior_request;
  source.on_completion = prior_completion;
  dpc.set_ctl(CUT_SOURCE, TDY_RC_DPC_TRIGGER_OFF);
  b.finish();
}

static RegisterTest reg_p2p_cut_then_live("p2p_cut_then_live", p2p_cut_then_live);

// MODEL SELF-TEST
// Faults handed straight to the model's hooks, without the block, must each
// be reported. Runs on both builds; peer routing faults need the full build.

static void p2p_model_selftest(Sim &sim) {
  P2pBench b(sim, false);
  PeerModel &peer = *b.peer;
  Endpoint &source = *sim.eps[0];
  uint16_t requester = uint16_t(sim.ref->bridge[0].sec << 8);
  uint64_t area = b.area(b.targets[1], b.requesters[0]);
  auto request = [&](bool write, uint64_t addr, uint16_t tag) {
    Tlp t;
    t.fmt = write ? 2 : 0;
    t.length = 16;
    t.first_be = t.last_be = 0xF;
    t.addr = addr;
    t.requester_id = requester;
    t.tag = tag;
    if (write) t.payload = random_bytes(sim, 64);
    return t;
  };
  int expected = 0;
  auto expect_errors = [&](int count, const char *what) {
    expected += count;
    sim.check(int(sim.errors) == expected, strf("model self-test, %s: %llu errors, expected %d", what,
                                                (unsigned long long)sim.errors, expected));
    if (int(sim.errors) != expected) fail("model self-test failed");
  };

  // a peer write that nobody sent
  sim.ref->on_request(1, request(true, area, 0));
  expect_errors(1, "unsent write");
  if (!sim.full_build) {
    // the reduced build classifies every peer address as UR
    sim.check(peer.classify(0, request(true, area, 0)).route == Route::DROP, "peer address not dropped in the reduced build");
    sim.note("reduced build: no peer route, so only the unsent write and the UR classification are checked");
    if (sim.errors == 1) sim.errors = 0;
    return;
  }

  // two writes delivered out of order, then a read that passes a write
  Tlp first = request(true, area, 0), second = request(true, area + 64, 0);
  source.on_sent(0, first.pack());
  source.on_sent(0, second.pack());
  sim.ref->on_request(1, second);
  expect_errors(1, "writes out of order");
  Tlp read = request(false, area + WRITE_AREA, 0x11);
  source.on_sent(0, read.pack());
  sim.ref->on_request(1, read);
  expect_errors(1, "read passing a write");

  // a completion with the wrong data, then a second one for the same read
  Tlp cpl;
  cpl.fmt = 2;
  cpl.type = 0x0A;
  cpl.length = 16;
  cpl.byte_count = 64;
  cpl.requester_id = requester;
  cpl.tag = 0x11;
  cpl.completer_id = uint16_t(sim.ref->bridge[1].sec << 8);
  cpl.payload = Bytes(64, 0);
  for (size_t i = 0; i < 64; i++) cpl.payload[i] = uint8_t(~b.targets[1].ep->memory[PEER_AREA + WRITE_AREA + i]);
  sim.eps[1]->on_sent(1, cpl.pack());
  sim.dma->on_completion(0, cpl);
  expect_errors(1, "completion data");
  sim.dma->on_completion(0, cpl);
  expect_errors(1, "second completion");

  // a refused read answered with the wrong status and Completer ID
  Tlp refused = request(false, area + WRITE_AREA + BLOCK, 0x12);
  source.on_sent(0, refused.pack());
  peer.target_down(1, true, true);
  Tlp ur;
  ur.type = 0x0A;
  ur.requester_id = requester;
  ur.tag = 0x12;
  ur.status = CPL_UR;
  ur.byte_count = 64;
  ur.completer_id = peer.root_id(1);
  sim.dma->on_completion(0, ur);
  expect_errors(1, "UR in place of CA");
  sim.ref->on_request(1, first);
  peer.target_up(1);
  sim.ref->on_request(1, second);
  expect_errors(1, "write from before the flush on the new link");

  // refused reads after a delivered split, one answered with the whole
  // request's Byte Count and one with the bytes still owed
  Tlp owed_reads[2] = {request(false, area + WRITE_AREA + 2 * BLOCK + 0x20, 0x13),
                       request(false, area + WRITE_AREA + 3 * BLOCK + 0x20, 0x14)};
  for (Tlp &read : owed_reads) {
    read.length = 32;
    source.on_sent(0, read.pack());
    Tlp split;
    split.fmt = 2;
    split.type = 0x0A;
    split.length = 8;
    split.byte_count = 128;
    split.lower_addr = uint8_t(read.addr & 0x7F);
    split.requester_id = requester;
    split.tag = read.tag;
    split.completer_id = uint16_t(sim.ref->bridge[1].sec << 8);
    uint64_t offset = read.addr - b.targets[1].ep->bar0();
    split.payload.assign(b.targets[1].ep->memory.begin() + offset, b.targets[1].ep->memory.begin() + offset + 32);
    sim.eps[1]->on_sent(1, split.pack());
    sim.dma->on_completion(0, split);
  }
  expect_errors(0, "splits delivered");
  peer.target_down(1, false, false);
  Tlp answer;
  answer.type = 0x0A;
  answer.requester_id = requester;
  answer.tag = 0x13;
  answer.status = CPL_UR;
  answer.byte_count = 128;
  answer.lower_addr = uint8_t(owed_reads[0].addr & 0x7F);
  answer.completer_id = peer.root_id(1);
  sim.dma->on_completion(0, answer);
  expect_errors(1, "whole request after a delivered split");
  answer.tag = 0x14;
  answer.byte_count = 96;
  answer.lower_addr = uint8_t((owed_reads[1].addr + 32) & 0x7F);
  sim.dma->on_completion(0, answer);
  expect_errors(0, "bytes still owed after a delivered split");
  peer.target_up(1);

  sim.note(strf("%d faults reported as expected", expected));
  sim.errors = 0;
}

static RegisterTest reg_p2p_model_selftest("p2p_model_selftest", p2p_model_selftest);

}  // namespace tdy
