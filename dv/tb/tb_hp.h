#pragma once

#include "tb.h"

namespace tdy {

// ROOT PORT SLOT REGISTERS (PCI Express capability at ROOT_PCIE_CAP)
constexpr int CFG_PCIE_CAPS = ROOT_PCIE_CAP + 0x00;
constexpr int CFG_LINK_CONTROL = ROOT_PCIE_CAP + 0x10;
constexpr int CFG_SLOT_CAPS = ROOT_PCIE_CAP + 0x14;
constexpr int CFG_SLOT_CONTROL = ROOT_PCIE_CAP + 0x18;  // Slot Status in bits 31:16
constexpr uint32_t PCIE_CAPS_SLOT_IMPLEMENTED = 1u << 24;
constexpr uint32_t LINK_CONTROL_DISABLE = 1u << 4;
constexpr uint32_t SLOT_CAPS_SURPRISE = 1u << 5;
constexpr uint32_t SLOT_CAPS_HOTPLUG_CAPABLE = 1u << 6;
constexpr int SLOT_CAPS_POWER_VALUE_SHIFT = 7;
constexpr int SLOT_CAPS_POWER_SCALE_SHIFT = 15;
constexpr uint32_t SLOT_CAPS_POWER_MASK = 0x3FFu << 7;
constexpr uint32_t SLOT_CAPS_NO_COMMAND_COMPLETED = 1u << 18;
constexpr int SLOT_CAPS_SLOT_NUMBER_SHIFT = 19;
constexpr uint32_t SLOT_CTL_PDC_ENABLE = 1u << 3;
constexpr uint32_t SLOT_CTL_HP_INT_ENABLE = 1u << 5;
constexpr uint32_t SLOT_CTL_DLLSC_ENABLE = 1u << 12;
constexpr uint32_t SLOT_CTL_IMPLEMENTED = SLOT_CTL_PDC_ENABLE | SLOT_CTL_HP_INT_ENABLE | SLOT_CTL_DLLSC_ENABLE;
constexpr uint32_t SLOT_STS_PDC = 1u << 3;
constexpr uint32_t SLOT_STS_PDS = 1u << 6;
constexpr uint32_t SLOT_STS_DLLSC = 1u << 8;
constexpr uint32_t SLOT_STS_WITHOUT_SLOT = 0x0040;  // reduced build: Presence Detect State only
constexpr uint8_t MSG_SET_SLOT_POWER_LIMIT = 0x50;

// Slot register values that the configuration space document gives for a
// port, from the build and the fields software wrote
uint32_t expected_slot_caps(bool hotplug, int port, uint32_t power_fields);

// HOT-PLUG BENCH
// Drives slot presence, puts a new device behind a port, captures the root
// port MSIs on the managers and the Set_Slot_Power_Limit messages at the
// endpoints, and records the manager requests of each port.
class HpBench {
 public:
  explicit HpBench(Sim &sim);
  ~HpBench();

  // slot and device
  void set_present(int port, bool present) { sim_.macs[port]->slot_present = present; }
  void remove(int port);                                     // presence and link drop together
  // A new device with the link still down. The reference model knows the
  // device of the setup only, so the test checks the new one itself.
  Endpoint &insert(int port, std::unique_ptr<Endpoint> device);
  void release_link(int port) { sim_.macs[port]->release_at(sim_.cycle + 20); }

  // root port registers through ECAM
  uint32_t slot_status(int port);
  uint32_t slot_control(int port);
  void write_slot_control(int port, uint32_t control);
  void clear_slot_status(int port, uint32_t bits);
  void set_link_disable(int port, bool disable);
  void root_msi_setup(int port, uint16_t data);
  void root_msi_enable(int port, bool enable);
  void set_interrupt_disable(int port, bool disable);
  bool interrupt_status(int port);
  bool inta(int port) const { return (sim_.top->o_intx >> (4 * port)) & 1; }

  // root port MSIs seen, each checked against the programmed address and data
  uint64_t root_msis(int port) const { return msis_[port]; }
  uint64_t last_root_msi(int port) const { return last_msi_cycle_[port]; }

  // Set_Slot_Power_Limit messages that reached the device behind each port
  struct PowerMessage {
    uint64_t cycle;
    uint8_t value, scale;
  };
  std::vector<PowerMessage> power_messages[NUM_PORTS];
  uint64_t other_messages[NUM_PORTS] = {};

  // manager requests by port: cycle of the last new AW or AR valid
  uint64_t last_request[NUM_PORTS] = {};
  uint64_t requests[NUM_PORTS] = {};
  uint64_t inta_rises[NUM_PORTS] = {};

 private:
  void hook_device(int port, bool to_reference);
  void monitor();
  bool root_msi(uint64_t addr) const;
  uint64_t msi_addr(int port) const;

  Sim &sim_;
  std::vector<std::unique_ptr<Endpoint>> removed_;  // old devices, kept for hooks that still name them
  uint16_t msi_data_[NUM_PORTS] = {};
  uint64_t msis_[NUM_PORTS] = {};
  uint64_t last_msi_cycle_[NUM_PORTS] = {};
  bool aw_held_[2] = {}, ar_held_[2] = {};
  bool inta_was_[NUM_PORTS] = {};
  std::function<void(const MemBurst &)> next_aw_, next_w_, next_b_;
};

// ENUMERATION THROUGH THE BLOCK
// Runs the enumerator of the enum test from the root bus with outbound
// windows onto the given PCI bases and returns each function found, in scan
// order, as the enum test's expected-file lines describe it.
std::vector<std::string> enumerate_through_block(Sim &sim, uint64_t io_base, uint64_t mem_base, uint64_t pref_base);

// SWITCH OF THE ENUM TOPOLOGY AS A NEW DEVICE
// The switch and functions that the enum test builds from its topology file,
// to be connected behind an inserted device's link. The check enumerates
// through the block, compares every function with the expected file from
// cocotbext-pcie and reads each function's BAR0.
class EnumSwitchDevice {
 public:
  explicit EnumSwitchDevice(Sim &sim);
  ~EnumSwitchDevice();
  int port() const;                   // root port of the switch in the topology
  std::vector<int> empty_ports() const;  // root ports listed empty in the topology
  void connect(Endpoint &link);
  void tick();
  size_t enumerate_and_check();  // functions compared

 private:
  struct Parts;
  Sim &sim_;
  std::unique_ptr<Parts> parts_;
};

}  // namespace tdy
