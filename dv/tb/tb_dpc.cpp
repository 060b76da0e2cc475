#include "tb_dpc.h"

#include "tdy_rc_regs.h"

namespace tdy {

uint16_t port_reg_addr(int port, uint32_t offset) { return uint16_t(TDY_RC_PORT_REG(port, offset)); }

bool block_dl_active(Sim &sim, int port) {
  uint32_t status = sim.apb->read(port_reg_addr(port, TDY_RC_PORT_LINK_STATUS));
  return ((status & TDY_RC_PORT_LINK_STATUS_DL_STATE_MASK) >> TDY_RC_PORT_LINK_STATUS_DL_STATE_SHIFT) == TDY_RC_DL_ACTIVE;
}

void wait_port_back(Sim &sim, int port, const std::string &what) {
  sim.run_until([&] { return sim.macs[port]->up() && sim.eps[port]->dl_state == 3; }, 40000, what + ": link back");
  sim.run_until([&] { return block_dl_active(sim, port); }, 20000, what + ": block in DL_Active");
}

// BENCH

DpcBench::DpcBench(Sim &sim) : sim_(sim) {
  sim_.monitors.push_back([this] { monitor(); });
  for (int p = 0; p < NUM_PORTS; p++)
    sim_.eps[p]->on_request = [this](int port, const Tlp &tlp) {
      if (tlp.kind() == K_MRD) reads_seen[port]++;
      sim_.ref->on_request(port, tlp);
    };
}

// The hooks point into this object, so they go with it.
DpcBench::~DpcBench() {
  sim_.monitors.clear();
  Sim *sim = &sim_;
  for (int p = 0; p < NUM_PORTS; p++) sim_.eps[p]->on_request = [sim](int port, const Tlp &tlp) { sim->ref->on_request(port, tlp); };
}

void DpcBench::setup_inbound() {
  Apb &apb = *sim_.apb;
  apb.write(TDY_RC_GLB_IWIN_CTL(0), uint32_t(INB_SIZE_LOG2) << TDY_RC_WIN_CTL_SIZE_LOG2_SHIFT);
  apb.write(TDY_RC_GLB_IWIN_BASE_LO(0), uint32_t(INB_PCIE_BASE) & TDY_RC_WIN_BASE_LO_ADDR_MASK);
  apb.write(TDY_RC_GLB_IWIN_BASE_HI(0), uint32_t(INB_PCIE_BASE >> 32));
  apb.write(TDY_RC_GLB_IWIN_XLAT_LO(0), uint32_t(INB_AXI_BASE) & TDY_RC_WIN_XLAT_LO_ADDR_MASK);
  apb.write(TDY_RC_GLB_IWIN_XLAT_HI(0), uint32_t(INB_AXI_BASE >> 32));
  uint32_t ctl = (uint32_t(INB_SIZE_LOG2) << TDY_RC_WIN_CTL_SIZE_LOG2_SHIFT) | TDY_RC_WIN_CTL_ENABLE_MASK;
  apb.write(TDY_RC_GLB_IWIN_CTL(0), ctl);
  uint32_t readback = apb.read(TDY_RC_GLB_IWIN_CTL(0));
  sim_.check(readback == ctl, strf("inbound window control reads %08x after writing %08x", readback, ctl));
  InWindow &mirror = sim_.dma->windows[0];
  mirror.enable = true;
  mirror.base = INB_PCIE_BASE;
  mirror.size_log2 = INB_SIZE_LOG2;
  mirror.translation = INB_AXI_BASE;
}

uint16_t DpcBench::requester(int port, int device) const { return uint16_t(sim_.ref->bridge[port].sec) << 8 | (device << 3); }

InboundWrite &DpcBench::write(int port, uint64_t delay, int bytes) {
  auto w = std::make_unique<InboundWrite>();
  w->port = port;
  w->index = writes[port].size();
  w->pcie_addr = INB_PCIE_BASE + uint64_t(port) * INB_PORT_STRIDE + INB_SLOT * next_slot_[port]++;
  w->axi_addr = w->pcie_addr - INB_PCIE_BASE + INB_AXI_BASE;
  w->queued_cycle = sim_.cycle + delay;
  for (int i = 0; i < bytes; i++) {
    uint64_t x = (pattern_ * 0x9E3779B97F4A7C15ull) ^ (uint64_t(i) * 0xBF58476D1CE4E5B9ull);
    w->payload.push_back(uint8_t(x >> 40));
  }
  pattern_++;

  Tlp t;
  t.fmt = 2;
  t.type = 0x00;
  t.requester_id = requester(port);
  t.length = bytes / 4;
  t.first_be = 0xF;
  t.last_be = bytes > 4 ? 0xF : 0;
  t.addr = w->pcie_addr;
  t.payload = w->payload;
  sim_.eps[port]->queue_tlp(t, delay);
  by_addr_[port][w->pcie_addr] = w.get();
  writes[port].push_back(std::move(w));
  return *writes[port].back();
}

void DpcBench::queue_raw(int port, const Bytes &tlp, uint64_t delay) {
  sim_.eps[port]->tl_out.emplace(sim_.cycle + delay, std::make_pair(tlp, false));
}

// Message code sits in the last byte-enable byte of a request header.
Tlp DpcBench::error_message(int port, uint8_t code, int device) const {
  Tlp t;
  t.fmt = 1;
  t.type = 0x10;  // routed to the root complex
  t.requester_id = requester(port, device);
  t.first_be = code & 0xF;
  t.last_be = code >> 4;
  return t;
}

Tlp DpcBench::one_beat_write(int port, uint64_t pcie_addr) const {
  Tlp t;
  t.fmt = 2;
  t.type = 0x00;
  t.requester_id = requester(port);
  t.length = 2;
  t.first_be = 0xF;
  t.last_be = 0xF;
  t.addr = pcie_addr;
  t.payload = {0xA5, 0x5A, 0xC3, 0x3C, 0x96, 0x69, 0x0F, 0xF0};
  return t;
}

// MONITORS

void DpcBench::monitor() {
  Vtdy_rc &t = *sim_.top;
  for (int p = 0; p < NUM_PORTS; p++) {
    bool up = get_bit(t.i_link_up, p);
    if (was_up_[p] && !up) link_down_at[p] = sim_.cycle;
    if (!was_up_[p] && up) rx_next_seq_[p] = 0;
    was_up_[p] = up;
    bool disabled = get_bit(t.o_link_disable, p);
    if (disabled && !was_disabled_[p]) disable_rise[p] = sim_.cycle;
    was_disabled_[p] = disabled;
    if (get_bit(t.o_link_retrain, p) && !sim_.in_reset) retrain_pulses[p]++;
    monitor_rx(p);
  }
  monitor_managers();
}

// Beats as driven into the block in this cycle. A TLP counts as accepted
// when it ends well framed with the next sequence number, as the data link
// layer would take it (no corruption is injected by these tests).
void DpcBench::monitor_rx(int p) {
  Vtdy_rc &t = *sim_.top;
  if (!get_bit(t.i_link_up, p) || sim_.in_reset) {
    rx_open_[p] = false;
    return;
  }
  if (!get_bit(t.i_mac_rx_valid, p)) return;
  bool sop = get_bit(t.i_mac_rx_sop, p), eop = get_bit(t.i_mac_rx_eop, p);
  if (sop) {
    rx_buf_[p].clear();
    rx_open_[p] = true;
    rx_dllp_[p] = get_bit(t.i_mac_rx_dllp, p);
  }
  if (!rx_open_[p]) return;
  int end_dw = (t.i_mac_rx_end >> (3 * p)) & 7;
  int count = eop ? 4 * (end_dw + 1) : BEAT_BYTES;
  for (int i = 0; i < count; i++) rx_buf_[p].push_back(get_wide_byte(t.i_mac_rx_data, p * BEAT_BYTES + i));
  if (!eop) return;
  rx_open_[p] = false;
  if (rx_dllp_[p] || get_bit(t.i_mac_rx_err, p) || rx_buf_[p].size() < 8 + 12) return;
  uint16_t seq = stp_seq(rx_buf_[p]);
  if (seq != rx_next_seq_[p]) return;
  rx_next_seq_[p] = (seq + 1) % SEQ_MOD;
  Bytes body(rx_buf_[p].begin() + 4, rx_buf_[p].end() - 4);
  RxTlp r{sim_.cycle, seq, Tlp(), rx_order_[p]++};
  // Deliberately malformed TLPs may not unpack, so only the header is kept.
  r.tlp.fmt = body[0] >> 5;
  r.tlp.type = body[0] & 0x1F;
  r.tlp.ep = (body[2] >> 6) & 1;
  r.tlp.requester_id = (body[4] << 8) | body[5];
  r.tlp.first_be = body[7] & 0xF;
  r.tlp.last_be = body[7] >> 4;
  if (r.tlp.kind() == K_MWR) {
    size_t header = (r.tlp.fmt & 1) ? 16 : 12;
    for (size_t i = 8; i < header; i++) r.tlp.addr = (r.tlp.addr << 8) | body[i];
    r.tlp.addr &= ~3ull;
    auto it = by_addr_[p].find(r.tlp.addr);
    if (it != by_addr_[p].end() && it->second->delivered_cycle < 0) {
      it->second->delivered_cycle = int64_t(sim_.cycle);
      it->second->delivered_order = r.order;
    }
  }
  rx[p].push_back(r);
}

void DpcBench::monitor_managers() {
  Vtdy_rc &t = *sim_.top;
  if (sim_.in_reset) {
    for (auto &queue : aw_) queue.clear();
    return;
  }
  for (int m = 0; m < 2; m++) {
    // bit 7 of every manager ID names the port within the pair
    if (get_bit(t.o_m_awvalid, m) && get_bit(t.i_m_awready, m)) writes_open[2 * m + ((t.o_m_awid >> (8 * m + 7)) & 1)]++;
    if (get_bit(t.i_m_bvalid, m) && get_bit(t.o_m_bready, m)) writes_open[2 * m + ((t.i_m_bid >> (8 * m + 7)) & 1)]--;
    if (get_bit(t.o_m_arvalid, m) && get_bit(t.i_m_arready, m)) reads_open[2 * m + ((t.o_m_arid >> (8 * m + 7)) & 1)]++;
    if (get_bit(t.i_m_rvalid, m) && get_bit(t.o_m_rready, m) && get_bit(t.i_m_rlast, m))
      reads_open[2 * m + ((t.i_m_rid >> (8 * m + 7)) & 1)]--;
    if (get_bit(t.o_m_awvalid, m) && get_bit(t.i_m_awready, m)) {
      Burst b{uint64_t(t.o_m_awaddr[2 * m]) | (uint64_t(t.o_m_awaddr[2 * m + 1]) << 32),
              int(((t.o_m_awlen >> (8 * m)) & 0xFF) + 1), int((t.o_m_awsize >> (3 * m)) & 7), 0};
      aw_[m].push_back(b);
    }
    if (get_bit(t.o_m_wvalid, m) && get_bit(t.i_m_wready, m)) {
      if (aw_[m].empty()) {
        sim_.check(false, strf("manager %d: W beat before its AW", m));
        continue;
      }
      Burst &b = aw_[m].front();
      uint64_t base = (b.addr + uint64_t(b.done) * (1u << b.size)) & ~uint64_t(AXI_BYTES - 1);
      uint64_t strobe = uint64_t(t.o_m_wstrb[2 * m]) | (uint64_t(t.o_m_wstrb[2 * m + 1]) << 32);
      for (int i = 0; i < AXI_BYTES; i++) {
        if (!((strobe >> i) & 1)) continue;
        uint64_t addr = base + i;
        if (landed_.count(addr) && addr >= INB_AXI_BASE && addr < INB_AXI_BASE + (1ull << INB_SIZE_LOG2)) double_writes++;
        landed_[addr] = {get_wide_byte(t.o_m_wdata, m * AXI_BYTES + i), sim_.cycle};
      }
      if (++b.done == b.beats) aw_[m].pop_front();
    }
  }
}

// QUERIES

size_t DpcBench::landed_bytes(const InboundWrite &w) const {
  size_t n = 0;
  for (size_t i = 0; i < w.payload.size(); i++) n += landed_.count(w.axi_addr + i);
  return n;
}

bool DpcBench::landed_whole(const InboundWrite &w) const {
  for (size_t i = 0; i < w.payload.size(); i++) {
    auto it = landed_.find(w.axi_addr + i);
    if (it == landed_.end() || it->second.first != w.payload[i]) return false;
  }
  return true;
}

uint64_t DpcBench::landed_last_cycle(const InboundWrite &w) const {
  uint64_t last = 0;
  for (size_t i = 0; i < w.payload.size(); i++) {
    auto it = landed_.find(w.axi_addr + i);
    if (it != landed_.end()) last = std::max(last, it->second.second);
  }
  return last;
}

bool DpcBench::any_landed(uint64_t axi_addr, size_t bytes) const {
  auto it = landed_.lower_bound(axi_addr);
  return it != landed_.end() && it->first < axi_addr + bytes;
}

const RxTlp *DpcBench::find_rx(int port, const std::function<bool(const RxTlp &)> &match) const {
  for (const RxTlp &r : rx[port])
    if (match(r)) return &r;
  return nullptr;
}

// Writes are laid out in ascending address order and each burst is written
// whole, so a prefix of the stream is also a prefix in bytes. A cut may fall
// inside one TLP at a burst boundary.
DpcBench::FenceResult DpcBench::check_fence(int port, size_t first, const std::function<bool(const InboundWrite &)> &before_trigger,
                                            uint64_t must_land_before, const std::string &what) {
  FenceResult r;
  bool gap = false;
  size_t out_of_order = 0, missing = 0, wrong = 0;
  int64_t first_after = -1, first_missing = -1;
  for (size_t i = first; i < writes[port].size(); i++) {
    const InboundWrite &w = *writes[port][i];
    size_t bytes = landed_bytes(w);
    bool whole = landed_whole(w);
    if (!before_trigger(w)) {
      r.after++;
      if (bytes && !r.after_landed++) first_after = int64_t(w.index);
      continue;
    }
    r.before++;
    if (bytes == w.payload.size() && !whole) wrong++;
    if (whole) r.landed++;
    if (bytes && !whole) r.partial++;
    if (bytes && gap) out_of_order++;
    if (!whole) gap = true;
    if (!whole && w.delivered_cycle >= 0 && uint64_t(w.delivered_cycle) < must_land_before && !missing++)
      first_missing = int64_t(w.index);
  }
  sim_.check(r.after_landed == 0, strf("%s: port %d: %zu inbound writes accepted after the trigger reached AXI (first is write %lld)",
                                       what.c_str(), port, r.after_landed, (long long)first_after));
  sim_.check(wrong == 0, strf("%s: port %d: %zu inbound writes reached AXI with wrong data", what.c_str(), port, wrong));
  sim_.check(out_of_order == 0, strf("%s: port %d: %zu inbound writes reached AXI after an earlier one was discarded",
                                     what.c_str(), port, out_of_order));
  sim_.check(missing == 0, strf("%s: port %d: %zu inbound writes accepted %llu cycles or more before the trigger never reached AXI"
                                " (first is write %lld)",
                                what.c_str(), port, missing, (unsigned long long)FENCE_SETTLE, (long long)first_missing));
  sim_.check(r.partial <= 1, strf("%s: port %d: %zu writes cut short, at most one may be", what.c_str(), port, r.partial));
  return r;
}

// CONTAINMENT MODEL

int dpc_reason_of(DpcEvent event) {
  switch (event) {
    case DpcEvent::ERR_FATAL:
      return TDY_RC_DPC_REASON_ERR_FATAL;
    case DpcEvent::ERR_NONFATAL:
      return TDY_RC_DPC_REASON_ERR_NONFATAL;
    case DpcEvent::SURPRISE_DOWN:
      return TDY_RC_DPC_REASON_SURPRISE_DOWN;
    case DpcEvent::TX_STALL:
      return TDY_RC_DPC_REASON_TX_STALL;
    case DpcEvent::SOFTWARE:
      return TDY_RC_DPC_REASON_SOFTWARE;
    default:
      return TDY_RC_DPC_REASON_UNC_ERROR;
  }
}

void DpcModel::set_ctl(int p, int trigger_en, bool cpl_ca, bool int_en) {
  uint32_t value = (uint32_t(trigger_en) << TDY_RC_PORT_DPC_CTL_TRIGGER_EN_SHIFT) |
                   (cpl_ca ? TDY_RC_PORT_DPC_CTL_CPL_CA_MASK : 0) | (int_en ? TDY_RC_PORT_DPC_CTL_INT_EN_MASK : 0);
  sim_.apb->write(port_reg_addr(p, TDY_RC_PORT_DPC_CTL), value);
  port[p].trigger_en = trigger_en;
  port[p].cpl_ca = cpl_ca;
  port[p].int_en = int_en;
  uint32_t readback = sim_.apb->read(port_reg_addr(p, TDY_RC_PORT_DPC_CTL));
  sim_.check(readback == value, strf("port %d: DPC_CTL reads %08x after writing %08x", p, readback, value));
}

void DpcModel::set_unc_mask(int p, uint32_t mask) {
  sim_.apb->write(port_reg_addr(p, TDY_RC_PORT_UNC_MASK), mask);
  port[p].unc_mask = mask & TDY_RC_UNC_IMPLEMENTED;
}

void DpcModel::set_unc_severity(int p, uint32_t severity) {
  sim_.apb->write(port_reg_addr(p, TDY_RC_PORT_UNC_SEVERITY), severity);
  port[p].unc_severity = severity & TDY_RC_UNC_IMPLEMENTED;
}

bool DpcModel::predicts_trigger(int p, DpcEvent event, int unc_bit) const {
  const Port &s = port[p];
  if (s.status || s.trigger_en == 0) return false;
  bool nonfatal_too = s.trigger_en >= 2;
  switch (event) {
    case DpcEvent::ERR_FATAL:
    case DpcEvent::SOFTWARE:
      return true;
    case DpcEvent::ERR_NONFATAL:
      return nonfatal_too;
    default:
      break;
  }
  int bit = event == DpcEvent::SURPRISE_DOWN ? TDY_RC_UNC_SURPRISE_DOWN_SHIFT
                                              : event == DpcEvent::TX_STALL ? TDY_RC_UNC_TX_STALL_SHIFT : unc_bit;
  if (bit < 0 || ((s.unc_mask >> bit) & 1)) return false;
  bool fatal = (s.unc_severity >> bit) & 1;
  bool advisory = bit == 16 && !fatal;  // unexpected completion
  if (advisory) return false;
  return fatal || nonfatal_too;
}

bool DpcModel::event(int p, DpcEvent event, int unc_bit) {
  if (!predicts_trigger(p, event, unc_bit)) return false;
  port[p].status = true;
  port[p].reason = dpc_reason_of(event);
  port[p].trigger_cycle = sim_.cycle;
  return true;
}

void DpcModel::sw_trigger(int p) {
  uint32_t ctl = (uint32_t(port[p].trigger_en) << TDY_RC_PORT_DPC_CTL_TRIGGER_EN_SHIFT) |
                 (port[p].cpl_ca ? TDY_RC_PORT_DPC_CTL_CPL_CA_MASK : 0) | (port[p].int_en ? TDY_RC_PORT_DPC_CTL_INT_EN_MASK : 0);
  sim_.apb->write(port_reg_addr(p, TDY_RC_PORT_DPC_CTL), ctl | TDY_RC_PORT_DPC_CTL_SW_TRIGGER_MASK);
  event(p, DpcEvent::SOFTWARE);
}

void DpcModel::write_ctl(int p, int trigger_en, bool sw) {
  uint32_t ctl = (uint32_t(trigger_en) << TDY_RC_PORT_DPC_CTL_TRIGGER_EN_SHIFT) |
                 (port[p].cpl_ca ? TDY_RC_PORT_DPC_CTL_CPL_CA_MASK : 0) | (port[p].int_en ? TDY_RC_PORT_DPC_CTL_INT_EN_MASK : 0);
  sim_.apb->write(port_reg_addr(p, TDY_RC_PORT_DPC_CTL), ctl | (sw ? TDY_RC_PORT_DPC_CTL_SW_TRIGGER_MASK : 0));
  port[p].trigger_en = trigger_en;
  if (sw) event(p, DpcEvent::SOFTWARE);
}

uint32_t DpcModel::read_status(int p) {
  last_status[p] = sim_.apb->read(port_reg_addr(p, TDY_RC_PORT_DPC_STATUS));
  return last_status[p];
}

void DpcModel::check_status(int p, const std::string &when) {
  uint32_t status = read_status(p);
  bool triggered = status & TDY_RC_PORT_DPC_STATUS_TRIGGER_MASK;
  int reason = (status & TDY_RC_PORT_DPC_STATUS_REASON_MASK) >> TDY_RC_PORT_DPC_STATUS_REASON_SHIFT;
  sim_.check(triggered == port[p].status, strf("port %d %s: TRIGGER_STATUS %d, expected %d (DPC_STATUS %08x)", p, when.c_str(),
                                               triggered, port[p].status, status));
  if (port[p].status)
    sim_.check(reason == port[p].reason, strf("port %d %s: REASON %d, expected %d", p, when.c_str(), reason, port[p].reason));
  else
    sim_.check(!(status & TDY_RC_PORT_DPC_STATUS_BUSY_MASK), strf("port %d %s: BUSY without TRIGGER_STATUS", p, when.c_str()));
}

uint64_t DpcModel::wait_not_busy(int p, uint64_t timeout) {
  uint64_t start = sim_.cycle;
  while (read_status(p) & TDY_RC_PORT_DPC_STATUS_BUSY_MASK) {
    if (sim_.cycle - start > timeout) {
      sim_.check(false, strf("port %d: BUSY still set %llu cycles on", p, (unsigned long long)timeout));
      break;
    }
    sim_.step(8);
  }
  return sim_.cycle - start;
}

bool DpcModel::release(int p) {
  bool busy = read_status(p) & TDY_RC_PORT_DPC_STATUS_BUSY_MASK;
  sim_.apb->write(port_reg_addr(p, TDY_RC_PORT_DPC_STATUS), TDY_RC_PORT_DPC_STATUS_TRIGGER_MASK);
  if (!busy) port[p].status = false;
  return !busy;
}

void DpcModel::check_irq(int p, const std::string &when) {
  uint32_t pending = sim_.apb->read(TDY_RC_GLB_RAS_PENDING);
  bool want = port[p].status && port[p].int_en;
  bool seen = (pending >> p) & 1;
  sim_.check(seen == want, strf("port %d %s: RAS_PENDING bit %d, expected %d", p, when.c_str(), seen, want));
}

void DpcModel::block_reset() {
  for (Port &s : port) s = Port();
}

}  // namespace tdy
