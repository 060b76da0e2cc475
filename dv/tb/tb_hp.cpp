#include "tb_hp.h"

#include "tdy_rc_regs.h"

namespace tdy {

constexpr uint64_t ROOT_MSI_BASE = 0x0310000000ull;  // Message Address of the root ports, 64 bytes apart
constexpr int ROOT_MSI_LOG2 = 12;
constexpr int CFG_COMMAND = 0x04;
constexpr uint32_t COMMAND_INTX_DISABLE = 1u << 10;
constexpr uint32_t STATUS_INTX = 1u << 19;

uint32_t expected_slot_caps(bool hotplug, int port, uint32_t power_fields) {
  if (!hotplug) return 0;
  return SLOT_CAPS_SURPRISE | SLOT_CAPS_HOTPLUG_CAPABLE | (power_fields & SLOT_CAPS_POWER_MASK) | SLOT_CAPS_NO_COMMAND_COMPLETED |
         (uint32_t(port) << SLOT_CAPS_SLOT_NUMBER_SHIFT);
}

HpBench::HpBench(Sim &sim) : sim_(sim) {
  for (int p = 0; p < NUM_PORTS; p++) hook_device(p, true);

  // Root port MSIs stop here, every other burst goes on to the inbound model.
  AxiMemory &mem = *sim_.mem;
  next_aw_ = mem.on_aw;
  next_w_ = mem.on_w_last;
  next_b_ = mem.on_b;
  mem.on_aw = [this](const MemBurst &m) {
    if (!root_msi(m.addr)) {
      if (next_aw_) next_aw_(m);
      return;
    }
    int port = int((m.addr - ROOT_MSI_BASE) / 0x40);
    sim_.check(m.port == port && m.beats == 1 && m.cache == 0x3 && m.user == uint16_t(sim_.ref->root_bus << 8 | port << 3),
               strf("root port MSI AW addr %llx from port %d len %d cache %x user %04x, expected port %d len 0 cache 3 user %04x",
                    (unsigned long long)m.addr, m.port, m.beats - 1, m.cache, m.user, port, sim_.ref->root_bus << 8 | port << 3));
  };
  mem.on_w_last = [this](const MemBurst &m) {
    if (!root_msi(m.addr)) {
      if (next_w_) next_w_(m);
      return;
    }
    int port = int((m.addr - ROOT_MSI_BASE) / 0x40);
    uint64_t addr = msi_addr(port);
    int lane = int(addr % AXI_BYTES);
    bool same = m.strobe.size() == 1 && m.strobe[0] == (0xFull << lane) && m.data[0][lane] == uint8_t(msi_data_[port]) &&
                m.data[0][lane + 1] == uint8_t(msi_data_[port] >> 8) && m.data[0][lane + 2] == 0 && m.data[0][lane + 3] == 0;
    sim_.check(same, strf("port %d root port MSI: strobe or data differ from the Message Address %llx and Message Data %04x",
                          port, (unsigned long long)addr, msi_data_[port]));
    for (int i = 0; i < 4; i++) sim_.dma->image[addr + i] = m.data[0][lane + i];
    msis_[port]++;
    last_msi_cycle_[port] = sim_.cycle;
  };
  mem.on_b = [this](const MemBurst &m) {
    if (!root_msi(m.addr) && next_b_) next_b_(m);
  };
  sim_.monitors.push_back([this] { monitor(); });
}

// The hooks point into this object, so they go with it.
HpBench::~HpBench() {
  sim_.monitors.clear();
  sim_.dma->attach();
  Sim *sim = &sim_;
  for (auto &ep : sim_.eps) ep->on_request = [sim](int port, const Tlp &tlp) { sim->ref->on_request(port, tlp); };
}

void HpBench::hook_device(int port, bool to_reference) {
  Endpoint &ep = *sim_.eps[port];
  Sim *sim = &sim_;
  std::function<void(int, const Tlp &)> next = ep.on_request;
  if (!next && to_reference) next = [sim](int p, const Tlp &tlp) { sim->ref->on_request(p, tlp); };
  ep.on_request = [this, next](int p, const Tlp &tlp) {
    if (tlp.kind() == K_MSG) {
      if (message_code(tlp) == MSG_SET_SLOT_POWER_LIMIT && tlp.payload.size() == 4) {
        power_messages[p].push_back({sim_.cycle, tlp.payload[0], uint8_t(tlp.payload[1] & 0x3)});
        sim_.check(tlp.fmt == 3 && tlp.type == 0x14 && tlp.length == 1 && (tlp.payload[1] & 0xFC) == 0 &&
                       tlp.payload[2] == 0 && tlp.payload[3] == 0,
                   strf("port %d: Set_Slot_Power_Limit with fields other than the message document gives: %s", p, tlp.str().c_str()));
      } else {
        other_messages[p]++;
      }
    }
    if (next) next(p, tlp);
  };
}

// SLOT AND DEVICE

void HpBench::remove(int port) {
  set_present(port, false);
  sim_.macs[port]->drop_link(UINT64_MAX / 2);
}

// The new device takes the place of the old one behind the MAC. The old
// object is kept, because the models may still hold it for this cycle.
Endpoint &HpBench::insert(int port, std::unique_ptr<Endpoint> device) {
  removed_.push_back(std::move(sim_.eps[port]));
  sim_.eps[port] = std::move(device);
  Endpoint &ep = *sim_.eps[port];
  sim_.macs[port]->ep = &ep;
  DmaModel *dma = sim_.dma.get();
  ep.on_sent = [dma](int p, const Bytes &tlp) { dma->on_sent(p, tlp); };
  ep.on_completion = [dma](int p, const Tlp &tlp) { dma->on_completion(p, tlp); };
  hook_device(port, false);
  set_present(port, true);
  return ep;
}

// ROOT PORT REGISTERS

uint32_t HpBench::slot_status(int port) { return cfg_read(sim_, sim_.ref->root_bus, port, 0, CFG_SLOT_CONTROL).data >> 16; }
uint32_t HpBench::slot_control(int port) { return cfg_read(sim_, sim_.ref->root_bus, port, 0, CFG_SLOT_CONTROL).data & 0xFFFF; }

void HpBench::write_slot_control(int port, uint32_t control) {
  cfg_write(sim_, sim_.ref->root_bus, port, 0, CFG_SLOT_CONTROL, control & 0xFFFF, 0x3);
}

void HpBench::clear_slot_status(int port, uint32_t bits) {
  cfg_write(sim_, sim_.ref->root_bus, port, 0, CFG_SLOT_CONTROL, bits << 16, 0xC);
}

void HpBench::set_link_disable(int port, bool disable) {
  cfg_write(sim_, sim_.ref->root_bus, port, 0, CFG_LINK_CONTROL, disable ? LINK_CONTROL_DISABLE : 0, 0x1);
}

uint64_t HpBench::msi_addr(int port) const { return ROOT_MSI_BASE + 0x40 * uint64_t(port) + 4 * uint64_t(port % 4); }

bool HpBench::root_msi(uint64_t addr) const { return (addr >> ROOT_MSI_LOG2) == (ROOT_MSI_BASE >> ROOT_MSI_LOG2); }

void HpBench::root_msi_setup(int port, uint16_t data) {
  msi_data_[port] = data;
  uint64_t addr = msi_addr(port);
  uint8_t bus = sim_.ref->root_bus;
  cfg_write(sim_, bus, port, 0, TDY_RC_CFG_MSI_CAP + 4, uint32_t(addr));
  cfg_write(sim_, bus, port, 0, TDY_RC_CFG_MSI_CAP + 8, uint32_t(addr >> 32));
  cfg_write(sim_, bus, port, 0, TDY_RC_CFG_MSI_CAP + 0xC, data, 0x3);
}

void HpBench::root_msi_enable(int port, bool enable) {
  cfg_write(sim_, sim_.ref->root_bus, port, 0, TDY_RC_CFG_MSI_CAP, enable ? 1u << 16 : 0, 0x4);
}

void HpBench::set_interrupt_disable(int port, bool disable) {
  cfg_write(sim_, sim_.ref->root_bus, port, 0, CFG_COMMAND, 0x6 | (disable ? COMMAND_INTX_DISABLE : 0), 0x3);
}

bool HpBench::interrupt_status(int port) {
  return cfg_read(sim_, sim_.ref->root_bus, port, 0, CFG_COMMAND).data & STATUS_INTX;
}

// MONITOR
// A request counts when its valid is first presented, not at the handshake,
// because a presented AW or AR must stay until it is taken.

void HpBench::monitor() {
  Vtdy_rc &t = *sim_.top;
  if (sim_.in_reset) return;
  for (int m = 0; m < 2; m++) {
    bool aw = get_bit(t.o_m_awvalid, m), ar = get_bit(t.o_m_arvalid, m);
    if (aw && !aw_held_[m]) {
      uint64_t addr = uint64_t(t.o_m_awaddr[2 * m]) | (uint64_t(t.o_m_awaddr[2 * m + 1]) << 32);
      int port = 2 * m + ((t.o_m_awid >> (8 * m + 7)) & 1);
      if (!root_msi(addr)) {
        last_request[port] = sim_.cycle;
        requests[port]++;
      }
    }
    if (ar && !ar_held_[m]) {
      int port = 2 * m + ((t.o_m_arid >> (8 * m + 7)) & 1);
      last_request[port] = sim_.cycle;
      requests[port]++;
    }
    aw_held_[m] = aw && !get_bit(t.i_m_awready, m);
    ar_held_[m] = ar && !get_bit(t.i_m_arready, m);
  }
  for (int p = 0; p < NUM_PORTS; p++) {
    bool now = inta(p);
    if (now && !inta_was_[p]) inta_rises[p]++;
    inta_was_[p] = now;
  }
}

}  // namespace tdy
