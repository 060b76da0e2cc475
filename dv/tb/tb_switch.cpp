#include "tb_switch.h"

namespace tdy {

// TYPE 1 HEADER

BridgeHeader::BridgeHeader(uint16_t vendor, uint16_t device, int pcie_type) : config_(256, 0), writable_(256, 0) {
  config_[0x00] = vendor;
  config_[0x01] = vendor >> 8;
  config_[0x02] = device;
  config_[0x03] = device >> 8;
  config_[0x06] = 0x10;  // capabilities list
  config_[0x0A] = 0x04;  // PCI-to-PCI bridge
  config_[0x0B] = 0x06;
  config_[0x0E] = 0x01;
  config_[0x34] = BRIDGE_PCIE_CAP;

  // windows reset closed, I/O 32-bit, prefetchable 64-bit
  config_[0x1C] = 0xF1;
  config_[0x1D] = 0x01;
  config_[0x20] = 0xF0;
  config_[0x21] = 0xFF;
  config_[0x24] = 0xF1;
  config_[0x25] = 0xFF;
  config_[0x26] = 0x01;

  // PCI Express capability: version 2, 256-byte payload supported
  config_[BRIDGE_PCIE_CAP] = 0x10;
  config_[BRIDGE_PCIE_CAP + 2] = 0x02 | (pcie_type << 4);
  config_[BRIDGE_PCIE_CAP + 4] = 0x01;
  config_[BRIDGE_PCIE_CAP + 9] = 0x20;  // MRRS 512

  writable_[0x04] = 0x07;
  for (int reg = 0x18; reg <= 0x1A; reg++) writable_[reg] = 0xFF;
  writable_[0x1C] = writable_[0x1D] = 0xF0;
  for (int reg : {0x20, 0x22, 0x24, 0x26}) {
    writable_[reg] = 0xF0;
    writable_[reg + 1] = 0xFF;
  }
  for (int reg = 0x28; reg <= 0x33; reg++) writable_[reg] = 0xFF;
  writable_[0x3C] = 0xFF;
  writable_[0x3E] = 0x43;  // parity response, SERR# enable, secondary bus reset
  writable_[BRIDGE_PCIE_CAP + 8] = 0xE0;
  writable_[BRIDGE_PCIE_CAP + 9] = 0x70;
}

uint32_t BridgeHeader::dw(int reg) const {
  return config_[reg] | (config_[reg + 1] << 8) | (config_[reg + 2] << 16) | (uint32_t(config_[reg + 3]) << 24);
}

uint32_t BridgeHeader::read(int reg) const {
  reg &= 0xFFC;
  return reg < int(config_.size()) ? dw(reg) : 0;
}

void BridgeHeader::write(int reg, uint32_t data, uint8_t be) {
  reg &= 0xFFC;
  if (reg >= int(config_.size())) return;
  for (int i = 0; i < 4; i++) {
    if (!((be >> i) & 1)) continue;
    uint8_t mask = writable_[reg + i];
    config_[reg + i] = (config_[reg + i] & ~mask) | (uint8_t(data >> (8 * i)) & mask);
  }
}

uint64_t BridgeHeader::io_base() const { return (uint64_t(dw(0x30) & 0xFFFF) << 16) | ((config_[0x1C] & 0xF0) << 8); }
uint64_t BridgeHeader::io_limit() const { return (dw(0x30) & 0xFFFF0000u) | ((config_[0x1D] & 0xF0) << 8) | 0xFFF; }
uint64_t BridgeHeader::mem_base() const { return uint64_t(dw(0x20) & 0xFFF0) << 16; }
uint64_t BridgeHeader::mem_limit() const { return (dw(0x20) & 0xFFF00000u) | 0xFFFFF; }
uint64_t BridgeHeader::pref_base() const { return (uint64_t(dw(0x28)) << 32) | (uint64_t(dw(0x24) & 0xFFF0) << 16); }
uint64_t BridgeHeader::pref_limit() const { return (uint64_t(dw(0x2C)) << 32) | (dw(0x24) & 0xFFF00000u) | 0xFFFFF; }

bool BridgeHeader::io_hit(uint64_t addr) const { return addr >= io_base() && addr <= io_limit(); }

bool BridgeHeader::mem_hit(uint64_t addr) const {
  return (addr >= mem_base() && addr <= mem_limit()) || (addr >= pref_base() && addr <= pref_limit());
}

// SWITCH

PcieSwitch::PcieSwitch(Sim &sim, uint16_t vendor, uint16_t upstream_device)
    : upstream(vendor, upstream_device, PCIE_TYPE_UPSTREAM), sim_(sim) {}

void PcieSwitch::add_downstream(int device, uint16_t vendor, uint16_t device_id) {
  downstream.push_back({device, BridgeHeader(vendor, device_id, PCIE_TYPE_DOWNSTREAM), nullptr});
}

void PcieSwitch::attach(int device, Endpoint &function) {
  for (Downstream &port : downstream)
    if (port.device == device) {
      port.function = &function;
      return;
    }
  fail(strf("switch: no downstream port at device %d", device));
}

void PcieSwitch::connect(Endpoint &link) {
  link_ = &link;
  link.on_request = [this](int, const Tlp &tlp) { receive(tlp); };
  to_root = [this](const Tlp &tlp) { link_->queue_tlp(tlp); };
}

void PcieSwitch::receive(const Tlp &tlp) {
  requests++;
  inbound_.emplace(sim_.cycle + latency, tlp);
}

void PcieSwitch::send_up(const Tlp &tlp, uint64_t delay) { outbound_.emplace(sim_.cycle + delay, tlp); }

void PcieSwitch::answer(const Tlp &request, uint16_t completer, int status, uint32_t data) {
  Tlp c;
  bool with_data = status == CPL_SC && !(request.fmt & 2);
  c.fmt = with_data ? 2 : 0;
  c.type = 0x0A;
  c.length = with_data ? 1 : 0;
  c.completer_id = completer;
  c.requester_id = request.requester_id;
  c.tag = request.tag;
  c.status = status;
  c.byte_count = 4;
  if (with_data) c.payload = {uint8_t(data), uint8_t(data >> 8), uint8_t(data >> 16), uint8_t(data >> 24)};
  if (status != CPL_SC) unsupported++;
  send_up(c, latency);
}

// CONFIGURATION ROUTING

void PcieSwitch::route_config(const Tlp &tlp) {
  bool write = tlp.fmt & 2;
  uint32_t data = 0;
  if (write) {
    const Bytes &d = tlp.payload;
    data = d[0] | (d[1] << 8) | (d[2] << 16) | (uint32_t(d[3]) << 24);
  }
  uint16_t target = (uint16_t(tlp.cfg_bus) << 8) | (tlp.cfg_dev << 3) | tlp.cfg_fn;
  BridgeHeader *header = nullptr;

  // upstream port itself
  if (tlp.type == 0x04) {
    if (tlp.cfg_dev == 0 && tlp.cfg_fn == 0) header = &upstream;
  } else if (upstream.below(tlp.cfg_bus) && tlp.cfg_bus == upstream.secondary()) {
    // internal bus: the downstream ports
    for (Downstream &port : downstream)
      if (port.device == tlp.cfg_dev && tlp.cfg_fn == 0) header = &port.header;
  } else if (upstream.below(tlp.cfg_bus)) {
    // below a downstream port, where only device 0 of the secondary bus exists
    for (Downstream &port : downstream) {
      if (!port.header.below(tlp.cfg_bus)) continue;
      Endpoint *function = port.function;
      if (!function || tlp.cfg_bus != port.header.secondary() || tlp.cfg_dev != 0 || tlp.cfg_fn != 0) break;
      if (function->crs_remaining > 0) {
        function->crs_remaining--;
        answer(tlp, target, CPL_CRS, 0);
        return;
      }
      if (write)
        function->cfg_write_dw(tlp.cfg_reg, data, tlp.first_be);
      else
        data = function->cfg_read_dw(tlp.cfg_reg);
      answer(tlp, target, CPL_SC, data);
      return;
    }
  }

  if (!header) {
    answer(tlp, upstream.secondary() << 8, CPL_UR, 0);
    return;
  }
  if (write)
    header->write(tlp.cfg_reg, data, tlp.first_be);
  else
    data = header->read(tlp.cfg_reg);
  answer(tlp, target, CPL_SC, data);
}

// ADDRESS ROUTING

void PcieSwitch::route_address(const Tlp &tlp) {
  bool io = tlp.kind() == K_IORD || tlp.kind() == K_IOWR;
  auto hit = [&](const BridgeHeader &h) {
    return io ? h.io_enabled() && h.io_hit(tlp.addr) : h.mem_enabled() && h.mem_hit(tlp.addr);
  };
  if (hit(upstream))
    for (Downstream &port : downstream)
      if (hit(port.header) && port.function) {
        port.function->handle_request(tlp);
        return;
      }

  // A posted write that matches nothing is dropped, a read gets UR.
  if (tlp.fc_type() == FC_NP) answer(tlp, uint16_t(upstream.secondary()) << 8, CPL_UR, 0);
}

// CYCLE

void PcieSwitch::drain_link() {
  // The link endpoint answers every request with its own transaction layer
  // before the switch sees it, so those answers are removed here. They are
  // the only tracked entries, because the switch queues its TLPs untracked.
  if (!link_) return;
  for (auto it = link_->tl_out.begin(); it != link_->tl_out.end();)
    it = it->second.second ? link_->tl_out.erase(it) : std::next(it);
  link_->tags_open.clear();
}

void PcieSwitch::drain_functions() {
  for (Downstream &port : downstream) {
    Endpoint *function = port.function;
    if (!function) continue;
    auto &queue = function->tl_out;
    while (!queue.empty() && queue.begin()->first <= sim_.cycle) {
      Tlp tlp = Tlp::unpack(queue.begin()->second.first);
      if (queue.begin()->second.second) {
        auto open = function->tags_open.find(Endpoint::transaction(tlp));
        if (open != function->tags_open.end() && --open->second == 0) function->tags_open.erase(open);
      }
      queue.erase(queue.begin());
      if (tlp.kind() != K_CPL && tlp.kind() != K_CPLD) {
        sim_.check(false, strf("switch: function below device %d sent %s", port.device, tlp.str().c_str()));
        continue;
      }
      if (upstream.below(tlp.requester_id >> 8)) {
        sim_.check(false, strf("switch: completion for %04x below the switch", tlp.requester_id));
        continue;
      }
      completions++;
      send_up(tlp, latency);
    }
  }
}

void PcieSwitch::tick() {
  drain_link();

  while (!inbound_.empty() && inbound_.begin()->first <= sim_.cycle) {
    Tlp tlp = inbound_.begin()->second;
    inbound_.erase(inbound_.begin());
    switch (tlp.kind()) {
      case K_CFG0_RD:
      case K_CFG0_WR:
      case K_CFG1_RD:
      case K_CFG1_WR:
        route_config(tlp);
        break;
      case K_MRD:
      case K_MWR:
      case K_IORD:
      case K_IOWR:
        route_address(tlp);
        break;
      case K_MSG:
        break;
      default:
        sim_.check(false, strf("switch: unexpected %s from the root port", tlp.str().c_str()));
    }
  }

  drain_functions();
  while (!outbound_.empty() && outbound_.begin()->first <= sim_.cycle) {
    if (!to_root) fail("switch: nothing connected upstream");
    to_root(outbound_.begin()->second);
    outbound_.erase(outbound_.begin());
  }
}

}  // namespace tdy
