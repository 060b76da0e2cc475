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

// CONFIGURATION AND I/O WRITES AMONG POSTED WRITES OF OTHER IDS
// The order against posted writes is kept per port, whatever the AXI IDs.
// In the first case every earlier write has another ID than the request and
// waits for credits, and later writes of more IDs follow each request. In the
// second nothing earlier waits, and later writes that fill the posted queue
// must not hold the request.

constexpr uint8_t MIXED_EARLY_ID = 1;
constexpr uint8_t MIXED_CFG_ID = 7;
constexpr uint8_t MIXED_IO_ID = 8;
constexpr uint8_t MIXED_OTHER_PORT_ID = 2;
constexpr int MIXED_MIDDLE = 8;   // one-DW writes between the two requests
constexpr int MIXED_LATER = 8;    // one-DW writes after the second request
constexpr int MIXED_FLOOD = 40;   // bursts of 64 bytes behind an unheld request
constexpr uint64_t MIXED_MIDDLE_AREA = 0x800;
constexpr uint64_t MIXED_LATER_AREA = 0xC00;

static std::shared_ptr<AxiTxn> dw_write_id(Sim &sim, uint8_t id, uint64_t addr, uint32_t data) {
  auto txn = axi_write(sim, id, addr, 1, 2, 1.0);
  int lane = int(addr % AXI_BYTES);
  for (int i = 0; i < 4; i++) txn->wdata[0][lane + i] = uint8_t(data >> (8 * i));
  return txn;
}

namespace {

// MemWr arrivals at the endpoint by group, and the counts at each request
struct MixedArrivals {
  int early = 0, middle = 0, later = 0;
  int cfg = 0, io = 0;
  int early_at_cfg = -1, middle_at_cfg = -1, later_at_cfg = -1;
  int early_at_io = -1, middle_at_io = -1, later_at_io = -1;
  uint64_t cfg_cycle = 0, io_cycle = 0;
};

}  // namespace

static void quiet_port(Sim &sim, Endpoint &ep, const std::string &name) {
  sim.run_until([&] { return sim.cpu->idle() && sim.ref->writes_drained() && ep.tl_out.empty(); }, 40000,
                name + ": quiet before the case");
  sim.step(200);
  sim.check(ep.hdr_alloc[FC_P] == ep.hdr_used[FC_P] + POSTED_HEADERS,
            strf("%s: the block holds %u posted header credits, expected %d", name.c_str(),
                 ep.hdr_alloc[FC_P] - ep.hdr_used[FC_P], POSTED_HEADERS));
}

static void mixed_case(Sim &sim, int port, int index, std::vector<std::string> &failures) {
  auto expect = [&](bool cond, const std::string &what) {
    if (!cond) failures.push_back(what);
    sim.check(cond, what);
  };
  Endpoint &ep = *sim.eps[port];
  int other = port ^ 1;
  uint64_t area = port_mem_base(port) + 0x10000 * uint64_t(index + 1);
  uint64_t other_area = port_mem_base(other) + 0x10000 * uint64_t(index + 1);
  std::string name = strf("port %d, mixed IDs", port);
  quiet_port(sim, ep, name);
  ep.return_credits = false;

  MixedArrivals seen;
  auto prior = ep.on_request;
  ep.on_request = [&, prior](int p, const Tlp &tlp) {
    if (tlp.kind() == K_MWR && tlp.addr >= area && tlp.addr < area + MIXED_MIDDLE_AREA) seen.early++;
    if (tlp.kind() == K_MWR && tlp.addr >= area + MIXED_MIDDLE_AREA && tlp.addr < area + MIXED_LATER_AREA) seen.middle++;
    if (tlp.kind() == K_MWR && tlp.addr >= area + MIXED_LATER_AREA && tlp.addr < area + 0x10000) seen.later++;
    if (tlp.kind() == K_CFG0_WR && seen.cfg++ == 0) {
      seen.early_at_cfg = seen.early;
      seen.middle_at_cfg = seen.middle;
      seen.later_at_cfg = seen.later;
      seen.cfg_cycle = sim.cycle;
    }
    if (tlp.kind() == K_IOWR && seen.io++ == 0) {
      seen.early_at_io = seen.early;
      seen.middle_at_io = seen.middle;
      seen.later_at_io = seen.later;
      seen.io_cycle = sim.cycle;
    }
    if (prior) prior(p, tlp);
  };

  // earlier writes of one ID, a CfgWr0 of another, middle writes of three
  // more IDs and writes to the neighbour port, an IOWr, later writes
  axi_write(sim, MIXED_EARLY_ID, area, EARLY_WRITES, 0, 1.0);
  sim.step(REQUEST_DELAY);
  int bus = sim.ref->bridge[port].sec;
  dw_write_id(sim, MIXED_CFG_ID, ecam_addr(sim, bus, 0, 0, CONFIG_REG), 0xC3000000u | uint32_t(index));
  for (int i = 0; i < MIXED_MIDDLE; i++) {
    dw_write_id(sim, uint8_t(3 + i % 3), area + MIXED_MIDDLE_AREA + 4 * uint64_t(i), 0x11110000u | uint32_t(i));
    if (i % 2) dw_write_id(sim, MIXED_OTHER_PORT_ID, other_area + 4 * uint64_t(i), 0x22220000u | uint32_t(i));
  }
  dw_write_id(sim, MIXED_IO_ID, io_address(port) + 0x14, 0x3C000000u | uint32_t(index));
  for (int i = 0; i < MIXED_LATER; i++)
    dw_write_id(sim, uint8_t(MIXED_EARLY_ID + i % 2), area + MIXED_LATER_AREA + 4 * uint64_t(i), 0x44440000u | uint32_t(i));

  sim.step(CREDIT_HOLD);
  int early_in_hold = seen.early;
  int requests_in_hold = seen.cfg + seen.io;
  ep.return_credits = true;
  wait_idle(sim, 60000);
  sim.run_until([&] { return sim.ref->writes_drained(); }, 20000, name + ": writes at the endpoint");
  sim.step(100);
  ep.on_request = prior;

  sim.note(strf("%s: %d of %d earlier MemWr and %d requests through in the hold; CfgWr0 after %d earlier, %d middle and %d "
                "later MemWr, IOWr after %d, %d and %d",
                name.c_str(), early_in_hold, EARLY_WRITES, requests_in_hold, seen.early_at_cfg, seen.middle_at_cfg,
                seen.later_at_cfg, seen.early_at_io, seen.middle_at_io, seen.later_at_io));
  sim.check(early_in_hold == POSTED_HEADERS,
            strf("%s: %d MemWr reached the endpoint on %d posted credits", name.c_str(), early_in_hold, POSTED_HEADERS));
  expect(requests_in_hold == 0,
         strf("%s: %d configuration or I/O writes reached the endpoint while earlier MemWr of other IDs waited for credits",
              name.c_str(), requests_in_hold));
  expect(seen.cfg == 1, strf("%s: CfgWr0 reached the endpoint %d times, expected once", name.c_str(), seen.cfg));
  expect(seen.io == 1, strf("%s: IOWr reached the endpoint %d times, expected once", name.c_str(), seen.io));
  if (seen.cfg)
    expect(seen.early_at_cfg == EARLY_WRITES,
           strf("%s: CfgWr0 (ID %d) reached the endpoint after %d of the %d earlier MemWr of ID %d, expected after all of them",
                name.c_str(), MIXED_CFG_ID, seen.early_at_cfg, EARLY_WRITES, MIXED_EARLY_ID));
  if (seen.io)
    expect(seen.early_at_io == EARLY_WRITES && seen.middle_at_io == MIXED_MIDDLE,
           strf("%s: IOWr (ID %d) reached the endpoint after %d of %d earlier MemWr of ID %d and %d of %d of IDs 3 to 5, "
                "expected after all of them",
                name.c_str(), MIXED_IO_ID, seen.early_at_io, EARLY_WRITES, MIXED_EARLY_ID, seen.middle_at_io, MIXED_MIDDLE));
}

// Nothing earlier waits at the port. The request goes out on its own credit
// while 40 later bursts of four IDs wait for posted credits behind it.
static void unheld_case(Sim &sim, int port, int index, bool io, std::vector<std::string> &failures) {
  Endpoint &ep = *sim.eps[port];
  uint64_t area = port_mem_base(port) + 0x10000 * uint64_t(index + 1);
  std::string name = strf("port %d, %s ahead of later writes", port, io ? "IOWr" : "CfgWr0");
  quiet_port(sim, ep, name);
  ep.return_credits = false;

  int later = 0, later_at_request = -1;
  uint64_t request_cycle = 0;
  TlpKind kind = io ? K_IOWR : K_CFG0_WR;
  auto prior = ep.on_request;
  ep.on_request = [&, prior](int p, const Tlp &tlp) {
    if (tlp.kind() == K_MWR && tlp.addr >= area && tlp.addr < area + 0x10000) later++;
    if (tlp.kind() == kind && !request_cycle) {
      request_cycle = sim.cycle;
      later_at_request = later;
    }
    if (prior) prior(p, tlp);
  };

  uint64_t start = sim.cycle;
  int bus = sim.ref->bridge[port].sec;
  if (io)
    dw_write_id(sim, MIXED_IO_ID, io_address(port) + 0x18, 0x5A5A0000u | uint32_t(index));
  else
    dw_write_id(sim, MIXED_CFG_ID, ecam_addr(sim, bus, 0, 0, CONFIG_REG), 0x5A000000u | uint32_t(index));
  for (int i = 0; i < MIXED_FLOOD; i++) axi_write(sim, uint8_t(1 + i % 4), area + 0x40 * uint64_t(i), 1, 6, 1.0);
  sim.step(CREDIT_HOLD);
  bool in_hold = request_cycle != 0;
  ep.return_credits = true;
  wait_idle(sim, 60000);
  sim.run_until([&] { return sim.ref->writes_drained(); }, 20000, name + ": writes at the endpoint");
  sim.step(100);
  ep.on_request = prior;
  sim.note(strf("%s: request at the endpoint %s (%llu cycles), %d later MemWr ahead of it", name.c_str(),
                in_hold ? "in the hold" : "after the hold", (unsigned long long)(request_cycle ? request_cycle - start : 0),
                later_at_request));
  std::string error;
  if (!in_hold)
    error = strf("%s: the request reached the endpoint only after the hold of %llu cycles (%d later MemWr of other IDs ahead "
                 "of it), expected within the hold because no earlier posted write of the port waited",
                 name.c_str(), (unsigned long long)CREDIT_HOLD, later_at_request);
  else if (later_at_request > POSTED_HEADERS)
    error = strf("%s: %d later MemWr reached the endpoint ahead of the request on %d posted credits", name.c_str(),
                 later_at_request, POSTED_HEADERS);
  if (!error.empty()) failures.push_back(error);
  sim.check(error.empty(), error);
}

static void np_write_mixed_ids(Sim &sim) {
  watchdog(sim, 800000);
  for (auto &ep : sim.eps) {
    ep->finite_credits = true;
    ep->advertise[FC_P] = {POSTED_HEADERS, 64};
  }
  setup_fabric(sim);
  open_io_window(sim);
  sim.ref->check_np_order = true;

  int index = 0;
  std::vector<std::string> failures;
  for (int port : {0, 3}) {
    mixed_case(sim, port, index++, failures);
    unheld_case(sim, port, index++, false, failures);
    unheld_case(sim, port, index++, true, failures);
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

static RegisterTest reg_np_write_mixed_ids("np_write_mixed_ids", np_write_mixed_ids);

}  // namespace tdy
