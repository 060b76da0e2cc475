#include "tb.h"
#include "tdy_rc_regs.h"

namespace tdy {

// A READ AHEAD OF A LATER WRITE THAT WAITS FOR IT
// Port 1 grants two NP headers and returns none until the long read has
// completed. A write whose W beats are held comes first, then a 704-byte read
// that must wait for it and a short probe read (memory, configuration or I/O)
// behind that. The cycle after the first write's B, a second write is issued
// whose W beats the manager gives only once the probe has its R data, so the
// probe must not wait for it.

constexpr int ORDER_PORT = 1;
constexpr uint8_t FIRST_WRITE_ID = 0x21;
constexpr uint8_t LONG_READ_ID = 0x22;
constexpr uint8_t PROBE_ID = 0x23;
constexpr uint8_t LATER_WRITE_ID = 0x24;
constexpr int NP_HEADERS = 2;
constexpr uint64_t TXN_LIMIT = 20000;  // cycles from handshake to response
constexpr int REPEATS = 2;             // rounds of each probe per seed
constexpr uint64_t ORDER_IO_WINDOW = 0x380000000ull;
constexpr uint32_t ORDER_IO_BASE = 0x2000;

enum class Probe { MEM_READ, CFG_READ, IO_READ };

static const char *probe_name(Probe probe) {
  switch (probe) {
    case Probe::MEM_READ:
      return "64-byte MRd";
    case Probe::CFG_READ:
      return "CfgRd0";
    case Probe::IO_READ:
      return "IORd";
  }
  return "?";
}

static TlpKind probe_kind(Probe probe) {
  switch (probe) {
    case Probe::MEM_READ:
      return K_MRD;
    case Probe::CFG_READ:
      return K_CFG0_RD;
    case Probe::IO_READ:
      return K_IORD;
  }
  return K_OTHER;
}

// One bridge I/O window of 4 KB at port 1 behind outbound window 2
static void open_port_io(Sim &sim) {
  Window io;
  io.type = TDY_RC_WIN_TYPE_IO;
  io.base = ORDER_IO_WINDOW;
  io.size_log2 = 16;
  regs_set_window(sim, 2, io);
  cfg_write(sim, 0, ORDER_PORT, 0, 0x1C, ((ORDER_IO_BASE >> 8) & 0xF0) | (ORDER_IO_BASE & 0xF000), 0x3);
  cfg_write(sim, 0, ORDER_PORT, 0, 0x30, 0);
  cfg_write(sim, 0, ORDER_PORT, 0, 0x04, 0x7, 0x3);
  Bridge &b = sim.ref->bridge[ORDER_PORT];
  b.io_base = ORDER_IO_BASE;
  b.io_limit = ORDER_IO_BASE + 0xFFF;
  b.io_en = true;
}

namespace {

// Delays of one round, drawn from the seed
struct Delays {
  uint64_t long_read = 0;   // AR of the long read, after the first AW
  uint64_t probe = 0;       // AR of the probe, after the first AW
  uint64_t first_w = 0;     // first W beat allowed, after the first AW
  uint64_t later_aw = 0;    // AW of the later write, after the first B and one cycle
  uint64_t credits = 0;     // NP credits returned, after the long read's R
};

struct Round {
  Probe probe = Probe::MEM_READ;
  Delays delays;
  uint64_t start = 0;  // first AW handshake
  std::shared_ptr<AxiTxn> first_write, long_read, probe_read, later_write;
  uint64_t first_b = 0, later_submit = 0, long_done = 0, credits_back = 0, probe_done = 0, later_b = 0;
  uint64_t probe_out = 0;      // first cycle of the probe's TLP on the link
  bool window = false;         // later AW taken after the first B while the probe was still in the block
  bool manager_gave_up = false;
};

}  // namespace

static bool txn_done(const std::shared_ptr<AxiTxn> &txn) {
  if (!txn) return false;
  return txn->write ? !txn->resp.empty() : txn->rdata.size() == size_t(txn->len) + 1;
}

static std::string txn_state(const Sim &sim, const char *name, const std::shared_ptr<AxiTxn> &txn) {
  if (!txn) return strf("%s not issued", name);
  if (txn_done(txn)) return strf("%s answered", name);
  if (!txn->issue_cycle) return strf("%s not yet taken", name);
  return strf("%s waiting %llu cycles", name, (unsigned long long)(sim.cycle - txn->issue_cycle));
}

static void run_round(Sim &sim, Round &round, int index, std::function<void()> &tick, std::vector<std::string> &failures) {
  Endpoint &ep = *sim.eps[ORDER_PORT];
  MacPort &mac = *sim.macs[ORDER_PORT];
  uint64_t area = port_mem_base(ORDER_PORT) + 0x10000 * uint64_t(index + 1);
  std::string name = strf("round %d, %s", index, probe_name(round.probe));

  // every NP credit back at the block, then none returned
  sim.run_until([&] { return sim.cpu->idle() && sim.ref->writes_drained() && ep.tl_out.empty(); }, 40000,
                name + ": quiet before the round");
  sim.run_until([&] { return ep.hdr_alloc[FC_NP] == ep.hdr_used[FC_NP] + NP_HEADERS; }, 4000,
                name + ": NP credits back before the round");
  sim.step(200);
  ep.hold_np_credits = true;

  Delays &d = round.delays;
  d.long_read = sim.rand_range(24, 36);
  d.probe = d.long_read + sim.rand_range(10, 22);
  d.first_w = d.probe + sim.rand_range(1, 30);
  d.later_aw = sim.rand_range(0, 3) ? 0 : sim.rand_range(1, 4);
  d.credits = sim.rand_range(20, 300);

  TlpKind kind = probe_kind(round.probe);
  auto prior_tx = mac.on_tx;
  mac.on_tx = [&, prior_tx](int port, const Packet &packet, uint64_t cycle) {
    if (!packet.dllp && !packet.err && !round.probe_out && packet.bytes.size() > 8) {
      Tlp tlp = Tlp::unpack(Bytes(packet.bytes.begin() + 4, packet.bytes.end() - 4), false);
      if (tlp.kind() == kind && (kind != K_MRD || tlp.length == 16)) round.probe_out = cycle;
    }
    if (prior_tx) prior_tx(port, packet, cycle);
  };

  // first write, W beats held
  round.first_write = axi_write(sim, FIRST_WRITE_ID, area, 4, 6, 1.0);
  round.first_write->w_hold = [&] { return !round.start || sim.cycle < round.start + d.first_w; };
  round.first_write->done = [&](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) {
    round.first_b = sim.cycle;
  };
  sim.run_until([&] { return round.first_write->issue_cycle != 0; }, 1000, name + ": first AW");
  round.start = round.first_write->issue_cycle;

  int bus = sim.ref->bridge[ORDER_PORT].sec;
  tick = [&, area, bus] {
    uint64_t at = sim.cycle - round.start;

    // reads
    if (!round.long_read && at >= d.long_read) {
      round.long_read = axi_read(sim, LONG_READ_ID, area + 0x1000, 11, 6);
      round.long_read->done = [&](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) {
        round.long_done = sim.cycle;
      };
    }
    if (!round.probe_read && at >= d.probe) {
      switch (round.probe) {
        case Probe::MEM_READ:
          round.probe_read = axi_read(sim, PROBE_ID, area + 0x1800, 1, 6);
          break;
        case Probe::CFG_READ:
          round.probe_read = axi_read(sim, PROBE_ID, ecam_addr(sim, bus, 0, 0, 0x00), 1, 2);
          break;
        case Probe::IO_READ:
          round.probe_read = axi_read(sim, PROBE_ID, ORDER_IO_WINDOW + ORDER_IO_BASE + 0x10, 1, 2);
          break;
      }
      round.probe_read->done = [&](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) {
        round.probe_done = sim.cycle;
      };
    }

    // later write on the first B, its W beats after the probe's R
    if (round.first_b && !round.later_write && sim.cycle >= round.first_b + d.later_aw) {
      round.later_write = axi_write(sim, LATER_WRITE_ID, area + 0x400, 4, 6, 1.0);
      round.later_submit = sim.cycle;
      round.later_write->w_hold = [&] { return !round.manager_gave_up && !txn_done(round.probe_read); };
      round.later_write->done = [&](const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &) {
        round.later_b = sim.cycle;
      };
    }
    if (round.later_write && round.later_write->issue_cycle == sim.cycle)
      round.window = round.first_b && !round.probe_out && !txn_done(round.probe_read);

    // NP credits back once the long read has completed
    if (round.long_done && !round.credits_back && sim.cycle >= round.long_done + d.credits) {
      ep.hold_np_credits = false;
      round.credits_back = sim.cycle;
    }
  };

  // every transaction answered, or one over its limit
  const std::pair<const char *, std::shared_ptr<AxiTxn> *> txns[] = {
      {"first write", &round.first_write}, {"long read", &round.long_read},
      {"probe", &round.probe_read}, {"later write", &round.later_write}};
  std::string stuck;
  while (stuck.empty()) {
    bool all = true;
    for (auto &t : txns) all = all && txn_done(*t.second);
    if (all) break;
    sim.step();
    for (auto &t : txns) {
      const std::shared_ptr<AxiTxn> &txn = *t.second;
      uint64_t since = !txn ? 0 : txn->issue_cycle ? txn->issue_cycle : round.start;
      if (txn && !txn_done(txn) && sim.cycle - since > TXN_LIMIT)
        stuck = strf("%s (ID %02x) not answered %llu cycles after its handshake", t.first, txn->id,
                     (unsigned long long)TXN_LIMIT);
    }
    if (!round.probe_read && sim.cycle - round.start > TXN_LIMIT) stuck = "probe never submitted";
  }

  if (!stuck.empty()) {
    std::string error = strf(
        "%s: %s; probe TLP %s, NP credits returned at %llu, first B at %llu, later AW at %llu; %s, %s, %s, %s", name.c_str(),
        stuck.c_str(), round.probe_out ? strf("on the link at %llu", (unsigned long long)round.probe_out).c_str() : "never sent",
        (unsigned long long)round.credits_back, (unsigned long long)round.first_b,
        (unsigned long long)(round.later_write ? round.later_write->issue_cycle : 0),
        txn_state(sim, "first write", round.first_write).c_str(), txn_state(sim, "long read", round.long_read).c_str(),
        txn_state(sim, "probe", round.probe_read).c_str(), txn_state(sim, "later write", round.later_write).c_str());
    failures.push_back(error);
    sim.check(false, error);

    // The manager gives up and sends the later write's W beats, so the round
    // can drain and the next one start.
    round.manager_gave_up = true;
    ep.hold_np_credits = false;
    sim.run_until([&] {
      for (auto &t : txns)
        if (!txn_done(*t.second)) return false;
      return true;
    }, 4 * TXN_LIMIT, name + ": drain after the later write's W beats were released");
  }

  sim.run_until([&] { return sim.ref->writes_drained() && ep.tl_out.empty(); }, 20000, name + ": writes at the endpoint");
  sim.step(100);
  tick = nullptr;
  mac.on_tx = prior_tx;

  sim.note(strf("%s: delays long %llu probe %llu W %llu AW +%llu credits +%llu; first AW %llu, B %llu, later AW %llu, "
                "probe TLP %llu, R %llu, later B %llu, window %s",
                name.c_str(), (unsigned long long)d.long_read, (unsigned long long)d.probe, (unsigned long long)d.first_w,
                (unsigned long long)d.later_aw, (unsigned long long)d.credits, (unsigned long long)round.start,
                (unsigned long long)round.first_b, (unsigned long long)round.later_write->issue_cycle,
                (unsigned long long)round.probe_out, (unsigned long long)round.probe_done,
                (unsigned long long)round.later_b, round.window ? "hit" : "missed"));

  auto expect = [&](bool cond, const std::string &what) {
    if (cond) return;
    failures.push_back(name + ": " + what);
    sim.check(false, name + ": " + what);
  };
  expect(round.probe_out != 0, "the probe's TLP never reached the link");
}

// The rounds cycle through the three probes, REPEATS times each, with delays
// from the seed. The count of rounds that hit the window is printed.
static void rd_later_write(Sim &sim) {
  watchdog(sim, 2000000);
  Endpoint &ep = *sim.eps[ORDER_PORT];
  ep.finite_credits = true;
  ep.advertise[FC_NP] = {NP_HEADERS, 16};
  setup_fabric(sim);
  open_port_io(sim);
  sim.ref->check_np_order = true;
  sim.cpu->valid_gap = 0;

  std::function<void()> tick;
  sim.monitors.push_back([&tick] {
    if (tick) tick();
  });

  const Probe probes[] = {Probe::MEM_READ, Probe::CFG_READ, Probe::IO_READ};
  std::vector<std::string> failures;
  std::vector<Round> rounds(REPEATS * 3);
  int index = 0, hits = 0, hit_failures = 0;
  for (int repeat = 0; repeat < REPEATS; repeat++)
    for (Probe probe : probes) {
      Round &round = rounds[index];
      round.probe = probe;
      size_t before = failures.size();
      run_round(sim, round, index++, tick, failures);
      if (round.window) {
        hits++;
        if (failures.size() > before) hit_failures++;
      }
    }
  sim.monitors.pop_back();
  wait_idle(sim, 40000);

  printf("rd_later_write: window hit in %d of %d rounds, %d of them failed; %zu round failures in all\n", hits, index,
         hit_failures, failures.size());
  if (!failures.empty()) fail(strf("%s (%zu failures)", failures[0].c_str(), failures.size()));
  const auto &errors = sim.ref->order_errors;
  if (!errors.empty()) fail(strf("reference model: %s (%zu order failures)", errors[0].c_str(), errors.size()));
}

static RegisterTest reg_rd_later_write("rd_later_write", rd_later_write);

}  // namespace tdy
