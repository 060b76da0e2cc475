#include "tb.h"
#include "tdy_rc_regs.h"

namespace tdy {

constexpr int FAST_TICK = 4;

// Fixed mix of 256-byte writes and 512-byte reads on the first ports. Reads
// use the upper half of the region, so no read meets an outstanding write.
// Two ports ask for less than the AXI channels carry, so the links set the pace.
constexpr int LOADED_PORTS = 2;

static uint64_t run_workload(Sim &sim, uint64_t region, int rounds) {
  uint64_t payload = 0;
  for (int i = 0; i < rounds; i++)
    for (int p = 0; p < LOADED_PORTS; p++) {
      uint64_t addr = port_mem_base(p) + region + 0x200 * (i % 64);
      if (i % 3 == 2) {
        axi_read(sim, uint8_t(0x10 + p), addr + 0x8000, 8, 6);
        payload += 512;
      } else {
        axi_write(sim, uint8_t(0x20 + p), addr, 4, 6, 1.0);
        payload += 256;
      }
    }
  return payload;
}

static uint64_t timed_workload(Sim &sim, uint64_t region, int rounds) {
  uint64_t start = sim.cycle;
  run_workload(sim, region, rounds);
  wait_idle(sim, 2000000);
  sim.run_until([&] { return sim.ref->writes_drained(); }, 200000, "posted writes to reach the endpoints");
  return sim.cycle - start;
}

// LINK ERRORS

static void link_err(Sim &sim) {
  setup_fabric(sim);
  sim.cpu->r_backpressure = sim.cpu->b_backpressure = 0;
  sim.cpu->valid_gap = 0;
  const int rounds = 384;
  uint64_t payload = 0;
  for (int i = 0; i < rounds; i++) payload += (i % 3 == 2) ? 512 : 256;
  uint64_t clean = timed_workload(sim, 0x0000, rounds);
  for (int p = 0; p < NUM_PORTS; p++) regs_clear_status(sim, p);

  for (int p = 0; p < NUM_PORTS; p++) {
    sim.macs[p]->cfg.tx_corrupt_rate = 1.0 / 500;
    sim.macs[p]->cfg.rx_corrupt_rate = 1.0 / 500;
    sim.macs[p]->cfg.dllp_drop_rate = 0.02;
    sim.eps[p]->nullify_rate = 1.0 / 500;
  }
  uint64_t noisy = 0;
  const int passes = 6;
  for (int pass = 0; pass < passes; pass++) noisy += timed_workload(sim, 0x10000 + 0x10000 * pass, rounds);

  double goodput = double(clean) * passes / double(noisy);
  uint64_t corrupted_tx = 0, corrupted_rx = 0, dropped = 0, bad_seen = 0, nullified = 0, replays = 0;
  for (int p = 0; p < NUM_PORTS; p++) {
    corrupted_tx += sim.macs[p]->tx_corrupted;
    corrupted_rx += sim.macs[p]->rx_corrupted;
    dropped += sim.macs[p]->dllps_dropped;
    bad_seen += sim.eps[p]->tlps_bad;
    nullified += sim.eps[p]->nullified_sent;
    replays += sim.eps[p]->replays;
    uint32_t unc = regs_unc_status(sim, p);
    sim.check(unc == 0, strf("port %d: transaction-layer error logged for link errors (UNC_STATUS %08x)", p, unc));
  }
  sim.note(strf("%llu TLPs corrupted towards the endpoints, %llu towards the block, %llu DLLPs dropped, %llu nullified by the"
                " endpoints, %llu endpoint replays",
                (unsigned long long)corrupted_tx, (unsigned long long)corrupted_rx, (unsigned long long)dropped,
                (unsigned long long)nullified, (unsigned long long)replays));
  sim.note(strf("goodput %.1f %% of the error-free run (%llu cycles clean, %llu per noisy pass, %llu payload bytes a pass)",
                100.0 * goodput, (unsigned long long)clean, (unsigned long long)(noisy / passes), (unsigned long long)payload));
  sim.check(bad_seen <= corrupted_tx, strf("endpoints saw %llu bad TLPs but only %llu were corrupted", (unsigned long long)bad_seen,
                                           (unsigned long long)corrupted_tx));
  sim.check(corrupted_tx + corrupted_rx > 0, "no TLP was corrupted, the run proves nothing");
  sim.check(goodput >= 0.85, strf("goodput %.1f %% is below 85 %%", 100.0 * goodput));
}

static RegisterTest reg_link_err("link_err", link_err);

// LINK LOSS MID-TLP
// On every port the link drops inside a TLP from the endpoint, and then inside
// one from the block.

static void link_back(Sim &sim, int port) {
  Endpoint &ep = *sim.eps[port];
  MacPort &mac = *sim.macs[port];

  // accesses in the first cycle of link up and of DL_Active
  sim.cpu->valid_gap = 0;
  sim.run_until([&] { return mac.up(); }, 20000, "link back up");
  axi_read(sim, 0x50, port_mem_base(port) + 0x9000, 1, 6);
  sim.run_until([&] { return ep.dl_state == 3; }, 20000, "endpoint in DL_Active");
  auto at_active = std::make_shared<AxiTxn>();
  at_active->id = 0x51;
  at_active->addr = port_mem_base(port) + 0x9040;
  at_active->forced = int(Outcome::OK_OR_UR);
  at_active->size = 6;
  sim.cpu->submit(at_active);
  wait_idle(sim, 20000);

  // normal service once the block is in DL_Active as well
  sim.run_until([&] { return ((regs_link_status(sim, port) & TDY_RC_PORT_LINK_STATUS_DL_STATE_MASK) >>
                              TDY_RC_PORT_LINK_STATUS_DL_STATE_SHIFT) == TDY_RC_DL_ACTIVE; },
                20000, "block in DL_Active");
  for (int i = 0; i < 8; i++) axi_read(sim, 0x52, port_mem_base(port) + 0xA000 + 0x40 * i, 1, 6);
  axi_write(sim, 0x53, port_mem_base(port) + 0xB000, 4, 6, 1.0);
  wait_idle(sim, 20000);
  CfgResult id = cfg_read(sim, sim.ref->bridge[port].sec, 0, 0, 0);
  sim.check(id.resp == OKAY, strf("port %d: configuration read after the link came back", port));
  sim.cpu->valid_gap = 0.1;
}

static void answered_after_loss(Sim &sim, int port, const char *where) {
  uint64_t lost_at = sim.cycle;
  sim.ref->forget_port(port);

  // every outstanding request answered once, within 4000 cycles
  uint64_t ur_before = sim.ref->counters["answered_ur"];
  wait_idle(sim, 4000);
  sim.note(strf("port %d, loss inside a %s TLP: all requests answered %llu cycles later, %llu as UR", port, where,
                (unsigned long long)(sim.cycle - lost_at), (unsigned long long)(sim.ref->counters["answered_ur"] - ur_before)));
  uint32_t unc = regs_unc_status(sim, port);
  sim.check(unc & TDY_RC_UNC_SURPRISE_DOWN, strf("port %d: surprise down not logged (UNC_STATUS %08x)", port, unc));
}

static void link_loss(Sim &sim) {
  setup_fabric(sim);
  for (int port = 0; port < NUM_PORTS; port++) {
    Endpoint &ep = *sim.eps[port];
    MacPort &mac = *sim.macs[port];
    ep.regions = {{0x0000, 0x8000, Behaviour::DELAY, 400}};
    regs_clear_status(sim, port);

    // received TLP cut: completions of 512-byte reads on their way
    for (int i = 0; i < 48; i++) axi_read(sim, uint8_t(i % 8), port_mem_base(port) + 0x200 * i, 8, 6);
    for (int i = 0; i < 16; i++) axi_write(sim, uint8_t(0x30 + i % 4), port_mem_base(port) + 0x10000 + 0x100 * i, 4, 6, 1.0);
    for (int p = 0; p < NUM_PORTS; p++)
      if (p != port) axi_read(sim, uint8_t(0x40 + p), port_mem_base(p) + 0x100, 4, 6);
    sim.run_until([&] { return sim.cpu->outstanding() >= 32; }, 20000, "reads to be in flight");
    sim.run_until([&] { return !ep.tl_out.empty(); }, 20000, "completions on the way");
    mac.drop_mid_rx_packet(3000);
    sim.run_until([&] { return !mac.up(); }, 20000, "link loss inside a received TLP");
    answered_after_loss(sim, port, "received");
    link_back(sim, port);

    // transmitted TLP cut: 256-byte writes and reads behind them
    regs_clear_status(sim, port);
    for (int i = 0; i < 16; i++) axi_write(sim, uint8_t(0x30 + i % 4), port_mem_base(port) + 0x20000 + 0x100 * i, 4, 6, 1.0);
    for (int i = 0; i < 8; i++) axi_read(sim, uint8_t(i % 8), port_mem_base(port) + 0x4000 + 0x200 * i, 8, 6);
    mac.drop_mid_tx_packet(1000);
    sim.run_until([&] { return !mac.up(); }, 20000, "link loss inside a transmitted TLP");
    answered_after_loss(sim, port, "transmitted");
    link_back(sim, port);
    ep.regions.clear();
  }
}

static RegisterTest reg_link_loss("link_loss", link_loss);

// TRANSMIT STALL

static void stall(Sim &sim) {
  sim.eps[3]->finite_credits = true;
  setup_fabric(sim);
  sim.tick_period = FAST_TICK;
  const uint32_t stall_us = 200;
  const uint64_t stall_cycles = stall_us * FAST_TICK;
  const uint64_t slack = 2 * FAST_TICK + 100;  // tick granularity and the posted-write path
  for (int p = 0; p < NUM_PORTS; p++) {
    regs_set_tx_stall(sim, p, stall_us);
    regs_set_cto(sim, p, 4000);
    regs_clear_status(sim, p);
  }

  // write gaps seen by the ports that keep working
  uint64_t last_b[NUM_PORTS] = {};
  uint64_t worst_gap[NUM_PORTS] = {};
  auto track = [&](const std::shared_ptr<AxiTxn> &txn, int port) {
    txn->done = [&, port](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) {
      if (last_b[port]) worst_gap[port] = std::max(worst_gap[port], sim.cycle - last_b[port]);
      last_b[port] = sim.cycle;
    };
  };
  auto write_round = [&](int skip, uint64_t region, int count) {
    for (int i = 0; i < count; i++)
      for (int p = 0; p < NUM_PORTS; p++) {
        if (p == skip) continue;
        auto txn = axi_write(sim, uint8_t(0x10 + p), port_mem_base(p) + region + 0x100 * (i % 64), 4, 6, 1.0);
        track(txn, p);
      }
  };

  // the endpoint behind port 0 stops acknowledging
  sim.eps[0]->send_acks = false;
  sim.ref->lossy[0] = true;
  for (int p = 0; p < NUM_PORTS; p++) last_b[p] = sim.cycle;
  write_round(-1, 0x0000, 200);
  wait_idle(sim, 400000);
  for (int p = 1; p < NUM_PORTS; p++)
    sim.check(worst_gap[p] <= stall_cycles + slack, strf("port %d: writes paused %llu cycles, stall limit %llu", p,
                                                         (unsigned long long)worst_gap[p], (unsigned long long)stall_cycles));
  sim.note(strf("longest pause of writes to ports 1 to 3: %llu, %llu, %llu cycles (limit %llu)", (unsigned long long)worst_gap[1],
                (unsigned long long)worst_gap[2], (unsigned long long)worst_gap[3], (unsigned long long)stall_cycles));
  uint32_t unc = regs_unc_status(sim, 0);
  sim.check(unc & TDY_RC_UNC_TX_STALL, strf("port 0: transmit stall not logged (UNC_STATUS %08x)", unc));
  sim.eps[0]->send_acks = true;

  // port 0 must carry writes again before the next measurement
  uint64_t received = sim.eps[0]->tlps_in;
  for (int i = 0; i < 8; i++) axi_write(sim, 0x10, port_mem_base(0) + 0x30000 + 0x100 * i, 4, 6, 1.0);
  wait_idle(sim, 400000);
  sim.run_until([&] { return sim.eps[0]->tlps_in > received + 8; }, 100000, "port 0 to deliver writes after its stall");
  sim.step(2000);

  // every tag of port 2 held by reads that never complete, then a configuration write to it
  sim.eps[2]->regions = {{0x20000, 0x30000, Behaviour::DROP, 0}};
  for (int i = 0; i < 64; i++) axi_read(sim, uint8_t(0x60 + i % 8), port_mem_base(2) + 0x20000 + 0x40 * i, 1, 6);
  sim.step(500);
  auto cfg = std::make_shared<AxiTxn>();
  cfg->write = true;
  cfg->id = 0x70;
  cfg->addr = ecam_addr(sim, sim.ref->bridge[2].sec, 0, 0, 0x04);
  cfg->size = 2;
  cfg->wdata.assign(1, Bytes(AXI_BYTES, 0));
  cfg->wdata[0][4] = 0x02;
  cfg->wstrb.assign(1, 0xFull << 4);
  cfg->forced = int(Outcome::SLVERR);
  sim.cpu->submit(cfg);
  for (int p = 0; p < NUM_PORTS; p++) {
    last_b[p] = sim.cycle;
    worst_gap[p] = 0;
  }
  write_round(2, 0x40000, 60);
  uint64_t cfg_start = sim.cycle;
  sim.run_until([&] { return !cfg->resp.empty() || sim.cycle - cfg_start > stall_cycles + slack; }, stall_cycles * 4, "");
  sim.check(!cfg->resp.empty(), strf("configuration write behind held tags not answered within %llu cycles",
                                     (unsigned long long)(stall_cycles + slack)));
  wait_idle(sim, 4000 * FAST_TICK + 20000);
  for (int p : {0, 1, 3})
    sim.check(worst_gap[p] <= stall_cycles + slack, strf("port %d: writes paused %llu cycles behind the configuration write", p,
                                                          (unsigned long long)worst_gap[p]));
  sim.note(strf("longest pause of writes to ports 0, 1 and 3 behind the configuration write: %llu, %llu, %llu cycles",
                (unsigned long long)worst_gap[0], (unsigned long long)worst_gap[1], (unsigned long long)worst_gap[3]));

  // the endpoint behind port 3 stops returning posted credits
  sim.eps[3]->return_credits = false;
  sim.ref->lossy[3] = true;
  for (int p = 0; p < NUM_PORTS; p++) {
    last_b[p] = sim.cycle;
    worst_gap[p] = 0;
  }
  write_round(-1, 0x80000, 120);
  wait_idle(sim, 400000);
  for (int p : {0, 1, 2})
    sim.check(worst_gap[p] <= stall_cycles + slack, strf("port %d: writes paused %llu cycles behind port 3 without credits", p,
                                                         (unsigned long long)worst_gap[p]));
  sim.note(strf("longest pause of writes to ports 0 to 2 behind port 3: %llu, %llu, %llu cycles", (unsigned long long)worst_gap[0],
                (unsigned long long)worst_gap[1], (unsigned long long)worst_gap[2]));
  unc = regs_unc_status(sim, 3);
  sim.check(unc & TDY_RC_UNC_TX_STALL, strf("port 3: transmit stall not logged (UNC_STATUS %08x)", unc));
  sim.run_until([&] { return sim.ref->writes_drained(); }, 100000, "posted writes to reach the endpoints");
}

static RegisterTest reg_stall("stall", stall);

}  // namespace tdy
