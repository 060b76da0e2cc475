#include "tb_dpc.h"
#include "tb_hp.h"
#include "tb_p2p.h"
#include "tdy_rc_regs.h"

namespace tdy {

// PEER READS WHOSE COMPLETER IS LOST OR CONTAINED
// Every peer read whose target goes down or is contained must end exactly
// once at its requester: with all of the device's data, or with one
// completion from the block (UR, or CA when the target is contained with
// CPL_CA) when any of that data is discarded. A read still open after its
// bound is reported at once by the watchdog below.

constexpr uint64_t LOSS_AREA = 0xA0000;     // BAR offset of the reads
constexpr uint64_t OPEN_BOUND = 8000;       // cycles from a read's request to its end
constexpr uint64_t DRAIN_BOUND = 4000;      // cycles from the link event to the end of every read
constexpr uint64_t LOSS_SETTLE = 60000;

namespace {

struct LossRead {
  int source = 0, target = 0;
  uint64_t addr = 0;
  int bytes = 0;
  uint64_t sent = 0;
  uint64_t ended = 0;
  int ends = 0, device_bytes = 0, device_cpls = 0, block_cpls = 0;
  int splits_sent = 0;  // by the target's endpoint
  int owed_bytes = -1;  // after the device's completions seen so far, -1 before the first
  uint8_t owed_lower = 0;
  int block_status = -1, block_byte_count = -1, block_lower = -1;  // the block's completion
  bool overdue = false;
  std::string seen;     // completions in arrival order
};

// Stimulus and per-read checks around one target. The target's endpoint
// answers every peer read by the completions that respond() queues, and the
// requester's endpoint counts every completion of every read.
class LossBench {
 public:
  LossBench(Sim &sim, int source, int target) : sim_(sim), source_(source), target_(target) {
    setup_dma(sim);
    for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, 256);
    for (int p = 0; p < NUM_PORTS; p++) sim.eps[p]->completion_id = sim.ref->bridge[p].sec << 8;
    peer.reset(new PeerModel(sim));
    peer->answer_unacked = true;

    Endpoint &dst = *sim.eps[target];
    dst.on_memory_read = [this](const Tlp &t) {
      auto it = reads.find(key(t.requester_id, t.tag));
      if (it == reads.end()) return true;
      if (respond) respond(it->second, t);
      return false;
    };
    prior_sent_ = dst.on_sent;
    dst.on_sent = [this](int port, const Bytes &bytes) {
      if (prior_sent_) prior_sent_(port, bytes);
      Tlp t = Tlp::unpack(bytes, false);
      if (t.kind() != K_CPLD) return;
      auto it = reads.find(key(t.requester_id, t.tag));
      if (it == reads.end()) return;
      it->second.splits_sent++;
      if (!first_cpl_sent) first_cpl_sent = sim_.cycle;
      last_cpl_sent = sim_.cycle;
    };

    Endpoint &src = *sim.eps[source];
    prior_completion_ = src.on_completion;
    src.on_completion = [this](int port, const Tlp &c) {
      auto it = reads.find(key(c.requester_id, c.tag));
      if (it != reads.end()) on_answer(it->second, c);
      prior_completion_(port, c);
    };

    sim.monitors.push_back([this] { watch(); });
  }

  ~LossBench() {
    sim_.monitors.clear();
    sim_.eps[target_]->on_memory_read = nullptr;
    sim_.eps[target_]->on_sent = prior_sent_;
    sim_.eps[source_]->on_completion = prior_completion_;
  }

  static uint32_t key(uint16_t requester, uint16_t tag) { return (uint32_t(requester) << 10) | tag; }

  // a CplD of the target's endpoint with the data of BAR memory, the bytes
  // from at on, padded to whole DWs
  Tlp split(const Tlp &request, uint64_t at, int bytes, int remaining) const {
    Endpoint &dst = *sim_.eps[target_];
    uint64_t first_dw = at & ~3ull, end_dw = (at + uint64_t(bytes) + 3) & ~3ull;
    Tlp c;
    c.fmt = 2;
    c.type = 0x0A;
    c.completer_id = uint16_t(dst.completion_id);
    c.requester_id = request.requester_id;
    c.tag = request.tag;
    c.status = CPL_SC;
    c.attr = request.attr & 0x6;
    c.tc = request.tc;
    c.length = uint16_t((end_dw - first_dw) / 4);
    c.byte_count = uint16_t(remaining & 0xFFF);
    c.lower_addr = uint8_t(at & 0x7F);
    uint64_t offset = bar_offset(first_dw);
    c.payload.assign(dst.memory.begin() + offset, dst.memory.begin() + offset + (end_dw - first_dw));
    return c;
  }

  // second window onto the target's BAR, above 4 GB
  void alias_bar(uint64_t base) { alias_ = base; }

  uint64_t bar_offset(uint64_t addr) const {
    return alias_ && addr >= alias_ ? addr - alias_ : addr - sim_.eps[target_]->bar0();
  }

  uint32_t send(uint64_t addr, int bytes) {
    Endpoint &src = *sim_.eps[source_];
    int tag = src.dma_read(addr, bytes);
    if (tag < 0) fail("no free tag for a peer read");
    LossRead r;
    r.source = source_;
    r.target = target_;
    r.addr = addr;
    r.bytes = bytes;
    r.sent = sim_.cycle;
    uint32_t k = key(src.dma_requester_id(DmaAttr()), uint16_t(tag));
    reads[k] = r;
    return k;
  }

  // The block answers for the target, or, without P2P_EN, the requester's
  // own root port answers every read UR.
  void expect_block_answer(int status) { block_status_ = status; }

  void mark_event() { event_ = sim_.cycle; }

  bool every_read_sent_back() const {
    for (auto &entry : reads)
      if (!entry.second.splits_sent) return false;
    return true;
  }

  bool all_ended() const {
    for (auto &entry : reads)
      if (!entry.second.ends && !entry.second.overdue) return false;
    return true;
  }

  void wait_all_ended(const std::string &what) {
    while (!all_ended()) sim_.step();
    int open = 0;
    for (auto &entry : reads) open += !entry.second.ends;
    sim_.note(strf("%s: %zu reads, %d still open at their bound", what.c_str(), reads.size(), open));
  }

  std::string describe(uint32_t k, const LossRead &r) const {
    return strf("read %04x tag %03x of %d bytes from port %d to port %d sent at %llu", k >> 10, k & 0x3FF, r.bytes, r.source,
                r.target, (unsigned long long)r.sent);
  }

  // per-read summary: every read ended once, with the device's data or the block's completion
  void report(const std::string &what, int *by_device, int *by_block) {
    int device = 0, block = 0;
    for (auto &entry : reads) {
      const LossRead &r = entry.second;
      std::string read = describe(entry.first, r);
      sim_.note(strf("%s: %s: %d splits sent by the device, seen at the requester: %s", what.c_str(), read.c_str(),
                     r.splits_sent, r.seen.empty() ? "nothing" : r.seen.c_str()));
      sim_.check(r.ends == 1, strf("%s: %s ended %d times, expected once", what.c_str(), read.c_str(), r.ends));
      if (r.ends && r.block_cpls) block++;
      else if (r.ends) device++;
    }
    if (by_device) *by_device += device;
    if (by_block) *by_block += block;
    sim_.note(strf("%s: %d reads ended by the device's data, %d by a completion from the block", what.c_str(), device, block));
  }

  std::unique_ptr<PeerModel> peer;
  std::map<uint32_t, LossRead> reads;
  std::function<void(LossRead &, const Tlp &)> respond;
  uint64_t first_cpl_sent = 0, last_cpl_sent = 0;

 private:
  void on_answer(LossRead &r, const Tlp &c) {
    uint32_t k = key(c.requester_id, c.tag);
    std::string read = describe(k, r);
    std::string at = strf("%s@%llu", c.completer_id == peer->root_id(r.target)   ? "block"
                                      : c.completer_id == peer->root_id(r.source) ? "own port"
                                                                                   : "device",
                          (unsigned long long)sim_.cycle);
    int carried = c.kind() == K_CPLD ? int(c.payload.size()) : 0;
    r.seen += strf("%s%s %s %dB bc %d", r.seen.empty() ? "" : ", ", c.kind() == K_CPLD ? "CplD" : "Cpl",
                   c.status == CPL_SC ? "SC" : c.status == CPL_UR ? "UR" : c.status == CPL_CA ? "CA" : "?", carried, c.byte_count);
    r.seen += " " + at;
    if (r.ends) {
      sim_.check(false, strf("%s: %s after the read had ended", read.c_str(), c.str().c_str()));
      return;
    }

    // The requester's own port answers a read that never reached the target,
    // so its completion covers the whole request.
    int requester_port = c.completer_id == peer->root_id(r.source);
    if (c.completer_id == peer->root_id(r.target) || requester_port) {
      int status = requester_port ? CPL_UR : block_status_;
      int byte_count = r.bytes & 0xFFF;
      int lower = int(r.addr & 0x7F);
      if (!requester_port && r.owed_bytes >= 0) {
        byte_count = r.owed_bytes & 0xFFF;
        lower = r.owed_lower;
      }
      sim_.check(sim_.full_build || requester_port, strf("%s: answered by port %d's root port in the reduced build", read.c_str(), r.target));
      sim_.check(c.kind() == K_CPL && c.status == status && c.byte_count == byte_count && c.lower_addr == lower,
                 strf("%s: %s from the block after %d bytes of data, expected Cpl status %d bc %d la %02x", read.c_str(),
                      c.str().c_str(), r.device_bytes, status, byte_count, lower));
      r.block_status = c.status;
      r.block_byte_count = c.byte_count;
      r.block_lower = c.lower_addr;
      r.block_cpls++;
      r.ends++;
      r.ended = sim_.cycle;
      return;
    }

    // the device's data, checked against the target's BAR memory
    Endpoint &dst = *sim_.eps[r.target];
    uint64_t start = r.addr + uint64_t(r.device_bytes), end = r.addr + uint64_t(r.bytes);
    uint64_t first_dw = start & ~3ull;
    sim_.check(c.kind() == K_CPLD && c.status == CPL_SC && c.byte_count == ((r.bytes - r.device_bytes) & 0xFFF) &&
                   c.lower_addr == (start & 0x7F) && carried > int(start & 3) && first_dw + carried <= ((end + 3) & ~3ull),
               strf("%s: %s out of place after %d bytes of data", read.c_str(), c.str().c_str(), r.device_bytes));
    for (uint64_t a = start; a < first_dw + carried && a < end; a++)
      if (c.payload[a - first_dw] != dst.memory[bar_offset(a)]) {
        sim_.check(false, strf("%s: byte %llx is %02x, the device holds %02x", read.c_str(), (unsigned long long)a,
                               c.payload[a - first_dw], dst.memory[bar_offset(a)]));
        break;
      }

    // bytes this CplD returns, 4 x Length less the offset of its first byte
    int returned = carried - (c.lower_addr & 3);
    int remaining = c.byte_count ? c.byte_count : 4096;
    r.owed_bytes = remaining - returned;
    r.owed_lower = uint8_t((c.lower_addr + returned) & 0x7F);
    r.device_cpls++;
    r.device_bytes += std::min(returned, r.bytes - r.device_bytes);
    if (r.device_bytes >= r.bytes) {
      r.ends++;
      r.ended = sim_.cycle;
    }
  }

  // watchdog on every read's end
  void watch() {
    for (auto &entry : reads) {
      LossRead &r = entry.second;
      if (r.ends || r.overdue) continue;
      uint64_t bound = r.sent + OPEN_BOUND;
      if (event_) bound = std::min(bound, std::max(event_, r.sent) + DRAIN_BOUND);
      if (sim_.cycle < bound) continue;
      r.overdue = true;
      sim_.check(false, strf("%s: no end at its requester %llu cycles after it was sent%s (%d of its bytes seen, %s)",
                             describe(entry.first, r).c_str(), (unsigned long long)(sim_.cycle - r.sent),
                             event_ ? strf(", %llu after the link event", (unsigned long long)(sim_.cycle - event_)).c_str() : "",
                             r.device_bytes, r.seen.empty() ? "nothing" : r.seen.c_str()));
    }
  }

  Sim &sim_;
  int source_, target_;
  int block_status_ = CPL_UR;
  uint64_t event_ = 0;
  uint64_t alias_ = 0;
  std::function<void(int, const Bytes &)> prior_sent_;
  std::function<void(int, const Tlp &)> prior_completion_;
};

}  // namespace

static void check_others_clear(Sim &sim, int target, const std::string &when) {
  for (int p = 0; p < NUM_PORTS; p++) {
    if (p == target) continue;
    uint32_t unc = regs_unc_status(sim, p), cor = regs_cor_status(sim, p);
    sim.check(unc == sim.dma->unc_expected[p],
              strf("port %d %s: UNC_STATUS %08x, expected %08x", p, when.c_str(), unc, sim.dma->unc_expected[p]));
    sim.check(cor == 0, strf("port %d %s: COR_STATUS %08x", p, when.c_str(), cor));
  }
}

// Target up at the endpoint and the block, then open to the peer model again
static void target_back(Sim &sim, LossBench &bench, int target, const std::string &what) {
  wait_port_back(sim, target, what);
  sim.step(300);
  bench.peer->target_up(target);
}

// Quiet block, the other ports clear and the peer model at rest
static void end_checks(Sim &sim, LossBench &bench, int target, bool check_memory) {
  wait_dma_idle(sim, LOSS_SETTLE);
  if (check_memory) sim.dma->check_memory();
  check_others_clear(sim, target, "at the end");
  bench.peer->check_end();
  sim.note(bench.peer->summary());
}

// Model told of each loss in the cycle the target's MAC goes down.
static void tell_model_at_loss(Sim &sim, LossBench &bench, int target, bool contained, bool cpl_ca) {
  auto was_up = std::make_shared<bool>(sim.macs[target]->up());
  sim.monitors.push_back([&sim, &bench, target, contained, cpl_ca, was_up] {
    bool up = sim.macs[target]->up();
    if (*was_up && !up) {
      bench.peer->target_down(target, contained, cpl_ca);
      bench.mark_event();
    }
    *was_up = up;
  });
}

// PEER READS AT A LINK DISABLED BY SOFTWARE
// Port 2's endpoint sends 12 peer reads of 64 bytes to port 3. Port 3's
// endpoint answers each with one CplD 400 to 800 cycles later and sends no
// Ack, and 30 cycles after its last CplD software sets Link Disable in port
// 3's Link Control. Each read must end once, with the device's CplD or with
// one UR Cpl from the block. In the reduced build every read gets UR from
// port 2.

static void p2p_cpl_loss_linkdown(Sim &sim) {
  watchdog(sim, 600000);
  const int source = 2, target = 3;
  LossBench bench(sim, source, target);
  Endpoint &dst = *sim.eps[target];
  dst.send_acks = false;
  bench.respond = [&](LossRead &r, const Tlp &t) {
    dst.queue_tlp(bench.split(t, r.addr, r.bytes, r.bytes), sim.rand_range(400, 800), true);
  };
  tell_model_at_loss(sim, bench, target, false, false);

  uint64_t base = port_mem_base(target) + LOSS_AREA;
  for (int i = 0; i < 12; i++) {
    bench.send(base + 0x40 * uint64_t(i), 64);
    sim.step(sim.rand_range(0, 12));
  }
  uint64_t last_sent = sim.cycle;

  // 30 cycles after the last CplD, or without a peer route 900 cycles after the last read
  sim.run_until([&] { return !sim.full_build || (bench.every_read_sent_back() && sim.cycle >= bench.last_cpl_sent + 30); },
                20000, "every CplD sent by port 3's endpoint");
  if (!sim.full_build) sim.step(last_sent + 900 - std::min(sim.cycle, last_sent + 900));
  sim.note(strf("Link Disable written %llu cycles after the last CplD left port %d's endpoint",
                (unsigned long long)(bench.last_cpl_sent ? sim.cycle - bench.last_cpl_sent : 0), target));
  cfg_write(sim, sim.ref->root_bus, target, 0, CFG_LINK_CONTROL, LINK_CONTROL_DISABLE, 0x1);
  sim.run_until([&] { return !sim.macs[target]->up(); }, 2000, "port 3's link down after Link Disable");

  bench.wait_all_ended("link disabled");
  sim.step(1000);
  cfg_write(sim, sim.ref->root_bus, target, 0, CFG_LINK_CONTROL, 0, 0x1);
  dst.send_acks = true;
  target_back(sim, bench, target, "port 3");
  sim.step(1000);

  int by_device = 0, by_block = 0;
  bench.report("link disabled", &by_device, &by_block);
  sim.note(strf("FIGURE peer reads at a disabled link: %d by the device, %d by the block, of %zu", by_device, by_block,
                bench.reads.size()));
  end_checks(sim, bench, target, false);
}

static RegisterTest reg_p2p_cpl_loss_linkdown("p2p_cpl_loss_linkdown", p2p_cpl_loss_linkdown);

// PEER READS AT A CONTAINED TARGET WITH A SLOW REQUESTER
// Port 3's endpoint sends 10 peer reads of 64 to 256 bytes to port 2. Port
// 2's endpoint answers each 100 to 200 cycles later and sends no Ack. Every
// 128-byte read and about half the longer ones are answered in 64-byte
// splits. From its first CplD on, port 3's MAC takes about one transmit beat
// in ten, so completions wait in the block, and 69 cycles after that CplD
// software triggers containment of port 2 with CPL_CA set. Each read must
// end once, with all the device's data or with one CA Cpl from the block. In
// the reduced build every read gets UR from port 3.

static void p2p_cpl_loss_contain(Sim &sim) {
  watchdog(sim, 600000);
  const int source = 3, target = 2;
  LossBench bench(sim, source, target);
  DpcModel dpc(sim);
  Endpoint &dst = *sim.eps[target];
  dst.send_acks = false;
  bench.expect_block_answer(CPL_CA);
  bench.respond = [&](LossRead &r, const Tlp &t) {
    uint64_t delay = sim.rand_range(100, 200);
    bool split64 = r.bytes == 128 || (r.bytes > 64 && sim.chance(0.5));
    int chunk = split64 ? 64 : r.bytes;
    for (int done = 0; done < r.bytes; done += chunk) {
      dst.queue_tlp(bench.split(t, r.addr + done, chunk, r.bytes - done), delay, true);
      if (split64) delay += sim.rand_range(0, 16);
    }
  };
  dpc.set_ctl(target, TDY_RC_DPC_TRIGGER_FATAL, true);
  tell_model_at_loss(sim, bench, target, true, true);

  // sizes of 64 to 256 bytes, one read of 128 among them
  std::vector<int> sizes;
  for (int i = 0; i < 10; i++) sizes.push_back(64 * int(sim.rand_range(1, 4)));
  sizes[sim.rand_range(0, 9)] = 128;
  uint64_t base = port_mem_base(target) + LOSS_AREA;
  for (int i = 0; i < 10; i++) {
    bench.send(base + 0x100 * uint64_t(i), sizes[i]);
    sim.step(sim.rand_range(0, 12));
  }
  uint64_t last_sent = sim.cycle;
  double stall_rate = sim.macs[source]->cfg.tx_stall_rate;
  sim.run_until([&] { return !sim.full_build || bench.first_cpl_sent; }, 20000, "first CplD of port 2's endpoint");
  if (sim.full_build) {
    sim.macs[source]->cfg.tx_stall_rate = 0.9;
    sim.step(bench.first_cpl_sent + 69 - std::min(sim.cycle, bench.first_cpl_sent + 69));
  } else {
    sim.step(last_sent + 200 - std::min(sim.cycle, last_sent + 200));
  }
  sim.note(strf("containment triggered %llu cycles after the first CplD left port %d's endpoint",
                (unsigned long long)(bench.first_cpl_sent ? sim.cycle - bench.first_cpl_sent : 0), target));
  dpc.sw_trigger(target);
  sim.ref->contained[target] = true;
  sim.run_until([&] { return !sim.macs[target]->up(); }, 2000, "port 2's link down at containment");

  bench.wait_all_ended("contained");
  sim.macs[source]->cfg.tx_stall_rate = stall_rate;
  sim.step(1000);
  dpc.wait_not_busy(target, LOSS_SETTLE);
  sim.check(dpc.release(target), "port 2 BUSY at the release");
  sim.ref->contained[target] = false;
  dpc.set_ctl(target, TDY_RC_DPC_TRIGGER_OFF);
  dst.send_acks = true;
  target_back(sim, bench, target, "port 2 after containment");
  sim.step(1000);

  int by_device = 0, by_block = 0;
  bench.report("contained", &by_device, &by_block);
  sim.note(strf("FIGURE peer reads at a contained target: %d by the device, %d by the block, of %zu", by_device, by_block,
                bench.reads.size()));
  end_checks(sim, bench, target, false);
}

static RegisterTest reg_p2p_cpl_loss_contain("p2p_cpl_loss_contain", p2p_cpl_loss_contain);

// LINK LOST BETWEEN THE TWO SPLITS OF A PEER READ
// 4 rounds: port 2's endpoint sends a 128-byte peer read to port 3, whose
// endpoint answers with a 64-byte CplD, then a host write whose AW is held
// 3,000 cycles, then the second 64-byte CplD, and holds the read's Ack. The
// second CplD has no RO, so it waits in port 3's receive buffer behind the
// write. Once the first CplD is at the requester, port 3's link is lost. The
// requester must get the first split's data and then one UR Cpl from the
// block, which ends the read. In the reduced build the read gets UR from
// port 2.

static void p2p_cpl_loss_split(Sim &sim) {
  watchdog(sim, 600000);
  const int source = 2, target = 3;
  const uint64_t hold_b = 3000;
  LossBench bench(sim, source, target);
  Endpoint &dst = *sim.eps[target];
  uint32_t current = 0;
  int round_index = 0;
  bench.respond = [&](LossRead &r, const Tlp &t) {
    sim.mem->hold_aw_until = sim.cycle + hold_b;
    dst.queue_tlp(bench.split(t, r.addr, 64, r.bytes), 0, true);
    dst.dma_write(host_pcie(target, 0x4000 + 0x100 * uint64_t(round_index)), random_bytes(sim, 64));
    dst.queue_tlp(bench.split(t, r.addr + 64, 64, r.bytes - 64), 0, true);
  };
  dst.hold_acks_at = [&](const Tlp &t) {
    return t.kind() == K_MRD && LossBench::key(t.requester_id, t.tag) == current;
  };
  tell_model_at_loss(sim, bench, target, false, false);

  const int waits[] = {20, 60, 120, 200};
  uint64_t base = port_mem_base(target) + LOSS_AREA;
  int by_block = 0, by_device = 0;
  for (round_index = 0; round_index < 4; round_index++) {
    std::string what = strf("round %d", round_index);
    int wait = waits[round_index] + int(sim.rand_range(0, 9));
    current = bench.send(base + 0x80 * uint64_t(round_index), 128);
    LossRead &r = bench.reads[current];

    if (sim.full_build) {
      sim.run_until([&] { return r.device_bytes >= 64 || r.ends; }, 20000, what + ": first split at the requester");
      sim.check(r.splits_sent == 2, strf("%s: %d splits sent by the device, expected two", what.c_str(), r.splits_sent));
      sim.step(wait);
      sim.check(sim.cycle < sim.mem->hold_aw_until, what + ": the AW hold ended before the link loss");
      sim.note(strf("%s: link lost %d cycles after the first split reached the requester, %d bytes seen", what.c_str(), wait,
                    r.device_bytes));
    } else {
      sim.step(300);
    }
    sim.macs[target]->drop_link(600);
    bench.wait_all_ended(what);

    target_back(sim, bench, target, what + ": port 3");
    if (sim.full_build)
      sim.run_until([&] { return sim.cycle >= sim.mem->hold_aw_until; }, hold_b + 1000, what + ": AW hold to end");
    sim.step(500);
    if (r.ends == 1 && r.block_cpls) by_block++;
    if (r.ends == 1 && !r.block_cpls) by_device++;
    if (sim.full_build)
      sim.check(r.device_bytes == 64 && r.block_cpls == 1 && r.ends == 1,
                strf("%s: %s, expected the first split's 64 bytes and one UR Cpl from the block", what.c_str(),
                     r.seen.empty() ? "nothing seen" : r.seen.c_str()));
    regs_clear_status(sim, target);
  }
  dst.hold_acks_at = nullptr;

  bench.report("split reads", nullptr, nullptr);
  sim.note(strf("FIGURE link lost between two splits: %d of 4 reads ended by the block, %d by the device", by_block, by_device));
  end_checks(sim, bench, target, true);
}

static RegisterTest reg_p2p_cpl_loss_split("p2p_cpl_loss_split", p2p_cpl_loss_split);

// BYTES STILL OWED AFTER DELIVERED SPLITS
// Seven rounds of one peer read from port 2 to port 3, whose endpoint
// answers with the splits of the round and holds the read's Ack. The first
// splits go at once, then a host write whose AW is held 3,000 cycles, then
// the other splits without RO, which wait behind the write in port 3's
// receive buffer. Once the first splits are at the requester, port 3 is
// contained, its link disabled or lost. The block's completion must carry the
// Byte Count and Lower Address of the bytes still owed, or of the whole read
// when nothing was delivered. One read lies above 4 GB, in a prefetchable
// window of port 3 that aliases its endpoint's BAR. In the reduced build
// every read gets UR from port 2 for the whole request.

constexpr uint64_t OWED_ALIAS = 0x4100400000ull;  // prefetchable window of port 3, 1 MB

enum class OwedEvent { CONTAIN_CA, CONTAIN, DISABLE, LOSS };

struct OwedRound {
  uint64_t offset;          // from LOSS_AREA in port 3's window, or from OWED_ALIAS
  bool above_4g;
  std::vector<int> splits;  // bytes of each CplD
  int delivered;            // CplDs ahead of the host write
  OwedEvent event;
  int status, byte_count, lower;  // the block's completion
};

static void p2p_cpl_loss_owed(Sim &sim) {
  watchdog(sim, 600000);
  const int source = 2, target = 3;
  const uint64_t hold_b = 3000;
  const std::vector<OwedRound> rounds = {
      {0x1400, false, {64, 64, 64, 64}, 1, OwedEvent::CONTAIN_CA, CPL_CA, 192, 0x40},
      {0x1520, false, {32, 64, 64, 64, 32}, 2, OwedEvent::CONTAIN_CA, CPL_CA, 160, 0x00},
      {0x1600, false, {128, 64}, 1, OwedEvent::DISABLE, CPL_UR, 64, 0x00},
      {0x293E3, true, {157, 128, 128, 59}, 1, OwedEvent::LOSS, CPL_UR, 315, 0x00},
      {0x2035, false, {11, 64, 64, 61}, 1, OwedEvent::CONTAIN, CPL_UR, 189, 0x40},
      {0x3006, false, {58, 38}, 0, OwedEvent::LOSS, CPL_UR, 96, 0x06},
      {0x3100, false, {64, 64}, 0, OwedEvent::CONTAIN_CA, CPL_CA, 128, 0x00},
  };
  LossBench bench(sim, source, target);
  DpcModel dpc(sim);
  Endpoint &dst = *sim.eps[target];
  uint32_t current = 0;
  size_t round_index = 0;

  // 64-bit prefetchable window of port 3
  uint64_t alias_limit = OWED_ALIAS + 0xFFFFF;
  cfg_write(sim, sim.ref->root_bus, target, 0, 0x24,
            uint32_t(((OWED_ALIAS >> 16) & 0xFFF0) | (((alias_limit >> 16) & 0xFFF0) << 16)));
  cfg_write(sim, sim.ref->root_bus, target, 0, 0x28, uint32_t(OWED_ALIAS >> 32));
  cfg_write(sim, sim.ref->root_bus, target, 0, 0x2C, uint32_t(alias_limit >> 32));
  bench.peer->pref_base[target] = OWED_ALIAS;
  bench.peer->pref_limit[target] = alias_limit;
  bench.alias_bar(OWED_ALIAS);

  bench.respond = [&](LossRead &r, const Tlp &t) {
    const OwedRound &round = rounds[round_index];
    sim.mem->hold_aw_until = sim.cycle + hold_b;
    uint64_t at = r.addr;
    int remaining = r.bytes;
    for (size_t i = 0; i < round.splits.size(); i++) {
      if (int(i) == round.delivered)
        dst.dma_write(host_pcie(target, 0x6000 + 0x100 * uint64_t(round_index)), random_bytes(sim, 64));
      dst.queue_tlp(bench.split(t, at, round.splits[i], remaining), 0, true);
      at += uint64_t(round.splits[i]);
      remaining -= round.splits[i];
    }
  };
  dst.hold_acks_at = [&](const Tlp &t) {
    return t.kind() == K_MRD && LossBench::key(t.requester_id, t.tag) == current;
  };

  // model told of each loss in the cycle the target's MAC goes down
  bool contained = false, cpl_ca = false;
  bool was_up = sim.macs[target]->up();
  sim.monitors.push_back([&] {
    bool up = sim.macs[target]->up();
    if (was_up && !up) {
      bench.peer->target_down(target, contained, cpl_ca);
      bench.mark_event();
    }
    was_up = up;
  });

  const char *event_names[] = {"containment with CPL_CA", "containment", "Link Disable", "link loss"};
  int matched = 0;
  for (round_index = 0; round_index < rounds.size(); round_index++) {
    const OwedRound &round = rounds[round_index];
    std::string what = strf("round %zu (%s)", round_index, event_names[int(round.event)]);
    int bytes = 0, delivered_bytes = 0;
    for (size_t i = 0; i < round.splits.size(); i++) {
      bytes += round.splits[i];
      if (int(i) < round.delivered) delivered_bytes += round.splits[i];
    }
    contained = round.event == OwedEvent::CONTAIN_CA || round.event == OwedEvent::CONTAIN;
    cpl_ca = round.event == OwedEvent::CONTAIN_CA;
    if (contained) dpc.set_ctl(target, TDY_RC_DPC_TRIGGER_FATAL, cpl_ca);
    bench.expect_block_answer(cpl_ca ? CPL_CA : CPL_UR);

    uint64_t addr = round.above_4g ? OWED_ALIAS + round.offset : port_mem_base(target) + LOSS_AREA + round.offset;
    uint64_t aw_held = sim.mem->aw_held_cycles;
    current = bench.send(addr, bytes);
    LossRead &r = bench.reads[current];

    // The event waits for the host write's AW at the managers, because a
    // containment discards a write that is still in the receive buffer and
    // the inbound model would wait for it forever.
    if (sim.full_build) {
      int wait = int(sim.rand_range(20, 200));
      sim.run_until([&] { return r.splits_sent == int(round.splits.size()) && r.device_bytes >= delivered_bytes &&
                                 sim.mem->aw_held_cycles > aw_held; },
                    20000, what + ": first splits at the requester and the host write's AW held");
      sim.step(wait);
      sim.check(sim.cycle < sim.mem->hold_aw_until, what + ": the AW hold ended before the event");
      sim.check(r.device_bytes == delivered_bytes && !r.ends,
                strf("%s: %d bytes at the requester before the event, expected %d", what.c_str(), r.device_bytes, delivered_bytes));
      sim.note(strf("%s: %s %d cycles after the first splits reached the requester, %d of %d bytes seen", what.c_str(),
                    event_names[int(round.event)], wait, r.device_bytes, bytes));
    } else {
      sim.step(300);
    }

    // the event, and port 3 back in service
    if (contained) {
      uint64_t trigger = sim.cycle;
      dpc.sw_trigger(target);
      sim.ref->contained[target] = true;
      sim.run_until([&] { return !sim.macs[target]->up(); }, 2000, what + ": port 3's link down at containment");
      bench.wait_all_ended(what);
      dpc.wait_not_busy(target, LOSS_SETTLE);
      sim.check(dpc.release(target), what + ": port 3 BUSY at the release");
      sim.ref->contained[target] = false;
      dpc.set_ctl(target, TDY_RC_DPC_TRIGGER_OFF);
      sim.note(strf("%s: released %llu cycles after the trigger", what.c_str(), (unsigned long long)(sim.cycle - trigger)));
    } else if (round.event == OwedEvent::DISABLE) {
      cfg_write(sim, sim.ref->root_bus, target, 0, CFG_LINK_CONTROL, LINK_CONTROL_DISABLE, 0x1);
      sim.run_until([&] { return !sim.macs[target]->up(); }, 2000, what + ": port 3's link down after Link Disable");
      bench.wait_all_ended(what);
      sim.step(1000);
      cfg_write(sim, sim.ref->root_bus, target, 0, CFG_LINK_CONTROL, 0, 0x1);
    } else {
      sim.macs[target]->drop_link(600);
      bench.wait_all_ended(what);
    }
    target_back(sim, bench, target, what + ": port 3");
    if (sim.full_build)
      sim.run_until([&] { return sim.cycle >= sim.mem->hold_aw_until; }, hold_b + 1000, what + ": AW hold to end");
    sim.step(500);

    // the block's completion against the round's table
    int status = sim.full_build ? round.status : CPL_UR;
    int byte_count = sim.full_build ? round.byte_count : bytes;
    int lower = sim.full_build ? round.lower : int(addr & 0x7F);
    bool as_expected = r.ends == 1 && r.block_cpls == 1 && r.device_bytes == (sim.full_build ? delivered_bytes : 0) &&
                       r.block_status == status && r.block_byte_count == byte_count && r.block_lower == lower;
    sim.check(as_expected, strf("%s: %s, expected %d bytes of data and one Cpl status %d bc %d la %02x from %s", what.c_str(),
                                r.seen.empty() ? "nothing seen" : r.seen.c_str(), sim.full_build ? delivered_bytes : 0, status,
                                byte_count, lower, sim.full_build ? "the block" : "port 2"));
    matched += as_expected;
    regs_clear_status(sim, target);
  }
  dst.hold_acks_at = nullptr;

  bench.report("owed reads", nullptr, nullptr);
  sim.note(strf("FIGURE block completions after delivered splits: %d of %zu rounds with the expected Byte Count and Lower "
                "Address", matched, rounds.size()));
  end_checks(sim, bench, target, true);
}

static RegisterTest reg_p2p_cpl_loss_owed("p2p_cpl_loss_owed", p2p_cpl_loss_owed);

// REQUESTER HELD BY ITS PARTNER'S COMPLETION CREDITS
// The partner advertises one completion header and 256 bytes. Its last
// UpdateFC leaves room for exactly one completion, so a 64-byte host read
// takes that room and every later completion waits in the port's queue.

constexpr FcCredits HELD_CPL_CREDITS = {1, 16};
constexpr uint32_t STALL_US = 2;  // 640 to 960 cycles

static void stop_completion_credits(Sim &sim, int port, uint64_t offset) {
  Endpoint &ep = *sim.eps[port];
  sim.step(400);
  ep.return_credits = false;
  int open = ep.dma_reads_open();
  if (ep.dma_read(host_pcie(port, offset), 64) < 0) fail("no free tag for a host read");
  sim.run_until([&] { return ep.dma_reads_open() == open; }, 4000,
                strf("port %d: host read that takes the last completion credit", port));
}

static uint64_t wait_tx_stall(Sim &sim, int port, uint64_t timeout, const std::string &what) {
  uint64_t start = sim.cycle;
  while (!(regs_unc_status(sim, port) & TDY_RC_UNC_TX_STALL)) {
    if (sim.cycle - start > timeout) fail(strf("%s: no transmit stall of port %d within %llu cycles", what.c_str(), port,
                                               (unsigned long long)timeout));
    sim.step(16);
  }
  return sim.cycle;
}

// PEER COMPLETION FLUSHED AT THE REQUESTER, THEN THE COMPLETER'S LINK LOST
// 4 rounds: port 0's endpoint sends a 64-byte peer read to port 2, whose
// endpoint answers at once with one CplD and holds the read's Ack. Port 0's
// partner returns no completion credits and port 0's stall limit is 2 us, so
// the CplD waits at the head of port 0's completion queue until the stall
// flush discards it. Credits then return, and 20 to 409 cycles after the
// stall port 2's link is lost. The device's data never reached the requester
// and the read had no Ack, so it must end with one UR Cpl from the block. In
// the reduced build no credit is held and every read gets UR from port 0.

static void p2p_cpl_loss_stall(Sim &sim) {
  watchdog(sim, 300000);
  const int source = 0, target = 2;
  Endpoint &src = *sim.eps[source];
  src.finite_cpl_credits = true;
  src.advertise[FC_CPL] = HELD_CPL_CREDITS;
  LossBench bench(sim, source, target);
  Endpoint &dst = *sim.eps[target];
  uint32_t current = 0;
  bench.respond = [&](LossRead &r, const Tlp &t) { dst.queue_tlp(bench.split(t, r.addr, r.bytes, r.bytes), 0, true); };
  dst.hold_acks_at = [&](const Tlp &t) {
    return t.kind() == K_MRD && LossBench::key(t.requester_id, t.tag) == current;
  };
  tell_model_at_loss(sim, bench, target, false, false);

  const int waits[] = {20, 100, 200, 400};
  uint64_t base = port_mem_base(target) + LOSS_AREA;
  int by_block = 0;
  for (int round_index = 0; round_index < 4; round_index++) {
    std::string what = strf("round %d", round_index);
    int wait = waits[round_index] + int(sim.rand_range(0, 9));
    if (sim.full_build) stop_completion_credits(sim, source, 0x5000 + 0x100 * uint64_t(round_index));
    regs_set_tx_stall(sim, source, STALL_US);
    current = bench.send(base + 0x40 * uint64_t(round_index), 64);
    LossRead &r = bench.reads[current];

    if (sim.full_build) {
      uint64_t stall = wait_tx_stall(sim, source, 6000, what);
      sim.check(r.splits_sent == 1 && !r.device_bytes && !r.ends,
                strf("%s: at the stall %d CplD sent by the device, %d bytes at the requester, expected one and none", what.c_str(),
                     r.splits_sent, r.device_bytes));
      uint32_t unc = regs_unc_status(sim, source);
      sim.check(unc == TDY_RC_UNC_TX_STALL, strf("%s: port %d UNC_STATUS %08x after the stall", what.c_str(), source, unc));
      regs_clear_status(sim, source);
      sim.check(sim.macs[source]->up() && block_dl_active(sim, source), strf("%s: port %d's link went down at the stall", what.c_str(), source));
      src.return_credits = true;
      sim.note(strf("%s: port %d stalled %llu cycles after the CplD left port %d's endpoint", what.c_str(), source,
                    (unsigned long long)(stall - bench.last_cpl_sent), target));
    } else {
      sim.step(300);
    }
    regs_set_tx_stall(sim, source, TDY_RC_PORT_TX_STALL_RESET);
    sim.step(wait);
    if (sim.full_build) sim.check(dst.ack_hold_seq >= 0, what + ": port 2's endpoint holds no Ack");
    sim.note(strf("%s: port %d's link lost %d cycles after the stall", what.c_str(), target, wait));
    uint64_t lost = sim.cycle;
    sim.macs[target]->drop_link(600);
    bench.wait_all_ended(what);

    target_back(sim, bench, target, what + ": port 2");
    sim.step(500);
    if (r.ends)
      sim.check(r.ends == 1 && r.block_cpls == 1 && !r.device_bytes,
                strf("%s: %s, expected one UR Cpl from the block", what.c_str(), r.seen.c_str()));
    if (r.ends == 1 && r.block_cpls) by_block++;
    if (r.ends) sim.note(strf("%s: read ended %llu cycles after the link loss", what.c_str(), (unsigned long long)(r.ended - lost)));
    regs_clear_status(sim, target);
  }
  dst.hold_acks_at = nullptr;

  bench.report("stall flushed reads", nullptr, nullptr);
  sim.note(strf("FIGURE peer completion flushed by a stall of the requester's port: %d of 4 reads ended by the block", by_block));
  end_checks(sim, bench, target, false);
}

static RegisterTest reg_p2p_cpl_loss_stall("p2p_cpl_loss_stall", p2p_cpl_loss_stall);

// CONTAINED COMPLETER BESIDE A REQUESTER PORT THAT TAKES NOTHING
// 3 rounds. Port 1's partner returns no completion credits and port 1 has no
// stall limit. Completions of host reads of port 1's endpoint fill 13, 14 and
// 15 of the 16 lines of its completion queue, one count per round, so that a
// later completion of four lines stops part way, with one of its lines in
// front of the queue. Port 3's endpoint sends two 64-byte peer reads to port
// 2, whose endpoint holds them, then port 1's endpoint sends a 256-byte peer
// read to port 2, answered at once with one CplD. Port 2's endpoint sends no
// Ack. Software then contains port 2 with CPL_CA set. While port 1 still
// takes nothing, port 3's reads must each end with one CA Cpl from the block
// within 4,000 cycles of the trigger. BUSY must clear within the same bound
// unless port 1's read ends with a Cpl of the block, which BUSY waits for.
// Credits then return, port 2 is released and trains, and a new read of port
// 3 must get the device's data. In the reduced build the peer reads get UR
// from their own ports.

static void p2p_cpl_loss_no_credit(Sim &sim) {
  watchdog(sim, 400000);
  const int source = 3, target = 2, held_port = 1;
  Endpoint &held = *sim.eps[held_port];
  held.finite_cpl_credits = true;
  held.advertise[FC_CPL] = HELD_CPL_CREDITS;
  LossBench bench(sim, source, target);
  DpcModel dpc(sim);
  Endpoint &dst = *sim.eps[target];
  bench.expect_block_answer(CPL_CA);
  bool answering = false;
  int at_device = 0;
  bench.respond = [&](LossRead &r, const Tlp &t) {
    at_device++;
    if (answering) dst.queue_tlp(bench.split(t, r.addr, r.bytes, r.bytes), 0, true);
  };

  // port 1's read, answered in one CplD
  uint32_t held_read = ~0u;
  uint64_t held_cpl_queued = 0;
  auto bench_read = dst.on_memory_read;
  dst.on_memory_read = [&, bench_read](const Tlp &t) {
    if (LossBench::key(t.requester_id, t.tag) != held_read) return bench_read(t);
    dst.queue_tlp(bench.split(t, t.addr, 256, 256), 0, true);
    held_cpl_queued = sim.cycle;
    return false;
  };
  uint64_t held_ended = 0;
  bool held_by_block = false;
  auto prior_completion = held.on_completion;
  held.on_completion = [&, prior_completion](int port, const Tlp &c) {
    if (LossBench::key(c.requester_id, c.tag) == held_read) {
      held_by_block = c.completer_id == bench.peer->root_id(target);
      held_ended = sim.cycle;
    }
    prior_completion(port, c);
  };
  tell_model_at_loss(sim, bench, target, true, true);
  regs_set_tx_stall(sim, held_port, 0);

  const int filled[] = {13, 14, 15};
  uint64_t base = port_mem_base(target) + LOSS_AREA;
  int late_rounds = 0, busy_rounds = 0;
  for (int round_index = 0; round_index < 3; round_index++) {
    std::string what = strf("round %d", round_index);
    uint64_t area = 0x10000 * uint64_t(round_index);
    dst.send_acks = false;
    dpc.set_ctl(target, TDY_RC_DPC_TRIGGER_FATAL, true);

    // fill port 1's completion queue
    stop_completion_credits(sim, held_port, area);
    uint64_t taken = held.tlps_in;
    for (int i = 0; i < 3; i++)
      if (held.dma_read(host_pcie(held_port, area + 0x1000 + 0x100 * uint64_t(i)), 256) < 0) fail("no free tag for a host read");
    if (held.dma_read(host_pcie(held_port, area + 0x2000), 64 * (filled[round_index] - 12)) < 0) fail("no free tag for a host read");
    sim.step(1500);

    // port 3's reads held by the device, then port 1's read
    at_device = 0;
    std::vector<uint32_t> open;
    for (int i = 0; i < 2; i++) {
      open.push_back(bench.send(base + area + 0x40 * uint64_t(i), 64));
      sim.step(sim.rand_range(0, 12));
    }
    sim.run_until([&] { return !sim.full_build || at_device == 2; }, 20000, what + ": port 3's reads at port 2's endpoint");
    held_cpl_queued = held_ended = 0;
    held_by_block = false;
    int tag = held.dma_read(base + area + 0x800, 256);
    if (tag < 0) fail("no free tag for a peer read");
    held_read = LossBench::key(held.dma_requester_id(DmaAttr()), uint16_t(tag));
    sim.run_until([&] { return !sim.full_build || held_cpl_queued; }, 20000, what + ": port 1's read at port 2's endpoint");
    sim.step(400);

    uint64_t trigger = sim.cycle;
    if (sim.full_build)
      sim.note(strf("%s: %d of 16 lines filled, port 2 contained %llu cycles after its endpoint answered port 1's read",
                    what.c_str(), filled[round_index], (unsigned long long)(trigger - held_cpl_queued)));
    dpc.sw_trigger(target);
    sim.ref->contained[target] = true;
    sim.run_until([&] { return !sim.macs[target]->up(); }, 2000, what + ": port 2's link down at containment");
    bench.wait_all_ended(what);
    bool busy = true;
    while ((busy = dpc.read_status(target) & TDY_RC_PORT_DPC_STATUS_BUSY_MASK) && sim.cycle < trigger + DRAIN_BOUND) sim.step(8);
    uint64_t busy_clear = busy ? 0 : sim.cycle;
    sim.check(held.tlps_in == taken,
              strf("%s: port 1's endpoint received %llu TLPs while its credits were held", what.c_str(),
                   (unsigned long long)(held.tlps_in - taken)));

    // credits back
    uint64_t returned = sim.cycle;
    held.return_credits = true;
    auto ended = [&] {
      for (uint32_t k : open)
        if (!bench.reads[k].ends) return false;
      return true;
    };
    bool late = !ended();
    sim.run_until(ended, LOSS_SETTLE, what + ": port 3's reads after port 1's credits returned");
    if (busy) {
      dpc.wait_not_busy(target, LOSS_SETTLE);
      busy_clear = sim.cycle;
    }

    // BUSY may wait only for a completion of the block owed to port 1
    sim.run_until([&] { return held_ended != 0; }, LOSS_SETTLE, what + ": port 1's read after its credits returned");
    if (sim.full_build && held_by_block)
      sim.note(strf("%s: port 1's read ended with the block's Cpl, which waited %llu cycles at port 1", what.c_str(),
                    (unsigned long long)(held_ended - trigger)));
    else
      sim.check(!busy, strf("%s: port 2 BUSY still set %llu cycles after the trigger, with no completion of the block owed to port 1",
                            what.c_str(), (unsigned long long)DRAIN_BOUND));
    uint64_t last_end = 0;
    for (uint32_t k : open) last_end = std::max(last_end, bench.reads[k].ended);
    sim.note(strf("%s: port 3's reads ended %llu cycles after the trigger (%llu after the credits returned), BUSY clear after %llu",
                  what.c_str(), (unsigned long long)(last_end > trigger ? last_end - trigger : 0),
                  (unsigned long long)(last_end > returned ? last_end - returned : 0), (unsigned long long)(busy_clear - trigger)));
    late_rounds += late;
    busy_rounds += busy;

    sim.check(dpc.release(target), strf("%s: port 2 BUSY at the release", what.c_str()));
    sim.ref->contained[target] = false;
    dpc.set_ctl(target, TDY_RC_DPC_TRIGGER_OFF);
    dst.send_acks = true;
    target_back(sim, bench, target, what + ": port 2 after containment");

    // a new read after the release
    answering = true;
    uint32_t fresh = bench.send(base + area + 0x400, 64);
    bench.wait_all_ended(what + ": after the release");
    answering = false;
    const LossRead &r = bench.reads[fresh];
    bool by_device_data = r.device_bytes == 64 && !r.block_cpls;
    sim.check(r.ends == 1 && by_device_data == sim.full_build,
              strf("%s: read after the release: %s, expected %s", what.c_str(), r.seen.empty() ? "nothing" : r.seen.c_str(),
                   sim.full_build ? "the device's CplD" : "one UR Cpl from port 3"));
    wait_dma_idle(sim, LOSS_SETTLE);
    regs_clear_status(sim, target);
  }
  held_read = ~0u;
  held.on_completion = prior_completion;

  int by_device = 0, by_block = 0;
  bench.report("requester held", &by_device, &by_block);
  sim.note(strf("FIGURE contained completer beside a requester port that takes nothing: port 3's reads late in %d of 3 rounds, "
                "BUSY past 4,000 cycles in %d; %d reads by the block, %d by the device",
                late_rounds, busy_rounds, by_block, by_device));
  end_checks(sim, bench, target, true);
}

static RegisterTest reg_p2p_cpl_loss_no_credit("p2p_cpl_loss_no_credit", p2p_cpl_loss_no_credit);

}  // namespace tdy
