#include "tb.h"

namespace tdy {

constexpr int FC_INIT_PERIOD = 32;
constexpr int UPDATE_FC_PERIOD = 64;
constexpr int ACK_COALESCE = 8;
constexpr int REPLAY_LIMIT = 1024;
constexpr int RCB = 64;

uint8_t initial_byte(int port, uint64_t offset) {
  uint64_t x = (offset + 1) * 0x9E3779B97F4A7C15ull + uint64_t(port) * 0xC2B2AE3D27D4EB4Full;
  return uint8_t(x >> 56);
}

Endpoint::Endpoint(Sim &sim_ref, int port_index) : sim(sim_ref), port(port_index) {
  device_id = 0x7000 + port;
  memory.resize(bar_size[0]);
  for (size_t i = 0; i < memory.size(); i++) memory[i] = initial_byte(port, i);
  advertise[FC_P] = {32, 512};
  advertise[FC_NP] = {16, 16};
  advertise[FC_CPL] = {0, 0};
  reset_function();
}

// FUNCTION STATE

void Endpoint::reset_function() {
  config.assign(4096, 0);
  config[0x06] = 0x10;               // capabilities list
  config[0x08] = 0x01;               // revision
  config[0x0B] = 0x05;               // memory controller
  config[0x0A] = 0x80;
  config[0x34] = 0x40;
  config[0x40] = 0x10;               // PCI Express capability
  config[0x42] = 0x02;               // version 2, endpoint
  config[0x44] = 0x01;               // Device Capabilities: MPS 256
  crs_remaining = 0;
  mps_bytes = 128;
}

uint64_t Endpoint::bar0() const {
  return uint64_t(config[0x10] | (config[0x11] << 8) | (config[0x12] << 16) | (uint32_t(config[0x13]) << 24)) & ~0xFull;
}

uint32_t Endpoint::cfg_read_dw(int reg) const {
  reg &= 0xFFC;
  uint32_t value = config[reg] | (config[reg + 1] << 8) | (config[reg + 2] << 16) | (uint32_t(config[reg + 3]) << 24);
  if (reg == 0) value = vendor_id | (uint32_t(device_id) << 16);
  return value;
}

void Endpoint::cfg_write_dw(int reg, uint32_t data, uint8_t be) {
  reg &= 0xFFC;
  uint32_t old = cfg_read_dw(reg);
  uint32_t mask = 0;
  if (reg == 0x04) mask = 0x00000007;
  if (reg == 0x48) mask = 0x000070E0;  // Device Control: MPS, MRRS
  if (reg >= 0x10 && reg <= 0x24) {
    int bar = (reg - 0x10) / 4;
    mask = bar_size[bar] ? ~(bar_size[bar] - 1) : 0;
  }
  for (int i = 0; i < 4; i++)
    if (!(be & (1 << i))) mask &= ~(0xFFu << (8 * i));
  uint32_t value = (old & ~mask) | (data & mask);
  for (int i = 0; i < 4; i++) config[reg + i] = value >> (8 * i);
  if (reg == 0x48) mps_bytes = 128 << ((value >> 5) & 7);
}

const Region *Endpoint::region_of(uint64_t offset) const {
  for (const Region &r : regions)
    if (offset >= r.lo && offset < r.hi) return &r;
  return nullptr;
}

// DATA LINK LAYER

void Endpoint::reset_link() {
  dl_state = 0;
  next_seq = 0;
  ackd_seq = SEQ_MOD - 1;
  replay.clear();
  replay_pos = -1;
  replay_timer = 0;
  next_rcv = 0;
  nak_scheduled = false;
  nak_pending = false;
  ack_now = false;
  ack_pending = 0;
  ack_timer = 0;
  ack_hold_seq = -1;
  dllp_out.clear();
  for (int t = 0; t < 3; t++) {
    peer_seen_fc1[t] = false;
    hdr_consumed[t] = data_consumed[t] = 0;
    hdr_used[t] = data_used[t] = 0;
    hdr_alloc[t] = advertise[t].hdr;
    data_alloc[t] = advertise[t].data;
  }
  peer_seen_fc2 = false;
  fc_sent_phase = 0;
  cpl_update_timer = 0;
  // Requests that were in flight will never complete on this link.
  tl_out.clear();
  tags_open.clear();
}

void Endpoint::link_up() {
  reset_link();
  dl_state = 1;
  fc_timer = 0;
}

Packet fc_dllp(uint8_t type, uint32_t hdr, uint32_t data) {
  uint32_t dw = (uint32_t(type) << 24) | ((hdr & 0xFF) << 14) | (data & 0xFFF);
  uint8_t content[4] = {uint8_t(dw >> 24), uint8_t(dw >> 16), uint8_t(dw >> 8), uint8_t(dw)};
  return frame_dllp(content);
}

Packet seq_dllp(uint8_t type, uint16_t seq) {
  uint8_t content[4] = {type, 0, uint8_t((seq >> 8) & 0xF), uint8_t(seq)};
  return frame_dllp(content);
}

void Endpoint::tick() {
  if (dl_state == 0) return;

  // FLOW CONTROL INITIALISATION
  if (dl_state == 1 || dl_state == 2) {
    if (fc_timer-- <= 0) {
      fc_timer = FC_INIT_PERIOD;
      uint8_t base = dl_state == 1 ? 0x40 : 0xC0;
      for (int t = 0; t < 3; t++) {
        bool infinite = t == FC_CPL ? !finite_cpl_credits : !finite_credits;
        dllp_out.push_back(fc_dllp(base + 0x10 * t, infinite ? 0 : advertise[t].hdr, infinite ? 0 : advertise[t].data));
      }
      if (dl_state == 1) fc_sent_phase = 1;
    }
    if (dl_state == 1 && fc_sent_phase && peer_seen_fc1[0] && peer_seen_fc1[1] && peer_seen_fc1[2]) {
      dl_state = 2;
      fc_timer = 0;
    }
  }

  // ACK AND REPLAY TIMERS
  if (ack_pending) ack_timer++;
  if (!replay.empty() && replay_pos < 0) {
    if (++replay_timer >= replay_timeout) {
      replay_pos = 0;
      replay_timer = 0;
      replays++;
    }
  }

  // CREDIT RETURN
  // The limits move only when the UpdateFC is sent, so the credit check on
  // receive holds the block to what it has actually been told.
  // A lost UpdateFC is made good by a refresh every eighth period.
  if (dl_state == 3 && finite_credits && return_credits && ++update_timer >= UPDATE_FC_PERIOD) {
    update_timer = 0;
    bool refresh = ++update_count % 8 == 0;
    for (int t = 0; t < 2; t++) {
      if (t == FC_NP && hold_np_credits) continue;
      uint32_t hdr = advertise[t].hdr + hdr_used[t], data = advertise[t].data + data_used[t];
      if (hdr == hdr_alloc[t] && data == data_alloc[t] && !refresh) continue;
      hdr_alloc[t] = hdr;
      data_alloc[t] = data;
      dllp_out.push_back(fc_dllp(0x80 + 0x10 * t, hdr, data));
    }
  }
  if (dl_state == 3 && finite_cpl_credits && return_credits && ++cpl_update_timer >= cpl_update_period) {
    cpl_update_timer = 0;
    bool refresh = ++cpl_update_count % 8 == 0;
    uint32_t hdr = advertise[FC_CPL].hdr + hdr_used[FC_CPL], data = advertise[FC_CPL].data + data_used[FC_CPL];
    if (hdr != hdr_alloc[FC_CPL] || data != data_alloc[FC_CPL] || refresh) {
      hdr_alloc[FC_CPL] = hdr;
      data_alloc[FC_CPL] = data;
      dllp_out.push_back(fc_dllp(0xA0, advertise[FC_CPL].hdr ? hdr : 0, advertise[FC_CPL].data ? data : 0));
    }
  }
}

bool Endpoint::pull(Packet &out) {
  if (dl_state == 0) return false;

  // ACK AND NAK
  if (send_acks && dl_state == 3) {
    uint16_t last = uint16_t((next_rcv + SEQ_MOD - 1) % SEQ_MOD);
    if (ack_hold_seq >= 0 && (last - ack_hold_seq + SEQ_MOD) % SEQ_MOD < SEQ_MOD / 2) last = uint16_t((ack_hold_seq + SEQ_MOD - 1) % SEQ_MOD);
    if (nak_pending) {
      nak_pending = false;
      naks_sent++;
      out = seq_dllp(0x10, last);
      return true;
    }
    if (ack_now || (ack_pending > 0 && (ack_timer >= ack_latency || ack_pending >= ACK_COALESCE))) {
      ack_now = false;
      ack_pending = 0;
      ack_timer = 0;
      out = seq_dllp(0x00, last);
      return true;
    }
  }
  if (!dllp_out.empty()) {
    out = dllp_out.front();
    dllp_out.pop_front();
    return true;
  }
  if (dl_state != 3) return false;

  // REPLAY
  if (replay_pos >= 0) {
    if (replay_pos < int(replay.size())) {
      out = frame_tlp(replay[replay_pos].seq, replay[replay_pos].tlp);
      replay_pos++;
      return true;
    }
    replay_pos = -1;
    replay_timer = 0;
  }

  // NEW TLP
  // A posted TLP may pass requests and completions that wait for credits,
  // nothing passes a waiting posted TLP, and each type keeps its own order.
  if (replay.size() >= REPLAY_LIMIT) return false;
  bool waiting[3] = {};
  auto chosen = tl_out.end();
  int scanned = 0;
  for (auto it = tl_out.begin(); it != tl_out.end() && it->first <= sim.cycle && scanned < 64; ++it, scanned++) {
    const Bytes &bytes = it->second.first;
    size_t at = 0;
    while (at + 4 < bytes.size() && (bytes[at] >> 5) == PREFIX_FMT) at += 4;  // prefixes take the credits of their TLP
    bool data = (bytes[at] >> 5) & 2;
    int code = bytes[at] & 0x1F;
    int type = code == 0x0A || code == 0x0B ? FC_CPL : ((code == 0x00 && data) || (code & 0x18) == 0x10) ? FC_P : FC_NP;
    int length = ((bytes[at + 2] & 3) << 8) | bytes[at + 3];
    uint32_t data_need = data ? ((length ? length : 1024) + 3) / 4 : 0;
    bool blocked = waiting[FC_P] || waiting[type];
    if (!blocked && !peer_hdr_inf[type] && uint8_t(peer_hdr_limit[type] - (hdr_consumed[type] + 1)) > 128) blocked = true;
    if (!blocked && !peer_data_inf[type] && data_need &&
        ((peer_data_limit[type] - (data_consumed[type] + data_need)) & 0xFFF) > 2048)
      blocked = true;
    if (!blocked) {
      chosen = it;
      break;
    }
    waiting[type] = true;
    if (waiting[FC_P]) break;
  }
  if (chosen == tl_out.end()) return false;
  const Bytes bytes = chosen->second.first;
  Tlp head = Tlp::unpack(bytes, false);
  int type = head.fc_type();
  uint32_t data_need = (head.data_dws() + 3) / 4;
  if (sim.chance(nullify_rate)) {
    out = frame_tlp(next_seq, bytes);
    for (size_t i = out.bytes.size() - 4; i < out.bytes.size(); i++) out.bytes[i] ^= 0xFF;
    out.err = true;
    nullified_sent++;
    return true;
  }
  hdr_consumed[type]++;
  data_consumed[type] += data_need;
  out = frame_tlp(next_seq, bytes);
  if (replay.empty()) replay_timer = 0;
  replay.push_back({next_seq, bytes});
  next_seq = (next_seq + 1) % SEQ_MOD;
  if (chosen->second.second) {
    auto open = tags_open.find(transaction(head));
    if (open != tags_open.end() && --open->second == 0) tags_open.erase(open);
  }
  tl_out.erase(chosen);
  tlps_out++;
  if (on_sent) on_sent(port, bytes);
  return true;
}

void Endpoint::receive(const Packet &packet) {
  if (dl_state == 0) return;
  const Bytes &b = packet.bytes;

  // DLLP
  if (packet.dllp) {
    uint16_t crc = dllp_crc16(b.data());
    if (b.size() != 6 || b[4] != (crc & 0xFF) || b[5] != (crc >> 8)) {
      bad_dllps++;
      sim.check(false, strf("port %d: DLLP from the block with a bad CRC: %s", port, hex(b).c_str()));
      return;
    }
    uint8_t type = b[0];
    uint32_t dw = (uint32_t(b[0]) << 24) | (b[1] << 16) | (b[2] << 8) | b[3];
    if (type == 0x00 || type == 0x10) {
      uint16_t seq = dw & 0xFFF;
      uint16_t span = (next_seq + SEQ_MOD - 1 - ackd_seq) % SEQ_MOD;
      uint16_t dist = (seq + SEQ_MOD - ackd_seq) % SEQ_MOD;
      if (dist > span) {
        sim.check(false, strf("port %d: %s %d outside %d..%d", port, type ? "NAK" : "ACK", seq, ackd_seq,
                              (next_seq + SEQ_MOD - 1) % SEQ_MOD));
        return;
      }
      while (!replay.empty() && (seq + SEQ_MOD - replay.front().seq) % SEQ_MOD < SEQ_MOD / 2) {
        replay.pop_front();
        if (replay_pos > 0) replay_pos--;
        replay_timer = 0;
      }
      ackd_seq = seq;
      if (type == 0x10) {
        replay_pos = 0;
        replays++;
      }
      return;
    }
    int fc = (type >> 4) & 0x3;
    uint32_t hdr = (dw >> 14) & 0xFF, data = dw & 0xFFF;
    if ((type & 0xCF) == 0x40 || (type & 0xCF) == 0xC0) {
      if (fc > 2) return;
      if ((dw >> 22) & 3 || (dw >> 12) & 3) sim.check(false, strf("port %d: scaled flow control in %08x", port, dw));
      if (!peer_seen_fc1[fc] || dl_state == 1) {
        peer_hdr_inf[fc] = hdr == 0;
        peer_data_inf[fc] = data == 0;
        peer_hdr_limit[fc] = hdr;
        peer_data_limit[fc] = data;
        peer_seen_fc1[fc] = true;
      }
      if ((type & 0xC0) == 0xC0 && dl_state == 2) dl_state = 3;
      return;
    }
    if ((type & 0xCF) == 0x80) {
      if (fc > 2) return;
      if (!peer_hdr_inf[fc]) peer_hdr_limit[fc] = hdr;
      if (!peer_data_inf[fc]) peer_data_limit[fc] = data;
      if (dl_state == 2) dl_state = 3;
      return;
    }
    return;  // NOP and PM DLLPs
  }

  // TLP
  if (dl_state < 2) return;
  if (b.size() < 8) {
    tlps_bad++;
    return;
  }
  uint16_t seq = stp_seq(b);
  Bytes tlp(b.begin() + 4, b.end() - 4);
  Bytes expect = lcrc_bytes(lcrc32(seq, tlp.data(), tlp.size()));
  bool crc_good = std::equal(expect.begin(), expect.end(), b.end() - 4);
  bool crc_inverted = true;
  for (int i = 0; i < 4; i++) crc_inverted &= uint8_t(~expect[i]) == b[b.size() - 4 + i];
  size_t token_len = (b[0] >> 4) | ((b[1] & 0x7F) << 4);
  if (packet.err && crc_inverted) {
    tlps_nullified++;
    return;
  }
  if (!crc_good || packet.err || token_len * 4 != b.size()) {
    tlps_bad++;
    if (!nak_scheduled) {
      nak_scheduled = true;
      nak_pending = true;
    }
    return;
  }
  if (dl_state == 2) dl_state = 3;
  if (seq != next_rcv) {
    if ((next_rcv + SEQ_MOD - 1 - seq) % SEQ_MOD < SEQ_MOD / 2) {
      tlps_dup++;
      ack_now = true;
    } else if (!nak_scheduled) {
      nak_scheduled = true;
      nak_pending = true;
    }
    return;
  }
  next_rcv = (next_rcv + 1) % SEQ_MOD;
  nak_scheduled = false;
  ack_pending++;
  tlps_in++;
  if (on_received) on_received(port, tlp);
  check_digest(tlp);
  Tlp t = Tlp::unpack(tlp);
  if (ack_hold_seq < 0 && hold_acks_at && hold_acks_at(t)) ack_hold_seq = seq;
  int type = t.fc_type();
  if (finite_credits && type != FC_CPL) {
    hdr_used[type]++;
    data_used[type] += (t.data_dws() + 3) / 4;
    if (hdr_used[type] > hdr_alloc[type] || data_used[type] > data_alloc[type])
      sim.check(false, strf("port %d: block sent past the endpoint's %s credits", port, type ? "NP" : "P"));
  }

  // a field advertised as 0 is infinite
  if (finite_cpl_credits && type == FC_CPL) {
    hdr_used[type]++;
    data_used[type] += (t.data_dws() + 3) / 4;
    bool hdr_over = advertise[type].hdr && hdr_used[type] > hdr_alloc[type];
    bool data_over = advertise[type].data && data_used[type] > data_alloc[type];
    if (hdr_over || data_over)
      sim.check(false, strf("port %d: block sent past the endpoint's CPL credits (%u of %u headers, %u of %u data)", port,
                            hdr_used[type], hdr_alloc[type], data_used[type], data_alloc[type]));
    if ((advertise[type].hdr && hdr_used[type] == hdr_alloc[type]) ||
        (advertise[type].data && data_alloc[type] - data_used[type] < 16))
      credits_used_up[type]++;
  }
  handle_request(t);
}

// TRANSACTION LAYER

void Endpoint::queue_tlp(const Tlp &tlp, uint64_t delay, bool track) {
  if (track) tags_open[transaction(tlp)]++;
  Bytes bytes = tlp.pack();
  if (tlp.td || tlp.bad_digest || ecrc_send) ecrc_append(bytes, tlp.bad_digest);
  tl_out.emplace(sim.cycle + delay, std::make_pair(bytes, track));
}

void Endpoint::send_unexpected_completion(uint16_t tag) {
  Tlp c;
  c.fmt = 2;
  c.type = 0x0A;
  c.length = 1;
  c.completer_id = uint16_t(config[0x19]) << 8;
  c.requester_id = uint16_t(port) << 3;
  c.tag = tag;
  c.byte_count = 4;
  c.payload = {0xDE, 0xAD, 0xBE, 0xEF};
  queue_tlp(c);
}

static Tlp completion_for(const Tlp &req, uint16_t completer, int status) {
  Tlp c;
  c.fmt = 0;
  c.type = 0x0A;
  c.completer_id = completer;
  c.requester_id = req.requester_id;
  c.tag = req.tag;
  c.status = status;
  c.attr = req.attr & 0x6;
  return c;
}

// INBOUND DMA

uint16_t Endpoint::dma_requester_id(const DmaAttr &attr) const {
  return attr.requester_id >= 0 ? uint16_t(attr.requester_id) : uint16_t(captured_bus) << 8;
}

static Tlp dma_request(const Endpoint &ep, bool write, uint64_t addr, int bytes, const DmaAttr &attr) {
  Tlp t;
  uint64_t first_dw = addr & ~3ull, end_dw = (addr + bytes + 3) & ~3ull;
  t.fmt = (write ? 2 : 0) | (addr >= (1ull << 32) ? 1 : 0);
  t.type = 0x00;
  t.length = uint16_t(((end_dw - first_dw) / 4) & 0x3FF);
  t.addr = first_dw;
  t.requester_id = ep.dma_requester_id(attr);
  t.attr = attr.attr();
  t.tc = attr.tc;
  t.at = attr.at;
  t.ep = attr.poisoned;
  t.td = attr.digest;
  t.bad_digest = attr.bad_digest;
  int lead = int(addr & 3), trail = int(end_dw - (addr + bytes));
  uint8_t first = uint8_t((0xF << lead) & 0xF), last = uint8_t(0xF >> trail);
  if (end_dw - first_dw == 4) {
    t.first_be = first & last;
    t.last_be = 0;
  } else {
    t.first_be = first;
    t.last_be = last;
  }
  if (attr.first_be) t.first_be = attr.first_be;
  if (attr.last_be) t.last_be = attr.last_be;
  return t;
}

uint64_t Endpoint::dma_write(uint64_t addr, const Bytes &data, const DmaAttr &attr) {
  Tlp t = dma_request(*this, true, addr, int(data.size()), attr);
  t.payload.assign(size_t(t.length ? t.length : 1024) * 4, 0);
  for (size_t i = 0; i < data.size(); i++) t.payload[(addr & 3) + i] = data[i];
  queue_tlp(t);
  return ++dma_sent;
}

int Endpoint::dma_read(uint64_t addr, int bytes, const DmaAttr &attr) {
  if (dma_open >= dma_tag_limit) return -1;
  int tag = -1;
  for (int i = 0; i < dma_tag_count; i++) {
    int candidate = dma_tag_first + int((dma_sent + i) % dma_tag_count);
    if (!dma_tag_busy[candidate]) {
      tag = candidate;
      break;
    }
  }
  if (tag < 0) return -1;
  Tlp t = dma_request(*this, false, addr, bytes, attr);
  t.tag = uint16_t(tag);
  dma_tag_busy[tag] = true;
  dma_open++;
  queue_tlp(t);
  dma_sent++;
  return tag;
}

// Routing: 000b to the root complex, 011b broadcast, 100b local, 101b gathered
uint8_t message_type(uint8_t code) {
  if (code == MSG_PME_TURN_OFF || code == 0x00) return 0x13;
  if (code == MSG_PME_TO_ACK) return 0x15;
  if (code == MSG_PM_PME || (code >= 0x30 && code <= 0x33)) return 0x10;
  return 0x14;
}

// The message code sits where a request carries its byte enables.
void Endpoint::send_message(uint8_t code, int requester_id, uint64_t delay) {
  Tlp t;
  t.fmt = 1;
  t.type = message_type(code);
  DmaAttr own;
  own.requester_id = requester_id;
  t.requester_id = dma_requester_id(own);
  t.first_be = code & 0xF;
  t.last_be = code >> 4;
  queue_tlp(t, delay);
}

int Endpoint::dma_raw(Tlp tlp) {
  int tag = tlp.tag;
  if (tlp.fc_type() == FC_NP) {
    tag = -1;
    for (int i = 0; i < dma_tag_count && tag < 0; i++) {
      int candidate = dma_tag_first + int((dma_sent + i) % dma_tag_count);
      if (!dma_tag_busy[candidate]) tag = candidate;
    }
    if (tag < 0) return -1;
    tlp.tag = uint16_t(tag);
    dma_tag_busy[tag] = true;
    dma_open++;
  }
  queue_tlp(tlp);
  dma_sent++;
  return tag;
}

void Endpoint::handle_request(const Tlp &tlp) {
  TlpKind kind = tlp.kind();
  if (kind == K_CPL || kind == K_CPLD) {
    dma_completions++;
    if (on_completion)
      on_completion(port, tlp);
    else
      sim.check(false, strf("port %d: completion without a request: %s", port, tlp.str().c_str()));
    return;
  }
  tags_seen.push_back(tlp.tag);
  if (on_request) on_request(port, tlp);
  bool non_posted = tlp.fc_type() == FC_NP;
  uint16_t completer = completion_id >= 0 ? uint16_t(completion_id) : uint16_t(config[0x19]) << 8;
  if (non_posted && tags_open.count(transaction(tlp)))
    sim.check(false, strf("port %d: tag %03x reused while its request is open: %s", port, tlp.tag, tlp.str().c_str()));

  // CONFIGURATION
  if (kind == K_CFG0_RD || kind == K_CFG0_WR) {
    if (kind == K_CFG0_WR && tlp.cfg_reg == 0x18) config[0x19] = tlp.cfg_bus;
    if (kind == K_CFG0_WR) captured_bus = tlp.cfg_bus;
    completer = (uint16_t(tlp.cfg_bus) << 8) | (tlp.cfg_dev << 3) | tlp.cfg_fn;
    Tlp c = completion_for(tlp, completer, CPL_SC);
    c.byte_count = 4;
    if (crs_remaining > 0) {
      crs_remaining--;
      c.status = CPL_CRS;
    } else if (tlp.cfg_dev != 0 || tlp.cfg_fn != 0) {
      c.status = CPL_UR;
    } else if (kind == K_CFG0_RD) {
      uint32_t value = cfg_read_dw(tlp.cfg_reg);
      c.fmt = 2;
      c.length = 1;
      c.payload = {uint8_t(value), uint8_t(value >> 8), uint8_t(value >> 16), uint8_t(value >> 24)};
    } else {
      const Bytes &d = tlp.payload;
      cfg_write_dw(tlp.cfg_reg, d[0] | (d[1] << 8) | (d[2] << 16) | (uint32_t(d[3]) << 24), tlp.first_be);
    }
    queue_tlp(c, 0, true);
    return;
  }

  // MEMORY
  bool mem_en = config[0x04] & 2;
  uint64_t base = bar0();
  uint64_t offset = tlp.addr - base;
  uint64_t bytes = uint64_t(tlp.length ? tlp.length : 1024) * 4;
  bool hit = mem_en && tlp.addr >= base && offset + bytes <= bar_size[0];
  if (kind == K_MWR) {
    if (!hit) return;
    for (uint64_t i = 0; i < bytes; i++) {
      uint8_t be = i < 4 ? tlp.first_be : (i >= bytes - 4 ? tlp.last_be : 0xF);
      if (tlp.length == 1) be = tlp.first_be;
      if (be & (1 << (i % 4))) memory[offset + i] = tlp.payload[i];
    }
    return;
  }
  if (kind != K_MRD) {
    if (non_posted) queue_tlp(completion_for(tlp, completer, CPL_UR), 0, true);
    return;
  }
  if (on_memory_read && !on_memory_read(tlp)) return;

  // byte count and lower address of the whole read
  int lead = tlp.first_be ? __builtin_ctz(tlp.first_be) : 0;
  int total;
  if (tlp.length == 1) {
    total = tlp.first_be ? 32 - __builtin_clz(tlp.first_be) - lead : 1;
  } else {
    int trail = tlp.last_be ? 3 - (31 - __builtin_clz(tlp.last_be)) : 0;
    total = int(bytes) - lead - trail;
  }
  bool digest = digest_like_read && tlp.td;
  const Region *region = hit ? region_of(offset) : nullptr;
  Behaviour behaviour = region ? region->behaviour : Behaviour::NORMAL;
  if (!hit || behaviour == Behaviour::UR || behaviour == Behaviour::CA) {
    Tlp c = completion_for(tlp, completer, behaviour == Behaviour::CA ? CPL_CA : CPL_UR);
    c.byte_count = total & 0xFFF;
    c.lower_addr = (tlp.addr + lead) & 0x7F;
    c.td = digest;
    queue_tlp(c, 0, true);
    return;
  }
  if (behaviour == Behaviour::DROP) return;
  bool track = behaviour != Behaviour::LATE && behaviour != Behaviour::POISON_FIRST_LATE_REST;

  // completions split at RCB boundaries
  uint64_t start = tlp.addr, stop = tlp.addr + bytes;
  int remaining = total;
  bool first = true;
  bool held = behaviour == Behaviour::DELAY || behaviour == Behaviour::LATE || behaviour == Behaviour::SPLIT64;
  uint64_t delay = held ? region->cycles : 0;
  if (behaviour == Behaviour::MALFORMED) {
    Tlp c = completion_for(tlp, completer, CPL_SC);
    c.fmt = 2;
    c.length = (bytes / 4 + 1) & 0x3FF;
    c.byte_count = total & 0xFFF;
    c.lower_addr = (tlp.addr + lead) & 0x7F;
    c.payload.assign(c.length * 4, 0x5A);
    queue_tlp(c, 0, true);
    return;
  }
  while (start < stop) {
    uint64_t boundary = (start / RCB + 1) * RCB;
    uint64_t end = std::min(stop, boundary);
    bool split64 = behaviour == Behaviour::SPLIT64 || behaviour == Behaviour::POISON_FIRST_LATE_REST;
    if (!split64) {
      while (end < stop && end + RCB - start <= uint64_t(mps_bytes) && sim.chance(0.6)) end = std::min(stop, end + RCB);
    }
    Tlp c = completion_for(tlp, completer, CPL_SC);
    if (completion_attr >= 0) c.attr = uint8_t(completion_attr);
    c.fmt = 2;
    c.length = ((end - start) / 4) & 0x3FF;
    c.byte_count = remaining & 0xFFF;
    c.lower_addr = (first ? start + lead : start) & 0x7F;
    c.payload.assign(memory.begin() + (start - base), memory.begin() + (end - base));
    if (behaviour == Behaviour::POISON || (behaviour == Behaviour::POISON_FIRST_LATE_REST && first)) c.ep = true;
    c.td = digest;
    if (behaviour == Behaviour::BAD_ECRC) c.bad_digest = true;
    uint64_t this_delay = delay;
    if (behaviour == Behaviour::POISON_FIRST_LATE_REST && !first) this_delay = region->cycles;
    queue_tlp(c, this_delay, track);
    remaining -= int(end - start) - (first ? lead : 0);
    first = false;
    start = end;
  }
}

}  // namespace tdy
