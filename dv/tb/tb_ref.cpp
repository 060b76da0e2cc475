#include <algorithm>

#include "tb.h"

namespace tdy {

// Byte enables of the one DW that a configuration or I/O access carries
static uint8_t dw_byte_enables(const AxiTxn &txn) {
  uint8_t be = 0;
  uint64_t lanes = beat_lanes(txn, 0);
  for (int lane = 0; lane < AXI_BYTES; lane++)
    if (((lanes >> lane) & 1) && (!txn.write || ((txn.wstrb[0] >> lane) & 1))) be |= 1 << (lane % 4);
  return be;
}

RefModel::RefModel(Sim &sim) : sim_(sim) {}

void RefModel::reset_model() {
  for (auto &w : windows) w = Window();
  root_bus = 0;
  ecam_last = 255;
  ur_cfg_slverr = false;
  ur_mem_slverr = true;
  for (int p = 0; p < NUM_PORTS; p++) {
    bridge[p] = Bridge();
    pending_write_[p].clear();
    memwr_expect_[p].clear();
    lenient[p] = lossy[p] = contained[p] = false;
    pending_read_[p].clear();
    optional_read_[p].clear();
    cfg_expect_[p].clear();
    read_order_[p].clear();
    memwr_predicted_[p] = memwr_seen_[p] = 0;
  }
  reads_.clear();
  writes_.clear();
  order_errors.clear();
}

int RefModel::route_memory(uint64_t pcie_addr) const {
  for (int p = 0; p < NUM_PORTS; p++)
    if (bridge[p].mem_en && bridge[p].mem_base <= bridge[p].mem_limit && pcie_addr >= bridge[p].mem_base &&
        pcie_addr <= bridge[p].mem_limit)
      return p;
  return -1;
}

static uint8_t shadow_byte(const std::map<uint64_t, uint8_t> &shadow, int port, uint64_t offset) {
  auto it = shadow.find(offset);
  return it == shadow.end() ? initial_byte(port, offset) : it->second;
}

// PREDICTION

Prediction RefModel::predict(const AxiTxn &txn) {
  Prediction p = predict_raw(txn);
  if (txn.forced < 0) return p;
  Outcome raw = p.outcome;
  if (Outcome(txn.forced) != Outcome::OK_OR_UR || p.outcome == Outcome::OK_DATA) p.outcome = Outcome(txn.forced);
  if (p.port >= 0) {
    for (auto &entry : pending_read_[p.port]) optional_read_[p.port][entry.first] += entry.second;
    pending_read_[p.port].clear();
  }

  // A read that the test checks itself may still reach the link when the
  // port came up after its prediction said UR.
  if (Outcome(txn.forced) == Outcome::BY_TEST && !txn.write && p.port >= 0 && raw != Outcome::OK_DATA)
    for (const Window &w : windows) {
      if (w.type != 1 || txn.addr < w.base || txn.addr - w.base >= (1ull << w.size_log2)) continue;
      for (int beat = 0; beat <= txn.len; beat++) {
        uint64_t lanes = beat_lanes(txn, beat);
        uint64_t base = beat_addr(txn, beat) & ~uint64_t(AXI_BYTES - 1);
        for (int i = 0; i < AXI_BYTES; i++)
          if ((lanes >> i) & 1) optional_read_[p.port][base + i - w.base + w.translation]++;
      }
    }
  return p;
}

Prediction RefModel::predict_raw(const AxiTxn &txn) {
  Prediction p;
  int beats = txn.len + 1;
  p.data.assign(beats, Bytes(AXI_BYTES, 0));
  const Window *win = nullptr;
  for (const Window &w : windows)
    if (w.type && txn.addr >= w.base && txn.addr - w.base < (1ull << w.size_log2)) win = &w;
  if (!win) {
    p.outcome = Outcome::DECERR;
    return p;
  }
  uint64_t offset = txn.addr - win->base;

  // CONFIGURATION
  if (win->type == 3) {
    offset += win->translation;
    if (txn.len != 0 || txn.size > 2) {
      p.outcome = Outcome::SLVERR;
      return p;
    }
    int bus = (offset >> 20) & 0xFF, dev = (offset >> 15) & 31, fn = (offset >> 12) & 7, reg = offset & 0xFFC;
    if (bus < root_bus || bus > ecam_last) {
      p.outcome = Outcome::UR;
      return p;
    }
    if (bus == root_bus) {
      p.outcome = (dev < NUM_PORTS && fn == 0) ? Outcome::LOCAL : Outcome::UR;
      return p;
    }
    int port = -1;
    for (int q = 0; q < NUM_PORTS; q++)
      if (bus >= bridge[q].sec && bus <= bridge[q].sub && bridge[q].sec > root_bus) port = q;
    if (port < 0 || (bus == bridge[port].sec && dev != 0)) {
      p.outcome = Outcome::UR;
      return p;
    }
    p.port = port;
    Endpoint &ep = *sim_.eps[port];
    if (contained[port]) {
      p.outcome = Outcome::SLVERR;
      return p;
    }
    if (!sim_.macs[port]->up() || ep.dl_state != 3) {
      p.outcome = Outcome::UR;
      return p;
    }
    uint8_t be = dw_byte_enables(txn);
    CfgExpect expect;
    expect.serial = txn.serial;
    expect.posted_before = memwr_predicted_[port];
    expect.tlp.type = bus == bridge[port].sec ? 0x04 : 0x05;
    expect.tlp.fmt = txn.write ? 2 : 0;
    expect.tlp.cfg_bus = bus;
    expect.tlp.cfg_dev = dev;
    expect.tlp.cfg_fn = fn;
    expect.tlp.cfg_reg = reg;
    expect.tlp.first_be = be;
    if (txn.write) {
      uint64_t lane = txn.addr & ~3ull;
      for (int i = 0; i < 4; i++) expect.tlp.payload.push_back(txn.wdata[0][(lane + i) % AXI_BYTES]);
    }
    cfg_expect_[port].push_back(expect);
    if (expect.tlp.type == 0x05 || fn != 0) {
      p.outcome = Outcome::UR;
      return p;
    }
    if (ep.crs_remaining > 0) {
      bool covers_vendor = reg == 0 && (be & 3) == 3;
      if (!txn.write && bridge[port].crs_sv && covers_vendor) {
        p.outcome = Outcome::CRS_VISIBLE;
        return p;
      }
      // Retries come every interval, and the limit counts from the first CRS.
      if (uint64_t(ep.crs_remaining) * crs_interval_us[port] >= crs_limit_us[port]) {
        p.outcome = Outcome::UR;
        return p;
      }
    }
    if (!txn.write) {
      uint32_t value = ep.cfg_read_dw(reg);
      uint64_t lane = txn.addr & ~3ull;
      for (int i = 0; i < 4; i++) p.data[0][(lane + i) % AXI_BYTES] = value >> (8 * i);
    }
    return p;
  }

  // I/O
  // The endpoint model has no I/O space, so an IORd or IOWr that reaches it is
  // answered UR.
  if (win->type == 2) {
    uint64_t taddr = offset + win->translation;
    if (txn.len != 0 || txn.size > 2) {
      p.outcome = Outcome::SLVERR;
      return p;
    }
    int port = -1;
    for (int q = 0; q < NUM_PORTS && port < 0; q++)
      if (bridge[q].io_en && bridge[q].io_base <= bridge[q].io_limit && taddr < (1ull << 32) && taddr >= bridge[q].io_base &&
          taddr <= bridge[q].io_limit)
        port = q;
    p.outcome = Outcome::UR;
    if (port < 0) return p;
    p.port = port;
    if (contained[port]) {
      p.outcome = Outcome::SLVERR;
      return p;
    }
    if (!sim_.macs[port]->up() || sim_.eps[port]->dl_state != 3) return p;
    uint8_t be = dw_byte_enables(txn);
    CfgExpect expect;
    expect.serial = txn.serial;
    expect.io = true;
    expect.posted_before = memwr_predicted_[port];
    expect.tlp.type = 0x02;
    expect.tlp.fmt = txn.write ? 2 : 0;
    expect.tlp.addr = taddr & ~3ull;
    expect.tlp.first_be = be;
    if (txn.write) {
      uint64_t lane = txn.addr & ~3ull;
      for (int i = 0; i < 4; i++) expect.tlp.payload.push_back(txn.wdata[0][(lane + i) % AXI_BYTES]);
    }
    cfg_expect_[port].push_back(expect);
    return p;
  }

  // MEMORY
  if (win->type != 1) {
    p.outcome = Outcome::UR;
    return p;
  }
  uint64_t pcie = txn.addr - win->base + win->translation;
  int port = route_memory(pcie);
  if (port < 0) {
    p.outcome = Outcome::UR;
    return p;
  }
  p.port = port;
  Endpoint &ep = *sim_.eps[port];
  if (contained[port]) {
    p.outcome = Outcome::SLVERR;
    return p;
  }
  if (!sim_.macs[port]->up() || ep.dl_state != 3) {
    p.outcome = Outcome::UR;
    return p;
  }
  uint64_t bar = ep.bar0();
  bool mem_en = ep.config[0x04] & 2;
  Behaviour worst = Behaviour::NORMAL;
  for (int beat = 0; beat < beats; beat++) {
    uint64_t lanes = beat_lanes(txn, beat);
    uint64_t base = beat_addr(txn, beat) & ~uint64_t(AXI_BYTES - 1);
    for (int i = 0; i < AXI_BYTES; i++) {
      if (!((lanes >> i) & 1)) continue;
      uint64_t byte_pcie = base + i - win->base + win->translation;
      uint64_t bar_offset = byte_pcie - bar;
      bool hit = mem_en && byte_pcie >= bar && bar_offset < ep.bar_size[0];
      if (txn.write) {
        if (!((txn.wstrb[beat] >> i) & 1)) continue;
        pending_write_[port][byte_pcie].push_back(txn.wdata[beat][i]);
        if (hit) shadow[port][bar_offset] = txn.wdata[beat][i];
        continue;
      }
      const Region *region = hit ? ep.region_of(bar_offset) : nullptr;
      if (!hit) worst = Behaviour::UR;
      if (region && worst == Behaviour::NORMAL) worst = region->behaviour;
      pending_read_[port][byte_pcie]++;
      p.data[beat][i] = hit ? shadow_byte(shadow[port], port, bar_offset) : 0xFF;
    }
  }
  if (txn.write) {
    split_burst(port, txn, win);
    return p;
  }
  uint64_t first = txn.addr - win->base + win->translation;
  uint64_t last = (beat_addr(txn, txn.len) | ((1ull << txn.size) - 1)) - win->base + win->translation;
  read_order_[port].push_back({txn.serial, first, last + 1, memwr_predicted_[port]});
  switch (worst) {
    case Behaviour::UR:
      p.outcome = Outcome::UR;
      break;
    case Behaviour::CA:
    case Behaviour::POISON:
    case Behaviour::DROP:
    case Behaviour::LATE:
    case Behaviour::MALFORMED:
    case Behaviour::POISON_FIRST_LATE_REST:
      p.outcome = Outcome::SLVERR;
      break;
    case Behaviour::BAD_ECRC:  // poisoned where ECRC is checked, ignored elsewhere
      p.outcome = sim_.full_build ? Outcome::SLVERR : Outcome::OK_DATA;
      break;
    default:
      p.outcome = Outcome::OK_DATA;
  }
  if (p.outcome != Outcome::OK_DATA) {
    // An error can end the request before every split is read.
    for (auto &entry : pending_read_[port]) optional_read_[port][entry.first] += entry.second;
    pending_read_[port].clear();
  }
  return p;
}

// Greedy cut of a write burst into MemWr TLPs, as the outbound specification
// gives it: a DW continues the TLP of the DW before it when that one can
// extend, this one can join, both are in one beat or in consecutive 64-byte
// beats, and this DW does not start a split of min(MPS, 512) bytes.
void RefModel::split_burst(int port, const AxiTxn &txn, const Window *win) {
  uint64_t split = std::min(bridge[port].mps, 512);
  auto can_extend = [](uint8_t be) { return be == 0xF || be == 0xE || be == 0xC || be == 0x8; };
  auto can_join = [](uint8_t be) { return be == 0xF || be == 0x7 || be == 0x3 || be == 0x1; };
  uint8_t previous = 0;
  for (int beat = 0; beat <= txn.len; beat++) {
    uint64_t strobe = txn.wstrb[beat] & beat_lanes(txn, beat);
    uint64_t base = (beat_addr(txn, beat) & ~uint64_t(AXI_BYTES - 1)) - win->base + win->translation;
    if (txn.size != 6) previous = 0;
    for (int dw = 0; dw < AXI_BYTES / 4; dw++) {
      uint8_t be = (strobe >> (4 * dw)) & 0xF;
      uint64_t addr = base + 4 * dw;
      if (be && previous && can_extend(previous) && can_join(be) && addr % split != 0) {
        MemWrExpect &open = memwr_expect_[port].back();
        open.length++;
        open.last_be = be;
      } else if (be) {
        memwr_expect_[port].push_back({addr, 1, be, 0});
        memwr_predicted_[port]++;
      }
      previous = be;
    }
  }
}

void RefModel::expect(const std::shared_ptr<AxiTxn> &txn, const Prediction &prediction) {
  Expected e{txn, prediction, 0};
  if (txn->write)
    writes_[txn->id].push_back(e);
  else
    reads_[txn->id].push_back(e);
}

void RefModel::forget_port(int port) {
  for (auto &entry : pending_read_[port]) optional_read_[port][entry.first] += entry.second;
  pending_read_[port].clear();
  pending_write_[port].clear();
  memwr_expect_[port].clear();
  cfg_expect_[port].clear();
  read_order_[port].clear();
  memwr_predicted_[port] = memwr_seen_[port] = 0;
  for (auto *queues : {&reads_, &writes_})
    for (auto &id : *queues)
      for (Expected &e : id.second)
        if (e.prediction.port == port && e.prediction.outcome == Outcome::OK_DATA) e.prediction.outcome = Outcome::OK_OR_UR;
}

// Reads outstanding at a trigger take the given outcome. A write may have had
// its early B before the trigger, and queued posted writes may be discarded.
void RefModel::contain_port(int port, Outcome reads) {
  for (auto &entry : pending_read_[port]) optional_read_[port][entry.first] += entry.second;
  pending_read_[port].clear();
  cfg_expect_[port].clear();
  read_order_[port].clear();
  lossy[port] = true;
  for (auto *queues : {&reads_, &writes_})
    for (auto &id : *queues)
      for (Expected &e : id.second) {
        if (e.prediction.port != port) continue;
        Outcome &o = e.prediction.outcome;
        if (e.txn->write && (o == Outcome::OK_DATA || o == Outcome::OK_OR_UR)) o = Outcome::OK_OR_SLVERR;
        if (!e.txn->write && (o == Outcome::OK_DATA || o == Outcome::OK_OR_UR)) o = reads;
      }
}

// RESPONSES

void RefModel::check_beat(Expected &e, const Bytes &data, int resp) {
  const AxiTxn &txn = *e.txn;
  bool config = false;
  for (const Window &w : windows)
    if (w.type == 3 && txn.addr >= w.base && txn.addr - w.base < (1ull << w.size_log2)) config = true;
  uint64_t lanes = beat_lanes(txn, e.beat);
  std::string where = strf("%s ID %02x addr %llx beat %d", txn.write ? "write" : "read", txn.id,
                           (unsigned long long)txn.addr, e.beat);
  auto data_ok = [&](const Bytes &want) {
    for (int i = 0; i < AXI_BYTES; i++)
      if (((lanes >> i) & 1) && data[i] != want[i]) return false;
    return true;
  };
  Bytes ones(AXI_BYTES, 0xFF);
  bool ur_ok = resp == ur_resp(config) && (txn.write || resp != OKAY || data_ok(ones));
  switch (e.prediction.outcome) {
    case Outcome::OK_DATA:
      if (resp != OKAY) {
        sim_.check(false, strf("%s: resp %d, expected OKAY", where.c_str(), resp));
        return;
      }
      if (!txn.write && !data_ok(e.prediction.data[e.beat])) {
        for (int i = 0; i < AXI_BYTES; i++)
          if (((lanes >> i) & 1) && data[i] != e.prediction.data[e.beat][i]) {
            sim_.check(false, strf("%s: byte %d is %02x, expected %02x", where.c_str(), i, data[i],
                                   e.prediction.data[e.beat][i]));
            break;
          }
      }
      return;
    case Outcome::UR:
      sim_.check(ur_ok, strf("%s: resp %d, expected the UR mapping (%d)", where.c_str(), resp, ur_resp(config)));
      return;
    case Outcome::OK_OR_UR:
      if (ur_ok) {
        counters["answered_ur"]++;
        return;
      }
      sim_.check(resp == OKAY && (txn.write || data_ok(e.prediction.data[e.beat])),
                 strf("%s: resp %d, expected good data or the UR mapping", where.c_str(), resp));
      return;
    case Outcome::OK_OR_SLVERR:
      if (resp == SLVERR) {
        counters["answered_slverr"]++;
        return;
      }
      sim_.check(resp == OKAY && (txn.write || data_ok(e.prediction.data[e.beat])),
                 strf("%s: resp %d, expected good data or SLVERR", where.c_str(), resp));
      return;
    case Outcome::SLVERR:
      sim_.check(resp == SLVERR, strf("%s: resp %d, expected SLVERR", where.c_str(), resp));
      return;
    case Outcome::DECERR:
      sim_.check(resp == DECERR, strf("%s: resp %d, expected DECERR", where.c_str(), resp));
      return;
    case Outcome::CRS_VISIBLE: {
      Bytes want(AXI_BYTES, 0xFF);
      want[(txn.addr & ~3ull) % AXI_BYTES] = 0x01;
      want[((txn.addr & ~3ull) + 1) % AXI_BYTES] = 0x00;
      sim_.check(resp == OKAY && data_ok(want), strf("%s: resp %d, expected OKAY with Vendor ID 0001h", where.c_str(), resp));
      return;
    }
    case Outcome::LOCAL:
      sim_.check(resp == OKAY, strf("%s: resp %d for a root-port header access", where.c_str(), resp));
      return;
    case Outcome::BY_TEST:
      return;
  }
}

void RefModel::close_cfg(const Expected &e) {
  if (e.prediction.port < 0) return;
  auto &queue = cfg_expect_[e.prediction.port];
  for (auto it = queue.begin(); it != queue.end(); ++it)
    if (it->serial == e.txn->serial) {
      bool needed = e.prediction.outcome != Outcome::UR && e.prediction.outcome != Outcome::OK_OR_UR &&
                    e.prediction.outcome != Outcome::SLVERR && e.prediction.outcome != Outcome::OK_OR_SLVERR;
      if (it->io && it->matched == 0)
        sim_.check(false, strf("I/O access to %llx answered without a TLP", (unsigned long long)it->tlp.addr));
      else if (needed && it->matched == 0)
        sim_.check(false, strf("configuration access to %02x:%02x.%d reg %03x answered without a TLP", it->tlp.cfg_bus,
                               it->tlp.cfg_dev, it->tlp.cfg_fn, it->tlp.cfg_reg));
      queue.erase(it);
      return;
    }
}

void RefModel::on_r(uint8_t id, const Bytes &data, int resp, bool last) {
  auto &queue = reads_[id];
  if (queue.empty()) {
    sim_.check(false, strf("R with ID %02x that the model does not expect", id));
    return;
  }
  Expected &e = queue.front();
  check_beat(e, data, resp);
  e.beat++;
  checked_r++;
  if (last || e.beat > e.txn->len) {
    close_cfg(e);
    if (e.prediction.port >= 0) {
      auto &order = read_order_[e.prediction.port];
      for (auto it = order.begin(); it != order.end(); ++it)
        if (it->serial == e.txn->serial) {
          order.erase(it);
          break;
        }
    }
    queue.pop_front();
  }
}

void RefModel::on_b(uint8_t id, int resp) {
  auto &queue = writes_[id];
  if (queue.empty()) {
    sim_.check(false, strf("B with ID %02x that the model does not expect", id));
    return;
  }
  Expected &e = queue.front();
  check_beat(e, Bytes(AXI_BYTES, 0), resp);
  checked_b++;
  close_cfg(e);
  queue.pop_front();
}

// TLPS SEEN BY THE ENDPOINTS

static bool contiguous_high(uint8_t be) { return be == 0xF || be == 0xE || be == 0xC || be == 0x8; }
static bool contiguous_low(uint8_t be) { return be == 0xF || be == 0x7 || be == 0x3 || be == 0x1; }

void RefModel::on_request(int port, const Tlp &tlp) {
  if (peer_request && peer_request(port, tlp)) return;
  if (quiet[port]) return;
  checked_tlps++;
  std::string what = strf("port %d: %s", port, tlp.str().c_str());
  uint16_t rid = (uint16_t(root_bus) << 8) | (port << 3);
  sim_.check(tlp.requester_id == rid, strf("%s: requester ID, expected %04x", what.c_str(), rid));
  // The tag of a posted request is reserved, so only non-posted tags are checked.
  bool non_posted = tlp.fc_type() == FC_NP;
  if (non_posted && bridge[port].tag10)
    sim_.check((tlp.tag >> 8) != 0, strf("%s: 10-bit tag mode needs Tag[9:8] other than 00b", what.c_str()));
  else if (non_posted && bridge[port].ext_tag)
    sim_.check(tlp.tag < 256, strf("%s: 10-bit tag without 10-Bit Tag Requester Enable", what.c_str()));
  else if (non_posted)
    sim_.check(tlp.tag < 32, strf("%s: tag above 31 without Extended Tag Field Enable", what.c_str()));
  TlpKind kind = tlp.kind();

  // CONFIGURATION AND I/O
  if (kind >= K_CFG0_RD && kind <= K_IOWR) {
    bool io = kind == K_IORD || kind == K_IOWR;
    for (CfgExpect &c : cfg_expect_[port]) {
      bool same = c.io == io && c.tlp.type == tlp.type && c.tlp.fmt == tlp.fmt;
      if (io)
        same = same && c.tlp.addr == tlp.addr;
      else
        same = same && c.tlp.cfg_bus == tlp.cfg_bus && c.tlp.cfg_dev == tlp.cfg_dev && c.tlp.cfg_fn == tlp.cfg_fn &&
               c.tlp.cfg_reg == tlp.cfg_reg;
      if (!same) continue;
      if (c.matched == 0) check_order(port, c.posted_before, what);
      sim_.check(tlp.length == 1 && tlp.last_be == 0 && tlp.first_be == c.tlp.first_be,
                 strf("%s: expected length 1 and byte enables %x", what.c_str(), c.tlp.first_be));
      if (tlp.fmt & 2)
        for (int i = 0; i < 4; i++)
          if ((c.tlp.first_be >> i) & 1)
            sim_.check(tlp.payload[i] == c.tlp.payload[i], strf("%s: data byte %d is %02x, expected %02x", what.c_str(), i,
                                                                tlp.payload[i], c.tlp.payload[i]));
      if (c.matched++) cfg_retries_seen++;
      return;
    }
    sim_.check(false, strf("%s: no %s access expects it", what.c_str(), io ? "I/O" : "configuration"));
    return;
  }

  // MEMORY
  if (kind != K_MWR && kind != K_MRD) {
    if (kind != K_MSG) sim_.check(false, strf("%s: unexpected request type", what.c_str()));
    return;
  }
  uint64_t bytes = uint64_t(tlp.length ? tlp.length : 1024) * 4;
  sim_.check((tlp.addr & ~0xFFFull) == ((tlp.addr + bytes - 1) & ~0xFFFull), strf("%s: crosses 4 KB", what.c_str()));
  sim_.check((tlp.fmt & 1) == (tlp.addr >= (1ull << 32)), strf("%s: header size does not fit the address", what.c_str()));
  if (kind == K_MWR) {
    sim_.check(bytes <= uint64_t(bridge[port].mps), strf("%s: longer than MPS %d", what.c_str(), bridge[port].mps));
    uint64_t split = std::min(bridge[port].mps, 512);
    sim_.check(tlp.addr / split == (tlp.addr + bytes - 1) / split, strf("%s: MemWr crosses a %llu-byte split", what.c_str(),
                                                                        (unsigned long long)split));
  }
  else
    sim_.check(bytes <= uint64_t(bridge[port].mrrs), strf("%s: longer than MRRS %d", what.c_str(), bridge[port].mrrs));
  if (tlp.length == 1) {
    sim_.check(tlp.last_be == 0, strf("%s: last BE must be 0 for one DW", what.c_str()));
  } else if (tlp.length == 2 && (tlp.addr & 7) == 0) {
    sim_.check(tlp.first_be && tlp.last_be, strf("%s: empty byte enables", what.c_str()));
  } else {
    sim_.check(contiguous_high(tlp.first_be) && contiguous_low(tlp.last_be),
               strf("%s: byte enables must be contiguous", what.c_str()));
  }
  if (kind == K_MRD) {
    // Of the open reads that cover this address, the one with the fewest
    // earlier writes sets the bound, because splits of reads to the same
    // bytes cannot be told apart.
    const ReadOrder *bound = nullptr;
    for (const ReadOrder &r : read_order_[port])
      if (tlp.addr >= r.lo && tlp.addr < r.hi && (!bound || r.posted_before < bound->posted_before)) bound = &r;
    if (bound) check_order(port, bound->posted_before, what);
  }
  if (kind == K_MWR) {
    memwr_seen_[port]++;
    auto &queue = memwr_expect_[port];
    auto same = [&](const MemWrExpect &w) {
      return w.addr == tlp.addr && w.length == tlp.length && w.first_be == tlp.first_be && w.last_be == tlp.last_be;
    };
    if (lossy[port]) {
      // Writes discarded by a flush leave holes, but the rest keep their order.
      auto it = std::find_if(queue.begin(), queue.end(), same);
      if (it != queue.end()) queue.erase(queue.begin(), it);
    }
    if (queue.empty()) {
      if (!lenient[port]) sim_.check(false, strf("%s: no MemWr expected", what.c_str()));
    } else {
      MemWrExpect want = queue.front();
      queue.pop_front();
      sim_.check(want.addr == tlp.addr && want.length == tlp.length && want.first_be == tlp.first_be &&
                     want.last_be == tlp.last_be,
                 strf("%s: expected MemWr addr %llx len %d be %x/%x", what.c_str(), (unsigned long long)want.addr,
                      want.length, want.first_be, want.last_be));
    }
  }
  for (uint64_t i = 0; i < bytes; i++) {
    uint8_t be = tlp.length == 1 ? tlp.first_be : (i < 4 ? tlp.first_be : (i >= bytes - 4 ? tlp.last_be : 0xF));
    if (!((be >> (i % 4)) & 1)) continue;
    uint64_t addr = tlp.addr + i;
    if (kind == K_MWR) {
      auto it = pending_write_[port].find(addr);
      if (it == pending_write_[port].end() && lenient[port]) continue;
      if (it != pending_write_[port].end() && lossy[port]) {
        auto match = std::find(it->second.begin(), it->second.end(), tlp.payload[i]);
        if (match != it->second.end()) it->second.erase(it->second.begin(), match);
      }
      if (it == pending_write_[port].end()) {
        sim_.check(false, strf("%s: byte %llx written that no AXI write strobed", what.c_str(), (unsigned long long)addr));
        return;
      }
      sim_.check(it->second.front() == tlp.payload[i], strf("%s: byte %llx is %02x, expected %02x", what.c_str(),
                                                            (unsigned long long)addr, tlp.payload[i], it->second.front()));
      it->second.pop_front();
      if (it->second.empty()) pending_write_[port].erase(it);
    } else {
      auto it = pending_read_[port].find(addr);
      if (it != pending_read_[port].end()) {
        if (--it->second == 0) pending_read_[port].erase(it);
        continue;
      }
      auto opt = optional_read_[port].find(addr);
      if (opt != optional_read_[port].end()) {
        if (--opt->second == 0) optional_read_[port].erase(opt);
        continue;
      }
      sim_.check(false, strf("%s: byte %llx read that no AXI read asked for", what.c_str(), (unsigned long long)addr));
      return;
    }
  }
}

void RefModel::check_order(int port, uint64_t posted_before, const std::string &what) {
  if (!check_np_order || lossy[port] || lenient[port] || memwr_seen_[port] >= posted_before) return;
  std::string error = strf("%s: reached the endpoint after %llu MemWr TLPs of the port, expected at least %llu (every MemWr "
                           "whose AW came before its own AW or AR)",
                           what.c_str(), (unsigned long long)memwr_seen_[port], (unsigned long long)posted_before);
  order_errors.push_back(error);
  sim_.check(false, error);
}

bool RefModel::writes_drained() const {
  for (int p = 0; p < NUM_PORTS; p++)
    if (!pending_write_[p].empty() && !lenient[p] && !lossy[p]) return false;
  return true;
}

bool RefModel::idle() const {
  for (auto *queues : {&reads_, &writes_})
    for (auto &id : *queues)
      if (!id.second.empty()) return false;
  return true;
}

void RefModel::check_end() {
  for (auto *queues : {&reads_, &writes_})
    for (auto &id : *queues)
      if (!id.second.empty())
        sim_.check(false, strf("%zu %s with ID %02x never answered", id.second.size(), queues == &reads_ ? "reads" : "writes",
                               id.first));
  for (int p = 0; p < NUM_PORTS; p++) {
    if (!pending_write_[p].empty() && !lenient[p] && !lossy[p])
      sim_.check(false, strf("port %d: %zu written bytes never reached the endpoint (first %llx)", p, pending_write_[p].size(),
                             (unsigned long long)pending_write_[p].begin()->first));
    if (!pending_read_[p].empty())
      sim_.check(false, strf("port %d: %zu requested bytes never read from the endpoint (first %llx)", p,
                             pending_read_[p].size(), (unsigned long long)pending_read_[p].begin()->first));
  }
}

}  // namespace tdy
