#include "tb.h"
#include "tdy_rc_regs.h"

namespace tdy {

static std::shared_ptr<AxiTxn> narrow_read(Sim &sim, uint64_t addr, int size, int beats = 1) {
  auto txn = axi_read(sim, 0x21, addr, beats, size);
  wait_idle(sim, 20000);
  return txn;
}

// ROOT PORT HEADERS

static void ecam_rp(Sim &sim) {
  sim.reset();
  regs_setup_basic(sim);
  for (int p = 0; p < NUM_PORTS; p++) {
    CfgResult id = cfg_read(sim, 0, p, 0, 0x00);
    uint32_t want = TDY_RC_CFG_VENDOR_ID | (TDY_RC_CFG_DEVICE_ID << 16);
    sim.check(id.data == want, strf("port %d: Vendor/Device ID %08x, expected %08x", p, id.data, want));
    CfgResult cls = cfg_read(sim, 0, p, 0, 0x08);
    sim.check((cls.data >> 8) == TDY_RC_CFG_CLASS_CODE, strf("port %d: class code %06x", p, cls.data >> 8));
    CfgResult type = cfg_read(sim, 0, p, 0, 0x0C);
    sim.check(((type.data >> 16) & 0x7F) == 1, strf("port %d: header type %02x", p, (type.data >> 16) & 0xFF));

    // windows reset closed
    CfgResult closed = cfg_read(sim, 0, p, 0, 0x20);
    sim.check((closed.data & 0xFFF0FFF0) == 0x0000FFF0, strf("port %d: memory base/limit reset value %08x", p, closed.data));

    // bus numbers and memory window read back
    uint32_t buses = 0x00u | (uint32_t(0x20 + p) << 8) | (uint32_t(0x2F + p) << 16);
    sim.check(cfg_write(sim, 0, p, 0, 0x18, buses, 0x7) == OKAY, strf("port %d: bus number write", p));
    CfgResult bus_rb = cfg_read(sim, 0, p, 0, 0x18);
    sim.check((bus_rb.data & 0xFFFFFF) == buses, strf("port %d: bus numbers read %06x, wrote %06x", p, bus_rb.data & 0xFFFFFF, buses));
    uint32_t window = 0x8F008000u + 0x00100010u * p;
    cfg_write(sim, 0, p, 0, 0x20, window);
    CfgResult win_rb = cfg_read(sim, 0, p, 0, 0x20);
    sim.check((win_rb.data & 0xFFF0FFF0) == window, strf("port %d: memory base/limit %08x, wrote %08x", p, win_rb.data, window));

    // one byte of the DW at a time
    for (int byte = 0; byte < 4; byte++) {
      auto txn = narrow_read(sim, ecam_addr(sim, 0, p, 0, 0x18 + byte), 0);
      uint8_t got = txn->rdata[0][(0x18 + byte) % AXI_BYTES];
      sim.check(got == uint8_t(bus_rb.data >> (8 * byte)), strf("port %d: byte read at 18h+%d gave %02x", p, byte, got));
    }

    // PCI Express capability on the list, Root Port type
    int cap = find_cap(sim, 0, p, 0x10);
    sim.check(cap == TDY_RC_CFG_PCIE_CAP, strf("port %d: PCI Express capability at %02x", p, cap));
    if (cap) {
      uint32_t caps = cfg_read(sim, 0, p, 0, cap).data;
      sim.check(((caps >> 20) & 0xF) == 0x4, strf("port %d: device/port type %x, expected Root Port", p, (caps >> 20) & 0xF));
    }
  }

  // master aborts and shapes the model predicts
  narrow_read(sim, ecam_addr(sim, 0, NUM_PORTS, 0, 0), 2);       // device above the ports
  narrow_read(sim, ecam_addr(sim, 0, 0, 1, 0), 2);               // function 1 of a root port
  narrow_read(sim, ecam_addr(sim, 0, 0, 0, 0), 3);               // 8 bytes: SLVERR
  narrow_read(sim, ecam_addr(sim, 0, 0, 0, 0), 2, 2);            // two beats: SLVERR
  regs_set_ur_modes(sim, true, true);
  narrow_read(sim, ecam_addr(sim, 0, NUM_PORTS, 0, 0), 2);
  regs_set_ur_modes(sim, false, true);
}

static RegisterTest reg_ecam_rp("ecam_rp", ecam_rp);

// ENDPOINTS THROUGH EACH PORT

static void ecam_ep(Sim &sim) {
  setup_fabric(sim, false);
  uint64_t cfg_seen_cycle[NUM_PORTS] = {};
  for (int p = 0; p < NUM_PORTS; p++)
    sim.eps[p]->on_request = [&sim, &cfg_seen_cycle](int port, const Tlp &tlp) {
      if (tlp.kind() == K_CFG0_WR) cfg_seen_cycle[port] = sim.cycle;
      sim.ref->on_request(port, tlp);
    };

  for (int p = 0; p < NUM_PORTS; p++) {
    Endpoint &ep = *sim.eps[p];
    int bus = sim.ref->bridge[p].sec;
    CfgResult id = cfg_read(sim, bus, 0, 0, 0x00);
    uint32_t want = ep.vendor_id | (uint32_t(ep.device_id) << 16);
    sim.check(id.resp == OKAY && id.data == want, strf("port %d: endpoint ID %08x resp %d, expected %08x", p, id.data, id.resp, want));

    // BAR sizing, then the BAR itself
    for (int bar = 0; bar < 2; bar++) {
      cfg_write(sim, bus, 0, 0, 0x10 + 4 * bar, 0xFFFFFFFF);
      CfgResult size = cfg_read(sim, bus, 0, 0, 0x10 + 4 * bar);
      uint32_t mask = ~(ep.bar_size[bar] - 1);
      sim.check(size.data == mask, strf("port %d: BAR%d sizing read %08x, expected %08x", p, bar, size.data, mask));
    }
    uint64_t before = sim.cycle;
    int resp = cfg_write(sim, bus, 0, 0, 0x10, uint32_t(port_mem_base(p)));
    sim.check(resp == OKAY, strf("port %d: BAR0 write resp %d", p, resp));
    sim.check(cfg_seen_cycle[p] > before && sim.cycle > cfg_seen_cycle[p] + uint64_t(sim.macs[p]->cfg.latency),
              strf("port %d: B of the configuration write came before its completion could arrive", p));
    CfgResult bar = cfg_read(sim, bus, 0, 0, 0x10);
    sim.check(bar.data == uint32_t(port_mem_base(p)), strf("port %d: BAR0 reads %08x", p, bar.data));
    cfg_write(sim, bus, 0, 0, 0x04, 0x2, 0x3);

    // other devices on the secondary bus, and Type 1 requests below it
    cfg_read(sim, bus, 1, 0, 0x00);
    cfg_read(sim, bus + 1, 0, 0, 0x00);
    cfg_write(sim, bus + 1, 0, 0, 0x04, 0x2, 0x3);
    cfg_read(sim, bus, 0, 1, 0x00);
  }

  // endpoint memory through the new BARs
  for (int p = 0; p < NUM_PORTS; p++) axi_read(sim, uint8_t(p), port_mem_base(p) + 0x40, 1, 6);
  wait_idle(sim, 20000);
}

static RegisterTest reg_ecam_ep("ecam_ep", ecam_ep);

}  // namespace tdy
