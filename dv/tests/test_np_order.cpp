#include "tb.h"
#include "tdy_rc_regs.h"

namespace tdy {

constexpr uint8_t ORDER_ID = 5;
constexpr int EARLY_WRITES = 41;        // one-byte beats of one burst, one MemWr each
constexpr int LATER_WRITES = 48;        // one-DW bursts whose AW follows the request's
constexpr int POSTED_HEADERS = 2;       // advertised by the endpoint and not returned during the hold
constexpr uint64_t REQUEST_DELAY = 200;
constexpr uint64_t CREDIT_HOLD = 2000;
constexpr uint64_t IO_WINDOW = 0x380000000ull;
constexpr uint32_t IO_BASE = 0x1000;    // port p decodes 4 KB from IO_BASE + 1000h x p
constexpr uint64_t LATER_AREA = 0x800;  // offset of the later writes inside a case's area
constexpr int CONFIG_REG = 0x3C;        // Interrupt Line, not used by the endpoint model

// Later writes that reach the endpoint ahead of the request may only be those
// already in the posted queue when the request joined its own queue, so at
// most one queue of 16.
constexpr int LATER_PASS_LIMIT = 16;

enum class Request { CFG_WRITE, IO_WRITE, MEM_READ, CFG_READ };

static const char *request_name(Request request) {
  switch (request) {
    case Request::CFG_WRITE:
      return "CfgWr0";
    case Request::IO_WRITE:
      return "IOWr";
    case Request::MEM_READ:
      return "MemRd";
    case Request::CFG_READ:
      return "CfgRd0";
  }
  return "?";
}

static TlpKind request_kind(Request request) {
  switch (request) {
    case Request::CFG_WRITE:
      return K_CFG0_WR;
    case Request::IO_WRITE:
      return K_IOWR;
    case Request::MEM_READ:
      return K_MRD;
    case Request::CFG_READ:
      return K_CFG0_RD;
  }
  return K_OTHER;
}

static uint64_t io_address(int port) { return IO_WINDOW + IO_BASE + 0x1000 * uint64_t(port); }

// One bridge I/O window of 4 KB per port behind outbound window 2
static void open_io_window(Sim &sim) {
  Window io;
  io.type = TDY_RC_WIN_TYPE_IO;
  io.base = IO_WINDOW;
  io.size_log2 = 16;
  regs_set_window(sim, 2, io);
  for (int p = 0; p < NUM_PORTS; p++) {
    uint32_t base = IO_BASE + 0x1000 * uint32_t(p);
    cfg_write(sim, 0, p, 0, 0x1C, ((base >> 8) & 0xF0) | (base & 0xF000), 0x3);
    cfg_write(sim, 0, p, 0, 0x30, 0);
    cfg_write(sim, 0, p, 0, 0x04, 0x7, 0x3);
    Bridge &b = sim.ref->bridge[p];
    b.io_base = base;
    b.io_limit = base + 0xFFF;
    b.io_en = true;
  }
}

static std::shared_ptr<AxiTxn> dw_write(Sim &sim, uint64_t addr, uint32_t data) {
  auto txn = axi_write(sim, ORDER_ID, addr, 1, 2, 1.0);
  int lane = int(addr % AXI_BYTES);
  for (int i = 0; i < 4; i++) txn->wdata[0][lane + i] = uint8_t(data >> (8 * i));
  return txn;
}

// Arrival order at the endpoint
struct Arrivals {
  int early = 0, later = 0;
  int early_at_request = -1, later_at_request = -1;
  int requests = 0;
};

static void run_case(Sim &sim, int port, Request request, bool later_writes, int index, std::vector<std::string> &failures) {
  auto expect = [&](bool cond, const std::string &what) {
    if (!cond) failures.push_back(what);
    sim.check(cond, what);
  };
  Endpoint &ep = *sim.eps[port];
  uint64_t area = port_mem_base(port) + 0x10000 * uint64_t(index + 1);
  std::string name = strf("port %d, %s%s", port, request_name(request), later_writes ? " with later writes" : "");

  // every posted credit back at the block, then none returned
  sim.run_until([&] { return sim.cpu->idle() && sim.ref->writes_drained() && ep.tl_out.empty(); }, 40000,
                name + ": quiet before the case");
  sim.step(200);
  sim.check(ep.hdr_alloc[FC_P] == ep.hdr_used[FC_P] + POSTED_HEADERS,
            strf("%s: the block holds %u posted header credits, expected %d", name.c_str(),
                 ep.hdr_alloc[FC_P] - ep.hdr_used[FC_P], POSTED_HEADERS));
  ep.return_credits = false;

  Arrivals seen;
  TlpKind kind = request_kind(request);
  auto prior = ep.on_request;
  ep.on_request = [&, prior](int p, const Tlp &tlp) {
    if (tlp.kind() == K_MWR && tlp.addr >= area && tlp.addr < area + LATER_AREA) seen.early++;
    if (tlp.kind() == K_MWR && tlp.addr >= area + LATER_AREA && tlp.addr < area + 0x10000) seen.later++;
    if (tlp.kind() == kind && seen.requests++ == 0) {
      seen.early_at_request = seen.early;
      seen.later_at_request = seen.later;
    }
    if (prior) prior(p, tlp);
  };

  // one narrow burst, cut into one MemWr per beat
  axi_write(sim, ORDER_ID, area, EARLY_WRITES, 0, 1.0);
  sim.step(REQUEST_DELAY);
  int bus = sim.ref->bridge[port].sec;
  switch (request) {
    case Request::CFG_WRITE:
      dw_write(sim, ecam_addr(sim, bus, 0, 0, CONFIG_REG), 0xA5000000u | uint32_t(index));
      break;
    case Request::IO_WRITE:
      dw_write(sim, io_address(port) + 0x10, 0x5A000000u | uint32_t(index));
      break;
    case Request::MEM_READ:
      axi_read(sim, ORDER_ID, area + 0x400, 1, 6);
      break;
    case Request::CFG_READ:
      axi_read(sim, ORDER_ID, ecam_addr(sim, bus, 0, 0, 0x00), 1, 2);
      break;
  }
  if (later_writes)
    for (int i = 0; i < LATER_WRITES; i++) axi_write(sim, ORDER_ID, area + LATER_AREA + 4 * uint64_t(i), 1, 2, 1.0);

  sim.step(CREDIT_HOLD);
  uint64_t held_at = sim.cycle;
  int early_in_hold = seen.early;
  bool request_in_hold = seen.requests > 0;
  ep.return_credits = true;
  wait_idle(sim, 60000);
  sim.run_until([&] { return sim.ref->writes_drained(); }, 20000, name + ": writes at the endpoint");
  sim.step(100);
  ep.on_request = prior;

  sim.note(strf("%s: %d of %d MemWr through in the hold, request %s at %llu; %d earlier and %d later MemWr ahead of it",
                name.c_str(), early_in_hold, EARLY_WRITES, request_in_hold ? "through" : "held",
                (unsigned long long)held_at, seen.early_at_request, seen.later_at_request));
  sim.check(early_in_hold == POSTED_HEADERS,
            strf("%s: %d MemWr reached the endpoint on %d posted credits", name.c_str(), early_in_hold, POSTED_HEADERS));
  expect(seen.requests == 1, strf("%s: the request reached the endpoint %d times, expected once", name.c_str(), seen.requests));
  if (seen.requests == 0) return;
  expect(seen.early_at_request == EARLY_WRITES,
            strf("%s: reached the endpoint after %d of the %d earlier MemWr TLPs, expected after all of them", name.c_str(),
                 seen.early_at_request, EARLY_WRITES));
  if (later_writes) {
    expect(seen.later_at_request < LATER_PASS_LIMIT,
              strf("%s: %d of %d later MemWr TLPs reached the endpoint ahead of it, expected fewer than %d", name.c_str(),
                   seen.later_at_request, LATER_WRITES, LATER_PASS_LIMIT));
  }
}

// The endpoint grants two posted headers and returns none while a narrow
// burst of 41 one-byte beats waits for them, and a non-posted request of the
// same AXI ID follows 200 cycles later. Reads already wait for every earlier
// write, so they serve as the control.
static void np_write_order(Sim &sim) {
  watchdog(sim, 600000);
  for (auto &ep : sim.eps) {
    ep->finite_credits = true;
    ep->advertise[FC_P] = {POSTED_HEADERS, 64};
  }
  setup_fabric(sim);
  open_io_window(sim);
  sim.ref->check_np_order = true;

  const Request requests[] = {Request::MEM_READ, Request::CFG_READ, Request::CFG_WRITE, Request::IO_WRITE};
  int index = 0;
  std::vector<std::string> failures;
  for (int port : {0, 3}) {
    for (Request request : requests) run_case(sim, port, request, false, index++, failures);
    run_case(sim, port, Request::CFG_WRITE, true, index++, failures);
    run_case(sim, port, Request::IO_WRITE, true, index++, failures);
  }
  wait_idle(sim, 40000);
  for (int p = 0; p < NUM_PORTS; p++) {
    uint32_t unc = regs_unc_status(sim, p);
    sim.check(unc == 0, strf("port %d: UNC_STATUS %08x, expected 0", p, unc));
  }
  if (!failures.empty()) fail(strf("%s (%zu order failures)", failures[0].c_str(), failures.size()));
  const auto &errors = sim.ref->order_errors;
  if (!errors.empty()) fail(strf("reference model: %s (%zu order failures)", errors[0].c_str(), errors.size()));
}

static RegisterTest reg_np_write_order("np_write_order", np_write_order);

}  // namespace tdy
