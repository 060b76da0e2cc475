#include "tb.h"

namespace tdy {

static uint64_t next_serial = 1;
constexpr uint64_t POWER_UP_CYCLES = 2;

Sim::Sim(VerilatedContext *context, const Options &opts, bool full)
    : ctx(context), top(new Vtdy_rc(context)), rng(opts.seed), options(opts), full_build(full) {
  cycle_limit = options.max_cycles;
  for (int p = 0; p < NUM_PORTS; p++) {
    macs.emplace_back(new MacPort(*this, p));
    eps.emplace_back(new Endpoint(*this, p));
    macs[p]->ep = eps[p].get();
    eps[p]->on_request = [this](int port, const Tlp &tlp) { ref->on_request(port, tlp); };
  }
  cpu.reset(new AxiCpu(*this));
  mem.reset(new AxiMemory(*this));
  apb.reset(new Apb(*this));
  ref.reset(new RefModel(*this));
  dma.reset(new DmaModel(*this));
  dma->attach();
  cpu->on_issue = [this](const std::shared_ptr<AxiTxn> &txn) { ref->expect(txn, ref->predict(*txn)); };
  if (!options.trace_file.empty()) {
    trace_ = fopen(options.trace_file.c_str(), "a");
    if (!trace_) fail("cannot open trace file " + options.trace_file);
  }
  top->i_clk = 0;
  top->i_rst_n = 0;
  apb->drive_idle();

  // Every register holds its random initial value until the first reset
  // edge, so assertions start after it.
  ctx->assertOn(false);
}

Sim::~Sim() {
  top->final();
  if (trace_) fclose(trace_);
}

void Sim::step(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; n++) {
    // DRIVE
    top->i_rst_n = !in_reset;
    top->i_tick_1us = 0;
    if (++tick_count_ >= tick_period) {
      tick_count_ = 0;
      top->i_tick_1us = 1;
    }
    for (auto &mac : macs) mac->drive();
    cpu->drive();
    mem->drive();
    top->i_clk = 0;
    top->eval();

    // SAMPLE
    for (auto &mac : macs) mac->sample();
    for (auto &ep : eps) ep->tick();
    cpu->sample();
    mem->sample();
    for (auto &monitor : monitors) monitor();

    // EDGE
    top->i_clk = 1;
    top->eval();
    ctx->timeInc(1);
    cycle++;
    if (ctx->gotError()) {
      if (!options.assert_continue) fail("RTL assertion failed");
      ctx->gotError(false);
      ctx->gotFinish(false);
      assert_failures++;
    }
    if (cycle == POWER_UP_CYCLES) ctx->assertOn(true);
    if (cycle >= cycle_limit) fail(strf("watchdog: %llu cycles", (unsigned long long)cycle));
  }
}

void Sim::reset(int cycles) {
  in_reset = true;
  cpu->reset_model();
  mem->reset_model();
  step(cycles);
  in_reset = false;
  reset_release_cycle = cycle;
}

void Sim::start_links() {
  for (auto &mac : macs) mac->release_at(cycle + 20);
}

void Sim::run_until(const std::function<bool()> &cond, uint64_t timeout, const std::string &what) {
  uint64_t start = cycle;
  while (!cond()) {
    if (cycle - start > timeout) fail(strf("timeout after %llu cycles: %s", (unsigned long long)timeout, what.c_str()));
    step();
  }
}

void Sim::trace(int port, bool rx, const Packet &packet, uint64_t at) {
  if (!trace_) return;
  fprintf(trace_, "%llu %d %s %s %s\n", (unsigned long long)at, port, rx ? "rx" : "tx", packet.dllp ? "dllp" : "tlp",
          hex(packet.bytes).c_str());
}

void Sim::check(bool cond, const std::string &what) {
  if (cond) return;
  errors++;
  printf("ERROR @%llu: %s\n", (unsigned long long)cycle, what.c_str());
  if (errors >= 20) fail("too many errors");
}

void Sim::note(const std::string &what) { printf("  @%llu %s\n", (unsigned long long)cycle, what.c_str()); }

// ACCESS HELPERS

uint64_t port_mem_base(int port) { return MEM_BASE + uint64_t(port) * PORT_MEM_STRIDE; }

uint64_t ecam_addr(const Sim &, int bus, int dev, int fn, int reg) {
  return ECAM_BASE + (uint64_t(bus) << 20) + (uint64_t(dev) << 15) + (uint64_t(fn) << 12) + uint64_t(reg);
}

static std::shared_ptr<AxiTxn> new_txn(bool write, uint8_t id, uint64_t addr, int beats, int size) {
  auto txn = std::make_shared<AxiTxn>();
  txn->write = write;
  txn->id = id;
  txn->addr = addr;
  txn->len = beats - 1;
  txn->size = size;
  txn->serial = next_serial++;
  return txn;
}

CfgResult cfg_read(Sim &sim, int bus, int dev, int fn, int reg, uint64_t timeout) {
  uint64_t addr = ecam_addr(sim, bus, dev, fn, reg & ~3);
  auto txn = new_txn(false, 0xC0, addr, 1, 2);
  bool done = false;
  txn->done = [&](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) { done = true; };
  sim.cpu->submit(txn);
  sim.run_until([&] { return done; }, timeout, strf("configuration read of %02x:%02x.%d reg %03x", bus, dev, fn, reg));
  int lane = addr % AXI_BYTES;
  const Bytes &d = txn->rdata[0];
  return {uint32_t(d[lane] | (d[lane + 1] << 8) | (d[lane + 2] << 16) | (uint32_t(d[lane + 3]) << 24)), txn->resp[0]};
}

int cfg_write(Sim &sim, int bus, int dev, int fn, int reg, uint32_t data, uint8_t be, uint64_t timeout) {
  uint64_t addr = ecam_addr(sim, bus, dev, fn, reg & ~3);
  auto txn = new_txn(true, 0xC1, addr, 1, 2);
  int lane = addr % AXI_BYTES;
  txn->wdata.assign(1, Bytes(AXI_BYTES, 0));
  for (int i = 0; i < 4; i++) txn->wdata[0][lane + i] = data >> (8 * i);
  txn->wstrb.assign(1, uint64_t(be & 0xF) << lane);
  bool done = false;
  txn->done = [&](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) { done = true; };
  sim.cpu->submit(txn);
  sim.run_until([&] { return done; }, timeout, strf("configuration write of %02x:%02x.%d reg %03x", bus, dev, fn, reg));
  return txn->resp[0];
}

std::shared_ptr<AxiTxn> axi_read(Sim &sim, uint8_t id, uint64_t addr, int beats, int size) {
  auto txn = new_txn(false, id, addr, beats, size);
  sim.cpu->submit(txn);
  return txn;
}

std::shared_ptr<AxiTxn> axi_write(Sim &sim, uint8_t id, uint64_t addr, int beats, int size, double density) {
  auto txn = new_txn(true, id, addr, beats, size);
  for (int beat = 0; beat < beats; beat++) {
    Bytes data(AXI_BYTES);
    for (auto &b : data) b = uint8_t(sim.rand_range(0, 255));
    uint64_t lanes = beat_lanes(*txn, beat), strobe = 0;
    for (int i = 0; i < AXI_BYTES; i++)
      if (((lanes >> i) & 1) && sim.rand01() < density) strobe |= 1ull << i;
    txn->wdata.push_back(data);
    txn->wstrb.push_back(strobe);
  }
  sim.cpu->submit(txn);
  return txn;
}

void wait_idle(Sim &sim, uint64_t timeout) {
  sim.run_until([&] { return sim.cpu->idle(); }, timeout, "AXI transactions outstanding");
}

void wait_link_active(Sim &sim, int port, uint64_t timeout) {
  sim.run_until([&] { return sim.eps[port]->dl_state == 3; }, timeout, strf("port %d: link to DL_Active", port));
}

void watchdog(Sim &sim, uint64_t cycles) { sim.cycle_limit = std::min(sim.cycle_limit, sim.cycle + cycles); }

int find_cap(Sim &sim, int bus, int dev, int cap_id) {
  int pointer = (cfg_read(sim, bus, dev, 0, 0x34).data & 0xFC);
  for (int hops = 0; pointer && hops < 48; hops++) {
    uint32_t header = cfg_read(sim, bus, dev, 0, pointer).data;
    if ((header & 0xFF) == uint32_t(cap_id)) return pointer;
    pointer = (header >> 8) & 0xFC;
  }
  return 0;
}

// STANDARD SETUP

void setup_fabric(Sim &sim, bool program_bars) {
  sim.reset();
  sim.start_links();
  for (int p = 0; p < NUM_PORTS; p++) wait_link_active(sim, p);
  program_fabric(sim, program_bars);
}

void program_fabric(Sim &sim, bool program_bars) {
  regs_setup_basic(sim);
  for (int p = 0; p < NUM_PORTS; p++) program_bridge(sim, p);
  if (!program_bars) return;
  for (int p = 0; p < NUM_PORTS; p++) program_bar(sim, p);
}

void program_bridge(Sim &sim, int port) {
  Bridge &b = sim.ref->bridge[port];
  b.pri = 0;
  b.sec = 0x10 * (port + 1);
  b.sub = b.sec + 0x0F;
  b.mem_base = port_mem_base(port);
  b.mem_limit = port_mem_base(port) + PORT_MEM_STRIDE - 1;
  b.mem_en = b.bus_master = true;
  cfg_write(sim, 0, port, 0, 0x18, b.pri | (b.sec << 8) | (b.sub << 16), 0x7);
  uint32_t window = ((b.mem_base >> 16) & 0xFFF0) | (((b.mem_limit >> 16) & 0xFFF0) << 16);
  cfg_write(sim, 0, port, 0, 0x20, window);
  cfg_write(sim, 0, port, 0, 0x04, 0x6, 0x3);

  // Device Control: MPS 128, MRRS 512, Extended Tag Field Enable
  cfg_write(sim, 0, port, 0, ROOT_PCIE_CAP + 0x08, 0x2100, 0x3);
  b.mps = 128;
  b.mrrs = 512;
  b.ext_tag = true;
}

void program_bar(Sim &sim, int port) {
  int bus = sim.ref->bridge[port].sec;
  cfg_write(sim, bus, 0, 0, 0x10, uint32_t(port_mem_base(port)));
  cfg_write(sim, bus, 0, 0, 0x04, 0x2, 0x3);
}

}  // namespace tdy
