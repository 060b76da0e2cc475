#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtdy_rc.h"
#include "verilated.h"

namespace tdy {

// SIZES
constexpr int NUM_PORTS = 4;
constexpr int BEAT_BYTES = 32;
constexpr int AXI_BYTES = 64;
constexpr int SEQ_MOD = 4096;
constexpr int CYCLES_PER_US = 320;

using Bytes = std::vector<uint8_t>;

struct TestFail : std::runtime_error {
  explicit TestFail(const std::string &what) : std::runtime_error(what) {}
};

std::string strf(const char *fmt, ...) __attribute__((format(printf, 1, 2)));
[[noreturn]] void fail(const std::string &why);
std::string hex(const Bytes &bytes);

// CRC
uint32_t lcrc32(uint16_t seq, const uint8_t *tlp, size_t len);
Bytes lcrc_bytes(uint32_t crc);
uint16_t dllp_crc16(const uint8_t *content);
uint32_t crc32_check_value();                     // of "123456789"
uint32_t ecrc32(const uint8_t *tlp, size_t len);  // Type bit 0 and EP taken as 1
void ecrc_append(Bytes &tlp, bool corrupt = false);  // sets TD
bool ecrc_good(const Bytes &tlp);                 // TD set and the last DW matches

// TLP FIELDS
enum TlpKind { K_MRD, K_MWR, K_CFG0_RD, K_CFG0_WR, K_CFG1_RD, K_CFG1_WR, K_IORD, K_IOWR, K_CPL, K_CPLD, K_MSG, K_OTHER };
enum FcType { FC_P = 0, FC_NP = 1, FC_CPL = 2 };
enum CplStatus { CPL_SC = 0, CPL_UR = 1, CPL_CRS = 2, CPL_CA = 4 };
constexpr uint8_t PREFIX_FMT = 4;  // Fmt of a TLP prefix DW
constexpr uint32_t PREFIX_TPH = 0x90000000;    // End-End TLP Prefix, TPH, ST[15:8] in bits 23:16
constexpr uint32_t PREFIX_PASID = 0x91000000;  // End-End TLP Prefix, PASID in bits 19:0

struct Tlp {
  uint8_t fmt = 0;
  uint8_t type = 0;
  uint16_t tag = 0;  // 10 bits
  bool td = false;
  bool ep = false;
  uint8_t attr = 0;  // bit 0 No Snoop, bit 1 Relaxed Ordering, bit 2 ID-Based Ordering
  uint8_t tc = 0;
  uint8_t at = 0;
  uint16_t length = 0;  // DWs, 0 means 1024
  uint16_t requester_id = 0;
  uint8_t first_be = 0;
  uint8_t last_be = 0;
  uint64_t addr = 0;
  uint16_t completer_id = 0;
  uint8_t status = 0;
  bool bcm = false;
  uint16_t byte_count = 0;
  uint8_t lower_addr = 0;
  uint8_t cfg_bus = 0, cfg_dev = 0, cfg_fn = 0;
  uint16_t cfg_reg = 0;  // byte offset of the DW
  Bytes payload;
  std::vector<uint32_t> prefixes;  // TLP prefix DWs ahead of the header
  bool bad_digest = false;  // sent with TD and a wrong digest, not packed

  TlpKind kind() const;
  FcType fc_type() const;
  int data_dws() const { return (fmt & 2) ? (length ? length : 1024) : 0; }
  Bytes pack() const;
  static Tlp unpack(const Bytes &bytes, bool strict = true);
  std::string str() const;
};

// Framed packets as seen on the MAC interface
struct Packet {
  bool dllp = false;
  bool err = false;  // error marker on the end beat
  Bytes bytes;       // TLP: STP token to LCRC, DLLP: 6 bytes
};

Packet frame_tlp(uint16_t seq, const Bytes &tlp);
Packet frame_dllp(const uint8_t content[4]);
Packet seq_dllp(uint8_t type, uint16_t seq);               // Ack 00h, Nak 10h
Packet fc_dllp(uint8_t type, uint32_t hdr, uint32_t data);  // InitFC and UpdateFC, VC0, no scale
uint16_t stp_seq(const Bytes &frame);
uint8_t initial_byte(int port, uint64_t offset);

class Sim;

// LINK AND MAC MODEL
struct LinkCfg {
  int latency = 40;             // cycles each way
  int bringup_cycles = 300;     // link up after disable or hot reset release
  int recovery_cycles = 60;     // pause of a retrain
  double tx_corrupt_rate = 0;   // TLPs from the block
  double rx_corrupt_rate = 0;   // TLPs into the block
  double dllp_drop_rate = 0;    // both directions
  double rx_gap_rate = 0.05;    // idle cycle inside a received packet
  double tx_stall_rate = 0.02;  // extra ready low cycles
  uint64_t tx_dllps_lost_until = 0;  // every DLLP from the block is lost before this cycle
};

struct Endpoint;

// MESSAGE CODES
constexpr uint8_t MSG_ASSERT_INTA = 0x20;    // pins A to D at 20h to 23h
constexpr uint8_t MSG_DEASSERT_INTA = 0x24;  // pins A to D at 24h to 27h
constexpr uint8_t MSG_PM_PME = 0x18;
constexpr uint8_t MSG_PME_TURN_OFF = 0x19;
constexpr uint8_t MSG_PME_TO_ACK = 0x1A;      // cocotbext-pcie's code, which the block follows
uint8_t message_type(uint8_t code);  // Type field with the routing of the code
inline uint8_t message_code(const Tlp &tlp) { return uint8_t((tlp.last_be << 4) | tlp.first_be); }

class MacPort {
 public:
  MacPort(Sim &sim, int port);
  void drive();
  void sample();
  void drop_link(uint64_t hold_cycles);  // surprise link loss
  void drop_mid_rx_packet(uint64_t hold_cycles) { drop_pending_ = true; drop_hold_ = hold_cycles; }
  void drop_mid_tx_packet(uint64_t hold_cycles) { drop_tx_pending_ = true; drop_hold_ = hold_cycles; }
  void push_to_block(const Packet &packet);
  void release_at(uint64_t cycle) { down_until_ = cycle; }
  bool up() const { return up_; }
  bool rx_busy() const { return !rx_pipe_.empty() || rx_pos_ >= 0; }
  void reset_model();

  LinkCfg cfg;
  Endpoint *ep = nullptr;
  uint64_t retrains = 0, downs = 0;
  uint64_t tx_tlps = 0, tx_dllps = 0, rx_tlps = 0, rx_dllps = 0;
  uint64_t tx_corrupted = 0, rx_corrupted = 0, dllps_dropped = 0;
  uint64_t rx_tlp_bytes = 0, tx_tlp_bytes = 0;  // TLP bytes on the wire, token to LCRC
  bool slot_present = true;
  std::function<void(int, const Packet &, uint64_t)> on_tx;  // every packet from the block, with its first cycle

 private:
  struct Timed {
    uint64_t due;
    Packet packet;
  };
  void take_down(uint64_t hold_cycles);
  void start_rx_packet();

  Sim &sim_;
  int port_;
  bool up_ = false;
  uint64_t down_until_ = UINT64_MAX;
  uint64_t recovery_until_ = 0;
  bool held_ = false;
  bool drop_pending_ = false;
  bool drop_tx_pending_ = false;
  uint64_t drop_hold_ = 0;

  // into the block
  double pull_budget_ = 0;
  std::deque<Timed> rx_pipe_;
  Packet rx_packet_;
  int rx_pos_ = -1;  // next beat of rx_packet_, -1 when idle
  bool rx_drove_ = false;
  uint64_t rx_start_cycle_ = 0;

  // out of the block
  double tx_budget_ = 0;
  bool tx_ready_ = false;
  bool tx_in_packet_ = false;
  Packet tx_packet_;
  uint64_t tx_start_cycle_ = 0;
  std::deque<Timed> tx_pipe_;
};

// ENDPOINT DATA LINK LAYER AND FUNCTION
struct DmaAttr {
  bool ro = false, ido = false, no_snoop = false, poisoned = false;
  uint8_t tc = 0, at = 0;
  int requester_id = -1;  // -1 for the endpoint's own ID (captured bus, device 0)
  uint8_t first_be = 0, last_be = 0;  // 0: from the byte range
  bool digest = false, bad_digest = false;
  uint8_t attr() const { return uint8_t(no_snoop | (ro << 1) | (ido << 2)); }
};

enum class Behaviour { NORMAL, UR, CA, POISON, DROP, LATE, MALFORMED, SPLIT64, DELAY, POISON_FIRST_LATE_REST, BAD_ECRC };

struct Region {
  uint64_t lo, hi;  // BAR offsets, hi exclusive
  Behaviour behaviour;
  uint64_t cycles;  // DELAY, LATE and SPLIT64
};

struct FcCredits {
  int hdr = 0;   // 0 means infinite in InitFC
  int data = 0;
};

struct Endpoint {
  Endpoint(Sim &sim, int port);
  void reset_function();   // hot reset or fresh start
  void reset_link();       // link down
  void receive(const Packet &packet);  // from the MAC, after link latency
  bool pull(Packet &out);  // next packet to the MAC
  void tick();             // once per cycle
  void link_up();

  // transaction layer
  void handle_request(const Tlp &tlp);
  void queue_tlp(const Tlp &tlp, uint64_t delay = 0, bool track = false);
  void send_unexpected_completion(uint16_t tag);
  uint32_t cfg_read_dw(int reg) const;
  void cfg_write_dw(int reg, uint32_t data, uint8_t be);
  uint64_t bar0() const;
  const Region *region_of(uint64_t offset) const;

  Sim &sim;
  int port;
  int dl_state = 0;  // 0 inactive, 1 FC1, 2 FC2, 3 active

  // modes
  bool send_acks = true;
  // Acks and Naks stop short of the first TLP for which hold_acks_at returns
  // true, and of every later one, until the link goes down
  std::function<bool(const Tlp &)> hold_acks_at;
  int ack_hold_seq = -1;  // sequence number of that TLP, -1 while none is held
  bool return_credits = true;
  bool hold_np_credits = false;  // NP credits are not returned, P credits still are
  bool finite_credits = false;
  // Completion credits are finite only with finite_cpl_credits, and go back
  // once every cpl_update_period cycles
  bool finite_cpl_credits = false;
  int cpl_update_period = 64;
  FcCredits advertise[3];
  double nullify_rate = 0;
  int replay_timeout = 600;
  int ack_latency = 24;
  bool ecrc_send = false;  // TD and a digest on every TLP queued
  bool digest_like_read = false;  // memory read completions carry a digest when the read did
  int ecrc_expect = -1;    // TD of TLPs from the block: -1 either, 0 clear, 1 set

  // function state
  uint16_t vendor_id = 0x1D5C;
  uint16_t device_id;
  uint32_t bar_size[6] = {1u << 20, 4096, 0, 0, 0, 0};
  Bytes config;
  Bytes memory;
  std::vector<Region> regions;
  int crs_remaining = 0;
  int mps_bytes = 128;
  std::function<void(int, const Tlp &)> on_request;  // scoreboard hook
  uint8_t captured_bus = 0;  // from the last CfgWr0

  // inbound DMA: requests towards the host and the completions that return
  uint64_t dma_write(uint64_t addr, const Bytes &data, const DmaAttr &attr = DmaAttr());
  int dma_read(uint64_t addr, int bytes, const DmaAttr &attr = DmaAttr());  // tag, -1 when none is free
  int dma_raw(Tlp tlp);  // sent as built, malformed ones included; a request gets a free tag, returned
  uint16_t dma_requester_id(const DmaAttr &attr) const;
  void send_message(uint8_t code, int requester_id = -1, uint64_t delay = 0);  // Msg without data, routing from the code
  int dma_reads_open() const { return dma_open; }
  int dma_tag_limit = 256;
  int dma_tag_first = 0, dma_tag_count = 256;  // own tags; 10-bit tags reach 1023
  std::function<void(int, const Bytes &)> on_sent;          // every new TLP, at its first transmission
  std::function<void(int, const Tlp &)> on_completion;      // completions received
  std::function<void(int, const Bytes &)> on_received;      // every new TLP from the block, digest included
  std::function<bool(const Tlp &)> on_memory_read;          // before a memory read is completed; false holds it back
  int completion_attr = -1;                                 // attributes of completions, -1 copies RO and IDO
  int completion_id = -1;                                   // Completer ID, -1 for the captured bus
  std::vector<bool> dma_tag_busy = std::vector<bool>(1024, false);
  int dma_open = 0;
  uint64_t dma_sent = 0, dma_completions = 0;

  // transmit side
  uint16_t next_seq = 0, ackd_seq = SEQ_MOD - 1;
  struct Sent {
    uint16_t seq;
    Bytes tlp;
  };
  std::deque<Sent> replay;
  int replay_pos = -1;
  int replay_timer = 0;
  uint64_t replays = 0;
  std::multimap<uint64_t, std::pair<Bytes, bool>> tl_out;  // release cycle, TLP, tag tracked
  uint32_t peer_hdr_limit[3] = {}, peer_data_limit[3] = {};
  bool peer_hdr_inf[3] = {}, peer_data_inf[3] = {};
  bool peer_seen_fc1[3] = {}, peer_seen_fc2 = false;
  uint32_t hdr_consumed[3] = {}, data_consumed[3] = {};
  int fc_timer = 0;
  int fc_sent_phase = 0;
  std::deque<Packet> dllp_out;

  // receive side
  uint16_t next_rcv = 0;
  bool nak_scheduled = false;
  bool nak_pending = false;
  bool ack_now = false;
  int ack_pending = 0;
  int ack_timer = 0;
  uint32_t hdr_alloc[3] = {}, data_alloc[3] = {}, hdr_used[3] = {}, data_used[3] = {};
  int update_timer = 0;
  int update_count = 0;
  int cpl_update_timer = 0;
  int cpl_update_count = 0;

  // statistics
  uint64_t tlps_in = 0, tlps_dup = 0, tlps_bad = 0, tlps_nullified = 0, naks_sent = 0;
  uint64_t tlps_out = 0, bad_dllps = 0, nullified_sent = 0;
  uint64_t credits_used_up[3] = {};  // TLPs that left no header credit or fewer than 16 data credits
  std::map<uint32_t, int> tags_open;  // completions still queued per requester ID << 10 | tag
  static uint32_t transaction(const Tlp &tlp) { return (uint32_t(tlp.requester_id) << 10) | tlp.tag; }
  uint64_t digests_seen = 0, digests_bad = 0, digests_absent = 0;
  void check_digest(const Bytes &tlp);
  std::vector<uint16_t> tags_seen;
};

// AXI CPU DRIVER
enum AxiResp { OKAY = 0, EXOKAY = 1, SLVERR = 2, DECERR = 3 };

struct AxiTxn {
  bool write = false;
  uint8_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;   // beats - 1
  uint8_t size = 6;  // log2 bytes
  std::vector<Bytes> wdata;            // 64 bytes per beat
  std::vector<uint64_t> wstrb;
  uint64_t serial = 0;
  int forced = -1;  // outcome decided by the test, no TLP expected
  std::function<bool()> w_hold;  // W beats wait while this returns true, and later bursts' beats behind them
  std::function<void(const AxiTxn &, const std::vector<Bytes> &, const std::vector<int> &)> done;

  // filled on response
  std::vector<Bytes> rdata;
  std::vector<int> resp;
  uint64_t issue_cycle = 0;
};

uint64_t beat_addr(const AxiTxn &txn, int beat);
uint64_t beat_lanes(const AxiTxn &txn, int beat);  // byte lanes carrying data

class AxiCpu {
 public:
  explicit AxiCpu(Sim &sim);
  void drive();
  void sample();
  void submit(const std::shared_ptr<AxiTxn> &txn);
  bool idle() const;
  size_t outstanding() const { return reads_out_ + writes_out_; }
  void reset_model();

  double r_backpressure = 0.1, b_backpressure = 0.1, valid_gap = 0.1;
  int max_reads = 64, max_writes = 64;
  uint64_t first_issue_cycle_after_reset = 0;
  std::function<void(const std::shared_ptr<AxiTxn> &)> on_issue;  // AR or AW handshake

 private:
  bool w_held() const;

  Sim &sim_;
  std::deque<std::shared_ptr<AxiTxn>> ar_queue_, aw_queue_;
  std::deque<std::pair<std::shared_ptr<AxiTxn>, int>> w_queue_;
  std::map<uint8_t, std::deque<std::shared_ptr<AxiTxn>>> reads_, writes_;
  std::map<uint8_t, std::deque<std::shared_ptr<AxiTxn>>> b_wait_;
  bool ar_valid_ = false, aw_valid_ = false, w_valid_ = false, r_ready_ = false, b_ready_ = false;
  size_t reads_out_ = 0, writes_out_ = 0;
};

// HOST MEMORY BEHIND THE MANAGERS
// Each manager serves two ports, told apart by bit 7 of the AXI ID.
enum class Visibility { AT_W, AT_B, OUT_OF_ORDER };

uint8_t host_initial_byte(uint64_t addr);
inline int manager_port(int manager, uint8_t id) { return 2 * manager + (id >> 7); }

struct MemBurst {
  int manager = 0, port = 0;
  bool write = false;
  uint8_t id = 0;
  uint64_t addr = 0;
  int beats = 0, size = 0, burst = 0, cache = 0, prot = 0, lock = 0;
  uint16_t user = 0;
  std::vector<Bytes> data;        // writes, 64 bytes per beat
  std::vector<uint64_t> strobe;
  uint64_t serial = 0;
  uint64_t addr_cycle = 0;        // AW or AR handshake
  uint64_t data_cycle = 0;        // last W beat
  uint64_t due = 0;               // B, or first R beat
  uint64_t visible = 0;           // write lands in memory
  uint64_t resp_cycle = 0;        // B or last R handshake
  bool applied = false;
  int resp = 0;
  int done = 0;                   // W or R beats taken
};

struct MemError {
  uint64_t lo, hi;  // host addresses, hi exclusive
  bool write;
  int resp;
  int count;  // bursts left to fail, -1 for every one
};

class AxiMemory {
 public:
  explicit AxiMemory(Sim &sim);
  void drive();
  void sample();
  void reset_model();
  void set_latency(int write_cycles, int read_cycles);
  void set_backpressure(double ready_rate, double response_gap_rate);
  uint8_t peek(uint64_t addr) const;
  void poke(uint64_t addr, uint8_t value) { memory[addr] = value; }
  bool idle() const;
  size_t writes_outstanding(int port) const;
  void restart_streams();  // every port's random stream back to its start

  // timing, backpressure and ordering freedom
  int write_latency_min = 20, write_latency_max = 200;
  int read_latency_min = 20, read_latency_max = 200;
  double aw_ready_rate = 0.7, w_ready_rate = 0.7, ar_ready_rate = 0.7;
  double b_gap_rate = 0.1, r_gap_rate = 0.1;  // cycles with B or R held back
  bool reorder = true;      // responses of different IDs overtake each other
  bool interleave = true;   // R beats of different IDs interleave
  uint64_t hold_aw_until = 0, hold_w_until = 0, hold_ar_until = 0;
  Visibility visibility = Visibility::AT_W;
  int max_burst_bytes = 512;  // AXI_CTL.MAX_BURST as programmed
  std::vector<MemError> errors;

  // every burst, in handshake order
  std::function<void(const MemBurst &)> on_aw, on_w_last, on_visible, on_b, on_ar, on_r_last;

  // statistics
  uint64_t aw_count = 0, ar_count = 0, w_count = 0, b_count = 0, r_count = 0;
  uint64_t activity_cycles = 0;
  uint64_t write_bytes[NUM_PORTS] = {};  // strobed bytes taken on W
  uint64_t read_bytes[NUM_PORTS] = {};   // R beats times 64
  uint64_t aw_held_cycles = 0;           // AW valid and not ready
  std::map<uint64_t, uint8_t> memory;    // visible contents, unwritten bytes follow host_initial_byte

 private:
  using BurstPtr = std::shared_ptr<MemBurst>;
  struct Request {
    bool valid = false;
    MemBurst burst;
  };
  MemBurst capture(int m, bool write) const;
  void check_request(const MemBurst &burst, const char *channel);
  void check_stable(int m, const char *channel, Request &held, bool valid, bool ready, const MemBurst &now);
  int inject(const MemBurst &burst);
  void apply(MemBurst &burst);
  void pick_b(int m);
  void pick_r(int m);
  bool chance(std::mt19937_64 &stream, double p);
  uint64_t draw(std::mt19937_64 &stream, uint64_t lo, uint64_t hi);

  Sim &sim_;
  // Each port draws its latencies, ready cycles and response gaps from a
  // stream of its own, so a port's draws do not depend on another port's
  // traffic. The managers draw the order of due responses from theirs.
  std::mt19937_64 port_stream_[NUM_PORTS], manager_stream_[2];
  uint64_t serial_ = 0;
  uint64_t reset_cycles_ = 0;
  std::deque<BurstPtr> w_order_[2];                      // AW taken, W beats still to come
  std::map<uint8_t, std::deque<BurstPtr>> b_queue_[2];  // per BID, issue order
  std::map<uint8_t, std::deque<BurstPtr>> r_queue_[2];  // per RID, issue order
  std::vector<BurstPtr> landing_;                        // written, not yet visible
  bool ready_aw_[2] = {}, ready_w_[2] = {}, ready_ar_[2] = {};
  int b_id_[2] = {-1, -1}, r_id_[2] = {-1, -1};        // response on the bus
  Request aw_held_[2], ar_held_[2];
  bool w_held_[2] = {};
};

// APB DRIVER
class Apb {
 public:
  explicit Apb(Sim &sim) : sim_(sim) {}
  uint32_t read(uint16_t addr, bool *slverr = nullptr);
  void write(uint16_t addr, uint32_t data, bool *slverr = nullptr);
  void drive_idle();

 private:
  uint32_t access(bool write, uint16_t addr, uint32_t data, bool *slverr);
  Sim &sim_;
};

// REFERENCE MODEL AND SCOREBOARD
struct Window {
  int type = 0;  // 0 off, 1 memory, 2 I/O, 3 configuration
  uint64_t base = 0;
  int size_log2 = 12;
  uint64_t translation = 0;
};

struct Bridge {
  uint8_t pri = 0, sec = 0, sub = 0;
  uint64_t mem_base = 1, mem_limit = 0;  // inclusive, empty when base > limit
  uint64_t io_base = 1, io_limit = 0;    // inclusive, empty when base > limit
  bool mem_en = false, bus_master = false, io_en = false;
  int mps = 128, mrrs = 512;
  bool tag10 = false;
  bool ext_tag = true;  // Extended Tag Field Enable resets to 1
  bool crs_sv = false;
};

// BY_TEST: forced by a test that checks the response itself; a TLP may or may not come
enum class Outcome { OK_DATA, UR, SLVERR, DECERR, OK_OR_UR, CRS_VISIBLE, LOCAL, OK_OR_SLVERR, BY_TEST };

struct Prediction {
  Outcome outcome = Outcome::OK_DATA;
  int port = -1;
  std::vector<Bytes> data;  // expected read data per beat
};

class RefModel {
 public:
  explicit RefModel(Sim &sim);
  Prediction predict(const AxiTxn &txn);
  Prediction predict_raw(const AxiTxn &txn);
  void expect(const std::shared_ptr<AxiTxn> &txn, const Prediction &prediction);
  void on_r(uint8_t id, const Bytes &data, int resp, bool last);
  void on_b(uint8_t id, int resp);
  void on_request(int port, const Tlp &tlp);
  bool idle() const;
  void check_end();
  void reset_model();
  int route_memory(uint64_t pcie_addr) const;
  int ur_resp(bool config) const { return config ? (ur_cfg_slverr ? SLVERR : OKAY) : (ur_mem_slverr ? SLVERR : OKAY); }
  void forget_port(int port);
  void contain_port(int port, Outcome reads);  // containment answers what is outstanding
  std::function<bool(int, const Tlp &)> peer_request;  // takes a request from another port's device

  Window windows[8];
  uint8_t root_bus = 0, ecam_last = 255;
  bool ur_cfg_slverr = false, ur_mem_slverr = true;
  Bridge bridge[NUM_PORTS];
  uint32_t cto_us[NUM_PORTS] = {50000, 50000, 50000, 50000};
  uint32_t crs_interval_us[NUM_PORTS] = {1000, 1000, 1000, 1000};
  uint32_t crs_limit_us[NUM_PORTS] = {1000000, 1000000, 1000000, 1000000};
  bool writes_drained() const;
  bool lenient[NUM_PORTS] = {};  // writes of a flushed port may still arrive
  bool lossy[NUM_PORTS] = {};    // a flush may discard writes, order still holds
  bool quiet[NUM_PORTS] = {};    // TLPs from before a block reset may still arrive
  bool contained[NUM_PORTS] = {};  // new requests get SLVERR without a TLP
  std::map<uint64_t, uint8_t> shadow[NUM_PORTS];  // BAR offset to byte
  uint64_t checked_r = 0, checked_b = 0, checked_tlps = 0;
  uint64_t cfg_retries_seen = 0;
  std::map<std::string, uint64_t> counters;

  // A non-posted request must reach its endpoint after every MemWr of its
  // port whose AW came in an earlier cycle than its own AW or AR.
  bool check_np_order = false;
  std::vector<std::string> order_errors;

 private:
  struct Expected {
    std::shared_ptr<AxiTxn> txn;
    Prediction prediction;
    int beat = 0;
  };
  struct CfgExpect {
    uint64_t serial = 0;
    Tlp tlp;
    int matched = 0;
    bool io = false;             // an I/O request, which always sends its TLP
    uint64_t posted_before = 0;  // MemWr of the port predicted before its AW or AR
  };
  struct ReadOrder {
    uint64_t serial = 0;
    uint64_t lo = 0, hi = 0;  // PCIe bytes, hi exclusive
    uint64_t posted_before = 0;
  };
  void check_order(int port, uint64_t posted_before, const std::string &what);
  void check_beat(Expected &e, const Bytes &data, int resp);
  void close_cfg(const Expected &e);
  void split_burst(int port, const AxiTxn &txn, const Window *win);
  struct MemWrExpect {
    uint64_t addr;
    int length;
    uint8_t first_be, last_be;
  };
  std::deque<MemWrExpect> memwr_expect_[NUM_PORTS];
  Sim &sim_;
  std::map<uint8_t, std::deque<Expected>> reads_, writes_;
  std::map<uint64_t, std::deque<uint8_t>> pending_write_[NUM_PORTS];  // BAR offset to values in order
  std::map<uint64_t, int> pending_read_[NUM_PORTS];
  std::map<uint64_t, int> optional_read_[NUM_PORTS];
  std::deque<CfgExpect> cfg_expect_[NUM_PORTS];
  std::deque<ReadOrder> read_order_[NUM_PORTS];
  uint64_t memwr_predicted_[NUM_PORTS] = {}, memwr_seen_[NUM_PORTS] = {};
};

// INBOUND DMA REFERENCE MODEL
// Predicts, for every TLP an endpoint sends upstream, the AXI bursts on the
// managers, the host memory image, the completions and the errors, and
// checks the ordering rules at the manager handshakes.
struct InWindow {
  bool enable = false;
  uint64_t base = 0;
  int size_log2 = 12;
  uint64_t translation = 0;
};

enum class Route { HOST_WRITE, HOST_READ, UR, MALFORMED, DROP, PEER, MSI };

struct ExpCompletion {
  int status = CPL_SC;
  uint64_t start = 0, end = 0;  // DW-aligned bytes carried
  int byte_count = 0;
  uint8_t lower_addr = 0;
};

class DmaModel {
 public:
  explicit DmaModel(Sim &sim);
  void attach();  // hooks on the endpoints and the memory model
  void reset_model();
  void forget_port(int port, bool block_reset = false);  // the port's traffic may be lost
  Route route_of(int port, const Tlp &tlp, uint32_t *error) const;
  void on_sent(int port, const Bytes &tlp);
  void on_completion(int port, const Tlp &tlp);
  void on_aw(const MemBurst &burst);
  void on_w_last(const MemBurst &burst);
  void on_b(const MemBurst &burst);
  void on_ar(const MemBurst &burst);
  void on_r_last(const MemBurst &burst);
  bool idle() const;           // every predicted burst and completion seen
  bool idle(int port) const;
  void check_end();
  void check_memory();         // host memory against the expected image
  void check_errors(int port); // UNC_STATUS, FIRST_ERR and the header log
  void expect_error(int port, uint32_t bit, const Bytes &tlp);  // for a TLP the model does not classify
  uint64_t expect_host(uint64_t pcie_addr, int port = 0) const;  // translated address, or ~0
  bool writes_retired(int port, uint64_t before_seq, int requester_id = -1) const;
  std::function<bool(int, const Tlp &, Route *, uint32_t *)> memory_route;  // peer windows and ACS, true when it decides
  std::function<bool(int, const Tlp &)> peer_completion;                    // takes a completion of a peer read
  uint64_t posted_sent(int port) const { return stream_[port].posted; }

  InWindow windows[4];
  int max_burst = 3;           // AXI_CTL.MAX_BURST
  bool strict = false;         // AXI_CTL.STRICT_ORDER
  bool lenient[NUM_PORTS] = {};
  uint32_t unc_expected[NUM_PORTS] = {};
  Bytes first_header[NUM_PORTS];
  uint32_t first_error[NUM_PORTS] = {};  // FIRST_ERR PTR that goes with first_header
  uint64_t bursts_checked = 0, completions_checked = 0, tlps_seen = 0;
  uint64_t completion_wire_bytes[NUM_PORTS] = {};  // token, header, data and LCRC of every completion received
  std::map<uint64_t, uint8_t> image;  // expected host memory, by AXI address
  std::set<uint64_t> unknown;         // bytes of writes that failed on B

 private:
  struct ExpBurst {
    uint64_t tlp = 0;  // serial of the TLP
    uint64_t addr = 0;
    int beats = 0;
    uint16_t user = 0;
    int cache = 0;
    bool first = false, last = false, ro = false, ido = false;
    uint64_t seq = 0;       // posted sequence of a write, stamp of a read
    uint32_t request = 0;   // read: requester ID and tag
    std::vector<uint64_t> strobe;
    std::vector<Bytes> data;
    uint64_t b_cycle = 0;
  };
  struct Posted {
    bool host = false;
    uint16_t requester_id = 0;
    int bursts_left = 0;
    uint64_t retired = 0;  // cycle of the last B, 0 while outstanding
    bool failed = false;
    Bytes header;
  };
  struct ReadReq {
    uint16_t requester_id = 0;
    uint16_t tag = 0;
    uint8_t attr = 0;
    std::deque<ExpCompletion> completions;
    std::map<uint64_t, uint8_t> data;     // PCIe address to byte
    std::vector<std::pair<uint64_t, uint64_t>> failed;  // PCIe ranges of failed bursts
    uint64_t pcie_to_axi = 0;
    bool ur = false;
    Bytes header;
  };
  struct Stream {
    uint64_t posted = 0;      // posted TLPs sent
    uint64_t ar_count = 0;    // AR bursts seen, for the slot ring
    std::map<uint64_t, Posted> posted_state;
    std::deque<ExpBurst> aw, w, b, ar;
    std::map<uint64_t, uint64_t> last_b;  // not used for ordering, kept for reports
  };
  void log_error(int port, uint32_t bit, const Bytes &header);
  void add_write(int port, const Tlp &tlp, uint64_t serial, uint64_t seq);
  void add_read(int port, const Tlp &tlp, uint64_t serial, uint64_t stamp);
  void add_ur(int port, const Tlp &tlp);
  void retire(int port, uint64_t seq, uint64_t cycle);

  Sim &sim_;
  uint64_t serial_ = 0;
  Stream stream_[NUM_PORTS];
  std::map<std::pair<int, uint32_t>, ReadReq> reads_;  // port, requester ID << 10 | tag
};

// SIMULATION
struct Options {
  uint64_t seed = 1;
  std::string trace_file;
  uint64_t max_cycles = 4000000;
  bool assert_continue = false;  // count RTL assertion failures instead of stopping
  bool verbose = false;          // print every AXI request and response
  uint32_t updatefc_cycles = 0;  // UPDATEFC_TIMER for the throughput tests, 0 keeps the reset value
};

class Sim {
 public:
  Sim(VerilatedContext *context, const Options &options, bool full_build);
  ~Sim();
  void step(uint64_t cycles = 1);
  void reset(int cycles = 16);
  void run_until(const std::function<bool()> &cond, uint64_t timeout, const std::string &what);
  void trace(int port, bool rx, const Packet &packet, uint64_t cycle);
  double rand01() { return std::uniform_real_distribution<double>(0, 1)(rng); }
  uint64_t rand_range(uint64_t lo, uint64_t hi) { return std::uniform_int_distribution<uint64_t>(lo, hi)(rng); }
  bool chance(double p) { return p > 0 && rand01() < p; }
  void check(bool cond, const std::string &what);
  void note(const std::string &what);
  void start_links();
  void stop_trace() { trace_ = nullptr; }  // a forked copy writes no trace, and never closes the parent's file

  VerilatedContext *ctx;
  std::unique_ptr<Vtdy_rc> top;
  std::mt19937_64 rng;
  Options options;
  bool full_build;
  uint64_t cycle = 0;
  uint64_t cycle_limit;
  int tick_period = CYCLES_PER_US;
  bool in_reset = false;
  uint64_t reset_release_cycle = 0;
  uint64_t errors = 0;
  uint64_t assert_failures = 0;  // counted with +assert_continue
  std::vector<std::unique_ptr<MacPort>> macs;
  std::vector<std::unique_ptr<Endpoint>> eps;
  std::unique_ptr<AxiCpu> cpu;
  std::unique_ptr<AxiMemory> mem;
  std::unique_ptr<Apb> apb;
  std::unique_ptr<RefModel> ref;
  std::unique_ptr<DmaModel> dma;
  std::vector<std::function<void()>> monitors;  // run after every sample

 private:
  FILE *trace_ = nullptr;
  int tick_count_ = 0;
};

// TOP PORT ACCESS
void set_bit(CData &word, int bit, bool value);
bool get_bit(uint64_t word, int bit);
template <size_t N>
void set_wide_byte(VlWide<N> &wide, int byte, uint8_t value) {
  uint32_t &word = wide[byte / 4];
  int shift = (byte % 4) * 8;
  word = (word & ~(0xFFu << shift)) | (uint32_t(value) << shift);
}
template <size_t N>
uint8_t get_wide_byte(const VlWide<N> &wide, int byte) {
  return (wide[byte / 4] >> ((byte % 4) * 8)) & 0xFF;
}

// HELPERS FOR TESTS
struct CfgResult {
  uint32_t data;
  int resp;
};

uint64_t ecam_addr(const Sim &sim, int bus, int dev, int fn, int reg);
CfgResult cfg_read(Sim &sim, int bus, int dev, int fn, int reg, uint64_t timeout = 200000);
int cfg_write(Sim &sim, int bus, int dev, int fn, int reg, uint32_t data, uint8_t be = 0xF, uint64_t timeout = 200000);
std::shared_ptr<AxiTxn> axi_read(Sim &sim, uint8_t id, uint64_t addr, int beats, int size);
std::shared_ptr<AxiTxn> axi_write(Sim &sim, uint8_t id, uint64_t addr, int beats, int size, double strobe_density);
void wait_idle(Sim &sim, uint64_t timeout);
void wait_link_active(Sim &sim, int port, uint64_t timeout = 100000);
void watchdog(Sim &sim, uint64_t cycles);  // the test fails this many cycles from now
int find_cap(Sim &sim, int bus, int dev, int cap_id);

// Runs body in a forked copy of the process, which starts from exactly the
// present state of the model and every testbench model, and returns the bytes
// the body returned. The copy writes no trace and no coverage; its checks that
// failed, its exception and its RTL assertion failures fail the caller.
std::string run_forked(Sim &sim, const std::string &what, const std::function<std::string()> &body);

// register programming through the register header
void regs_setup_basic(Sim &sim);
void regs_setup_basic(Sim &sim, uint32_t build_want);  // a build other than the model's own
void regs_set_window(Sim &sim, int index, const Window &window);
void regs_set_ecam(Sim &sim, uint8_t root_bus, uint8_t last_bus);
void regs_set_ur_modes(Sim &sim, bool cfg_slverr, bool mem_slverr);
void regs_set_cto(Sim &sim, int port, uint32_t microseconds);
void regs_set_crs(Sim &sim, int port, uint32_t interval_us, uint32_t limit_us);
void regs_set_tx_stall(Sim &sim, int port, uint32_t microseconds);
uint32_t regs_unc_status(Sim &sim, int port);
uint32_t regs_cor_status(Sim &sim, int port);
void regs_clear_status(Sim &sim, int port);
void regs_check_first_error(Sim &sim, int port, uint32_t pointer, const Bytes &header);  // FIRST_ERR and HDR_LOG0 to 3
void regs_check_error_bit(Sim &sim, int port, uint32_t bit, const std::string &name);  // mask and severity writable
uint32_t regs_id(Sim &sim);
uint32_t regs_link_status(Sim &sim, int port);
void regs_set_inbound_window(Sim &sim, int index, const InWindow &window);
void regs_set_axi_ctl(Sim &sim, int max_burst, bool strict);
void regs_set_mps(Sim &sim, int port, int mps_bytes, int mrrs_bytes = 512);

// inbound DMA setup: window 0 maps PCIe HOST_PCIE_BASE to AXI HOST_AXI_BASE
constexpr uint64_t HOST_PCIE_BASE = 0x4000000000ull;
constexpr uint64_t HOST_AXI_BASE = 0x0200000000ull;
constexpr int HOST_WINDOW_LOG2 = 30;
void setup_dma(Sim &sim);
void program_dma(Sim &sim);  // inbound window 0 and AXI_CTL, after setup_fabric or program_fabric
uint64_t host_pcie(int port, uint64_t offset);  // a private 16 MB area per port
Bytes random_bytes(Sim &sim, size_t count);
void wait_dma_idle(Sim &sim, uint64_t timeout);  // every predicted burst, B and completion seen

// standard setup shared by the tests
constexpr uint64_t ECAM_BASE = 0x100000000ull;  // 256 buses
constexpr uint64_t MEM_BASE = 0x80000000ull;     // AXI base of the memory window
constexpr uint64_t PORT_MEM_STRIDE = 0x01000000ull;
constexpr int ROOT_PCIE_CAP = 0x40;  // PCI Express capability of a root port header
uint64_t port_mem_base(int port);
void setup_fabric(Sim &sim, bool program_bars = true);
void program_fabric(Sim &sim, bool program_bars = true);  // registers and bridges, links already up
void program_bridge(Sim &sim, int port);  // bus numbers, memory window, MPS 128 and MRRS 512
void program_bar(Sim &sim, int port);     // BAR0 of the endpoint below the port

// TEST REGISTRY
struct TestEntry {
  const char *name;
  void (*body)(Sim &);
};
std::vector<TestEntry> &tests();
void run_named(Sim &sim, const char *name);  // the body of another registered test
struct RegisterTest {
  RegisterTest(const char *name, void (*body)(Sim &)) { tests().push_back({name, body}); }
};

}  // namespace tdy
