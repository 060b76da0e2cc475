#include <algorithm>

#include "tb.h"

namespace tdy {

constexpr int LINE = AXI_BYTES;
constexpr int AXI_INCR = 1;
constexpr int PROT_DATA = 0x2;   // unprivileged, non-secure, data
constexpr int CACHE_SNOOP = 0x3;
constexpr int CACHE_NO_SNOOP = 0x1;

uint8_t host_initial_byte(uint64_t addr) {
  uint64_t x = (addr + 0x5555) * 0xD6E8FEB86659FD93ull;
  return uint8_t((x ^ (x >> 29)) >> 40);
}

AxiMemory::AxiMemory(Sim &sim) : sim_(sim) { restart_streams(); }

void AxiMemory::restart_streams() {
  for (int p = 0; p < NUM_PORTS; p++) {
    std::seed_seq seed{sim_.options.seed, uint64_t(p), uint64_t(0x6D656D)};
    port_stream_[p].seed(seed);
  }
  for (int m = 0; m < 2; m++) {
    std::seed_seq seed{sim_.options.seed, uint64_t(NUM_PORTS + m), uint64_t(0x6D656D)};
    manager_stream_[m].seed(seed);
  }
}

bool AxiMemory::chance(std::mt19937_64 &stream, double p) {
  return p > 0 && std::uniform_real_distribution<double>(0, 1)(stream) < p;
}

uint64_t AxiMemory::draw(std::mt19937_64 &stream, uint64_t lo, uint64_t hi) {
  return std::uniform_int_distribution<uint64_t>(lo, hi)(stream);
}

void AxiMemory::reset_model() {
  for (int m = 0; m < 2; m++) {
    w_order_[m].clear();
    b_queue_[m].clear();
    r_queue_[m].clear();
    b_id_[m] = r_id_[m] = -1;
    aw_held_[m] = Request();
    ar_held_[m] = Request();
    w_held_[m] = false;
  }
  landing_.clear();
}

void AxiMemory::set_latency(int write_cycles, int read_cycles) {
  write_latency_min = write_latency_max = write_cycles;
  read_latency_min = read_latency_max = read_cycles;
}

void AxiMemory::set_backpressure(double ready_rate, double response_gap_rate) {
  aw_ready_rate = w_ready_rate = ar_ready_rate = ready_rate;
  b_gap_rate = r_gap_rate = response_gap_rate;
}

uint8_t AxiMemory::peek(uint64_t addr) const {
  auto it = memory.find(addr);
  return it == memory.end() ? host_initial_byte(addr) : it->second;
}

bool AxiMemory::idle() const {
  for (int m = 0; m < 2; m++) {
    if (!w_order_[m].empty()) return false;
    for (auto &q : b_queue_[m])
      if (!q.second.empty()) return false;
    for (auto &q : r_queue_[m])
      if (!q.second.empty()) return false;
  }
  return landing_.empty();
}

size_t AxiMemory::writes_outstanding(int port) const {
  size_t count = 0;
  int m = port / 2;
  for (auto &b : w_order_[m]) count += b->port == port;
  for (auto &q : b_queue_[m])
    for (auto &b : q.second) count += b->port == port;
  return count;
}

// REQUEST CHANNELS

MemBurst AxiMemory::capture(int m, bool write) const {
  Vtdy_rc &t = *sim_.top;
  MemBurst b;
  b.manager = m;
  b.write = write;
  if (write) {
    b.id = uint8_t(t.o_m_awid >> (8 * m));
    b.addr = uint64_t(t.o_m_awaddr[2 * m]) | (uint64_t(t.o_m_awaddr[2 * m + 1]) << 32);
    b.beats = int(((t.o_m_awlen >> (8 * m)) & 0xFF) + 1);
    b.size = int((t.o_m_awsize >> (3 * m)) & 7);
    b.burst = int((t.o_m_awburst >> (2 * m)) & 3);
    b.cache = int((t.o_m_awcache >> (4 * m)) & 0xF);
    b.prot = int((t.o_m_awprot >> (3 * m)) & 7);
    b.lock = int((t.o_m_awlock >> m) & 1);
    b.user = uint16_t(t.o_m_awuser >> (16 * m));
  } else {
    b.id = uint8_t(t.o_m_arid >> (8 * m));
    b.addr = uint64_t(t.o_m_araddr[2 * m]) | (uint64_t(t.o_m_araddr[2 * m + 1]) << 32);
    b.beats = int(((t.o_m_arlen >> (8 * m)) & 0xFF) + 1);
    b.size = int((t.o_m_arsize >> (3 * m)) & 7);
    b.burst = int((t.o_m_arburst >> (2 * m)) & 3);
    b.cache = int((t.o_m_arcache >> (4 * m)) & 0xF);
    b.prot = int((t.o_m_arprot >> (3 * m)) & 7);
    b.lock = int((t.o_m_arlock >> m) & 1);
    b.user = uint16_t(t.o_m_aruser >> (16 * m));
  }
  b.port = manager_port(m, b.id);
  return b;
}

// Rules that hold for every burst, whatever TLP it came from
void AxiMemory::check_request(const MemBurst &b, const char *channel) {
  std::string where = strf("manager %d %s id %02x addr %llx len %d", b.manager, channel, b.id, (unsigned long long)b.addr,
                           b.beats - 1);
  uint64_t bytes = uint64_t(b.beats) * LINE;
  sim_.check(b.size == 6, strf("%s: size %d, expected 6", where.c_str(), b.size));
  sim_.check(b.burst == AXI_INCR, strf("%s: burst type %d, expected INCR", where.c_str(), b.burst));
  sim_.check(b.prot == PROT_DATA, strf("%s: prot %d, expected 010b", where.c_str(), b.prot));
  sim_.check(b.cache == CACHE_SNOOP || b.cache == CACHE_NO_SNOOP, strf("%s: cache %x", where.c_str(), b.cache));
  sim_.check(b.lock == 0, strf("%s: locked access", where.c_str()));
  sim_.check(b.addr % LINE == 0, strf("%s: address not on a 64-byte line", where.c_str()));
  sim_.check(bytes <= uint64_t(max_burst_bytes), strf("%s: %llu bytes, MAX_BURST allows %d", where.c_str(),
                                                      (unsigned long long)bytes, max_burst_bytes));
  sim_.check(b.addr / 4096 == (b.addr + bytes - 1) / 4096, strf("%s: crosses 4 KB", where.c_str()));
  if (b.write) sim_.check((b.id & 0x7F) == 0, strf("%s: AWID other than the port's one ID", where.c_str()));
}

// AXI: once valid is up it stays up, with the same payload, until ready.
void AxiMemory::check_stable(int m, const char *channel, Request &held, bool valid, bool ready, const MemBurst &now) {
  if (held.valid) {
    const MemBurst &was = held.burst;
    bool same = valid && was.id == now.id && was.addr == now.addr && was.beats == now.beats && was.user == now.user &&
                was.cache == now.cache && was.size == now.size && was.burst == now.burst && was.prot == now.prot;
    sim_.check(same, strf("manager %d: %s changed or dropped before its handshake", m, channel));
  }
  held.valid = valid && !ready;
  if (held.valid) held.burst = now;
}

int AxiMemory::inject(const MemBurst &b) {
  uint64_t end = b.addr + uint64_t(b.beats) * LINE;
  for (MemError &e : errors) {
    if (e.write != b.write || e.count == 0 || b.addr >= e.hi || end <= e.lo) continue;
    if (e.count > 0) e.count--;
    return e.resp;
  }
  return OKAY;
}

// A failed write leaves memory as it was.
void AxiMemory::apply(MemBurst &b) {
  if (b.applied) return;
  b.applied = true;
  if (b.resp == OKAY)
    for (int beat = 0; beat < b.beats; beat++)
      for (int i = 0; i < LINE; i++)
        if ((b.strobe[beat] >> i) & 1) memory[b.addr + uint64_t(beat) * LINE + i] = b.data[beat][i];
  if (on_visible) on_visible(b);
}

// RESPONSE CHOICE

// A response stays on the bus until its handshake. Otherwise any ID whose
// head is due may go, oldest first unless reordering is allowed.
void AxiMemory::pick_b(int m) {
  if (b_id_[m] >= 0) return;
  std::vector<uint8_t> due;
  uint64_t oldest = UINT64_MAX;
  int oldest_id = -1;
  for (auto &q : b_queue_[m]) {
    if (q.second.empty()) continue;
    const MemBurst &head = *q.second.front();
    if (head.due > sim_.cycle || !head.applied) continue;
    due.push_back(q.first);
    if (head.serial < oldest) {
      oldest = head.serial;
      oldest_id = q.first;
    }
  }
  if (due.empty()) return;
  uint8_t id = reorder ? due[draw(manager_stream_[m], 0, due.size() - 1)] : uint8_t(oldest_id);
  if (chance(port_stream_[manager_port(m, id)], b_gap_rate)) return;
  b_id_[m] = id;
}

void AxiMemory::pick_r(int m) {
  if (r_id_[m] >= 0) return;
  std::vector<uint8_t> due;
  uint64_t oldest = UINT64_MAX;
  int oldest_id = -1;
  for (auto &q : r_queue_[m]) {
    if (q.second.empty()) continue;
    const MemBurst &head = *q.second.front();
    if (head.due > sim_.cycle) continue;
    // without interleaving a burst under way keeps the bus
    if (!interleave && head.done > 0) {
      r_id_[m] = q.first;
      return;
    }
    due.push_back(q.first);
    if (head.serial < oldest) {
      oldest = head.serial;
      oldest_id = q.first;
    }
  }
  if (due.empty()) return;
  uint8_t id = reorder ? due[draw(manager_stream_[m], 0, due.size() - 1)] : uint8_t(oldest_id);
  if (chance(port_stream_[manager_port(m, id)], r_gap_rate)) return;
  r_id_[m] = id;
}

// DRIVE AND SAMPLE

void AxiMemory::drive() {
  Vtdy_rc &t = *sim_.top;

  // writes land in memory at their visibility time, in issue order on ties
  std::sort(landing_.begin(), landing_.end(), [](const BurstPtr &a, const BurstPtr &b) {
    return a->visible != b->visible ? a->visible < b->visible : a->serial < b->serial;
  });
  while (!landing_.empty() && landing_.front()->visible <= sim_.cycle) {
    apply(*landing_.front());
    landing_.erase(landing_.begin());
  }

  // Ready is drawn from the stream of the port whose request is presented.
  // The outputs are registered, so valid and the ID are already known here.
  for (int m = 0; m < 2; m++) {
    bool running = !sim_.in_reset;
    bool aw_valid = get_bit(t.o_m_awvalid, m), ar_valid = get_bit(t.o_m_arvalid, m), w_valid = get_bit(t.o_m_wvalid, m);
    int aw_port = manager_port(m, uint8_t(t.o_m_awid >> (8 * m))), ar_port = manager_port(m, uint8_t(t.o_m_arid >> (8 * m)));
    ready_aw_[m] = running && aw_valid && sim_.cycle >= hold_aw_until && chance(port_stream_[aw_port], aw_ready_rate);
    ready_ar_[m] = running && ar_valid && sim_.cycle >= hold_ar_until && chance(port_stream_[ar_port], ar_ready_rate);
    ready_w_[m] = running && w_valid && !w_order_[m].empty() && sim_.cycle >= hold_w_until &&
                  chance(port_stream_[w_order_[m].front()->port], w_ready_rate);
    set_bit(t.i_m_awready, m, ready_aw_[m]);
    set_bit(t.i_m_arready, m, ready_ar_[m]);
    set_bit(t.i_m_wready, m, ready_w_[m]);

    // B
    if (running) pick_b(m);
    bool b_valid = b_id_[m] >= 0;
    set_bit(t.i_m_bvalid, m, b_valid);
    t.i_m_bresp &= ~(3u << (2 * m));
    if (b_valid) {
      const MemBurst &head = *b_queue_[m][b_id_[m]].front();
      t.i_m_bid = (t.i_m_bid & ~(0xFFu << (8 * m))) | (uint32_t(head.id) << (8 * m));
      t.i_m_bresp |= uint32_t(head.resp) << (2 * m);
    }

    // R
    if (running) pick_r(m);
    bool r_valid = r_id_[m] >= 0;
    set_bit(t.i_m_rvalid, m, r_valid);
    t.i_m_rresp &= ~(3u << (2 * m));
    set_bit(t.i_m_rlast, m, false);
    if (r_valid) {
      const MemBurst &head = *r_queue_[m][r_id_[m]].front();
      t.i_m_rid = (t.i_m_rid & ~(0xFFu << (8 * m))) | (uint32_t(head.id) << (8 * m));
      t.i_m_rresp |= uint32_t(head.resp) << (2 * m);
      uint64_t base = head.addr + uint64_t(head.done) * LINE;
      for (int i = 0; i < LINE; i++)
        set_wide_byte(t.i_m_rdata, m * LINE + i, head.resp == OKAY ? peek(base + i) : uint8_t(0xEE));
      set_bit(t.i_m_rlast, m, head.done == head.beats - 1);
    }
  }
}

void AxiMemory::sample() {
  Vtdy_rc &t = *sim_.top;
  if (sim_.in_reset) {
    // Outputs are registered, so the first reset cycle may still show the old state.
    if (++reset_cycles_ > 1) {
      bool any = t.o_m_awvalid || t.o_m_wvalid || t.o_m_arvalid || t.o_m_bready || t.o_m_rready;
      sim_.check(!any, "manager valid or ready output high during reset");
    }
    return;
  }
  reset_cycles_ = 0;

  for (int m = 0; m < 2; m++) {
    bool aw_valid = get_bit(t.o_m_awvalid, m), w_valid = get_bit(t.o_m_wvalid, m), ar_valid = get_bit(t.o_m_arvalid, m);
    if (aw_valid || w_valid || ar_valid) activity_cycles++;

    // AW
    MemBurst aw = capture(m, true);
    check_stable(m, "AW", aw_held_[m], aw_valid, ready_aw_[m], aw);
    if (aw_valid && !ready_aw_[m]) aw_held_cycles++;
    if (aw_valid && ready_aw_[m]) {
      auto burst = std::make_shared<MemBurst>(aw);
      burst->serial = ++serial_;
      burst->addr_cycle = sim_.cycle;
      burst->resp = inject(*burst);
      check_request(*burst, "AW");
      w_order_[m].push_back(burst);
      aw_count++;
      if (on_aw) on_aw(*burst);
    }

    // W
    if (w_held_[m]) sim_.check(w_valid, strf("manager %d: W valid dropped before its handshake", m));
    w_held_[m] = w_valid && !ready_w_[m];
    if (w_valid && ready_w_[m]) {
      if (w_order_[m].empty()) {
        sim_.check(false, strf("manager %d: W beat without an AW", m));
      } else {
        BurstPtr burst = w_order_[m].front();
        Bytes data(LINE);
        for (int i = 0; i < LINE; i++) data[i] = get_wide_byte(t.o_m_wdata, m * LINE + i);
        uint64_t strobe = uint64_t(t.o_m_wstrb[2 * m]) | (uint64_t(t.o_m_wstrb[2 * m + 1]) << 32);
        burst->data.push_back(data);
        burst->strobe.push_back(strobe);
        write_bytes[burst->port] += __builtin_popcountll(strobe);
        w_count++;
        burst->done++;
        bool last = get_bit(t.o_m_wlast, m);
        if (last != (burst->done == burst->beats))
          sim_.check(false, strf("manager %d: wlast %d on beat %d of %d", m, last, burst->done, burst->beats));
        if (burst->done == burst->beats) {
          w_order_[m].pop_front();
          burst->data_cycle = sim_.cycle;
          std::mt19937_64 &stream = port_stream_[burst->port];
          uint64_t latency = draw(stream, write_latency_min, write_latency_max);
          burst->due = sim_.cycle + latency;
          switch (visibility) {
            case Visibility::AT_W:
              burst->visible = sim_.cycle;
              break;
            case Visibility::AT_B:
              burst->visible = burst->due;
              break;
            case Visibility::OUT_OF_ORDER:
              burst->visible = sim_.cycle + draw(stream, 0, latency);
              break;
          }
          // Writes to one line keep their order in every mode.
          for (const BurstPtr &other : landing_)
            if (other->addr < burst->addr + uint64_t(burst->beats) * LINE &&
                burst->addr < other->addr + uint64_t(other->beats) * LINE)
              burst->visible = std::max(burst->visible, other->visible);
          burst->due = std::max(burst->due, burst->visible);
          if (visibility == Visibility::AT_W && landing_.empty())
            apply(*burst);
          else
            landing_.push_back(burst);
          b_queue_[m][burst->id].push_back(burst);
          if (on_w_last) on_w_last(*burst);
        }
      }
    }

    // B
    if (b_id_[m] >= 0 && get_bit(t.o_m_bready, m)) {
      auto &queue = b_queue_[m][b_id_[m]];
      BurstPtr burst = queue.front();
      queue.pop_front();
      burst->resp_cycle = sim_.cycle;
      b_id_[m] = -1;
      b_count++;
      if (on_b) on_b(*burst);
    }

    // AR
    MemBurst ar = capture(m, false);
    check_stable(m, "AR", ar_held_[m], ar_valid, ready_ar_[m], ar);
    if (ar_valid && ready_ar_[m]) {
      auto burst = std::make_shared<MemBurst>(ar);
      burst->serial = ++serial_;
      burst->addr_cycle = sim_.cycle;
      burst->due = sim_.cycle + draw(port_stream_[burst->port], read_latency_min, read_latency_max);
      burst->resp = inject(*burst);
      check_request(*burst, "AR");
      r_queue_[m][burst->id].push_back(burst);
      ar_count++;
      if (on_ar) on_ar(*burst);
    }

    // R
    if (r_id_[m] >= 0 && get_bit(t.o_m_rready, m)) {
      auto &queue = r_queue_[m][r_id_[m]];
      BurstPtr burst = queue.front();
      burst->done++;
      read_bytes[burst->port] += LINE;
      r_count++;
      r_id_[m] = -1;
      if (burst->done == burst->beats) {
        queue.pop_front();
        burst->resp_cycle = sim_.cycle;
        if (on_r_last) on_r_last(*burst);
      }
    }
  }
}

}  // namespace tdy
