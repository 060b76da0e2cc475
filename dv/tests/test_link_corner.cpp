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

}  // namespace tdy
