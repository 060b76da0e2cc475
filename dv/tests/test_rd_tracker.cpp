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

}  // namespace tdy
