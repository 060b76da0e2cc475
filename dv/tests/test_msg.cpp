#include <algorithm>

#include "tb.h"
#include "tb_dpc.h"
#include "tb_switch.h"
#include "tdy_rc_regs.h"

namespace tdy {

constexpr uint64_t MSI_WINDOW = 0xFEE00000ull;       // PCI Express and AXI address alike
constexpr uint64_t MSI_WINDOW_HIGH = 0xF000000000ull;  // a window above 4 GB
constexpr int MSI_WINDOW_LOG2 = 12;
constexpr uint64_t ROOT_MSI_AXI = 0x0300000000ull;   // Message Address of the root ports
constexpr int MSG_FAST_TICK = 4;                      // cycles per microsecond tick
constexpr uint64_t SETTLE = 3000;                     // cycles for a message to act

// Root port header fields
constexpr int CFG_COMMAND = 0x04;
constexpr uint32_t COMMAND_INTX_DISABLE = 1u << 10;
constexpr uint32_t STATUS_INTX = 1u << 19;  // Interrupt Status in the Command dword
constexpr int CFG_SLOT = ROOT_PCIE_CAP + 0x18;
constexpr uint32_t SLOT_PDC_ENABLE = 1u << 3;
constexpr uint32_t SLOT_HP_INT_ENABLE = 1u << 5;
constexpr uint32_t SLOT_PDC = 1u << 19;
constexpr int CFG_ROOT_CONTROL = ROOT_PCIE_CAP + 0x1C;
constexpr uint32_t ROOT_PME_INT_ENABLE = 1u << 3;

static int popcount64(uint64_t value) { return __builtin_popcountll(value); }

static uint64_t enabled_bytes(const Tlp &t) {
  if (t.length == 1) return uint64_t(__builtin_popcount(t.first_be));
  uint64_t dws = t.length ? t.length : 1024;
  return uint64_t(__builtin_popcount(t.first_be) + __builtin_popcount(t.last_be)) + 4 * (dws - 2);
}

// MESSAGE AND INTERRUPT MODEL
// Sits between the endpoints, the memory model and the inbound model. Writes
// into the MSI window and to the root ports' Message Addresses are checked
// here, every other write goes on to the inbound model.
class MsgBench {
 public:
  explicit MsgBench(Sim &sim) : sim_(sim) {}
  ~MsgBench() {
    sim_.monitors.clear();
    sim_.mem->on_visible = nullptr;
    sim_.dma->attach();
    Sim *sim = &sim_;
    for (auto &ep : sim_.eps) ep->on_request = [sim](int port, const Tlp &tlp) { sim->ref->on_request(port, tlp); };
  }

  void attach() {
    for (auto &ep : sim_.eps) {
      ep->on_sent = [this](int port, const Bytes &tlp) { on_sent(port, tlp); };
      auto downstream = ep->on_request;
      ep->on_request = [this, downstream](int port, const Tlp &tlp) {
        if (tlp.kind() == K_MSG) received[port].push_back(tlp);
        if (downstream) downstream(port, tlp);
      };
    }
    AxiMemory &mem = *sim_.mem;
    auto aw = mem.on_aw, w_last = mem.on_w_last, b = mem.on_b;
    mem.on_aw = [this, aw](const MemBurst &m) {
      if (interrupt(m.addr)) return irq_aw(m);
      host_aw(m);
      if (aw) aw(m);
    };
    mem.on_w_last = [this, w_last](const MemBurst &m) {
      if (interrupt(m.addr)) return irq_w(m);
      if (w_last) w_last(m);
    };
    mem.on_b = [this, b](const MemBurst &m) {
      if (interrupt(m.addr)) return irq_b(m);
      for (uint64_t s : m.strobe) host_bytes_b[m.port] += popcount64(s);
      last_host_b[m.port] = sim_.cycle;
      if (b) b(m);
    };
    mem.on_visible = [this](const MemBurst &m) {
      if (interrupt(m.addr))
        irq_visible(m);
      else
        host_visible(m);
    };
    sim_.monitors.push_back([this] { watch_intx(); });
  }

  void set_window(uint64_t base) {
    window_ = base;
    sim_.apb->write(TDY_RC_GLB_MSI_BASE_LO, uint32_t(base) & TDY_RC_WIN_BASE_LO_ADDR_MASK);
    sim_.apb->write(TDY_RC_GLB_MSI_BASE_HI, uint32_t(base >> 32));
    sim_.apb->write(TDY_RC_GLB_MSI_CTL, TDY_RC_WIN_CTL_ENABLE_MASK | (uint32_t(MSI_WINDOW_LOG2) << TDY_RC_WIN_CTL_SIZE_LOG2_SHIFT));
  }

  bool in_window(uint64_t addr) const { return window_ && (addr >> MSI_WINDOW_LOG2) == (window_ >> MSI_WINDOW_LOG2); }
  bool interrupt(uint64_t addr) const {
    return (addr >> MSI_WINDOW_LOG2) == (MSI_WINDOW >> MSI_WINDOW_LOG2) ||
           (addr >> MSI_WINDOW_LOG2) == (MSI_WINDOW_HIGH >> MSI_WINDOW_LOG2) ||
           (addr >> MSI_WINDOW_LOG2) == (ROOT_MSI_AXI >> MSI_WINDOW_LOG2);
  }

  // One DW MemWr into the window
  void send_msi(Endpoint &ep, uint64_t offset, uint32_t data, uint16_t requester, bool ro = false, uint8_t be = 0xF) {
    Tlp t;
    uint64_t addr = window_ + offset;
    t.fmt = addr >> 32 ? 3 : 2;
    t.type = 0;
    t.length = 1;
    t.first_be = be;
    t.attr = ro ? 2 : 0;
    t.requester_id = requester;
    t.addr = addr;
    for (int i = 0; i < 4; i++) t.payload.push_back(uint8_t(data >> (8 * i)));
    ep.queue_tlp(t);
  }

  // Root port MSI capability
  void root_msi_setup(int port, uint16_t data) {
    root_data[port] = data;
    uint64_t addr = root_msi_addr(port);
    cfg_write(sim_, sim_.ref->root_bus, port, 0, TDY_RC_CFG_MSI_CAP + 4, uint32_t(addr));
    cfg_write(sim_, sim_.ref->root_bus, port, 0, TDY_RC_CFG_MSI_CAP + 8, uint32_t(addr >> 32));
    cfg_write(sim_, sim_.ref->root_bus, port, 0, TDY_RC_CFG_MSI_CAP + 0xC, data, 0x3);
  }
  void root_msi_enable(int port, bool enable) {
    cfg_write(sim_, sim_.ref->root_bus, port, 0, TDY_RC_CFG_MSI_CAP, enable ? 1u << 16 : 0, 0x4);
  }
  void root_msi_mask(int port, bool mask) { cfg_write(sim_, sim_.ref->root_bus, port, 0, TDY_RC_CFG_MSI_MASK, mask, 0x1); }
  bool root_msi_pending(int port) {
    return cfg_read(sim_, sim_.ref->root_bus, port, 0, TDY_RC_CFG_MSI_PENDING).data & 1;
  }
  static uint64_t root_msi_addr(int port) { return ROOT_MSI_AXI + 0x40 * uint64_t(port) + 8; }

  // A root port MSI is owed: its AW, data and B are checked when it comes
  void expect_root_msi(int port) {
    Expected e;
    e.port = port;
    e.root = true;
    e.addr = root_msi_addr(port);
    e.requester = uint16_t(sim_.ref->root_bus) << 8 | uint16_t(port << 3);
    e.be = 0xF;
    e.data = {uint8_t(root_data[port]), uint8_t(root_data[port] >> 8), 0, 0};
    root_[port].push_back(e);
    for (int i = 0; i < 4; i++) sim_.dma->image[e.addr + i] = e.data[i];
  }
  size_t root_msis_open(int port) const { return root_[port].size(); }
  void wait_root_msi(int port, uint64_t timeout, const std::string &what) {
    sim_.run_until([&] { return root_[port].empty() && root_w_[port].empty() && root_b_[port].empty(); }, timeout, what);
  }

  // INTx levels: every change of o_intx must be a state that the messages
  // sent so far lead to, reached in order
  void wire_drop(int port) {
    intx_states_[port].push_back({0, 0});
    intx_model[port] = 0;
  }
  void allow_own_inta(int port, bool on) { own_inta_[port] = on; }
  uint8_t intx(int port) const { return uint8_t((sim_.top->o_intx >> (4 * port)) & 0xF); }
  void wait_intx(int port, uint8_t level, uint64_t timeout, const std::string &what) {
    sim_.run_until([&] { return intx(port) == level; }, timeout,
                   strf("%s: o_intx of port %d to read %x (reads %x)", what.c_str(), port, level, intx(port)));
  }

  size_t msis_open() const {
    size_t open = 0;
    for (int p = 0; p < NUM_PORTS; p++)
      open += msi_[p].size() + msi_w_[p].size() + msi_b_[p].size() + root_[p].size() + root_w_[p].size() + root_b_[p].size();
    return open;
  }
  void wait_msis(uint64_t timeout) {
    sim_.run_until([&] { return msis_open() == 0; }, timeout, strf("%zu MSIs to be delivered", msis_open()));
  }

  void check_end() {
    for (int p = 0; p < NUM_PORTS; p++) {
      sim_.check(msi_[p].empty() && msi_w_[p].empty() && msi_b_[p].empty(),
                 strf("port %d: %zu MSIs never delivered", p, msi_[p].size() + msi_w_[p].size() + msi_b_[p].size()));
      sim_.check(root_[p].empty() && root_w_[p].empty() && root_b_[p].empty(),
                 strf("port %d: %zu root port MSIs never delivered", p, root_[p].size() + root_w_[p].size() + root_b_[p].size()));
    }
  }

  std::vector<Tlp> received[NUM_PORTS];  // messages that reached each endpoint
  uint8_t intx_model[NUM_PORTS] = {};
  uint64_t host_bytes_sent[NUM_PORTS] = {}, host_bytes_b[NUM_PORTS] = {};
  uint64_t msis_sent[NUM_PORTS] = {}, msis_aw[NUM_PORTS] = {}, msis_b[NUM_PORTS] = {}, msis_visible[NUM_PORTS] = {};
  uint64_t msis_checked = 0, root_msis_checked = 0, root_aws = 0, writes_ordered = 0, flags_checked = 0;
  uint64_t worst_msi_gap = 0;  // cycles from the last B the MSI waited for to its AW
  uint64_t last_host_b[NUM_PORTS] = {};
  bool strict = false;
  uint16_t root_data[NUM_PORTS] = {};

 private:
  struct Expected {
    int port = 0;
    bool root = false;
    uint64_t addr = 0;
    uint16_t requester = 0;
    uint8_t be = 0;
    Bytes data;
    uint64_t need = 0;  // host bytes sent before it that must have their B
    uint64_t sent = 0;
  };
  struct HostWrite {
    uint64_t msis_before = 0;
    bool ro = false;
    bool flag = false;
  };
  struct IntxState {
    uint8_t level;
    uint64_t need;
  };

  void on_sent(int port, const Bytes &bytes) {
    Tlp t = Tlp::unpack(bytes, false);
    if (t.kind() == K_MSG) {
      uint8_t code = message_code(t);
      if (code >= MSG_ASSERT_INTA && code < MSG_DEASSERT_INTA + 4) {
        int pin = code & 3;
        bool level = code < MSG_DEASSERT_INTA;
        intx_model[port] = uint8_t((intx_model[port] & ~(1u << pin)) | (uint32_t(level) << pin));
        intx_states_[port].push_back({intx_model[port], host_bytes_sent[port]});
      }
      return;
    }
    if (t.kind() == K_MWR && in_window(t.addr)) {
      Expected e;
      e.port = port;
      e.addr = t.addr;
      e.requester = t.requester_id;
      e.be = t.first_be;
      e.data = Bytes(t.payload.begin(), t.payload.begin() + 4);
      e.need = host_bytes_sent[port];
      e.sent = sim_.cycle;
      for (int i = 0; i < 4; i++)
        if ((e.be >> i) & 1) sim_.dma->image[e.addr + i] = e.data[i];
      msi_[port].push_back(e);
      msis_sent[port]++;
      return;
    }
    if (t.kind() == K_MWR) {
      uint64_t axi = sim_.dma->expect_host(t.addr);
      if (axi != ~0ull) {
        host_bytes_sent[port] += enabled_bytes(t);
        HostWrite w;
        w.msis_before = msis_sent[port];
        w.ro = t.attr & 2;
        w.flag = flag_lines.count(axi & ~uint64_t(AXI_BYTES - 1));
        host_writes_[port][axi & ~uint64_t(AXI_BYTES - 1)] = w;
      }
    }
    sim_.dma->on_sent(port, bytes);
  }

 public:
  std::set<uint64_t> flag_lines;  // AXI lines of flag writes

 private:
  // The first burst of a write without RO must not pass an earlier MSI: it
  // waits for the MSI's AW, or for its B in strict mode.
  void host_aw(const MemBurst &m) {
    auto found = host_writes_[m.port].find(m.addr);
    if (found == host_writes_[m.port].end()) return;
    HostWrite w = found->second;
    host_writes_[m.port].erase(found);
    if (w.ro) return;
    uint64_t done = strict ? msis_b[m.port] : msis_aw[m.port];
    sim_.check(done >= w.msis_before,
               strf("port %d: write at %llx without RO issued with %llu of its %llu earlier MSIs %s", m.port,
                    (unsigned long long)m.addr, (unsigned long long)done, (unsigned long long)w.msis_before,
                    strict ? "answered" : "issued"));
    writes_ordered++;
    if (w.flag) pending_flags_[m.port][m.serial] = w.msis_before;
  }

  void host_visible(const MemBurst &m) {
    auto found = pending_flags_[m.port].find(m.serial);
    if (found == pending_flags_[m.port].end()) return;
    sim_.check(msis_visible[m.port] >= found->second,
               strf("port %d: flag write at %llx visible before the MSI ahead of it", m.port, (unsigned long long)m.addr));
    flags_checked++;
    pending_flags_[m.port].erase(found);
  }

  void irq_aw(const MemBurst &m) {
    bool root = (m.addr >> MSI_WINDOW_LOG2) == (ROOT_MSI_AXI >> MSI_WINDOW_LOG2);
    auto &queue = root ? root_[m.port] : msi_[m.port];
    std::string what = strf("port %d %s MSI AW addr %llx len %d user %04x cache %x", m.port, root ? "root" : "device",
                            (unsigned long long)m.addr, m.beats - 1, m.user, m.cache);
    if (queue.empty()) {
      sim_.check(false, strf("%s: no MSI is owed", what.c_str()));
      return;
    }
    Expected e = queue.front();
    queue.pop_front();
    sim_.check(m.addr == (e.addr & ~uint64_t(AXI_BYTES - 1)) && m.beats == 1 && m.user == e.requester && m.cache == 0x3,
               strf("%s: expected addr %llx len 0 user %04x cache 3", what.c_str(),
                    (unsigned long long)(e.addr & ~uint64_t(AXI_BYTES - 1)), e.requester));
    if (!root) {
      sim_.check(host_bytes_b[m.port] >= e.need,
                 strf("%s: issued when %llu of the %llu bytes written before it have their B", what.c_str(),
                      (unsigned long long)host_bytes_b[m.port], (unsigned long long)e.need));
      if (e.need) worst_msi_gap = std::max(worst_msi_gap, sim_.cycle - last_host_b[m.port]);
      msis_aw[m.port]++;
    }
    if (root) root_aws++;
    (root ? root_w_ : msi_w_)[m.port].push_back(e);
  }

  void irq_w(const MemBurst &m) {
    bool root = (m.addr >> MSI_WINDOW_LOG2) == (ROOT_MSI_AXI >> MSI_WINDOW_LOG2);
    auto &queue = root ? root_w_[m.port] : msi_w_[m.port];
    if (queue.empty()) return;  // reported at AW
    Expected e = queue.front();
    queue.pop_front();
    int lane = int(e.addr % AXI_BYTES);
    uint64_t strobe = uint64_t(e.be) << lane;
    bool same = m.strobe.size() == 1 && m.strobe[0] == strobe;
    for (int i = 0; i < 4 && same; i++)
      if ((e.be >> i) & 1) same = m.data[0][lane + i] == e.data[i];
    sim_.check(same, strf("port %d MSI at %llx: strobe %016llx or data differ, expected strobe %016llx data %s", m.port,
                          (unsigned long long)e.addr, m.strobe.empty() ? 0ull : (unsigned long long)m.strobe[0],
                          (unsigned long long)strobe, hex(e.data).c_str()));
    (root ? root_msis_checked : msis_checked)++;
    (root ? root_b_ : msi_b_)[m.port].push_back(e);
  }

  void irq_b(const MemBurst &m) {
    bool root = (m.addr >> MSI_WINDOW_LOG2) == (ROOT_MSI_AXI >> MSI_WINDOW_LOG2);
    auto &queue = root ? root_b_[m.port] : msi_b_[m.port];
    if (queue.empty()) return;
    queue.pop_front();
    if (!root) msis_b[m.port]++;
  }

  void irq_visible(const MemBurst &m) {
    if ((m.addr >> MSI_WINDOW_LOG2) != (ROOT_MSI_AXI >> MSI_WINDOW_LOG2)) msis_visible[m.port]++;
  }

  void watch_intx() {
    if (sim_.in_reset) return;
    for (int p = 0; p < NUM_PORTS; p++) {
      uint8_t now = intx(p);
      if (own_inta_[p]) now &= 0xE;
      if (now == last_intx_[p]) continue;
      last_intx_[p] = now;
      auto &states = intx_states_[p];
      while (!states.empty() && states.front().level != now) states.pop_front();
      if (states.empty()) {
        sim_.check(false, strf("port %d: o_intx changed to %x, which no message sent leads to", p, now));
        continue;
      }
      sim_.check(host_bytes_b[p] >= states.front().need,
                 strf("port %d: o_intx changed to %x before the writes sent ahead of its message have their B (%llu of %llu bytes)",
                      p, now, (unsigned long long)host_bytes_b[p], (unsigned long long)states.front().need));
    }
  }

  Sim &sim_;
  uint64_t window_ = 0;
  std::deque<Expected> msi_[NUM_PORTS], msi_w_[NUM_PORTS], msi_b_[NUM_PORTS];
  std::deque<Expected> root_[NUM_PORTS], root_w_[NUM_PORTS], root_b_[NUM_PORTS];
  std::map<uint64_t, HostWrite> host_writes_[NUM_PORTS];      // first AXI line of each write
  std::map<uint64_t, uint64_t> pending_flags_[NUM_PORTS];     // AW serial to MSIs ahead
  std::deque<IntxState> intx_states_[NUM_PORTS];
  uint8_t last_intx_[NUM_PORTS] = {};
  bool own_inta_[NUM_PORTS] = {};
};

static void msg_setup(Sim &sim, MsgBench &bench) {
  setup_dma(sim);
  bench.attach();
  bench.set_window(MSI_WINDOW);
}

static void msg_finish(Sim &sim, MsgBench &bench, const std::vector<int> &clean_ports) {
  wait_dma_idle(sim, 40000);
  bench.wait_msis(20000);
  sim.run_until([&] { return sim.mem->idle(); }, 20000, "manager traffic to end");
  bench.check_end();
  sim.dma->check_memory();
  for (int p : clean_ports) sim.dma->check_errors(p);
}

// AN MSI DIRECTLY BEHIND A 4 KB WRITE

static void msi_4k(Sim &sim) {
  MsgBench bench(sim);
  msg_setup(sim, bench);
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, 256);
  sim.mem->write_latency_min = 20;
  sim.mem->write_latency_max = 300;
  sim.mem->set_backpressure(0.5, 0.3);

  // 4 KB in 16 MemWr of 256 bytes, the MSI, then a flag write
  auto round = [&](int r) {
    for (int p = 0; p < NUM_PORTS; p++) {
      Endpoint &ep = *sim.eps[p];
      uint64_t page = 0x10000 + 0x1000 * uint64_t(r);
      for (int i = 0; i < 16; i++) ep.dma_write(host_pcie(p, page + 256 * i), random_bytes(sim, 256));
      bench.send_msi(ep, 0x40 * p + 4 * (r % 16), 0x4000u | uint32_t(r << 4) | uint32_t(p), ep.dma_requester_id(DmaAttr()));
      uint64_t flag = host_pcie(p, 0x80000 + 0x40 * uint64_t(r));
      bench.flag_lines.insert(sim.dma->expect_host(flag));
      ep.dma_write(flag, random_bytes(sim, 4));
    }
    wait_dma_idle(sim, 40000);
    bench.wait_msis(20000);
    sim.run_until([&] { return sim.mem->idle(); }, 20000, "manager traffic to end");
  };

  for (int r = 0; r < 4; r++) round(r);
  sim.note(strf("write-ordering mode off: %llu MSIs and %llu flag writes checked, longest wait from the last B to the MSI AW %llu cycles",
                (unsigned long long)bench.msis_checked, (unsigned long long)bench.flags_checked,
                (unsigned long long)bench.worst_msi_gap));

  // strict mode, with writes landing out of order before their B
  regs_set_axi_ctl(sim, 3, true);
  bench.strict = true;
  sim.mem->visibility = Visibility::OUT_OF_ORDER;
  for (int r = 4; r < 8; r++) round(r);
  sim.note(strf("in all %llu MSIs and %llu flag writes checked", (unsigned long long)bench.msis_checked,
                (unsigned long long)bench.flags_checked));
  sim.check(bench.msis_checked == 8 * NUM_PORTS, "not every MSI was checked");
  sim.check(bench.flags_checked == 8 * NUM_PORTS, "not every flag write was checked");
  msg_finish(sim, bench, {0, 1, 2, 3});
}

static RegisterTest reg_msi_4k("msi_4k", msi_4k);

// AN MSI BEHIND A 4 KB WRITE WITH AW HELD
// AWREADY of both managers is held low while the MSI behind a 4 KB write may
// go, on every port in turn, and the other port of the pair writes 4 KB at
// the same time. Three passes:
// - the hold starts at the AW of the last burst of the 4 KB write, so that
//   write's last B and the MSI fall inside it
// - the same with 24 RO writes of 128 bytes behind the MSI, which wait in
//   the write path during the hold
// - every B comes 3,000 cycles after its W, and behind the MSI come 40 RO
//   writes of 256 bytes, two bursts each, so that more bursts of the port
//   wait for their B than its FIFO of 64 issued bursts holds; the hold
//   starts at the last B of the 4 KB write

constexpr uint64_t MSI_AW_HOLD = 2000;       // cycles, beyond the longest write latency of the first passes
constexpr int MSI_FULL_LATENCY = 3000;       // B latency of the third pass
constexpr uint64_t ISSUED_BURSTS = 64;       // FIFO of issued bursts of a port

enum class MsiHoldPass { AT_LAST_AW, RO_BEHIND, BURSTS_FULL };

struct MsiHoldRound {
  int port = -1;
  MsiHoldPass pass = MsiHoldPass::AT_LAST_AW;
  uint64_t page_end = 0;     // AXI address just past the 4 KB write
  uint64_t bytes_b = 0;      // host bytes of the port with their B once the 4 KB write has its B
  uint64_t hold_cycle = 0;   // AWREADY pulled low
  uint64_t last_b = 0;       // B of the last byte of the 4 KB write
  uint64_t msi_aw = 0;
  int msi_aws = 0;
  uint64_t aws = 0, bs = 0;  // host bursts of the port on AW and on B
  uint64_t open_at_last_b = 0;
};

static void msi_4k_aw_held(Sim &sim) {
  MsiHoldRound round;
  MsgBench bench(sim);
  msg_setup(sim, bench);
  for (int p = 0; p < NUM_PORTS; p++) regs_set_mps(sim, p, 256);
  sim.mem->set_backpressure(0.7, 0.2);

  // the hold, and the cycles that show where the MSI fell
  auto prior_aw = sim.mem->on_aw;
  sim.mem->on_aw = [&sim, &bench, &round, prior_aw](const MemBurst &m) {
    prior_aw(m);
    if (m.port != round.port) return;
    if (bench.interrupt(m.addr)) {
      round.msi_aw = sim.cycle;
      round.msi_aws++;
      return;
    }
    round.aws++;
    uint64_t end = m.addr + uint64_t(m.beats) * AXI_BYTES;
    if (round.pass != MsiHoldPass::BURSTS_FULL && !round.hold_cycle && m.addr < round.page_end && end >= round.page_end) {
      round.hold_cycle = sim.cycle;
      sim.mem->hold_aw_until = sim.cycle + MSI_AW_HOLD;
    }
  };
  auto prior_b = sim.mem->on_b;
  sim.mem->on_b = [&sim, &bench, &round, prior_b](const MemBurst &m) {
    prior_b(m);
    if (m.port != round.port || bench.interrupt(m.addr)) return;
    round.bs++;
    if (round.last_b || bench.host_bytes_b[m.port] < round.bytes_b) return;
    round.last_b = sim.cycle;
    round.open_at_last_b = round.aws - round.bs;
    if (round.pass == MsiHoldPass::BURSTS_FULL) {
      round.hold_cycle = sim.cycle;
      sim.mem->hold_aw_until = sim.cycle + MSI_AW_HOLD;
    }
  };

  int index = 0, held = 0;
  for (MsiHoldPass pass : {MsiHoldPass::AT_LAST_AW, MsiHoldPass::RO_BEHIND, MsiHoldPass::BURSTS_FULL}) {
    bool full = pass == MsiHoldPass::BURSTS_FULL;
    sim.mem->write_latency_min = full ? MSI_FULL_LATENCY : 200;
    sim.mem->write_latency_max = full ? MSI_FULL_LATENCY : 600;
    for (int p = 0; p < NUM_PORTS; p++, index++) {
      Endpoint &ep = *sim.eps[p];
      Endpoint &partner = *sim.eps[p ^ 1];
      const char *names[] = {"", " with RO writes behind the MSI", " with the issued bursts full"};
      std::string what = strf("port %d%s", p, names[int(pass)]);
      uint64_t page = 0x10000 + 0x1000 * uint64_t(index);
      round = MsiHoldRound();
      round.port = p;
      round.pass = pass;
      round.page_end = sim.dma->expect_host(host_pcie(p, page)) + 4096;
      round.bytes_b = bench.host_bytes_b[p] + 4096;
      uint64_t visible[NUM_PORTS];
      for (int q = 0; q < NUM_PORTS; q++) visible[q] = bench.msis_visible[q];

      // 4 KB, the MSI, the writes with RO, a flag write, and the partner's 4 KB
      for (int i = 0; i < 16; i++) ep.dma_write(host_pcie(p, page + 256 * i), random_bytes(sim, 256));
      uint64_t msi_offset = 0x40 * uint64_t(p) + 4 * uint64_t(index % 16);
      uint32_t msi_data = 0x5000u | uint32_t(index << 4) | uint32_t(p);
      bench.send_msi(ep, msi_offset, msi_data, ep.dma_requester_id(DmaAttr()));
      DmaAttr ro;
      ro.ro = true;
      uint64_t ro_area = 0x100000 + 0x10000 * uint64_t(index);
      if (pass == MsiHoldPass::RO_BEHIND)
        for (int i = 0; i < 24; i++) ep.dma_write(host_pcie(p, ro_area + 128 * i), random_bytes(sim, 128), ro);
      if (full)
        for (int i = 0; i < 40; i++) ep.dma_write(host_pcie(p, ro_area + 0x180 + 0x200 * i), random_bytes(sim, 256), ro);
      uint64_t flag = host_pcie(p, 0x80000 + 0x40 * uint64_t(index));
      bench.flag_lines.insert(sim.dma->expect_host(flag));
      ep.dma_write(flag, random_bytes(sim, 4));
      for (int i = 0; i < 16; i++) partner.dma_write(host_pcie(p ^ 1, 0x60000 + 0x1000 * uint64_t(index) + 256 * i), random_bytes(sim, 256));

      wait_dma_idle(sim, 60000);
      bench.wait_msis(20000);
      sim.run_until([&] { return sim.mem->idle(); }, 20000, "manager traffic to end");

      // the hold covered the moment the MSI could go
      bool covered = round.hold_cycle && round.last_b >= round.hold_cycle && round.last_b < round.hold_cycle + MSI_AW_HOLD;
      sim.check(covered, strf("%s: the last B of the 4 KB write at cycle %llu, outside the AW hold from %llu to %llu", what.c_str(),
                              (unsigned long long)round.last_b, (unsigned long long)round.hold_cycle,
                              (unsigned long long)(round.hold_cycle + MSI_AW_HOLD)));
      if (covered) held++;
      if (full)
        sim.check(round.open_at_last_b + 1 >= ISSUED_BURSTS,
                  strf("%s: %llu bursts of the port without their B at the last B of the 4 KB write, expected %llu", what.c_str(),
                       (unsigned long long)(round.open_at_last_b + 1), (unsigned long long)ISSUED_BURSTS));

      // exactly one interrupt write of the port, after the hold and the last B
      sim.check(round.msi_aws == 1, strf("%s: %d MSI AWs, expected one", what.c_str(), round.msi_aws));
      sim.check(round.msi_aw >= round.hold_cycle + MSI_AW_HOLD && round.msi_aw > round.last_b,
                strf("%s: MSI AW at cycle %llu, the hold ended at %llu and the last B came at %llu", what.c_str(),
                     (unsigned long long)round.msi_aw, (unsigned long long)(round.hold_cycle + MSI_AW_HOLD),
                     (unsigned long long)round.last_b));
      for (int q = 0; q < NUM_PORTS; q++)
        sim.check(bench.msis_visible[q] - visible[q] == uint64_t(q == p),
                  strf("%s: %llu MSIs of port %d reached memory, expected %d", what.c_str(),
                       (unsigned long long)(bench.msis_visible[q] - visible[q]), q, int(q == p)));
      uint64_t msi_axi = MSI_WINDOW + msi_offset;
      uint32_t got = 0;
      for (int i = 0; i < 4; i++) got |= uint32_t(sim.mem->peek(msi_axi + i)) << (8 * i);
      sim.check(got == msi_data,
                strf("%s: MSI word at %llx reads %08x, expected %08x", what.c_str(), (unsigned long long)msi_axi, got, msi_data));

      // every byte of the 4 KB write
      uint64_t axi = round.page_end - 4096;
      int missing = 0;
      for (uint64_t i = 0; i < 4096; i++) {
        auto expected = sim.dma->image.find(axi + i);
        if (expected == sim.dma->image.end() || sim.mem->peek(axi + i) != expected->second) missing++;
      }
      sim.check(missing == 0, strf("%s: %d bytes of the 4 KB write differ in memory", what.c_str(), missing));
      sim.note(strf("%s: AW held from cycle %llu, last B of the 4 KB write %llu cycles later with %llu later bursts of the port "
                    "on AXI without their B, MSI AW %llu cycles after that",
                    what.c_str(), (unsigned long long)round.hold_cycle, (unsigned long long)(round.last_b - round.hold_cycle),
                    (unsigned long long)round.open_at_last_b, (unsigned long long)(round.msi_aw - round.last_b)));
    }
  }
  round = MsiHoldRound();
  sim.note(strf("%d of %d MSIs raised while AW was held, %llu MSIs and %llu flag writes checked, %llu cycles of AW valid and not ready",
                held, index, (unsigned long long)bench.msis_checked, (unsigned long long)bench.flags_checked,
                (unsigned long long)sim.mem->aw_held_cycles));
  sim.check(bench.msis_checked == uint64_t(index), "not every MSI was checked");
  sim.check(bench.flags_checked == uint64_t(index), "not every flag write was checked");
  msg_finish(sim, bench, {0, 1, 2, 3});
}

static RegisterTest reg_msi_4k_aw_held("msi_4k_aw_held", msi_4k_aw_held);

// SWITCH BELOW A PORT
// Two endpoints below a switch on one port. Their upstream TLPs are sent by
// the endpoint that carries the switch's upstream link, with their own
// requester IDs.
struct SwitchedPort {
  SwitchedPort(Sim &sim, int port)
      : sim(sim), port(port), sw(sim, 0x1D5C, 0x8000), first(sim, port), second(sim, port) {
    first.device_id = 0x7100;
    second.device_id = 0x7200;
    sw.add_downstream(0, 0x1D5C, 0x8001);
    sw.add_downstream(1, 0x1D5C, 0x8002);
    sw.attach(0, first);
    sw.attach(1, second);
    sw.connect(*sim.eps[port]);
    sim.monitors.push_back([this] { sw.tick(); });
  }

  void enumerate() {
    sec = sim.ref->bridge[port].sec;
    sim.ref->bridge[port].sec = sim.ref->bridge[port].sub = 0;
    config_below(true, sec, 0, 0x18, sec | ((sec + 1) << 8) | ((sec + 3) << 16));
    config_below(true, sec + 1, 0, 0x18, (sec + 1) | ((sec + 2) << 8) | ((sec + 2) << 16));
    config_below(true, sec + 1, 1, 0x18, (sec + 1) | ((sec + 3) << 8) | ((sec + 3) << 16));
    wait_idle(sim, 20000);
  }

  uint16_t requester(int device) const { return uint16_t(sec + 2 + device) << 8; }
  uint16_t upstream_id() const { return uint16_t(sec) << 8; }

  // The switch merges the virtual wires of its downstream ports, with the
  // pin of device d moved by d, and sends a message on each change.
  void intx(int device, int pin, bool level) {
    wire[device][pin] = level;
    int upstream_pin = (pin + device) % 4;
    bool merged = false;
    for (int d = 0; d < 2; d++)
      for (int p = 0; p < 4; p++)
        if (wire[d][p] && (p + d) % 4 == upstream_pin) merged = true;
    if (merged == sent[upstream_pin]) return;
    sent[upstream_pin] = merged;
    uint8_t code = uint8_t((merged ? MSG_ASSERT_INTA : MSG_DEASSERT_INTA) + upstream_pin);
    sim.eps[port]->send_message(code, upstream_id());
  }
  uint8_t level() const {
    uint8_t value = 0;
    for (int p = 0; p < 4; p++) value |= uint8_t(sent[p]) << p;
    return value;
  }
  void link_lost() {
    for (auto &w : wire)
      for (bool &b : w) b = false;
    for (bool &b : sent) b = false;
  }

  void config_below(bool write, int bus, int dev, int reg, uint32_t data) {
    auto txn = std::make_shared<AxiTxn>();
    txn->write = write;
    txn->id = 0xD0;
    txn->addr = ecam_addr(sim, bus, dev, 0, reg);
    txn->size = 2;
    txn->serial = (1ull << 51) + serial++;
    txn->forced = int(Outcome::LOCAL);
    if (write) {
      int lane = txn->addr % AXI_BYTES;
      txn->wdata.assign(1, Bytes(AXI_BYTES, 0));
      for (int i = 0; i < 4; i++) txn->wdata[0][lane + i] = uint8_t(data >> (8 * i));
      txn->wstrb.assign(1, 0xFull << lane);
    }
    sim.cpu->submit(txn);
  }

  Sim &sim;
  int port;
  int sec = 0;
  PcieSwitch sw;
  Endpoint first, second;
  bool wire[2][4] = {};
  bool sent[4] = {};
  uint64_t serial = 0;
};

// MSI AND MSI-X FROM SEVERAL DEVICES

static void msi_multi(Sim &sim) {
  MsgBench bench(sim);
  msg_setup(sim, bench);
  SwitchedPort below(sim, 0);
  below.enumerate();
  sim.mem->set_latency(20, 200);
  sim.mem->set_backpressure(0.6, 0.2);

  // requesters per port: two devices below the switch, then functions of the endpoints
  std::vector<uint16_t> requesters[NUM_PORTS];
  requesters[0] = {below.requester(0), below.requester(1)};
  for (int p = 1; p < NUM_PORTS; p++) {
    uint16_t bus = uint16_t(sim.ref->bridge[p].sec) << 8;
    requesters[p] = {bus, uint16_t(bus | 1), uint16_t(bus | 2)};
  }

  // MSI-style (16-bit data) and MSI-X-style (32-bit data, any vector
  // address) writes mixed with data writes, with and without RO
  auto traffic = [&](int rounds, uint64_t area) {
    for (int r = 0; r < rounds; r++)
      for (int p = 0; p < NUM_PORTS; p++) {
        Endpoint &ep = *sim.eps[p];
        uint16_t requester = requesters[p][sim.rand_range(0, requesters[p].size() - 1)];
        DmaAttr data;
        data.ro = sim.chance(0.5);
        data.requester_id = requester;
        int writes = int(sim.rand_range(0, 3));
        for (int i = 0; i < writes; i++)
          ep.dma_write(host_pcie(p, area + 0x200 * uint64_t(r * 4 + i)), random_bytes(sim, sim.rand_range(4, 128)), data);
        bool msix = sim.chance(0.5);
        // vector addresses are per port, because the order between ports is free
        uint64_t offset = msix ? 0x400 + 0x300 * uint64_t(p) + 16 * sim.rand_range(0, 47) : 0x40 * uint64_t(p) + 4 * sim.rand_range(0, 3);
        uint32_t value = msix ? uint32_t(sim.rand_range(0, 0xFFFFFFFFull)) : uint32_t(sim.rand_range(0, 0xFFFF));
        uint8_t be = msix ? 0xF : (sim.chance(0.3) ? 0x3 : 0xF);
        bench.send_msi(ep, offset, value, requester, sim.chance(0.5), be);
        DmaAttr after;
        after.ro = sim.chance(0.3);
        after.requester_id = requester;
        ep.dma_write(host_pcie(p, area + 0x200 * uint64_t(r * 4 + 3)), random_bytes(sim, 8), after);
      }
    wait_dma_idle(sim, 60000);
    bench.wait_msis(20000);
  };

  traffic(24, 0x100000);
  sim.note(strf("window below 4 GB: %llu MSIs, %llu writes checked against the MSIs ahead of them",
                (unsigned long long)bench.msis_checked, (unsigned long long)bench.writes_ordered));
  uint64_t low = bench.msis_checked;
  bench.set_window(MSI_WINDOW_HIGH);
  traffic(24, 0x200000);
  sim.note(strf("window above 4 GB: %llu MSIs", (unsigned long long)(bench.msis_checked - low)));
  sim.check(bench.msis_checked == 48 * NUM_PORTS, strf("%llu MSIs checked of %d sent", (unsigned long long)bench.msis_checked, 48 * NUM_PORTS));
  msg_finish(sim, bench, {1, 2, 3});
}

static RegisterTest reg_msi_multi("msi_multi", msi_multi);

// INTX VIRTUAL WIRES

static void intx(Sim &sim) {
  MsgBench bench(sim);
  msg_setup(sim, bench);
  const int f = 1, direct = 2;
  SwitchedPort below(sim, f);
  below.enumerate();
  sim.mem->set_latency(100, 200);

  // two endpoints below the switch share pin B of the port
  auto step = [&](int device, int pin, bool level, const char *what) {
    below.intx(device, pin, level);
    sim.step(SETTLE);
    sim.check(bench.intx(f) == below.level(), strf("%s: port %d o_intx %x, expected %x", what, f, bench.intx(f), below.level()));
  };
  step(0, 1, true, "device 0 asserts INTB");
  step(1, 0, true, "device 1 asserts INTA, also pin B above the switch");
  step(0, 1, false, "device 0 deasserts INTB");
  step(1, 0, false, "device 1 deasserts INTA");
  step(1, 3, true, "device 1 asserts INTD, pin A above the switch");
  step(0, 2, true, "device 0 asserts INTC");
  step(1, 3, false, "device 1 deasserts INTD");
  step(0, 2, false, "device 0 deasserts INTC");

  // a message behind a write acts after the write's B; a repeated Assert
  // does not count
  Endpoint &ep = *sim.eps[direct];
  for (int pin = 0; pin < 4; pin++) {
    ep.dma_write(host_pcie(direct, 0x1000 * uint64_t(pin)), random_bytes(sim, 128));
    ep.send_message(uint8_t(MSG_ASSERT_INTA + pin));
  }
  ep.send_message(MSG_ASSERT_INTA + 2);
  bench.wait_intx(direct, 0xF, SETTLE, "four pins asserted");
  ep.send_message(MSG_DEASSERT_INTA + 2);
  bench.wait_intx(direct, 0xB, SETTLE, "pin C deasserted once after two Asserts");
  ep.send_message(MSG_DEASSERT_INTA);
  bench.wait_intx(direct, 0xA, SETTLE, "pin A deasserted");
  sim.check(bench.intx(0) == 0 && bench.intx(3) == 0, "o_intx of ports without messages");

  // link loss drops the wires of the link
  wait_dma_idle(sim, 20000);
  sim.macs[direct]->drop_link(400);
  bench.wire_drop(direct);
  bench.wait_intx(direct, 0, 200, "link lost");
  sim.run_until([&] { return sim.macs[direct]->up(); }, 20000, "link back up");
  wait_link_active(sim, direct, 20000);
  sim.run_until([&] { return block_dl_active(sim, direct); }, 20000, "block in DL_Active");
  sim.step(SETTLE);
  sim.check(bench.intx(direct) == 0, strf("port %d: o_intx %x after the link returned", direct, bench.intx(direct)));
  ep.send_message(MSG_ASSERT_INTA + 1);
  bench.wait_intx(direct, 0x2, SETTLE, "Assert after the link returned");

  // containment by software drops the wires; Interrupt Disable keeps the
  // port's own INTA out of pin A
  below.intx(0, 0, true);
  bench.wait_intx(f, below.level(), SETTLE, "device 0 asserts INTA");
  DpcModel dpc(sim);
  dpc.set_ctl(f, TDY_RC_DPC_TRIGGER_FATAL);
  dpc.sw_trigger(f);
  sim.ref->contained[f] = true;
  bench.wire_drop(f);
  below.link_lost();
  bench.wait_intx(f, 0, 200, "containment");
  dpc.wait_not_busy(f, 20000);
  sim.check(dpc.release(f), "containment BUSY at the release");
  sim.ref->contained[f] = false;
  sim.run_until([&] { return sim.macs[f]->up(); }, 20000, "link back up after the release");
  wait_link_active(sim, f, 20000);
  sim.run_until([&] { return block_dl_active(sim, f); }, 20000, "block in DL_Active after the release");
  sim.step(SETTLE);
  sim.check(bench.intx(f) == 0, strf("port %d: o_intx %x after the release", f, bench.intx(f)));
  step(1, 2, true, "device 1 asserts INTC after the release");
  step(1, 2, false, "device 1 deasserts INTC");
  sim.check(bench.intx(direct) == 0x2, "port with no containment kept its wire");
  msg_finish(sim, bench, {0, 3});
}

static RegisterTest reg_intx("intx", intx);

// PME STATUS AND PME_TURN_OFF

static uint32_t root_status(Sim &sim, int port) {
  return cfg_read(sim, sim.ref->root_bus, port, 0, TDY_RC_CFG_ROOT_STATUS).data;
}

static void clear_pme_status(Sim &sim, int port) {
  cfg_write(sim, sim.ref->root_bus, port, 0, TDY_RC_CFG_ROOT_STATUS, TDY_RC_CFG_ROOT_STATUS_PME_STATUS, 0x4);
}

static uint32_t pm_ctl(Sim &sim, int port) { return sim.apb->read(port_reg_addr(port, TDY_RC_PORT_PM_CTL)); }

static void pme(Sim &sim) {
  MsgBench bench(sim);
  msg_setup(sim, bench);
  sim.tick_period = MSG_FAST_TICK;
  const int p = 1;
  Endpoint &ep = *sim.eps[p];
  uint16_t own = ep.dma_requester_id(DmaAttr());

  // PME Status, PME Pending and the stored requester
  auto expect_status = [&](uint32_t expected, const char *what) {
    uint32_t seen = root_status(sim, p);
    sim.check(seen == expected, strf("%s: Root Status %08x, expected %08x", what, seen, expected));
  };
  const uint32_t status = TDY_RC_CFG_ROOT_STATUS_PME_STATUS, pending = TDY_RC_CFG_ROOT_STATUS_PME_PENDING;
  expect_status(0, "after reset");
  ep.send_message(MSG_PM_PME, own | 1);
  sim.step(SETTLE);
  expect_status(status | own | 1, "first PM_PME");
  ep.send_message(MSG_PM_PME, own | 2);
  sim.step(SETTLE);
  expect_status(status | pending | own | 1, "second PM_PME while PME Status is set");
  ep.send_message(MSG_PM_PME, own | 3);
  sim.step(SETTLE);
  expect_status(status | pending | own | 1, "third PM_PME while PME Pending is set, dropped");
  clear_pme_status(sim, p);
  expect_status(status | own | 2, "PME Status cleared with one pending");
  clear_pme_status(sim, p);
  uint32_t cleared = root_status(sim, p);
  sim.check((cleared & (status | pending)) == 0, strf("PME Status cleared: Root Status %08x", cleared));

  // PM_PME behind a write acts after the write's B
  sim.mem->set_latency(1500, 1500);
  ep.dma_write(host_pcie(p, 0x2000), random_bytes(sim, 128));
  ep.send_message(MSG_PM_PME, own | 4);
  sim.run_until([&] { return sim.mem->writes_outstanding(p) > 0; }, SETTLE, "data write on AXI");
  sim.step(200);
  uint32_t early = root_status(sim, p);
  sim.check(!(early & status), strf("PM_PME acted before the write ahead of it had its B: Root Status %08x", early));
  wait_dma_idle(sim, 20000);
  sim.step(200);
  expect_status(status | own | 4, "PM_PME behind a write");
  clear_pme_status(sim, p);
  sim.mem->set_latency(20, 200);

  // PME_Turn_Off answered by PME_TO_Ack
  const uint32_t limit_us = 500;
  sim.apb->write(port_reg_addr(p, TDY_RC_PORT_PM_TO_LIMIT), limit_us);
  auto turn_offs = [&] {
    size_t n = 0;
    for (const Tlp &t : bench.received[p])
      if (message_code(t) == MSG_PME_TURN_OFF) {
        n++;
        sim.check(t.fmt == 1 && t.type == 0x13 && t.length == 0 && t.tag == 0 &&
                      t.requester_id == (uint16_t(sim.ref->root_bus) << 8 | uint16_t(p << 3)),
                  strf("PME_Turn_Off fields: %s", t.str().c_str()));
      }
    return n;
  };
  size_t before = bench.received[p].size();
  sim.apb->write(port_reg_addr(p, TDY_RC_PORT_PM_CTL), TDY_RC_PORT_PM_CTL_TURN_OFF_MASK);
  sim.run_until([&] { return bench.received[p].size() > before && turn_offs() == 1; }, SETTLE, "PME_Turn_Off at the endpoint");
  ep.send_message(MSG_PME_TO_ACK);
  uint64_t acked = sim.cycle;
  uint32_t ctl = 0;
  while (!((ctl = pm_ctl(sim, p)) & TDY_RC_PORT_PM_CTL_TO_ACK_MASK) && sim.cycle - acked < SETTLE) sim.step(8);
  sim.check(ctl & TDY_RC_PORT_PM_CTL_TO_ACK_MASK, strf("PME_TO_Ack not recorded: PM_CTL %08x", ctl));
  sim.step(uint64_t(limit_us + 50) * MSG_FAST_TICK);
  ctl = pm_ctl(sim, p);
  sim.check((ctl & (TDY_RC_PORT_PM_CTL_TO_TIMEOUT_MASK | TDY_RC_PORT_PM_CTL_TURN_OFF_BUSY_MASK)) == 0 &&
                (ctl & TDY_RC_PORT_PM_CTL_TO_ACK_MASK),
            strf("after the acknowledge: PM_CTL %08x, expected TO_ACK only", ctl));
  sim.apb->write(port_reg_addr(p, TDY_RC_PORT_PM_CTL), TDY_RC_PORT_PM_CTL_TO_ACK_MASK | TDY_RC_PORT_PM_CTL_TO_TIMEOUT_MASK);
  ctl = pm_ctl(sim, p);
  sim.check(ctl == 0, strf("TO_ACK and TO_TIMEOUT cleared: PM_CTL %08x", ctl));

  // no acknowledge: TO_TIMEOUT once PM_TO_LIMIT ticks have passed
  sim.apb->write(port_reg_addr(p, TDY_RC_PORT_PM_CTL), TDY_RC_PORT_PM_CTL_TURN_OFF_MASK);
  uint64_t started = sim.cycle;
  while (!((ctl = pm_ctl(sim, p)) & TDY_RC_PORT_PM_CTL_TO_TIMEOUT_MASK) &&
         sim.cycle - started < uint64_t(limit_us + 10) * MSG_FAST_TICK + SETTLE)
    sim.step(4);
  uint64_t waited = sim.cycle - started;
  sim.note(strf("TO_TIMEOUT %llu cycles after TURN_OFF, limit %u ticks of %d cycles", (unsigned long long)waited, limit_us,
                MSG_FAST_TICK));
  sim.check(ctl & TDY_RC_PORT_PM_CTL_TO_TIMEOUT_MASK, strf("no TO_TIMEOUT: PM_CTL %08x", ctl));
  sim.check(waited + 2 * MSG_FAST_TICK >= uint64_t(limit_us) * MSG_FAST_TICK, "TO_TIMEOUT before PM_TO_LIMIT");
  sim.check(waited <= uint64_t(limit_us + 2) * MSG_FAST_TICK + 64, "TO_TIMEOUT late");
  sim.check(!(ctl & TDY_RC_PORT_PM_CTL_TO_ACK_MASK), "TO_ACK without an acknowledge");
  sim.check(turn_offs() == 2, strf("%zu PME_Turn_Off messages, expected 2", turn_offs()));
  sim.apb->write(port_reg_addr(p, TDY_RC_PORT_PM_CTL), TDY_RC_PORT_PM_CTL_TO_TIMEOUT_MASK);
  ctl = pm_ctl(sim, p);
  sim.check(ctl == 0, strf("TO_TIMEOUT cleared: PM_CTL %08x", ctl));
  msg_finish(sim, bench, {0, 1, 2, 3});
}

static RegisterTest reg_pme("pme", pme);

// ROOT PORT INTERRUPT

enum class RootEvent { PME, ERROR, CONTAINMENT, HOTPLUG };

static const char *event_name(RootEvent event) {
  switch (event) {
    case RootEvent::PME:
      return "PME";
    case RootEvent::ERROR:
      return "error";
    case RootEvent::CONTAINMENT:
      return "containment";
    default:
      return "hot-plug";
  }
}

static void root_irq(Sim &sim) {
  MsgBench bench(sim);
  msg_setup(sim, bench);
  const int p = 3;
  Endpoint &ep = *sim.eps[p];
  uint8_t bus = sim.ref->root_bus;
  DpcModel dpc(sim);
  bench.root_msi_setup(p, 0x5A31);

  // enables of every source
  cfg_write(sim, bus, p, 0, CFG_ROOT_CONTROL, ROOT_PME_INT_ENABLE, 0x1);
  sim.apb->write(port_reg_addr(p, TDY_RC_PORT_ROOT_ERR_CMD), TDY_RC_PORT_ROOT_ERR_CMD_COR_EN_MASK);
  if (sim.full_build) cfg_write(sim, bus, p, 0, CFG_SLOT, SLOT_PDC_ENABLE | SLOT_HP_INT_ENABLE, 0x3);

  auto raise = [&](RootEvent event) {
    switch (event) {
      case RootEvent::PME:
        ep.send_message(MSG_PM_PME);
        break;
      case RootEvent::ERROR:
        ep.send_message(MSG_ERR_COR);
        break;
      case RootEvent::CONTAINMENT:
        dpc.set_ctl(p, TDY_RC_DPC_TRIGGER_FATAL, false, true);
        dpc.sw_trigger(p);
        sim.ref->contained[p] = true;
        break;
      case RootEvent::HOTPLUG:
        sim.macs[p]->slot_present = false;
        break;
    }
  };
  auto clear = [&](RootEvent event) {
    switch (event) {
      case RootEvent::PME:
        clear_pme_status(sim, p);
        break;
      case RootEvent::ERROR:
        sim.apb->write(port_reg_addr(p, TDY_RC_PORT_ROOT_ERR_STATUS), TDY_RC_ROOT_COR_RCVD | TDY_RC_ROOT_MULTI_COR_RCVD);
        break;
      case RootEvent::CONTAINMENT:
        dpc.wait_not_busy(p, 20000);
        sim.check(dpc.release(p), "containment BUSY at the release");
        sim.ref->contained[p] = false;
        sim.run_until([&] { return sim.macs[p]->up(); }, 20000, "link back up after the release");
        wait_link_active(sim, p, 20000);
        sim.run_until([&] { return block_dl_active(sim, p); }, 20000, "block in DL_Active after the release");
        break;
      case RootEvent::HOTPLUG:
        sim.macs[p]->slot_present = true;
        sim.step(100);
        cfg_write(sim, bus, p, 0, CFG_SLOT, SLOT_PDC, 0x8 | 0x4);
        break;
    }
  };
  auto quiet = [&](const std::string &what) {
    uint64_t seen = bench.root_aws;
    sim.step(SETTLE);
    sim.check(bench.root_aws == seen, strf("%s: root port MSI written", what.c_str()));
  };

  std::vector<RootEvent> events = {RootEvent::PME, RootEvent::ERROR, RootEvent::CONTAINMENT};
  if (sim.full_build) events.push_back(RootEvent::HOTPLUG);

  // MSI Enable set: one MSI per rise, held while masked and sent at unmask
  bench.root_msi_enable(p, true);
  quiet("MSI Enable set with no event");
  for (RootEvent event : events) {
    std::string name = event_name(event);
    bench.expect_root_msi(p);
    raise(event);
    bench.wait_root_msi(p, SETTLE, name + " event, unmasked");
    clear(event);
    quiet(name + " event cleared");

    bench.root_msi_mask(p, true);
    raise(event);
    quiet(name + " event while masked");
    sim.check(bench.root_msi_pending(p), name + " event while masked: Pending bit clear");
    bench.expect_root_msi(p);
    bench.root_msi_mask(p, false);
    bench.wait_root_msi(p, SETTLE, name + " event, MSI sent at unmask");
    sim.check(!bench.root_msi_pending(p), name + " event: Pending bit set after the MSI was sent");
    clear(event);
    quiet(name + " event cleared after unmask");
  }

  // MSI Enable clear: the port's own INTA on pin A, gated by Interrupt Disable
  bench.root_msi_enable(p, false);
  bench.allow_own_inta(p, true);
  auto int_status = [&] { return cfg_read(sim, bus, p, 0, CFG_COMMAND).data & STATUS_INTX; };
  for (RootEvent event : events) {
    std::string name = event_name(event);
    raise(event);
    bench.wait_intx(p, 0x1, SETTLE, name + " event with MSI off");
    sim.check(int_status(), name + " event with MSI off: Interrupt Status clear");
    cfg_write(sim, bus, p, 0, CFG_COMMAND, 0x6 | COMMAND_INTX_DISABLE, 0x3);
    bench.wait_intx(p, 0x0, 200, name + " event with Interrupt Disable set");
    sim.check(int_status(), name + " event with Interrupt Disable: Interrupt Status clear");
    cfg_write(sim, bus, p, 0, CFG_COMMAND, 0x6, 0x3);
    bench.wait_intx(p, 0x1, 200, name + " event with Interrupt Disable cleared");
    clear(event);
    bench.wait_intx(p, 0x0, SETTLE, name + " event cleared with MSI off");
    sim.check(!int_status(), name + " event cleared: Interrupt Status set");
  }
  sim.check(bench.root_msis_checked == 2 * events.size(),
            strf("%llu root port MSIs, expected %zu", (unsigned long long)bench.root_msis_checked, 2 * events.size()));
  msg_finish(sim, bench, {0, 1, 2});
}

static RegisterTest reg_root_irq("root_irq", root_irq);

}  // namespace tdy
