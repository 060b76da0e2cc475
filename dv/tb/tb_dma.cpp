#include <algorithm>

#include "tb.h"
#include "tdy_rc_regs.h"

namespace tdy {

constexpr int LINE = AXI_BYTES;
constexpr uint64_t PAGE = 4096;

static bool contiguous_high(uint8_t be) { return be == 0xF || be == 0xE || be == 0xC || be == 0x8; }
static bool contiguous_low(uint8_t be) { return be == 0xF || be == 0x7 || be == 0x3 || be == 0x1; }

// Byte enable of byte i of a request of the given length
static bool byte_enabled(const Tlp &t, uint64_t i) {
  uint64_t bytes = uint64_t(t.length ? t.length : 1024) * 4;
  uint8_t be = t.length == 1 ? t.first_be : (i < 4 ? t.first_be : (i >= bytes - 4 ? t.last_be : 0xF));
  return (be >> (i % 4)) & 1;
}

static Bytes header_of(const Bytes &tlp) {
  size_t size = (tlp[0] >> 5) & 1 ? 16 : 12;
  return Bytes(tlp.begin(), tlp.begin() + std::min(size, tlp.size()));
}

DmaModel::DmaModel(Sim &sim) : sim_(sim) {}

void DmaModel::attach() {
  for (auto &ep : sim_.eps) {
    ep->on_sent = [this](int port, const Bytes &tlp) { on_sent(port, tlp); };
    ep->on_completion = [this](int port, const Tlp &tlp) { on_completion(port, tlp); };
  }
  AxiMemory &mem = *sim_.mem;
  mem.on_aw = [this](const MemBurst &b) { on_aw(b); };
  mem.on_w_last = [this](const MemBurst &b) { on_w_last(b); };
  mem.on_b = [this](const MemBurst &b) { on_b(b); };
  mem.on_ar = [this](const MemBurst &b) { on_ar(b); };
  mem.on_r_last = [this](const MemBurst &b) { on_r_last(b); };
}

void DmaModel::reset_model() {
  for (auto &w : windows) w = InWindow();
  max_burst = 3;
  strict = false;
  for (int p = 0; p < NUM_PORTS; p++) forget_port(p, true);
}

// The read slot ring keeps turning across a link-down flush, so only a
// block reset starts it again.
void DmaModel::forget_port(int port, bool block_reset) {
  uint64_t ar_count = stream_[port].ar_count;
  stream_[port] = Stream();
  if (!block_reset) stream_[port].ar_count = ar_count;
  for (auto it = reads_.begin(); it != reads_.end();)
    it = it->first.first == port ? reads_.erase(it) : std::next(it);
  Endpoint &ep = *sim_.eps[port];
  ep.dma_tag_busy.assign(1024, false);
  ep.dma_open = 0;
}

uint64_t DmaModel::expect_host(uint64_t pcie, int) const {
  for (const InWindow &w : windows) {
    if (!w.enable) continue;
    uint64_t mask = w.size_log2 >= 64 ? 0 : ~((1ull << w.size_log2) - 1);
    if ((pcie & mask) == (w.base & mask)) return w.translation + (pcie & ~mask);
  }
  return ~0ull;
}

// ROUTE

// The checks follow the receive check stage in its priority order:
// malformed, then UR, then poisoned.
Route DmaModel::route_of(int port, const Tlp &t, uint32_t *error) const {
  *error = 0;
  const Bridge &bridge = sim_.ref->bridge[port];
  TlpKind kind = t.kind();
  uint64_t bytes = uint64_t(t.length ? t.length : 1024) * 4;
  bool malformed = t.tc != 0 || !t.prefixes.empty();
  if (kind == K_MWR && bytes > uint64_t(bridge.mps)) malformed = true;
  if (kind == K_MRD && bytes > uint64_t(bridge.mrrs)) malformed = true;
  if ((kind == K_MWR || kind == K_MRD) && t.addr / PAGE != (t.addr + bytes - 1) / PAGE) malformed = true;
  if (t.length == 1) {
    if (t.last_be) malformed = true;
  } else {
    if (!t.first_be || !t.last_be) malformed = true;
    bool qw_pair = t.length == 2 && t.addr % 8 == 0;
    if (!qw_pair && (!contiguous_high(t.first_be) || !contiguous_low(t.last_be))) malformed = true;
  }
  if (malformed) {
    *error = TDY_RC_UNC_MALFORMED;
    return Route::MALFORMED;
  }
  Route ur = kind == K_MWR ? Route::DROP : Route::UR;
  Route decided;
  if ((kind == K_MWR || kind == K_MRD) && memory_route && memory_route(port, t, &decided, error)) return decided;
  if (kind != K_MWR && kind != K_MRD) {
    *error = TDY_RC_UNC_UR;
    return ur;
  }
  bool unsupported = t.at != 0 || !bridge.bus_master;
  if (!unsupported && sim_.full_build) {
    for (int q = 0; q < NUM_PORTS; q++) {
      const Bridge &other = sim_.ref->bridge[q];
      if (q == port || !other.mem_en || t.addr < other.mem_base || t.addr > other.mem_limit) continue;
      return Route::PEER;
    }
  }
  if (t.addr >= bridge.mem_base && t.addr <= bridge.mem_limit) unsupported = true;
  if (!unsupported && expect_host(t.addr) == ~0ull) unsupported = true;
  if (unsupported) {
    *error = TDY_RC_UNC_UR;
    return ur;
  }
  if (t.ep) {
    *error = TDY_RC_UNC_POISONED;
    return ur;
  }
  return kind == K_MWR ? Route::HOST_WRITE : Route::HOST_READ;
}

// The tests leave every error unmasked and clear the whole status at once,
// so the log is free exactly while the expected status is zero. Of several
// bits in one event the pointer names the lowest.
void DmaModel::log_error(int port, uint32_t bit, const Bytes &header) {
  if (!bit) return;
  if (!unc_expected[port]) {
    first_header[port] = header;
    first_error[port] = uint32_t(__builtin_ctz(bit));
  }
  unc_expected[port] |= bit;
}

void DmaModel::expect_error(int port, uint32_t bit, const Bytes &tlp) { log_error(port, bit, header_of(tlp)); }

// TLPS SENT BY THE ENDPOINTS

void DmaModel::on_sent(int port, const Bytes &bytes) {
  Tlp t = Tlp::unpack(bytes, false);
  TlpKind kind = t.kind();
  if (kind == K_CPL || kind == K_CPLD) return;
  tlps_seen++;
  uint64_t serial = ++serial_;
  Stream &s = stream_[port];
  bool posted = t.fc_type() == FC_P;
  uint64_t seq = s.posted;
  if (posted) s.posted++;
  if (lenient[port]) return;

  uint32_t error = 0;
  Route route = route_of(port, t, &error);
  size_t header = 4 * t.prefixes.size() + ((t.fmt & 1) ? 16 : 12);
  size_t expected_size = header + (t.fmt & 2 ? size_t(t.length ? t.length : 1024) * 4 : 0) + (t.td ? 4 : 0);
  if (bytes.size() != expected_size) {
    route = Route::MALFORMED;
    error = TDY_RC_UNC_MALFORMED;
  }
  if (sim_.full_build && t.td && bytes.size() == expected_size && !ecrc_good(bytes)) {
    route = posted ? Route::DROP : Route::UR;
    error = TDY_RC_UNC_ECRC;
  }
  if (error) log_error(port, error, header_of(bytes));
  if (posted) s.posted_state[seq] = Posted{false, t.requester_id, 0, sim_.cycle, false, header_of(bytes)};

  switch (route) {
    case Route::HOST_WRITE:
      add_write(port, t, serial, seq);
      break;
    case Route::HOST_READ:
      add_read(port, t, serial, s.posted);
      reads_[{port, (uint32_t(t.requester_id) << 10) | t.tag}].header = header_of(bytes);
      break;
    case Route::UR:
      add_ur(port, t);
      break;
    default:
      break;
  }
}

void DmaModel::add_write(int port, const Tlp &t, uint64_t serial, uint64_t seq) {
  Stream &s = stream_[port];
  uint64_t bytes = uint64_t(t.length ? t.length : 1024) * 4;
  if (t.length == 1 && t.first_be == 0) return;  // writes nothing, retires at once
  uint64_t start = expect_host(t.addr), end = start + bytes;
  uint64_t cut = uint64_t(LINE) << max_burst;
  std::vector<ExpBurst> bursts;
  for (uint64_t piece = start; piece < end;) {
    uint64_t stop = std::min(end, (piece / cut + 1) * cut);
    ExpBurst b;
    b.tlp = serial;
    b.addr = piece & ~uint64_t(LINE - 1);
    b.beats = int(((stop + LINE - 1) & ~uint64_t(LINE - 1)) - b.addr) / LINE;
    b.user = t.requester_id;
    b.cache = (t.attr & 1) ? 0x1 : 0x3;
    b.ro = t.attr & 2;
    b.seq = seq;
    b.strobe.assign(b.beats, 0);
    b.data.assign(b.beats, Bytes(LINE, 0));
    for (uint64_t a = piece; a < stop; a++) {
      uint64_t i = a - start;
      if (!byte_enabled(t, i)) continue;
      int beat = int((a - b.addr) / LINE), lane = int(a % LINE);
      b.strobe[beat] |= 1ull << lane;
      b.data[beat][lane] = t.payload[i];
      image[a] = t.payload[i];
      unknown.erase(a);
    }
    bursts.push_back(b);
    piece = stop;
  }
  bursts.front().first = true;
  bursts.back().last = true;
  Posted &p = s.posted_state[seq];
  p.host = true;
  p.bursts_left = int(bursts.size());
  p.retired = 0;
  for (ExpBurst &b : bursts) s.aw.push_back(b);
}

void DmaModel::add_read(int port, const Tlp &t, uint64_t serial, uint64_t stamp) {
  Stream &s = stream_[port];
  const Bridge &bridge = sim_.ref->bridge[port];
  ReadReq r;
  r.requester_id = t.requester_id;
  r.tag = t.tag;
  r.attr = t.attr;
  uint64_t bytes = uint64_t(t.length ? t.length : 1024) * 4;
  uint64_t start = t.addr, end = t.addr + bytes;
  r.pcie_to_axi = expect_host(t.addr) - t.addr;

  if (t.length == 1 && t.first_be == 0) {
    // one DW of zero data, no AXI read
    r.completions.push_back({CPL_SC, start, start + 4, 1, uint8_t(start & 0x7F)});
    for (int i = 0; i < 4; i++) r.data[start + i] = 0;
    reads_[{port, (uint32_t(t.requester_id) << 10) | t.tag}] = r;
    return;
  }

  // bursts, cut like writes
  uint64_t cut = uint64_t(LINE) << max_burst;
  for (uint64_t piece = start; piece < end;) {
    uint64_t stop = std::min(end, (piece / cut + 1) * cut);
    ExpBurst b;
    b.tlp = serial;
    b.addr = (piece + r.pcie_to_axi) & ~uint64_t(LINE - 1);
    b.beats = int((((stop + r.pcie_to_axi) + LINE - 1) & ~uint64_t(LINE - 1)) - b.addr) / LINE;
    b.user = t.requester_id;
    b.cache = (t.attr & 1) ? 0x1 : 0x3;
    b.ido = t.attr & 4;
    b.seq = stamp;
    b.first = piece == start;
    b.last = stop == end;
    b.request = (uint32_t(t.requester_id) << 10) | t.tag;
    s.ar.push_back(b);
    piece = stop;
  }

  // completions cut at every multiple of MPS, byte count from the byte enables
  uint64_t first_byte = end, last_end = start;
  for (uint64_t i = 0; i < bytes; i++)
    if (byte_enabled(t, i)) {
      first_byte = std::min(first_byte, start + i);
      last_end = start + i + 1;
    }
  uint64_t mps = bridge.mps;
  for (uint64_t piece = start; piece < end;) {
    uint64_t stop = std::min(end, (piece / mps + 1) * mps);
    uint64_t from = std::max(piece, first_byte);
    r.completions.push_back({CPL_SC, piece, stop, int(last_end - from) & 0xFFF, uint8_t(from & 0x7F)});
    piece = stop;
  }
  for (uint64_t a = first_byte; a < last_end; a++) {
    if (!byte_enabled(t, a - start)) continue;
    uint64_t axi = a + r.pcie_to_axi;
    if (unknown.count(axi)) continue;
    auto it = image.find(axi);
    r.data[a] = it == image.end() ? host_initial_byte(axi) : it->second;
  }
  reads_[{port, (uint32_t(t.requester_id) << 10) | t.tag}] = r;
}

void DmaModel::add_ur(int port, const Tlp &t) {
  ReadReq r;
  r.requester_id = t.requester_id;
  r.tag = t.tag;
  r.attr = t.attr;
  r.ur = true;
  ExpCompletion c;
  c.status = CPL_UR;
  bool locked_read = t.type == 0x01 && !(t.fmt & 2);
  if (t.kind() == K_MRD || locked_read) {
    uint64_t bytes = uint64_t(t.length ? t.length : 1024) * 4;
    uint64_t first_byte = t.addr + bytes, last_end = t.addr;
    for (uint64_t i = 0; i < bytes; i++)
      if (byte_enabled(t, i)) {
        first_byte = std::min(first_byte, t.addr + i);
        last_end = t.addr + i + 1;
      }
    if (t.length == 1 && t.first_be == 0) first_byte = t.addr, last_end = t.addr + 1;
    c.byte_count = int(last_end - first_byte) & 0xFFF;
    c.lower_addr = uint8_t(first_byte & 0x7F);
  } else {
    c.byte_count = 4;
    c.lower_addr = 0;
  }
  r.completions.push_back(c);
  reads_[{port, (uint32_t(t.requester_id) << 10) | t.tag}] = r;
}

// COMPLETIONS AT THE ENDPOINTS

void DmaModel::on_completion(int port, const Tlp &c) {
  if (peer_completion && peer_completion(port, c)) return;
  std::string what = strf("port %d: %s", port, c.str().c_str());
  auto key = std::make_pair(port, (uint32_t(c.requester_id) << 10) | c.tag);
  auto found = reads_.find(key);
  if (found == reads_.end()) {
    if (!lenient[port]) sim_.check(false, strf("%s: no request of the endpoint expects it", what.c_str()));
    return;
  }
  ReadReq &r = found->second;
  completions_checked++;
  completion_wire_bytes[port] += 4 + 12 + 4 * uint64_t(c.kind() == K_CPLD ? (c.length ? c.length : 1024) : 0) + 4;
  uint16_t completer = uint16_t(sim_.ref->root_bus) << 8 | uint16_t(port << 3);
  sim_.check(c.completer_id == completer, strf("%s: Completer ID, expected %04x", what.c_str(), completer));
  sim_.check(c.tc == 0 && c.ep == 0, strf("%s: TC or EP set", what.c_str()));
  sim_.check(c.attr == (r.attr & 3), strf("%s: attributes %x, expected %x", what.c_str(), c.attr, r.attr & 3));
  ExpCompletion e = r.completions.front();
  r.completions.pop_front();

  // a failed burst turns the first completion holding its bytes into CA
  bool ended = r.completions.empty();
  for (auto &range : r.failed)
    if (range.first < e.end && e.start < range.second) {
      e.status = CPL_CA;
      ended = true;
    }
  if (e.status != CPL_SC) {
    sim_.check(c.kind() == K_CPL && c.status == e.status && c.byte_count == e.byte_count && c.lower_addr == e.lower_addr,
               strf("%s: expected Cpl status %d bc %d la %02x", what.c_str(), e.status, e.byte_count, e.lower_addr));
  } else {
    int dws = int((e.end - e.start) / 4);
    sim_.check(c.kind() == K_CPLD && c.status == CPL_SC && c.byte_count == e.byte_count && c.lower_addr == e.lower_addr &&
                   c.length == dws,
               strf("%s: expected CplD len %d bc %d la %02x for %llx..%llx", what.c_str(), dws, e.byte_count,
                    e.lower_addr, (unsigned long long)e.start, (unsigned long long)e.end));
    if (c.kind() == K_CPLD && c.length == dws) {
      int mismatches = 0;
      for (uint64_t a = e.start; a < e.end; a++) {
        auto want = r.data.find(a);
        if (want == r.data.end() || c.payload[a - e.start] == want->second) continue;
        if (mismatches++ == 0)
          sim_.check(false, strf("%s: byte %llx is %02x, expected %02x", what.c_str(), (unsigned long long)a,
                                 c.payload[a - e.start], want->second));
      }
    }
  }
  if (ended) {
    reads_.erase(found);
    Endpoint &ep = *sim_.eps[port];
    if (c.tag < ep.dma_tag_busy.size() && ep.dma_tag_busy[c.tag]) {
      ep.dma_tag_busy[c.tag] = false;
      ep.dma_open--;
    }
  }
}

// MANAGER HANDSHAKES

void DmaModel::on_aw(const MemBurst &m) {
  Stream &s = stream_[m.port];
  if (lenient[m.port] && s.aw.empty()) return;
  std::string what = strf("port %d AW addr %llx len %d user %04x cache %x", m.port, (unsigned long long)m.addr,
                          m.beats - 1, m.user, m.cache);
  if (s.aw.empty()) {
    sim_.check(false, strf("%s: no TLP asks for it", what.c_str()));
    return;
  }
  ExpBurst e = s.aw.front();
  s.aw.pop_front();
  sim_.check(m.addr == e.addr && m.beats == e.beats && m.user == e.user && m.cache == e.cache,
             strf("%s: expected addr %llx len %d user %04x cache %x", what.c_str(), (unsigned long long)e.addr,
                  e.beats - 1, e.user, e.cache));
  if (strict && e.first && !e.ro)
    sim_.check(s.w.empty() && s.b.empty(),
               strf("%s: strict mode, issued while %zu earlier bursts wait for B", what.c_str(), s.w.size() + s.b.size()));
  s.w.push_back(e);
  bursts_checked++;
}

void DmaModel::on_w_last(const MemBurst &m) {
  Stream &s = stream_[m.port];
  if (s.w.empty()) return;  // already reported at AW
  ExpBurst &e = s.w.front();
  for (int beat = 0; beat < std::min(m.beats, e.beats); beat++) {
    if (m.strobe[beat] != e.strobe[beat]) {
      sim_.check(false, strf("port %d W addr %llx beat %d: strobe %016llx, expected %016llx", m.port,
                             (unsigned long long)m.addr, beat, (unsigned long long)m.strobe[beat],
                             (unsigned long long)e.strobe[beat]));
      break;
    }
    bool same = true;
    for (int i = 0; i < LINE; i++)
      if (((e.strobe[beat] >> i) & 1) && m.data[beat][i] != e.data[beat][i]) same = false;
    if (!same) {
      sim_.check(false, strf("port %d W addr %llx beat %d: data differs", m.port, (unsigned long long)m.addr, beat));
      break;
    }
  }
  s.b.push_back(e);
  s.w.pop_front();
}

void DmaModel::retire(int port, uint64_t seq, uint64_t cycle) {
  auto it = stream_[port].posted_state.find(seq);
  if (it != stream_[port].posted_state.end()) it->second.retired = cycle;
}

void DmaModel::on_b(const MemBurst &m) {
  Stream &s = stream_[m.port];
  if (s.b.empty()) return;
  ExpBurst e = s.b.front();
  s.b.pop_front();
  if (m.resp != OKAY) {
    for (int beat = 0; beat < e.beats; beat++)
      for (int i = 0; i < LINE; i++)
        if ((e.strobe[beat] >> i) & 1) unknown.insert(e.addr + uint64_t(beat) * LINE + i);
  }
  auto it = s.posted_state.find(e.seq);
  if (it == s.posted_state.end()) return;
  Posted &p = it->second;
  if (m.resp != OKAY && !p.failed) {
    // one error event per TLP
    p.failed = true;
    log_error(m.port, TDY_RC_UNC_CA, p.header);
  }
  if (--p.bursts_left == 0) p.retired = sim_.cycle;
}

void DmaModel::on_ar(const MemBurst &m) {
  Stream &s = stream_[m.port];
  uint64_t slot = s.ar_count++ % 128;
  if (lenient[m.port] && s.ar.empty()) return;
  std::string what = strf("port %d AR id %02x addr %llx len %d user %04x", m.port, m.id, (unsigned long long)m.addr,
                          m.beats - 1, m.user);
  if (s.ar.empty()) {
    sim_.check(false, strf("%s: no read asks for it", what.c_str()));
    return;
  }
  ExpBurst e = s.ar.front();
  s.ar.pop_front();
  sim_.check(m.addr == e.addr && m.beats == e.beats && m.user == e.user && m.cache == e.cache,
             strf("%s: expected addr %llx len %d user %04x cache %x", what.c_str(), (unsigned long long)e.addr,
                  e.beats - 1, e.user, e.cache));
  sim_.check((m.id & 0x7F) == slot, strf("%s: read slot %d, expected %llu", what.c_str(), m.id & 0x7F,
                                         (unsigned long long)slot));
  bursts_checked++;

  // every earlier host write (of the same requester with IDO) has its B
  for (auto it = s.posted_state.begin(); it != s.posted_state.end() && it->first < e.seq;) {
    const Posted &p = it->second;
    bool done = p.retired && p.retired < sim_.cycle;
    if (p.host && !done && (!e.ido || p.requester_id == e.user)) {
      sim_.check(false, strf("%s: read issued before the B of posted write %llu", what.c_str(),
                             (unsigned long long)it->first));
      break;
    }
    ++it;
  }
  while (!s.posted_state.empty() && s.posted_state.begin()->second.retired &&
         s.posted_state.begin()->second.retired < sim_.cycle && s.posted_state.begin()->first + 64 < s.posted)
    s.posted_state.erase(s.posted_state.begin());

  // a failed burst ends its request with CA
  if (m.resp != OKAY) {
    auto found = reads_.find({m.port, e.request});
    if (found != reads_.end()) {
      uint64_t lo = m.addr - found->second.pcie_to_axi;
      if (found->second.failed.empty()) log_error(m.port, TDY_RC_UNC_CA, found->second.header);
      found->second.failed.push_back({lo, lo + uint64_t(m.beats) * LINE});
    }
  }
}

void DmaModel::on_r_last(const MemBurst &) {}

// QUERIES AND END CHECKS

bool DmaModel::writes_retired(int port, uint64_t before_seq, int requester_id) const {
  for (auto &entry : stream_[port].posted_state) {
    if (entry.first >= before_seq) break;
    const Posted &p = entry.second;
    if (p.host && (requester_id < 0 || p.requester_id == requester_id) && !(p.retired && p.retired < sim_.cycle))
      return false;
  }
  return true;
}

bool DmaModel::idle(int port) const {
  const Stream &s = stream_[port];
  if (!s.aw.empty() || !s.w.empty() || !s.b.empty() || !s.ar.empty()) return false;
  for (auto &r : reads_)
    if (r.first.first == port) return false;
  return true;
}

bool DmaModel::idle() const {
  for (int p = 0; p < NUM_PORTS; p++)
    if (!lenient[p] && !idle(p)) return false;
  return true;
}

void DmaModel::check_end() {
  for (int p = 0; p < NUM_PORTS; p++) {
    if (lenient[p]) continue;
    const Stream &s = stream_[p];
    if (!s.aw.empty())
      sim_.check(false, strf("port %d: %zu predicted write bursts never reached AXI (first addr %llx)", p, s.aw.size(),
                             (unsigned long long)s.aw.front().addr));
    if (!s.w.empty() || !s.b.empty())
      sim_.check(false, strf("port %d: %zu write bursts without W data or B", p, s.w.size() + s.b.size()));
    if (!s.ar.empty())
      sim_.check(false, strf("port %d: %zu predicted read bursts never reached AXI (first addr %llx)", p, s.ar.size(),
                             (unsigned long long)s.ar.front().addr));
  }
  int open = 0;
  for (auto &r : reads_)
    if (!lenient[r.first.first] && open++ < 4)
      sim_.check(false, strf("port %d: request %04x tag %03x still waits for %zu completions", r.first.first,
                             r.second.requester_id, r.second.tag, r.second.completions.size()));
}

void DmaModel::check_memory() {
  const AxiMemory &mem = *sim_.mem;
  int mismatches = 0;
  for (auto &entry : image) {
    if (unknown.count(entry.first)) continue;
    uint8_t seen = mem.peek(entry.first);
    if (seen != entry.second && mismatches++ < 4)
      sim_.check(false, strf("host memory at %llx is %02x, expected %02x", (unsigned long long)entry.first, seen,
                             entry.second));
  }
  for (auto &entry : mem.memory) {
    if (image.count(entry.first) || unknown.count(entry.first)) continue;
    if (entry.second != host_initial_byte(entry.first) && mismatches++ < 4)
      sim_.check(false, strf("host memory at %llx written although no TLP covers it", (unsigned long long)entry.first));
  }
}

void DmaModel::check_errors(int port) {
  uint32_t unc = regs_unc_status(sim_, port);
  sim_.check(unc == unc_expected[port], strf("port %d: UNC_STATUS %08x, expected %08x", port, unc, unc_expected[port]));
  if (unc_expected[port] && !first_header[port].empty() && unc == unc_expected[port])
    regs_check_first_error(sim_, port, first_error[port], first_header[port]);
}

// REGISTERS AND SETUP

void regs_set_inbound_window(Sim &sim, int index, const InWindow &window) {
  Apb &apb = *sim.apb;
  apb.write(TDY_RC_GLB_IWIN_CTL(index), 12u << TDY_RC_WIN_CTL_SIZE_LOG2_SHIFT);
  apb.write(TDY_RC_GLB_IWIN_BASE_LO(index), uint32_t(window.base) & TDY_RC_WIN_BASE_LO_ADDR_MASK);
  apb.write(TDY_RC_GLB_IWIN_BASE_HI(index), uint32_t(window.base >> 32));
  apb.write(TDY_RC_GLB_IWIN_XLAT_LO(index), uint32_t(window.translation) & TDY_RC_WIN_XLAT_LO_ADDR_MASK);
  apb.write(TDY_RC_GLB_IWIN_XLAT_HI(index), uint32_t(window.translation >> 32));
  uint32_t ctl = (window.enable ? TDY_RC_WIN_CTL_ENABLE_MASK : 0) |
                 ((uint32_t(window.size_log2) << TDY_RC_WIN_CTL_SIZE_LOG2_SHIFT) & TDY_RC_WIN_CTL_SIZE_LOG2_MASK);
  apb.write(TDY_RC_GLB_IWIN_CTL(index), ctl);
  uint32_t readback = apb.read(TDY_RC_GLB_IWIN_CTL(index));
  sim.check(readback == ctl, strf("inbound window %d control reads %08x after writing %08x", index, readback, ctl));
  sim.dma->windows[index] = window;
}

void regs_set_axi_ctl(Sim &sim, int max_burst, bool strict) {
  uint32_t value = ((uint32_t(max_burst) << TDY_RC_GLB_AXI_CTL_MAX_BURST_SHIFT) & TDY_RC_GLB_AXI_CTL_MAX_BURST_MASK) |
                   (strict ? TDY_RC_GLB_AXI_CTL_STRICT_ORDER_MASK : 0);
  sim.apb->write(TDY_RC_GLB_AXI_CTL, value);
  sim.dma->max_burst = max_burst;
  sim.dma->strict = strict;
  sim.mem->max_burst_bytes = LINE << max_burst;
}

// Device Control of the root port: MPS, MRRS, Extended Tag Field Enable. The
// endpoint gets the same MPS.
void regs_set_mps(Sim &sim, int port, int mps_bytes, int mrrs_bytes) {
  int code = __builtin_ctz(mps_bytes) - 7;
  int read_code = __builtin_ctz(mrrs_bytes) - 7;
  cfg_write(sim, 0, port, 0, ROOT_PCIE_CAP + 0x08, 0x0100 | (read_code << 12) | (code << 5), 0x3);
  sim.ref->bridge[port].mps = mps_bytes;
  sim.ref->bridge[port].mrrs = mrrs_bytes;
  Endpoint &ep = *sim.eps[port];
  cfg_write(sim, sim.ref->bridge[port].sec, 0, 0, 0x48, 0x2000 | (code << 5), 0x3);
  sim.check(ep.mps_bytes == mps_bytes, strf("port %d: endpoint MPS not set", port));
}

uint64_t host_pcie(int port, uint64_t offset) { return HOST_PCIE_BASE + (uint64_t(port) << 24) + offset; }

void setup_dma(Sim &sim) {
  setup_fabric(sim);
  program_dma(sim);
}

void program_dma(Sim &sim) {
  InWindow host;
  host.enable = true;
  host.base = HOST_PCIE_BASE;
  host.size_log2 = HOST_WINDOW_LOG2;
  host.translation = HOST_AXI_BASE;
  regs_set_inbound_window(sim, 0, host);
  regs_set_axi_ctl(sim, 3, false);
  for (int p = 0; p < NUM_PORTS; p++) sim.check(sim.eps[p]->captured_bus == sim.ref->bridge[p].sec, "endpoint bus number");
}

Bytes random_bytes(Sim &sim, size_t count) {
  Bytes out(count);
  for (auto &b : out) b = uint8_t(sim.rand_range(0, 255));
  return out;
}

void wait_dma_idle(Sim &sim, uint64_t timeout) {
  auto queued = [&] {
    for (auto &ep : sim.eps)
      if (!ep->tl_out.empty()) return true;
    return false;
  };
  sim.run_until([&] { return !queued() && sim.dma->idle() && sim.mem->idle(); }, timeout, "inbound DMA to finish");
}

}  // namespace tdy
