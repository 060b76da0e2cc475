#include "tb_dpc.h"
#include "tdy_rc_regs.h"

namespace tdy {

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

// IMMEDIATE ANSWERS BEHIND HELD READS
// The endpoint of port 1 answers no memory read. Reads of four IDs are held
// there until their completion timeout, and each ID then has a DECERR, a
// configuration read of a bad shape and a master abort queued behind them,
// and last a read to a healthy port. Reads of other IDs to the healthy ports
// run meanwhile. Then every read entry but those kept for port 1 is taken at
// once.

namespace {

constexpr uint32_t IMM_CTO_US = 20;
constexpr uint64_t UNMAPPED = 0x200000000ull;  // above the ECAM window
constexpr uint64_t NO_BRIDGE = 0x10000000ull;  // memory window, below every bridge window

// Margins on the specified latencies: AR to the request, the answer 70 cycles
// after the timeout tick, six cycles to RVALID, then the beats of the earlier
// held reads of the ID under R backpressure.
constexpr uint64_t TIMEOUT_MARGIN = 400;
constexpr uint64_t AFTER_HELD_MARGIN = 200;

enum class Kind { HELD, IMMEDIATE, HEALTHY, FLOW, FILL };

struct Tracked {
  std::shared_ptr<AxiTxn> txn;
  Kind kind;
  uint64_t done = 0;
};

struct Book {
  std::vector<Tracked> reads;
  int left = 0;
};

void track(Sim &sim, Book &book, const std::shared_ptr<AxiTxn> &txn, Kind kind) {
  size_t index = book.reads.size();
  book.reads.push_back({txn, kind, 0});
  book.left++;
  txn->done = [&sim, &book, index](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) {
    book.reads[index].done = sim.cycle;
    book.left--;
  };
}

uint64_t healthy_base(int port, uint64_t offset) { return port_mem_base(port) + offset; }

void flow_wave(Sim &sim, Book &book, int reads, uint64_t area) {
  static const int healthy[3] = {0, 2, 3};
  for (int i = 0; i < reads; i++) {
    int port = healthy[i % 3];
    int beats = int(sim.rand_range(1, 8));
    auto txn = axi_read(sim, uint8_t(0x20 + i % 16), healthy_base(port, area + 0x1000 * uint64_t(i)), beats, 6);
    track(sim, book, txn, Kind::FLOW);
  }
}

}  // namespace

static void imm_behind_held(Sim &sim) {
  watchdog(sim, 400000);
  setup_fabric(sim);
  DpcModel dpc(sim);
  for (int p = 0; p < NUM_PORTS; p++) dpc.set_ctl(p, TDY_RC_DPC_TRIGGER_OFF);
  Endpoint &stopped = *sim.eps[STALLED];
  stopped.regions = {{0, stopped.bar_size[0], Behaviour::DROP, 0}};
  regs_set_cto(sim, STALLED, IMM_CTO_US);
  sim.ref->cto_us[STALLED] = IMM_CTO_US;
  sim.cpu->max_reads = 512;

  uint64_t at_stopped = 0;
  auto prior = stopped.on_request;
  stopped.on_request = [&, prior](int p, const Tlp &t) {
    if (t.kind() == K_MRD) at_stopped++;
    prior(p, t);
  };

  // held reads and the answers queued behind them
  Book book;
  const int held_ids = 4;
  int held_total = 0;
  uint64_t stopped_offset = 0;
  for (int k = 0; k < held_ids; k++) {
    uint8_t id = uint8_t(0x50 + k);
    // At most 56 of the 64 completion-buffer lines of port 1, so that every
    // held read gets its lines at once and is timed from its AR.
    for (int i = 0; i < 2 + k; i++, held_total++, stopped_offset += 0x1000)
      track(sim, book, axi_read(sim, id, port_mem_base(STALLED) + stopped_offset, int(sim.rand_range(1, 4)), 6), Kind::HELD);
    track(sim, book, axi_read(sim, id, UNMAPPED + 0x1000 * uint64_t(k), int(sim.rand_range(1, 4)), 6), Kind::IMMEDIATE);
    uint64_t cfg = ecam_addr(sim, sim.ref->bridge[STALLED].sec, 0, 0, 0);
    track(sim, book, axi_read(sim, id, cfg, 1, 6), Kind::IMMEDIATE);
    track(sim, book, axi_read(sim, id, NO_BRIDGE + 0x1000 * uint64_t(k), 2, 6), Kind::IMMEDIATE);
    int port = k % 2 ? 2 : 0;
    track(sim, book, axi_read(sim, id, healthy_base(port, 0x40000 + 0x1000 * uint64_t(k)), 2, 6), Kind::HEALTHY);
  }
  size_t grouped = book.reads.size();

  // other IDs to the healthy ports, at once and half way to the timeout
  uint64_t start = sim.cycle;
  flow_wave(sim, book, 48, 0);
  sim.step(IMM_CTO_US * CYCLES_PER_US / 2);
  flow_wave(sim, book, 48, 0x20000);
  sim.run_until([&] { return book.left == 0; }, 4 * IMM_CTO_US * CYCLES_PER_US + 20000, "reads behind the held reads");

  uint64_t first_held = UINT64_MAX, final_held = 0, last_flow = 0;
  for (const Tracked &t : book.reads) {
    if (t.kind == Kind::HELD) first_held = std::min(first_held, t.done);
    if (t.kind == Kind::HELD) final_held = std::max(final_held, t.done);
    if (t.kind == Kind::FLOW) last_flow = std::max(last_flow, t.done);
  }
  int flow_late[NUM_PORTS] = {};
  for (const Tracked &t : book.reads)
    if (t.kind == Kind::FLOW && t.done > first_held) flow_late[sim.ref->route_memory(t.txn->addr)]++;
  sim.check(last_flow < first_held,
            strf("reads of other IDs ended after the first held read (cycle %llu): %d, %d and %d of the 32 to ports 0, 2 "
                 "and 3, the last at cycle %llu",
                 (unsigned long long)first_held, flow_late[0], flow_late[2], flow_late[3], (unsigned long long)last_flow));
  sim.check(at_stopped == uint64_t(held_total),
            strf("%llu reads reached the stopped endpoint, expected %d", (unsigned long long)at_stopped, held_total));

  uint64_t period = uint64_t(sim.tick_period);
  uint64_t previous = 0;
  uint8_t id = 0;
  for (size_t i = 0; i < grouped; i++) {
    const Tracked &t = book.reads[i];
    const AxiTxn &txn = *t.txn;
    std::string where = strf("ID %02x read %llx", txn.id, (unsigned long long)txn.addr);
    if (txn.id != id) previous = 0;
    id = txn.id;
    sim.check(t.done > previous, strf("%s ended at cycle %llu, not after the read before it (%llu)", where.c_str(),
                                      (unsigned long long)t.done, (unsigned long long)previous));
    if (t.kind == Kind::HELD) {
      uint64_t early = txn.issue_cycle + (IMM_CTO_US - 1) * period;
      uint64_t late = txn.issue_cycle + IMM_CTO_US * period + TIMEOUT_MARGIN;
      sim.check(t.done >= early && t.done <= late,
                strf("%s: held read ended %llu cycles after AR, expected %llu to %llu", where.c_str(),
                     (unsigned long long)(t.done - txn.issue_cycle), (unsigned long long)(early - txn.issue_cycle),
                     (unsigned long long)(late - txn.issue_cycle)));
      for (int r : txn.resp) sim.check(r == SLVERR, strf("%s: held read answered %d, expected SLVERR", where.c_str(), r));
    } else if (t.kind == Kind::IMMEDIATE) {
      sim.check(t.done <= previous + AFTER_HELD_MARGIN,
                strf("%s: immediate answer %llu cycles after the read before it", where.c_str(),
                     (unsigned long long)(t.done - previous)));
    }
    previous = t.done;
  }
  sim.note(strf("%d held reads ended %llu to %llu cycles after they were queued, the reads of other IDs by %llu",
                held_total, (unsigned long long)(first_held - start), (unsigned long long)(final_held - start),
                (unsigned long long)(last_flow - start)));
  wait_idle(sim, 20000);

  // Every read entry but the 32 kept for port 1: 96, 64 and 32 splits on
  // ports 0, 2 and 3 and 16 immediate answers held behind reads of their IDs.
  // A leaked entry leaves a split short of shared entries, refused at the
  // stall limit.
  const uint64_t fill_area = 0x80000;
  const uint64_t fill_delay = 16 * CYCLES_PER_US;
  const uint32_t fill_stall_us = 3;
  for (int p : {0, 2, 3}) {
    sim.eps[p]->regions = {{fill_area, 2 * fill_area, Behaviour::DELAY, fill_delay}};
    regs_set_tx_stall(sim, p, fill_stall_us);
  }
  Book fill;
  int fill_count[NUM_PORTS] = {};
  auto fill_read = [&](uint8_t fill_id, int port) {
    uint64_t addr = healthy_base(port, fill_area + 0x200 * uint64_t(fill_count[port]++));
    track(sim, fill, axi_read(sim, fill_id, addr, 1, int(sim.rand_range(2, 6))), Kind::FILL);
  };
  for (int k = 0; k < 16; k++) {
    fill_read(uint8_t(0x60 + k), 3);
    track(sim, fill, axi_read(sim, uint8_t(0x60 + k), UNMAPPED + 0x1000 * uint64_t(k), 1, 6), Kind::IMMEDIATE);
  }
  for (int i = 0; i < 16; i++) fill_read(uint8_t(0x70 + i % 8), 3);
  for (int i = 0; i < 64; i++) fill_read(uint8_t(0x80 + i % 16), 2);
  for (int i = 0; i < 96; i++) fill_read(uint8_t(0x90 + i % 16), 0);
  uint64_t fill_start = sim.cycle;
  sim.run_until([&] { return fill.left == 0; }, 10 * fill_delay, "reads filling the tracker");
  uint64_t fill_end = 0;
  for (const Tracked &t : fill.reads) fill_end = std::max(fill_end, t.done);
  sim.note(strf("%zu reads of the fill answered, the last %llu cycles after they were queued", fill.reads.size(),
                (unsigned long long)(fill_end - fill_start)));
  for (int p : {0, 2, 3}) {
    uint32_t status = regs_unc_status(sim, p);
    sim.check(!(status & TDY_RC_UNC_TX_STALL), strf("port %d: UNC_STATUS %08x has TX_STALL", p, status));
  }
  wait_idle(sim, 20000);
}

static RegisterTest reg_imm_behind_held("imm_behind_held", imm_behind_held);

}  // namespace tdy
