#pragma once

#include "tb.h"

namespace tdy {

// INBOUND WINDOW USED BY THE CONTAINMENT TESTS
constexpr uint64_t INB_PCIE_BASE = 0x40000000ull;   // PCI Express side
constexpr uint64_t INB_AXI_BASE = 0x200000000ull;   // AXI side
constexpr int INB_SIZE_LOG2 = 28;
constexpr uint64_t INB_PORT_STRIDE = 0x01000000ull;
constexpr uint64_t INB_SLOT = 256;                  // one write per slot, never across 4 KB
constexpr uint64_t FENCE_SETTLE = 1000;             // a write accepted this long before a trigger must reach AXI

// ERROR MESSAGE CODES
constexpr uint8_t MSG_ERR_COR = 0x30;
constexpr uint8_t MSG_ERR_NONFATAL = 0x31;
constexpr uint8_t MSG_ERR_FATAL = 0x33;

struct InboundWrite {
  int port = 0;
  uint64_t index = 0;  // position in the port's stream
  uint64_t pcie_addr = 0;
  uint64_t axi_addr = 0;
  Bytes payload;
  uint64_t queued_cycle = 0;
  int64_t delivered_cycle = -1;  // end beat taken by the block
  int64_t delivered_order = -1;  // among the TLPs the port accepted
};

// A TLP as the block's MAC interface delivered it, in link-layer order
struct RxTlp {
  uint64_t cycle;  // end beat
  uint16_t seq;
  Tlp tlp;
  int64_t order;
};

class DpcBench {
 public:
  explicit DpcBench(Sim &sim);
  ~DpcBench();

  void setup_inbound();
  InboundWrite &write(int port, uint64_t delay, int bytes = 128);
  void queue_raw(int port, const Bytes &tlp, uint64_t delay);
  Tlp error_message(int port, uint8_t code, int device = 0) const;
  Tlp one_beat_write(int port, uint64_t pcie_addr) const;
  uint16_t requester(int port, int device = 0) const;

  // what reached the managers
  size_t landed_bytes(const InboundWrite &w) const;
  bool landed_whole(const InboundWrite &w) const;
  uint64_t landed_last_cycle(const InboundWrite &w) const;
  bool any_landed(uint64_t axi_addr, size_t bytes) const;

  // fence checks: the writes of a port accepted before the trigger reach
  // memory as a prefix, and nothing accepted at or after it does
  struct FenceResult {
    size_t before = 0, landed = 0, partial = 0, after = 0, after_landed = 0, torn = 0;
  };
  FenceResult check_fence(int port, size_t first, const std::function<bool(const InboundWrite &)> &before_trigger,
                          uint64_t must_land_before, const std::string &what);
  const RxTlp *find_rx(int port, const std::function<bool(const RxTlp &)> &match) const;

  std::vector<std::unique_ptr<InboundWrite>> writes[NUM_PORTS];
  std::vector<RxTlp> rx[NUM_PORTS];
  uint64_t reads_seen[NUM_PORTS] = {};   // MRd TLPs that reached the endpoint
  uint64_t disable_rise[NUM_PORTS] = {};  // last rising edge of o_link_disable
  uint64_t link_down_at[NUM_PORTS] = {};  // last fall of i_link_up
  uint64_t retrain_pulses[NUM_PORTS] = {};
  uint64_t double_writes = 0;             // a byte of the window written twice
  int writes_open[NUM_PORTS] = {};        // manager write bursts from AW to B
  int reads_open[NUM_PORTS] = {};         // manager read bursts from AR to the last R

 private:
  void monitor();
  void monitor_rx(int port);
  void monitor_managers();

  Sim &sim_;
  uint64_t next_slot_[NUM_PORTS] = {};
  uint64_t pattern_ = 1;
  std::map<uint64_t, InboundWrite *> by_addr_[NUM_PORTS];

  // receive reassembly
  Bytes rx_buf_[NUM_PORTS];
  bool rx_open_[NUM_PORTS] = {}, rx_dllp_[NUM_PORTS] = {};
  uint16_t rx_next_seq_[NUM_PORTS] = {};
  int64_t rx_order_[NUM_PORTS] = {};
  bool was_up_[NUM_PORTS] = {}, was_disabled_[NUM_PORTS] = {};

  // manager bursts
  struct Burst {
    uint64_t addr;
    int beats, size, done;
  };
  std::deque<Burst> aw_[2];
  std::map<uint64_t, std::pair<uint8_t, uint64_t>> landed_;  // AXI address to value and cycle
};

// CONTAINMENT REFERENCE MODEL
// Mirrors DPC_CTL, the error masks and severities the test programs, and
// predicts DPC_STATUS and the containment interrupt.
enum class DpcEvent { ERR_FATAL, ERR_NONFATAL, UNC_ERROR, SURPRISE_DOWN, TX_STALL, SOFTWARE };

class DpcModel {
 public:
  explicit DpcModel(Sim &sim) : sim_(sim) {}
  void set_ctl(int port, int trigger_en, bool cpl_ca = false, bool int_en = false);
  void set_unc_mask(int port, uint32_t mask);
  void set_unc_severity(int port, uint32_t severity);
  bool predicts_trigger(int port, DpcEvent event, int unc_bit = -1) const;
  bool event(int port, DpcEvent event, int unc_bit = -1);  // true when it triggers
  void sw_trigger(int port);
  void write_ctl(int port, int trigger_en, bool sw_trigger);  // the trigger sees the enable of its own write
  uint32_t read_status(int port);
  void check_status(int port, const std::string &when);
  uint64_t wait_not_busy(int port, uint64_t timeout);
  bool release(int port);  // write 1 to TRIGGER_STATUS, returns whether the model released
  void check_irq(int port, const std::string &when);
  void block_reset();

  struct Port {
    int trigger_en = 0;
    bool cpl_ca = false, int_en = false;
    uint32_t unc_mask = 0, unc_severity = 0x00462030u;
    bool status = false;
    int reason = 0;
    uint64_t trigger_cycle = 0;
  };
  Port port[NUM_PORTS];
  uint32_t last_status[NUM_PORTS] = {};

 private:
  Sim &sim_;
};

int dpc_reason_of(DpcEvent event);
uint16_t port_reg_addr(int port, uint32_t offset);
bool block_dl_active(Sim &sim, int port);
void wait_port_back(Sim &sim, int port, const std::string &what);  // link up at the endpoint and the block

}  // namespace tdy
