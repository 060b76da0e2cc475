#include "tb.h"
#include "tdy_rc_regs.h"

namespace tdy {

// A scripted AXI manager drives the manager outputs of the model directly,
// without evaluating the RTL, so the memory model and the inbound reference
// model can be checked against bursts and completions worked out by hand
// from the examples of the inbound specification.
struct ScriptedManager {
  struct Request {
    bool write;
    uint8_t id;
    uint64_t addr;
    int beats;
    uint16_t user;
    int cache;
    std::vector<uint64_t> strobe;
    std::vector<Bytes> data;
  };
  Sim &sim;
  int m;
  std::deque<Request> aw, ar;
  std::deque<std::pair<Request, int>> w;
  std::vector<std::pair<uint8_t, int>> b_seen;  // id, resp
  std::vector<std::pair<uint8_t, Bytes>> r_seen;
  bool aw_valid = false, w_valid = false, ar_valid = false;

  // The RTL is not evaluated, so its manager outputs keep their random
  // initial values. Both managers start idle, with no locked access.
  ScriptedManager(Sim &s, int manager) : sim(s), m(manager) {
    Vtdy_rc &t = *sim.top;
    t.o_m_awvalid = 0;
    t.o_m_wvalid = 0;
    t.o_m_arvalid = 0;
    t.o_m_awlock = 0;
    t.o_m_arlock = 0;
    t.o_m_bready = 0;
    t.o_m_rready = 0;
  }

  void drive() {
    Vtdy_rc &t = *sim.top;
    if (!aw_valid && !aw.empty()) {
      const Request &r = aw.front();
      aw_valid = true;
      t.o_m_awid = uint16_t((t.o_m_awid & ~(0xFFu << (8 * m))) | (uint32_t(r.id) << (8 * m)));
      t.o_m_awaddr[2 * m] = uint32_t(r.addr);
      t.o_m_awaddr[2 * m + 1] = uint32_t(r.addr >> 32);
      t.o_m_awlen = uint16_t((t.o_m_awlen & ~(0xFFu << (8 * m))) | (uint32_t(r.beats - 1) << (8 * m)));
      t.o_m_awsize = uint8_t((t.o_m_awsize & ~(7u << (3 * m))) | (6u << (3 * m)));
      t.o_m_awburst = uint8_t((t.o_m_awburst & ~(3u << (2 * m))) | (1u << (2 * m)));
      t.o_m_awcache = uint8_t((t.o_m_awcache & ~(0xFu << (4 * m))) | (uint32_t(r.cache) << (4 * m)));
      t.o_m_awprot = uint8_t((t.o_m_awprot & ~(7u << (3 * m))) | (2u << (3 * m)));
      t.o_m_awuser = (t.o_m_awuser & ~(0xFFFFu << (16 * m))) | (uint32_t(r.user) << (16 * m));
    }
    if (!w_valid && !w.empty()) {
      const Request &r = w.front().first;
      int beat = w.front().second;
      w_valid = true;
      for (int i = 0; i < AXI_BYTES; i++) set_wide_byte(t.o_m_wdata, m * AXI_BYTES + i, r.data[beat][i]);
      t.o_m_wstrb[2 * m] = uint32_t(r.strobe[beat]);
      t.o_m_wstrb[2 * m + 1] = uint32_t(r.strobe[beat] >> 32);
      set_bit(t.o_m_wlast, m, beat == r.beats - 1);
    }
    if (!ar_valid && !ar.empty()) {
      const Request &r = ar.front();
      ar_valid = true;
      t.o_m_arid = uint16_t((t.o_m_arid & ~(0xFFu << (8 * m))) | (uint32_t(r.id) << (8 * m)));
      t.o_m_araddr[2 * m] = uint32_t(r.addr);
      t.o_m_araddr[2 * m + 1] = uint32_t(r.addr >> 32);
      t.o_m_arlen = uint16_t((t.o_m_arlen & ~(0xFFu << (8 * m))) | (uint32_t(r.beats - 1) << (8 * m)));
      t.o_m_arsize = uint8_t((t.o_m_arsize & ~(7u << (3 * m))) | (6u << (3 * m)));
      t.o_m_arburst = uint8_t((t.o_m_arburst & ~(3u << (2 * m))) | (1u << (2 * m)));
      t.o_m_arcache = uint8_t((t.o_m_arcache & ~(0xFu << (4 * m))) | (uint32_t(r.cache) << (4 * m)));
      t.o_m_arprot = uint8_t((t.o_m_arprot & ~(7u << (3 * m))) | (2u << (3 * m)));
      t.o_m_aruser = (t.o_m_aruser & ~(0xFFFFu << (16 * m))) | (uint32_t(r.user) << (16 * m));
    }
    set_bit(t.o_m_awvalid, m, aw_valid);
    set_bit(t.o_m_wvalid, m, w_valid);
    set_bit(t.o_m_arvalid, m, ar_valid);
    set_bit(t.o_m_bready, m, true);
    set_bit(t.o_m_rready, m, true);
  }

  void sample() {
    Vtdy_rc &t = *sim.top;
    if (aw_valid && get_bit(t.i_m_awready, m)) {
      for (int beat = 0; beat < aw.front().beats; beat++) w.push_back({aw.front(), beat});
      aw.pop_front();
      aw_valid = false;
    }
    if (w_valid && get_bit(t.i_m_wready, m)) {
      w.pop_front();
      w_valid = false;
    }
    if (ar_valid && get_bit(t.i_m_arready, m)) {
      ar.pop_front();
      ar_valid = false;
    }
    if (get_bit(t.i_m_bvalid, m)) b_seen.push_back({uint8_t(t.i_m_bid >> (8 * m)), int((t.i_m_bresp >> (2 * m)) & 3)});
    if (get_bit(t.i_m_rvalid, m)) {
      Bytes data(AXI_BYTES);
      for (int i = 0; i < AXI_BYTES; i++) data[i] = get_wide_byte(t.i_m_rdata, m * AXI_BYTES + i);
      r_seen.push_back({uint8_t(t.i_m_rid >> (8 * m)), data});
    }
  }
};

static void run_script(Sim &sim, ScriptedManager &manager, uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; n++) {
    sim.mem->drive();
    manager.drive();
    sim.mem->sample();
    manager.sample();
    sim.cycle++;
  }
}

static ScriptedManager::Request full_write(uint8_t id, uint64_t addr, int beats, uint8_t seed) {
  ScriptedManager::Request r{true, id, addr, beats, 0x1000, 3, {}, {}};
  for (int beat = 0; beat < beats; beat++) {
    Bytes data(AXI_BYTES);
    for (int i = 0; i < AXI_BYTES; i++) data[i] = uint8_t(seed + 7 * beat + i);
    r.data.push_back(data);
    r.strobe.push_back(~0ull);
  }
  return r;
}

// An expected error is counted and taken back, so the run stays clean.
static void expect_error(Sim &sim, uint64_t before, const char *what) {
  sim.check(sim.errors > before, strf("the models missed a fault: %s", what));
  if (sim.errors > before) sim.note(strf("fault caught as intended: %s", what));
  sim.errors = before;
}

static void tb_mem_selftest(Sim &sim) {
  AxiMemory &mem = *sim.mem;
  mem.on_aw = mem.on_w_last = mem.on_b = mem.on_ar = mem.on_r_last = nullptr;
  ScriptedManager manager(sim, 0);
  mem.set_latency(40, 60);
  mem.set_backpressure(0.6, 0.2);

  // WRITES AND READ BACK ON TWO IDS
  for (int i = 0; i < 8; i++) manager.aw.push_back(full_write(uint8_t(i % 2 ? 0x80 : 0x00), 0x10000 + 0x200 * i, 8, uint8_t(i)));
  run_script(sim, manager, 800);
  sim.check(manager.b_seen.size() == 8, strf("%zu of 8 B responses", manager.b_seen.size()));
  for (int i = 0; i < 8; i++)
    for (int beat = 0; beat < 8; beat++)
      for (int byte = 0; byte < AXI_BYTES; byte += 13) {
        uint64_t addr = 0x10000 + 0x200 * i + 64 * beat + byte;
        sim.check(mem.peek(addr) == uint8_t(i + 7 * beat + byte), strf("memory at %llx", (unsigned long long)addr));
      }
  for (int i = 0; i < 4; i++)
    manager.ar.push_back({false, uint8_t(i % 2 ? 0x81 : 0x01), uint64_t(0x10000 + 0x200 * i), 8, 0x1000, 3, {}, {}});
  run_script(sim, manager, 800);
  sim.check(manager.r_seen.size() == 32, strf("%zu of 32 R beats", manager.r_seen.size()));
  int beat_of[2] = {0, 0};
  for (auto &r : manager.r_seen) {
    int side = r.first >> 7;
    int burst = 2 * (beat_of[side] / 8) + side, beat = beat_of[side]++ % 8;
    sim.check(r.second[5] == uint8_t(burst + 7 * beat + 5), strf("R beat %d of burst %d: data out of order", beat, burst));
  }

  // OUT-OF-ORDER VISIBILITY AND ERRORS
  mem.visibility = Visibility::OUT_OF_ORDER;
  uint64_t inversions = 0, last_serial = 0;
  mem.on_visible = [&](const MemBurst &b) {
    if (b.serial < last_serial) inversions++;
    last_serial = std::max(last_serial, b.serial);
  };
  mem.errors.push_back({0x30000, 0x30040, true, SLVERR, 1});
  mem.errors.push_back({0x30200, 0x30240, false, DECERR, -1});
  size_t b_before = manager.b_seen.size();
  for (int i = 0; i < 40; i++) manager.aw.push_back(full_write(0x00, 0x30000 + 0x200 * i, 1, uint8_t(0x40 + i)));
  run_script(sim, manager, 2000);
  sim.check(inversions > 0, "out-of-order mode made every write visible in issue order");
  sim.check(manager.b_seen.size() == b_before + 40, "B responses missing");
  sim.check(manager.b_seen[b_before].second == SLVERR, "SLVERR not injected on the first write");
  sim.check(mem.peek(0x30000) == host_initial_byte(0x30000), "a write answered SLVERR changed memory");
  for (size_t i = b_before + 1; i < manager.b_seen.size(); i++) sim.check(manager.b_seen[i].second == OKAY, "stray error");
  size_t r_before = manager.r_seen.size();
  manager.ar.push_back({false, 0x02, 0x30200, 1, 0x1000, 3, {}, {}});
  run_script(sim, manager, 300);
  sim.check(manager.r_seen.size() == r_before + 1 && manager.r_seen.back().second[0] == 0xEE, "DECERR read data");
  mem.on_visible = nullptr;
  mem.errors.clear();
  mem.visibility = Visibility::AT_W;

  // PROTOCOL CHECKS OF THE MEMORY MODEL
  uint64_t before = sim.errors;
  manager.aw.push_back(full_write(0x00, 0x40FC0, 2, 0));
  run_script(sim, manager, 300);
  expect_error(sim, before, "burst across 4 KB");
  before = sim.errors;
  mem.max_burst_bytes = 256;
  manager.aw.push_back(full_write(0x00, 0x41000, 8, 0));
  run_script(sim, manager, 300);
  expect_error(sim, before, "burst longer than MAX_BURST");
  mem.max_burst_bytes = 512;
  before = sim.errors;
  manager.aw.push_back(full_write(0x05, 0x42000, 1, 0));
  run_script(sim, manager, 300);
  expect_error(sim, before, "AWID other than the port's ID");
}

static RegisterTest reg_tb_mem_selftest("tb_mem_selftest", tb_mem_selftest);

// The inbound reference model against the examples of the inbound
// specification: burst cuts of a 256-byte write at 1_0050h, and the
// completions of a 512-byte read at 1010h with MPS 256.
static void tb_dma_selftest(Sim &sim) {
  DmaModel &dma = *sim.dma;
  Endpoint &ep = *sim.eps[0];
  sim.mem->set_backpressure(1.0, 0);
  sim.mem->set_latency(10, 10);
  ep.captured_bus = 0x10;
  for (int p = 0; p < NUM_PORTS; p++) {
    sim.ref->bridge[p].bus_master = true;
    sim.ref->bridge[p].mps = 256;
  }
  InWindow window;
  window.enable = true;
  window.base = 0;
  window.size_log2 = 24;
  window.translation = 0x200000000ull;
  dma.windows[0] = window;
  ScriptedManager manager(sim, 0);

  auto send = [&](const Tlp &tlp) { dma.on_sent(0, tlp.pack()); };
  Tlp write;
  write.fmt = 2;
  write.length = 64;
  write.addr = 0x10050;
  write.first_be = 0xF;
  write.last_be = 0xF;
  write.requester_id = 0x1000;
  for (int i = 0; i < 256; i++) write.payload.push_back(uint8_t(i));

  auto burst_of = [&](uint64_t line_addr, int beats, uint64_t first, uint64_t last) {
    ScriptedManager::Request r{true, 0x00, 0x200000000ull + line_addr, beats, 0x1000, 3, {}, {}};
    for (int beat = 0; beat < beats; beat++) {
      Bytes data(AXI_BYTES, 0);
      uint64_t strobe = 0;
      for (int i = 0; i < AXI_BYTES; i++) {
        uint64_t a = line_addr + 64 * beat + i;
        if (a >= first && a < last) {
          strobe |= 1ull << i;
          data[i] = uint8_t(a - 0x10050);
        }
      }
      r.data.push_back(data);
      r.strobe.push_back(strobe);
    }
    return r;
  };

  // MAX_BURST 3: one burst of 5 lines at 1_0040h
  dma.max_burst = 3;
  send(write);
  manager.aw.push_back(burst_of(0x10040, 5, 0x10050, 0x10150));
  run_script(sim, manager, 200);
  sim.check(dma.idle(0) && dma.bursts_checked == 1, "one burst of 5 lines expected");

  // MAX_BURST 2: 3 lines at 1_0040h and 2 lines at 1_0100h
  dma.max_burst = 2;
  send(write);
  manager.aw.push_back(burst_of(0x10040, 3, 0x10050, 0x10100));
  manager.aw.push_back(burst_of(0x10100, 2, 0x10100, 0x10150));
  run_script(sim, manager, 200);
  sim.check(dma.idle(0) && dma.bursts_checked == 3, "bursts of 3 and 2 lines expected");
  dma.check_memory();

  // a wrong cut is caught
  uint64_t before = sim.errors;
  send(write);
  manager.aw.push_back(burst_of(0x10040, 5, 0x10050, 0x10150));
  run_script(sim, manager, 200);
  expect_error(sim, before, "burst cut at the wrong MAX_BURST");
  dma.forget_port(0);

  // completions of a 512-byte read at 1010h: 240, 256 and 16 bytes
  Tlp read;
  read.fmt = 0;
  read.length = 128;
  read.addr = 0x1010;
  read.first_be = 0xF;
  read.last_be = 0xF;
  read.requester_id = 0x1000;
  read.tag = 7;
  ep.dma_tag_busy[7] = true;
  ep.dma_open = 1;
  dma.max_burst = 3;
  send(read);
  manager.ar.push_back({false, 0x00, 0x200001000ull, 8, 0x1000, 3, {}, {}});
  manager.ar.push_back({false, 0x01, 0x200001200ull, 1, 0x1000, 3, {}, {}});
  run_script(sim, manager, 200);
  auto completion = [&](int bytes, int byte_count, uint8_t lower, uint64_t from) {
    Tlp c;
    c.fmt = 2;
    c.type = 0x0A;
    c.completer_id = 0x0000;
    c.requester_id = 0x1000;
    c.tag = 7;
    c.length = uint16_t(bytes / 4);
    c.byte_count = uint16_t(byte_count);
    c.lower_addr = lower;
    for (int i = 0; i < bytes; i++) c.payload.push_back(host_initial_byte(0x200000000ull + from + i));
    return c;
  };
  dma.on_completion(0, completion(240, 512, 0x10, 0x1010));
  dma.on_completion(0, completion(256, 272, 0x00, 0x1100));
  dma.on_completion(0, completion(16, 16, 0x00, 0x1200));
  sim.check(dma.idle(0) && ep.dma_open == 0, "the three completions close the read");

  // a completion with the wrong byte count is caught
  ep.dma_tag_busy[7] = true;
  ep.dma_open = 1;
  send(read);
  manager.ar.push_back({false, 0x02, 0x200001000ull, 8, 0x1000, 3, {}, {}});
  manager.ar.push_back({false, 0x03, 0x200001200ull, 1, 0x1000, 3, {}, {}});
  run_script(sim, manager, 200);
  before = sim.errors;
  dma.on_completion(0, completion(240, 500, 0x10, 0x1010));
  expect_error(sim, before, "completion with a wrong byte count");
  dma.forget_port(0);
}

static RegisterTest reg_tb_dma_selftest("tb_dma_selftest", tb_dma_selftest);

}  // namespace tdy
