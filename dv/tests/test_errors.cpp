#include "tb.h"
#include "tdy_rc_regs.h"

namespace tdy {

// The tick runs every FAST_TICK cycles so that microsecond limits stay short.
constexpr int FAST_TICK = 4;

static void expect_status(Sim &sim, int port, uint32_t bits, const char *what) {
  uint32_t status = regs_unc_status(sim, port);
  sim.check((status & bits) == bits, strf("port %d: UNC_STATUS %08x lacks %s (%08x)", port, status, what, bits));
}

static uint64_t answered_within(Sim &sim, const std::shared_ptr<AxiTxn> &txn, uint64_t timeout) {
  uint64_t start = sim.cycle;
  sim.run_until([&] { return !txn->resp.empty() && (txn->write || txn->rdata.size() == size_t(txn->len) + 1); }, timeout,
                strf("answer to the access at %llx", (unsigned long long)txn->addr));
  return sim.cycle - start;
}

static void errors(Sim &sim) {
  setup_fabric(sim);
  sim.tick_period = FAST_TICK;
  Endpoint &ep = *sim.eps[0];
  uint64_t base = port_mem_base(0);
  regs_set_cto(sim, 0, 500);
  regs_clear_status(sim, 0);

  ep.regions = {{0x10000, 0x11000, Behaviour::UR, 0},       {0x11000, 0x12000, Behaviour::CA, 0},
                {0x12000, 0x13000, Behaviour::POISON, 0},   {0x13000, 0x14000, Behaviour::DROP, 0},
                {0x14000, 0x15000, Behaviour::MALFORMED, 0}, {0x15000, 0x16000, Behaviour::SPLIT64, 0}};

  // completion status and content errors, one at a time
  axi_read(sim, 1, base + 0x10040, 4, 6);
  wait_idle(sim, 20000);
  regs_set_ur_modes(sim, false, false);
  axi_read(sim, 1, base + 0x10100, 2, 6);
  axi_write(sim, 1, 0x10000000, 1, 6, 1.0);  // memory window, no bridge window
  wait_idle(sim, 20000);
  regs_set_ur_modes(sim, false, true);
  axi_read(sim, 2, base + 0x11000, 2, 6);
  wait_idle(sim, 20000);
  for (int p = 1; p < NUM_PORTS; p++) {
    sim.eps[p]->regions = {{0x11000, 0x12000, Behaviour::CA, 0}};
    axi_read(sim, uint8_t(0x20 + p), port_mem_base(p) + 0x11000 + 0x40 * p, 2, 6);
  }
  wait_idle(sim, 20000);
  for (int p = 1; p < NUM_PORTS; p++) sim.eps[p]->regions.clear();
  axi_read(sim, 3, base + 0x12000, 4, 6);
  wait_idle(sim, 20000);
  expect_status(sim, 0, TDY_RC_UNC_POISONED, "POISONED");
  axi_read(sim, 4, base + 0x14000, 2, 6);
  wait_idle(sim, 20000);
  expect_status(sim, 0, TDY_RC_UNC_MALFORMED, "MALFORMED");
  auto timed_out = axi_read(sim, 5, base + 0x13000, 1, 6);
  uint64_t waited = answered_within(sim, timed_out, 500 * FAST_TICK + 4000);
  sim.check(waited >= 500 * FAST_TICK, strf("completion timeout answered after %llu cycles, limit %d", (unsigned long long)waited, 500 * FAST_TICK));
  expect_status(sim, 0, TDY_RC_UNC_CPL_TIMEOUT, "CPL_TIMEOUT");

  // splits at every 64-byte boundary, unaligned start
  axi_read(sim, 6, base + 0x15024, 16, 6);
  axi_read(sim, 6, base + 0x15800, 32, 4);
  wait_idle(sim, 20000);

  // unexpected completion, and an unexpected CplLk on every port
  regs_clear_status(sim, 0);
  ep.send_unexpected_completion(0x3F);
  sim.step(2000);
  expect_status(sim, 0, TDY_RC_UNC_UNEXPECTED_CPL, "UNEXPECTED_CPL");
  for (int p = 0; p < NUM_PORTS; p++) {
    regs_clear_status(sim, p);
    Tlp locked;
    locked.type = 0x0B;
    locked.completer_id = uint16_t(sim.ref->bridge[p].sec) << 8;
    locked.requester_id = uint16_t(sim.ref->root_bus << 8 | p << 3);
    locked.tag = 0x3E;
    locked.byte_count = 4;
    sim.eps[p]->queue_tlp(locked);
  }
  sim.step(2000);
  for (int p = 0; p < NUM_PORTS; p++) expect_status(sim, p, TDY_RC_UNC_UNEXPECTED_CPL, "UNEXPECTED_CPL after a CplLk");
  uint32_t severity = sim.apb->read(TDY_RC_PORT_REG(0, TDY_RC_PORT_UNC_SEVERITY));
  if (!(severity & TDY_RC_UNC_UNEXPECTED_CPL)) {
    uint32_t cor = regs_cor_status(sim, 0);
    sim.check(cor & TDY_RC_COR_ADVISORY_NF, strf("port 0: unexpected completion not reported as advisory (COR_STATUS %08x)", cor));
  }

  // configuration UR in both modes
  int bus = sim.ref->bridge[1].sec;
  cfg_read(sim, bus, 0, 3, 0x00);
  regs_set_ur_modes(sim, true, true);
  cfg_read(sim, bus, 0, 3, 0x00);
  cfg_write(sim, bus, 0, 3, 0x04, 0);
  regs_set_ur_modes(sim, false, true);

  // CRS retried by hardware within the limit on every port, beyond it on port 1
  for (int p = 0; p < NUM_PORTS; p++) {
    regs_set_crs(sim, p, 20, 1000);
    uint64_t retries_before = sim.ref->cfg_retries_seen;
    sim.eps[p]->crs_remaining = 3;
    CfgResult id = cfg_read(sim, sim.ref->bridge[p].sec, 0, 0, 0x00);
    sim.check(id.resp == OKAY, strf("port %d: configuration read after three CRS completions", p));
    sim.check(sim.ref->cfg_retries_seen - retries_before == 3,
              strf("port %d: %llu retries seen for three CRS completions", p,
                   (unsigned long long)(sim.ref->cfg_retries_seen - retries_before)));
  }
  sim.eps[1]->crs_remaining = 100000;
  regs_set_crs(sim, 1, 20, 200);
  cfg_read(sim, bus, 0, 0, 0x00, 400000);
  sim.eps[1]->crs_remaining = 0;

  // CRS Software Visibility
  uint32_t root_control = cfg_read(sim, 0, 1, 0, ROOT_PCIE_CAP + 0x1C).data;
  cfg_write(sim, 0, 1, 0, ROOT_PCIE_CAP + 0x1C, root_control | 0x10, 0x3);
  sim.ref->bridge[1].crs_sv = true;
  sim.eps[1]->crs_remaining = 1;
  cfg_read(sim, bus, 0, 0, 0x00);
  sim.eps[1]->crs_remaining = 1;
  cfg_read(sim, bus, 0, 0, 0x08);  // not the Vendor ID: retried
  cfg_write(sim, 0, 1, 0, ROOT_PCIE_CAP + 0x1C, root_control & ~0x10u, 0x3);
  sim.ref->bridge[1].crs_sv = false;

  // a port whose link is down answers at once
  sim.macs[3]->drop_link(UINT64_MAX / 2);
  sim.step(200);
  auto down_read = axi_read(sim, 7, port_mem_base(3) + 0x100, 2, 6);
  uint64_t latency = answered_within(sim, down_read, 2000);
  sim.check(latency < 200, strf("read to a port whose link is down answered after %llu cycles", (unsigned long long)latency));
  cfg_read(sim, sim.ref->bridge[3].sec, 0, 0, 0x00);

  // window miss
  axi_read(sim, 8, 0x300000000ull, 1, 6);
  axi_write(sim, 8, 0x300000040ull, 1, 6, 1.0);
  wait_idle(sim, 20000);
  sim.check(sim.mem->activity_cycles == 0, "AXI managers were active although no inbound request was sent");
}

static RegisterTest reg_errors("errors", errors);

// COMPLETION AFTER ITS TIMEOUT

static void late_cpl(Sim &sim) {
  setup_fabric(sim);
  sim.tick_period = FAST_TICK;
  const uint32_t cto_us = 250;
  const uint64_t cto_cycles = cto_us * FAST_TICK;

  // every port, with 8-bit and then 10-bit tags
  for (int port = 0; port < NUM_PORTS; port++) {
    Endpoint &ep = *sim.eps[port];
    uint64_t base = port_mem_base(port);
    regs_set_cto(sim, port, cto_us);
    for (int mode = 0; mode < 2; mode++) {
      bool tag10 = mode == 1;
      uint32_t control2 = cfg_read(sim, 0, port, 0, ROOT_PCIE_CAP + 0x28).data;
      control2 = tag10 ? (control2 | (1u << 12)) : (control2 & ~(1u << 12));
      cfg_write(sim, 0, port, 0, ROOT_PCIE_CAP + 0x28, control2, 0x3);
      sim.ref->bridge[port].tag10 = tag10;
      regs_clear_status(sim, port);

      // read A completes after its timeout, read B is in flight when it lands
      ep.regions = {{0x20000, 0x21000, Behaviour::LATE, cto_cycles + 300},
                    {0x30000, 0x31000, Behaviour::DELAY, 0}};
      size_t first_tag = ep.tags_seen.size();
      auto a = axi_read(sim, 1, base + 0x20000 + 0x40 * mode, 1, 6);
      answered_within(sim, a, cto_cycles + 4000);
      sim.check(!ep.tl_out.empty(), strf("port %d: late completion not queued at the endpoint", port));
      uint64_t late_due = ep.tl_out.empty() ? sim.cycle : ep.tl_out.begin()->first;
      ep.regions[1].cycles = late_due - sim.cycle + 200;
      sim.check(ep.regions[1].cycles + 300 < cto_cycles, strf("port %d: read B would time out itself", port));
      auto b = axi_read(sim, 1, base + 0x30000 + 0x40 * mode, 1, 6);
      answered_within(sim, b, 10000);
      sim.step(200);
      const char *tags = tag10 ? "10-bit" : "8-bit";
      uint32_t status = regs_unc_status(sim, port);
      sim.check(status & TDY_RC_UNC_CPL_TIMEOUT, strf("port %d, %s tags: no completion timeout logged (%08x)", port, tags, status));
      sim.check(status & TDY_RC_UNC_UNEXPECTED_CPL,
                strf("port %d, %s tags: late completion not logged as unexpected (%08x)", port, tags, status));
      if (ep.tags_seen.size() >= first_tag + 2)
        sim.note(strf("port %d, %s tags: timed-out read used tag %03x, the next read tag %03x", port, tags,
                      ep.tags_seen[first_tag], ep.tags_seen[first_tag + 1]));
    }
    ep.regions.clear();
  }

  // the first split is poisoned, the rest arrives after four more reads
  Endpoint &ep = *sim.eps[0];
  uint64_t base = port_mem_base(0);
  regs_clear_status(sim, 0);
  ep.regions = {{0x40000, 0x41000, Behaviour::POISON_FIRST_LATE_REST, 3 * cto_cycles},
                {0x50000, 0x51000, Behaviour::DELAY, 600}};
  size_t first_tag = ep.tags_seen.size();
  auto poisoned = axi_read(sim, 2, base + 0x40000, 2, 6);
  answered_within(sim, poisoned, 4000);
  for (int i = 0; i < 4; i++) {
    sim.step(cto_cycles / 2);
    auto reuse = axi_read(sim, 2, base + 0x41000 + 0x80 * i, 2, 6);
    answered_within(sim, reuse, 4000);
  }
  sim.check(!ep.tl_out.empty(), "late split not queued at the endpoint");
  uint64_t late_due = ep.tl_out.empty() ? sim.cycle : ep.tl_out.begin()->first;
  if (late_due > sim.cycle + 300) sim.step(late_due - sim.cycle - 300);
  auto in_flight = axi_read(sim, 2, base + 0x50000, 2, 6);
  answered_within(sim, in_flight, 4 * cto_cycles);
  sim.step(200);
  uint32_t status = regs_unc_status(sim, 0);
  sim.check(status & TDY_RC_UNC_POISONED, strf("poisoned split not logged (%08x)", status));
  sim.check(status & TDY_RC_UNC_UNEXPECTED_CPL, strf("late split not logged as unexpected (%08x)", status));
  int reuses = 0;
  for (size_t i = first_tag + 1; i < ep.tags_seen.size(); i++)
    if ((ep.tags_seen[i] & 0x3F) == (ep.tags_seen[first_tag] & 0x3F)) reuses++;
  sim.note(strf("entry %d of the poisoned read was reused %d times before its late split", ep.tags_seen[first_tag] & 0x3F, reuses));
}

static RegisterTest reg_late_cpl("late_cpl", late_cpl);

}  // namespace tdy
