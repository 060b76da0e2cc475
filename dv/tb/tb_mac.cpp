#include "tb.h"

namespace tdy {

constexpr double LINK_BYTES_PER_CYCLE = 24.6;
constexpr double BUDGET_CAP = 64.0;

MacPort::MacPort(Sim &sim, int port) : sim_(sim), port_(port) {}

void MacPort::reset_model() {
  up_ = false;
  down_until_ = UINT64_MAX;
  recovery_until_ = 0;
  held_ = false;
  drop_pending_ = false;
  drop_tx_pending_ = false;
  rx_pipe_.clear();
  rx_pos_ = -1;
  tx_pipe_.clear();
  tx_in_packet_ = false;
  pull_budget_ = tx_budget_ = 0;
}

void MacPort::push_to_block(const Packet &packet) { rx_pipe_.push_back({sim_.cycle + cfg.latency, packet}); }

void MacPort::take_down(uint64_t hold_cycles) {
  if (up_) downs++;
  up_ = false;
  rx_pipe_.clear();
  rx_pos_ = -1;
  tx_in_packet_ = false;
  tx_pipe_.clear();
  down_until_ = std::max(down_until_, sim_.cycle + hold_cycles);
  if (ep) ep->reset_link();
}

void MacPort::drop_link(uint64_t hold_cycles) { take_down(hold_cycles); }

void MacPort::start_rx_packet() {
  rx_packet_ = rx_pipe_.front().packet;
  rx_pipe_.pop_front();
  rx_pos_ = 0;
  rx_start_cycle_ = sim_.cycle;
  sim_.trace(port_, true, rx_packet_, sim_.cycle);
  if (rx_packet_.dllp) {
    rx_dllps++;
  } else {
    rx_tlps++;
    rx_tlp_bytes += rx_packet_.bytes.size();
  }
}

void MacPort::drive() {
  Vtdy_rc &t = *sim_.top;
  int p = port_;

  // LINK STATUS
  set_bit(t.i_link_up, p, up_);
  t.i_link_width = (t.i_link_width & ~(0x3Fu << (6 * p))) | ((up_ ? 4u : 0u) << (6 * p));
  t.i_link_speed = (t.i_link_speed & ~(0xFu << (4 * p))) | ((up_ ? 4u : 0u) << (4 * p));
  set_bit(t.i_slot_present, p, slot_present);

  // RECEIVE BEAT
  set_bit(t.i_mac_rx_valid, p, false);
  set_bit(t.i_mac_rx_sop, p, false);
  set_bit(t.i_mac_rx_eop, p, false);
  set_bit(t.i_mac_rx_dllp, p, false);
  set_bit(t.i_mac_rx_err, p, false);
  rx_drove_ = false;
  bool paused = sim_.cycle < recovery_until_;
  if (up_ && ep) {
    pull_budget_ = std::min(pull_budget_ + LINK_BYTES_PER_CYCLE, BUDGET_CAP);
    Packet packet;
    if (pull_budget_ >= 0 && !paused && ep->pull(packet)) {
      pull_budget_ -= packet.dllp ? 8 : packet.bytes.size();
      bool drop = packet.dllp && sim_.chance(cfg.dllp_drop_rate);
      if (!packet.dllp && sim_.chance(cfg.rx_corrupt_rate)) {
        size_t at = 4 + sim_.rand_range(0, packet.bytes.size() - 5);
        packet.bytes[at] ^= uint8_t(1u << sim_.rand_range(0, 7));
        rx_corrupted++;
      }
      if (drop)
        dllps_dropped++;
      else
        rx_pipe_.push_back({sim_.cycle + cfg.latency, packet});
    }
    if (rx_pos_ < 0 && !rx_pipe_.empty() && rx_pipe_.front().due <= sim_.cycle) start_rx_packet();
    if (rx_pos_ >= 0 && !paused && !(rx_pos_ > 0 && sim_.chance(cfg.rx_gap_rate))) {
      int beats = (rx_packet_.bytes.size() + BEAT_BYTES - 1) / BEAT_BYTES;
      bool last = rx_pos_ == beats - 1;
      for (int i = 0; i < BEAT_BYTES; i++) {
        size_t at = rx_pos_ * BEAT_BYTES + i;
        set_wide_byte(t.i_mac_rx_data, p * BEAT_BYTES + i, at < rx_packet_.bytes.size() ? rx_packet_.bytes[at] : 0);
      }
      set_bit(t.i_mac_rx_valid, p, true);
      set_bit(t.i_mac_rx_sop, p, rx_pos_ == 0);
      set_bit(t.i_mac_rx_eop, p, last);
      set_bit(t.i_mac_rx_dllp, p, rx_pos_ == 0 && rx_packet_.dllp);
      set_bit(t.i_mac_rx_err, p, last && rx_packet_.err);
      int end_dw = last ? int((rx_packet_.bytes.size() - rx_pos_ * BEAT_BYTES + 3) / 4) - 1 : 0;
      if (rx_packet_.dllp) end_dw = 1;
      t.i_mac_rx_end = (t.i_mac_rx_end & ~(7u << (3 * p))) | (uint32_t(end_dw) << (3 * p));
      rx_drove_ = true;
    }
  }

  // TRANSMIT READY
  tx_budget_ = std::min(tx_budget_ + LINK_BYTES_PER_CYCLE, BUDGET_CAP);
  tx_ready_ = up_ && !paused && tx_budget_ >= 0 && !sim_.chance(cfg.tx_stall_rate);
  set_bit(t.i_mac_tx_ready, p, tx_ready_);
}

void MacPort::sample() {
  Vtdy_rc &t = *sim_.top;
  int p = port_;

  // RECEIVE PROGRESS
  if (rx_drove_) {
    int beats = (rx_packet_.bytes.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    rx_pos_++;
    if (rx_pos_ >= beats)
      rx_pos_ = -1;
    else if (drop_pending_ && !rx_packet_.dllp) {
      drop_pending_ = false;
      sim_.note(strf("port %d: link lost after beat %d of a %d-beat TLP", p, rx_pos_, beats));
      take_down(drop_hold_);
      return;
    }
  }

  // TRANSMIT BEAT
  bool valid = get_bit(t.o_mac_tx_valid, p);
  if (up_ && !sim_.in_reset) {
    if (tx_in_packet_ && !valid) sim_.check(false, strf("port %d: o_mac_tx_valid dropped inside a packet", p));
    if (valid && tx_ready_) {
      bool sop = get_bit(t.o_mac_tx_sop, p);
      bool eop = get_bit(t.o_mac_tx_eop, p);
      int end_dw = (t.o_mac_tx_end >> (3 * p)) & 7;
      if (sop == tx_in_packet_)
        sim_.check(false, strf("port %d: transmit beat with sop %d %s a packet", p, sop, tx_in_packet_ ? "inside" : "outside"));
      if (sop) {
        tx_packet_ = Packet();
        tx_packet_.dllp = get_bit(t.o_mac_tx_dllp, p);
        tx_start_cycle_ = sim_.cycle;
        tx_in_packet_ = true;
      }
      int count = eop ? 4 * (end_dw + 1) : BEAT_BYTES;
      for (int i = 0; i < count; i++) tx_packet_.bytes.push_back(get_wide_byte(t.o_mac_tx_data, p * BEAT_BYTES + i));
      tx_budget_ -= tx_packet_.dllp ? (eop ? 8 : 0) : count;
      if (drop_tx_pending_ && !eop && !tx_packet_.dllp) {
        drop_tx_pending_ = false;
        sim_.note(strf("port %d: link lost after beat %zu of a transmitted TLP", p, tx_packet_.bytes.size() / BEAT_BYTES));
        take_down(drop_hold_);
        return;
      }
      if (eop) {
        tx_in_packet_ = false;
        tx_packet_.err = get_bit(t.o_mac_tx_err, p);
        if (tx_packet_.dllp) {
          if (tx_packet_.bytes.size() != 8 || end_dw != 1)
            sim_.check(false, strf("port %d: DLLP with end %d", p, end_dw));
          tx_packet_.bytes.resize(6);
        }
        sim_.trace(p, false, tx_packet_, tx_start_cycle_);
        if (on_tx) on_tx(p, tx_packet_, tx_start_cycle_);
        if (tx_packet_.dllp) {
          tx_dllps++;
          if (sim_.cycle < cfg.tx_dllps_lost_until || sim_.chance(cfg.dllp_drop_rate)) {
            dllps_dropped++;
            return;
          }
        } else {
          tx_tlps++;
          tx_tlp_bytes += tx_packet_.bytes.size();
          if (sim_.chance(cfg.tx_corrupt_rate) && tx_packet_.bytes.size() > 8) {
            size_t at = 4 + sim_.rand_range(0, tx_packet_.bytes.size() - 5);
            tx_packet_.bytes[at] ^= uint8_t(1u << sim_.rand_range(0, 7));
            tx_corrupted++;
          }
        }
        tx_pipe_.push_back({sim_.cycle + cfg.latency, tx_packet_});
      }
    }
  }

  // DELIVERY TO THE ENDPOINT
  while (up_ && !tx_pipe_.empty() && tx_pipe_.front().due <= sim_.cycle) {
    Packet packet = tx_pipe_.front().packet;
    tx_pipe_.pop_front();
    if (ep) ep->receive(packet);
  }

  // LINK REQUESTS
  // The MAC does not see the block reset, so it follows the request levels
  // in every cycle, reset included.
  bool disable = get_bit(t.o_link_disable, p);
  bool hot_reset = get_bit(t.o_link_hot_reset, p);
  bool held = disable || hot_reset;
  if (held && up_) {
    take_down(0);
    if (hot_reset && ep) ep->reset_function();
  }
  if (held_ && !held) down_until_ = std::max(down_until_, sim_.cycle + cfg.bringup_cycles);
  held_ = held;
  if (get_bit(t.o_link_retrain, p) && up_ && !sim_.in_reset) {
    retrains++;
    recovery_until_ = sim_.cycle + cfg.recovery_cycles;
  }
  if (!up_ && !held_ && sim_.cycle >= down_until_) {
    up_ = true;
    pull_budget_ = tx_budget_ = 0;
    if (ep) ep->link_up();
  }
}

}  // namespace tdy
