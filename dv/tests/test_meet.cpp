#include <algorithm>
#include <set>

#include "tb_dpc.h"
#include "tb_p2p.h"
#include "tdy_rc_regs.h"

namespace tdy {

constexpr uint64_t SETTLE = 60000;
constexpr uint64_t REGISTER_SLACK = 8;  // register stages between an AXI handshake and the unit that decides

static uint64_t meet_serial = 1ull << 50;

// A CPU WRITE AND A LATER READ OF ONE ADDRESS
// The read is submitted once the write's AW has been taken, often while its
// W beats still come. On the link the write goes first, so the reference
// model, whose shadow takes the write at its AW, expects the new data.

static void meet_cpu_wr_rd(Sim &sim) {
  setup_fabric(sim);
  sim.cpu->valid_gap = 0.3;
  std::set<uint64_t> taken;
  auto prior = sim.cpu->on_issue;
  sim.cpu->on_issue = [&taken, prior](const std::shared_ptr<AxiTxn> &txn) {
    if (txn->write) taken.insert(txn->serial);
    prior(txn);
  };
  int pairs = 0;
  for (int round = 0; round < 24; round++)
    for (int p = 0; p < NUM_PORTS; p++) {
      int beats = int(sim.rand_range(1, 4));
      uint64_t page = port_mem_base(p) + 0x20000 + 0x1000 * uint64_t(round);
      uint64_t addr = page + sim.rand_range(0, 4096 - 64 * uint64_t(beats));
      auto write = axi_write(sim, uint8_t(0x10 + p), addr, beats, 6, 0.9);
      sim.run_until([&] { return taken.count(write->serial) > 0; }, 20000, "AW of the write");
      axi_read(sim, uint8_t(0x20 + p + 4 * (round % 2)), addr, beats, 6);
      pairs++;
    }
  wait_idle(sim, SETTLE);
  sim.run_until([&] { return sim.ref->writes_drained(); }, SETTLE, "posted writes to reach the endpoints");
  sim.cpu->on_issue = prior;
  sim.note(strf("%d write and read pairs of one address checked", pairs));
}

static RegisterTest reg_meet_cpu_wr_rd("meet_cpu_wr_rd", meet_cpu_wr_rd);

// AN INBOUND WRITE AND A LATER READ OF ONE ADDRESS FROM ONE PORT
// Writes land in memory only at their B, which comes 300 to 600 cycles
// after the last W beat, while reads are answered after 20 cycles. A read
// whose AR passed the write's B would return old data, and the inbound
// model expects the data as written when the read was sent. With IDO the
// write and the read come from the same requester.

static void meet_inb_wr_rd(Sim &sim) {
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, 256, 512);
  sim.mem->visibility = Visibility::AT_B;
  sim.mem->write_latency_min = 300;
  sim.mem->write_latency_max = 600;
  sim.mem->read_latency_min = sim.mem->read_latency_max = 20;
  int pairs = 0;
  for (int round = 0; round < 24; round++)
    for (int p = 0; p < NUM_PORTS; p++) {
      Endpoint &ep = *sim.eps[p];
      DmaAttr attr;
      attr.ido = round % 3 == 1;
      attr.ro = round % 3 == 2;
      uint64_t dws = sim.rand_range(1, 64);
      uint64_t offset = 0x1000 * uint64_t(round) + 4 * sim.rand_range(0, 1024 - dws);
      ep.dma_write(host_pcie(p, offset), random_bytes(sim, size_t(4 * dws)), attr);
      if (ep.dma_read(host_pcie(p, offset), int(4 * dws), attr) < 0) fail("no free tag for the read");
      pairs++;
    }
  wait_dma_idle(sim, SETTLE);
  sim.dma->check_memory();
  for (int p = 0; p < NUM_PORTS; p++) sim.dma->check_errors(p);
  sim.note(strf("%d write and read pairs of one address, %llu bursts and %llu completions checked", pairs,
                (unsigned long long)sim.dma->bursts_checked, (unsigned long long)sim.dma->completions_checked));
}

static RegisterTest reg_meet_inb_wr_rd("meet_inb_wr_rd", meet_inb_wr_rd);

// INBOUND WRITES OF TWO PORTS TO ONE ADDRESS
// Each of two ports writes one line twice, on one manager and on two. The
// order between the ports is free, and each port's writes keep their order,
// so every byte ends as the second write of one of the two ports.

static void meet_inb_two_ports(Sim &sim) {
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, 256, 512);
  sim.mem->write_latency_min = 20;
  sim.mem->write_latency_max = 300;
  sim.mem->set_backpressure(0.6, 0.2);
  const int pairs[][2] = {{0, 1}, {2, 3}, {0, 2}, {1, 3}};
  struct Line {
    uint64_t pcie, axi;
    int a, b;
    Bytes a_last, b_last;
  };
  std::vector<Line> lines;
  for (int round = 0; round < 32; round++) {
    Line line;
    line.a = pairs[round % 4][0];
    line.b = pairs[round % 4][1];
    line.pcie = host_pcie(0, 0x800000 + 0x1000 * uint64_t(round) + 0x40 * sim.rand_range(0, 62));
    line.axi = sim.dma->expect_host(line.pcie);
    Bytes a_first = random_bytes(sim, 64), b_first = random_bytes(sim, 64);
    line.a_last = random_bytes(sim, 64);
    line.b_last = random_bytes(sim, 64);
    sim.eps[line.a]->dma_write(line.pcie, a_first);
    sim.eps[line.b]->dma_write(line.pcie, b_first);
    sim.eps[line.a]->dma_write(line.pcie, line.a_last);
    sim.eps[line.b]->dma_write(line.pcie, line.b_last);
    lines.push_back(line);
    if (round % 4 == 3) sim.step(sim.rand_range(0, 200));
  }
  wait_dma_idle(sim, SETTLE);

  int from_a = 0, from_b = 0, mixed = 0;
  for (const Line &line : lines) {
    bool all_a = true, all_b = true;
    for (int i = 0; i < 64; i++) {
      uint8_t seen = sim.mem->peek(line.axi + i);
      all_a &= seen == line.a_last[i];
      all_b &= seen == line.b_last[i];
      sim.check(seen == line.a_last[i] || seen == line.b_last[i],
                strf("line %llx from ports %d and %d: byte %d is %02x, neither port's last write (%02x, %02x)",
                     (unsigned long long)line.axi, line.a, line.b, i, seen, line.a_last[i], line.b_last[i]));
      sim.dma->image[line.axi + i] = seen;
    }
    from_a += all_a;
    from_b += all_b && !all_a;
    mixed += !all_a && !all_b;
  }
  sim.dma->check_memory();
  for (int p = 0; p < NUM_PORTS; p++) sim.dma->check_errors(p);
  sim.note(strf("%zu lines written by two ports: %d end with the first port's data, %d with the second's, %d mixed", lines.size(),
                from_a, from_b, mixed));
}

static RegisterTest reg_meet_inb_two_ports("meet_inb_two_ports", meet_inb_two_ports);

// COMMON STEPS OF THE CONTAINMENT CASES

static void contain_in_models(Sim &sim, int port) {
  sim.ref->contain_port(port, Outcome::SLVERR);
  sim.ref->contained[port] = true;
  sim.dma->forget_port(port);
  sim.dma->lenient[port] = true;
}

static void back_in_service(Sim &sim, int port, const std::string &what) {
  sim.run_until([&] { return sim.macs[port]->up(); }, 20000, what + ": link back up after the release");
  wait_link_active(sim, port, 20000);
  sim.run_until([&] { return block_dl_active(sim, port); }, 20000, what + ": block in DL_Active after the release");
  CfgResult id = cfg_read(sim, sim.ref->bridge[port].sec, 0, 0, 0);
  uint32_t want = sim.eps[port]->vendor_id | (uint32_t(sim.eps[port]->device_id) << 16);
  sim.check(id.resp == OKAY && id.data == want, strf("%s: configuration read after the release: resp %d data %08x", what.c_str(),
                                                     id.resp, id.data));
}

// A DPC TRIGGER IN THE MIDDLE OF AN OUTBOUND WRITE BURST
// Sixteen 4 KB writes to port 2 are accepted on AW at once, and their W
// beats come with gaps. The software trigger comes while a burst is half
// through its W beats. Every burst then takes all its beats and gets one B,
// OKAY or SLVERR. Bursts sent after the trigger get SLVERR, and no MemWr of
// the region reaches the endpoint once the link is back.

static void meet_dpc_out_burst(Sim &sim) {
  const int f = 2;
  DpcModel dpc(sim);
  setup_fabric(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_clear_status(sim, p);
  dpc.set_ctl(f, TDY_RC_DPC_TRIGGER_FATAL);
  sim.cpu->valid_gap = 0.5;
  const uint64_t region = 0x10000;

  // W handshakes of the port's bursts and MemWr into the region at the endpoint
  uint64_t w_taken = 0, aw_taken = 0;
  sim.monitors.push_back([&] {
    Vtdy_rc &t = *sim.top;
    if (t.i_s_wvalid && t.o_s_wready) w_taken++;
    if (t.i_s_awvalid && t.o_s_awready && t.i_s_awaddr >= port_mem_base(f) + region &&
        t.i_s_awaddr < port_mem_base(f) + region + 0x10000)
      aw_taken++;
  });
  std::vector<uint64_t> region_writes;  // cycles of MemWr into the region
  auto prior = sim.eps[f]->on_request;
  sim.eps[f]->on_request = [&, prior](int port, const Tlp &tlp) {
    uint64_t bar = sim.eps[f]->bar0();
    if (tlp.kind() == K_MWR && tlp.addr >= bar + region && tlp.addr < bar + region + 0x10000) region_writes.push_back(sim.cycle);
    if (prior) prior(port, tlp);
  };

  std::vector<int> answers(16, 0);
  std::vector<int> resps(16, -1);
  std::vector<std::shared_ptr<AxiTxn>> bursts;
  for (int i = 0; i < 16; i++) {
    auto txn = axi_write(sim, uint8_t(0x40 + i % 4), port_mem_base(f) + region + 0x1000 * uint64_t(i), 64, 6, 1.0);
    int *count = &answers[size_t(i)], *resp = &resps[size_t(i)];
    txn->done = [count, resp](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &r) {
      (*count)++;
      *resp = r.empty() ? -1 : r[0];
    };
    bursts.push_back(txn);
  }
  for (int i = 0; i < 16; i++) axi_write(sim, uint8_t(0x50 + i % 2), port_mem_base(0) + 0x30000 + 0x400 * uint64_t(i), 16, 6, 1.0);

  // Only the port's bursts carry W beats until then, 64 each: trigger in the
  // middle of the sixth.
  sim.run_until([&] { return aw_taken == 16 && w_taken >= 5 * 64 + 20; }, SETTLE, "W beats of the sixth burst under way");
  uint64_t beats_at_trigger = w_taken;
  sim.check(beats_at_trigger % 64 != 0, "the trigger did not fall inside a burst's W beats");
  dpc.sw_trigger(f);
  uint64_t trigger = sim.cycle;
  contain_in_models(sim, f);

  // later bursts to the port: SLVERR without a TLP
  auto late = axi_write(sim, 0x48, port_mem_base(f) + region + 0x20000, 4, 6, 1.0);
  sim.run_until([&] { return std::all_of(answers.begin(), answers.end(), [](int n) { return n > 0; }); }, SETTLE,
                "B of every burst of the port");
  wait_idle(sim, SETTLE);
  int okay = 0, slverr = 0;
  for (int i = 0; i < 16; i++) {
    sim.check(answers[size_t(i)] == 1, strf("burst %d: %d B responses", i, answers[size_t(i)]));
    sim.check(resps[size_t(i)] == OKAY || resps[size_t(i)] == SLVERR, strf("burst %d: BRESP %d", i, resps[size_t(i)]));
    okay += resps[size_t(i)] == OKAY;
    slverr += resps[size_t(i)] == SLVERR;
  }
  sim.check(late->resp.size() == 1 && late->resp[0] == SLVERR, "a burst after the trigger did not get SLVERR");

  // release, and nothing of the old bursts on the new link
  dpc.wait_not_busy(f, 20000);
  dpc.check_status(f, "after the trigger");
  sim.check(dpc.release(f), "BUSY at the release");
  sim.ref->contained[f] = false;
  back_in_service(sim, f, "outbound burst");
  uint64_t back = sim.cycle;
  sim.step(2000);
  size_t after = std::count_if(region_writes.begin(), region_writes.end(), [back](uint64_t c) { return c >= back; });
  size_t before_trigger = std::count_if(region_writes.begin(), region_writes.end(), [trigger](uint64_t c) { return c < trigger; });
  sim.check(after == 0, strf("%zu MemWr of the bursts from before the trigger reached the endpoint on the new link", after));
  sim.check(before_trigger > 0, "no MemWr of the bursts reached the endpoint before the trigger");
  sim.eps[f]->on_request = prior;
  sim.monitors.clear();
  sim.note(strf("trigger after %llu W beats: %d bursts answered OKAY, %d SLVERR; %zu MemWr of the region reached the endpoint",
                (unsigned long long)beats_at_trigger, okay, slverr, region_writes.size()));
}

static RegisterTest reg_meet_dpc_out_burst("meet_dpc_out_burst", meet_dpc_out_burst);

// A RELEASE WHILE THE CPU SENDS NEW REQUESTS
// One-line reads go to the contained port every six cycles, from before the
// release until well after the link is back. Memory UR answers OKAY with all
// ones here, so the three answers differ on AXI: SLVERR while contained, all
// ones while the port is down, the endpoint's data from DL_Active on. Each
// read gets exactly one answer, the answers never go back to an earlier
// kind in AR order, and each kind holds where the port's state leaves no
// choice.

static void meet_release(Sim &sim) {
  const int f = 1;
  DpcModel dpc(sim);
  setup_fabric(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_clear_status(sim, p);
  regs_set_ur_modes(sim, false, false);
  sim.cpu->valid_gap = 0;
  sim.cpu->r_backpressure = 0;
  dpc.set_ctl(f, TDY_RC_DPC_TRIGGER_FATAL);
  dpc.sw_trigger(f);
  contain_in_models(sim, f);
  dpc.wait_not_busy(f, 20000);

  enum Kind { CONTAINED = 0, DOWN = 1, SERVED = 2 };
  struct Probe {
    std::shared_ptr<AxiTxn> txn;
    uint64_t taken = 0;
    int answers = 0;
    int kind = -1;
  };
  std::vector<std::unique_ptr<Probe>> probes;
  std::map<uint64_t, Probe *> by_serial;
  auto prior = sim.cpu->on_issue;
  sim.cpu->on_issue = [&by_serial, prior, &sim](const std::shared_ptr<AxiTxn> &txn) {
    auto it = by_serial.find(txn->serial);
    if (it != by_serial.end()) it->second->taken = sim.cycle;
    prior(txn);
  };
  Endpoint &ep = *sim.eps[f];
  const uint64_t area = 0xC0000;
  bool feeding = true;
  uint64_t count = 0;
  auto classify = [&ep, area](Probe *probe, const AxiTxn &txn, const std::vector<int> &resp) {
    probe->answers++;
    if (resp.size() != 1 || txn.rdata.size() != 1) return;
    if (resp[0] == SLVERR) {
      probe->kind = CONTAINED;
      return;
    }
    if (resp[0] != OKAY) return;
    int lane = int(txn.addr % AXI_BYTES);
    bool ones = true, data = true;
    for (int i = lane; i < AXI_BYTES; i++) {
      ones &= txn.rdata[0][i] == 0xFF;
      data &= txn.rdata[0][i] == ep.memory[txn.addr - ep.bar0() - lane + i];
    }
    if (data)
      probe->kind = SERVED;
    else if (ones)
      probe->kind = DOWN;
  };
  sim.monitors.push_back([&] {
    if (!feeding || sim.cycle % 6) return;
    auto txn = std::make_shared<AxiTxn>();
    txn->id = uint8_t(0x60 + count % 8);
    txn->addr = port_mem_base(f) + area + 0x40 * (count % 1024);
    txn->size = 6;
    txn->serial = meet_serial++;
    txn->forced = int(Outcome::BY_TEST);
    probes.emplace_back(new Probe{txn});
    Probe *probe = probes.back().get();
    by_serial[txn->serial] = probe;
    txn->done = [probe, classify](const AxiTxn &t, const std::vector<Bytes> &, const std::vector<int> &resp) {
      classify(probe, t, resp);
    };
    sim.cpu->submit(txn);
    count++;
  });

  sim.step(300);
  uint64_t release_start = sim.cycle;
  sim.check(dpc.release(f), "BUSY at the release");
  uint64_t released = sim.cycle;  // the cycle after the APB transfer completed
  sim.ref->contained[f] = false;
  sim.run_until([&] { return sim.macs[f]->up(); }, 20000, "link back up after the release");
  uint64_t link_up = sim.cycle;
  sim.run_until([&] { return block_dl_active(sim, f); }, 20000, "block in DL_Active after the release");
  uint64_t dl_active = sim.cycle;
  sim.step(600);
  feeding = false;
  wait_idle(sim, SETTLE);
  sim.cpu->on_issue = prior;

  // answers against the AR handshake
  std::vector<Probe *> order;
  for (auto &probe : probes) order.push_back(probe.get());
  std::sort(order.begin(), order.end(), [](const Probe *a, const Probe *b) { return a->taken < b->taken; });
  int seen[3] = {}, highest = CONTAINED;
  for (Probe *probe : order) {
    std::string what = strf("read at %llx taken at %llu", (unsigned long long)probe->txn->addr, (unsigned long long)probe->taken);
    sim.check(probe->answers == 1, strf("%s: %d answers", what.c_str(), probe->answers));
    if (probe->kind < 0) {
      sim.check(false, what + ": answer is neither SLVERR, all ones nor the endpoint's data");
      continue;
    }
    seen[probe->kind]++;
    sim.check(probe->kind >= highest, strf("%s: answer kind %d after kind %d", what.c_str(), probe->kind, highest));
    highest = std::max(highest, probe->kind);
    if (probe->taken < release_start) sim.check(probe->kind == CONTAINED, what + ": before the release, expected SLVERR");
    if (probe->taken > released + REGISTER_SLACK)
      sim.check(probe->kind != CONTAINED, what + ": SLVERR after the release had taken effect");
    if (probe->taken > released + REGISTER_SLACK && probe->taken < link_up)
      sim.check(probe->kind == DOWN, what + ": expected the UR answer while the link is down");
    if (probe->taken > dl_active + REGISTER_SLACK) sim.check(probe->kind == SERVED, what + ": expected data after DL_Active");
  }
  sim.check(seen[CONTAINED] > 0 && seen[DOWN] > 0 && seen[SERVED] > 0,
            strf("answers %d SLVERR, %d UR, %d data: every kind must occur", seen[CONTAINED], seen[DOWN], seen[SERVED]));
  sim.note(strf("%zu reads: %d SLVERR, %d UR, %d data; release at %llu, link up at %llu, DL_Active seen at %llu", probes.size(),
                seen[CONTAINED], seen[DOWN], seen[SERVED], (unsigned long long)released, (unsigned long long)link_up,
                (unsigned long long)dl_active));
  sim.monitors.clear();
}

static RegisterTest reg_meet_release("meet_release", meet_release);

// PEER BENCH WITHOUT A SWITCH

// UNC_STATUS, FIRST_ERR and the header log, against the inbound model
static void check_unc(Sim &sim, int port) {
  uint32_t unc = regs_unc_status(sim, port);
  uint32_t want = sim.dma->unc_expected[port];
  const Bytes &header = sim.dma->first_header[port];
  sim.check(unc == want, strf("port %d: UNC_STATUS %08x, expected %08x", port, unc, want));
  if (unc == want && want && !header.empty()) regs_check_first_error(sim, port, sim.dma->first_error[port], header);
}

static std::unique_ptr<PeerModel> peer_setup(Sim &sim) {
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, 256);
  for (int p = 0; p < NUM_PORTS; p++) sim.eps[p]->completion_id = sim.ref->bridge[p].sec << 8;
  std::unique_ptr<PeerModel> peer(new PeerModel(sim));
  // Each source draws tags from its own quarter, as in the peer tests.
  for (int p = 0; p < NUM_PORTS; p++)
    for (int tag = 0; tag < 256; tag++)
      if (tag / 64 != p) sim.eps[p]->dma_tag_busy[tag] = true;
  return peer;
}

// A PEER WRITE AND A HOST WRITE TO ONE TARGET
// The endpoint of port 0 writes a line of port 1's endpoint twice as a peer,
// and the CPU writes the same line twice, with a varying delay between them.
// The order in the target's P queue is free, each TLP arrives whole, and
// each source keeps its order, so the line ends as one source's second write.

static void meet_peer_cpu(Sim &sim) {
  std::unique_ptr<PeerModel> peer = peer_setup(sim);
  const int source = 0, target = 1;
  Endpoint &ep = *sim.eps[target];
  struct Line {
    uint64_t offset;
    Bytes peer_last, cpu_last;
  };
  std::vector<Line> lines;
  for (int round = 0; round < 24; round++) {
    Line line;
    line.offset = 0x70000 + 0x100 * uint64_t(round);
    Bytes peer_first = random_bytes(sim, 64);
    line.peer_last = random_bytes(sim, 64);
    DmaAttr attr;
    attr.ro = round % 2;
    sim.eps[source]->dma_write(port_mem_base(target) + line.offset, peer_first, attr);
    sim.eps[source]->dma_write(port_mem_base(target) + line.offset, line.peer_last, attr);
    sim.step(sim.rand_range(0, 120));
    axi_write(sim, 0x70, port_mem_base(target) + line.offset, 1, 6, 1.0);
    auto second = axi_write(sim, 0x70, port_mem_base(target) + line.offset, 1, 6, 1.0);
    line.cpu_last = second->wdata[0];
    lines.push_back(line);
    sim.step(sim.rand_range(100, 400));
  }
  wait_idle(sim, SETTLE);
  sim.run_until([&] { return sim.ref->writes_drained(); }, SETTLE, "CPU writes to reach the target");
  peer->wait_idle(SETTLE);
  wait_dma_idle(sim, SETTLE);
  peer->check_end();

  int from_peer = 0, from_cpu = 0;
  for (const Line &line : lines) {
    const uint8_t *seen = ep.memory.data() + line.offset;
    bool is_peer = std::equal(line.peer_last.begin(), line.peer_last.end(), seen);
    bool is_cpu = std::equal(line.cpu_last.begin(), line.cpu_last.end(), seen);
    from_peer += is_peer;
    from_cpu += is_cpu && !is_peer;
    if (!sim.full_build) continue;
    sim.check(is_peer || is_cpu, strf("target line %llx is neither the peer's nor the CPU's last write", (unsigned long long)line.offset));
  }
  if (!sim.full_build) sim.check(from_cpu == int(lines.size()), "reduced build: a peer write reached the target");
  for (int p = 0; p < NUM_PORTS; p++) check_unc(sim, p);
  sim.note(strf("%zu lines: %d end with the peer's data, %d with the CPU's; %s", lines.size(), from_peer, from_cpu,
                peer->summary().c_str()));
}

static RegisterTest reg_meet_peer_cpu("meet_peer_cpu", meet_peer_cpu);

// A COMPLETION FOR A PEER READ AND ITS TARGET'S LINK LOSS
// The target's endpoint never answers reads of one region. Four peer reads
// of it are acknowledged by the endpoint, then it stops sending Acks and four
// more arrive unacknowledged, and the link drops. Each read the partner had
// not acknowledged is owed exactly one UR completion from the block, with the
// target port as completer. The acknowledged ones are the device's, so the
// block must not answer them.

static void meet_peer_ack(Sim &sim) {
  std::unique_ptr<PeerModel> peer = peer_setup(sim);
  peer->answer_unacked = true;
  const int source = 0, target = 2;
  Endpoint &ep = *sim.eps[target];
  const uint64_t area = 0x90000;
  ep.regions = {{area, area + 0x10000, Behaviour::DROP, 0}};
  auto send_reads = [&](int first, int count) {
    for (int i = first; i < first + count; i++)
      if (sim.eps[source]->dma_read(port_mem_base(target) + area + 0x100 * uint64_t(i), 64) < 0) fail("no free tag for a peer read");
  };

  if (!sim.full_build) {
    send_reads(0, 8);
    peer->wait_idle(SETTLE);
    wait_dma_idle(sim, SETTLE);
    for (int p = 0; p < NUM_PORTS; p++) check_unc(sim, p);
    peer->check_end();
    sim.note(peer->summary());
    return;
  }

  // acknowledged reads
  uint64_t arrived = ep.tlps_in;
  send_reads(0, 4);
  sim.run_until([&] { return ep.tlps_in >= arrived + 4; }, 20000, "first peer reads at the target");
  sim.step(300);

  // unacknowledged reads
  ep.send_acks = false;
  arrived = ep.tlps_in;
  send_reads(4, 4);
  sim.run_until([&] { return ep.tlps_in >= arrived + 4; }, 20000, "second peer reads at the target");
  sim.step(40);
  uint64_t refused = peer->reads_refused;
  sim.macs[target]->drop_link(3000);
  peer->target_down(target, false, false);
  uint64_t dropped = sim.cycle;
  peer->wait_idle(20000);
  sim.note(strf("%llu peer reads answered by the block within %llu cycles of the link loss",
                (unsigned long long)(peer->reads_refused - refused), (unsigned long long)(sim.cycle - dropped)));
  sim.check(peer->reads_refused - refused == 4,
            strf("%llu completions from the block for the 4 unacknowledged reads", (unsigned long long)(peer->reads_refused - refused)));

  ep.send_acks = true;
  ep.regions.clear();
  sim.run_until([&] { return sim.macs[target]->up() && ep.dl_state == 3; }, 40000, "target link back");
  sim.run_until([&] { return block_dl_active(sim, target); }, 20000, "target in DL_Active");
  sim.step(300);
  uint64_t vanished = peer->reads_vanished;
  peer->target_up(target);
  sim.check(peer->reads_vanished - vanished == 4,
            strf("%llu acknowledged reads left to the device, expected 4", (unsigned long long)(peer->reads_vanished - vanished)));
  wait_dma_idle(sim, SETTLE);

  // The slot stays present, so the loss is a surprise down, which logs its
  // pointer with no header, so every log word reads zero. Nothing else is
  // logged on any port.
  uint32_t unc = regs_unc_status(sim, target);
  sim.check(unc == TDY_RC_UNC_SURPRISE_DOWN, strf("port %d: UNC_STATUS %08x after the link loss, expected SURPRISE_DOWN only", target, unc));
  regs_check_first_error(sim, target, TDY_RC_UNC_SURPRISE_DOWN_SHIFT, Bytes(16, 0));
  for (int p = 0; p < NUM_PORTS; p++)
    if (p != target) check_unc(sim, p);
  peer->check_end();
  sim.note(peer->summary());
}

static RegisterTest reg_meet_peer_ack("meet_peer_ack", meet_peer_ack);

}  // namespace tdy
