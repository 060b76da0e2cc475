#include "tb_p2p.h"

#include <algorithm>

#include "tdy_rc_regs.h"

namespace tdy {

// A request sent this shortly before its target goes down may still have met
// the target up at the check stage, so either answer is accepted.
constexpr uint64_t RACE_CYCLES = 200;

// An Ack DLLP at the block's input moves ACKD_SEQ only after the receive
// pipeline of the link layer, and only while the link is in DL_Active. A
// target contained or lost within this many cycles of the Ack may report the
// reads that the Ack covers, so either answer is accepted for them.
constexpr uint64_t ACK_PIPE_CYCLES = 16;

static uint64_t request_bytes(const Tlp &t) { return uint64_t(t.length ? t.length : 1024) * 4; }

static bool byte_enabled(const Tlp &t, uint64_t i) {
  uint64_t bytes = request_bytes(t);
  uint8_t be = t.length == 1 ? t.first_be : (i < 4 ? t.first_be : (i >= bytes - 4 ? t.last_be : 0xF));
  return (be >> (i % 4)) & 1;
}

static uint32_t read_key(uint16_t requester, uint16_t tag) { return (uint32_t(requester) << 10) | tag; }

PeerModel::PeerModel(Sim &sim) : sim_(sim) {
  for (int p = 0; p < NUM_PORTS; p++) {
    auto f = std::make_unique<Function>();
    f->port = p;
    f->ep = sim.eps[p].get();
    f->baseline = f->ep->memory;
    functions_.push_back(std::move(f));
    prior_sent_[p] = sim.eps[p]->on_sent;
    sim.eps[p]->on_sent = [this](int port, const Bytes &bytes) { on_sent(port, bytes); };
  }
  sim.ref->peer_request = [this](int port, const Tlp &t) { return on_request(port, sim_.eps[port].get(), t); };
  sim.dma->memory_route = [this](int port, const Tlp &t, Route *route, uint32_t *error) {
    Decision d = classify(port, t);
    *route = d.route;
    *error = d.error;
    return true;
  };
  sim.dma->peer_completion = [this](int port, const Tlp &t) { return on_completion(port, t); };
  sim.monitors.push_back([this] { monitor(); });
}

// The hooks point into this object, so they go with it.
PeerModel::~PeerModel() {
  sim_.monitors.clear();
  sim_.ref->peer_request = nullptr;
  sim_.dma->memory_route = nullptr;
  sim_.dma->peer_completion = nullptr;
  for (int p = 0; p < NUM_PORTS; p++) {
    sim_.eps[p]->on_sent = prior_sent_[p];
    if (switched_[p]) sim_.eps[p]->on_request = prior_request_[p];
  }
  for (auto &f : functions_)
    if (f->ep != sim_.eps[f->port].get()) f->ep->on_request = nullptr;
}

void PeerModel::add_function(int port, Endpoint &function) {
  auto f = std::make_unique<Function>();
  f->port = port;
  f->ep = &function;
  f->baseline = function.memory;
  function.on_request = [this, ep = &function](int at, const Tlp &t) { on_request(at, ep, t); };
  functions_.push_back(std::move(f));
}

void PeerModel::set_acs(int port, uint32_t ctl, uint32_t egress) {
  sim_.apb->write(uint16_t(TDY_RC_PORT_REG(port, TDY_RC_PORT_ACS_CTL)), ctl);
  sim_.apb->write(uint16_t(TDY_RC_PORT_REG(port, TDY_RC_PORT_ACS_EGRESS)), egress);
  acs_ctl[port] = sim_.full_build ? ctl & TDY_RC_PORT_ACS_CTL_MASK : 0;
  acs_egress[port] = sim_.full_build ? egress & TDY_RC_PORT_ACS_EGRESS_PORT_MASK : 0;
  uint32_t ctl_read = sim_.apb->read(uint16_t(TDY_RC_PORT_REG(port, TDY_RC_PORT_ACS_CTL)));
  uint32_t egress_read = sim_.apb->read(uint16_t(TDY_RC_PORT_REG(port, TDY_RC_PORT_ACS_EGRESS)));
  sim_.check(ctl_read == acs_ctl[port] && egress_read == acs_egress[port],
             strf("port %d: ACS_CTL %08x and ACS_EGRESS %08x read back, expected %08x and %08x", port, ctl_read, egress_read,
                  acs_ctl[port], acs_egress[port]));
}

uint16_t PeerModel::root_id(int port) const { return uint16_t((uint16_t(sim_.ref->root_bus) << 8) | (port << 3)); }

int PeerModel::port_of_bus(int bus) const {
  for (int q = 0; q < NUM_PORTS; q++) {
    const Bridge &b = sim_.ref->bridge[q];
    if (b.sec > sim_.ref->root_bus && bus >= b.sec && bus <= b.sub) return q;
  }
  return -1;
}

PeerModel::Function *PeerModel::function_at(int port, uint64_t addr) {
  for (auto &f : functions_) {
    if (f->port != port || f->ep == sim_.eps[port].get()) continue;
    uint64_t bar = f->ep->bar0();
    if ((f->ep->config[0x04] & 2) && addr >= bar && addr - bar < f->ep->bar_size[0]) return f.get();
  }
  Function *own = functions_[port].get();
  uint64_t bar = own->ep->bar0();
  if ((own->ep->config[0x04] & 2) && addr >= bar && addr - bar < own->ep->bar_size[0]) return own;
  return nullptr;
}

PeerModel::Function *PeerModel::function_of(Endpoint *ep) {
  for (auto &f : functions_)
    if (f->ep == ep) return f.get();
  return nullptr;
}

// ROUTE
// The order of the receive check stage: ACS violation, then UR, then
// poisoned. A peer window of another port wins over the own window and the
// inbound windows unless the request is redirected.

PeerModel::Decision PeerModel::classify(int port, const Tlp &t) const {
  Decision d;
  const Bridge &own = sim_.ref->bridge[port];
  Route refused = t.kind() == K_MWR ? Route::DROP : Route::UR;
  uint32_t acs = sim_.full_build ? acs_ctl[port] : 0;
  int bus = t.requester_id >> 8;

  int target = -1;
  for (int q = 0; q < NUM_PORTS && sim_.full_build; q++) {
    const Bridge &other = sim_.ref->bridge[q];
    bool hit = (t.addr >= other.mem_base && t.addr <= other.mem_limit) || (t.addr >= pref_base[q] && t.addr <= pref_limit[q]);
    if (q != port && other.mem_en && hit) target = q;
  }
  bool redirect = target >= 0 && (acs & TDY_RC_ACS_REQ_REDIRECT);
  bool violation = ((acs & TDY_RC_ACS_SOURCE_VALIDATION) && (bus < own.sec || bus > own.sub)) ||
                   ((acs & TDY_RC_ACS_TRANSLATION_BLOCKING) && t.at != 0) ||
                   (target >= 0 && !redirect && (acs & TDY_RC_ACS_EGRESS_CONTROL) && ((acs_egress[port] >> target) & 1));
  if (violation) {
    d.route = refused;
    d.error = TDY_RC_UNC_ACS;
    return d;
  }

  bool unsupported = t.at != 0 || !own.bus_master;
  if (!unsupported && target >= 0 && !redirect) {
    d.target = target;
    d.route = Route::PEER;
    if (down_[target]) {
      d.route = refused;
      d.error = TDY_RC_UNC_UR;
    } else if (t.ep) {
      d.route = refused;
      d.error = TDY_RC_UNC_POISONED;
    }
    return d;
  }
  if (t.addr >= own.mem_base && t.addr <= own.mem_limit) unsupported = true;
  if (t.addr >= pref_base[port] && t.addr <= pref_limit[port]) unsupported = true;
  if (!unsupported && sim_.dma->expect_host(t.addr) == ~0ull) unsupported = true;
  if (unsupported) {
    d.route = refused;
    d.error = TDY_RC_UNC_UR;
  } else if (t.ep) {
    d.route = refused;
    d.error = TDY_RC_UNC_POISONED;
  } else {
    d.route = t.kind() == K_MWR ? Route::HOST_WRITE : Route::HOST_READ;
  }
  return d;
}

// TLPS SENT BY THE ENDPOINTS

// A TLP keeps its header and payload for the compare at its target, and
// loses its digest, which the Tlp form of the arrival does not carry. The
// check stage drops a request with a bad digest or answers it with UR, so
// such a request is not a peer request.
void PeerModel::on_sent(int port, const Bytes &sent) {
  Tlp t = Tlp::unpack(sent, false);
  TlpKind kind = t.kind();
  if (!sim_.full_build && (kind == K_MWR || kind == K_MRD) && window_port(port, t) >= 0) on_unrouted(port, t);
  size_t whole_size = ((t.fmt & 1) ? 16 : 12) + size_t(t.data_dws()) * 4 + (t.td ? 4 : 0);
  bool digest = t.td && sent.size() == whole_size;
  bool bad_digest = sim_.full_build && digest && !ecrc_good(sent);
  const Bytes bytes = digest ? Bytes(sent.begin(), sent.end() - 4) : sent;
  uint32_t error = 0;
  if ((kind == K_MWR || kind == K_MRD) && !bad_digest && sim_.dma->route_of(port, t, &error) == Route::PEER) {
    int target = classify(port, t).target;
    Function *f = function_at(target, t.addr);
    uint64_t bytes_of = request_bytes(t);
    bool whole = f && t.addr + bytes_of <= f->ep->bar0() + f->ep->bar_size[0];
    if (kind == K_MWR) {
      Write w;
      w.source = port;
      w.target = target;
      w.bytes = bytes;
      w.seq = sim_.dma->posted_sent(port);
      w.sent = sim_.cycle;
      w.ro = t.attr & 2;
      writes_[port][target].push_back(w);
      sent_count_[port][target]++;
      writes_sent++;
      if (whole)
        for (uint64_t i = 0; i < bytes_of; i++)
          if (byte_enabled(t, i)) f->shadow[t.addr + i - f->ep->bar0()] = t.payload[i];
    } else {
      Read r;
      r.source = port;
      r.target = target;
      r.tlp = t;
      r.bytes = bytes;
      r.sent = sim_.cycle;
      r.stamp = sim_.dma->posted_sent(port);
      r.writes_before = sent_count_[port][target];
      r.function = whole ? f : nullptr;
      r.next_addr = t.addr;
      if (lossy_[target] && !down_[target]) r.refuse_status = CPL_UR;
      if (source_lossy_[port]) r.vanish_ok = true;  // sent into the fence of its own port
      if (whole)
        for (uint64_t i = 0; i < bytes_of; i++) {
          if (!byte_enabled(t, i)) continue;
          uint64_t offset = t.addr + i - f->ep->bar0();
          auto it = f->shadow.find(offset);
          r.expect[t.addr + i] = it == f->shadow.end() ? f->baseline[offset] : it->second;
        }
      uint32_t key = read_key(t.requester_id, t.tag);
      sim_.check(!reads_.count(key), strf("port %d: peer read %04x tag %03x sent while one with the same tag is open", port,
                                          t.requester_id, t.tag));
      reads_[key] = r;
      reads_sent++;
    }
  } else if ((kind == K_CPL || kind == K_CPLD) && t.requester_id != root_id(port)) {
    auto it = reads_.find(read_key(t.requester_id, t.tag));
    int to = sim_.full_build ? port_of_bus(t.requester_id >> 8) : -1;
    if (it != reads_.end() && it->second.target == port && to == it->second.source) {
      it->second.completions.push_back({bytes, sent_count_[port][to], sim_.dma->posted_sent(port)});
    } else if (to >= 0 && to != port) {
      strays_[to].push_back(bytes);
    } else {
      unexpected_sent[port]++;
    }
  }
  if (prior_sent_[port]) prior_sent_[port](port, sent);
}

// REQUESTS WITHOUT A PEER ROUTE
// Without P2P_EN a request to another port's window goes on to the inbound
// windows and is UR where none takes it, so a write is dropped and a read
// gets one UR Cpl from its own root port.

int PeerModel::window_port(int port, const Tlp &t) const {
  for (int q = 0; q < NUM_PORTS; q++) {
    const Bridge &other = sim_.ref->bridge[q];
    bool hit = (t.addr >= other.mem_base && t.addr <= other.mem_limit) || (t.addr >= pref_base[q] && t.addr <= pref_limit[q]);
    if (q != port && other.mem_en && hit) return q;
  }
  return -1;
}

void PeerModel::on_unrouted(int port, const Tlp &t) {
  bool write = t.kind() == K_MWR;
  (write ? unrouted_writes : unrouted_reads)++;
  uint32_t error = 0;
  Route route = sim_.dma->route_of(port, t, &error);
  sim_.check(route != Route::PEER, strf("port %d: %s: peer route in the reduced build", port, t.str().c_str()));
  if (route == Route::HOST_WRITE || route == Route::HOST_READ) {
    unrouted_to_host++;
    return;
  }
  if (error != TDY_RC_UNC_UR) return;
  unrouted_refused++;
  if (source_lossy_[port] || sim_.dma->lenient[port]) {
    if (!write) unrouted_unanswered++;
    return;
  }
  unrouted_refused_since_[port]++;
  if (!write) unrouted_open_[read_key(t.requester_id, t.tag)] = port;
}

// The inbound model checks the same completion against its own prediction.
void PeerModel::on_unrouted_completion(int port, const Tlp &c) {
  auto it = unrouted_open_.find(read_key(c.requester_id, c.tag));
  if (it == unrouted_open_.end()) return;
  int source = it->second;
  sim_.check(port == source && c.kind() == K_CPL && c.status == CPL_UR && c.completer_id == root_id(source),
             strf("port %d: %s from %04x answers a read to another port's window, expected a UR Cpl from %04x", port,
                  c.str().c_str(), c.completer_id, root_id(source)));
  unrouted_answered++;
  unrouted_open_.erase(it);
}

void PeerModel::check_unrouted_ur(int port, uint32_t unc, bool optional) {
  if (unrouted_refused_since_[port] && !optional)
    sim_.check(unc & TDY_RC_UNC_UR, strf("port %d: UNC_STATUS %08x without UR after %llu requests to other ports' windows", port,
                                         unc, (unsigned long long)unrouted_refused_since_[port]));
  unrouted_refused_since_[port] = 0;
}

void PeerModel::check_reduced() {
  sim_.note(strf("reduced build: %llu writes and %llu reads to other ports' windows, %llu refused as UR, %llu taken by an "
                 "inbound window; %llu reads answered UR by their root port, %llu unanswered behind a contained source",
                 (unsigned long long)unrouted_writes, (unsigned long long)unrouted_reads, (unsigned long long)unrouted_refused,
                 (unsigned long long)unrouted_to_host, (unsigned long long)unrouted_answered,
                 (unsigned long long)unrouted_unanswered));
  sim_.check(unrouted_writes + unrouted_reads > 0, "reduced build: no request to another port's window was sent");
  sim_.check(writes_sent == 0 && reads_sent == 0 && writes_arrived == 0 && completions_forwarded == 0 && strays_forwarded == 0,
             "reduced build: a TLP took a peer route");
  sim_.check(unrouted_open_.empty(),
             strf("reduced build: %zu reads to other ports' windows never answered", unrouted_open_.size()));
}

// PEER REQUESTS AT THE TARGETS

// Below a switch the order is judged where the TLP leaves the link, because
// the switch delays requests to its functions but not completions.
void PeerModel::add_switch(int port, Endpoint &link) {
  switched_[port] = true;
  auto forward = link.on_request;
  prior_request_[port] = forward;
  link.on_request = [this, port, forward](int at, const Tlp &t) {
    TlpKind kind = t.kind();
    if ((kind == K_MWR || kind == K_MRD) && t.requester_id != root_id(port)) {
      if (kind == K_MWR)
        on_write_arrival(port, t);
      else
        on_read_arrival(port, t);
    }
    if (forward) forward(at, t);
  };
}

bool PeerModel::on_request(int port, Endpoint *ep, const Tlp &t) {
  TlpKind kind = t.kind();
  if ((kind != K_MWR && kind != K_MRD) || t.requester_id == root_id(port)) return false;
  Function *f = function_of(ep);
  if (!f) return false;
  std::string what = strf("port %d: peer %s", port, t.str().c_str());
  if (kind == K_MWR) {
    if (!switched_[port]) on_write_arrival(port, t);
    uint64_t bar = f->ep->bar0();
    for (uint64_t i = 0; i < request_bytes(t); i++)
      if (byte_enabled(t, i) && t.addr + i >= bar && t.addr + i - bar < f->ep->bar_size[0])
        f->landed[t.addr + i - bar] = t.payload[i];
  } else {
    if (!switched_[port]) on_read_arrival(port, t);
    auto it = reads_.find(read_key(t.requester_id, t.tag));
    if (it != reads_.end())
      sim_.check(!it->second.function || it->second.function == f,
                 strf("%s: reached another function than its address names", what.c_str()));
  }
  return true;
}

void PeerModel::on_write_arrival(int port, const Tlp &t) {
  Bytes bytes = t.pack();
  std::string what = strf("port %d: peer %s", port, t.str().c_str());
  if (std::find(forbidden_[port].begin(), forbidden_[port].end(), bytes) != forbidden_[port].end()) {
    sim_.check(false, strf("%s: discarded by the flush of its target, yet it reached the link", what.c_str()));
    return;
  }
  int source = -1;
  for (int s = 0; s < NUM_PORTS && source < 0; s++)
    if (!writes_[s][port].empty() && writes_[s][port].front().bytes == bytes) source = s;
  for (int s = 0; s < NUM_PORTS && source < 0; s++) {
    auto &queue = writes_[s][port];
    auto it = std::find_if(queue.begin(), queue.end(), [&](const Write &w) { return w.bytes == bytes; });
    if (it == queue.end()) continue;
    if (!lossy_[port] && !source_lossy_[s]) {
      sim_.check(false, strf("%s: passed %lld earlier peer writes of port %d", what.c_str(), (long long)(it - queue.begin()), s));
    } else {
      // a flush of the target may discard writes, the rest keep their order
      uint64_t lost = uint64_t(it - queue.begin());
      writes_lost += lost;
      resolved_[s][port] += lost;
      queue.erase(queue.begin(), it);
    }
    source = s;
  }
  if (source < 0) {
    sim_.check(false, strf("%s: no source sent this peer write", what.c_str()));
    return;
  }
  auto &queue = writes_[source][port];
  if (queue.front().bytes != bytes) return;
  Write w = queue.front();
  queue.pop_front();
  resolved_[source][port]++;
  writes_arrived++;
  // The inbound model forgets a source that goes down and counts its posted
  // TLPs afresh, so a write from before that has no earlier host write left
  // to wait for there.
  bool retired = w.old_link || sim_.dma->writes_retired(source, w.seq);
  if (!w.ro)
    sim_.check(retired, strf("%s: peer write without RO from port %d arrived before the B of an earlier host write", what.c_str(),
                             source));
  else if (!retired)
    writes_before_b++;
  payload_arrived[port] += request_bytes(t);
  if (!first_arrival[port]) first_arrival[port] = sim_.cycle;
  last_arrival[port] = sim_.cycle;
}

void PeerModel::on_read_arrival(int port, const Tlp &t) {
  std::string what = strf("port %d: peer %s", port, t.str().c_str());
  auto it = reads_.find(read_key(t.requester_id, t.tag));
  if (it == reads_.end()) {
    sim_.check(false, strf("%s: no source sent this peer read", what.c_str()));
    return;
  }
  Read &r = it->second;
  sim_.check(r.target == port, strf("%s: sent for port %d", what.c_str(), r.target));
  sim_.check(t.pack() == r.bytes, strf("%s: changed on its way, sent as %s", what.c_str(), hex(r.bytes).c_str()));
  sim_.check(!r.arrived, strf("%s: arrived twice", what.c_str()));
  r.arrived = true;
  sim_.check(resolved(r.source, port) >= r.writes_before,
             strf("%s: passed %llu earlier peer writes of port %d to this port", what.c_str(),
                  (unsigned long long)(r.writes_before - resolved(r.source, port)), r.source));
  if (!(t.attr & 4))
    sim_.check(sim_.dma->writes_retired(r.source, r.stamp),
               strf("%s: arrived before the B of an earlier host write of port %d", what.c_str(), r.source));
}

// COMPLETIONS AT THE REQUESTERS

bool PeerModel::on_completion(int port, const Tlp &c) {
  if (!sim_.full_build) on_unrouted_completion(port, c);
  std::string what = strf("port %d: %s from %04x", port, c.str().c_str(), c.completer_id);
  auto it = reads_.find(read_key(c.requester_id, c.tag));
  if (it != reads_.end()) {
    Read &r = it->second;
    sim_.check(port == r.source, strf("%s: routed to port %d, the read came from port %d", what.c_str(), port, r.source));
    if (!r.completions.empty() && c.pack() == r.completions.front().bytes) {
      Read::Sent sent = r.completions.front();
      r.completions.pop_front();
      completions_forwarded++;
      if (!(c.attr & 2)) {
        sim_.check(resolved(r.target, r.source) >= sent.writes_before,
                   strf("%s: passed %llu earlier peer writes of port %d to this port", what.c_str(),
                        (unsigned long long)(sent.writes_before - resolved(r.target, r.source)), r.target));
        if (!(c.attr & 4))
          sim_.check(sim_.dma->writes_retired(r.target, sent.stamp),
                     strf("%s: arrived before the B of an earlier host write of port %d", what.c_str(), r.target));
      }
      if (c.kind() == K_CPLD && c.status == CPL_SC) {
        uint64_t start = r.next_addr & ~3ull;
        for (size_t i = 0; i < c.payload.size(); i++) {
          auto want = r.expect.find(start + i);
          if (want != r.expect.end() && want->second != c.payload[i]) {
            sim_.check(false, strf("%s: byte %llx is %02x, expected %02x", what.c_str(), (unsigned long long)(start + i),
                                   c.payload[i], want->second));
            break;
          }
        }
        r.next_addr = start + c.payload.size();
      }
      int carried = c.kind() == K_CPLD ? int(c.payload.size()) - (c.lower_addr & 3) : 0;
      int remaining = c.byte_count ? c.byte_count : 4096;  // Byte Count 0 stands for 4 KB
      if (c.status != CPL_SC || remaining <= carried) {
        reads_completed++;
        finish_read(it);
      } else {
        r.owed_bytes = remaining - carried;
        r.owed_lower = uint8_t((c.lower_addr + carried) & 0x7F);
      }
      return true;
    }

    // answered by the root complex
    uint64_t bytes = request_bytes(r.tlp), first = bytes, end = 0;
    for (uint64_t i = 0; i < bytes; i++)
      if (byte_enabled(r.tlp, i)) {
        first = std::min(first, i);
        end = i + 1;
      }
    if (r.tlp.length == 1 && r.tlp.first_be == 0) first = 0, end = 1;
    int byte_count = int(end - first) & 0xFFF;
    uint8_t lower = uint8_t((r.tlp.addr + first) & 0x7F);
    bool synthesized = r.refuse_status >= 0 && c.completer_id == root_id(r.target);
    bool at_source = r.race && c.completer_id == root_id(r.source);

    // bytes still owed after delivered splits
    if (synthesized && r.owed_bytes >= 0) {
      byte_count = r.owed_bytes & 0xFFF;
      lower = r.owed_lower;
    }
    if (!synthesized && !at_source) {
      sim_.check(false, strf("%s: matches no completion of the completer (refused %d, race %d)", what.c_str(),
                             r.refuse_status, r.race));
      return true;
    }
    int status = synthesized ? r.refuse_status : CPL_UR;
    uint8_t attr = r.tlp.attr & 3;  // RO and NS of the request, IDO 0
    sim_.check(c.kind() == K_CPL && c.status == status && c.byte_count == byte_count && c.lower_addr == lower && !c.ep &&
                   c.tc == r.tlp.tc && c.attr == attr,
               strf("%s: expected Cpl status %d bc %d la %02x attr %x", what.c_str(), status, byte_count, lower, attr));
    if (synthesized)
      reads_refused++;
    else
      reads_race_ur++;
    finish_read(it);
    return true;
  }

  Bytes bytes = c.pack();
  auto &strays = strays_[port];
  auto stray = std::find(strays.begin(), strays.end(), bytes);
  if (stray == strays.end()) return false;
  strays.erase(stray);
  strays_forwarded++;
  return true;
}

void PeerModel::finish_read(std::map<uint32_t, Read>::iterator it) {
  Endpoint &ep = *sim_.eps[it->second.source];
  uint16_t tag = it->second.tlp.tag;
  if (tag < ep.dma_tag_busy.size() && ep.dma_tag_busy[tag]) {
    ep.dma_tag_busy[tag] = false;
    ep.dma_open--;
  }
  reads_.erase(it);
}

// LINK EVENTS

void PeerModel::target_down(int port, bool contained, bool cpl_ca) {
  down_[port] = lossy_[port] = true;
  down_cycle_[port] = sim_.cycle;
  for (auto &entry : reads_) {
    Read &r = entry.second;
    if (r.target != port) continue;
    auto covers = [&](int seq) { return r.left && seq >= 0 && (seq - r.link_seq + SEQ_MOD) % SEQ_MOD < SEQ_MOD / 2; };
    bool acked = covers(settled_seq_[port]);
    if ((r.arrived || r.left) && (!answer_unacked || acked || !r.left)) {
      r.vanish_ok = true;
      if (answer_left_reads) r.refuse_status = contained && cpl_ca ? CPL_CA : CPL_UR;
      continue;
    }
    r.refuse_status = contained && cpl_ca ? CPL_CA : CPL_UR;
    if (covers(acked_seq_[port])) r.vanish_ok = true;  // its Ack may not have reached ACKD_SEQ
    if (r.sent + RACE_CYCLES >= sim_.cycle) {
      r.race = true;
      ur_allowed[r.source] = true;
    }
  }
  for (int s = 0; s < NUM_PORTS; s++)
    for (const Write &w : writes_[s][port])
      if (w.sent + RACE_CYCLES >= sim_.cycle) ur_allowed[s] = true;
}

// A transmit stall flush of a live target discards its queues: writes may
// be lost from the middle of a stream, and a queued read is answered UR or,
// if it was not in the NP queue, still sent later.
void PeerModel::target_flush(int port) {
  lossy_[port] = true;
  for (auto &entry : reads_) {
    Read &r = entry.second;
    if (r.target == port && !r.arrived && !r.left) r.refuse_status = CPL_UR;
  }
}

// A source that goes down loses the requests it has not yet handed on, and
// the completions of its reads can no longer reach its endpoint.
void PeerModel::source_down(int port) {
  source_lossy_[port] = true;
  for (int t = 0; t < NUM_PORTS; t++)
    for (Write &w : writes_[port][t]) w.old_link = true;
  for (auto &entry : reads_)
    if (entry.second.source == port) entry.second.vanish_ok = true;
  for (auto it = unrouted_open_.begin(); it != unrouted_open_.end();) {
    if (it->second != port) {
      ++it;
      continue;
    }
    unrouted_unanswered++;
    it = unrouted_open_.erase(it);
  }
}

void PeerModel::source_up(int port) {
  for (int t = 0; t < NUM_PORTS; t++) {
    for (const Write &w : writes_[port][t]) forbidden_[t].push_back(w.bytes);
    writes_lost += writes_[port][t].size();
    resolved_[port][t] += writes_[port][t].size();
    writes_[port][t].clear();
  }
  for (auto it = reads_.begin(); it != reads_.end();) {
    if (it->second.source != port) {
      ++it;
      continue;
    }
    reads_vanished++;
    auto done = it++;
    finish_read(done);
  }
  source_lossy_[port] = false;
}

void PeerModel::target_up(int port) {
  for (int s = 0; s < NUM_PORTS; s++) {
    for (const Write &w : writes_[s][port]) forbidden_[port].push_back(w.bytes);
    writes_lost += writes_[s][port].size();
    resolved_[s][port] += writes_[s][port].size();
    writes_[s][port].clear();
  }
  for (auto it = reads_.begin(); it != reads_.end();) {
    Read &r = it->second;
    if (r.target != port) {
      ++it;
      continue;
    }
    if (!r.vanish_ok)
      sim_.check(false, strf("port %d: peer read %04x tag %03x from port %d still unanswered when the target came back", port,
                             r.tlp.requester_id, r.tlp.tag, r.source));
    reads_vanished++;
    auto done = it++;
    finish_read(done);
  }
  down_[port] = lossy_[port] = false;
}

// TRANSMIT MONITOR
// A peer read whose first beat went to the target's MAC has left the block.

void PeerModel::monitor() {
  Vtdy_rc &top = *sim_.top;
  for (int p = 0; p < NUM_PORTS; p++) {
    if (sim_.in_reset || !sim_.macs[p]->up()) {
      acked_seq_[p] = settled_seq_[p] = -1;
      recent_acks_[p].clear();
      continue;
    }

    // Ack and Nak DLLPs into the block
    if (get_bit(top.i_mac_rx_valid, p) && get_bit(top.i_mac_rx_sop, p) && get_bit(top.i_mac_rx_dllp, p)) {
      uint8_t type = get_wide_byte(top.i_mac_rx_data, p * BEAT_BYTES);
      if (type == 0x00 || type == 0x10) {
        acked_seq_[p] = ((get_wide_byte(top.i_mac_rx_data, p * BEAT_BYTES + 2) & 0xF) << 8) |
                        get_wide_byte(top.i_mac_rx_data, p * BEAT_BYTES + 3);
        recent_acks_[p].push_back({sim_.cycle, acked_seq_[p]});
      }
    }
    while (!recent_acks_[p].empty() && recent_acks_[p].front().first + ACK_PIPE_CYCLES <= sim_.cycle) {
      settled_seq_[p] = recent_acks_[p].front().second;
      recent_acks_[p].pop_front();
    }

    if (!get_bit(top.o_mac_tx_valid, p) || !get_bit(top.i_mac_tx_ready, p)) continue;
    if (!get_bit(top.o_mac_tx_sop, p) || get_bit(top.o_mac_tx_dllp, p)) continue;
    uint8_t h[12];
    for (int i = 0; i < 12; i++) h[i] = get_wide_byte(top.o_mac_tx_data, p * BEAT_BYTES + 4 + i);
    bool read = (h[0] & 0x1F) == 0 && !((h[0] >> 5) & 2);
    if (!read) continue;
    uint16_t requester = uint16_t((h[4] << 8) | h[5]);
    uint16_t tag = uint16_t(h[6] | (((h[1] >> 7) & 1) << 9) | (((h[1] >> 3) & 1) << 8));
    auto it = reads_.find(read_key(requester, tag));
    if (it != reads_.end() && it->second.target == p) {
      it->second.left = true;
      it->second.link_seq = uint16_t(((get_wide_byte(top.o_mac_tx_data, p * BEAT_BYTES + 2) & 0xF) << 8) |
                                     get_wide_byte(top.o_mac_tx_data, p * BEAT_BYTES + 3));
    }
  }
}

// END CHECKS

bool PeerModel::idle() const {
  for (int s = 0; s < NUM_PORTS; s++)
    for (int t = 0; t < NUM_PORTS; t++)
      if (!writes_[s][t].empty() && !lossy_[t] && !source_lossy_[s]) return false;
  for (auto &entry : reads_)
    if (!entry.second.vanish_ok) return false;
  for (auto &strays : strays_)
    if (!strays.empty()) return false;
  return true;
}

void PeerModel::wait_idle(uint64_t timeout) {
  uint64_t start = sim_.cycle;
  while (!idle()) {
    if (sim_.cycle - start > timeout) {
      check_end();
      fail(strf("timeout after %llu cycles: peer requests to be delivered and answered (%s)", (unsigned long long)timeout,
                summary().c_str()));
    }
    sim_.step();
  }
}

void PeerModel::check_end() {
  for (int s = 0; s < NUM_PORTS; s++)
    for (int t = 0; t < NUM_PORTS; t++)
      if (!writes_[s][t].empty() && !lossy_[t] && !source_lossy_[s])
        sim_.check(false, strf("%zu peer writes from port %d never reached port %d", writes_[s][t].size(), s, t));
  int reported = 0;
  for (auto &entry : reads_) {
    const Read &r = entry.second;
    if (r.vanish_ok || reported++ >= 4) continue;
    sim_.check(false, strf("peer read %04x tag %03x from port %d to port %d, sent at %llu: %s, %zu completions waiting%s",
                           r.tlp.requester_id, r.tlp.tag, r.source, r.target, (unsigned long long)r.sent,
                           r.arrived ? "reached the target" : r.left ? "left for the target" : "never left for the target",
                           r.completions.size(), r.refuse_status >= 0 ? ", owed an answer since its target went down" : ""));
  }
  for (int p = 0; p < NUM_PORTS; p++)
    if (!strays_[p].empty()) sim_.check(false, strf("%zu completions never forwarded to port %d", strays_[p].size(), p));
  if (!sim_.full_build) check_reduced();
}

void PeerModel::check_memory() {
  for (auto &f : functions_) {
    int mismatches = 0;
    for (auto &entry : f->landed)
      if (f->ep->memory[entry.first] != entry.second && mismatches++ < 2)
        sim_.check(false, strf("port %d function %04x: BAR offset %llx is %02x, a peer write left %02x", f->port,
                               f->ep->device_id, (unsigned long long)entry.first, f->ep->memory[entry.first], entry.second));
  }
}

std::string PeerModel::summary() const {
  return strf("peer writes %llu sent, %llu arrived, %llu lost; peer reads %llu sent, %llu completed, %llu refused, %llu "
              "answered UR at the source, %llu without answer; %llu completions and %llu other completions forwarded",
              (unsigned long long)writes_sent, (unsigned long long)writes_arrived, (unsigned long long)writes_lost,
              (unsigned long long)reads_sent, (unsigned long long)reads_completed, (unsigned long long)reads_refused,
              (unsigned long long)reads_race_ur, (unsigned long long)reads_vanished, (unsigned long long)completions_forwarded,
              (unsigned long long)strays_forwarded);
}

}  // namespace tdy
