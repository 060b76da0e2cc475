#include <algorithm>

#include "tb.h"
#include "tdy_rc_regs.h"

namespace tdy {

constexpr uint8_t DLLP_ACK = 0x00;
constexpr uint8_t DLLP_NAK = 0x10;
constexpr uint8_t DLLP_UPDATE_FC_P = 0x80;
constexpr int HELD_TLPS = 6;            // posted writes left unacknowledged in each case
constexpr uint32_t LONG_REPLAY = 8000;  // cycles, so only a Nak replays during a case
constexpr uint64_t QUIET_CYCLES = 300;  // a replay would have reached the endpoint by then
constexpr uint64_t READ_AREA = 0x800000;
constexpr uint64_t WRITE_PASS_CYCLES = 2000;  // posted writes to four ports, far below the completions' time

static uint16_t seq_add(int seq, int delta) { return uint16_t(((seq + delta) % SEQ_MOD + SEQ_MOD) % SEQ_MOD); }

static void set_replay_timer(Sim &sim, int port, uint32_t cycles) {
  sim.apb->write(uint16_t(TDY_RC_PORT_REG(port, TDY_RC_PORT_REPLAY_TIMER)), cycles & TDY_RC_PORT_REPLAY_TIMER_CYCLES_MASK);
}

static uint32_t read_port_reg(Sim &sim, int port, uint32_t offset) {
  return sim.apb->read(uint16_t(TDY_RC_PORT_REG(port, offset)));
}

// The endpoint's last Ack has reached the block, so ACKD_SEQ and SENT_SEQ
// both equal the last sequence number the endpoint received.
static uint16_t settle_acked(Sim &sim, int port) {
  Endpoint &ep = *sim.eps[port];
  sim.run_until([&] { return sim.cpu->idle() && ep.ack_pending == 0 && ep.dllp_out.empty(); }, 20000,
                strf("port %d: traffic acknowledged", port));
  sim.step(200);
  return seq_add(ep.next_rcv, -1);
}

// Posted writes that the endpoint receives but does not acknowledge. Returns
// SENT_SEQ.
static uint16_t send_unacked(Sim &sim, int port, uint16_t ackd, uint64_t region) {
  Endpoint &ep = *sim.eps[port];
  ep.send_acks = false;
  for (int i = 0; i < HELD_TLPS; i++) axi_write(sim, uint8_t(0x20 + port), port_mem_base(port) + region + 0x40 * i, 1, 6, 1.0);
  uint16_t sent = seq_add(ackd, HELD_TLPS);
  sim.run_until([&] { return ep.next_rcv == seq_add(sent, 1); }, 20000, strf("port %d: held writes at the endpoint", port));
  return sent;
}

// No error logged on any port
static void check_no_errors(Sim &sim, const char *when) {
  for (int p = 0; p < NUM_PORTS; p++) {
    uint32_t unc = regs_unc_status(sim, p), cor = regs_cor_status(sim, p);
    sim.check(unc == 0 && cor == 0, strf("port %d: UNC_STATUS %08x, COR_STATUS %08x %s", p, unc, cor, when));
  }
}

static void send_dllps(Sim &sim, int port, const std::vector<Packet> &dllps) {
  Endpoint &ep = *sim.eps[port];
  for (const Packet &d : dllps) ep.dllp_out.push_back(d);
  sim.run_until([&] { return ep.dllp_out.empty(); }, 2000, strf("port %d: DLLPs on the wire", port));
  sim.step(QUIET_CYCLES);
}

// A Nak at ACKD_SEQ replays every TLP the block still holds, so the endpoint
// must see exactly HELD_TLPS duplicates.
static void check_full_replay(Sim &sim, int port, uint16_t ackd, uint64_t dup_before, const std::string &what) {
  Endpoint &ep = *sim.eps[port];
  ep.dllp_out.push_back(seq_dllp(DLLP_NAK, ackd));
  sim.run_until([&] { return ep.tlps_dup >= dup_before + HELD_TLPS; }, 3000,
                strf("port %d: replay after a Nak of %d (%s)", port, ackd, what.c_str()));
  sim.step(QUIET_CYCLES);
  sim.check(ep.tlps_dup == dup_before + HELD_TLPS,
            strf("port %d: %llu TLPs replayed after a Nak of ACKD_SEQ, expected %d (%s)", port,
                 (unsigned long long)(ep.tlps_dup - dup_before), HELD_TLPS, what.c_str()));
}

static void resume_acks(Sim &sim, int port) {
  Endpoint &ep = *sim.eps[port];
  ep.send_acks = true;
  settle_acked(sim, port);
  sim.run_until([&] { return sim.ref->writes_drained(); }, 20000, "posted writes to reach the endpoints");
}

// ACK AND NAK OUTSIDE THE REPLAY WINDOW

static void acknak_outside_window(Sim &sim) {
  watchdog(sim, 400000);
  setup_fabric(sim);
  for (int p = 0; p < NUM_PORTS; p++) {
    Endpoint &ep = *sim.eps[p];
    set_replay_timer(sim, p, LONG_REPLAY);
    uint16_t ackd = settle_acked(sim, p);
    regs_clear_status(sim, p);
    uint64_t dup_before = ep.tlps_dup;
    uint16_t sent = send_unacked(sim, p, ackd, 0x1000 * p);

    // one past SENT_SEQ, half the sequence space away and one behind ACKD_SEQ
    uint16_t outside[3] = {seq_add(sent, 1), seq_add(sent, SEQ_MOD / 2), seq_add(ackd, -1)};
    std::vector<Packet> dllps;
    for (uint16_t seq : outside) {
      dllps.push_back(seq_dllp(DLLP_NAK, seq));
      dllps.push_back(seq_dllp(DLLP_ACK, seq));
    }
    send_dllps(sim, p, dllps);
    sim.note(strf("port %d: ACKD_SEQ %d, SENT_SEQ %d, Ack and Nak of %d, %d and %d sent", p, ackd, sent, outside[0], outside[1],
                  outside[2]));

    sim.check(ep.tlps_dup == dup_before, strf("port %d: %llu TLPs replayed after an Ack or Nak outside the window", p,
                                              (unsigned long long)(ep.tlps_dup - dup_before)));
    uint32_t unc = regs_unc_status(sim, p), cor = regs_cor_status(sim, p);
    sim.check(unc == TDY_RC_UNC_DL_PROTOCOL, strf("port %d: UNC_STATUS %08x, expected DL_PROTOCOL alone", p, unc));
    sim.check(cor == 0, strf("port %d: COR_STATUS %08x, expected 0", p, cor));
    uint32_t first = read_port_reg(sim, p, TDY_RC_PORT_FIRST_ERR) & TDY_RC_PORT_FIRST_ERR_PTR_MASK;
    sim.check(first == TDY_RC_UNC_DL_PROTOCOL_SHIFT, strf("port %d: FIRST_ERR %u, expected %u", p, first, TDY_RC_UNC_DL_PROTOCOL_SHIFT));
    for (int i = 0; i < 4; i++) {
      uint32_t log = read_port_reg(sim, p, TDY_RC_PORT_HDR_LOG(i));
      sim.check(log == 0, strf("port %d: HDR_LOG%d %08x after a data link protocol error", p, i, log));
    }

    // ACKD_SEQ has not moved and nothing was purged
    check_full_replay(sim, p, ackd, dup_before, "after the DLLPs outside the window");
    resume_acks(sim, p);
    unc = regs_unc_status(sim, p);
    sim.check(unc == TDY_RC_UNC_DL_PROTOCOL, strf("port %d: UNC_STATUS %08x after the replay", p, unc));
    regs_clear_status(sim, p);
    set_replay_timer(sim, p, TDY_RC_PORT_REPLAY_TIMER_RESET);
  }

  // normal service afterwards
  for (int p = 0; p < NUM_PORTS; p++)
    for (int i = 0; i < 8; i++) {
      axi_write(sim, uint8_t(0x30 + p), port_mem_base(p) + 0x8000 + 0x100 * i, 4, 6, 1.0);
      axi_read(sim, uint8_t(0x38 + p), port_mem_base(p) + 0xC000 + 0x100 * i, 4, 6);
    }
  wait_idle(sim, 40000);
  check_no_errors(sim, "after normal traffic");
}

static RegisterTest reg_acknak_outside_window("acknak_outside_window", acknak_outside_window);

// NAK DURING A REPLAY

// A Nak that arrives while a replay runs ends that replay after the TLP being
// read and starts a new one from the oldest TLP, so the endpoint sees part of
// the first replay and then every held TLP again.
static void nak_during_replay(Sim &sim) {
  watchdog(sim, 400000);
  setup_fabric(sim);
  for (int p = 0; p < NUM_PORTS; p++) {
    Endpoint &ep = *sim.eps[p];
    set_replay_timer(sim, p, LONG_REPLAY);
    uint16_t ackd = settle_acked(sim, p);
    regs_clear_status(sim, p);
    uint64_t dup_before = ep.tlps_dup;

    // eight 256-byte writes held (16 TLPs at MPS 128), so a replay lasts
    // about 90 cycles of wire
    ep.send_acks = false;
    for (int i = 0; i < 8; i++) axi_write(sim, uint8_t(0x20 + p), port_mem_base(p) + 0x2000 * (p + 1) + 0x100 * i, 4, 6, 1.0);
    sim.run_until([&] { return sim.cpu->idle(); }, 20000, strf("port %d: held writes sent", p));
    sim.step(QUIET_CYCLES);
    uint16_t sent = seq_add(ep.next_rcv, -1);
    int held = (sent - ackd + SEQ_MOD) % SEQ_MOD;
    sim.check(held >= 8, strf("port %d: %d TLPs held, expected at least 8", p, held));

    // The second Nak leaves 24 cycles after the first, when the replay of
    // about 50 beats has started reading but is far from its end.
    ep.dllp_out.push_back(seq_dllp(DLLP_NAK, ackd));
    sim.run_until([&] { return ep.dllp_out.empty(); }, 2000, strf("port %d: first Nak on the wire", p));
    sim.step(24);
    ep.dllp_out.push_back(seq_dllp(DLLP_NAK, ackd));
    sim.run_until([&] { return ep.tlps_dup >= dup_before + uint64_t(held) + 1; }, 6000,
                  strf("port %d: second replay", p));
    sim.step(QUIET_CYCLES);
    uint64_t dups = ep.tlps_dup - dup_before;
    sim.check(dups > uint64_t(held) && dups < uint64_t(2 * held),
              strf("port %d: %llu TLPs replayed after two Naks of %d TLPs, expected part of one replay and one whole",
                   p, (unsigned long long)dups, held));
    sim.note(strf("port %d: %d TLPs held, %llu replayed after a Nak during the replay", p, held, (unsigned long long)dups));
    uint32_t unc = regs_unc_status(sim, p), cor = regs_cor_status(sim, p);
    sim.check(unc == 0 && cor == 0, strf("port %d: UNC_STATUS %08x, COR_STATUS %08x after two Naks", p, unc, cor));
    resume_acks(sim, p);
    set_replay_timer(sim, p, TDY_RC_PORT_REPLAY_TIMER_RESET);
  }
  wait_idle(sim, 40000);
  check_no_errors(sim, "after the replays");
}

static RegisterTest reg_nak_during_replay("nak_during_replay", nak_during_replay);

// DLLPS WITH A BAD CRC

static void bad_dllp_dropped(Sim &sim) {
  watchdog(sim, 400000);
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.eps[p]->finite_credits = true;
    sim.eps[p]->advertise[FC_P] = {8, 128};
  }
  setup_fabric(sim);
  for (int p = 0; p < NUM_PORTS; p++) {
    Endpoint &ep = *sim.eps[p];
    set_replay_timer(sim, p, LONG_REPLAY);
    uint16_t ackd = settle_acked(sim, p);
    regs_clear_status(sim, p);
    uint64_t dup_before = ep.tlps_dup;
    uint16_t sent = send_unacked(sim, p, ackd, 0x1000 * p);

    // a Nak in the window with a CRC bit flipped, the same Nak with the error
    // marker, and an Ack of SENT_SEQ with a CRC bit flipped
    Packet nak = seq_dllp(DLLP_NAK, ackd);
    nak.bytes[4] ^= 0x01;
    Packet nak_marked = seq_dllp(DLLP_NAK, ackd);
    nak_marked.err = true;
    Packet ack = seq_dllp(DLLP_ACK, sent);
    ack.bytes[5] ^= 0x80;
    send_dllps(sim, p, {nak, nak_marked, ack});
    sim.check(ep.tlps_dup == dup_before, strf("port %d: %llu TLPs replayed after a bad Nak", p,
                                              (unsigned long long)(ep.tlps_dup - dup_before)));
    uint32_t unc = regs_unc_status(sim, p), cor = regs_cor_status(sim, p);
    sim.check(unc == 0, strf("port %d: UNC_STATUS %08x after bad DLLPs", p, unc));
    sim.check(cor == TDY_RC_COR_BAD_DLLP, strf("port %d: COR_STATUS %08x, expected BAD_DLLP alone", p, cor));

    // Had the bad Ack been taken, ACKD_SEQ would be SENT_SEQ, and this Nak
    // would be outside the window and replay nothing.
    check_full_replay(sim, p, ackd, dup_before, "after a bad Ack of every held TLP");
    resume_acks(sim, p);
    unc = regs_unc_status(sim, p);
    sim.check(unc == 0, strf("port %d: UNC_STATUS %08x after the replay", p, unc));
    regs_clear_status(sim, p);
    set_replay_timer(sim, p, TDY_RC_PORT_REPLAY_TIMER_RESET);

    // The block waits for posted credits. The corrupted UpdateFC carries 16
    // headers and 256 data credits more than the CRC it travels with, and the
    // endpoint fails the test if the block sends past what it has granted.
    ep.return_credits = false;
    uint64_t before_writes = ep.tlps_in;
    for (int i = 0; i < 24; i++) axi_write(sim, uint8_t(0x28 + p), port_mem_base(p) + 0x4000 + 0x40 * i, 1, 6, 1.0);
    sim.run_until([&] { return ep.hdr_used[FC_P] == ep.hdr_alloc[FC_P]; }, 20000,
                  strf("port %d: posted credits used up", p));
    sim.step(QUIET_CYCLES);
    uint64_t received = ep.tlps_in;
    Packet granted = fc_dllp(DLLP_UPDATE_FC_P, ep.hdr_alloc[FC_P], ep.data_alloc[FC_P]);
    Packet update = fc_dllp(DLLP_UPDATE_FC_P, ep.hdr_alloc[FC_P] + 16, ep.data_alloc[FC_P] + 256);
    update.bytes[4] = granted.bytes[4];
    update.bytes[5] = granted.bytes[5];
    send_dllps(sim, p, {update});
    sim.step(QUIET_CYCLES);
    sim.check(ep.tlps_in == received, strf("port %d: %llu posted TLPs sent on the credits of a bad UpdateFC", p,
                                           (unsigned long long)(ep.tlps_in - received)));
    cor = regs_cor_status(sim, p);
    unc = regs_unc_status(sim, p);
    sim.check(cor == TDY_RC_COR_BAD_DLLP, strf("port %d: COR_STATUS %08x after a bad UpdateFC", p, cor));
    sim.check(unc == 0, strf("port %d: UNC_STATUS %08x after a bad UpdateFC", p, unc));
    sim.note(strf("port %d: %llu of 24 writes through before the bad UpdateFC, the rest waited for it", p,
                  (unsigned long long)(received - before_writes)));
    ep.return_credits = true;
    wait_idle(sim, 40000);
    sim.run_until([&] { return sim.ref->writes_drained(); }, 40000, "posted writes to reach the endpoints");
    regs_clear_status(sim, p);
  }
  check_no_errors(sim, "at the end");
}

static RegisterTest reg_bad_dllp_dropped("bad_dllp_dropped", bad_dllp_dropped);

// FINITE COMPLETION CREDITS

static void cpl_credits_finite(Sim &sim) {
  watchdog(sim, 600000);
  // header only, data only, both, and exactly one 256-byte completion
  const FcCredits advertised[NUM_PORTS] = {{2, 0}, {0, 24}, {3, 40}, {1, 16}};
  const int update_period = 200;
  for (int p = 0; p < NUM_PORTS; p++) {
    Endpoint &ep = *sim.eps[p];
    ep.finite_cpl_credits = true;
    ep.advertise[FC_CPL] = advertised[p];
    ep.cpl_update_period = update_period;
  }
  setup_dma(sim);
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, 256);

  const int reads = 16;
  uint64_t start = sim.cycle;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int i = 0; i < reads; i++) sim.eps[p]->dma_read(host_pcie(p, READ_AREA + 0x200 * i), 512);

  // posted writes pass the completions that wait for credits
  sim.step(1000);
  uint64_t writes_start = sim.cycle;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int i = 0; i < 8; i++) axi_write(sim, uint8_t(0x10 + p), port_mem_base(p) + 0x2000 + 0x100 * i, 4, 6, 1.0);
  sim.run_until([&] { return sim.cpu->idle() && sim.ref->writes_drained(); }, WRITE_PASS_CYCLES,
                "posted writes past the waiting completions");
  for (int p = 0; p < NUM_PORTS; p++)
    sim.check(!sim.dma->idle(p), strf("port %d: completions no longer waiting when the writes arrived", p));
  sim.note(strf("32 writes of 256 bytes reached the endpoints %llu cycles after they were issued",
                (unsigned long long)(sim.cycle - writes_start)));
  wait_dma_idle(sim, 200000);
  wait_idle(sim, 20000);
  sim.dma->check_memory();
  for (int p = 0; p < NUM_PORTS; p++) {
    Endpoint &ep = *sim.eps[p];
    sim.dma->check_errors(p);
    uint32_t cor = regs_cor_status(sim, p);
    sim.check(cor == 0, strf("port %d: COR_STATUS %08x, expected 0", p, cor));
    sim.check(ep.dma_reads_open() == 0, strf("port %d: %d reads still open", p, ep.dma_reads_open()));
    sim.check(ep.credits_used_up[FC_CPL] > 0, strf("port %d: the block never used up its completion credits", p));
    sim.note(strf("port %d: %u completions, %u data credits; %llu left the credits used up", p, ep.hdr_used[FC_CPL],
                  ep.data_used[FC_CPL], (unsigned long long)ep.credits_used_up[FC_CPL]));
  }
  sim.note(strf("%d reads of 512 bytes per port answered in %llu cycles, %llu completions checked", reads,
                (unsigned long long)(sim.cycle - start), (unsigned long long)sim.dma->completions_checked));
}

static RegisterTest reg_cpl_credits_finite("cpl_credits_finite", cpl_credits_finite);


// UPDATEFC OF A STARVED POSTED TYPE

constexpr uint32_t SLOW_UPDATEFC = 4000;           // UPDATEFC_TIMER, cycles
constexpr uint64_t TIMER_PERIOD = SLOW_UPDATEFC + 1;  // the timer counts 0 to UPDATEFC_TIMER
constexpr uint64_t RESUME_PHASE = 1000;            // AXI resumes this long after a timer expiry
constexpr uint64_t NEAR_QUIET = 500;               // no UpdateFC this long after the resume while the partner has credit

// From the last W beat of the first burst after the AXI hold to the first
// beat of the UpdateFC P on the block's transmit interface. That beat frees
// the burst's staging slot, the next TLP is read out of the receive buffer
// (at most 9 lines) and returns its credits one cycle after its last line,
// and the return takes 3 cycles to tdy_dll and is due a cycle later, 14
// cycles by the posted credit loop of the inbound specification. No Ack or
// TLP of the block competes with the DLLP here, so 32 cycles leave room for
// its staging and output.
constexpr int64_t UPDATEFC_BOUND = 32;

enum class Starve { HEADER, HEADER_WIDE, HEADER_NEAR, DATA, DATA_NEAR };

static const char *starve_name(Starve kind) {
  switch (kind) {
    case Starve::HEADER:
      return "no header credit left";
    case Starve::HEADER_WIDE:
      return "no header credit left, 128-byte writes";
    case Starve::HEADER_NEAR:
      return "one header credit left";
    case Starve::DATA:
      return "15 data credits left";
    case Starve::DATA_NEAR:
      return "16 data credits left";
  }
  return "?";
}

struct UpdateFc {
  uint64_t cycle;
  uint32_t hdr, data;
};

// The run ends on the failure with the longest wait, which shows the fault
// more plainly than a late update that came by chance.
struct Failure {
  int64_t wait;
  std::string what;
};

// The partner's own view of the block's posted credits
static int posted_headers_left(const Endpoint &ep) { return uint8_t(ep.peer_hdr_limit[FC_P] - ep.hdr_consumed[FC_P]); }
static int posted_data_left(const Endpoint &ep) { return int((ep.peer_data_limit[FC_P] - ep.data_consumed[FC_P]) & 0xFFF); }

static bool at_target(const Endpoint &ep, Starve kind) {
  switch (kind) {
    case Starve::HEADER:
    case Starve::HEADER_WIDE:
      return posted_headers_left(ep) == 0;
    case Starve::HEADER_NEAR:
      return posted_headers_left(ep) == 1;
    case Starve::DATA:
      return posted_data_left(ep) == 15 && posted_headers_left(ep) > 0;
    case Starve::DATA_NEAR:
      return posted_data_left(ep) == 16 && posted_headers_left(ep) > 0;
  }
  return false;
}

// Posted writes that take the partner from its present credits to the
// target: 4-byte or 128-byte writes for the header cases, writes of MPS and
// one shorter write for the data cases.
static void fill_credits(Sim &sim, int port, Starve kind, int mps, uint64_t &offset) {
  Endpoint &ep = *sim.eps[port];
  int headers = posted_headers_left(ep), data = posted_data_left(ep);
  std::vector<int> sizes;
  if (kind == Starve::HEADER || kind == Starve::HEADER_WIDE || kind == Starve::HEADER_NEAR) {
    int count = headers - (kind == Starve::HEADER_NEAR ? 1 : 0);
    sizes.assign(std::max(count, 0), kind == Starve::HEADER_WIDE ? 128 : 4);
  } else {
    int spend = data - (kind == Starve::DATA ? 15 : 16);
    int per_write = mps / 16;
    sizes.assign(std::max(spend, 0) / per_write, mps);
    if (spend > 0 && spend % per_write) sizes.push_back(16 * (spend % per_write));
  }
  int need = 0;
  for (int size : sizes) need += (size + 15) / 16;
  bool header_case = kind == Starve::HEADER || kind == Starve::HEADER_WIDE;
  if (int(sizes.size()) > headers - (header_case ? 0 : 1) || need > data)
    fail(strf("port %d: %zu writes of %d data credits do not fit %d headers and %d data credits", port, sizes.size(), need,
              headers, data));
  for (int size : sizes) {
    ep.dma_write(host_pcie(port, offset), random_bytes(sim, size_t(size)));
    offset += 512;
  }
  sim.run_until([&] { return ep.tl_out.empty(); }, 20000, strf("port %d: posted writes sent", port));
}

static void starve_case(Sim &sim, int port, Starve kind, int mps, const std::vector<UpdateFc> &log,
                        const std::vector<uint64_t> &w_last, uint64_t &offset, std::vector<Failure> &failures) {
  Endpoint &ep = *sim.eps[port];
  std::string name = strf("port %d, %s", port, starve_name(kind));
  bool starved = kind == Starve::HEADER || kind == Starve::HEADER_WIDE || kind == Starve::DATA;

  // AW and W held while the partner spends its credits. The first bursts
  // reach the staging buffer and return theirs, which an UpdateFC then
  // advertises, so the partner fills up again until nothing more comes back.
  sim.mem->hold_aw_until = sim.mem->hold_w_until = UINT64_MAX;
  size_t before_fill = log.size();
  fill_credits(sim, port, kind, mps, offset);
  uint64_t fill_start = sim.cycle;
  while (log.size() == before_fill && sim.cycle - fill_start < 4 * SLOW_UPDATEFC + 500) sim.step();
  sim.step(600);
  for (int round = 0;; round++) {
    size_t seen = log.size();
    fill_credits(sim, port, kind, mps, offset);
    sim.step(300);
    if (log.size() == seen && at_target(ep, kind)) break;
    if (round == 4) fail(strf("%s: the partner does not settle at its target", name.c_str()));
  }
  int headers = posted_headers_left(ep), data = posted_data_left(ep);
  sim.note(strf("%s: partner sent %u posted TLPs and %u data credits, left with %d header and %d data credits", name.c_str(),
                ep.hdr_consumed[FC_P], ep.data_consumed[FC_P], headers, data));

  // AXI resumes well away from the timer's expiry, taken from the last
  // UpdateFC, so that an expiry cannot pass for the immediate update.
  uint64_t last = log.back().cycle;
  uint64_t resume = last + RESUME_PHASE;
  while (resume <= sim.cycle) resume += TIMER_PERIOD;
  sim.step(resume - sim.cycle);
  sim.mem->hold_aw_until = sim.mem->hold_w_until = sim.cycle;
  size_t before_resume = log.size(), bursts_before = w_last.size();
  sim.run_until([&] { return log.size() > before_resume && w_last.size() > bursts_before; }, 2 * SLOW_UPDATEFC,
                name + ": an UpdateFC P and a burst after AXI resumed");
  const UpdateFc &first = log[before_resume];
  uint64_t delay = first.cycle - resume;
  int64_t after_burst = int64_t(first.cycle) - int64_t(w_last[bursts_before]);
  sim.note(strf("%s: first UpdateFC P (%u headers, %u data) %llu cycles after AXI resumed, %lld after the first burst's "
                "last W beat",
                name.c_str(), first.hdr, first.data, (unsigned long long)delay, (long long)after_burst));
  std::string error;
  if (starved && after_burst > UPDATEFC_BOUND)
    error = strf("%s: first UpdateFC P %lld cycles after the first burst's last W beat (%llu after AXI resumed), expected "
                 "within %lld (starved partner)",
                 name.c_str(), (long long)after_burst, (unsigned long long)delay, (long long)UPDATEFC_BOUND);
  if (!starved && delay < NEAR_QUIET)
    error = strf("%s: UpdateFC P %llu cycles after AXI resumed, expected none before the timer (partner not starved)",
                 name.c_str(), (unsigned long long)delay);
  if (!error.empty()) failures.push_back({std::max<int64_t>(after_burst, 0), error});
  sim.check(error.empty(), error);
  wait_dma_idle(sim, 60000);

  std::string updates;
  for (size_t i = before_fill ? before_fill - 1 : 0; i < log.size(); i++)
    updates += strf(" %llu (%u, %u)", (unsigned long long)log[i].cycle, log[i].hdr, log[i].data);
  sim.note(strf("%s: writes from %llu, AXI resumed at %llu, UpdateFC P at%s", name.c_str(), (unsigned long long)fill_start,
                (unsigned long long)resume, updates.c_str()));
}

static void updatefc_starved(Sim &sim) {
  watchdog(sim, 1500000);
  setup_dma(sim);
  sim.mem->set_backpressure(1.0, 0);
  std::vector<UpdateFc> log[NUM_PORTS];
  std::vector<uint64_t> w_last[NUM_PORTS];
  auto prior_w_last = sim.mem->on_w_last;
  sim.mem->on_w_last = [&sim, &w_last, prior_w_last](const MemBurst &burst) {
    if (prior_w_last) prior_w_last(burst);
    w_last[burst.port].push_back(sim.cycle);
  };
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.apb->write(uint16_t(TDY_RC_PORT_REG(p, TDY_RC_PORT_UPDATEFC_TIMER)), SLOW_UPDATEFC);
    sim.macs[p]->on_tx = [&log](int port, const Packet &packet, uint64_t cycle) {
      if (!packet.dllp || packet.bytes[0] != DLLP_UPDATE_FC_P) return;
      uint32_t dw = (uint32_t(packet.bytes[1]) << 16) | (uint32_t(packet.bytes[2]) << 8) | packet.bytes[3];
      log[port].push_back({cycle, (dw >> 14) & 0xFF, dw & 0xFFF});
    };
  }

  // The even ports need MPS 512 to run out of data credits with headers left.
  int mps[NUM_PORTS], full_headers[NUM_PORTS], full_data[NUM_PORTS];
  for (int p = 0; p < NUM_PORTS; p++) {
    mps[p] = p % 2 ? 256 : 512;
    regs_set_mps(sim, p, mps[p]);
    full_headers[p] = posted_headers_left(*sim.eps[p]);
    full_data[p] = posted_data_left(*sim.eps[p]);
    sim.note(strf("port %d: %d posted headers and %d data credits advertised, MPS %d", p, full_headers[p], full_data[p], mps[p]));
  }

  std::vector<Failure> failures;
  for (int p = 0; p < NUM_PORTS; p++) {
    Endpoint &ep = *sim.eps[p];
    uint64_t offset = 0;
    for (Starve kind : {Starve::HEADER, Starve::HEADER_WIDE, Starve::DATA, Starve::HEADER_NEAR, Starve::DATA_NEAR}) {
      starve_case(sim, p, kind, mps[p], log[p], w_last[p], offset, failures);

      // CREDITS_ALLOCATED must come back to exactly the advertised credits
      // once every write has left the receive buffer.
      uint64_t start = sim.cycle;
      auto full = [&] { return posted_headers_left(ep) == full_headers[p] && posted_data_left(ep) == full_data[p]; };
      while (!full() && sim.cycle - start < 3 * SLOW_UPDATEFC) sim.step();
      std::string error;
      if (!full())
        error = strf("port %d, %s: partner has %d posted headers and %d data credits after every write drained, expected %d and %d",
                     p, starve_name(kind), posted_headers_left(ep), posted_data_left(ep), full_headers[p], full_data[p]);
      if (!error.empty()) failures.push_back({0, error});
      sim.check(error.empty(), error);
    }
  }
  sim.dma->check_memory();
  for (int p = 0; p < NUM_PORTS; p++) sim.dma->check_errors(p);
  check_no_errors(sim, "after the starved partners");
  if (failures.empty()) return;
  auto worst = std::max_element(failures.begin(), failures.end(),
                                [](const Failure &a, const Failure &b) { return a.wait < b.wait; });
  fail(strf("%s (%zu UpdateFC failures)", worst->what.c_str(), failures.size()));
}

static RegisterTest reg_updatefc_starved("updatefc_starved", updatefc_starved);

// UPDATEFC OF A STARVED NON-POSTED TYPE

constexpr uint8_t DLLP_UPDATE_FC_NP = 0x90;
constexpr uint8_t DLLP_UPDATE_FC_CPL = 0xA0;
constexpr int NP_READ_LATENCY = 600;  // R data, so no completion meets the update

// From the AR handshake of the first read after the hold to the first beat of
// the UpdateFC NP. The handshake frees the AR register, the next request moves
// up from the intake queue of 8 and o_host_rd_ready rises, the receive
// ordering hands over the NP head and the buffer reads the one line of the
// next read, whose credit reaches tdy_dll within a few cycles. That is the
// loop of the posted bound without the staging of a burst, and the link layer
// sends the immediate UpdateFC within 16 cycles of the return. 64 leaves more
// than twice that, and the timer is 4,000 cycles away.
constexpr int64_t UPDATEFC_NP_BOUND = 64;

static int np_headers_left(const Endpoint &ep) { return uint8_t(ep.peer_hdr_limit[FC_NP] - ep.hdr_consumed[FC_NP]); }
static int np_data_left(const Endpoint &ep) { return int((ep.peer_data_limit[FC_NP] - ep.data_consumed[FC_NP]) & 0xFFF); }

// The starved condition of the link layer specification, from the partner's
// side: no header credit left, or fewer than 16 data credits left in a finite
// data field. Reads carry no data, so a data field advertised below 16 keeps
// the type starved whatever the headers.
static bool np_starved(const Endpoint &ep) {
  return np_headers_left(ep) == 0 || (!ep.peer_data_inf[FC_NP] && np_data_left(ep) < 16);
}

// One-line reads that take the partner to its target of NP header credits
static void fill_np_credits(Sim &sim, int port, int target, uint64_t &offset) {
  Endpoint &ep = *sim.eps[port];
  int count = np_headers_left(ep) - target;
  for (int i = 0; i < count; i++) {
    if (ep.dma_read(host_pcie(port, offset), 64) < 0) fail(strf("port %d: no free endpoint tag for a read", port));
    offset += 0x200;
  }
  sim.run_until([&] { return ep.tl_out.empty(); }, 20000, strf("port %d: reads sent", port));
}

static void starve_np_case(Sim &sim, int port, bool no_header, const std::vector<UpdateFc> &log,
                           const std::vector<uint64_t> &ar_cycles, uint64_t &offset, std::vector<Failure> &failures) {
  Endpoint &ep = *sim.eps[port];
  std::string name = strf("port %d, %s", port, no_header ? "no NP header credit left" : "one NP header credit left");
  int target = no_header ? 0 : 1;

  // AR held while the partner spends its NP credits. The first reads fill
  // the read path and return theirs, which the timer then advertises, so the
  // partner fills up again until nothing more comes back.
  sim.mem->hold_ar_until = UINT64_MAX;
  size_t before_fill = log.size();
  fill_np_credits(sim, port, target, offset);
  uint64_t fill_start = sim.cycle;
  while (log.size() == before_fill && sim.cycle - fill_start < 4 * SLOW_UPDATEFC + 500) sim.step();
  sim.step(600);
  for (int round = 0;; round++) {
    fill_np_credits(sim, port, target, offset);
    sim.step(4 * TIMER_PERIOD + 300);
    if (np_headers_left(ep) == target) break;
    if (round == 6) fail(strf("%s: the partner does not settle at %d NP header credits", name.c_str(), target));
  }
  bool starved = np_starved(ep);
  sim.note(strf("%s: partner sent %u NP TLPs, left with %d header and %d data credits, %s", name.c_str(),
                ep.hdr_consumed[FC_NP], np_headers_left(ep), np_data_left(ep), starved ? "starved" : "not starved"));
  if (log.empty()) fail(strf("%s: no UpdateFC NP during the fill", name.c_str()));

  // AR resumes well away from the timer's expiry
  uint64_t resume = log.back().cycle + RESUME_PHASE;
  while (resume <= sim.cycle) resume += TIMER_PERIOD;
  sim.step(resume - sim.cycle);
  size_t before_resume = log.size(), ars_before = ar_cycles.size();
  sim.mem->hold_ar_until = sim.cycle;
  sim.run_until([&] { return log.size() > before_resume && ar_cycles.size() > ars_before; }, 2 * SLOW_UPDATEFC,
                name + ": an UpdateFC NP and an AR after AXI resumed");
  const UpdateFc &first = log[before_resume];
  uint64_t delay = first.cycle - resume;
  int64_t after_ar = int64_t(first.cycle) - int64_t(ar_cycles[ars_before]);
  sim.note(strf("%s: first UpdateFC NP (%u headers) %llu cycles after AXI resumed, %lld after the first AR", name.c_str(),
                first.hdr, (unsigned long long)delay, (long long)after_ar));
  std::string error;
  if (starved && after_ar > UPDATEFC_NP_BOUND)
    error = strf("%s: first UpdateFC NP %lld cycles after the first AR handshake (%llu after AXI resumed), expected within "
                 "%lld (starved partner)",
                 name.c_str(), (long long)after_ar, (unsigned long long)delay, (long long)UPDATEFC_NP_BOUND);
  if (!starved && delay < NEAR_QUIET)
    error = strf("%s: UpdateFC NP %llu cycles after AXI resumed, expected none before the timer (partner not starved)",
                 name.c_str(), (unsigned long long)delay);
  if (!error.empty()) failures.push_back({std::max<int64_t>(after_ar, 0), error});
  sim.check(error.empty(), error);
  wait_dma_idle(sim, 60000);

  std::string updates;
  for (size_t i = before_fill ? before_fill - 1 : 0; i < log.size(); i++)
    updates += strf(" %llu (%u)", (unsigned long long)log[i].cycle, log[i].hdr);
  sim.note(strf("%s: AXI resumed at %llu, UpdateFC NP at%s", name.c_str(), (unsigned long long)resume, updates.c_str()));
}

static void updatefc_starved_np_cpl(Sim &sim) {
  watchdog(sim, 1500000);
  setup_dma(sim);
  sim.mem->read_latency_min = sim.mem->read_latency_max = NP_READ_LATENCY;
  std::vector<UpdateFc> log[NUM_PORTS];
  std::vector<uint64_t> ar_cycles[NUM_PORTS];
  uint64_t cpl_updates[NUM_PORTS] = {};
  auto prior_ar = sim.mem->on_ar;
  sim.mem->on_ar = [&sim, &ar_cycles, prior_ar](const MemBurst &burst) {
    if (prior_ar) prior_ar(burst);
    ar_cycles[burst.port].push_back(sim.cycle);
  };
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.apb->write(uint16_t(TDY_RC_PORT_REG(p, TDY_RC_PORT_UPDATEFC_TIMER)), SLOW_UPDATEFC);
    sim.macs[p]->on_tx = [&log, &cpl_updates](int port, const Packet &packet, uint64_t cycle) {
      if (!packet.dllp) return;
      if (packet.bytes[0] == DLLP_UPDATE_FC_CPL) cpl_updates[port]++;
      if (packet.bytes[0] != DLLP_UPDATE_FC_NP) return;
      uint32_t dw = (uint32_t(packet.bytes[1]) << 16) | (uint32_t(packet.bytes[2]) << 8) | packet.bytes[3];
      log[port].push_back({cycle, (dw >> 14) & 0xFF, dw & 0xFFF});
    };
  }

  // Completion credits are infinite in both fields, so no UpdateFC CPL is due.
  for (int p = 0; p < NUM_PORTS; p++) {
    const Endpoint &ep = *sim.eps[p];
    sim.check(ep.peer_hdr_inf[FC_CPL] && ep.peer_data_inf[FC_CPL],
              strf("port %d: InitFC CPL advertised finite completion credits", p));
    sim.check(!ep.peer_hdr_inf[FC_NP], strf("port %d: InitFC NP advertised infinite NP header credits", p));
    sim.note(strf("port %d: %d NP header and %d data credits advertised", p, np_headers_left(ep), np_data_left(ep)));
  }

  std::vector<Failure> failures;
  uint64_t offset = 0x100000;
  for (int p : {0, 1}) {
    Endpoint &ep = *sim.eps[p];
    int full = np_headers_left(ep);
    for (bool no_header : {true, false}) {
      starve_np_case(sim, p, no_header, log[p], ar_cycles[p], offset, failures);
      uint64_t start = sim.cycle;
      while (np_headers_left(ep) != full && sim.cycle - start < 3 * SLOW_UPDATEFC) sim.step();
      std::string error;
      if (np_headers_left(ep) != full)
        error = strf("port %d: partner has %d NP header credits after every read was answered, expected %d", p,
                     np_headers_left(ep), full);
      if (!error.empty()) failures.push_back({0, error});
      sim.check(error.empty(), error);
    }
  }
  for (int p = 0; p < NUM_PORTS; p++)
    sim.check(cpl_updates[p] == 0, strf("port %d: %llu UpdateFC CPL sent for infinite completion credits", p,
                                        (unsigned long long)cpl_updates[p]));
  sim.dma->check_memory();
  for (int p = 0; p < NUM_PORTS; p++) sim.dma->check_errors(p);
  check_no_errors(sim, "after the starved partners");
  if (failures.empty()) return;
  auto worst = std::max_element(failures.begin(), failures.end(),
                                [](const Failure &a, const Failure &b) { return a.wait < b.wait; });
  fail(strf("%s (%zu UpdateFC failures)", worst->what.c_str(), failures.size()));
}

static RegisterTest reg_updatefc_starved_np_cpl("updatefc_starved_np_cpl", updatefc_starved_np_cpl);

}  // namespace tdy
