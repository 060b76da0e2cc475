#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "Vtb_ctl.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

extern "C" {
#include "tdy_rc_regs.h"
}

#ifndef TB_FULL_BUILD
#define TB_FULL_BUILD 1
#endif

namespace {

constexpr unsigned kPorts = 4;
constexpr uint32_t kSeed = 20240611u;

// Configuration header offsets, written from the root port header layout
constexpr unsigned kCfgId = 0x00;
constexpr unsigned kCfgCommand = 0x04;
constexpr unsigned kCfgClass = 0x08;
constexpr unsigned kCfgHeaderType = 0x0C;
constexpr unsigned kCfgBar0 = 0x10;
constexpr unsigned kCfgBus = 0x18;
constexpr unsigned kCfgIo = 0x1C;
constexpr unsigned kCfgMem = 0x20;
constexpr unsigned kCfgPref = 0x24;
constexpr unsigned kCfgPrefBaseUpper = 0x28;
constexpr unsigned kCfgPrefLimitUpper = 0x2C;
constexpr unsigned kCfgIoUpper = 0x30;
constexpr unsigned kCfgCapPtr = 0x34;
constexpr unsigned kCfgBridgeCtl = 0x3C;
constexpr unsigned kCfgDevCap = 0x44;
constexpr unsigned kCfgDevCtl = 0x48;
constexpr unsigned kCfgLinkCap = 0x4C;
constexpr unsigned kCfgLinkCtl = 0x50;
constexpr unsigned kCfgSlotCap = 0x54;
constexpr unsigned kCfgSlotCtl = 0x58;
constexpr unsigned kCfgRootCtl = 0x5C;
constexpr unsigned kCfgRootStatus = 0x60;
constexpr unsigned kCfgDevCap2 = 0x64;
constexpr unsigned kCfgDevCtl2 = 0x68;
constexpr unsigned kCfgLinkCap2 = 0x6C;
constexpr unsigned kCfgLinkCtl2 = 0x70;
constexpr unsigned kCfgMsiAddr = 0x84;
constexpr unsigned kCfgMsiAddrUpper = 0x88;
constexpr unsigned kCfgMsiData = 0x8C;
constexpr unsigned kCfgMsiMask = 0x90;
constexpr unsigned kCfgMsiPending = 0x94;

class Bench {
 public:
  Bench() : top_(new Vtb_ctl) {
    top_->i_clk = 0;
    top_->i_rst_n = 0;
    idle_inputs();
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  Vtb_ctl* top() { return top_; }

  void check(bool ok, const std::string& what) {
    if (ok) {
      passed_++;
    } else {
      failed_++;
      if (failed_ <= 40) std::printf("FAIL: %s\n", what.c_str());
    }
  }

  void check_eq(uint64_t got, uint64_t want, const std::string& what) {
    char text[64];
    std::snprintf(text, sizeof(text), " got 0x%llx want 0x%llx", (unsigned long long)got,
                  (unsigned long long)want);
    check(got == want, what + text);
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

  void idle_inputs() {
    top_->i_apb_psel = 0;
    top_->i_apb_penable = 0;
    top_->i_apb_pwrite = 0;
    top_->i_apb_paddr = 0;
    top_->i_apb_pwdata = 0;
    top_->i_apb_pstrb = 0;
    top_->i_evt_a_valid = 0;
    top_->i_evt_b_valid = 0;
    top_->i_msg_valid = 0;
    top_->i_lcfg_valid = 0;
  }

  // One clock: inputs set before the call are sampled at the rising edge
  void tick() {
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
    cycles_++;
    top_->i_clk = 0;
    top_->eval();
  }

  void reset(int cycles) {
    top_->i_rst_n = 0;
    for (int i = 0; i < cycles; i++) tick();
    top_->i_rst_n = 1;
  }

  // APB transfer with a check of the one-wait-state timing
  bool apb(bool write, uint32_t addr, uint32_t wdata, uint32_t strb, uint32_t* rdata) {
    top_->i_apb_psel = 1;
    top_->i_apb_penable = 0;
    top_->i_apb_pwrite = write;
    top_->i_apb_paddr = addr;
    top_->i_apb_pwdata = wdata;
    top_->i_apb_pstrb = write ? strb : 0;
    tick();
    top_->i_apb_penable = 1;
    top_->eval();
    int waits = 0;
    while (!top_->o_apb_pready) {
      tick();
      if (++waits > 4) break;
    }
    check(waits == 1, "APB transfer with exactly one wait state");
    bool slverr = top_->o_apb_pslverr;
    if (rdata) *rdata = top_->o_apb_prdata;
    tick();
    top_->i_apb_psel = 0;
    top_->i_apb_penable = 0;
    top_->eval();
    return slverr;
  }

  uint32_t rd(uint32_t addr) {
    uint32_t value = 0;
    bool slverr = apb(false, addr, 0, 0, &value);
    char text[48];
    std::snprintf(text, sizeof(text), "no PSLVERR reading 0x%04x", addr);
    check(!slverr, text);
    return value;
  }

  void wr(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    bool slverr = apb(true, addr, data, strb, nullptr);
    char text[48];
    std::snprintf(text, sizeof(text), "no PSLVERR writing 0x%04x", addr);
    check(!slverr, text);
  }

  // Local configuration access to one port's header
  uint32_t cfg_access(unsigned port, bool write, unsigned byte_addr, uint32_t data,
                      uint32_t be) {
    top_->i_lcfg_valid = 1u << port;
    top_->i_lcfg_write = write;
    top_->i_lcfg_dw_addr = byte_addr >> 2;
    top_->i_lcfg_be = be;
    top_->i_lcfg_wdata = data;
    top_->eval();
    int waits = 0;
    while (!((top_->o_lcfg_ready >> port) & 1)) {
      tick();
      if (++waits > 4) break;
    }
    tick();
    top_->i_lcfg_valid = 0;
    top_->eval();
    check(((top_->o_lcfg_rsp_valid >> port) & 1) == 1, "lcfg response one cycle after accept");
    uint32_t value = top_->o_lcfg_rdata[port];
    tick();
    check(top_->o_lcfg_rsp_valid == 0, "lcfg response lasts one cycle");
    return value;
  }
  uint32_t cfg_rd(unsigned port, unsigned byte_addr) {
    return cfg_access(port, false, byte_addr, 0, 0xF);
  }
  void cfg_wr(unsigned port, unsigned byte_addr, uint32_t data, uint32_t be = 0xF) {
    cfg_access(port, true, byte_addr, data, be);
  }

  // Error event of one source; returns after the event cycle
  struct Event {
    unsigned source = 0;
    uint32_t cor = 0;
    uint32_t unc = 0;
    bool advisory = false;
    bool hdr_valid = false;
    uint32_t hdr[4] = {0, 0, 0, 0};
  };

  void set_event_a(const Event& e) {
    top_->i_evt_a_valid = 1;
    top_->i_evt_a_source = e.source;
    top_->i_evt_a_cor = e.cor;
    top_->i_evt_a_unc = e.unc;
    top_->i_evt_a_advisory = e.advisory;
    top_->i_evt_a_hdr_valid = e.hdr_valid;
    top_->i_evt_a_hdr_hi = (uint64_t(e.hdr[0]) << 32) | e.hdr[1];
    top_->i_evt_a_hdr_lo = (uint64_t(e.hdr[2]) << 32) | e.hdr[3];
  }
  void set_event_b(const Event& e) {
    top_->i_evt_b_valid = 1;
    top_->i_evt_b_source = e.source;
    top_->i_evt_b_unc = e.unc;
    top_->i_evt_b_hdr_valid = e.hdr_valid;
    top_->i_evt_b_hdr_hi = (uint64_t(e.hdr[0]) << 32) | e.hdr[1];
    top_->i_evt_b_hdr_lo = (uint64_t(e.hdr[2]) << 32) | e.hdr[3];
  }

  // Drives the event for one cycle and returns whether the DPC trigger of
  // the port pulsed in the following cycles
  bool inject(unsigned port, const Event& e) {
    top_->i_evt_port = port;
    set_event_a(e);
    tick();
    top_->i_evt_a_valid = 0;
    return settle_dpc(port);
  }

  bool message(unsigned port, unsigned severity, uint16_t source_id) {
    top_->i_evt_port = port;
    top_->i_msg_valid = 1;
    top_->i_msg_severity = severity;
    top_->i_msg_source_id = source_id;
    tick();
    top_->i_msg_valid = 0;
    return settle_dpc(port);
  }

  bool settle_dpc(unsigned port) {
    bool pulsed = false;
    for (int i = 0; i < 4; i++) {
      top_->eval();
      if ((top_->o_dpc_trigger >> port) & 1) {
        pulsed = true;
        dpc_reason_ = (top_->o_dpc_reason >> (3 * port)) & 7;
      }
      tick();
    }
    return pulsed;
  }

  // Own event and received message in one cycle
  bool inject_with_message(unsigned port, const Event& e, unsigned severity, uint16_t source_id) {
    top_->i_evt_port = port;
    set_event_a(e);
    top_->i_msg_valid = 1;
    top_->i_msg_severity = severity;
    top_->i_msg_source_id = source_id;
    tick();
    top_->i_evt_a_valid = 0;
    top_->i_msg_valid = 0;
    return settle_dpc(port);
  }

  // REASON of the last trigger pulse seen by settle_dpc
  unsigned dpc_reason() const { return dpc_reason_; }

 private:
  Vtb_ctl* top_;
  int passed_ = 0;
  int failed_ = 0;
  uint64_t cycles_ = 0;
  unsigned dpc_reason_ = 7;
};

uint32_t port_reg(unsigned port, uint32_t offset) { return TDY_RC_PORT_REG(port, offset); }

// RESET VALUES
struct RegReset {
  uint32_t offset;
  uint32_t value;
  const char* name;
};

void test_reset_values(Bench& b) {
  const uint32_t build = TB_FULL_BUILD ? TDY_RC_GLB_BUILD_RESET_FULL : TDY_RC_GLB_BUILD_RESET_MIN;
  const std::vector<RegReset> global = {
      {TDY_RC_GLB_ID, 0x54445243u, "ID"},
      {TDY_RC_GLB_VERSION, 0x00000100u, "VERSION"},
      {TDY_RC_GLB_BUILD, build, "BUILD"},
      {TDY_RC_GLB_ECAM, 0x0000FF00u, "ECAM"},
      {TDY_RC_GLB_ERR_RSP, 0x00000002u, "ERR_RSP"},
      {TDY_RC_GLB_AXI_CTL, 0x00000003u, "AXI_CTL"},
      {TDY_RC_GLB_RAS_PENDING, 0, "RAS_PENDING"},
      {TDY_RC_GLB_RAS_ENABLE, 0, "RAS_ENABLE"},
      {TDY_RC_GLB_MSI_BASE_LO, 0, "MSI_BASE_LO"},
      {TDY_RC_GLB_MSI_BASE_HI, 0, "MSI_BASE_HI"},
      {TDY_RC_GLB_MSI_CTL, 0x00000C00u, "MSI_CTL"},
  };
  for (const auto& r : global) b.check_eq(b.rd(r.offset), r.value, std::string("reset ") + r.name);
  for (unsigned w = 0; w < TDY_RC_NUM_OUT_WINDOWS; w++) {
    b.check_eq(b.rd(TDY_RC_GLB_OWIN_BASE_LO(w)), 0, "reset OWIN_BASE_LO");
    b.check_eq(b.rd(TDY_RC_GLB_OWIN_BASE_HI(w)), 0, "reset OWIN_BASE_HI");
    b.check_eq(b.rd(TDY_RC_GLB_OWIN_CTL(w)), 0x00000C00u, "reset OWIN_CTL");
    b.check_eq(b.rd(TDY_RC_GLB_OWIN_XLAT_LO(w)), 0, "reset OWIN_XLAT_LO");
    b.check_eq(b.rd(TDY_RC_GLB_OWIN_XLAT_HI(w)), 0, "reset OWIN_XLAT_HI");
  }
  for (unsigned w = 0; w < TDY_RC_NUM_IN_WINDOWS; w++) {
    b.check_eq(b.rd(TDY_RC_GLB_IWIN_BASE_LO(w)), 0, "reset IWIN_BASE_LO");
    b.check_eq(b.rd(TDY_RC_GLB_IWIN_BASE_HI(w)), 0, "reset IWIN_BASE_HI");
    b.check_eq(b.rd(TDY_RC_GLB_IWIN_CTL(w)), 0x00000C00u, "reset IWIN_CTL");
    b.check_eq(b.rd(TDY_RC_GLB_IWIN_XLAT_LO(w)), 0, "reset IWIN_XLAT_LO");
    b.check_eq(b.rd(TDY_RC_GLB_IWIN_XLAT_HI(w)), 0, "reset IWIN_XLAT_HI");
  }

  const std::vector<RegReset> port = {
      {TDY_RC_PORT_UNC_STATUS, 0, "UNC_STATUS"},
      {TDY_RC_PORT_UNC_MASK, 0, "UNC_MASK"},
      {TDY_RC_PORT_UNC_SEVERITY, 0x00462030u, "UNC_SEVERITY"},
      {TDY_RC_PORT_COR_STATUS, 0, "COR_STATUS"},
      {TDY_RC_PORT_COR_MASK, 0x00002000u, "COR_MASK"},
      {TDY_RC_PORT_FIRST_ERR, 0, "FIRST_ERR"},
      {TDY_RC_PORT_HDR_LOG(0), 0, "HDR_LOG0"},
      {TDY_RC_PORT_HDR_LOG(1), 0, "HDR_LOG1"},
      {TDY_RC_PORT_HDR_LOG(2), 0, "HDR_LOG2"},
      {TDY_RC_PORT_HDR_LOG(3), 0, "HDR_LOG3"},
      {TDY_RC_PORT_ROOT_ERR_CMD, 0, "ROOT_ERR_CMD"},
      {TDY_RC_PORT_ROOT_ERR_STATUS, 0, "ROOT_ERR_STATUS"},
      {TDY_RC_PORT_ERR_SRC_ID, 0, "ERR_SRC_ID"},
      {TDY_RC_PORT_ECRC_CTL, TDY_RC_PORT_ECRC_CTL_RESET, "ECRC_CTL"},
      {TDY_RC_PORT_DPC_CTL, 0, "DPC_CTL"},
      {TDY_RC_PORT_DPC_STATUS, 0, "DPC_STATUS"},
      {TDY_RC_PORT_ACS_CTL, 0, "ACS_CTL"},
      {TDY_RC_PORT_ACS_EGRESS, 0, "ACS_EGRESS"},
      {TDY_RC_PORT_CTO, 0, "CTO"},
      {TDY_RC_PORT_CRS_INTERVAL, 1000, "CRS_INTERVAL"},
      {TDY_RC_PORT_CRS_LIMIT, 1000000, "CRS_LIMIT"},
      {TDY_RC_PORT_TX_STALL, 1000, "TX_STALL"},
      {TDY_RC_PORT_REPLAY_TIMER, 512, "REPLAY_TIMER"},
      {TDY_RC_PORT_ACKNAK_TIMER, 64, "ACKNAK_TIMER"},
      {TDY_RC_PORT_UPDATEFC_TIMER, 128, "UPDATEFC_TIMER"},
      {TDY_RC_PORT_LINK_STATUS, 0, "LINK_STATUS"},
      {TDY_RC_PORT_PM_CTL, 0, "PM_CTL"},
      {TDY_RC_PORT_PM_TO_LIMIT, 10000, "PM_TO_LIMIT"},
  };
  for (unsigned p = 0; p < kPorts; p++) {
    for (const auto& r : port) {
      b.check_eq(b.rd(port_reg(p, r.offset)), r.value,
                 "reset port " + std::to_string(p) + " " + r.name);
    }
  }

  // Exported reset values
  b.top()->i_sel_port = 2;
  b.top()->i_sel_window = 5;
  b.top()->eval();
  b.check_eq(b.top()->o_glb_misc, (0xFFu << 16) | (12u << 5) | (1u << 3) | (3u << 1),
             "glb_ctl reset export");
  b.check_eq(b.top()->o_owin_ctl, 12u << 8, "out window reset export");
  b.check_eq(b.top()->o_p_unc_severity, 0x00462030u, "port severity reset export");
  b.check_eq(b.top()->o_p_replay, (64u << 16) | 512u, "link timer reset export");
}

// WRITES, READ-BACK, PSTRB
struct RegRw {
  uint32_t addr;
  uint32_t writable;
  const char* name;
};

void test_read_write(Bench& b, std::mt19937& rng) {
  std::vector<RegRw> regs = {
      {TDY_RC_GLB_ECAM, 0x0000FFFFu, "ECAM"},
      {TDY_RC_GLB_ERR_RSP, 0x3u, "ERR_RSP"},
      {TDY_RC_GLB_AXI_CTL, 0x103u, "AXI_CTL"},
      {TDY_RC_GLB_RAS_ENABLE, 0xFu, "RAS_ENABLE"},
      {TDY_RC_GLB_MSI_BASE_LO, 0xFFFFF000u, "MSI_BASE_LO"},
      {TDY_RC_GLB_MSI_BASE_HI, 0xFFFFFFFFu, "MSI_BASE_HI"},
  };
  for (unsigned w = 0; w < TDY_RC_NUM_OUT_WINDOWS; w++) {
    regs.push_back({TDY_RC_GLB_OWIN_BASE_LO(w), 0xFFFFF000u, "OWIN_BASE_LO"});
    regs.push_back({TDY_RC_GLB_OWIN_BASE_HI(w), 0xFFFFFFFFu, "OWIN_BASE_HI"});
    regs.push_back({TDY_RC_GLB_OWIN_XLAT_LO(w), 0xFFFFF000u, "OWIN_XLAT_LO"});
    regs.push_back({TDY_RC_GLB_OWIN_XLAT_HI(w), 0xFFFFFFFFu, "OWIN_XLAT_HI"});
  }
  for (unsigned w = 0; w < TDY_RC_NUM_IN_WINDOWS; w++) {
    regs.push_back({TDY_RC_GLB_IWIN_BASE_LO(w), 0xFFFFF000u, "IWIN_BASE_LO"});
    regs.push_back({TDY_RC_GLB_IWIN_BASE_HI(w), 0xFFFFFFFFu, "IWIN_BASE_HI"});
    regs.push_back({TDY_RC_GLB_IWIN_XLAT_LO(w), 0xFFFFF000u, "IWIN_XLAT_LO"});
    regs.push_back({TDY_RC_GLB_IWIN_XLAT_HI(w), 0xFFFFFFFFu, "IWIN_XLAT_HI"});
  }
  const uint32_t acs = TB_FULL_BUILD ? 0x7Fu : 0;
  const uint32_t egress = TB_FULL_BUILD ? 0xFu : 0;
  const uint32_t ecrc = TB_FULL_BUILD ? TDY_RC_PORT_ECRC_CTL_GEN_EN : 0;
  for (unsigned p = 0; p < kPorts; p++) {
    regs.push_back({port_reg(p, TDY_RC_PORT_UNC_MASK), TDY_RC_UNC_IMPLEMENTED, "UNC_MASK"});
    regs.push_back({port_reg(p, TDY_RC_PORT_UNC_SEVERITY), TDY_RC_UNC_IMPLEMENTED, "UNC_SEVERITY"});
    regs.push_back({port_reg(p, TDY_RC_PORT_COR_MASK), TDY_RC_COR_IMPLEMENTED, "COR_MASK"});
    regs.push_back({port_reg(p, TDY_RC_PORT_ROOT_ERR_CMD), 0x7u, "ROOT_ERR_CMD"});
    regs.push_back({port_reg(p, TDY_RC_PORT_DPC_CTL), 0xFu, "DPC_CTL"});
    regs.push_back({port_reg(p, TDY_RC_PORT_ECRC_CTL), ecrc, "ECRC_CTL"});
    regs.push_back({port_reg(p, TDY_RC_PORT_ACS_CTL), acs, "ACS_CTL"});
    regs.push_back({port_reg(p, TDY_RC_PORT_ACS_EGRESS), egress, "ACS_EGRESS"});
    regs.push_back({port_reg(p, TDY_RC_PORT_CTO), 0x80FFFFFFu, "CTO"});
    regs.push_back({port_reg(p, TDY_RC_PORT_CRS_INTERVAL), 0xFFFFu, "CRS_INTERVAL"});
    regs.push_back({port_reg(p, TDY_RC_PORT_CRS_LIMIT), 0xFFFFFFu, "CRS_LIMIT"});
    regs.push_back({port_reg(p, TDY_RC_PORT_TX_STALL), 0xFFFFFFu, "TX_STALL"});
    regs.push_back({port_reg(p, TDY_RC_PORT_REPLAY_TIMER), 0xFFFFu, "REPLAY_TIMER"});
    regs.push_back({port_reg(p, TDY_RC_PORT_ACKNAK_TIMER), 0xFFFFu, "ACKNAK_TIMER"});
    regs.push_back({port_reg(p, TDY_RC_PORT_UPDATEFC_TIMER), 0xFFFFu, "UPDATEFC_TIMER"});
    regs.push_back({port_reg(p, TDY_RC_PORT_PM_TO_LIMIT), 0xFFFFFFu, "PM_TO_LIMIT"});
  }

  // Random values, then all ones and all zeros
  for (int round = 0; round < 3; round++) {
    std::vector<uint32_t> written;
    for (const auto& r : regs) {
      uint32_t v = round == 0 ? rng() : (round == 1 ? 0xFFFFFFFFu : 0);
      written.push_back(v);
      b.wr(r.addr, v);
    }
    for (size_t i = 0; i < regs.size(); i++) {
      char text[80];
      std::snprintf(text, sizeof(text), "read-back %s at 0x%04x round %d", regs[i].name,
                    regs[i].addr, round);
      b.check_eq(b.rd(regs[i].addr), written[i] & regs[i].writable, text);
    }
  }

  // ECRC generation enable reaches the port
  b.wr(port_reg(2, TDY_RC_PORT_ECRC_CTL), 0xFFFFFFFFu);
  b.top()->i_sel_port = 2;
  b.top()->eval();
  b.check_eq(b.top()->o_p_misc >> 31, TB_FULL_BUILD ? 1 : 0, "ECRC generation enable export");
  b.wr(port_reg(2, TDY_RC_PORT_ECRC_CTL), 0);
  b.top()->eval();
  b.check_eq(b.top()->o_p_misc >> 31, 0, "ECRC generation enable cleared");

  // Window control with the size clamp
  b.wr(TDY_RC_GLB_OWIN_CTL(3), (5u << 8) | TDY_RC_WIN_TYPE_IO);
  b.check_eq(b.rd(TDY_RC_GLB_OWIN_CTL(3)), (12u << 8) | TDY_RC_WIN_TYPE_IO, "size below 12 clamps");
  b.wr(TDY_RC_GLB_OWIN_CTL(3), (40u << 8) | TDY_RC_WIN_TYPE_CFG | 0xFFFF0000u);
  b.check_eq(b.rd(TDY_RC_GLB_OWIN_CTL(3)), (40u << 8) | TDY_RC_WIN_TYPE_CFG, "OWIN_CTL fields");
  b.wr(TDY_RC_GLB_IWIN_CTL(1), (33u << 8) | 0xFFu);
  b.check_eq(b.rd(TDY_RC_GLB_IWIN_CTL(1)), (33u << 8) | 1u, "IWIN_CTL fields");
  b.wr(TDY_RC_GLB_MSI_CTL, (20u << 8) | 1u);
  b.check_eq(b.rd(TDY_RC_GLB_MSI_CTL), (20u << 8) | 1u, "MSI_CTL fields");

  // Exports follow the registers
  b.wr(TDY_RC_GLB_OWIN_BASE_LO(3), 0x12345678u);
  b.wr(TDY_RC_GLB_OWIN_BASE_HI(3), 0x9ABCDEF0u);
  b.wr(TDY_RC_GLB_OWIN_XLAT_LO(3), 0x0000F000u);
  b.wr(TDY_RC_GLB_OWIN_XLAT_HI(3), 0x00000042u);
  b.wr(TDY_RC_GLB_IWIN_BASE_HI(1), 0x00000001u);
  b.wr(TDY_RC_GLB_IWIN_BASE_LO(1), 0x80000000u);
  b.top()->i_sel_window = 3;
  b.top()->eval();
  b.check_eq(b.top()->o_owin_base, 0x9ABCDEF012345000ull, "out window base export");
  b.check_eq(b.top()->o_owin_xlat, 0x000000420000F000ull, "out window translation export");
  b.check_eq(b.top()->o_owin_ctl, (40u << 8) | 3u, "out window control export");
  b.top()->i_sel_window = 1;
  b.top()->eval();
  b.check_eq(b.top()->o_iwin_base, 0x0000000180000000ull, "in window base export");
  b.check_eq(b.top()->o_iwin_ctl, (33u << 8) | 1u, "in window control export");

  b.wr(port_reg(1, TDY_RC_PORT_CTO), 0x80001234u);
  b.wr(port_reg(1, TDY_RC_PORT_UNC_MASK), 0xFFFFFFFFu);
  b.top()->i_sel_port = 1;
  b.top()->eval();
  b.check_eq(b.top()->o_p_cto, 0x80001234u, "CTO export");
  b.check_eq(b.top()->o_p_unc_mask, TDY_RC_UNC_IMPLEMENTED, "UNC_MASK export");
  b.wr(port_reg(1, TDY_RC_PORT_UNC_MASK), 0);

  // PSTRB
  b.wr(port_reg(2, TDY_RC_PORT_CRS_LIMIT), 0x00ABCDEFu);
  b.wr(port_reg(2, TDY_RC_PORT_CRS_LIMIT), 0x00123456u, 0x2);
  b.check_eq(b.rd(port_reg(2, TDY_RC_PORT_CRS_LIMIT)), 0x00AB34EFu, "PSTRB byte 1 only");
  b.wr(TDY_RC_GLB_MSI_BASE_HI, 0x11223344u);
  b.wr(TDY_RC_GLB_MSI_BASE_HI, 0xAABBCCDDu, 0x9);
  b.check_eq(b.rd(TDY_RC_GLB_MSI_BASE_HI), 0xAA2233DDu, "PSTRB bytes 0 and 3");
  b.wr(TDY_RC_GLB_MSI_BASE_HI, 0xFFFFFFFFu, 0x0);
  b.check_eq(b.rd(TDY_RC_GLB_MSI_BASE_HI), 0xAA2233DDu, "PSTRB none writes nothing");
  b.wr(TDY_RC_GLB_ECAM, 0x00000510u, 0x1);
  b.check_eq(b.rd(TDY_RC_GLB_ECAM), 0x00000010u, "ECAM root bus byte only");

  // Read-only registers ignore writes without an error
  b.wr(TDY_RC_GLB_ID, 0);
  b.check_eq(b.rd(TDY_RC_GLB_ID), TDY_RC_GLB_ID_RESET, "ID ignores writes");
  b.wr(port_reg(0, TDY_RC_PORT_LINK_STATUS), 0xFFFFFFFFu);
  b.check_eq(b.rd(port_reg(0, TDY_RC_PORT_LINK_STATUS)), 0, "LINK_STATUS ignores writes");
}

// UNMAPPED ADDRESSES
void test_unmapped(Bench& b) {
  const uint32_t holes[] = {0x000C, 0x001C, 0x0028, 0x002C, 0x003C, 0x0040, 0x00FC,
                            0x010C, 0x0118, 0x011C, 0x01EC, 0x0280, 0x02FC, 0x0300,
                            0x0FFC, 0x1038, 0x103C, 0x1048, 0x107C, 0x1084, 0x13FC,
                            0x1400, 0x1FFC, 0x5000, 0x6010, 0xF000, 0xFFFC};
  for (uint32_t addr : holes) {
    uint32_t value = 0xDEADBEEF;
    bool slverr = b.apb(false, addr, 0, 0, &value);
    char text[64];
    std::snprintf(text, sizeof(text), "PSLVERR on read of 0x%04x", addr);
    b.check(slverr, text);
    std::snprintf(text, sizeof(text), "zero data on read of 0x%04x", addr);
    b.check_eq(value, 0, text);
    slverr = b.apb(true, addr, 0xFFFFFFFFu, 0xF, nullptr);
    std::snprintf(text, sizeof(text), "PSLVERR on write of 0x%04x", addr);
    b.check(slverr, text);
  }
  // Low address bits do not matter
  b.check_eq(b.rd(TDY_RC_GLB_ID | 0x3), TDY_RC_GLB_ID_RESET, "byte address inside ID");
  // Nothing changed by the unmapped writes
  b.check_eq(b.rd(TDY_RC_GLB_ERR_RSP), 0, "ERR_RSP unchanged after unmapped writes");
}

// ERROR UNIT
struct Shadow {
  uint32_t unc = 0;
  uint32_t cor = 0;
  uint32_t root = 0;
};

void test_errors(Bench& b) {
  const unsigned port = 1;
  const uint32_t root_bus = 0x20;
  const uint16_t own_id = (root_bus << 8) | (port << 3);

  // Restore defaults touched earlier and set the root bus for own IDs
  b.wr(TDY_RC_GLB_ECAM, (0xFFu << 8) | root_bus);
  b.wr(port_reg(port, TDY_RC_PORT_UNC_MASK), 0);
  b.wr(port_reg(port, TDY_RC_PORT_UNC_SEVERITY), TDY_RC_PORT_UNC_SEVERITY_RESET);
  b.wr(port_reg(port, TDY_RC_PORT_COR_MASK), TDY_RC_PORT_COR_MASK_RESET);
  b.wr(port_reg(port, TDY_RC_PORT_ROOT_ERR_CMD), 0);
  b.wr(port_reg(port, TDY_RC_PORT_DPC_CTL), 0);

  // Reporting enables off: status only
  Bench::Event malformed;
  malformed.source = 1;
  malformed.unc = TDY_RC_UNC_MALFORMED;
  malformed.hdr_valid = true;
  malformed.hdr[0] = 0x40000001u;
  malformed.hdr[1] = 0x0100000Fu;
  malformed.hdr[2] = 0xFEE00000u;
  malformed.hdr[3] = 0x5A5AC3C3u;  // first data DW of a 3 DW header, not logged
  bool dpc = b.inject(port, malformed);
  b.check(!dpc, "no DPC trigger while trigger enable is off");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_UNC_STATUS)), TDY_RC_UNC_MALFORMED, "malformed status");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_FIRST_ERR)), 18, "first error pointer malformed");
  for (int i = 0; i < 4; i++) {
    b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_HDR_LOG(i))), i == 3 ? 0 : malformed.hdr[i], "header log DW");
  }
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)), 0,
             "no root status without reporting enables");
  b.check_eq(b.rd(port_reg(0, TDY_RC_PORT_UNC_STATUS)), 0, "other port untouched");

  // Second error keeps the first pointer and header
  Bench::Event poisoned;
  poisoned.source = 0;
  poisoned.unc = TDY_RC_UNC_POISONED;
  poisoned.hdr_valid = true;
  poisoned.hdr[0] = 0x60000010u;
  poisoned.hdr[1] = 0x11111111u;
  poisoned.hdr[2] = 0x22222222u;
  poisoned.hdr[3] = 0x33333333u;
  b.inject(port, poisoned);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_UNC_STATUS)),
             TDY_RC_UNC_MALFORMED | TDY_RC_UNC_POISONED, "two status bits");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_FIRST_ERR)), 18, "first error pointer held");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_HDR_LOG(0))), malformed.hdr[0], "header log held");

  // W1C with a strobe that misses the byte leaves the bit
  b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), TDY_RC_UNC_MALFORMED, 0x3);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_UNC_STATUS)),
             TDY_RC_UNC_MALFORMED | TDY_RC_UNC_POISONED, "W1C without strobe clears nothing");
  // Clearing the poisoned bit keeps the first error
  b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), TDY_RC_UNC_POISONED);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_UNC_STATUS)), TDY_RC_UNC_MALFORMED, "W1C one bit");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_FIRST_ERR)), 18, "pointer kept after other clear");
  // Clearing the first error frees the log for the next one
  b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), 0xFFFFFFFFu);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_UNC_STATUS)), 0, "W1C all");
  b.inject(port, poisoned);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_FIRST_ERR)), 12, "new first error after clear");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_HDR_LOG(3))), poisoned.hdr[3], "new header logged");
  b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), 0xFFFFFFFFu);

  // A masked error sets status but neither logs nor reports
  b.cfg_wr(port, kCfgDevCtl, 0x001F, 0x1);  // all four reporting enables
  b.wr(port_reg(port, TDY_RC_PORT_UNC_MASK), TDY_RC_UNC_UR);
  Bench::Event ur;
  ur.source = 2;
  ur.unc = TDY_RC_UNC_UR;
  ur.hdr_valid = true;
  ur.hdr[0] = 0x00000001u;
  b.inject(port, ur);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_UNC_STATUS)), TDY_RC_UNC_UR, "masked UR status");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)), 0, "masked UR not reported");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_HDR_LOG(0))), poisoned.hdr[0],
             "masked UR not logged");
  b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), 0xFFFFFFFFu);
  b.wr(port_reg(port, TDY_RC_PORT_UNC_MASK), 0);

  // Two sources in one cycle: the lower source index logs
  Bench::Event low, high;
  low.source = 4;
  low.unc = TDY_RC_UNC_CPL_TIMEOUT;
  low.hdr_valid = true;
  low.hdr[0] = 0xAAAA0004u;
  high.source = 3;
  high.unc = TDY_RC_UNC_ECRC;
  high.hdr_valid = true;
  high.hdr[0] = 0xBBBB0003u;
  b.top()->i_evt_port = port;
  b.set_event_a(low);
  b.set_event_b(high);
  b.tick();
  b.top()->i_evt_a_valid = 0;
  b.top()->i_evt_b_valid = 0;
  b.settle_dpc(port);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_UNC_STATUS)),
             TDY_RC_UNC_CPL_TIMEOUT | TDY_RC_UNC_ECRC, "both status bits");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_FIRST_ERR)), 19, "source 3 wins over source 4");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_HDR_LOG(0))), high.hdr[0], "source 3 header");
  // Non-fatal own errors set the uncorrectable root bits with the own ID
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)),
             TDY_RC_ROOT_UNC_RCVD | TDY_RC_ROOT_NONFATAL_RCVD, "own non-fatal reported");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ERR_SRC_ID)) >> 16, own_id, "own ID as source");
  b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), 0xFFFFFFFFu);
  b.wr(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS), 0x7Fu);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)), 0, "root status W1C");

  // An error without a header logs the pointer and a zero header
  Bench::Event down;
  down.source = 0;
  down.unc = TDY_RC_UNC_SURPRISE_DOWN;
  b.inject(port, down);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_FIRST_ERR)), 5, "surprise down pointer");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_HDR_LOG(0))), 0, "no header for surprise down");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)),
             TDY_RC_ROOT_UNC_RCVD | TDY_RC_ROOT_FIRST_UNC_FATAL | TDY_RC_ROOT_FATAL_RCVD,
             "surprise down is fatal");
  // A received ERR_NONFATAL while UNC_RCVD is set only adds multiple and non-fatal
  b.message(port, 2, 0x0308);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)),
             TDY_RC_ROOT_UNC_RCVD | TDY_RC_ROOT_MULTI_UNC_RCVD | TDY_RC_ROOT_FIRST_UNC_FATAL |
                 TDY_RC_ROOT_FATAL_RCVD | TDY_RC_ROOT_NONFATAL_RCVD,
             "ERR_NONFATAL after own fatal");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ERR_SRC_ID)) >> 16, own_id, "first source kept");
  b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), 0xFFFFFFFFu);
  b.wr(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS), 0x7Fu);

  // Received messages
  b.message(port, 2, 0x0410);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)),
             TDY_RC_ROOT_UNC_RCVD | TDY_RC_ROOT_NONFATAL_RCVD, "ERR_NONFATAL received");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ERR_SRC_ID)) >> 16, 0x0410, "ERR_NONFATAL source");
  b.message(port, 1, 0x0520);
  b.message(port, 1, 0x0528);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)),
             TDY_RC_ROOT_UNC_RCVD | TDY_RC_ROOT_NONFATAL_RCVD | TDY_RC_ROOT_COR_RCVD |
                 TDY_RC_ROOT_MULTI_COR_RCVD,
             "two ERR_COR");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ERR_SRC_ID)) & 0xFFFF, 0x0520,
             "first ERR_COR source kept");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_UNC_STATUS)), 0, "messages set no port status");

  // Interrupt and RAS summary
  b.top()->eval();
  b.check_eq(b.top()->o_port_irq, 0, "no port interrupt without command enables");
  b.wr(port_reg(port, TDY_RC_PORT_ROOT_ERR_CMD), TDY_RC_PORT_ROOT_ERR_CMD_COR_EN_MASK);
  b.tick();
  b.check_eq(b.top()->o_port_irq, 1u << port, "ERR_COR interrupt");
  b.check_eq(b.top()->o_ras_irq, 0, "RAS interrupt off until enabled");
  b.check_eq(b.rd(TDY_RC_GLB_RAS_PENDING), 1u << port, "RAS pending");
  b.wr(TDY_RC_GLB_RAS_ENABLE, 1u << port);
  b.tick();
  b.check_eq(b.top()->o_ras_irq, 1, "RAS interrupt");
  b.wr(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS), TDY_RC_ROOT_COR_RCVD | TDY_RC_ROOT_MULTI_COR_RCVD);
  b.tick();
  b.check_eq(b.top()->o_port_irq, 0, "interrupt falls after clear");
  b.check_eq(b.top()->o_ras_irq, 0, "RAS interrupt falls after clear");
  b.wr(port_reg(port, TDY_RC_PORT_ROOT_ERR_CMD), TDY_RC_PORT_ROOT_ERR_CMD_NONFATAL_EN_MASK);
  b.tick();
  b.check_eq(b.top()->o_ras_irq, 1, "non-fatal enable raises the interrupt");
  b.wr(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS), 0x7Fu);
  b.tick();
  b.check_eq(b.top()->o_ras_irq, 0, "RAS interrupt clear");

  // Correctable errors and advisory non-fatal
  Bench::Event bad_tlp;
  bad_tlp.source = 0;
  bad_tlp.cor = TDY_RC_COR_BAD_TLP;
  b.inject(port, bad_tlp);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_COR_STATUS)), TDY_RC_COR_BAD_TLP, "bad TLP status");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)), TDY_RC_ROOT_COR_RCVD,
             "bad TLP reported");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ERR_SRC_ID)) & 0xFFFF, own_id, "own correctable ID");
  b.wr(port_reg(port, TDY_RC_PORT_COR_STATUS), 0xFFFFu);
  b.wr(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS), 0x7Fu);

  Bench::Event unexpected;
  unexpected.source = 3;
  unexpected.unc = TDY_RC_UNC_UNEXPECTED_CPL;
  unexpected.advisory = true;
  unexpected.hdr_valid = true;
  unexpected.hdr[0] = 0x4A000001u;
  dpc = false;
  b.wr(port_reg(port, TDY_RC_PORT_DPC_CTL), TDY_RC_DPC_TRIGGER_NONFATAL);
  dpc = b.inject(port, unexpected);
  b.check(!dpc, "advisory error does not trigger DPC");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_UNC_STATUS)), TDY_RC_UNC_UNEXPECTED_CPL,
             "advisory logged as uncorrectable status");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_COR_STATUS)), TDY_RC_COR_ADVISORY_NF,
             "advisory non-fatal status");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_FIRST_ERR)), 16, "advisory logs its header");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)), 0,
             "advisory masked by default");
  b.wr(port_reg(port, TDY_RC_PORT_COR_MASK), 0);
  b.inject(port, unexpected);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)), TDY_RC_ROOT_COR_RCVD,
             "unmasked advisory reported as correctable");
  // Raised to fatal severity it is no longer advisory
  b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), 0xFFFFFFFFu);
  b.wr(port_reg(port, TDY_RC_PORT_COR_STATUS), 0xFFFFu);
  b.wr(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS), 0x7Fu);
  b.wr(port_reg(port, TDY_RC_PORT_UNC_SEVERITY),
       TDY_RC_PORT_UNC_SEVERITY_RESET | TDY_RC_UNC_UNEXPECTED_CPL);
  dpc = b.inject(port, unexpected);
  b.check(dpc, "fatal unexpected completion triggers DPC");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_COR_STATUS)), 0, "fatal one is not advisory");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)),
             TDY_RC_ROOT_UNC_RCVD | TDY_RC_ROOT_FIRST_UNC_FATAL | TDY_RC_ROOT_FATAL_RCVD,
             "fatal unexpected completion reported");
  b.wr(port_reg(port, TDY_RC_PORT_UNC_SEVERITY), TDY_RC_PORT_UNC_SEVERITY_RESET);
  b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), 0xFFFFFFFFu);
  b.wr(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS), 0x7Fu);

  // UR needs its own reporting enable
  b.cfg_wr(port, kCfgDevCtl, 0x0017, 0x1);
  b.inject(port, ur);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)), 0, "UR without UR enable");
  b.cfg_wr(port, kCfgDevCtl, 0x001F, 0x1);
  b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), 0xFFFFFFFFu);

  // DPC trigger severities
  b.wr(port_reg(port, TDY_RC_PORT_DPC_CTL), TDY_RC_DPC_TRIGGER_FATAL);
  Bench::Event ecrc;
  ecrc.source = 1;
  ecrc.unc = TDY_RC_UNC_ECRC;
  b.check(!b.inject(port, ecrc), "non-fatal error with fatal-only trigger");
  b.check(b.inject(port, malformed), "fatal error with fatal-only trigger");
  b.check(!b.message(port, 2, 0x0100), "ERR_NONFATAL with fatal-only trigger");
  b.check(b.message(port, 3, 0x0100), "ERR_FATAL with fatal-only trigger");
  b.wr(port_reg(port, TDY_RC_PORT_DPC_CTL), TDY_RC_DPC_TRIGGER_NONFATAL);
  b.check(b.inject(port, ecrc), "non-fatal error with non-fatal trigger");
  b.check(b.message(port, 2, 0x0100), "ERR_NONFATAL with non-fatal trigger");
  b.wr(port_reg(port, TDY_RC_PORT_DPC_CTL), 3);
  b.check(b.inject(port, ecrc), "trigger encoding 3 behaves as 2");
  b.wr(port_reg(port, TDY_RC_PORT_DPC_CTL), TDY_RC_DPC_TRIGGER_NONFATAL);
  b.wr(port_reg(port, TDY_RC_PORT_UNC_MASK), TDY_RC_UNC_ECRC);
  b.check(!b.inject(port, ecrc), "masked error never triggers");
  b.wr(port_reg(port, TDY_RC_PORT_DPC_CTL), 0);
  b.check(!b.message(port, 3, 0x0100), "ERR_FATAL with trigger off");

  // Random event stream against a reference model of status and root bits
  b.wr(port_reg(port, TDY_RC_PORT_UNC_MASK), 0);
  b.wr(port_reg(port, TDY_RC_PORT_COR_MASK), 0);
  b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), 0xFFFFFFFFu);
  b.wr(port_reg(port, TDY_RC_PORT_COR_STATUS), 0xFFFFu);
  b.wr(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS), 0x7Fu);
  std::mt19937 rng(kSeed + 7);
  const uint32_t unc_bits[] = {4, 5, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22};
  const uint32_t cor_bits[] = {0, 6, 7, 8, 12};
  Shadow model;
  for (int step = 0; step < 200; step++) {
    Bench::Event e;
    e.source = rng() % 6;
    if (rng() % 2) e.unc = 1u << unc_bits[rng() % 13];
    if (rng() % 2) e.cor = 1u << cor_bits[rng() % 5];
    // UR counts only with its enable, which is set; no advisory in this stream
    b.inject(port, e);
    model.unc |= e.unc;
    model.cor |= e.cor;
    if (e.cor) model.root |= (model.root & TDY_RC_ROOT_COR_RCVD) ? TDY_RC_ROOT_MULTI_COR_RCVD
                                                                : TDY_RC_ROOT_COR_RCVD;
    if (e.unc) {
      bool fatal = (e.unc & TDY_RC_PORT_UNC_SEVERITY_RESET) != 0;
      if (model.root & TDY_RC_ROOT_UNC_RCVD) {
        model.root |= TDY_RC_ROOT_MULTI_UNC_RCVD;
      } else {
        model.root |= TDY_RC_ROOT_UNC_RCVD | (fatal ? TDY_RC_ROOT_FIRST_UNC_FATAL : 0);
      }
      model.root |= fatal ? TDY_RC_ROOT_FATAL_RCVD : TDY_RC_ROOT_NONFATAL_RCVD;
    }
    if (step % 10 == 9) {
      uint32_t clear_unc = rng();
      uint32_t clear_root = rng() & 0x7F;
      b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_UNC_STATUS)), model.unc, "random unc status");
      b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_COR_STATUS)), model.cor, "random cor status");
      b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)), model.root,
                 "random root status");
      b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), clear_unc);
      b.wr(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS), clear_root);
      model.unc &= ~clear_unc;
      model.root &= ~clear_root;
    }
  }
  b.wr(port_reg(port, TDY_RC_PORT_COR_MASK), TDY_RC_PORT_COR_MASK_RESET);
  b.cfg_wr(port, kCfgDevCtl, 0x0010, 0x1);
}

// ONE CYCLE OF OWN ERRORS AND MESSAGES
// Expected root status from the rules of the root error status: the own error
// is the first and the message the second. REASON takes ERR_FATAL, then
// ERR_NONFATAL, then surprise down, then transmit stall, then 0.
void test_err_same_cycle(Bench& b) {
  const unsigned port = 1;
  const uint32_t root_bus = 0x20;
  const uint16_t own_id = (root_bus << 8) | (port << 3);
  const uint32_t all_root = 0x7F;
  auto clear = [&]() {
    b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), 0xFFFFFFFFu);
    b.wr(port_reg(port, TDY_RC_PORT_COR_STATUS), 0xFFFFu);
    b.wr(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS), all_root);
  };

  b.wr(TDY_RC_GLB_ECAM, (0xFFu << 8) | root_bus);
  b.wr(port_reg(port, TDY_RC_PORT_UNC_MASK), 0);
  b.wr(port_reg(port, TDY_RC_PORT_UNC_SEVERITY), TDY_RC_PORT_UNC_SEVERITY_RESET);
  b.wr(port_reg(port, TDY_RC_PORT_COR_MASK), TDY_RC_PORT_COR_MASK_RESET);
  b.wr(port_reg(port, TDY_RC_PORT_DPC_CTL), 0);
  b.cfg_wr(port, kCfgDevCtl, 0x001F, 0x1);
  clear();

  // Correctable: own bad TLP with a received ERR_COR
  Bench::Event bad_tlp;
  bad_tlp.source = 0;
  bad_tlp.cor = TDY_RC_COR_BAD_TLP;
  b.inject_with_message(port, bad_tlp, 1, 0x0730);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)),
             TDY_RC_ROOT_COR_RCVD | TDY_RC_ROOT_MULTI_COR_RCVD, "own and received ERR_COR in one cycle");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ERR_SRC_ID)) & 0xFFFF, own_id, "own correctable ID first");
  clear();

  // Uncorrectable: own non-fatal with a received ERR_FATAL
  Bench::Event ecrc;
  ecrc.source = 1;
  ecrc.unc = TDY_RC_UNC_ECRC;
  b.inject_with_message(port, ecrc, 3, 0x0738);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)),
             TDY_RC_ROOT_UNC_RCVD | TDY_RC_ROOT_MULTI_UNC_RCVD | TDY_RC_ROOT_NONFATAL_RCVD |
                 TDY_RC_ROOT_FATAL_RCVD,
             "own non-fatal and received ERR_FATAL in one cycle");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ERR_SRC_ID)) >> 16, own_id, "own uncorrectable ID first");
  clear();

  // Own fatal with a received ERR_NONFATAL
  Bench::Event malformed;
  malformed.source = 1;
  malformed.unc = TDY_RC_UNC_MALFORMED;
  b.inject_with_message(port, malformed, 2, 0x0740);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)),
             TDY_RC_ROOT_UNC_RCVD | TDY_RC_ROOT_MULTI_UNC_RCVD | TDY_RC_ROOT_FIRST_UNC_FATAL |
                 TDY_RC_ROOT_NONFATAL_RCVD | TDY_RC_ROOT_FATAL_RCVD,
             "own fatal first, received ERR_NONFATAL second");
  clear();

  // Own fatal and own non-fatal in one event count as two errors. Which one
  // is first is not specified, so FIRST_UNC_FATAL is not compared.
  Bench::Event both;
  both.source = 1;
  both.unc = TDY_RC_UNC_MALFORMED | TDY_RC_UNC_ECRC;
  b.inject(port, both);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS)) & ~uint32_t(TDY_RC_ROOT_FIRST_UNC_FATAL),
             TDY_RC_ROOT_UNC_RCVD | TDY_RC_ROOT_MULTI_UNC_RCVD | TDY_RC_ROOT_NONFATAL_RCVD |
                 TDY_RC_ROOT_FATAL_RCVD,
             "own fatal and non-fatal in one cycle");
  clear();

  // Containment REASON of each trigger
  Bench::Event down;
  down.source = 0;
  down.unc = TDY_RC_UNC_SURPRISE_DOWN;
  Bench::Event stall;
  stall.source = 0;
  stall.unc = TDY_RC_UNC_TX_STALL;
  Bench::Event down_stall;
  down_stall.source = 0;
  down_stall.unc = TDY_RC_UNC_SURPRISE_DOWN | TDY_RC_UNC_TX_STALL;
  Bench::Event stall_malformed;
  stall_malformed.source = 1;
  stall_malformed.unc = TDY_RC_UNC_TX_STALL | TDY_RC_UNC_MALFORMED;
  b.wr(port_reg(port, TDY_RC_PORT_DPC_CTL), TDY_RC_DPC_TRIGGER_FATAL);
  b.check(b.inject(port, down), "surprise down triggers");
  b.check_eq(b.dpc_reason(), 3, "REASON surprise down");
  b.check(b.inject(port, stall), "transmit stall triggers");
  b.check_eq(b.dpc_reason(), 4, "REASON transmit stall");
  b.check(b.inject(port, down_stall), "surprise down and stall trigger");
  b.check_eq(b.dpc_reason(), 3, "REASON surprise down before transmit stall");
  b.check(b.inject(port, stall_malformed), "stall and malformed trigger");
  b.check_eq(b.dpc_reason(), 4, "REASON transmit stall before another error");
  b.check(b.inject(port, malformed), "malformed triggers");
  b.check_eq(b.dpc_reason(), 0, "REASON another uncorrectable error");
  b.check(b.inject_with_message(port, down, 3, 0x0748), "ERR_FATAL with surprise down triggers");
  b.check_eq(b.dpc_reason(), 2, "REASON ERR_FATAL before surprise down");
  b.check(!b.inject_with_message(port, ecrc, 2, 0x0750), "ERR_NONFATAL at the fatal-only trigger");
  b.wr(port_reg(port, TDY_RC_PORT_DPC_CTL), TDY_RC_DPC_TRIGGER_NONFATAL);
  b.check(b.inject_with_message(port, stall, 2, 0x0758), "ERR_NONFATAL with a stall triggers");
  b.check_eq(b.dpc_reason(), 1, "REASON ERR_NONFATAL before transmit stall");
  b.check(b.inject(port, ecrc), "non-fatal error triggers at TRIGGER_EN 2");
  b.check_eq(b.dpc_reason(), 0, "REASON of a non-fatal error");
  // A stall made non-fatal still names itself at TRIGGER_EN 2
  b.wr(port_reg(port, TDY_RC_PORT_UNC_SEVERITY),
       TDY_RC_PORT_UNC_SEVERITY_RESET & ~uint32_t(TDY_RC_UNC_TX_STALL));
  b.check(b.inject(port, stall), "non-fatal stall triggers at TRIGGER_EN 2");
  b.check_eq(b.dpc_reason(), 4, "REASON of a non-fatal stall");
  // Masked, it neither triggers nor names the reason
  b.wr(port_reg(port, TDY_RC_PORT_UNC_MASK), TDY_RC_UNC_SURPRISE_DOWN);
  b.check(b.inject(port, down_stall), "stall with masked surprise down triggers");
  b.check_eq(b.dpc_reason(), 4, "REASON ignores a masked surprise down");

  b.wr(port_reg(port, TDY_RC_PORT_UNC_MASK), 0);
  b.wr(port_reg(port, TDY_RC_PORT_UNC_SEVERITY), TDY_RC_PORT_UNC_SEVERITY_RESET);
  b.wr(port_reg(port, TDY_RC_PORT_DPC_CTL), 0);
  b.cfg_wr(port, kCfgDevCtl, 0x0010, 0x1);
  clear();
}

// FIRST ERROR LOG
// Two events of one port, each from its own source, in one cycle or in two
// cycles running, in both orders. The expected log comes from the rule: the
// earlier event logs, and in one cycle the lower source index logs.
struct LogEvent {
  unsigned source;
  unsigned bit;
  uint32_t hdr0;
};

void clear_port_errors(Bench& b, unsigned port) {
  b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), 0xFFFFFFFFu);
  b.wr(port_reg(port, TDY_RC_PORT_COR_STATUS), 0xFFFFu);
  b.wr(port_reg(port, TDY_RC_PORT_ROOT_ERR_STATUS), 0x7Fu);
}

Bench::Event log_event(const LogEvent& e) {
  Bench::Event out;
  out.source = e.source;
  out.unc = 1u << e.bit;
  out.hdr_valid = true;
  out.hdr[0] = e.hdr0;
  out.hdr[1] = e.hdr0 ^ 0x01010101u;
  out.hdr[2] = e.hdr0 ^ 0x02020202u;
  out.hdr[3] = e.hdr0 ^ 0x03030303u;
  return out;
}

// DW 3 of a 3 DW header (Fmt 000b or 010b) is logged as zero
uint32_t logged_dw(const Bench::Event& e, int i) {
  unsigned fmt = e.hdr[0] >> 29;
  bool three_dw = fmt == 0 || fmt == 2;
  return (i == 3 && three_dw) ? 0 : e.hdr[i];
}

void check_log(Bench& b, unsigned port, const LogEvent& want, const std::string& what) {
  Bench::Event e = log_event(want);
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_FIRST_ERR)), want.bit, what + ": first error pointer");
  for (int i = 0; i < 4; i++) {
    b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_HDR_LOG(i))), logged_dw(e, i), what + ": header log DW");
  }
}

void test_first_error(Bench& b) {
  const unsigned port = 2;
  b.wr(port_reg(port, TDY_RC_PORT_UNC_MASK), 0);
  b.wr(port_reg(port, TDY_RC_PORT_DPC_CTL), 0);
  clear_port_errors(b, port);

  // Source pairs as in the port: check stage and inbound DMA, completion and tag units
  const unsigned pairs[][2] = {{1, 6}, {6, 1}, {3, 4}, {4, 3}};
  const LogEvent first_kind = {0, 18, 0xF1000000u};   // malformed
  const LogEvent second_kind = {0, 15, 0xC2000000u};  // completer abort
  for (auto& pair : pairs) {
    for (int gap = 0; gap <= 2; gap++) {
      LogEvent one = first_kind, two = second_kind;
      one.source = pair[0];
      two.source = pair[1];
      one.hdr0 |= (pair[0] << 8) | gap;
      two.hdr0 |= (pair[1] << 8) | gap;
      char what[64];
      std::snprintf(what, sizeof(what), "sources %u then %u, %d cycles apart", pair[0], pair[1], gap);

      b.top()->i_evt_port = port;
      b.set_event_a(log_event(one));
      if (gap == 0) b.set_event_b(log_event(two));
      b.tick();
      b.top()->i_evt_a_valid = 0;
      b.top()->i_evt_b_valid = 0;
      for (int i = 1; i < gap; i++) b.tick();
      if (gap != 0) {
        b.set_event_b(log_event(two));
        b.tick();
        b.top()->i_evt_b_valid = 0;
      }
      b.settle_dpc(port);

      const LogEvent& want = (gap != 0 || one.source < two.source) ? one : two;
      b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_UNC_STATUS)),
                 (1u << one.bit) | (1u << two.bit), std::string(what) + ": both status bits");
      check_log(b, port, want, what);
      clear_port_errors(b, port);
    }
  }

  // A clear of the logged bit and a new event reaching the unit in one cycle.
  // The port bank write reaches tdy_err one cycle after the first access edge
  // of the APB write, so an event driven at that edge meets it. An event
  // driven one cycle earlier finds the log taken and is not logged.
  const LogEvent old_event = {1, 12, 0x0D000000u};   // poisoned
  const LogEvent new_event = {5, 22, 0x0E000000u};   // transmit stall
  for (int offset = -1; offset <= 1; offset++) {
    char what[64];
    std::snprintf(what, sizeof(what), "clear and new event, offset %d", offset);
    b.inject(port, log_event(old_event));
    check_log(b, port, old_event, std::string(what) + ", old event");
    b.top()->i_evt_port = port;
    b.top()->i_apb_psel = 1;
    b.top()->i_apb_penable = 0;
    b.top()->i_apb_pwrite = 1;
    b.top()->i_apb_paddr = port_reg(port, TDY_RC_PORT_UNC_STATUS);
    b.top()->i_apb_pwdata = 1u << old_event.bit;
    b.top()->i_apb_pstrb = 0xF;
    if (offset == -1) b.set_event_a(log_event(new_event));
    b.tick();
    b.top()->i_evt_a_valid = 0;
    b.top()->i_apb_penable = 1;
    if (offset == 0) b.set_event_a(log_event(new_event));
    b.tick();
    b.top()->i_evt_a_valid = 0;
    b.top()->eval();
    b.check(b.top()->o_apb_pready, std::string(what) + ": write completes");
    if (offset == 1) b.set_event_a(log_event(new_event));
    b.tick();
    b.top()->i_evt_a_valid = 0;
    b.top()->i_apb_psel = 0;
    b.top()->i_apb_penable = 0;
    b.settle_dpc(port);
    b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_UNC_STATUS)), 1u << new_event.bit,
               std::string(what) + ": status");
    if (offset >= 0) {
      check_log(b, port, new_event, what);
    } else {
      b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_FIRST_ERR)), old_event.bit,
                 std::string(what) + ": log of the cleared error left");
    }
    clear_port_errors(b, port);
  }

  // A masked error with the bit of a cleared log does not hold the log
  b.inject(port, log_event(old_event));
  b.wr(port_reg(port, TDY_RC_PORT_UNC_STATUS), 1u << old_event.bit);
  b.wr(port_reg(port, TDY_RC_PORT_UNC_MASK), 1u << old_event.bit);
  b.inject(port, log_event(old_event));
  b.wr(port_reg(port, TDY_RC_PORT_UNC_MASK), 0);
  b.inject(port, log_event(new_event));
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_UNC_STATUS)),
             (1u << old_event.bit) | (1u << new_event.bit), "masked repeat: status");
  check_log(b, port, new_event, "masked repeat of a cleared error");
  clear_port_errors(b, port);
}

// CONFIGURATION HEADER
void test_config(Bench& b) {
  for (unsigned p = 0; p < kPorts; p++) {
    b.check_eq(b.cfg_rd(p, kCfgId), (uint32_t(TDY_RC_CFG_DEVICE_ID) << 16) | TDY_RC_CFG_VENDOR_ID,
               "vendor and device ID");
    b.check_eq(b.cfg_rd(p, kCfgClass), TDY_RC_CFG_CLASS_CODE << 8, "class code and revision");
    b.check_eq((b.cfg_rd(p, kCfgHeaderType) >> 16) & 0xFF, 0x01, "header type 1");
    b.check_eq(b.cfg_rd(p, kCfgCommand), 0x00100000u, "command zero, capabilities list");
    b.check_eq(b.cfg_rd(p, kCfgBar0), 0, "no BAR");
    b.check_eq(b.cfg_rd(p, kCfgCapPtr), TDY_RC_CFG_PCIE_CAP, "capability pointer");
    uint32_t pcie = b.cfg_rd(p, TDY_RC_CFG_PCIE_CAP);
    b.check_eq(pcie & 0xFF, 0x10, "PCI Express capability ID");
    b.check_eq((pcie >> 8) & 0xFF, TDY_RC_CFG_MSI_CAP, "next is MSI");
    b.check_eq((pcie >> 16) & 0xFF, 0x42, "version 2 root port");
    b.check_eq((pcie >> 24) & 1, TB_FULL_BUILD ? 1 : 0, "slot implemented");
    uint32_t msi = b.cfg_rd(p, TDY_RC_CFG_MSI_CAP);
    b.check_eq(msi & 0xFFFF, 0x0005, "MSI capability, end of list");
    b.check_eq(msi >> 16, 0x0180, "MSI 64-bit, per-vector masking, one vector, disabled");
    b.check_eq(b.cfg_rd(p, kCfgDevCap), 0x00008022u, "device capabilities");
    b.check_eq(b.cfg_rd(p, kCfgDevCtl), 0x00002910u, "device control reset");
    uint32_t link_cap = b.cfg_rd(p, kCfgLinkCap);
    b.check_eq(link_cap & 0xF, 4, "max speed 16 GT/s");
    b.check_eq((link_cap >> 4) & 0x3F, 4, "max width x4");
    b.check_eq((link_cap >> 20) & 1, 1, "DLL link active reporting");
    b.check_eq(link_cap >> 24, p, "port number");
    b.check_eq(b.cfg_rd(p, kCfgRootCtl), 0x00010000u, "root capabilities CRS SV");
    b.check_eq(b.cfg_rd(p, kCfgRootStatus), 0, "root status zero");
    b.check_eq(b.cfg_rd(p, kCfgDevCap2), 0x00030020u, "device capabilities 2");
    b.check_eq(b.cfg_rd(p, kCfgLinkCap2), 0x1Eu, "supported speeds");
    b.check_eq(b.cfg_rd(p, kCfgLinkCtl2), 4, "target speed 16 GT/s");
    b.check_eq(b.cfg_rd(p, 0x100), 0, "extended space reads zero");
    b.check_eq(b.cfg_rd(p, 0xFFC), 0, "last DW reads zero");
    // Closed windows after reset
    b.check_eq(b.cfg_rd(p, kCfgIo), 0x000001F1u, "I/O base above limit");
    b.check_eq(b.cfg_rd(p, kCfgMem), 0x0000FFF0u, "memory base above limit");
    b.check_eq(b.cfg_rd(p, kCfgPref), 0x0001FFF1u, "prefetchable base above limit");
    uint32_t slot_cap = b.cfg_rd(p, kCfgSlotCap);
    uint32_t slot = b.cfg_rd(p, kCfgSlotCtl);
    if (TB_FULL_BUILD) {
      b.check_eq(slot_cap, (p << 19) | (1u << 18) | 0x60u, "slot capabilities");
      b.check_eq(slot, 0, "slot status with nothing present");
    } else {
      b.check_eq(slot_cap, 0, "no slot capabilities");
      b.check_eq(slot, 0x00400000u, "presence detect state 1 without a slot");
    }
  }

  // Bus numbers with byte enables
  const unsigned port = 2;
  b.top()->i_sel_port = port;
  b.cfg_wr(port, kCfgBus, 0xFF030201u);
  b.check_eq(b.cfg_rd(port, kCfgBus), 0x00030201u, "bus numbers");
  b.cfg_wr(port, kCfgBus, 0x00000700u, 0x2);
  b.check_eq(b.cfg_rd(port, kCfgBus), 0x00030701u, "secondary bus only");
  b.top()->eval();
  b.check_eq(b.top()->o_br_bus, 0x030701u, "bus numbers exported");
  b.check_eq(b.cfg_rd(1, kCfgBus), 0, "other port's bus numbers");

  // Windows exported as inclusive byte addresses
  b.cfg_wr(port, kCfgMem, 0xC010C000u);
  b.cfg_wr(port, kCfgPref, 0x0011F001u);
  b.cfg_wr(port, kCfgPrefBaseUpper, 0x00000004u);
  b.cfg_wr(port, kCfgPrefLimitUpper, 0x00000005u);
  b.cfg_wr(port, kCfgIo, 0x000020E1u);
  b.cfg_wr(port, kCfgIoUpper, 0x00030002u);
  b.top()->eval();
  b.check_eq(b.top()->o_br_mem, (uint64_t(0xC0000000u) << 32) | 0xC01FFFFFu, "memory window");
  b.check_eq(b.top()->o_br_pref_base, 0x00000004F0000000ull, "prefetchable base");
  b.check_eq(b.top()->o_br_pref_limit, 0x00000005001FFFFFull, "prefetchable limit");
  b.check_eq(b.top()->o_br_io, (uint64_t(0x0002E000u) << 32) | 0x00032FFFu, "I/O window");
  b.check_eq(b.cfg_rd(port, kCfgMem), 0xC010C000u, "memory base and limit read-back");
  b.check_eq(b.cfg_rd(port, kCfgPref), 0x0011F001u, "prefetchable read-back");
  b.check_eq(b.cfg_rd(port, kCfgIo), 0x000021E1u, "I/O read-back");

  // Command, device control and the exported enables
  b.cfg_wr(port, kCfgCommand, 0xFFFFFFFFu);
  b.check_eq(b.cfg_rd(port, kCfgCommand), 0x00100547u, "command writable bits");
  b.cfg_wr(port, kCfgDevCtl, 0x0000FFFFu);
  b.check_eq(b.cfg_rd(port, kCfgDevCtl), 0x0000795Fu, "device control, MPS clamped to 512");
  b.cfg_wr(port, kCfgDevCtl2, 0xFFFFFFFFu);
  b.check_eq(b.cfg_rd(port, kCfgDevCtl2), 0x00001020u, "device control 2 writable bits");
  b.cfg_wr(port, kCfgRootCtl, 0x00000010u);
  b.top()->eval();
  {
    uint32_t flags = b.top()->o_br_flags;
    b.check_eq((flags >> 19) & 7, 2, "MPS export");
    b.check_eq((flags >> 16) & 7, 7, "MRRS export");
    b.check_eq((flags >> 13) & 7, 7, "I/O, memory, bus master enables");
    b.check_eq((flags >> 12) & 1, 1, "SERR enable");
    b.check_eq((flags >> 10) & 3, 3, "tag enables");
    b.check_eq((flags >> 8) & 1, 1, "CRS SV enable");
    b.check_eq((flags >> 4) & 0xF, 0xF, "reporting enables");
    b.check_eq(flags & 2, 2, "ARI forwarding");
  }

  // Link control: retrain pulse, disable and hot reset levels
  b.top()->i_link_up = 0;
  for (int i = 0; i < 3; i++) b.tick();
  b.check_eq(b.top()->o_link_disable & (1u << port), 0, "no disable after link down");
  b.top()->i_lcfg_valid = 1u << port;
  b.top()->i_lcfg_write = 1;
  b.top()->i_lcfg_dw_addr = kCfgLinkCtl >> 2;
  b.top()->i_lcfg_be = 0x1;
  b.top()->i_lcfg_wdata = 0x20;
  b.tick();
  b.top()->i_lcfg_valid = 0;
  b.top()->eval();
  b.check_eq(b.top()->o_link_retrain, 1u << port, "retrain pulse");
  b.tick();
  b.check_eq(b.top()->o_link_retrain, 0, "retrain pulse ends");
  b.check_eq(b.cfg_rd(port, kCfgLinkCtl) & 0x20, 0, "retrain reads zero");
  b.cfg_wr(port, kCfgLinkCtl, 0x10, 0x1);
  b.check_eq(b.top()->o_link_disable, 1u << port, "link disable level");
  b.cfg_wr(port, kCfgLinkCtl, 0x00, 0x1);
  b.check_eq(b.top()->o_link_disable, 0, "link disable released");
  b.cfg_wr(port, kCfgBridgeCtl, 0x00400000u, 0x4);
  b.check_eq(b.top()->o_hot_reset, 1u << port, "secondary bus reset");
  b.cfg_wr(port, kCfgBridgeCtl, 0, 0x4);
  b.check_eq(b.top()->o_hot_reset, 0, "secondary bus reset released");

  // Link status from the MAC
  b.top()->i_link_up = 1u << port;
  b.top()->i_link_width = uint32_t(4) << (6 * port);
  b.top()->i_link_speed = uint32_t(4) << (4 * port);
  b.top()->i_dl_up = 1u << port;
  b.top()->i_fence = 1u << port;
  b.tick();
  b.check_eq(b.cfg_rd(port, kCfgLinkCtl) >> 16, 0x2044u, "link status");
  b.check_eq(b.rd(port_reg(port, TDY_RC_PORT_LINK_STATUS)),
             (4u << 16) | (4u << 8) | (1u << 3) | (3u << 1) | 1u, "LINK_STATUS register");

  // Slot events
  if (TB_FULL_BUILD) {
    uint32_t slot = b.cfg_rd(port, kCfgSlotCtl);
    b.check_eq(slot >> 16, 0x0100u, "data link layer state changed");
    b.top()->i_slot_present = 1u << port;
    b.tick();
    slot = b.cfg_rd(port, kCfgSlotCtl);
    b.check_eq(slot >> 16, 0x0148u, "presence detect changed and state");
    b.cfg_wr(port, kCfgSlotCtl, 0x00081028u);
    slot = b.cfg_rd(port, kCfgSlotCtl);
    b.check_eq(slot, 0x01401028u, "presence changed cleared, controls set");
    b.cfg_wr(port, kCfgSlotCtl, 0x01001028u, 0x7);
    b.check_eq(b.cfg_rd(port, kCfgSlotCtl) >> 16, 0x0140u, "W1C needs its byte enable");
    b.cfg_wr(port, kCfgSlotCtl, 0x01001028u, 0xF);
    b.check_eq(b.cfg_rd(port, kCfgSlotCtl) >> 16, 0x0040u, "state changed cleared");
  } else {
    b.top()->i_slot_present = 1u << port;
    b.tick();
    b.check_eq(b.cfg_rd(port, kCfgSlotCtl), 0x00400000u, "no slot events without hot-plug");
  }

  // MSI capability
  b.cfg_wr(port, kCfgMsiAddr, 0xFEE0100Fu);
  b.cfg_wr(port, kCfgMsiAddrUpper, 0x00000001u);
  b.cfg_wr(port, kCfgMsiData, 0xABCD1234u);
  b.cfg_wr(port, TDY_RC_CFG_MSI_CAP, 0x00710000u);
  b.check_eq(b.cfg_rd(port, TDY_RC_CFG_MSI_CAP) >> 16, 0x0181u, "MSI enable only");
  b.check_eq(b.cfg_rd(port, kCfgMsiAddr), 0xFEE0100Cu, "MSI address DW aligned");
  b.check_eq(b.cfg_rd(port, kCfgMsiData), 0x1234u, "MSI data 16 bits");
  b.top()->eval();
  b.check_eq(b.top()->o_cfg_msi_addr, 0x00000001FEE0100Cull, "MSI address export");
  b.check_eq(b.top()->o_cfg_msi, (1u << 16) | 0x1234u, "MSI enable and data export");

  // Mask and pending bits of the one vector; the message unit is tied off
  // here, so nothing is pending
  b.check_eq(b.cfg_rd(port, kCfgMsiMask), 0, "MSI mask reset");
  b.cfg_wr(port, kCfgMsiMask, 0xFFFFFFFFu);
  b.check_eq(b.cfg_rd(port, kCfgMsiMask), 1, "MSI mask, one bit writable");
  b.top()->eval();
  b.check_eq(b.top()->o_cfg_msi_mask, 1, "MSI mask export");
  b.cfg_wr(port, kCfgMsiMask, 0x00000000u);
  b.check_eq(b.cfg_rd(port, kCfgMsiMask), 0, "MSI mask cleared");
  b.cfg_wr(port, kCfgMsiPending, 0xFFFFFFFFu);
  b.check_eq(b.cfg_rd(port, kCfgMsiPending), 0, "MSI pending read only");

  // Stored-only fields
  b.cfg_wr(port, kCfgHeaderType, 0xFFFFFFFFu);
  b.check_eq(b.cfg_rd(port, kCfgHeaderType), 0x000100FFu, "cache line size stored, header type 1");
  b.cfg_wr(port, kCfgHeaderType, 0x00000040u, 0x1);
  b.check_eq(b.cfg_rd(port, kCfgHeaderType), 0x00010040u, "cache line size");
  b.cfg_wr(port, kCfgLinkCtl2, 0xFFFFFFFFu);
  b.check_eq(b.cfg_rd(port, kCfgLinkCtl2), 0xF, "target link speed, four bits");
  b.cfg_wr(port, kCfgLinkCtl2, 0x00000003u, 0x1);
  b.check_eq(b.cfg_rd(port, kCfgLinkCtl2), 3, "target link speed 8 GT/s");

  // Read-only dwords ignore writes
  b.cfg_wr(port, kCfgId, 0x12345678u);
  b.check_eq(b.cfg_rd(port, kCfgId), (uint32_t(TDY_RC_CFG_DEVICE_ID) << 16) | TDY_RC_CFG_VENDOR_ID,
             "IDs read only");
  b.cfg_wr(port, kCfgLinkCap, 0xFFFFFFFFu);
  b.check_eq(b.cfg_rd(port, kCfgLinkCap) >> 24, port, "link capabilities read only");
  b.cfg_wr(port, 0x100, 0xFFFFFFFFu);
  b.check_eq(b.cfg_rd(port, 0x100), 0, "extended space ignores writes");

  // Slot Power Limit Value and Scale, with its write pulse for the message unit
  b.check_eq((b.cfg_rd(port, kCfgSlotCap) >> 7) & 0x3FF, 0, "slot power limit reset");
  b.top()->i_lcfg_valid = 1u << port;
  b.top()->i_lcfg_write = 1;
  b.top()->i_lcfg_dw_addr = kCfgSlotCap >> 2;
  b.top()->i_lcfg_be = 0xF;
  b.top()->i_lcfg_wdata = 0xFFFFFFFFu;
  b.top()->eval();
  b.check_eq(b.top()->o_cfg_slot_power >> 10, TB_FULL_BUILD ? 1 : 0, "slot power write pulse with a slot");
  b.tick();
  b.top()->i_lcfg_valid = 0;
  b.top()->eval();
  b.check_eq(b.top()->o_cfg_slot_power >> 10, 0, "slot power write pulse ends");
  b.tick();
  uint32_t slot_cap = b.cfg_rd(port, kCfgSlotCap);
  if (TB_FULL_BUILD) {
    b.check_eq(slot_cap, (port << 19) | (1u << 18) | (0x3FFu << 7) | 0x60u, "slot power limit written");
    b.check_eq(b.top()->o_cfg_slot_power & 0x3FF, 0x3FF, "slot power export");
    b.cfg_wr(port, kCfgSlotCap, 0x00004B00u, 0x3);
    b.check_eq((b.cfg_rd(port, kCfgSlotCap) >> 7) & 0x3FF, 0x296, "slot power value 96h, scale 2 kept");
  } else {
    b.check_eq(slot_cap, 0, "no slot power limit without a slot");
    b.check_eq(b.top()->o_cfg_slot_power & 0x3FF, 0, "no slot power export");
  }

  b.top()->i_link_up = 0;
  b.top()->i_dl_up = 0;
  b.top()->i_fence = 0;
  b.top()->i_slot_present = 0;
}

// RESET BEHAVIOUR
void test_reset_hold(Bench& b) {
  // Link up on ports 0 and 3 through reset
  b.top()->i_link_up = 0x9;
  b.top()->i_dl_up = 0x9;
  b.top()->i_rst_n = 0;
  b.top()->i_apb_psel = 1;
  b.top()->i_apb_penable = 1;
  b.top()->i_lcfg_valid = 0xF;
  for (int i = 0; i < 5; i++) {
    b.tick();
    b.check_eq(b.top()->o_apb_pready, 0, "PREADY low in reset");
    b.check_eq(b.top()->o_lcfg_ready, 0, "lcfg ready low in reset");
    b.check_eq(b.top()->o_link_disable, 0xF, "disable asserted in reset");
  }
  b.idle_inputs();
  b.top()->i_rst_n = 1;
  for (int i = 0; i < 40; i++) {
    b.tick();
    b.check_eq(b.top()->o_link_disable, 0x9, "disable held on links that stayed up");
  }
  b.check_eq(b.cfg_rd(0, kCfgLinkCtl) & 0x10, 0, "Link Disable bit itself stays 0");
  b.top()->i_link_up = 0x1;
  b.tick();
  b.tick();
  b.check_eq(b.top()->o_link_disable, 0x1, "port 3 released after link down");
  b.top()->i_link_up = 0x9;
  for (int i = 0; i < 5; i++) b.tick();
  b.check_eq(b.top()->o_link_disable, 0x1, "port 3 stays released when the link returns");
  b.top()->i_link_up = 0x0;
  b.tick();
  b.tick();
  b.check_eq(b.top()->o_link_disable, 0, "port 0 released after link down");
  b.check_eq(b.cfg_rd(3, kCfgSlotCtl) >> 16, TB_FULL_BUILD ? 0x0000u : 0x0040u,
             "a link that stayed up through reset is not a DL change");
  b.top()->i_dl_up = 0;

  // Reset in the middle of an APB write leaves the register at its reset value
  b.top()->i_apb_psel = 1;
  b.top()->i_apb_pwrite = 1;
  b.top()->i_apb_paddr = TDY_RC_GLB_ERR_RSP;
  b.top()->i_apb_pwdata = 0x1;
  b.top()->i_apb_pstrb = 0xF;
  b.tick();
  b.top()->i_apb_penable = 1;
  b.top()->i_rst_n = 0;
  b.tick();
  b.tick();
  b.check_eq(b.top()->o_apb_pready, 0, "no completion across reset");
  b.idle_inputs();
  b.top()->i_rst_n = 1;
  // Access in the first cycle after reset
  b.check_eq(b.rd(TDY_RC_GLB_ERR_RSP), TDY_RC_GLB_ERR_RSP_RESET, "register at reset value");
  b.top()->i_rst_n = 0;
  b.tick();
  b.top()->i_rst_n = 1;
  b.check_eq(b.cfg_rd(1, kCfgId) & 0xFFFF, TDY_RC_CFG_VENDOR_ID, "lcfg in first cycle after reset");
}

// HOT-PLUG SLOT EVENTS
// Surprise removal with presence lost before the link, re-insertion with the
// link training afterwards, the enables and a change in the cycle of its clear.
void test_hotplug(Bench& b) {
  const unsigned port = 1;
  const uint32_t controls = 0x1028u;  // DLL State Changed, Hot-Plug Interrupt, Presence Changed
  auto hp_event = [&]() {
    b.top()->eval();
    return (b.top()->o_hp_event >> port) & 1u;
  };
  auto link_active = [&]() { return (b.cfg_rd(port, kCfgLinkCtl) >> 29) & 1u; };

  // A card present and its link up through reset
  b.idle_inputs();
  b.top()->i_slot_present = 1u << port;
  b.top()->i_link_up = 1u << port;
  b.top()->i_dl_up = 1u << port;
  b.reset(4);
  b.tick();
  b.tick();

  if (!TB_FULL_BUILD) {
    b.cfg_wr(port, kCfgSlotCtl, 0xFFFFFFFFu);
    for (int step = 0; step < 4; step++) {
      b.top()->i_slot_present = (step & 1) ? (1u << port) : 0;
      b.top()->i_dl_up = (step & 2) ? (1u << port) : 0;
      b.tick();
      b.check_eq(b.cfg_rd(port, kCfgSlotCtl), 0x00400000u, "no slot events without hot-plug");
      b.check_eq(hp_event(), 0, "no hot-plug event without hot-plug");
    }
    b.top()->i_link_up = 0;
    b.top()->i_dl_up = 0;
    b.top()->i_slot_present = 0;
    return;
  }

  b.check_eq(b.cfg_rd(port, kCfgSlotCtl), 0x00400000u, "present through reset, nothing changed");
  b.cfg_wr(port, kCfgSlotCtl, controls);
  b.check_eq(hp_event(), 0, "enables alone raise no event");

  // Removal: presence first, then the link
  b.top()->i_slot_present = 0;
  b.tick();
  b.check_eq(hp_event(), 1, "presence detect changed raises the event");
  b.check_eq(b.cfg_rd(port, kCfgSlotCtl), 0x00080000u | controls, "presence changed, slot empty");
  b.top()->i_link_up = 0;
  b.top()->i_dl_up = 0;
  b.tick();
  b.check_eq(b.cfg_rd(port, kCfgSlotCtl), 0x01080000u | controls, "link state changed as well");
  b.check_eq(link_active(), 0, "Data Link Layer Link Active clear");

  // Clearing one bit leaves the event to the other, each enable gates its bit
  b.cfg_wr(port, kCfgSlotCtl, 0x00080000u | controls);
  b.check_eq(b.cfg_rd(port, kCfgSlotCtl) >> 16, 0x0100u, "presence changed cleared");
  b.check_eq(hp_event(), 1, "event held by link state changed");
  b.cfg_wr(port, kCfgSlotCtl, controls & ~0x1000u);
  b.check_eq(hp_event(), 0, "DLL State Changed Enable gates its bit");
  b.cfg_wr(port, kCfgSlotCtl, controls & ~0x0020u);
  b.check_eq(hp_event(), 0, "Hot-Plug Interrupt Enable gates every event");
  b.cfg_wr(port, kCfgSlotCtl, controls);
  b.check_eq(hp_event(), 1, "event back with its enables");
  b.cfg_wr(port, kCfgSlotCtl, 0x01000000u | controls);
  b.check_eq(b.cfg_rd(port, kCfgSlotCtl), controls, "both changed bits cleared");
  b.check_eq(hp_event(), 0, "no event after the clears");

  // Re-insertion: presence, link training, then DL_Active
  b.top()->i_slot_present = 1u << port;
  b.tick();
  b.check_eq(b.cfg_rd(port, kCfgSlotCtl), 0x00480000u | controls, "presence changed, card present");
  b.check_eq(hp_event(), 1, "insertion raises the event");
  b.cfg_wr(port, kCfgSlotCtl, 0x00080000u | controls);
  b.check_eq(hp_event(), 0, "insertion event cleared");
  b.top()->i_link_up = 1u << port;
  for (int i = 0; i < 10; i++) b.tick();
  b.check_eq(b.cfg_rd(port, kCfgSlotCtl) >> 16, 0x0040u, "LinkUp alone is no link state change");
  b.top()->i_dl_up = 1u << port;
  b.tick();
  b.check_eq(b.cfg_rd(port, kCfgSlotCtl) >> 16, 0x0140u, "DL_Active sets link state changed");
  b.check_eq(link_active(), 1, "Data Link Layer Link Active set");
  b.check_eq(hp_event(), 1, "link up raises the event");
  b.cfg_wr(port, kCfgSlotCtl, 0x01000000u | controls);
  b.check_eq(hp_event(), 0, "link up event cleared");

  // A presence change in the cycle of a Presence Detect Changed clear wins
  b.top()->i_slot_present = 0;
  b.tick();
  b.top()->i_slot_present = 1u << port;
  b.top()->i_lcfg_valid = 1u << port;
  b.top()->i_lcfg_write = 1;
  b.top()->i_lcfg_dw_addr = kCfgSlotCtl >> 2;
  b.top()->i_lcfg_be = 0xF;
  b.top()->i_lcfg_wdata = 0x00080000u | controls;
  b.top()->eval();
  b.check_eq((b.top()->o_lcfg_ready >> port) & 1u, 1, "header ready for the clear");
  b.tick();
  b.top()->i_lcfg_valid = 0;
  b.tick();
  b.check_eq(b.cfg_rd(port, kCfgSlotCtl) >> 16, 0x0048u, "change wins over its clear");

  // A link change in the cycle of a DLL State Changed clear wins
  b.cfg_wr(port, kCfgSlotCtl, 0x00080000u | controls);
  b.top()->i_dl_up = 0;
  b.top()->i_lcfg_valid = 1u << port;
  b.top()->i_lcfg_write = 1;
  b.top()->i_lcfg_dw_addr = kCfgSlotCtl >> 2;
  b.top()->i_lcfg_be = 0xF;
  b.top()->i_lcfg_wdata = 0x01000000u | controls;
  b.tick();
  b.top()->i_lcfg_valid = 0;
  b.tick();
  b.check_eq(b.cfg_rd(port, kCfgSlotCtl) >> 16, 0x0140u, "link change wins over its clear");

  b.top()->i_link_up = 0;
  b.top()->i_slot_present = 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::mt19937 rng(kSeed);
  Bench b;
  b.top()->i_link_up = 0;
  b.top()->i_dl_up = 0;
  b.top()->i_slot_present = 0;
  b.top()->i_fence = 0;
  b.top()->i_link_width = 0;
  b.top()->i_link_speed = 0;
  b.top()->i_sel_port = 0;
  b.top()->i_sel_window = 0;
  b.reset(4);

  test_reset_values(b);
  test_read_write(b, rng);
  test_unmapped(b);
  test_errors(b);
  test_err_same_cycle(b);
  test_first_error(b);
  test_config(b);
  test_reset_hold(b);
  test_hotplug(b);

  std::printf("%d passed, %d failed\n", b.passed(), b.failed());
#if VM_COVERAGE
  Verilated::defaultContextp()->coveragep()->write();
#endif
  return b.failed() == 0 ? 0 : 1;
}
