#include "tb_dpc.h"
#include "tb_p2p.h"
#include "tdy_rc_regs.h"

namespace tdy {

constexpr uint64_t PEER_AREA = 0x80000;  // BAR offset of the peer reads in p2p_rd_linkdown
constexpr uint64_t PEER_SETTLE = 60000;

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

  // the two sources draw tags from separate ranges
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

    peer.wait_idle(PEER_SETTLE);
    sim.step(3000);
    ep.hold_np_credits = false;
    ep.send_acks = true;
    if (run.contain) {
      dpc.wait_not_busy(target, PEER_SETTLE);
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
  peer.wait_idle(PEER_SETTLE);
  wait_dma_idle(sim, PEER_SETTLE);
  peer.check_end();
  sim.note(strf("%llu reads queued, %llu sent without an Ack and %llu acknowledged at the events; %llu answered by the "
                "root complex, %llu by the target",
                (unsigned long long)queued_total, (unsigned long long)unacked_total, (unsigned long long)acked_total,
                (unsigned long long)refused_total, (unsigned long long)real_total));
  sim.note(peer.summary());
}

static RegisterTest reg_p2p_rd_linkdown("p2p_rd_linkdown", p2p_rd_linkdown);

static std::unique_ptr<PeerModel> peer_bench(Sim &sim) {
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, 256);
  for (int p = 0; p < NUM_PORTS; p++) sim.eps[p]->completion_id = sim.ref->bridge[p].sec << 8;
  std::unique_ptr<PeerModel> peer(new PeerModel(sim));
  // every source draws its tags from its own quarter
  for (int p = 0; p < NUM_PORTS; p++)
    for (int tag = 0; tag < 256; tag++)
      if (tag / 64 != p) sim.eps[p]->dma_tag_busy[tag] = true;
  return peer;
}

static void check_status_clear(Sim &sim, int port, uint32_t unc_allowed, const std::string &when) {
  uint32_t unc = regs_unc_status(sim, port), cor = regs_cor_status(sim, port);
  sim.check((unc & ~unc_allowed) == sim.dma->unc_expected[port],
            strf("port %d %s: UNC_STATUS %08x, expected %08x", port, when.c_str(), unc, sim.dma->unc_expected[port]));
  sim.check(cor == 0, strf("port %d %s: COR_STATUS %08x", port, when.c_str(), cor));
}

// Peer reads in the reduced build are outside every window: each gets one UR
// completion and logs UNC_UR at its port.
static void peer_reads_reduced(Sim &sim, PeerModel &peer, int source, int target, int count) {
  for (int i = 0; i < count; i++)
    if (sim.eps[source]->dma_read(port_mem_base(target) + 0x40000 + 0x200 * uint64_t(i), 512) < 0) fail("no free tag");
  peer.wait_idle(PEER_SETTLE);
  wait_dma_idle(sim, PEER_SETTLE);
  for (int p = 0; p < NUM_PORTS; p++) check_status_clear(sim, p, 0, "after the peer reads");
  peer.check_end();
  sim.note(peer.summary());
}

// PEER LINK LOSS HELPERS

// Completion watch and Ack hold at the target. The hooks keep references to
// tag and completion_sent until the caller puts back the returned on_sent and
// clears hold_acks_at.
static std::function<void(int, const Bytes &)> watch_peer_completion(Sim &sim, Endpoint &ep, uint16_t requester, const int &tag,
                                                                      uint64_t &completion_sent) {
  auto prior_sent = ep.on_sent;
  ep.on_sent = [&sim, &tag, &completion_sent, prior_sent, requester](int port, const Bytes &bytes) {
    prior_sent(port, bytes);
    Tlp t = Tlp::unpack(bytes, false);
    if (t.kind() == K_CPLD && t.requester_id == requester && t.tag == tag && !completion_sent) completion_sent = sim.cycle;
  };
  ep.hold_acks_at = [&tag, requester](const Tlp &t) { return t.kind() == K_MRD && t.requester_id == requester && t.tag == tag; };
  return prior_sent;
}

// Target recovery and status checks. A nonzero hold_b waits for the running
// B hold, at most that long, to end before the checks.
static void recover_target_after_loss(Sim &sim, PeerModel &peer, Endpoint &ep, int target, size_t round, uint64_t forwarded,
                                      uint64_t refused, uint64_t hold_b) {
  sim.run_until([&] { return sim.macs[target]->up() && ep.dl_state == 3; }, 40000, "target link back");
  sim.run_until([&] { return block_dl_active(sim, target); }, 20000, "target in DL_Active");
  sim.step(300);
  peer.target_up(target);
  if (hold_b) sim.run_until([&] { return sim.cycle >= sim.mem->hold_aw_until; }, hold_b + 1000, "B hold to end");
  sim.step(500);
  sim.check(peer.completions_forwarded - forwarded + peer.reads_refused - refused == 1,
            strf("round %zu: a second completion after the link returned", round));
  uint32_t unc = regs_unc_status(sim, target), cor = regs_cor_status(sim, target);
  sim.check((unc & ~TDY_RC_UNC_SURPRISE_DOWN) == 0, strf("round %zu: port %d UNC_STATUS %08x after the link loss", round, target, unc));
  sim.check(cor == 0, strf("round %zu: port %d COR_STATUS %08x after the link loss", round, target, cor));
  regs_clear_status(sim, target);
}

// PEER READ ACK LOSS
// The target's endpoint completes a peer read at once but holds the Ack of
// that read, and the target link is lost at a varying time after the
// completion left the endpoint. The requester must get exactly one
// completion: the device's when the block took it before the loss, otherwise
// one from the block.

static void p2p_cpl_ack_loss(Sim &sim) {
  std::unique_ptr<PeerModel> peer = peer_bench(sim);
  const int source = 0, target = 2;
  if (!sim.full_build) {
    peer_reads_reduced(sim, *peer, source, target, 4);
    return;
  }
  peer->answer_unacked = true;
  Endpoint &src = *sim.eps[source];
  Endpoint &ep = *sim.eps[target];
  const uint64_t area = 0x90000;
  const uint16_t requester = uint16_t(src.captured_bus) << 8;
  const int offsets[] = {0, 10, 20, 30, 40, 45, 50, 55, 60, 65, 70, 80, 90, 100, 120, 150, 200, 300};

  int tag = -1;
  uint64_t completion_sent = 0;
  auto prior_sent = watch_peer_completion(sim, ep, requester, tag, completion_sent);

  int by_device = 0, by_block = 0, device_late = 0;
  for (size_t round = 0; round < sizeof offsets / sizeof offsets[0]; round++) {
    int offset = offsets[round] + int(sim.rand_range(0, 9));  // each seed places the loss a little differently
    uint64_t forwarded = peer->completions_forwarded, refused = peer->reads_refused;
    completion_sent = 0;
    tag = src.dma_read(port_mem_base(target) + area + 0x40 * uint64_t(round), 64);
    if (tag < 0) fail("no free tag for a peer read");
    sim.run_until([&] { return completion_sent != 0; }, 20000, strf("round %zu: completion of the peer read sent", round));
    sim.check(ep.ack_hold_seq >= 0, strf("round %zu: the target's endpoint holds no Ack", round));
    sim.step(offset);
    sim.macs[target]->drop_link(600);
    peer->target_down(target, false, false);
    peer->wait_idle(20000);
    int device = int(peer->completions_forwarded - forwarded), block = int(peer->reads_refused - refused);
    sim.note(strf("round %zu: link lost %d cycles after the completion left the endpoint, answered by the %s", round, offset,
                  device ? "device" : block ? "block" : "nobody"));
    sim.check(device + block == 1, strf("round %zu: %d completions from the device and %d from the block", round, device, block));
    by_device += device;
    by_block += block;
    if (device && offset >= 150) device_late++;

    // back up, then a late second completion of either kind would show
    recover_target_after_loss(sim, *peer, ep, target, round, forwarded, refused, 0);
  }
  ep.hold_acks_at = nullptr;
  ep.on_sent = prior_sent;
  sim.note(strf("FIGURE peer read Ack loss: %d rounds, %d answered by the device (%d of them with the loss 150 cycles or more "
                "after the completion left), %d by the block, none twice or never",
                by_device + by_block, by_device, device_late, by_block));
  sim.check(by_device > 0, "no round lost the link after the device's completion was passed on, the case is not met");
  sim.check(by_block > 0, "no round lost the device's completion with the link");
  wait_dma_idle(sim, PEER_SETTLE);
  for (int p = 0; p < NUM_PORTS; p++)
    if (p != target) check_status_clear(sim, p, 0, "at the end");
  peer->check_end();
  sim.note(peer->summary());
}

static RegisterTest reg_p2p_cpl_ack_loss("p2p_cpl_ack_loss", p2p_cpl_ack_loss);

// PEER COMPLETION HELD AT A LINK LOSS
// The target's endpoint first sends a host write whose B is held, then
// completes a peer read at once and holds the read's Ack. The completion has
// no RO, so it waits in the target's receive buffer behind the write, and the
// target link is lost while it waits. The buffer is erased with the link, the
// read is unacknowledged and unanswered, and the block must answer it once.

static void p2p_cpl_held_loss(Sim &sim) {
  std::unique_ptr<PeerModel> peer = peer_bench(sim);
  const int source = 0, target = 2;
  if (!sim.full_build) {
    peer_reads_reduced(sim, *peer, source, target, 4);
    return;
  }
  peer->answer_unacked = true;
  Endpoint &src = *sim.eps[source];
  Endpoint &ep = *sim.eps[target];
  const uint64_t area = 0x98000;
  const uint64_t hold_b = 3000;
  const uint16_t requester = uint16_t(src.captured_bus) << 8;
  // the loss comes before the replay timer (512 cycles) runs out on the held Ack
  const int waits[] = {80, 180, 280, 380};

  int tag = -1;
  uint64_t completion_sent = 0;
  auto prior_sent = watch_peer_completion(sim, ep, requester, tag, completion_sent);

  int by_block = 0;
  for (size_t round = 0; round < sizeof waits / sizeof waits[0]; round++) {
    int wait = waits[round] + int(sim.rand_range(0, 9));
    uint64_t forwarded = peer->completions_forwarded, refused = peer->reads_refused;
    completion_sent = 0;

    // host write of the target's endpoint, its B held
    sim.mem->hold_aw_until = sim.cycle + hold_b;
    ep.dma_write(host_pcie(target, 0x3000 + 0x100 * uint64_t(round)), random_bytes(sim, 64));
    sim.step(200);

    tag = src.dma_read(port_mem_base(target) + area + 0x40 * uint64_t(round), 64);
    if (tag < 0) fail("no free tag for a peer read");
    sim.run_until([&] { return completion_sent != 0; }, 20000, strf("round %zu: completion of the peer read sent", round));
    sim.check(ep.ack_hold_seq >= 0, strf("round %zu: the target's endpoint holds no Ack", round));
    sim.step(wait);
    sim.check(sim.cycle < sim.mem->hold_aw_until, strf("round %zu: the B hold ended before the link loss", round));
    sim.macs[target]->drop_link(600);
    peer->target_down(target, false, false);
    peer->wait_idle(20000);
    int device = int(peer->completions_forwarded - forwarded), block = int(peer->reads_refused - refused);
    sim.note(strf("round %zu: link lost %d cycles after the completion left the endpoint, answered by the %s", round, wait,
                  device ? "device" : block ? "block" : "nobody"));
    sim.check(device == 0 && block == 1,
              strf("round %zu: %d completions from the device and %d from the block, expected one from the block", round, device,
                   block));
    by_block += block;

    recover_target_after_loss(sim, *peer, ep, target, round, forwarded, refused, hold_b);
  }
  ep.hold_acks_at = nullptr;
  ep.on_sent = prior_sent;
  sim.note(strf("FIGURE peer completion held at a link loss: %d of %zu reads answered by the block", by_block,
                sizeof waits / sizeof waits[0]));
  wait_dma_idle(sim, PEER_SETTLE);
  sim.dma->check_memory();
  for (int p = 0; p < NUM_PORTS; p++)
    if (p != target) check_status_clear(sim, p, 0, "at the end");
  peer->check_end();
  sim.note(peer->summary());
}

static RegisterTest reg_p2p_cpl_held_loss("p2p_cpl_held_loss", p2p_cpl_held_loss);

// PEER COMPLETIONS INTO A NEARLY FULL COMPLETION REGION
// The target's completion region fills with completions of its own outbound
// reads, held behind posted writes of its endpoint whose B has not come (a
// completion without RO waits for every earlier posted TLP of its port). Peer
// reads of 512 bytes then go to the target while the requester's transmit is
// held: its endpoint returns no posted credits and CPU writes fill its P
// queue, so completions without RO wait behind them.

static void p2p_cpl_region(Sim &sim) {
  const int requester = 1, target = 2;
  sim.eps[requester]->finite_credits = true;
  std::unique_ptr<PeerModel> peer = peer_bench(sim);
  if (!sim.full_build) {
    peer_reads_reduced(sim, *peer, requester, target, 4);
    return;
  }
  Endpoint &req = *sim.eps[requester];
  Endpoint &tgt = *sim.eps[target];
  const int own_reads = 64;   // 64-byte reads: the whole completion buffer, two region lines each
  const int peer_reads = 8;
  const uint64_t hold_b = 6000;
  sim.cpu->max_reads = 192;
  sim.cpu->max_writes = 128;

  // hold the requester's transmit
  req.return_credits = false;
  for (int i = 0; i < 40; i++) axi_write(sim, 0x50, port_mem_base(requester) + 0x10000 + 0x100 * uint64_t(i), 4, 6, 1.0);
  sim.step(1500);
  sim.note(strf("requester's endpoint took %llu TLPs before its credits ran out", (unsigned long long)req.tlps_in));

  // posted writes of the target's endpoint, whose B is held
  sim.mem->hold_aw_until = sim.cycle + hold_b;
  for (int i = 0; i < 4; i++) tgt.dma_write(host_pcie(target, 0x1000 * uint64_t(i)), random_bytes(sim, 128));
  sim.step(200);

  // the target's own reads, answered at once and held in the region behind the writes
  uint64_t arrived = tgt.tlps_in;
  for (int i = 0; i < own_reads; i++) axi_read(sim, uint8_t(0x60 + i % 8), port_mem_base(target) + 0x20000 + 0x40 * uint64_t(i), 1, 6);
  sim.run_until([&] { return tgt.tlps_in >= arrived + own_reads; }, 20000, "the target's own reads at its endpoint");
  sim.step(300);

  // peer reads of 512 bytes into the nearly full region
  for (int i = 0; i < peer_reads; i++)
    if (req.dma_read(port_mem_base(target) + 0x40000 + 0x200 * uint64_t(i), 512) < 0) fail("no free tag for a peer read");
  uint64_t peer_sent = sim.cycle;
  sim.run_until([&] { return sim.cycle >= sim.mem->hold_aw_until; }, hold_b + 1000, "B hold to end");
  uint32_t unc = regs_unc_status(sim, target);
  sim.note(strf("B released %llu cycles after the peer reads were sent; UNC_STATUS of the target %08x",
                (unsigned long long)(sim.cycle - peer_sent), unc));
  sim.check(!(unc & TDY_RC_UNC_RX_OVERFLOW), strf("port %d: receiver overflow logged while its completion region was nearly full", target));

  // More own reads of the target while the requester is still held. 32, so
  // that with the first 64 still open the port stays within its 96 read splits.
  for (int i = 0; i < own_reads / 2; i++) axi_read(sim, uint8_t(0x68 + i % 8), port_mem_base(target) + 0x30000 + 0x40 * uint64_t(i), 1, 6);
  sim.step(4000);
  unc = regs_unc_status(sim, target);
  sim.note(strf("requester's credits return; %llu peer reads completed before, UNC_STATUS of the target %08x",
                (unsigned long long)peer->reads_completed, unc));
  sim.check(!(unc & TDY_RC_UNC_RX_OVERFLOW), strf("port %d: receiver overflow logged while the requester was held", target));
  req.return_credits = true;

  wait_idle(sim, PEER_SETTLE);
  sim.run_until([&] { return sim.ref->writes_drained(); }, PEER_SETTLE, "CPU writes to reach the requester's endpoint");
  peer->wait_idle(PEER_SETTLE);
  wait_dma_idle(sim, PEER_SETTLE);
  sim.dma->check_memory();
  for (int p = 0; p < NUM_PORTS; p++) check_status_clear(sim, p, 0, "at the end");
  sim.check(peer->reads_completed == uint64_t(peer_reads) && peer->reads_refused == 0,
            strf("%llu of %d peer reads completed by the device, %llu answered by the block", (unsigned long long)peer->reads_completed,
                 peer_reads, (unsigned long long)peer->reads_refused));
  peer->check_end();
  peer->check_memory();
  sim.note(strf("FIGURE peer completions into a full region: %llu of %d peer reads answered once with data, UNC_STATUS of the target %08x",
                (unsigned long long)peer->reads_completed, peer_reads, regs_unc_status(sim, target)));
  sim.note(peer->summary());
}

static RegisterTest reg_p2p_cpl_region("p2p_cpl_region", p2p_cpl_region);

}  // namespace tdy
