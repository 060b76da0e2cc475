#include <cstring>
#include <set>

#include "tb_dpc.h"
#include "tdy_rc_regs.h"

namespace tdy {

constexpr uint64_t ANSWER_LIMIT = 4000;   // cycles from the trigger to the last error response
constexpr double KEEP_THROUGHPUT = 0.95;  // of the baseline, on the other ports
constexpr int FAST_TICK = 4;

// COMMON STEPS

static void common_setup(Sim &sim, DpcBench &bench) {
  setup_fabric(sim);
  bench.setup_inbound();
  for (int p = 0; p < NUM_PORTS; p++) regs_clear_status(sim, p);
}

static uint32_t root_err_status(Sim &sim, int port) {
  return sim.apb->read(port_reg_addr(port, TDY_RC_PORT_ROOT_ERR_STATUS));
}

// From the trigger on, reads outstanding on the port take the given outcome,
// new requests get SLVERR, and its inbound writes may be cut.
static void contain(Sim &sim, int port, Outcome reads) {
  sim.ref->contain_port(port, reads);
  sim.ref->contained[port] = true;
  sim.dma->forget_port(port);
  sim.dma->lenient[port] = true;
}

// BUSY may clear only once no manager burst of the port is outstanding, and
// none starts while the port is contained.
static void wait_busy_clear(Sim &sim, DpcBench &bench, DpcModel &dpc, int port) {
  uint64_t start = sim.cycle;
  while (!(dpc.read_status(port) & TDY_RC_PORT_DPC_STATUS_TRIGGER_MASK) && sim.cycle - start < 400) sim.step(2);
  sim.check(dpc.last_status[port] & TDY_RC_PORT_DPC_STATUS_TRIGGER_MASK,
            strf("port %d: TRIGGER_STATUS not set 400 cycles after the trigger", port));
  dpc.wait_not_busy(port, 20000);
  sim.check(bench.writes_open[port] == 0 && bench.reads_open[port] == 0,
            strf("port %d: BUSY clear with %d write and %d read bursts open on its manager", port, bench.writes_open[port],
                 bench.reads_open[port]));
}

// A request outstanding at the trigger, and when its response came
struct Tracked {
  std::shared_ptr<AxiTxn> txn;
  uint64_t answered = 0;
};

static Tracked track(const std::shared_ptr<AxiTxn> &txn, std::vector<Tracked> &list) {
  list.push_back({txn, 0});
  return list.back();
}

static void record_answers(Sim &sim, std::vector<Tracked> &list) {
  for (Tracked &t : list) {
    auto *slot = &t.answered;
    t.txn->done = [&sim, slot](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) { *slot = sim.cycle; };
  }
}

static bool all_answered(const std::vector<Tracked> &list) {
  for (const Tracked &t : list)
    if (!t.answered) return false;
  return true;
}

static uint64_t last_answer(const std::vector<Tracked> &list) {
  uint64_t last = 0;
  for (const Tracked &t : list) last = std::max(last, t.answered);
  return last;
}

// Waits for the port's link to come back after a release and checks that
// configuration and memory requests work again.
static int retrain_and_probe(Sim &sim, DpcBench &bench, int port, int config_reads, const std::string &what) {
  sim.run_until([&] { return sim.macs[port]->up(); }, 20000, what + ": link back up after the release");
  wait_link_active(sim, port, 20000);
  sim.run_until([&] { return block_dl_active(sim, port); }, 20000, what + ": block in DL_Active after the release");
  int good = 0;
  for (int i = 0; i < config_reads; i++) {
    CfgResult id = cfg_read(sim, sim.ref->bridge[port].sec, 0, 0, 0);
    uint32_t want = sim.eps[port]->vendor_id | (uint32_t(sim.eps[port]->device_id) << 16);
    if (id.resp == OKAY && id.data == want) good++;
  }
  sim.check(good == config_reads, strf("%s: %d of %d configuration reads of the endpoint succeeded after the release",
                                       what.c_str(), good, config_reads));
  InboundWrite &w = bench.write(port, 0);
  axi_read(sim, 0x7E, port_mem_base(port) + 0xF0000, 2, 6);
  wait_idle(sim, 20000);
  sim.run_until([&] { return bench.landed_whole(w); }, 20000, what + ": inbound write after the release");
  return good;
}

// ACCEPTANCE

enum class Failure { NONE, ERR_FATAL, LINK_DOWN };

struct PhaseResult {
  double rate[NUM_PORTS] = {};  // bytes per cycle
  uint64_t answer_cycles = 0;   // trigger to last response of the failing port
  size_t failed_responses = 0;
  DpcBench::FenceResult fence;
};

static constexpr int FAILING = 1;
static constexpr int OTHER_WRITES = 64;     // per unit of workload: 256 bytes each, per port, and a 512-byte read every second one
static constexpr int OTHER_INBOUND = 128;   // per unit of workload: 128-byte MemWr from each endpoint
static constexpr int FAILING_STREAM = 400;  // one 128-byte MemWr every 10 cycles
static constexpr uint64_t TRIGGER_AFTER = 250;
static constexpr uint64_t HOLD_READS = 4000;  // completions of the 64 reads wait this long at the endpoint
static constexpr int HELD_READS = 64;
static constexpr int CBUF_BYTES = 4096;  // completion buffer of a port

// The workload of one acceptance test. The long variants hold reads of 512
// bytes and apply random R backpressure.
struct Workload {
  int units = 2;          // other-port traffic, in units of OTHER_WRITES
  int read_bytes = 64;    // each held read of the failing port
  double r_backpressure = 0;
};

static PhaseResult run_phase(Sim &sim, DpcBench &bench, DpcModel &dpc, Failure failure, int phase, const Workload &load) {
  const int f = FAILING;
  const int workload = load.units;
  PhaseResult result;
  Endpoint &ep = *sim.eps[f];
  MacPort &mac = *sim.macs[f];
  std::string name = failure == Failure::NONE ? "baseline" : failure == Failure::ERR_FATAL ? "ERR_FATAL" : "link down";
  uint64_t region = 0x40000ull * phase;
  uint64_t read_region = 0x80000ull + 0x10000ull * phase;

  // inbound stream on the failing port, running through the trigger
  size_t stream_first = bench.writes[f].size();
  for (int i = 0; i < FAILING_STREAM; i++) bench.write(f, 10 * i);
  sim.step(1500);

  // 64 reads held at the endpoint. One-line reads take every tag of the
  // port; 512-byte reads take eight tags and the whole completion buffer, and
  // the other 56 wait in the read tracker.
  ep.regions = {{read_region, read_region + 0x10000, Behaviour::DELAY, HOLD_READS}};
  std::vector<Tracked> held;
  uint64_t seen = bench.reads_seen[f];
  std::set<const AxiTxn *> taken;
  auto prior_issue = sim.cpu->on_issue;
  sim.cpu->on_issue = [&taken, prior_issue](const std::shared_ptr<AxiTxn> &txn) {
    prior_issue(txn);
    taken.insert(txn.get());
  };
  int beats = load.read_bytes / AXI_BYTES;
  for (int i = 0; i < HELD_READS; i++)
    track(axi_read(sim, uint8_t(0x08 + i % 8), port_mem_base(f) + read_region + uint64_t(load.read_bytes) * i, beats, 6), held);
  record_answers(sim, held);
  uint64_t on_link = std::min(HELD_READS, CBUF_BYTES / load.read_bytes);
  sim.run_until([&] {
    size_t issued = 0;
    for (const Tracked &t : held) issued += taken.count(t.txn.get());
    return issued == held.size() && bench.reads_seen[f] >= seen + on_link;
  }, 20000, strf("%s: 64 ARs taken and %llu reads on the failing port's link", name.c_str(), (unsigned long long)on_link));
  sim.cpu->on_issue = prior_issue;

  // Traffic on the other three ports. Each port's memory stream starts
  // afresh here, so the healthy ports draw the same latencies in the
  // baseline and in the failure run.
  sim.mem->restart_streams();
  uint64_t start = sim.cycle;
  uint64_t bytes[NUM_PORTS] = {};
  std::vector<Tracked> others[NUM_PORTS];
  std::vector<InboundWrite *> inbound[NUM_PORTS];
  for (int p = 0; p < NUM_PORTS; p++) {
    if (p == f) continue;
    for (int i = 0; i < OTHER_INBOUND * workload; i++) inbound[p].push_back(&bench.write(p, 0));
    bytes[p] += 128 * OTHER_INBOUND * workload;
  }
  for (int i = 0; i < OTHER_WRITES * workload; i++)
    for (int p = 0; p < NUM_PORTS; p++) {
      if (p == f) continue;
      track(axi_write(sim, uint8_t(0x20 + p), port_mem_base(p) + region + 0x100 * i, 4, 6, 1.0), others[p]);
      bytes[p] += 256;
      if (i % 2 == 0) {
        track(axi_read(sim, uint8_t(0x30 + p), port_mem_base(p) + region + 0x20000 + 0x200 * (i / 2), 8, 6), others[p]);
        bytes[p] += 512;
      }
    }
  for (auto &list : others) record_answers(sim, list);

  // the failure
  sim.step(TRIGGER_AFTER);
  uint64_t trigger = 0;
  int64_t fatal_order = -1;
  if (failure == Failure::ERR_FATAL) {
    size_t rx_before = bench.rx[f].size();
    ep.queue_tlp(bench.error_message(f, MSG_ERR_FATAL), 0);
    sim.run_until([&] {
      for (size_t i = rx_before; i < bench.rx[f].size(); i++)
        if (bench.rx[f][i].tlp.kind() == K_MSG && ((bench.rx[f][i].tlp.last_be << 4) | bench.rx[f][i].tlp.first_be) == MSG_ERR_FATAL) {
          trigger = bench.rx[f][i].cycle;
          fatal_order = bench.rx[f][i].order;
          return true;
        }
      return false;
    }, 5000, "ERR_FATAL taken by the block");
    dpc.event(f, DpcEvent::ERR_FATAL);
  } else if (failure == Failure::LINK_DOWN) {
    mac.drop_link(400);
    trigger = sim.cycle;
    dpc.event(f, DpcEvent::SURPRISE_DOWN);
  }
  if (failure != Failure::NONE) {
    sim.note(strf("%s: other ports started at %llu, trigger at %llu", name.c_str(), (unsigned long long)start,
                  (unsigned long long)trigger));
    size_t early = 0;
    for (const Tracked &t : held) early += t.answered != 0;
    sim.check(early == 0, strf("%s: %zu of the 64 reads were answered before the trigger", name.c_str(), early));
    contain(sim, f, Outcome::SLVERR);
    wait_busy_clear(sim, bench, dpc, f);

    // every outstanding request answered once, with an error
    sim.run_until([&] { return all_answered(held) || sim.cycle - trigger > ANSWER_LIMIT + 2000; }, ANSWER_LIMIT + 4000, "");
    for (const Tracked &t : held) result.failed_responses += t.answered && t.txn->resp.back() != OKAY;
    result.answer_cycles = all_answered(held) ? last_answer(held) - trigger : UINT64_MAX;
    sim.note(strf("FIGURE answers: %zu of 64 outstanding reads of %d bytes answered with an error, the last %lld cycles after the trigger",
                  result.failed_responses, load.read_bytes, all_answered(held) ? (long long)result.answer_cycles : -1ll));
    sim.check(all_answered(held), strf("%s: %zu of 64 outstanding reads never answered", name.c_str(),
                                       64 - std::count_if(held.begin(), held.end(), [](const Tracked &t) { return t.answered; })));
    sim.check(result.answer_cycles <= ANSWER_LIMIT, strf("%s: last outstanding read answered %llu cycles after the trigger",
                                                         name.c_str(), (unsigned long long)result.answer_cycles));
  }

  // the other ports finish their work
  auto done = [&] {
    for (int p = 0; p < NUM_PORTS; p++) {
      if (p == f) continue;
      if (!all_answered(others[p])) return false;
      for (InboundWrite *w : inbound[p])
        if (!bench.landed_whole(*w)) return false;
    }
    return true;
  };
  uint64_t waited = sim.cycle;
  while (!done() && sim.cycle - waited < 20000) sim.step(16);
  for (int p = 0; p < NUM_PORTS; p++) {
    if (p == f) continue;
    uint64_t end = last_answer(others[p]);
    size_t landed = 0;
    for (InboundWrite *w : inbound[p]) {
      landed += bench.landed_whole(*w);
      end = std::max(end, bench.landed_last_cycle(*w));
    }
    sim.check(all_answered(others[p]), strf("%s: port %d: CPU requests not answered", name.c_str(), p));
    sim.check(landed == inbound[p].size(), strf("%s: port %d: %zu of %zu inbound writes reached memory", name.c_str(), p, landed,
                                                inbound[p].size()));
    result.rate[p] = end > start ? double(bytes[p]) / double(end - start) : 0;
  }

  // the failing port
  if (failure == Failure::NONE) {
    wait_idle(sim, 20000 + (HOLD_READS + 1000) * uint64_t(HELD_READS / on_link));
    auto landed = [&] {
      size_t n = 0;
      for (size_t i = stream_first; i < bench.writes[f].size(); i++) n += bench.landed_whole(*bench.writes[f][i]);
      return n;
    };
    uint64_t from = sim.cycle;
    while (landed() < size_t(FAILING_STREAM) && sim.cycle - from < 5000) sim.step(16);
    sim.check(landed() == size_t(FAILING_STREAM), strf("baseline: %zu of %d inbound writes of the failing port reached memory",
                                                        landed(), FAILING_STREAM));
    return result;
  }
  std::function<bool(const InboundWrite &)> before;
  if (failure == Failure::ERR_FATAL)
    before = [fatal_order](const InboundWrite &w) { return w.delivered_order >= 0 && w.delivered_order < fatal_order; };
  else
    before = [trigger](const InboundWrite &w) { return w.delivered_cycle >= 0 && uint64_t(w.delivered_cycle) < trigger; };
  sim.step(2000);
  result.fence = bench.check_fence(f, stream_first, before, trigger - FENCE_SETTLE, name);
  sim.note(strf("FIGURE fence: %zu inbound writes accepted after the trigger, %zu of them reached AXI; %zu of %zu before it"
                " reached memory (%zu cut at a burst boundary)",
                result.fence.after, result.fence.after_landed, result.fence.landed, result.fence.before, result.fence.partial));
  return result;
}

static std::string pack_result(const PhaseResult &result) {
  return std::string(reinterpret_cast<const char *>(&result), sizeof result);
}

static PhaseResult unpack_result(const std::string &bytes) {
  PhaseResult result;
  if (bytes.size() != sizeof result) fail("baseline: result of the forked copy has the wrong size");
  memcpy(&result, bytes.data(), sizeof result);
  return result;
}

static void acceptance_setup(Sim &sim, DpcBench &bench, DpcModel &dpc, const Workload &load) {
  common_setup(sim, bench);
  sim.cpu->max_reads = 192;
  sim.cpu->max_writes = 128;
  sim.cpu->r_backpressure = load.r_backpressure;  // 0 in the tests whose bound assumes rready high
  dpc.set_ctl(FAILING, TDY_RC_DPC_TRIGGER_FATAL, false, true);
  sim.apb->write(TDY_RC_GLB_RAS_ENABLE, 1u << FAILING);
}

// The baseline runs in a forked copy of the simulation and the failure run in
// the simulation itself, both from the state after the setup. The healthy
// ports therefore see the same stimulus, the same UpdateFC timer phases and
// the same memory latencies up to the trigger.
static PhaseResult forked_baseline(Sim &sim, DpcBench &bench, DpcModel &dpc, const Workload &load) {
  return unpack_result(run_forked(sim, "baseline", [&] {
    PhaseResult base = run_phase(sim, bench, dpc, Failure::NONE, 0, load);
    dpc.check_status(FAILING, "after the baseline");
    return pack_result(base);
  }));
}

static void acceptance(Sim &sim, Failure failure, const Workload &load) {
  const int f = FAILING;
  DpcBench bench(sim);
  DpcModel dpc(sim);
  acceptance_setup(sim, bench, dpc, load);
  std::string name = failure == Failure::ERR_FATAL ? "ERR_FATAL" : "link down";

  PhaseResult base = forked_baseline(sim, bench, dpc, load);
  PhaseResult hit = run_phase(sim, bench, dpc, failure, 0, load);

  // throughput of the other ports
  double worst = 1e9;
  int worst_port = -1;
  for (int p = 0; p < NUM_PORTS; p++) {
    if (p == f) continue;
    double ratio = base.rate[p] > 0 ? hit.rate[p] / base.rate[p] : 0;
    sim.note(strf("port %d: %.2f bytes per cycle without the failure, %.2f with it (%.1f %%)", p, base.rate[p], hit.rate[p],
                  100 * ratio));
    if (ratio < worst) {
      worst = ratio;
      worst_port = p;
    }
  }
  sim.note(strf("FIGURE other ports: worst %.1f %% of baseline throughput (port %d)", 100 * worst, worst_port));

  // containment state
  wait_busy_clear(sim, bench, dpc, f);
  dpc.check_status(f, "contained");
  dpc.check_irq(f, "contained");
  sim.step(4);
  sim.check(sim.top->o_ras_irq, "o_ras_irq low while the contained port has INT_EN and RAS_ENABLE");
  sim.check(!sim.macs[f]->up(), "the contained port's link came back before the release");
  uint32_t unc = regs_unc_status(sim, f);
  if (failure == Failure::ERR_FATAL) {
    sim.check(!(unc & TDY_RC_UNC_SURPRISE_DOWN), strf("surprise down logged for the containment's own link disable (UNC_STATUS %08x)", unc));
    uint32_t root = root_err_status(sim, f);
    sim.check(root & TDY_RC_ROOT_FATAL_RCVD, strf("ERR_FATAL not in ROOT_ERR_STATUS (%08x)", root));
  } else {
    sim.check(unc & TDY_RC_UNC_SURPRISE_DOWN, strf("surprise down not logged (UNC_STATUS %08x)", unc));
  }

  // new requests for the contained port
  axi_read(sim, 0x40, port_mem_base(f) + 0xE0000, 1, 6);
  CfgResult contained_cfg = cfg_read(sim, sim.ref->bridge[f].sec, 0, 0, 0);
  wait_idle(sim, 2000);
  sim.check(contained_cfg.resp == SLVERR, strf("configuration read of a contained port: resp %d", contained_cfg.resp));

  // release and retrain
  sim.check(dpc.release(f), "BUSY still set at the release");
  sim.ref->contained[f] = false;
  dpc.check_status(f, "released");
  dpc.check_irq(f, "released");
  int good = retrain_and_probe(sim, bench, f, 4, name);

  sim.note(strf("FIGURE release: %d of 4 configuration reads succeeded after release and retrain", good));
  sim.check(hit.failed_responses == 64, strf("%zu of 64 outstanding reads got an error response", hit.failed_responses));
  sim.check(hit.fence.before > 0, "no inbound write was accepted before the trigger, the fence check proves nothing");
  sim.check(hit.fence.after > 0, "no inbound write was sent after the trigger, the fence check proves nothing");
  sim.check(worst >= KEEP_THROUGHPUT, strf("port %d kept %.1f %% of its throughput, below %.0f %%", worst_port, 100 * worst,
                                           100 * KEEP_THROUGHPUT));
  sim.check(bench.double_writes == 0, strf("%llu inbound bytes written twice", (unsigned long long)bench.double_writes));
}

// The other ports' throughput is measured over about 4,500 cycles, and in the
// short variants over about 2,200 cycles, where the early disturbance of the
// trigger weighs twice as much.
static const Workload ONE_LINE{2, 64, 0};
static const Workload SHORT{1, 64, 0};
static const Workload LONG_READS{2, 512, 0.3};

static void dpc_fatal(Sim &sim) { acceptance(sim, Failure::ERR_FATAL, ONE_LINE); }
static void dpc_linkdown(Sim &sim) { acceptance(sim, Failure::LINK_DOWN, ONE_LINE); }
static void dpc_fatal_short(Sim &sim) { acceptance(sim, Failure::ERR_FATAL, SHORT); }
static void dpc_linkdown_short(Sim &sim) { acceptance(sim, Failure::LINK_DOWN, SHORT); }
static void dpc_fatal_long(Sim &sim) { acceptance(sim, Failure::ERR_FATAL, LONG_READS); }
static void dpc_linkdown_long(Sim &sim) { acceptance(sim, Failure::LINK_DOWN, LONG_READS); }

// The measure against itself: the baseline in a forked copy and again in the
// simulation, from the same state. Both runs are the same simulation, so every
// port's rate must be equal to the last bit, and any difference is a fault of
// the measure or of the testbench's determinism.
static void self_measure(Sim &sim, const Workload &load) {
  const int f = FAILING;
  DpcBench bench(sim);
  DpcModel dpc(sim);
  acceptance_setup(sim, bench, dpc, load);
  PhaseResult first = forked_baseline(sim, bench, dpc, load);
  PhaseResult second = run_phase(sim, bench, dpc, Failure::NONE, 0, load);
  double worst = 1e9, best = 0;
  for (int p = 0; p < NUM_PORTS; p++) {
    if (p == f) continue;
    sim.check(first.rate[p] > 0, strf("port %d: no throughput in the first baseline", p));
    double ratio = first.rate[p] > 0 ? second.rate[p] / first.rate[p] : 0;
    sim.note(strf("port %d: %.4f and %.4f bytes per cycle (%.3f %%)", p, first.rate[p], second.rate[p], 100 * ratio));
    sim.check(second.rate[p] == first.rate[p], strf("port %d: baseline against itself gives %.3f %%, not 100 %%", p, 100 * ratio));
    worst = std::min(worst, ratio);
    best = std::max(best, ratio);
  }
  sim.note(strf("FIGURE baseline against itself: %.3f to %.3f %% on the other ports", 100 * worst, 100 * best));
}

static void dpc_short_self(Sim &sim) { self_measure(sim, SHORT); }
static void dpc_long_self(Sim &sim) { self_measure(sim, LONG_READS); }

static RegisterTest reg_dpc_fatal("dpc_fatal", dpc_fatal);
static RegisterTest reg_dpc_linkdown("dpc_linkdown", dpc_linkdown);
static RegisterTest reg_dpc_fatal_short("dpc_fatal_short", dpc_fatal_short);
static RegisterTest reg_dpc_linkdown_short("dpc_linkdown_short", dpc_linkdown_short);
static RegisterTest reg_dpc_fatal_long("dpc_fatal_long", dpc_fatal_long);
static RegisterTest reg_dpc_linkdown_long("dpc_linkdown_long", dpc_linkdown_long);
static RegisterTest reg_dpc_short_self("dpc_short_self", dpc_short_self);
static RegisterTest reg_dpc_long_self("dpc_long_self", dpc_long_self);

}  // namespace tdy

namespace tdy {

// The register part of the standard setup, for use after a block reset
static void program_fabric(Sim &sim, DpcBench &bench) {
  sim.ref->reset_model();
  sim.dma->reset_model();
  regs_setup_basic(sim);
  for (int p = 0; p < NUM_PORTS; p++) {
    Bridge &b = sim.ref->bridge[p];
    b.sec = 0x10 * (p + 1);
    b.sub = b.sec + 0x0F;
    b.mem_base = port_mem_base(p);
    b.mem_limit = port_mem_base(p) + PORT_MEM_STRIDE - 1;
    b.mem_en = b.bus_master = true;
    cfg_write(sim, 0, p, 0, 0x18, b.pri | (b.sec << 8) | (b.sub << 16), 0x7);
    uint32_t window = ((b.mem_base >> 16) & 0xFFF0) | (((b.mem_limit >> 16) & 0xFFF0) << 16);
    cfg_write(sim, 0, p, 0, 0x20, window);
    cfg_write(sim, 0, p, 0, 0x04, 0x6, 0x3);
    cfg_write(sim, 0, p, 0, ROOT_PCIE_CAP + 0x08, 0x2100, 0x3);
  }
  bench.setup_inbound();
}

static uint64_t apb_trigger_point(Sim &sim) { return sim.cycle; }

// After a block reset every port takes its link down for the reset hold and
// brings it back.
static void wait_links_after_reset(Sim &sim, DpcBench &bench, uint64_t reset_start, int skip = -1) {
  sim.run_until([&] {
    for (int p = 0; p < NUM_PORTS; p++)
      if (bench.link_down_at[p] < reset_start && sim.macs[p]->up()) return false;
    return true;
  }, 2000, "links down after the block reset");
  for (int p = 0; p < NUM_PORTS; p++)
    if (p != skip) wait_link_active(sim, p, 20000);
}

// Counts the inbound writes of a list that reached memory, waiting up to a bound.
static size_t wait_landed(Sim &sim, DpcBench &bench, const std::vector<InboundWrite *> &list, uint64_t timeout) {
  auto count = [&] {
    size_t n = 0;
    for (InboundWrite *w : list) n += bench.landed_whole(*w);
    return n;
  };
  uint64_t start = sim.cycle;
  while (count() < list.size() && sim.cycle - start < timeout) sim.step(16);
  return count();
}

// FENCE RIGHT BEHIND A TRIGGERING TLP

static void dpc_fence(Sim &sim) {
  DpcBench bench(sim);
  DpcModel dpc(sim);
  common_setup(sim, bench);
  const char *names[4] = {"ERR_FATAL", "malformed MemWr", "poisoned MemWr", "ERR_NONFATAL"};
  const int trigger_en[4] = {TDY_RC_DPC_TRIGGER_FATAL, TDY_RC_DPC_TRIGGER_FATAL, TDY_RC_DPC_TRIGGER_NONFATAL,
                            TDY_RC_DPC_TRIGGER_NONFATAL};
  std::vector<InboundWrite *> before[4];
  InboundWrite *behind[4];
  uint64_t bad_axi[4] = {};
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.macs[p]->cfg.rx_gap_rate = 0;
    dpc.set_ctl(p, trigger_en[p]);
    for (int i = 0; i < 4; i++) before[p].push_back(&bench.write(p, 40 * i));
  }
  size_t landed_before = 0;
  for (int p = 0; p < NUM_PORTS; p++) landed_before += wait_landed(sim, bench, before[p], 4000);
  sim.step(400);

  // the triggering TLP and a one-beat MemWr queued together
  size_t rx_mark[4];
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.dma->lenient[p] = true;
    rx_mark[p] = bench.rx[p].size();
    uint64_t bad_pcie = INB_PCIE_BASE + uint64_t(p) * INB_PORT_STRIDE + 0x800000;
    bad_axi[p] = bad_pcie - INB_PCIE_BASE + INB_AXI_BASE;
    if (p == 0 || p == 3) {
      sim.eps[p]->queue_tlp(bench.error_message(p, p == 0 ? MSG_ERR_FATAL : MSG_ERR_NONFATAL), 0);
    } else {
      Tlp bad = bench.one_beat_write(p, bad_pcie);
      if (p == 2) bad.ep = true;
      Bytes raw = bad.pack();
      if (p == 1) raw[1] |= 0x10;  // TC 1
      bench.queue_raw(p, raw, 0);
    }
    behind[p] = &bench.write(p, 0, 8);
  }
  sim.step(3000);

  for (int p = 0; p < NUM_PORTS; p++) {
    std::string what = names[p];
    const RxTlp *trigger = nullptr;
    for (size_t i = rx_mark[p]; i < bench.rx[p].size() && !trigger; i++)
      if (bench.rx[p][i].tlp.addr != behind[p]->pcie_addr || bench.rx[p][i].tlp.kind() != K_MWR) trigger = &bench.rx[p][i];
    sim.check(trigger != nullptr, what + ": the triggering TLP never reached the block");
    sim.check(behind[p]->delivered_cycle >= 0, what + ": the MemWr behind it never reached the block");
    if (trigger && behind[p]->delivered_cycle >= 0) {
      sim.note(strf("%s on port %d at %llu, one-beat MemWr at %lld", what.c_str(), p, (unsigned long long)trigger->cycle,
                    (long long)behind[p]->delivered_cycle));
      sim.check(uint64_t(behind[p]->delivered_cycle) == trigger->cycle + 1,
                what + ": the MemWr did not follow in the next cycle, the case is not exercised");
    }
    sim.check(bench.landed_bytes(*behind[p]) == 0, what + ": the one-beat MemWr behind the trigger reached AXI");
    if (p == 1 || p == 2) sim.check(!bench.any_landed(bad_axi[p], 8), what + ": the triggering MemWr reached AXI");
    DpcEvent event = p == 0 ? DpcEvent::ERR_FATAL : p == 3 ? DpcEvent::ERR_NONFATAL : DpcEvent::UNC_ERROR;
    dpc.event(p, event, p == 1 ? TDY_RC_UNC_MALFORMED_SHIFT : TDY_RC_UNC_POISONED_SHIFT);
    dpc.check_status(p, "after " + what);
  }
  sim.check(landed_before == 16, strf("%zu of 16 inbound writes sent before the triggers reached memory", landed_before));
  sim.check(regs_unc_status(sim, 1) & TDY_RC_UNC_MALFORMED, "malformed TLP not logged");
  sim.check(regs_unc_status(sim, 2) & TDY_RC_UNC_POISONED, "poisoned TLP not logged");

  // release and retrain
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.check(!sim.macs[p]->up(), strf("port %d: link up while contained", p));
    dpc.wait_not_busy(p, 20000);
    sim.check(dpc.release(p), strf("port %d: BUSY at the release", p));
    dpc.check_status(p, "released");
  }
  for (int p = 0; p < NUM_PORTS; p++) retrain_and_probe(sim, bench, p, 1, names[p]);
}

static RegisterTest reg_dpc_fence("dpc_fence", dpc_fence);

// SOFTWARE TRIGGER UNDER TRAFFIC

static void dpc_sw(Sim &sim) {
  const int f = 2;
  DpcBench bench(sim);
  DpcModel dpc(sim);
  common_setup(sim, bench);
  sim.cpu->r_backpressure = 0;
  sim.cpu->max_reads = 128;
  dpc.set_ctl(f, TDY_RC_DPC_TRIGGER_FATAL, false, true);

  // held reads, posted writes and an inbound stream on the port, reads and writes on the others
  Endpoint &ep = *sim.eps[f];
  ep.regions = {{0x40000, 0x50000, Behaviour::DELAY, 6000}};
  size_t first = bench.writes[f].size();
  for (int i = 0; i < 300; i++) bench.write(f, 8 * i);
  sim.step(1200);
  std::vector<Tracked> held;
  for (int i = 0; i < 32; i++) track(axi_read(sim, uint8_t(0x10 + i % 4), port_mem_base(f) + 0x40000 + 0x40 * i, 1, 6), held);
  record_answers(sim, held);
  for (int i = 0; i < 16; i++) axi_write(sim, 0x18, port_mem_base(f) + 0x60000 + 0x100 * i, 4, 6, 1.0);
  for (int p = 0; p < NUM_PORTS; p++)
    if (p != f)
      for (int i = 0; i < 16; i++) {
        axi_write(sim, uint8_t(0x20 + p), port_mem_base(p) + 0x1000 + 0x100 * i, 4, 6, 1.0);
        axi_read(sim, uint8_t(0x30 + p), port_mem_base(p) + 0x8000 + 0x200 * i, 8, 6);
      }
  sim.run_until([&] { return bench.reads_seen[f] >= 32; }, 20000, "held reads on the link");

  dpc.sw_trigger(f);
  uint64_t trigger = apb_trigger_point(sim);
  contain(sim, f, Outcome::SLVERR);
  wait_busy_clear(sim, bench, dpc, f);
  sim.run_until([&] { return all_answered(held); }, ANSWER_LIMIT + 2000, "reads held at the software trigger");
  sim.check(last_answer(held) - trigger <= ANSWER_LIMIT,
            strf("last held read answered %llu cycles after the trigger", (unsigned long long)(last_answer(held) - trigger)));
  wait_idle(sim, 40000);
  dpc.wait_not_busy(f, 20000);
  dpc.check_status(f, "after the software trigger");
  dpc.check_irq(f, "after the software trigger");
  sim.check(!sim.macs[f]->up(), "link up after the software trigger");
  uint32_t unc = regs_unc_status(sim, f);
  sim.check(!(unc & TDY_RC_UNC_SURPRISE_DOWN), strf("surprise down logged for the containment's own link disable (UNC_STATUS %08x)", unc));

  // new requests, fence and release
  axi_read(sim, 0x11, port_mem_base(f) + 0x70000, 2, 6);
  axi_write(sim, 0x19, port_mem_base(f) + 0x71000, 2, 6, 1.0);
  wait_idle(sim, 2000);
  sim.step(2000);
  bench.check_fence(f, first, [trigger](const InboundWrite &w) { return w.delivered_cycle >= 0 && uint64_t(w.delivered_cycle) < trigger; },
                    trigger - FENCE_SETTLE, "software trigger");
  sim.check(dpc.release(f), "BUSY at the release");
  sim.ref->contained[f] = false;
  dpc.check_status(f, "released");
  dpc.check_irq(f, "released");
  retrain_and_probe(sim, bench, f, 2, "software trigger");

  // a write that clears TRIGGER_EN and sets SW_TRIGGER does not trigger, nor
  // does SW_TRIGGER with TRIGGER_EN 0
  dpc.write_ctl(f, TDY_RC_DPC_TRIGGER_OFF, true);
  sim.step(200);
  dpc.check_status(f, "SW_TRIGGER in the write that clears TRIGGER_EN");
  dpc.sw_trigger(f);
  sim.step(200);
  dpc.check_status(f, "SW_TRIGGER with TRIGGER_EN 0");
  sim.check(sim.macs[f]->up(), "link went down on a software trigger with TRIGGER_EN 0");
  axi_read(sim, 0x12, port_mem_base(f) + 0x72000, 1, 6);
  wait_idle(sim, 20000);

  // a write that sets TRIGGER_EN and SW_TRIGGER together triggers
  dpc.write_ctl(f, TDY_RC_DPC_TRIGGER_FATAL, true);
  contain(sim, f, Outcome::SLVERR);
  dpc.wait_not_busy(f, 20000);
  dpc.check_status(f, "SW_TRIGGER in the write that sets TRIGGER_EN");
  sim.check(!sim.macs[f]->up(), "link up after the software trigger");
  sim.check(dpc.release(f), "BUSY at the release");
  sim.ref->contained[f] = false;
  dpc.check_status(f, "released");
  retrain_and_probe(sim, bench, f, 1, "second software trigger");
}

static RegisterTest reg_dpc_sw("dpc_sw", dpc_sw);

// MISUSE

static void dpc_misuse(Sim &sim) {
  const int f = 3;
  DpcBench bench(sim);
  DpcModel dpc(sim);
  common_setup(sim, bench);
  dpc.set_ctl(f, TDY_RC_DPC_TRIGGER_FATAL);

  // ERR_FATAL, then a software trigger and another enable while contained
  sim.eps[f]->queue_tlp(bench.error_message(f, MSG_ERR_FATAL), 0);
  sim.run_until([&] { return !sim.macs[f]->up(); }, 4000, "link disable after ERR_FATAL");
  dpc.event(f, DpcEvent::ERR_FATAL);
  contain(sim, f, Outcome::SLVERR);

  // release while BUSY is still set is ignored
  uint32_t status = dpc.read_status(f);
  sim.check(status & TDY_RC_PORT_DPC_STATUS_BUSY_MASK, "BUSY already clear, the early release case is not exercised");
  sim.check(!dpc.release(f), "release accepted while BUSY was set");
  dpc.check_status(f, "release while BUSY");
  dpc.sw_trigger(f);
  dpc.check_status(f, "software trigger while contained");
  dpc.set_ctl(f, TDY_RC_DPC_TRIGGER_NONFATAL);
  dpc.check_status(f, "TRIGGER_EN changed while contained");

  // Link Disable and Secondary Bus Reset while contained change nothing visible
  cfg_write(sim, 0, f, 0, ROOT_PCIE_CAP + 0x10, 0x10, 0x1);
  cfg_write(sim, 0, f, 0, 0x3C, 0x40u << 16, 0x4);
  sim.step(200);
  cfg_write(sim, 0, f, 0, ROOT_PCIE_CAP + 0x10, 0x00, 0x1);
  cfg_write(sim, 0, f, 0, 0x3C, 0, 0x4);
  dpc.wait_not_busy(f, 20000);
  dpc.check_status(f, "after Link Disable and Secondary Bus Reset");
  sim.step(1000);
  sim.check(!sim.macs[f]->up(), "link came back while contained");
  sim.check(dpc.release(f), "BUSY at the release");
  sim.ref->contained[f] = false;
  dpc.check_status(f, "released");
  retrain_and_probe(sim, bench, f, 1, "misuse");

  // block reset while contained
  dpc.sw_trigger(f);
  sim.ref->contained[f] = true;
  dpc.wait_not_busy(f, 20000);
  dpc.check_status(f, "before the block reset");
  for (int i = 0; i < 64; i++) bench.write(f ^ 1, 4 * i);
  sim.dma->lenient[f ^ 1] = true;
  uint64_t reset_start = sim.cycle;
  sim.reset();
  dpc.block_reset();
  dpc.check_status(f, "after the block reset");
  wait_links_after_reset(sim, bench, reset_start);
  program_fabric(sim, bench);
  for (int p = 0; p < NUM_PORTS; p++) dpc.check_status(p, "after the block reset");
  retrain_and_probe(sim, bench, f, 1, "after the block reset");
}

static RegisterTest reg_dpc_misuse("dpc_misuse", dpc_misuse);

// TRIGGER IN THE FIRST CYCLE AFTER RESET

static void dpc_reset_edge(Sim &sim) {
  const int f = 0;
  DpcBench bench(sim);
  DpcModel dpc(sim);
  common_setup(sim, bench);
  dpc.set_ctl(f, TDY_RC_DPC_TRIGGER_FATAL);
  for (int p = 0; p < NUM_PORTS; p++) {
    for (int i = 0; i < 8; i++) axi_read(sim, uint8_t(0x10 + p), port_mem_base(p) + 0x200 * i, 4, 6);
    for (int i = 0; i < 64; i++) bench.write(p, 6 * i);
  }
  wait_idle(sim, 20000);

  // reset with inbound writes in flight, then one DPC_CTL write from the
  // first cycle after it that enables and triggers, while the reset hold
  // still keeps the link down
  sim.step(100);
  for (int p = 0; p < NUM_PORTS; p++) sim.dma->lenient[p] = true;
  uint64_t reset_start = sim.cycle;
  sim.reset();
  dpc.block_reset();
  uint64_t released = sim.cycle;
  dpc.write_ctl(f, TDY_RC_DPC_TRIGGER_FATAL, true);
  sim.check(sim.cycle <= released + 3, "the APB write did not start in the first cycle after reset");
  sim.note(strf("reset released at %llu, DPC_CTL with TRIGGER_EN and SW_TRIGGER written from it, completed at %llu",
                (unsigned long long)released, (unsigned long long)sim.cycle));
  dpc.check_status(f, "software trigger right after reset");
  for (int p = 1; p < NUM_PORTS; p++) dpc.check_status(p, "after the reset");

  // the contained port stays down, the others come back
  wait_links_after_reset(sim, bench, reset_start, f);
  sim.step(2000);
  sim.check(!sim.macs[f]->up(), "contained port's link came up after the reset");
  dpc.wait_not_busy(f, 20000);
  dpc.check_status(f, "contained after reset");
  program_fabric(sim, bench);
  sim.ref->contained[f] = true;
  CfgResult r = cfg_read(sim, sim.ref->bridge[f].sec, 0, 0, 0);
  sim.check(r.resp == SLVERR, strf("configuration read of the contained port: resp %d", r.resp));
  sim.check(dpc.release(f), "BUSY at the release");
  sim.ref->contained[f] = false;
  dpc.check_status(f, "released");
  for (int p = 0; p < NUM_PORTS; p++) retrain_and_probe(sim, bench, p, 1, strf("port %d after the reset", p));
}

static RegisterTest reg_dpc_reset_edge("dpc_reset_edge", dpc_reset_edge);

// LINK LOSS MID-TLP WITH CONTAINMENT ON

static void dpc_midtlp(Sim &sim) {
  const int f = 2;
  DpcBench bench(sim);
  DpcModel dpc(sim);
  common_setup(sim, bench);
  sim.cpu->r_backpressure = 0;
  dpc.set_ctl(f, TDY_RC_DPC_TRIGGER_FATAL);
  Endpoint &ep = *sim.eps[f];
  MacPort &mac = *sim.macs[f];
  ep.regions = {{0x20000, 0x30000, Behaviour::DELAY, 8000}};
  size_t first = bench.writes[f].size();
  for (int i = 0; i < 200; i++) bench.write(f, 12 * i);
  std::vector<Tracked> held;
  for (int i = 0; i < 48; i++) track(axi_read(sim, uint8_t(0x10 + i % 8), port_mem_base(f) + 0x20000 + 0x40 * i, 1, 6), held);
  record_answers(sim, held);
  sim.run_until([&] { return bench.reads_seen[f] >= 48; }, 20000, "held reads on the link");
  sim.step(1200);

  // the link drops after a middle beat of an inbound write
  mac.drop_mid_rx_packet(500);
  sim.run_until([&] { return !mac.up(); }, 4000, "link loss inside a received TLP");
  uint64_t trigger = sim.cycle;
  dpc.event(f, DpcEvent::SURPRISE_DOWN);
  contain(sim, f, Outcome::SLVERR);
  wait_busy_clear(sim, bench, dpc, f);
  sim.run_until([&] { return all_answered(held); }, ANSWER_LIMIT + 2000, "reads held at the link loss");
  sim.check(last_answer(held) - trigger <= ANSWER_LIMIT,
            strf("last held read answered %llu cycles after the link loss", (unsigned long long)(last_answer(held) - trigger)));
  dpc.wait_not_busy(f, 20000);
  dpc.check_status(f, "after the link loss");
  sim.step(2000);
  sim.check(!mac.up(), "contained port's link came back after its hold");
  size_t partial = 0;
  for (size_t i = first; i < bench.writes[f].size(); i++)
    if (bench.writes[f][i]->delivered_cycle < 0 && bench.landed_bytes(*bench.writes[f][i])) partial++;
  sim.check(partial == 0, strf("%zu inbound writes never fully received reached AXI", partial));
  auto r = bench.check_fence(f, first, [trigger](const InboundWrite &w) { return w.delivered_cycle >= 0 && uint64_t(w.delivered_cycle) < trigger; },
                             trigger - FENCE_SETTLE, "link loss mid-TLP");
  sim.note(strf("%zu inbound writes accepted before the loss, %zu reached memory", r.before, r.landed));
  uint32_t unc = regs_unc_status(sim, f);
  sim.check(unc & TDY_RC_UNC_SURPRISE_DOWN, strf("surprise down not logged (UNC_STATUS %08x)", unc));
  sim.check(dpc.release(f), "BUSY at the release");
  sim.ref->contained[f] = false;
  dpc.check_status(f, "released");
  retrain_and_probe(sim, bench, f, 2, "link loss mid-TLP");
}

static RegisterTest reg_dpc_midtlp("dpc_midtlp", dpc_midtlp);

// LATE COMPLETION WITH CONTAINMENT ON

static void dpc_late_cpl(Sim &sim) {
  const int f = 0;
  DpcBench bench(sim);
  DpcModel dpc(sim);
  common_setup(sim, bench);
  sim.tick_period = FAST_TICK;
  regs_set_cto(sim, f, 250);  // 1000 cycles at the fast tick
  Endpoint &ep = *sim.eps[f];
  ep.regions = {{0x10000, 0x20000, Behaviour::LATE, 1600}, {0x20000, 0x30000, Behaviour::DELAY, 2500}};

  // fatal only: the timeout and the late completion never trigger
  dpc.set_ctl(f, TDY_RC_DPC_TRIGGER_FATAL);
  axi_read(sim, 0x10, port_mem_base(f) + 0x10000, 1, 6);
  wait_idle(sim, 20000);
  sim.step(1500);
  uint32_t unc = regs_unc_status(sim, f);
  sim.check(unc & TDY_RC_UNC_CPL_TIMEOUT, strf("completion timeout not logged (UNC_STATUS %08x)", unc));
  sim.check(unc & TDY_RC_UNC_UNEXPECTED_CPL, strf("late completion not logged as unexpected (UNC_STATUS %08x)", unc));
  dpc.check_status(f, "timeout and late completion at TRIGGER_EN 1");
  axi_read(sim, 0x11, port_mem_base(f) + 0x100, 2, 6);
  wait_idle(sim, 20000);
  regs_clear_status(sim, f);

  // non-fatal too, timeout masked: the late completion is advisory and never triggers
  dpc.set_ctl(f, TDY_RC_DPC_TRIGGER_NONFATAL);
  dpc.set_unc_mask(f, TDY_RC_UNC_CPL_TIMEOUT);
  axi_read(sim, 0x12, port_mem_base(f) + 0x10040, 1, 6);
  wait_idle(sim, 20000);
  sim.step(1500);
  unc = regs_unc_status(sim, f);
  sim.check(unc & TDY_RC_UNC_UNEXPECTED_CPL, strf("late completion not logged as unexpected (UNC_STATUS %08x)", unc));
  dpc.check_status(f, "advisory late completion at TRIGGER_EN 2");
  regs_clear_status(sim, f);

  // non-fatal too, timeout unmasked: the timeout contains the port while reads are held
  dpc.set_unc_mask(f, 0);
  std::vector<Tracked> held;
  auto timed = axi_read(sim, 0x13, port_mem_base(f) + 0x10080, 1, 6);
  sim.step(500);
  for (int i = 0; i < 16; i++) track(axi_read(sim, uint8_t(0x14 + i % 4), port_mem_base(f) + 0x20000 + 0x40 * i, 1, 6), held);
  record_answers(sim, held);
  uint64_t trigger = 0;
  timed->done = [&](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) {
    trigger = sim.cycle;
    dpc.event(f, DpcEvent::UNC_ERROR, TDY_RC_UNC_CPL_TIMEOUT_SHIFT);
    contain(sim, f, Outcome::SLVERR);
  };
  sim.run_until([&] { return trigger != 0; }, 4000, "completion timeout");
  sim.run_until([&] { return all_answered(held); }, ANSWER_LIMIT + 2000, "reads held at the timeout");
  sim.check(last_answer(held) - trigger <= ANSWER_LIMIT, "held reads answered late");
  dpc.wait_not_busy(f, 20000);
  dpc.check_status(f, "after a completion timeout at TRIGGER_EN 2");
  sim.step(1500);
  sim.check(!sim.macs[f]->up(), "link up while contained");
  sim.check(dpc.release(f), "BUSY at the release");
  sim.ref->contained[f] = false;
  dpc.check_status(f, "released");
  sim.tick_period = CYCLES_PER_US;
  retrain_and_probe(sim, bench, f, 1, "late completion");
}

static RegisterTest reg_dpc_late_cpl("dpc_late_cpl", dpc_late_cpl);

// REPLAY ROLLOVER DURING A TRIGGER

// Every port takes the software trigger at its rollover, and the last port
// then takes ERR_FATAL timed to arrive with its rollover.
static void dpc_rollover(Sim &sim) {
  DpcBench bench(sim);
  DpcModel dpc(sim);
  common_setup(sim, bench);
  sim.cpu->r_backpressure = 0;
  for (int f = 0; f < NUM_PORTS; f++) {
    dpc.set_ctl(f, TDY_RC_DPC_TRIGGER_FATAL);
    Endpoint &ep = *sim.eps[f];
    MacPort &mac = *sim.macs[f];
    ep.regions = {{0x20000, 0x40000, Behaviour::DELAY, 20000}};
    uint64_t rollover_after = 0;

    for (int pass = 0; pass < (f == NUM_PORTS - 1 ? 2 : 1); pass++) {
      std::string what = strf("port %d: %s", f, pass == 0 ? "software trigger at the rollover" : "ERR_FATAL at the rollover");
      std::vector<Tracked> held;
      ep.send_acks = false;
      uint64_t start = sim.cycle;
      uint64_t pulses = bench.retrain_pulses[f];
      for (int i = 0; i < 16; i++)
        track(axi_read(sim, uint8_t(0x10 + i % 4), port_mem_base(f) + 0x20000 + 0x10000 * pass + 0x40 * i, 1, 6), held);
      record_answers(sim, held);
      uint64_t trigger = 0;
      if (pass == 0) {
        sim.run_until([&] { return bench.retrain_pulses[f] > pulses; }, 20000, "replay rollover");
        rollover_after = sim.cycle - start;
        dpc.sw_trigger(f);
        trigger = sim.cycle;
        sim.note(strf("rollover %llu cycles after the reads, software trigger %llu cycles after it", (unsigned long long)rollover_after,
                      (unsigned long long)(trigger - start - rollover_after)));
      } else {
        // ERR_FATAL timed to arrive with the rollover of the first pass
        uint64_t lead = mac.cfg.latency + 8;
        ep.queue_tlp(bench.error_message(f, MSG_ERR_FATAL), rollover_after > lead ? rollover_after - lead : 0);
        sim.run_until([&] { return !mac.up(); }, 20000, "link disable after ERR_FATAL");
        trigger = sim.cycle;
        dpc.event(f, DpcEvent::ERR_FATAL);
        sim.note(strf("ERR_FATAL contained the port %llu cycles after the reads, %llu retrain pulses in this pass",
                      (unsigned long long)(trigger - start), (unsigned long long)(bench.retrain_pulses[f] - pulses)));
      }
      contain(sim, f, Outcome::SLVERR);
      sim.run_until([&] { return all_answered(held); }, ANSWER_LIMIT + 2000, what + ": held reads");
      sim.check(last_answer(held) - trigger <= ANSWER_LIMIT, what + ": held reads answered late");
      uint64_t pulses_contained = bench.retrain_pulses[f];
      dpc.wait_not_busy(f, 20000);
      dpc.check_status(f, what);
      sim.step(1500);
      sim.check(!mac.up(), what + ": link up while contained");
      sim.check(bench.retrain_pulses[f] == pulses_contained, what + ": retrain requested while contained");
      ep.send_acks = true;
      sim.check(dpc.release(f), what + ": BUSY at the release");
      sim.ref->contained[f] = false;
      dpc.check_status(f, "released");
      retrain_and_probe(sim, bench, f, 1, what);
      regs_clear_status(sim, f);
    }
  }
}

static RegisterTest reg_dpc_rollover("dpc_rollover", dpc_rollover);

}  // namespace tdy

#include "tb_switch.h"

namespace tdy {

// CRS RETRIES WHILE ERR_FATAL COMES FROM BELOW A SWITCH

static uint64_t switch_serial = 1ull << 50;

// The reference model knows one endpoint per port, so accesses below the
// switch carry the outcome the test expects, and the test checks the data.
static std::shared_ptr<AxiTxn> config_below(Sim &sim, bool write, int bus, int dev, int reg, uint32_t data, Outcome outcome) {
  auto txn = std::make_shared<AxiTxn>();
  txn->write = write;
  txn->id = 0xD0;
  txn->addr = ecam_addr(sim, bus, dev, 0, reg);
  txn->size = 2;
  txn->serial = switch_serial++;
  txn->forced = int(outcome);
  if (write) {
    int lane = txn->addr % AXI_BYTES;
    txn->wdata.assign(1, Bytes(AXI_BYTES, 0));
    for (int i = 0; i < 4; i++) txn->wdata[0][lane + i] = data >> (8 * i);
    txn->wstrb.assign(1, 0xFull << lane);
  }
  sim.cpu->submit(txn);
  return txn;
}

static uint32_t config_value(const AxiTxn &txn) {
  if (txn.rdata.empty()) return 0;
  int lane = txn.addr % AXI_BYTES;
  const Bytes &d = txn.rdata[0];
  return d[lane] | (d[lane + 1] << 8) | (d[lane + 2] << 16) | (uint32_t(d[lane + 3]) << 24);
}

static void dpc_crs_switch(Sim &sim) {
  DpcBench bench(sim);
  DpcModel dpc(sim);
  common_setup(sim, bench);
  sim.tick_period = FAST_TICK;
  std::vector<std::unique_ptr<PcieSwitch>> switches;
  std::vector<std::unique_ptr<Endpoint>> functions;

  // each port in turn
  for (int f = 0; f < NUM_PORTS; f++) {
    // switch with two endpoints; the model stops predicting this port
    switches.emplace_back(new PcieSwitch(sim, 0x1D5C, 0x8000));
    functions.emplace_back(new Endpoint(sim, f));
    functions.emplace_back(new Endpoint(sim, f));
    PcieSwitch &sw = *switches.back();
    Endpoint &first = *functions[functions.size() - 2], &second = *functions.back();
    first.device_id = 0x7100;
    second.device_id = 0x7200;
    sw.add_downstream(0, 0x1D5C, 0x8001);
    sw.add_downstream(1, 0x1D5C, 0x8002);
    sw.attach(0, first);
    sw.attach(1, second);
    sw.connect(*sim.eps[f]);
    PcieSwitch *model = &sw;
    sim.monitors.push_back([model] { model->tick(); });
    int sec = sim.ref->bridge[f].sec;
    sim.ref->bridge[f].sec = sim.ref->bridge[f].sub = 0;
    config_below(sim, true, sec, 0, 0x18, sec | ((sec + 1) << 8) | ((sec + 3) << 16), Outcome::LOCAL);
    config_below(sim, true, sec + 1, 0, 0x18, (sec + 1) | ((sec + 2) << 8) | ((sec + 2) << 16), Outcome::LOCAL);
    config_below(sim, true, sec + 1, 1, 0x18, (sec + 1) | ((sec + 3) << 8) | ((sec + 3) << 16), Outcome::LOCAL);
    wait_idle(sim, 20000);
    auto id = config_below(sim, false, sec + 2, 0, 0, 0, Outcome::LOCAL);
    wait_idle(sim, 20000);
    sim.check(config_value(*id) == (0x1D5Cu | 0x7100u << 16), strf("endpoint below the switch reads ID %08x", config_value(*id)));

    // CRS retries of one endpoint while the other sends ERR_FATAL
    regs_set_crs(sim, f, 50, 100000);  // 200 cycles between retries
    dpc.set_ctl(f, TDY_RC_DPC_TRIGGER_FATAL);
    regs_clear_status(sim, f);
    first.crs_remaining = 20;
    uint64_t requests = sw.requests;
    auto retried = config_below(sim, false, sec + 2, 0, 0, 0, Outcome::SLVERR);
    sim.run_until([&] { return sw.requests >= requests + 2; }, 4000, "first CRS retry");
    sim.step(60);
    Tlp fatal = bench.error_message(f, MSG_ERR_FATAL);
    fatal.requester_id = uint16_t(sec + 3) << 8;
    sim.eps[f]->queue_tlp(fatal, 0);
    uint64_t queued = sim.cycle;
    sim.run_until([&] { return !retried->resp.empty(); }, ANSWER_LIMIT + 4000, "configuration read in CRS retry");
    sim.note(strf("configuration read in CRS retry answered %llu cycles after ERR_FATAL was sent, %llu retries seen",
                  (unsigned long long)(sim.cycle - queued), (unsigned long long)(sw.requests - requests - 1)));
    sim.check(sim.cycle - queued <= ANSWER_LIMIT, "configuration read in CRS retry answered late");
    dpc.event(f, DpcEvent::ERR_FATAL);
    sim.ref->contained[f] = true;
    dpc.wait_not_busy(f, 20000);
    dpc.check_status(f, "ERR_FATAL from below the switch");
    uint32_t sources = sim.apb->read(port_reg_addr(f, TDY_RC_PORT_ERR_SRC_ID));
    sim.check((sources >> 16) == uint32_t(sec + 3) << 8, strf("UNC_SOURCE %04x, expected %04x", sources >> 16, (sec + 3) << 8));

    // release and retrain, then the retried endpoint answers
    first.crs_remaining = 1;
    sim.check(dpc.release(f), "BUSY at the release");
    sim.ref->contained[f] = false;
    dpc.check_status(f, "released");
    sim.run_until([&] { return sim.macs[f]->up(); }, 20000, "link back up");
    wait_link_active(sim, f, 20000);
    sim.run_until([&] { return block_dl_active(sim, f); }, 20000, "block in DL_Active");
    id = config_below(sim, false, sec + 2, 0, 0, 0, Outcome::LOCAL);
    auto other = config_below(sim, false, sec + 3, 0, 0, 0, Outcome::LOCAL);
    wait_idle(sim, 40000);
    sim.check(config_value(*id) == (0x1D5Cu | 0x7100u << 16), strf("endpoint with CRS reads ID %08x after the release", config_value(*id)));
    sim.check(config_value(*other) == (0x1D5Cu | 0x7200u << 16), strf("second endpoint reads ID %08x after the release", config_value(*other)));
  }
}

static RegisterTest reg_dpc_crs_switch("dpc_crs_switch", dpc_crs_switch);

// A CONTAINED AND A STALLED PORT NEVER HOLD THE CPU'S OTHER TRAFFIC

static void dpc_isolation(Sim &sim) {
  sim.eps[3]->finite_credits = true;
  DpcBench bench(sim);
  DpcModel dpc(sim);
  common_setup(sim, bench);
  sim.tick_period = FAST_TICK;
  const uint32_t stall_us = 200;
  const uint64_t stall_cycles = stall_us * FAST_TICK;
  const uint64_t slack = 2 * FAST_TICK + 100;  // tick granularity and the posted-write path
  for (int p = 0; p < NUM_PORTS; p++) {
    regs_set_tx_stall(sim, p, stall_us);
    regs_set_cto(sim, p, 4000);
  }
  dpc.set_ctl(0, TDY_RC_DPC_TRIGGER_FATAL);
  dpc.set_ctl(3, TDY_RC_DPC_TRIGGER_FATAL);

  // port 0 contained by software, port 3 without credits
  dpc.sw_trigger(0);
  sim.ref->contained[0] = true;
  sim.eps[3]->return_credits = false;
  sim.ref->lossy[3] = true;

  uint64_t last[NUM_PORTS] = {}, worst[NUM_PORTS] = {};
  size_t answered[NUM_PORTS] = {};
  auto watch = [&](const std::shared_ptr<AxiTxn> &txn, int port) {
    txn->done = [&, port](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) {
      worst[port] = std::max(worst[port], sim.cycle - last[port]);
      last[port] = sim.cycle;
      answered[port]++;
    };
  };
  for (int p = 0; p < NUM_PORTS; p++) last[p] = sim.cycle;
  for (int i = 0; i < 160; i++)
    for (int p = 0; p < NUM_PORTS; p++) {
      // Port 3 answers with data until its stall contains it, and with SLVERR after.
      int forced = p == 3 ? int(Outcome::OK_OR_SLVERR) : -1;
      auto w = std::make_shared<AxiTxn>();
      w->write = true;
      w->id = uint8_t(0x10 + p);
      w->addr = port_mem_base(p) + 0x100 * (i % 64);
      w->len = 3;
      w->size = 6;
      w->forced = forced;
      for (int beat = 0; beat < 4; beat++) {
        Bytes data(AXI_BYTES);
        for (auto &b : data) b = uint8_t(sim.rand_range(0, 255));
        w->wdata.push_back(data);
        w->wstrb.push_back(~0ull);
      }
      watch(w, p);
      sim.cpu->submit(w);
      if (i % 4 == 0) {
        auto r = std::make_shared<AxiTxn>();
        r->id = uint8_t(0x20 + p);
        r->addr = port_mem_base(p) + 0x40000 + 0x200 * (i % 64);
        r->len = 7;
        r->size = 6;
        r->forced = forced;
        watch(r, p);
        sim.cpu->submit(r);
      }
    }
  wait_idle(sim, 400000);
  for (int p : {1, 2})
    sim.check(worst[p] <= stall_cycles + slack, strf("port %d: requests paused %llu cycles, stall limit %llu", p,
                                                     (unsigned long long)worst[p], (unsigned long long)stall_cycles));
  sim.note(strf("longest pause of responses for ports 1 and 2: %llu and %llu cycles (limit %llu); %zu, %zu, %zu, %zu answered",
                (unsigned long long)worst[1], (unsigned long long)worst[2], (unsigned long long)stall_cycles, answered[0],
                answered[1], answered[2], answered[3]));
  dpc.event(3, DpcEvent::TX_STALL);
  for (int p : {0, 3}) {
    dpc.wait_not_busy(p, 20000);
    dpc.check_status(p, "contained");
  }
  uint32_t unc = regs_unc_status(sim, 3);
  sim.check(unc & TDY_RC_UNC_TX_STALL, strf("port 3: transmit stall not logged (UNC_STATUS %08x)", unc));
  sim.eps[3]->return_credits = true;
  for (int p : {0, 3}) {
    sim.check(dpc.release(p), strf("port %d: BUSY at the release", p));
    sim.ref->contained[p] = false;
    dpc.check_status(p, "released");
  }
  sim.tick_period = CYCLES_PER_US;
  for (int p : {0, 3}) retrain_and_probe(sim, bench, p, 1, strf("port %d", p));
}

static RegisterTest reg_dpc_isolation("dpc_isolation", dpc_isolation);

}  // namespace tdy
