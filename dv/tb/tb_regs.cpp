#include <algorithm>

#include "tb.h"
#include "tdy_rc_regs.h"

namespace tdy {

static uint16_t port_reg(int port, uint32_t offset) { return uint16_t(TDY_RC_PORT_REG(port, offset)); }

uint32_t regs_id(Sim &sim) { return sim.apb->read(TDY_RC_GLB_ID); }

void regs_set_window(Sim &sim, int index, const Window &window) {
  Apb &apb = *sim.apb;
  apb.write(TDY_RC_GLB_OWIN_CTL(index), TDY_RC_WIN_TYPE_OFF | (12u << TDY_RC_WIN_CTL_SIZE_LOG2_SHIFT));
  apb.write(TDY_RC_GLB_OWIN_BASE_LO(index), uint32_t(window.base) & TDY_RC_WIN_BASE_LO_ADDR_MASK);
  apb.write(TDY_RC_GLB_OWIN_BASE_HI(index), uint32_t(window.base >> 32));
  apb.write(TDY_RC_GLB_OWIN_XLAT_LO(index), uint32_t(window.translation) & TDY_RC_WIN_XLAT_LO_ADDR_MASK);
  apb.write(TDY_RC_GLB_OWIN_XLAT_HI(index), uint32_t(window.translation >> 32));
  uint32_t ctl = ((uint32_t(window.type) << TDY_RC_WIN_CTL_TYPE_SHIFT) & TDY_RC_WIN_CTL_TYPE_MASK) |
                 ((uint32_t(window.size_log2) << TDY_RC_WIN_CTL_SIZE_LOG2_SHIFT) & TDY_RC_WIN_CTL_SIZE_LOG2_MASK);
  apb.write(TDY_RC_GLB_OWIN_CTL(index), ctl);
  uint32_t readback = apb.read(TDY_RC_GLB_OWIN_CTL(index));
  sim.check(readback == ctl, strf("outbound window %d control reads %08x after writing %08x", index, readback, ctl));
  sim.ref->windows[index] = window;
}

void regs_set_ecam(Sim &sim, uint8_t root_bus, uint8_t last_bus) {
  sim.apb->write(TDY_RC_GLB_ECAM, (uint32_t(root_bus) << TDY_RC_GLB_ECAM_ROOT_BUS_SHIFT) |
                                      (uint32_t(last_bus) << TDY_RC_GLB_ECAM_BUS_LAST_SHIFT));
  sim.ref->root_bus = root_bus;
  sim.ref->ecam_last = last_bus;
}

void regs_set_ur_modes(Sim &sim, bool cfg_slverr, bool mem_slverr) {
  sim.apb->write(TDY_RC_GLB_ERR_RSP, (uint32_t(cfg_slverr) << TDY_RC_GLB_ERR_RSP_UR_CFG_SLVERR_SHIFT) |
                                         (uint32_t(mem_slverr) << TDY_RC_GLB_ERR_RSP_UR_MEM_SLVERR_SHIFT));
  sim.ref->ur_cfg_slverr = cfg_slverr;
  sim.ref->ur_mem_slverr = mem_slverr;
}

void regs_set_cto(Sim &sim, int port, uint32_t microseconds) {
  sim.apb->write(port_reg(port, TDY_RC_PORT_CTO), microseconds & TDY_RC_PORT_CTO_US_MASK);
  sim.ref->cto_us[port] = microseconds ? microseconds : 50000;
}

void regs_set_crs(Sim &sim, int port, uint32_t interval_us, uint32_t limit_us) {
  sim.apb->write(port_reg(port, TDY_RC_PORT_CRS_INTERVAL), interval_us & TDY_RC_PORT_CRS_INTERVAL_US_MASK);
  sim.apb->write(port_reg(port, TDY_RC_PORT_CRS_LIMIT), limit_us & TDY_RC_PORT_CRS_LIMIT_US_MASK);
  sim.ref->crs_interval_us[port] = interval_us;
  sim.ref->crs_limit_us[port] = limit_us;
}

void regs_set_tx_stall(Sim &sim, int port, uint32_t microseconds) {
  sim.apb->write(port_reg(port, TDY_RC_PORT_TX_STALL), microseconds & TDY_RC_PORT_TX_STALL_US_MASK);
}

uint32_t regs_unc_status(Sim &sim, int port) { return sim.apb->read(port_reg(port, TDY_RC_PORT_UNC_STATUS)); }
uint32_t regs_cor_status(Sim &sim, int port) { return sim.apb->read(port_reg(port, TDY_RC_PORT_COR_STATUS)); }

void regs_clear_status(Sim &sim, int port) {
  sim.apb->write(port_reg(port, TDY_RC_PORT_UNC_STATUS), TDY_RC_UNC_IMPLEMENTED);
  sim.apb->write(port_reg(port, TDY_RC_PORT_COR_STATUS), TDY_RC_COR_IMPLEMENTED);
}

// A 3 DW header (Fmt 000b or 010b) leaves HDR_LOG3 at zero. The check stage
// takes a TLP prefix as header DW 0, and the register specification gives no
// header size behind a prefix, so HDR_LOG3 is not compared there.
void regs_check_first_error(Sim &sim, int port, uint32_t pointer, const Bytes &header) {
  uint32_t first = sim.apb->read(port_reg(port, TDY_RC_PORT_FIRST_ERR)) & TDY_RC_PORT_FIRST_ERR_PTR_MASK;
  sim.check(first == pointer, strf("port %d: FIRST_ERR %u, expected %u", port, first, pointer));
  if (header.empty()) {
    sim.check(false, strf("port %d: no header to compare the header log with", port));
    return;
  }
  uint8_t fmt = header[0] >> 5;
  bool prefixed = fmt == PREFIX_FMT;
  size_t end = !prefixed && !(fmt & 1) ? std::min<size_t>(header.size(), 12) : header.size();
  int logged = prefixed ? 3 : 4;
  for (int i = 0; i < logged; i++) {
    uint32_t want = 0;
    for (size_t at = 4 * size_t(i); at < 4 * size_t(i) + 4; at++) want = (want << 8) | (at < end ? header[at] : 0);
    uint32_t seen = sim.apb->read(port_reg(port, TDY_RC_PORT_HDR_LOG(i)));
    sim.check(seen == want, strf("port %d: HDR_LOG%d %08x, expected %08x", port, i, seen, want));
  }
}

// The mask and severity bits of an error stay read-write in a build that
// never reports it. Both registers are left at their reset values.
void regs_check_error_bit(Sim &sim, int port, uint32_t bit, const std::string &name) {
  const struct {
    uint32_t offset;
    uint32_t reset;
    const char *register_name;
  } registers[] = {{TDY_RC_PORT_UNC_MASK, TDY_RC_PORT_UNC_MASK_RESET, "UNC_MASK"},
                   {TDY_RC_PORT_UNC_SEVERITY, TDY_RC_PORT_UNC_SEVERITY_RESET, "UNC_SEVERITY"}};
  for (const auto &r : registers) {
    for (uint32_t value : {r.reset | bit, r.reset & ~bit}) {
      sim.apb->write(port_reg(port, r.offset), value);
      uint32_t seen = sim.apb->read(port_reg(port, r.offset));
      sim.check(seen == value, strf("port %d: %s reads %08x after writing %08x (%s bit)", port, r.register_name, seen, value,
                                    name.c_str()));
    }
    sim.apb->write(port_reg(port, r.offset), r.reset);
  }
}

uint32_t regs_link_status(Sim &sim, int port) { return sim.apb->read(port_reg(port, TDY_RC_PORT_LINK_STATUS)); }

void regs_setup_basic(Sim &sim) {
  regs_setup_basic(sim, sim.full_build ? TDY_RC_GLB_BUILD_RESET_FULL : TDY_RC_GLB_BUILD_RESET_MIN);
}

void regs_setup_basic(Sim &sim, uint32_t build_want) {
  uint32_t id = regs_id(sim);
  sim.check(id == TDY_RC_GLB_ID_RESET, strf("ID register reads %08x", id));
  uint32_t build = sim.apb->read(TDY_RC_GLB_BUILD);
  sim.check(build == build_want, strf("BUILD register reads %08x, expected %08x", build, build_want));

  Window memory;
  memory.type = TDY_RC_WIN_TYPE_MEM;
  memory.base = 0;
  memory.size_log2 = 32;
  regs_set_window(sim, 0, memory);
  Window ecam;
  ecam.type = TDY_RC_WIN_TYPE_CFG;
  ecam.base = ECAM_BASE;
  ecam.size_log2 = 28;
  regs_set_window(sim, 1, ecam);
  regs_set_ecam(sim, 0, 255);
  regs_set_ur_modes(sim, false, true);
}

}  // namespace tdy
