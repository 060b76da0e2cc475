#include <algorithm>

#include "tb.h"
#include "tdy_rc_regs.h"

namespace tdy {

// The gate-level model is the layout build with two ports behind a four-port
// shell, so only ports 0 and 1 are set up and ports 2 and 3 stay down.
constexpr int GATE_PORTS = 2;
constexpr uint32_t GATE_BUILD = (TDY_RC_GLB_BUILD_RESET_FULL & ~TDY_RC_GLB_BUILD_NUM_PORTS_MASK) |
                                (uint32_t(GATE_PORTS) << TDY_RC_GLB_BUILD_NUM_PORTS_SHIFT);

static void gate_setup(Sim &sim) {
  sim.reset();
  sim.start_links();
  for (int p = 0; p < GATE_PORTS; p++) wait_link_active(sim, p);

  regs_setup_basic(sim, GATE_BUILD);
  for (int p = 0; p < GATE_PORTS; p++) {
    program_bridge(sim, p);
    program_bar(sim, p);
  }
}

static void gate_smoke(Sim &sim) {
  gate_setup(sim);

  // ECAM READS
  for (int p = 0; p < GATE_PORTS; p++) {
    CfgResult root = cfg_read(sim, 0, p, 0, 0x00);
    uint32_t want = TDY_RC_CFG_VENDOR_ID | (TDY_RC_CFG_DEVICE_ID << 16);
    sim.check(root.data == want, strf("port %d: root port ID %08x, expected %08x", p, root.data, want));
    const Endpoint &ep = *sim.eps[p];
    CfgResult id = cfg_read(sim, sim.ref->bridge[p].sec, 0, 0, 0x00);
    uint32_t ep_id = ep.vendor_id | (uint32_t(ep.device_id) << 16);
    sim.check(id.resp == OKAY && id.data == ep_id,
              strf("port %d: endpoint ID %08x (response %d), expected %08x", p, id.data, id.resp, ep_id));
  }

  // OUTBOUND WRITES, THEN READS
  // The reference model predicts every read beat from the endpoint memory.
  // Writes and reads of different IDs are not ordered, so the reads wait.
  std::vector<std::pair<uint64_t, std::pair<int, int>>> bursts;
  for (int i = 0; i < 24; i++) {
    int port = i % GATE_PORTS;
    uint64_t page = port_mem_base(port) + 0x1000 * uint64_t(sim.rand_range(0, 7));
    int size = sim.chance(0.5) ? 6 : int(sim.rand_range(2, 6));
    int beats = int(sim.rand_range(1, std::min<uint64_t>(16, 4096 >> size)));
    uint64_t offset = sim.rand_range(0, (4096 - (uint64_t(beats) << size)) >> size) << size;
    bursts.push_back({page + offset, {beats, size}});
    if (i % 3 == 0) axi_write(sim, uint8_t(sim.rand_range(0, 15)), page + offset, beats, size, 1.0);
  }
  wait_idle(sim, 200000);
  sim.run_until([&] { return sim.ref->writes_drained(); }, 100000, "posted writes to reach the endpoints");
  for (const auto &burst : bursts)
    axi_read(sim, uint8_t(sim.rand_range(0, 15)), burst.first, burst.second.first, burst.second.second);
  wait_idle(sim, 200000);

  // INBOUND DMA WRITES
  InWindow host;
  host.enable = true;
  host.base = HOST_PCIE_BASE;
  host.size_log2 = HOST_WINDOW_LOG2;
  host.translation = HOST_AXI_BASE;
  regs_set_inbound_window(sim, 0, host);
  regs_set_axi_ctl(sim, 3, false);
  for (int p = 0; p < GATE_PORTS; p++)
    sim.check(sim.eps[p]->captured_bus == sim.ref->bridge[p].sec, strf("port %d: endpoint bus number", p));
  for (int i = 0; i < 32; i++) {
    int port = i % GATE_PORTS;
    uint64_t offset = sim.rand_range(0, 0xFFFF);
    uint64_t room = 4096 - offset % 4096;
    int bytes = int(std::min<uint64_t>(room, sim.rand_range(1, 128)));
    sim.eps[port]->dma_write(host_pcie(port, offset), random_bytes(sim, bytes));
  }
  wait_dma_idle(sim, 100000);
  wait_idle(sim, 100000);
  sim.dma->check_memory();
  for (int p = 0; p < GATE_PORTS; p++) sim.dma->check_errors(p);
  sim.note(strf("%llu bursts checked", (unsigned long long)sim.dma->bursts_checked));
}

static RegisterTest reg_gate_smoke("gate_smoke", gate_smoke);

}  // namespace tdy
