#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <iterator>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtdy_dll.h"
#include "dll_crc.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using Bytes = std::vector<uint8_t>;

// BEAT WIDTHS
// Every beat port is LINK_W wide, and the model reads and drives BEAT_W of it.
#ifndef TB_BEAT_W
#define TB_BEAT_W 256
#endif
#ifndef TB_REPLAY_BYTES
#define TB_REPLAY_BYTES 16384
#endif
constexpr int LINK_W = 512, LINK_END_W = 4;
constexpr int BEAT_W = TB_BEAT_W;
constexpr int BEAT_BYTES = BEAT_W / 8, BEAT_DWORDS = BEAT_W / 32;
constexpr int MAX_BEAT_BYTES = LINK_W / 8;
static_assert(BEAT_W == 256 || BEAT_W == LINK_W, "BEAT_W is 256 or 512");

// FIELD POSITIONS
// Packed structs of tdy_pkg, least significant bit first.
namespace pos {
constexpr int MAC_END = LINK_W, MAC_ERR = MAC_END + LINK_END_W, MAC_DLLP = MAC_ERR + 1, MAC_EOP = MAC_DLLP + 1,
              MAC_SOP = MAC_EOP + 1;
constexpr int RX_END = LINK_W, RX_OK = RX_END + LINK_END_W, RX_EOP = RX_OK + 1, RX_SOP = RX_EOP + 1;
constexpr int TX_LEN = LINK_W, TX_END = TX_LEN + 11, TX_EOP = TX_END + LINK_END_W, TX_SOP = TX_EOP + 1;
constexpr int FC_DATA = 0, FC_DATA_INF = 12, FC_HDR = 13, FC_HDR_INF = 21, FC_W = 22;
constexpr int RET_DATA = 0, RET_TYPE = 12, RET_VALID = 14;
constexpr int EVT_UNC = 130, EVT_COR = 162;
}  // namespace pos

constexpr int COR_BAD_TLP = 6, COR_BAD_DLLP = 7, COR_REPLAY_ROLLOVER = 8, COR_REPLAY_TIMEOUT = 12;
constexpr int UNC_DL_PROTOCOL = 4, UNC_SURPRISE_DOWN = 5;
constexpr int DL_INACTIVE = 0, DL_INIT1 = 1, DL_INIT2 = 2, DL_ACTIVE = 3;
constexpr int FC_P = 0, FC_NP = 1, FC_CPL = 2;
constexpr uint16_t SEQ_MASK = 0xFFF;

// DUT parameters as built
constexpr int ADV_HDR[3] = {64, 32, 0};
constexpr int ADV_DATA[3] = {512, 32, 0};
constexpr int REPLAY_BYTES = TB_REPLAY_BYTES;
constexpr int REPLAY_LINES = REPLAY_BYTES / BEAT_BYTES;
constexpr int MAX_HELD = REPLAY_LINES - 1;  // one start table entry a line, less one
// lines of the largest TLP, 1029 DWs with token and LCRC
constexpr int MAX_TLP_LINES = (4 * (1029 + 2) + BEAT_BYTES - 1) / BEAT_BYTES;
constexpr int PEER_READS = 16;
constexpr int PEER_CPLS = 4;  // completions taken per cycle
constexpr int ACK_LATENCY = 8;  // cycles from the last beat of an Ack on i_mac_rx to ACKD_SEQ

template <typename W>
static void clear_bits(W& word) {
  for (size_t i = 0; i < sizeof(word) / sizeof(word[0]); i++) word[i] = 0;
}

template <typename W>
static void put_bits(W& word, int low, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u)
      word[bit / 32] |= mask;
    else
      word[bit / 32] &= ~mask;
  }
}

template <typename W>
static uint32_t get_bits(const W& word, int low, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = low + i;
    value |= ((word[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

static uint16_t seq_add(uint16_t seq, int delta) { return uint16_t((seq + delta) & SEQ_MASK); }
static int seq_diff(uint16_t a, uint16_t b) { return (a - b) & SEQ_MASK; }

// MAC BEATS
struct Beat {
  bool sop = false, eop = false, dllp = false, err = false;
  int end_dw = 0;
  uint8_t data[MAX_BEAT_BYTES] = {};
};
using Packet = std::vector<Beat>;

static Packet frame_tlp(uint16_t seq, const Bytes& tlp, bool nullify, bool corrupt) {
  int length = int(tlp.size() / 4) + 2;
  Bytes bytes = {uint8_t(((length & 0xF) << 4) | 0xF), uint8_t((length >> 4) & 0x7F),
                 uint8_t((seq >> 8) & 0xF), uint8_t(seq & 0xFF)};
  bytes.insert(bytes.end(), tlp.begin(), tlp.end());
  uint32_t lcrc = dllcrc::tlp_lcrc(seq, tlp);
  if (nullify) lcrc = ~lcrc;
  if (corrupt) lcrc ^= 0x00010000u;
  for (int i = 0; i < 4; i++) bytes.push_back(uint8_t(lcrc >> (8 * i)));
  Packet packet;
  for (size_t offset = 0; offset < bytes.size(); offset += BEAT_BYTES) {
    Beat beat;
    size_t count = std::min<size_t>(BEAT_BYTES, bytes.size() - offset);
    memcpy(beat.data, &bytes[offset], count);
    beat.sop = offset == 0;
    beat.eop = offset + BEAT_BYTES >= bytes.size();
    if (beat.eop) {
      beat.end_dw = int(count / 4) - 1;
      beat.err = nullify;
    }
    packet.push_back(beat);
  }
  return packet;
}

static Packet frame_dllp(uint32_t content, bool bad_crc = false, bool err = false) {
  Beat beat;
  beat.sop = beat.eop = beat.dllp = true;
  beat.err = err;
  beat.end_dw = 1;
  for (int i = 0; i < 4; i++) beat.data[i] = uint8_t(content >> (24 - 8 * i));
  uint16_t crc = dllcrc::dllp_crc16(beat.data);
  if (bad_crc) crc ^= 0x0100;
  beat.data[4] = uint8_t(crc);
  beat.data[5] = uint8_t(crc >> 8);
  return Packet{beat};
}

static uint32_t ack_content(bool nak, uint16_t seq) { return (nak ? 0x10000000u : 0u) | (seq & SEQ_MASK); }

static uint32_t fc_content(int type_byte, int hdr, int data) {
  return (uint32_t(type_byte) << 24) | (uint32_t(hdr & 0xFF) << 14) | uint32_t(data & 0xFFF);
}

// TLP BYTES
// Memory writes of 1 to max_dw data DWs or memory reads, 3-DW headers.
static Bytes make_tlp(std::mt19937& rng, int max_dw) {
  Bytes tlp;
  bool write = max_dw > 0 && (rng() % 4) != 0;
  int length = write ? 1 + int(rng() % max_dw) : 1 + int(rng() % 16);
  tlp.push_back(write ? 0x40 : 0x00);
  tlp.push_back(0x00);
  tlp.push_back(uint8_t((length >> 8) & 0x3));
  tlp.push_back(uint8_t(length & 0xFF));
  tlp.push_back(0x01);
  tlp.push_back(0x00);
  tlp.push_back(uint8_t(rng()));
  tlp.push_back(length > 1 ? 0xFF : 0x0F);
  uint32_t address = (rng() & 0xFFFFF) << 2;
  for (int i = 3; i >= 0; i--) tlp.push_back(uint8_t(address >> (8 * i)));
  if (write) {
    for (int i = 0; i < 4 * length; i++) tlp.push_back(uint8_t(rng()));
  }
  return tlp;
}

// Completion of 3 header DWs for requester rid and 10-bit tag, one data DW
// unless the status is not successful.
static Bytes make_completion(uint16_t rid, int tag, int status, int byte_count) {
  bool data = status == 0;
  Bytes tlp = {uint8_t(data ? 0x4A : 0x0A),
               uint8_t(((tag >> 2) & 0x80) | ((tag >> 5) & 0x08)),
               0x00,
               uint8_t(data ? 1 : 0),
               0x00,
               0x08,
               uint8_t((status << 5) | ((byte_count >> 8) & 0x0F)),
               uint8_t(byte_count),
               uint8_t(rid >> 8),
               uint8_t(rid),
               uint8_t(tag),
               0x00};
  if (data)
    for (int i = 0; i < 4; i++) tlp.push_back(uint8_t(0xA0 + i));
  return tlp;
}

static uint32_t be_word(const Bytes& bytes, size_t offset) {
  return (uint32_t(bytes[offset]) << 24) | (uint32_t(bytes[offset + 1]) << 16) | (uint32_t(bytes[offset + 2]) << 8) |
         bytes[offset + 3];
}

// Requester ID and 10-bit tag, from the header words as tdy_tlp_hdr_t packs
// them (word 3 is DW0)
static uint32_t request_key(const uint32_t* hdr) {
  return ((hdr[2] >> 16) << 10) | (((hdr[3] >> 23) & 1) << 9) | (((hdr[3] >> 19) & 1) << 8) | ((hdr[2] >> 8) & 0xFF);
}

static uint32_t completion_key(const uint32_t* hdr) {
  return ((hdr[1] >> 16) << 10) | (((hdr[3] >> 23) & 1) << 9) | (((hdr[3] >> 19) & 1) << 8) | ((hdr[1] >> 8) & 0xFF);
}

// The report of a peer read: the 3 DW MemRd header that carries the fields a
// synthesized completion needs, which are the tag bits, TC, RO, NS and Length
// of DW0, all of DW1, and address bits 6:2 (of DW3 in a 4 DW header)
using Report = std::array<uint32_t, 4>;

static Report peer_report(const uint32_t* hdr) {
  bool four_dw = (hdr[3] >> 29) & 1;
  Report report;
  report[3] = hdr[3] & 0x00F833FFu;
  report[2] = hdr[2];
  report[1] = (four_dw ? hdr[0] : hdr[1]) & 0x7Cu;
  report[0] = 0;
  return report;
}

// COMPLETION SPLITS
// Byte Count 0 is 4096 bytes and Length 0 is 1024 DWs.
struct CplFields {
  bool data;
  int status, length, byte_count, lower_addr;
};

static CplFields cpl_fields(const uint32_t* hdr) {
  CplFields fields;
  fields.data = (hdr[3] >> 30) & 1;
  fields.status = (hdr[2] >> 13) & 7;
  fields.length = hdr[3] & 0x3FF ? int(hdr[3] & 0x3FF) : 1024;
  fields.byte_count = hdr[2] & 0xFFF ? int(hdr[2] & 0xFFF) : 4096;
  fields.lower_addr = hdr[1] & 0x7F;
  return fields;
}

static int cpl_carried(const CplFields& fields) { return 4 * fields.length - (fields.lower_addr & 3); }

static bool cpl_ends(const uint32_t* hdr) {
  CplFields fields = cpl_fields(hdr);
  return fields.status != 0 || !fields.data || fields.byte_count <= cpl_carried(fields);
}

// Report of the bytes still owed, given the report of the read before the
// split. They start at the DW after the split, so only the last DW can have
// a partial byte enable, and a single DW carries it in First BE.
static Report owed_report(const Report& before, const uint32_t* split) {
  CplFields fields = cpl_fields(split);
  int owed = fields.byte_count - cpl_carried(fields);
  int dwords = (owed + 3) / 4;
  static const uint32_t TAIL_BE[4] = {0xF, 0x1, 0x3, 0x7};
  uint32_t tail = TAIL_BE[owed % 4];
  uint32_t first_be = dwords == 1 ? tail : 0xF;
  uint32_t last_be = dwords == 1 ? 0x0 : tail;
  uint32_t dword_addr = uint32_t((fields.lower_addr >> 2) + fields.length) & 0x1F;
  Report report = before;
  report[3] = (before[3] & ~0x3FFu) | uint32_t(dwords & 0x3FF);
  report[2] = (before[2] & 0xFFFFFF00u) | (last_be << 4) | first_be;
  report[1] = dword_addr << 2;
  return report;
}

// Completion header words for requester rid and 10-bit tag, with the TC and
// attribute bits of the read (attrs, DW0 bits 22:20 and 13:12)
static void completion_hdr(uint32_t* hdr, uint16_t rid, int tag, uint32_t attrs, int status, bool data, int length,
                           int byte_count, int lower_addr) {
  hdr[3] = (data ? 0x4A000000u : 0x0A000000u) | (uint32_t((tag >> 9) & 1) << 23) | (uint32_t((tag >> 8) & 1) << 19) |
           (attrs & 0x00703000u) | uint32_t(length & 0x3FF);
  hdr[2] = 0x00080000u | (uint32_t(status & 7) << 13) | uint32_t(byte_count & 0xFFF);
  hdr[1] = (uint32_t(rid) << 16) | (uint32_t(tag & 0xFF) << 8) | uint32_t(lower_addr & 0x7F);
  hdr[0] = 0;
}

static Bytes make_write(std::mt19937& rng, int dwords) {
  Bytes tlp = make_tlp(rng, 0);
  tlp[0] = 0x40;
  tlp[2] = uint8_t((dwords >> 8) & 0x3);
  tlp[3] = uint8_t(dwords & 0xFF);
  tlp[7] = dwords > 1 ? 0xFF : 0x0F;
  for (int i = 0; i < 4 * dwords; i++) tlp.push_back(uint8_t(rng()));
  return tlp;
}

// Replay buffer lines of a TLP with its token and LCRC
static int tlp_lines(const Bytes& tlp) { return int((tlp.size() + 8 + BEAT_BYTES - 1) / BEAT_BYTES); }

struct TestAbort {};

// BENCH
struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtdy_dll> top;
  std::mt19937 rng;
  uint64_t cycle = 0;
  std::vector<std::string> failures;

  // link and configuration
  bool link_up = false;
  bool link_down_expected = false;
  int mac_ready_percent = 100;
  int mac_ready_toggle = 0;  // ready alternates every this many cycles, 0 for mac_ready_percent
  bool garbage = false;      // random bits wherever the unit must not look
  int rx_gap_percent = 0;
  uint16_t replay_timer = 400;
  uint16_t acknak_timer = 16;
  uint16_t updatefc_timer = 200;

  // MAC receive driver
  Packet current;
  size_t current_beat = 0;
  std::deque<Packet> forced;

  // peer transmitter, towards tdy_dll
  uint16_t peer_nts = 0, peer_ackd = SEQ_MASK;
  std::deque<std::pair<uint16_t, Bytes>> peer_held;
  std::map<uint16_t, Bytes> peer_sent;  // first transmission by sequence number
  std::deque<Bytes> peer_pending;
  bool peer_replaying = false;
  size_t peer_replay_pos = 0;
  uint64_t peer_progress = 0;
  int peer_replay_timeout = 600;
  bool peer_replay_on_nak = true;
  size_t peer_window = 200;
  int tlp_corrupt_permille = 0, tlp_nullify_permille = 0, tlp_drop_permille = 0;
  int dllp_corrupt_permille = 0;
  uint64_t corrupted_sent = 0, nullified_sent = 0, bad_dllps_sent = 0, naks_sent = 0;

  // peer receiver, from tdy_dll
  uint16_t peer_nrs = 0;
  bool peer_nak_scheduled = false, peer_nak_owed = false, peer_ack_owed = false;
  uint64_t peer_ack_since = 0;
  int peer_ack_delay = 8;
  bool peer_auto_ack = true;
  int wire_corrupt_permille = 0, wire_dllp_drop_permille = 0;
  int wire_corrupt_next = 0;  // TLPs from tdy_dll the peer sees corrupted

  // peer flow-control initialisation
  enum { PEER_FC1, PEER_FC2, PEER_ACTIVE } peer_fc = PEER_FC1;
  bool peer_fc_auto = true;
  int peer_fc_order[3] = {FC_P, FC_NP, FC_CPL};
  int peer_adv_hdr[3] = {20, 8, 0};
  int peer_adv_data[3] = {200, 0, 0};
  uint64_t peer_fc_last = 0;
  bool dut_fc_seen[3] = {};
  int dut_fc_hdr[3] = {-1, -1, -1}, dut_fc_data[3] = {-1, -1, -1};

  // transmit source, standing in for tdy_ord_tx
  std::deque<Bytes> tx_queue;
  Bytes tx_current;
  size_t tx_beat = 0;
  bool tx_active = false;
  std::deque<Bytes> tx_expected;  // accepted, not yet delivered to the peer
  uint64_t tx_accepted = 0;

  // peer reads: a TLP queued with an id is owed a report if the link is lost
  // before the partner acknowledges it
  struct Owed {
    uint16_t seq;
    uint32_t hdr[4];
    Report expect;  // report header, for the bytes still owed after a split
    bool split = false;
  };
  std::deque<int> tx_owe_queue;  // alongside tx_queue when used
  int tx_current_owe = -1;
  uint32_t tx_current_hdr[4] = {};
  uint16_t tx_seq = 0;  // sequence number of the next TLP taken
  std::map<int, Owed> owed;
  std::vector<std::pair<uint64_t, uint16_t>> acks_driven;  // last beat cycle, sequence number
  uint64_t loss_cycle = 0;
  bool link_was_up = false;
  int drop_hold_percent = 0;
  uint64_t owed_taken = 0, owed_reported = 0, free_waits = 0;
  uint64_t splits_applied = 0, split_reported = 0;
  std::map<int, Report> reported_as;
  uint64_t take_cycle = 0, dl_down_cycle = 0;  // last peer read taken, last fall of o_dl_up
  int offer_after_loss = 0;  // cycles after i_link_up falls in which a TLP may still start
  bool dl_was_up = false;
  std::map<int, std::pair<uint32_t, uint32_t>> fixed_hdr;  // DW0 and DW1 of a peer read by id
  std::map<Report, int> report_id;  // every read taken, by its report

  // completions taken whole by a requester's port, standing in for tdy_p2p:
  // one that ends the read whose requester ID and tag it carries answers it,
  // and a split leaves the read owed the rest of its bytes
  struct Answer {
    uint64_t cycle;
    uint32_t hdr[4];
  };
  std::deque<Answer> answers;  // in cycle order, up to PEER_CPLS a cycle
  std::map<int, uint16_t> answered;
  uint64_t answers_given = 0;
  int answer_percent = 0;  // random hand-overs in DL_Active, half for an owed read
  bool answers_held = false;  // i_peer_cpl_held, also set in every cycle with an answer
  bool answers_settled = false;  // i_peer_cpl_held seen low after the link was lost
  uint64_t settle_cycle = 0;
  Bytes rx_last;  // last TLP accepted on o_rx

  // wire monitor on o_mac_tx
  Bytes wire_bytes;
  bool wire_in_packet = false;
  int wire_beats = 0;
  uint16_t wire_new_seq = 0;  // next first-time sequence number
  std::map<uint16_t, Bytes> wire_first;
  bool wire_pass = false;
  uint16_t wire_pass_last = 0;
  struct WireTlp {
    uint64_t cycle;
    uint16_t seq;
    bool replay;
    size_t bytes;  // token to LCRC
  };
  std::vector<WireTlp> wire_log;
  struct WireDllp {
    uint64_t cycle;
    uint32_t content;
  };
  std::vector<WireDllp> dllp_log;

  // receive scoreboard on o_rx
  bool rx_in_packet = false;
  Bytes rx_bytes;
  uint16_t rx_expect_seq = 0;
  uint64_t rx_delivered = 0, rx_discarded = 0;

  // cycle by cycle record for the throughput checks
  bool rate_log = false;
  struct RateCycle {
    bool in_valid, in_ready, in_first;
    bool out_valid, out_sop, out_eop, out_dllp;
  };
  std::vector<RateCycle> rate;
  std::vector<uint64_t> rx_in_cycles, rx_out_cycles;  // TLP beats on i_mac_rx and on o_rx

  // packet trace, one line per packet in the format of dv/scripts/check_trace.py
  FILE* trace = nullptr;

  void trace_packet(bool rx, bool dllp, const uint8_t* bytes, size_t size) {
    if (!trace) return;
    fprintf(trace, "%llu 0 %s %s ", (unsigned long long)cycle, rx ? "rx" : "tx", dllp ? "dllp" : "tlp");
    for (size_t i = 0; i < size; i++) fprintf(trace, "%02x", bytes[i]);
    fprintf(trace, "\n");
  }

  // events
  uint64_t cor_count[16] = {}, unc_count[32] = {};
  uint64_t retrain_count = 0;
  std::vector<int> dl_states;

  // credit returns of the receive buffer, one a cycle in DL_Active
  std::deque<uint32_t> fc_returns;

  void return_credits(int type, int data) {
    fc_returns.push_back((1u << pos::RET_VALID) | (uint32_t(type) << pos::RET_TYPE) | uint32_t(data & 0xFFF));
  }

  explicit Bench(int seed) : rng(seed) {
    context.reset(new VerilatedContext);
    context->randReset(2);
    context->randSeed(seed);
    context->fatalOnError(false);
    top.reset(new Vtdy_dll(context.get()));
  }

  void fail(const char* format, ...) {
    char text[512];
    va_list args;
    va_start(args, format);
    vsnprintf(text, sizeof(text), format, args);
    va_end(args);
    if (failures.size() < 20) printf("  cycle %llu: %s\n", (unsigned long long)cycle, text);
    failures.push_back(text);
  }

  void check(bool condition, const char* what) {
    if (!condition) fail("%s", what);
  }

  // PEER STATE RESET, also on link down
  void reset_peer() {
    current.clear();
    current_beat = 0;
    forced.clear();
    peer_nts = 0;
    peer_ackd = SEQ_MASK;
    peer_held.clear();
    peer_sent.clear();
    peer_pending.clear();
    peer_replaying = false;
    peer_replay_pos = 0;
    peer_progress = cycle;
    peer_nrs = 0;
    peer_nak_scheduled = peer_nak_owed = peer_ack_owed = false;
    peer_fc = PEER_FC1;
    peer_fc_last = 0;
    for (int i = 0; i < 3; i++) {
      dut_fc_seen[i] = false;
      dut_fc_hdr[i] = dut_fc_data[i] = -1;
    }
    tx_queue.clear();
    tx_current.clear();
    tx_beat = 0;
    tx_active = false;
    tx_expected.clear();
    tx_owe_queue.clear();
    tx_current_owe = -1;
    tx_seq = 0;
    acks_driven.clear();
    wire_bytes.clear();
    wire_in_packet = false;
    wire_new_seq = 0;
    wire_first.clear();
    wire_pass = false;
    wire_corrupt_next = 0;
    rx_in_packet = false;
    rx_bytes.clear();
    rx_expect_seq = 0;
    fc_returns.clear();
  }

  // PEER TRANSMIT
  Packet next_packet() {
    if (!forced.empty()) {
      Packet packet = forced.front();
      forced.pop_front();
      return packet;
    }
    if (!link_up) return Packet();

    if (peer_fc != PEER_ACTIVE && peer_fc_auto) {
      if (cycle - peer_fc_last >= 24 || peer_fc_last == 0) {
        peer_fc_last = cycle;
        int base = peer_fc == PEER_FC1 ? 0x40 : 0xC0;
        for (int i = 0; i < 3; i++) {
          int type = peer_fc_order[i];
          forced.push_back(frame_dllp(fc_content(base + 0x10 * type, peer_adv_hdr[type], peer_adv_data[type])));
        }
        return next_packet();
      }
      return Packet();
    }
    if (peer_fc != PEER_ACTIVE) return Packet();

    if (peer_nak_owed) {
      peer_nak_owed = false;
      peer_ack_owed = false;
      naks_sent++;
      return peer_dllp(ack_content(true, seq_add(peer_nrs, -1)));
    }
    if (peer_ack_owed && peer_auto_ack && cycle - peer_ack_since >= uint64_t(peer_ack_delay)) {
      peer_ack_owed = false;
      return peer_dllp(ack_content(false, seq_add(peer_nrs, -1)));
    }

    if (peer_replaying && peer_replay_pos < peer_held.size()) {
      auto& entry = peer_held[peer_replay_pos++];
      if (peer_replay_pos >= peer_held.size()) peer_replaying = false;
      return peer_tlp(entry.first, entry.second);
    }
    peer_replaying = false;
    if (!peer_pending.empty() && peer_held.size() < peer_window) {
      Bytes tlp = peer_pending.front();
      peer_pending.pop_front();
      uint16_t seq = peer_nts;
      peer_nts = seq_add(peer_nts, 1);
      if (peer_held.empty()) peer_progress = cycle;
      peer_held.push_back({seq, tlp});
      peer_sent[seq] = tlp;
      return peer_tlp(seq, tlp);
    }
    return Packet();
  }

  Packet peer_dllp(uint32_t content) {
    bool bad = dllp_corrupt_permille && int(rng() % 1000) < dllp_corrupt_permille;
    if (bad) bad_dllps_sent++;
    return frame_dllp(content, bad);
  }

  Packet peer_tlp(uint16_t seq, const Bytes& tlp) {
    int roll = int(rng() % 1000);
    if (roll < tlp_drop_permille) return Packet();
    roll -= tlp_drop_permille;
    if (roll < tlp_corrupt_permille) {
      corrupted_sent++;
      return frame_tlp(seq, tlp, false, true);
    }
    roll -= tlp_corrupt_permille;
    if (roll < tlp_nullify_permille) {
      nullified_sent++;
      return frame_tlp(seq, tlp, true, false);
    }
    return frame_tlp(seq, tlp, false, false);
  }

  void peer_timer() {
    if (!peer_held.empty() && !peer_replaying && cycle - peer_progress > uint64_t(peer_replay_timeout)) {
      peer_replaying = true;
      peer_replay_pos = 0;
      peer_progress = cycle;
    }
  }

  // Ack or Nak from tdy_dll for the peer's TLPs
  void peer_ack_nak(bool nak, uint16_t seq) {
    int window = seq_diff(seq_add(peer_nts, -1), peer_ackd);
    int distance = seq_diff(seq, peer_ackd);
    if (distance > window) {
      fail("tdy_dll sent %s %03x outside the window %03x..%03x", nak ? "Nak" : "Ack", seq, peer_ackd,
           seq_add(peer_nts, -1));
      return;
    }
    for (int i = 0; i < distance; i++) peer_held.pop_front();
    if (distance > 0) {
      peer_ackd = seq;
      peer_progress = cycle;
    }
    if (peer_replaying) peer_replay_pos = peer_replay_pos > size_t(distance) ? peer_replay_pos - distance : 0;
    if (nak && !peer_held.empty() && peer_replay_on_nak) {
      peer_replaying = true;
      peer_replay_pos = 0;
      peer_progress = cycle;
    }
  }

  // PEER RECEIVE
  void peer_receive_tlp(uint16_t seq, const Bytes& tlp) {
    bool corrupt = wire_corrupt_next > 0 || (wire_corrupt_permille && int(rng() % 1000) < wire_corrupt_permille);
    if (wire_corrupt_next > 0) wire_corrupt_next--;
    if (corrupt) {
      if (!peer_nak_scheduled) peer_nak_scheduled = peer_nak_owed = true;
      return;
    }
    int behind = seq_diff(peer_nrs, seq);
    if (behind == 0) {
      if (tx_expected.empty())
        fail("peer received TLP %03x that tdy_dll never accepted", seq);
      else if (tx_expected.front() != tlp)
        fail("peer received TLP %03x with wrong contents", seq);
      else
        tx_expected.pop_front();
      peer_nrs = seq_add(peer_nrs, 1);
      peer_nak_scheduled = peer_nak_owed = false;
      if (!peer_ack_owed) peer_ack_since = cycle;
      peer_ack_owed = true;
    } else if (behind >= 1 && behind <= 2048) {
      if (!peer_ack_owed) peer_ack_since = cycle - peer_ack_delay;
      peer_ack_owed = true;
    } else if (!peer_nak_scheduled) {
      peer_nak_scheduled = peer_nak_owed = true;
    }
  }

  void peer_receive_dllp(uint32_t content) {
    if (wire_dllp_drop_permille && int(rng() % 1000) < wire_dllp_drop_permille) return;
    int type = content >> 24;
    if (type == 0x00 || type == 0x10) {
      if (peer_fc == PEER_ACTIVE) peer_ack_nak(type == 0x10, uint16_t(content & SEQ_MASK));
      return;
    }
    int kind = type & 0xF0;
    if ((type & 0x07) != 0) return;
    int fc_type = 0;
    bool init1 = kind == 0x40 || kind == 0x50 || kind == 0x60;
    bool init2 = kind == 0xC0 || kind == 0xD0 || kind == 0xE0;
    bool update = kind == 0x80 || kind == 0x90 || kind == 0xA0;
    if (init1) fc_type = (kind - 0x40) >> 4;
    if (init2) fc_type = (kind - 0xC0) >> 4;
    if (update) fc_type = (kind - 0x80) >> 4;
    if (!(init1 || init2 || update)) return;
    int hdr = (content >> 14) & 0xFF;
    int data = content & 0xFFF;
    if ((init1 || init2) && !dut_fc_seen[fc_type]) {
      dut_fc_seen[fc_type] = true;
      dut_fc_hdr[fc_type] = hdr;
      dut_fc_data[fc_type] = data;
    }
    if (peer_fc == PEER_FC1 && dut_fc_seen[0] && dut_fc_seen[1] && dut_fc_seen[2]) {
      peer_fc = PEER_FC2;
      peer_fc_last = 0;
      // one InitFC2 round goes out on entering FC_INIT2 in any case
      if (peer_fc_auto) {
        peer_fc_last = cycle;
        for (int i = 0; i < 3; i++) {
          int type = peer_fc_order[i];
          forced.push_back(frame_dllp(fc_content(0xC0 + 0x10 * type, peer_adv_hdr[type], peer_adv_data[type])));
        }
      }
    }
    if (peer_fc == PEER_FC2 && (init2 || update)) peer_fc = PEER_ACTIVE;
  }

  // WIRE MONITOR
  void wire_beat(const Beat& beat) {
    if (getenv("TB_DEBUG"))
      printf("  cycle %llu: o_mac_tx sop %d eop %d dllp %d err %d end %d dw0 %02x%02x%02x%02x\n",
             (unsigned long long)cycle, beat.sop, beat.eop, beat.dllp, beat.err, beat.end_dw, beat.data[0],
             beat.data[1], beat.data[2], beat.data[3]);
    if (beat.sop) {
      if (wire_in_packet) fail("first beat inside a packet on o_mac_tx");
      wire_in_packet = true;
      wire_bytes.clear();
      wire_beats = 0;
    } else if (!wire_in_packet) {
      fail("beat outside a packet on o_mac_tx");
      return;
    }
    wire_beats++;
    int count = beat.eop ? 4 * (beat.end_dw + 1) : BEAT_BYTES;
    wire_bytes.insert(wire_bytes.end(), beat.data, beat.data + count);
    if (!beat.eop) return;
    wire_in_packet = false;
    if (beat.err) fail("tdy_dll sent a packet with the error marker");

    trace_packet(false, beat.sop && beat.dllp, wire_bytes.data(), beat.sop && beat.dllp ? 6 : wire_bytes.size());
    if (beat.sop && beat.dllp) {
      if (beat.end_dw != 1) fail("DLLP with end index %d", beat.end_dw);
      uint16_t crc = dllcrc::dllp_crc16(beat.data);
      if (beat.data[4] != uint8_t(crc) || beat.data[5] != uint8_t(crc >> 8)) {
        fail("DLLP %02x%02x%02x%02x with a bad CRC", beat.data[0], beat.data[1], beat.data[2], beat.data[3]);
        return;
      }
      uint32_t content = (uint32_t(beat.data[0]) << 24) | (uint32_t(beat.data[1]) << 16) |
                         (uint32_t(beat.data[2]) << 8) | beat.data[3];
      dllp_log.push_back({cycle, content});
      peer_receive_dllp(content);
      return;
    }
    wire_tlp();
  }

  void wire_tlp() {
    int dwords = int(wire_bytes.size() / 4);
    if (dwords < 5) {
      fail("TLP of %d DWs on o_mac_tx", dwords);
      return;
    }
    int length = (wire_bytes[0] >> 4) | ((wire_bytes[1] & 0x7F) << 4);
    if ((wire_bytes[0] & 0xF) != 0xF) fail("STP token byte 0 is %02x", wire_bytes[0]);
    if (length != dwords) fail("STP length %d for %d DWs", length, dwords);
    if (wire_bytes[2] & 0xF0) fail("frame CRC nibble not zero");
    uint16_t seq = uint16_t(((wire_bytes[2] & 0xF) << 8) | wire_bytes[3]);
    Bytes tlp(wire_bytes.begin() + 4, wire_bytes.end() - 4);
    uint32_t lcrc = 0;
    for (int i = 0; i < 4; i++) lcrc |= uint32_t(wire_bytes[wire_bytes.size() - 4 + i]) << (8 * i);
    if (lcrc != dllcrc::tlp_lcrc(seq, tlp)) fail("TLP %03x with a bad LCRC", seq);

    if (seq == wire_new_seq) {
      if (wire_pass && wire_pass_last != seq_add(wire_new_seq, -1) && peer_nrs != wire_new_seq)
        fail("new TLP %03x before the replay reached TLP %03x", seq, seq_add(wire_new_seq, -1));
      wire_pass = false;
      wire_first[seq] = tlp;
      wire_first.erase(seq_add(seq, -2048));
      wire_new_seq = seq_add(seq, 1);
      wire_log.push_back({cycle, seq, false, wire_bytes.size()});
    } else {
      int behind = seq_diff(wire_new_seq, seq);
      if (behind > 2048 || wire_first.find(seq) == wire_first.end()) {
        fail("TLP %03x on o_mac_tx was never sent (next new %03x)", seq, wire_new_seq);
        return;
      }
      if (wire_first[seq] != tlp) fail("replay of TLP %03x differs from its first transmission", seq);
      bool continues = wire_pass && seq == seq_add(wire_pass_last, 1);
      if (!continues && seq_diff(peer_nrs, seq) > 2048)
        fail("replay starts at %03x, after the peer's next expected %03x", seq, peer_nrs);
      wire_pass = true;
      wire_pass_last = seq;
      wire_log.push_back({cycle, seq, true, wire_bytes.size()});
    }
    peer_receive_tlp(seq, tlp);
  }

  // RECEIVE SCOREBOARD
  void rx_beat(const Beat& beat, bool ok) {
    if (beat.sop) {
      if (rx_in_packet) fail("first beat inside a TLP on o_rx");
      rx_in_packet = true;
      rx_bytes.clear();
    } else if (!rx_in_packet) {
      fail("beat outside a TLP on o_rx");
      return;
    }
    int count = beat.eop ? 4 * (beat.end_dw + 1) : BEAT_BYTES;
    rx_bytes.insert(rx_bytes.end(), beat.data, beat.data + count);
    if (beat.sop) {
      uint16_t seq = uint16_t(((beat.data[2] & 0xF) << 8) | beat.data[3]);
      if (seq != rx_expect_seq) fail("o_rx forwards TLP %03x, expected %03x", seq, rx_expect_seq);
    }
    if (!beat.eop) return;
    rx_in_packet = false;
    if (!ok) {
      rx_discarded++;
      return;
    }
    Bytes tlp(rx_bytes.begin() + 4, rx_bytes.end() - 4);
    rx_last = tlp;
    auto sent = peer_sent.find(rx_expect_seq);
    if (sent == peer_sent.end())
      fail("o_rx accepts TLP %03x that the peer never sent", rx_expect_seq);
    else if (sent->second != tlp)
      fail("o_rx accepts TLP %03x with wrong contents", rx_expect_seq);
    else
      peer_sent.erase(sent);
    rx_expect_seq = seq_add(rx_expect_seq, 1);
    rx_delivered++;
  }

  // PEER READ REPORTS
  // An Ack counts as processed ACK_LATENCY cycles after its beat, and one
  // driven within that time of a link loss may or may not have been.
  bool acked_by(uint16_t seq, uint64_t until) const {
    for (const auto& ack : acks_driven)
      if (ack.first + ACK_LATENCY <= until && seq_diff(ack.second, seq) < 2048) return true;
    return false;
  }

  bool acked_any(uint16_t seq) const {
    for (const auto& ack : acks_driven)
      if (seq_diff(ack.second, seq) < 2048) return true;
    return false;
  }

  void peer_reads_monitor() {
    uint64_t until = link_up ? cycle : loss_cycle;
    if (top->i_peer_drop_hold && top->o_peer_drop_valid) fail("peer read reported while the report path is held");
    if (top->o_peer_drop_valid) {
      Report report;
      for (int i = 0; i < 4; i++) report[i] = top->o_peer_drop[i];
      auto entry = owed.begin();
      while (entry != owed.end() && entry->second.expect != report) ++entry;
      if (entry == owed.end()) {
        unexpected_report(report);
      } else {
        int id = entry->first;
        if (link_up) fail("peer read %d reported with the link up", id);
        if (!answers_settled || settle_cycle >= cycle)
          fail("peer read %d reported before the completions of the lost link were settled", id);
        if (acked_by(entry->second.seq, until))
          fail("peer read %d (%03x) reported after its Ack", id, entry->second.seq);
        reported_as[id] = report;
        if (entry->second.split) split_reported++;
        owed.erase(entry);
        owed_reported++;
      }
    }
    // Reads acknowledged for certain are no longer owed.
    int unacked = 0;
    for (auto it = owed.begin(); it != owed.end();) {
      if (acked_by(it->second.seq, until)) {
        it = owed.erase(it);
      } else {
        if (!acked_any(it->second.seq)) unacked++;
        ++it;
      }
    }
    if (link_up && int(top->o_peer_free) + unacked > PEER_READS)
      fail("o_peer_free %d with %d peer reads unacknowledged", int(top->o_peer_free), unacked);
  }

  // A report that no owed read expects is named by its whole-read header or
  // by its requester ID and tag, to tell a wrong header from a wrong read.
  void unexpected_report(const Report& report) {
    auto named = report_id.find(report);
    int id = named == report_id.end() ? -1 : named->second;
    if (id < 0) {
      for (const auto& entry : owed)
        if ((entry.second.expect[2] & 0xFFFFFF00u) == (report[2] & 0xFFFFFF00u) &&
            (entry.second.expect[3] & 0x00880000u) == (report[3] & 0x00880000u))
          id = entry.first;
    }
    auto entry = owed.find(id);
    if (id < 0) {
      fail("report %08x %08x %08x %08x matches no peer read taken", report[3], report[2], report[1], report[0]);
    } else if (answered.count(id)) {
      fail("peer read %d (%03x) reported after its completion was handed on", id, answered[id]);
    } else if (entry == owed.end()) {
      fail("report of peer read %d, not owed or already reported", id);
    } else {
      const Report& expect = entry->second.expect;
      fail("peer read %d (%03x%s) reported as %08x %08x %08x, expected %08x %08x %08x", id, entry->second.seq,
           entry->second.split ? ", split delivered" : "", report[3], report[2], report[1], expect[3], expect[2],
           expect[1]);
      owed.erase(entry);
    }
  }

  // After the walk every read the lost link had not acknowledged is reported.
  void check_loss_reports() {
    for (const auto& entry : owed)
      if (!acked_any(entry.second.seq)) fail("peer read %d (%03x) lost with the link and not reported", entry.first,
                                             entry.second.seq);
    owed.clear();
  }

  void give_answer(const uint32_t* hdr) {
    answers_given++;
    uint32_t key = completion_key(hdr);
    bool ends = cpl_ends(hdr);
    for (auto it = owed.begin(); it != owed.end();) {
      if (request_key(it->second.hdr) != key) {
        ++it;
      } else if (ends) {
        answered[it->first] = it->second.seq;
        it = owed.erase(it);
      } else {
        it->second.expect = owed_report(it->second.expect, hdr);
        it->second.split = true;
        splits_applied++;
        ++it;
      }
    }
  }

  // Random hand-over of one kind: 0 a split, 1 a CplD that ends its read, 2
  // an error status or a Cpl without data, 3 every field left random. The
  // tag, TC and attribute bits and the Lower Address are kept.
  void shape_completion(uint32_t* hdr, int kind) {
    if (kind == 3) return;
    int lower_addr = hdr[1] & 0x7F;
    int length, carried;
    do {
      length = 1 + int(rng() % (rng() % 2 ? 32 : 1024));
      carried = 4 * length - (lower_addr & 3);
    } while (kind == 0 && carried >= 4096);
    int byte_count = kind == 0 ? carried + 1 + int(rng() % (4096 - carried)) : 1 + int(rng() % carried);
    int status = kind == 2 && rng() % 2 ? 1 + int(rng() % 7) : 0;
    bool data = kind != 2 || (status != 0 && rng() % 2);
    hdr[3] = (hdr[3] & 0x00FFFC00u) | (data ? 0x4A000000u : 0x0A000000u) | uint32_t(length & 0x3FF);
    hdr[2] = (hdr[2] & 0xFFFF1000u) | (uint32_t(status) << 13) | uint32_t(byte_count & 0xFFF);
  }

  void queue_tx(const Bytes& tlp, int owe) {
    tx_queue.push_back(tlp);
    tx_owe_queue.push_back(owe);
  }

  // ONE CLOCK CYCLE
  void drive_inputs() {
    clear_bits(top->i_mac_rx);
    if (garbage) random_bits(top->i_mac_rx, 0, pos::MAC_SOP + 1);
    top->i_mac_rx_valid = 0;
    if (current_beat >= current.size() && !(rx_gap_percent && int(rng() % 100) < rx_gap_percent)) {
      current = next_packet();
      current_beat = 0;
    }
    if (current_beat == 0 && !current.empty() && trace) {
      Bytes bytes;
      for (const Beat& beat : current) {
        int count = beat.eop ? (beat.dllp ? 6 : 4 * (beat.end_dw + 1)) : BEAT_BYTES;
        bytes.insert(bytes.end(), beat.data, beat.data + count);
      }
      trace_packet(true, current[0].dllp, bytes.data(), bytes.size());
    }
    if (current_beat < current.size()) {
      const Beat& beat = current[current_beat];
      if (beat.dllp && !beat.err && (beat.data[0] == 0x00 || beat.data[0] == 0x10)) {
        uint16_t crc = dllcrc::dllp_crc16(beat.data);
        if (beat.data[4] == uint8_t(crc) && beat.data[5] == uint8_t(crc >> 8))
          acks_driven.push_back({cycle, uint16_t(((beat.data[2] & 0xF) << 8) | beat.data[3])});
      }
      // DWs after the end DW, DLLP bytes 6 on and bits above BEAT_W are ignored
      int used = beat.eop ? (beat.dllp ? 6 : 4 * (beat.end_dw + 1)) : BEAT_BYTES;
      for (int i = 0; i < BEAT_BYTES; i++)
        put_bits(top->i_mac_rx, 8 * i, 8, garbage && i >= used ? uint8_t(rng()) : beat.data[i]);
      if (rate_log && !beat.dllp) rx_in_cycles.push_back(cycle);
      put_bits(top->i_mac_rx, pos::MAC_END, LINK_END_W, beat.end_dw);
      put_bits(top->i_mac_rx, pos::MAC_ERR, 1, beat.err);
      put_bits(top->i_mac_rx, pos::MAC_DLLP, 1, beat.dllp);
      put_bits(top->i_mac_rx, pos::MAC_EOP, 1, beat.eop);
      put_bits(top->i_mac_rx, pos::MAC_SOP, 1, beat.sop);
      top->i_mac_rx_valid = 1;
    }

    clear_bits(top->i_tx);
    if (garbage) random_bits(top->i_tx, 0, pos::TX_SOP + 1);
    top->i_tx_valid = 0;
    bool owe_next = !tx_owe_queue.empty() && tx_owe_queue.front() >= 0;
    bool may_offer = link_up || (offer_after_loss && (link_was_up || cycle <= loss_cycle + uint64_t(offer_after_loss)));
    if (!tx_active && !tx_queue.empty() && link_up && owe_next && top->o_peer_free == 0) free_waits++;
    if (!tx_active && !tx_queue.empty() && may_offer && !(owe_next && top->o_peer_free == 0)) {
      tx_current = tx_queue.front();
      tx_queue.pop_front();
      tx_current_owe = -1;
      if (!tx_owe_queue.empty()) {
        tx_current_owe = tx_owe_queue.front();
        tx_owe_queue.pop_front();
        // A MemRd with a 3 or 4 DW header and the other fields random. Its
        // address is drawn again until no read taken has the same report.
        for (int i = 0; i < 4; i++) tx_current_hdr[i] = uint32_t(rng());
        tx_current_hdr[3] &= 0x20FFFFFFu;
        auto fixed = fixed_hdr.find(tx_current_owe);
        if (fixed != fixed_hdr.end()) {
          tx_current_hdr[3] = fixed->second.first;
          tx_current_hdr[2] = fixed->second.second;
        }
        while (report_id.count(peer_report(tx_current_hdr))) {
          tx_current_hdr[1] = uint32_t(rng());
          tx_current_hdr[0] = uint32_t(rng());
        }
      }
      tx_beat = 0;
      tx_active = true;
    }
    top->i_tx_owe = tx_active && tx_beat == 0 && tx_current_owe >= 0;
    for (int i = 0; i < 4; i++) top->i_tx_owe_hdr[i] = top->i_tx_owe ? tx_current_hdr[i] : 0;
    top->i_peer_drop_hold = drop_hold_percent && int(rng() % 100) < drop_hold_percent;
    // Scheduled answers take the slots from a random one on, and random ones
    // a random slot.
    top->i_peer_cpl_taken = 0;
    for (int i = 0; i < 4 * PEER_CPLS; i++) top->i_peer_cpl_taken_hdr[i] = 0;
    int slot = int(rng() % PEER_CPLS);
    int given = 0;
    while (!answers.empty() && answers.front().cycle <= cycle) {
      const Answer& answer = answers.front();
      if (answer.cycle < cycle || given == PEER_CPLS) {
        fail("completion hand-over scheduled for cycle %llu not given", (unsigned long long)answer.cycle);
      } else {
        top->i_peer_cpl_taken |= 1u << slot;
        for (int i = 0; i < 4; i++) top->i_peer_cpl_taken_hdr[4 * slot + i] = answer.hdr[i];
        give_answer(answer.hdr);
        slot = (slot + 1) % PEER_CPLS;
        given++;
      }
      answers.pop_front();
    }
    if (!given && answer_percent && top->o_dl_up && int(rng() % 100) < answer_percent) {
      uint32_t hdr[4] = {0, uint32_t(rng()), uint32_t(rng()), uint32_t(rng()) & ~0x00880000u};
      // An owed read is drawn from the eight taken last, which are the most
      // likely to be lost before their Ack.
      if (!owed.empty() && rng() % 2) {
        auto it = owed.end();
        std::advance(it, -1 - int(rng() % std::min<size_t>(owed.size(), 8)));
        hdr[3] |= it->second.hdr[3] & 0x00880000u;
        hdr[1] = (it->second.hdr[2] & 0xFFFFFF00u) | (hdr[1] & 0xFFu);
      }
      static const int KINDS[8] = {0, 0, 0, 0, 1, 1, 2, 3};
      shape_completion(hdr, KINDS[rng() % 8]);
      top->i_peer_cpl_taken = 1u << slot;
      for (int i = 0; i < 4; i++) top->i_peer_cpl_taken_hdr[4 * slot + i] = hdr[i];
      give_answer(hdr);
    }
    top->i_peer_cpl_held = answers_held || top->i_peer_cpl_taken != 0;
    if (tx_active) {
      clear_bits(top->i_tx);
      if (garbage) random_bits(top->i_tx, BEAT_W, LINK_W - BEAT_W);
      size_t offset = tx_beat * BEAT_BYTES;
      size_t count = std::min<size_t>(BEAT_BYTES, tx_current.size() - offset);
      for (size_t i = 0; i < count; i++) put_bits(top->i_tx, int(8 * i), 8, tx_current[offset + i]);
      bool last = offset + BEAT_BYTES >= tx_current.size();
      put_bits(top->i_tx, pos::TX_SOP, 1, tx_beat == 0);
      put_bits(top->i_tx, pos::TX_EOP, 1, last);
      put_bits(top->i_tx, pos::TX_END, LINK_END_W, last ? uint32_t(count / 4 - 1) : 0);
      put_bits(top->i_tx, pos::TX_LEN, 11, tx_beat == 0 ? uint32_t(tx_current.size() / 4) : 0);
      top->i_tx_valid = 1;
    }

    if (mac_ready_toggle)
      top->i_mac_tx_ready = (cycle / uint64_t(mac_ready_toggle)) % 2 == 0;
    else
      top->i_mac_tx_ready = mac_ready_percent >= 100 || int(rng() % 100) < mac_ready_percent;
    if (link_was_up && !link_up) loss_cycle = cycle;
    link_was_up = link_up;
    if (link_up) {
      answers_settled = false;
    } else if (!answers_settled && cycle > loss_cycle && !top->i_peer_cpl_held) {
      answers_settled = true;
      settle_cycle = cycle;
    }
    top->i_link_up = link_up;
    top->i_link_down_expected = link_down_expected;
    top->i_fc_return = 0;
    if (!fc_returns.empty() && top->o_dl_up) {
      top->i_fc_return = fc_returns.front();
      fc_returns.pop_front();
    }
    top->i_replay_timer_cycles = replay_timer;
    top->i_acknak_timer_cycles = acknak_timer;
    top->i_updatefc_timer_cycles = updatefc_timer;
  }

  // Bits above BEAT_W and end indices past the beat are driven zero. One
  // failure per test each.
  bool unused_seen[4] = {};

  void check_unused_outputs() {
    bool found[4] = {};
    for (int bit = BEAT_W; bit < LINK_W; bit += 32) {
      found[0] |= get_bits(top->o_mac_tx, bit, 32) != 0;
      found[1] |= get_bits(top->o_rx, bit, 32) != 0;
    }
    found[2] = int(get_bits(top->o_mac_tx, pos::MAC_END, LINK_END_W)) >= BEAT_DWORDS;
    found[3] = int(get_bits(top->o_rx, pos::RX_END, LINK_END_W)) >= BEAT_DWORDS;
    const char* what[4] = {"o_mac_tx data above BEAT_W not zero", "o_rx data above BEAT_W not zero",
                           "o_mac_tx end index past the beat", "o_rx end index past the beat"};
    for (int i = 0; i < 4; i++)
      if (found[i] && !unused_seen[i]) {
        unused_seen[i] = true;
        fail("%s", what[i]);
      }
  }

  template <typename W>
  void random_bits(W& word, int low, int width) {
    for (int bit = low; bit < low + width; bit += 32)
      put_bits(word, bit, std::min(32, low + width - bit), uint32_t(rng()));
  }

  void step() {
    drive_inputs();
    top->i_clk = 0;
    top->eval();

    if (top->i_rst_n) {
      bool tx_fire = top->o_mac_tx_valid && top->i_mac_tx_ready;
      check_unused_outputs();
      if (rate_log)
        rate.push_back({bool(top->i_tx_valid), bool(top->o_tx_ready), tx_active && tx_beat == 0,
                        bool(top->o_mac_tx_valid), get_bits(top->o_mac_tx, pos::MAC_SOP, 1) != 0,
                        get_bits(top->o_mac_tx, pos::MAC_EOP, 1) != 0, get_bits(top->o_mac_tx, pos::MAC_DLLP, 1) != 0});
      if (rate_log && top->o_rx_valid) rx_out_cycles.push_back(cycle);
      if (wire_in_packet && !top->o_mac_tx_valid && link_up) fail("o_mac_tx_valid drops inside a packet");
      if (tx_fire) {
        Beat beat;
        for (int i = 0; i < BEAT_BYTES; i++) beat.data[i] = uint8_t(get_bits(top->o_mac_tx, 8 * i, 8));
        beat.end_dw = int(get_bits(top->o_mac_tx, pos::MAC_END, LINK_END_W));
        beat.err = get_bits(top->o_mac_tx, pos::MAC_ERR, 1);
        beat.dllp = get_bits(top->o_mac_tx, pos::MAC_DLLP, 1);
        beat.eop = get_bits(top->o_mac_tx, pos::MAC_EOP, 1);
        beat.sop = get_bits(top->o_mac_tx, pos::MAC_SOP, 1);
        wire_beat(beat);
      }
      if (top->o_rx_valid) {
        Beat beat;
        for (int i = 0; i < BEAT_BYTES; i++) beat.data[i] = uint8_t(get_bits(top->o_rx, 8 * i, 8));
        beat.end_dw = int(get_bits(top->o_rx, pos::RX_END, LINK_END_W));
        beat.eop = get_bits(top->o_rx, pos::RX_EOP, 1);
        beat.sop = get_bits(top->o_rx, pos::RX_SOP, 1);
        rx_beat(beat, get_bits(top->o_rx, pos::RX_OK, 1));
      }
      peer_reads_monitor();
      if (top->i_tx_valid && top->o_tx_ready) {
        size_t beats = (tx_current.size() + BEAT_BYTES - 1) / BEAT_BYTES;
        if (tx_beat == 0) {
          tx_expected.push_back(tx_current);
          tx_accepted++;
          if (tx_current_owe >= 0) {
            Owed entry;
            entry.seq = tx_seq;
            for (int i = 0; i < 4; i++) entry.hdr[i] = tx_current_hdr[i];
            entry.expect = peer_report(tx_current_hdr);
            report_id[entry.expect] = tx_current_owe;
            owed[tx_current_owe] = entry;
            owed_taken++;
            take_cycle = cycle;
          }
          tx_seq = seq_add(tx_seq, 1);
        }
        if (++tx_beat >= beats) tx_active = false;
      }
      // Containment stays BUSY while a read of the lost link may still be reported
      if (dl_was_up && !top->o_dl_up) dl_down_cycle = cycle;
      dl_was_up = top->o_dl_up;
      if (!top->o_dl_up && !top->o_peer_busy)
        for (const auto& entry : owed)
          if (!acked_any(entry.second.seq)) {
            fail("o_peer_busy clear with peer read %d (%03x) of the lost link not reported", entry.first,
                 entry.second.seq);
            break;
          }
      uint32_t cor = get_bits(top->o_err_evt, pos::EVT_COR, 16);
      uint32_t unc = get_bits(top->o_err_evt, pos::EVT_UNC, 32);
      for (int i = 0; i < 16; i++) cor_count[i] += (cor >> i) & 1;
      for (int i = 0; i < 32; i++) unc_count[i] += (unc >> i) & 1;
      retrain_count += top->o_retrain_req;
      if (dl_states.empty() || dl_states.back() != top->o_dl_state) dl_states.push_back(top->o_dl_state);
      if (top->o_dl_up != (top->o_dl_state == DL_ACTIVE)) fail("o_dl_up disagrees with o_dl_state");
    }

    top->i_clk = 1;
    top->eval();
    cycle++;
    if (context->gotError() || context->gotFinish()) {
      fail("RTL assertion failed or $stop, test aborted");
      context->gotError(false);
      context->gotFinish(false);
      throw TestAbort();
    }
    if (current_beat < current.size()) current_beat++;
    peer_timer();
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  bool run_until(const std::function<bool()>& done, int limit) {
    for (int i = 0; i < limit; i++) {
      if (done()) return true;
      step();
    }
    return done();
  }

  // START OF EVERY TEST
  void reset() {
    link_up = false;
    link_down_expected = false;
    reset_peer();
    top->i_rst_n = 0;
    for (int i = 0; i < 8; i++) step();
    top->i_rst_n = 1;
    step();
    for (auto& count : cor_count) count = 0;
    for (auto& count : unc_count) count = 0;
    retrain_count = 0;
    dl_states.clear();
    wire_log.clear();
    dllp_log.clear();
    corrupted_sent = nullified_sent = bad_dllps_sent = naks_sent = 0;
    rx_delivered = rx_discarded = 0;
    tx_accepted = 0;
  }

  bool bring_up(int limit = 2000) {
    link_up = true;
    bool up = run_until([&] { return top->o_dl_up && peer_fc == PEER_ACTIVE; }, limit);
    if (!up)
      fail("link not active after %d cycles (DL state %d, peer state %d, %zu DLLPs from tdy_dll, InitFC seen %d%d%d)",
           limit, int(top->o_dl_state), int(peer_fc), dllp_log.size(), dut_fc_seen[0], dut_fc_seen[1], dut_fc_seen[2]);
    return up;
  }

  void start() {
    reset();
    bring_up();
  }

  // Both sides have delivered and acknowledged everything.
  bool drain(int limit = 20000) {
    bool done = run_until(
        [&] {
          return tx_queue.empty() && !tx_active && tx_expected.empty() && peer_pending.empty() &&
                 peer_held.empty() && peer_sent.empty() && !rx_in_packet;
        },
        limit);
    if (!done)
      fail("no quiescence: %zu to accept, %zu undelivered to the peer, %zu held by the peer, %zu undelivered on o_rx",
           tx_queue.size(), tx_expected.size(), peer_held.size(), peer_sent.size());
    // the last ACK of tdy_dll may still be under way
    run(3 * acknak_timer + 40);
    return done;
  }

  void send_dllp(uint32_t content, bool bad_crc = false, bool err = false) {
    forced.push_back(frame_dllp(content, bad_crc, err));
  }

  uint16_t dut_next_seq() const { return wire_new_seq; }

  int count_replays_since(uint64_t since) const {
    int count = 0;
    for (const auto& entry : wire_log)
      if (entry.cycle >= since && entry.replay) count++;
    return count;
  }

  std::vector<uint16_t> replays_since(uint64_t since) const {
    std::vector<uint16_t> seqs;
    for (const auto& entry : wire_log)
      if (entry.cycle >= since && entry.replay) seqs.push_back(entry.seq);
    return seqs;
  }

  uint64_t replayed_bytes_since(uint64_t since) const {
    uint64_t bytes = 0;
    for (const auto& entry : wire_log)
      if (entry.cycle >= since && entry.replay) bytes += entry.bytes;
    return bytes;
  }

  int count_dllps_since(uint64_t since, int type) const {
    int count = 0;
    for (const auto& entry : dllp_log)
      if (entry.cycle >= since && int(entry.content >> 24) == type) count++;
    return count;
  }

  // Events outside the allowed set fail the test.
  void expect_events(std::map<int, std::pair<uint64_t, uint64_t>> cor, std::map<int, std::pair<uint64_t, uint64_t>> unc) {
    for (int i = 0; i < 16; i++) {
      auto range = cor.count(i) ? cor[i] : std::make_pair(uint64_t(0), uint64_t(0));
      if (cor_count[i] < range.first || cor_count[i] > range.second)
        fail("correctable event bit %d seen %llu times, expected %llu to %llu", i, (unsigned long long)cor_count[i],
             (unsigned long long)range.first, (unsigned long long)range.second);
    }
    for (int i = 0; i < 32; i++) {
      auto range = unc.count(i) ? unc[i] : std::make_pair(uint64_t(0), uint64_t(0));
      if (unc_count[i] < range.first || unc_count[i] > range.second)
        fail("uncorrectable event bit %d seen %llu times, expected %llu to %llu", i, (unsigned long long)unc_count[i],
             (unsigned long long)range.first, (unsigned long long)range.second);
    }
  }

  uint32_t fc_limit(int type, int low, int width) { return get_bits(top->o_fc_limit, type * pos::FC_W + low, width); }
};

using Range = std::pair<uint64_t, uint64_t>;
static const uint64_t MANY = ~0ull;

// TESTS
static void test_crc(Bench& bench) { bench.check(dllcrc::self_test(), "CRC routines disagree with the known answers"); }

static void test_basic(Bench& bench) {
  bench.start();
  for (int i = 0; i < 200; i++) {
    bench.tx_queue.push_back(make_tlp(bench.rng, 64));
    bench.peer_pending.push_back(make_tlp(bench.rng, 64));
  }
  bench.drain();
  bench.check(bench.rx_delivered == 200, "not every peer TLP delivered on o_rx");
  bench.expect_events({}, {});
}

// The MAC takes a beat in half of the cycles, with replays under way.
static void test_backpressure(Bench& bench) {
  bench.replay_timer = 300;
  bench.start();
  bench.mac_ready_percent = 50;
  bench.peer_ack_delay = 200;
  for (int i = 0; i < 300; i++) {
    bench.tx_queue.push_back(make_tlp(bench.rng, 64));
    bench.peer_pending.push_back(make_tlp(bench.rng, 16));
  }
  bench.drain(60000);
  bench.mac_ready_percent = 100;
  bench.check(bench.rx_delivered == 300, "not every peer TLP delivered on o_rx");
  bench.expect_events({{COR_REPLAY_TIMEOUT, Range(0, MANY)}, {COR_REPLAY_ROLLOVER, Range(0, MANY)}}, {});
}

// Holds tdy_dll's TLPs unacknowledged: the peer sends no Ack of its own.
static void send_held(Bench& bench, int count, int max_dw) {
  bench.peer_auto_ack = false;
  for (int i = 0; i < count; i++) bench.tx_queue.push_back(make_tlp(bench.rng, max_dw));
  bench.run_until([&] { return bench.tx_expected.empty() && bench.tx_queue.empty() && !bench.tx_active; }, 4000);
  bench.check(bench.tx_expected.empty(), "peer did not receive the held TLPs");
}

static void test_r1_at_ackd(Bench& bench) {
  bench.replay_timer = 4000;
  bench.start();
  send_held(bench, 4, 8);
  bench.run(40);

  // Ack at ACKD_SEQ (4095) does nothing.
  uint64_t mark = bench.cycle;
  bench.send_dllp(ack_content(false, SEQ_MASK));
  bench.run(100);
  bench.check(bench.count_replays_since(mark) == 0, "Ack at ACKD_SEQ started a replay");

  // Ack 1 purges 0 and 1, a second Ack 1 is at ACKD_SEQ.
  bench.send_dllp(ack_content(false, 1));
  bench.send_dllp(ack_content(false, 1));
  bench.run(100);

  // Nak at ACKD_SEQ replays 2 and 3.
  mark = bench.cycle;
  bench.send_dllp(ack_content(true, 1));
  bench.run(200);
  std::vector<uint16_t> replayed;
  for (const auto& entry : bench.wire_log)
    if (entry.cycle >= mark && entry.replay) replayed.push_back(entry.seq);
  bench.check(replayed.size() >= 2 && replayed[0] == 2 && replayed[1] == 3,
              "Nak at ACKD_SEQ did not replay exactly the unacknowledged TLPs 2 and 3");
  bench.check(replayed.size() == 2, "Nak at ACKD_SEQ replayed more than TLPs 2 and 3");

  // First TLP after a fresh start corrupted: the peer's honest Nak 4095
  bench.send_dllp(ack_content(false, 3));
  bench.run(50);
  mark = bench.cycle;
  bench.wire_corrupt_next = 1;
  bench.tx_queue.push_back(make_tlp(bench.rng, 8));
  bench.tx_queue.push_back(make_tlp(bench.rng, 8));
  bench.run(100);
  bench.peer_auto_ack = true;
  bench.drain();
  bench.check(bench.count_dllps_since(0, 0x10) == 0, "tdy_dll sent a Nak without a reason");
  bench.check(bench.count_replays_since(mark) >= 2, "Nak at ACKD_SEQ after a corrupted TLP did not replay");
  bench.expect_events({}, {});
}

static void test_r1_outside(Bench& bench) {
  bench.replay_timer = 4000;
  bench.start();
  send_held(bench, 4, 8);
  bench.run(40);

  // ACKD_SEQ is 4095 and NEXT_TRANSMIT_SEQ 4: 4 and 4094 are outside.
  uint64_t mark = bench.cycle;
  bench.send_dllp(ack_content(false, 4));
  bench.run(30);
  bench.send_dllp(ack_content(false, 4094));
  bench.run(30);
  bench.send_dllp(ack_content(false, 0x800));
  bench.run(60);
  bench.check(bench.unc_count[UNC_DL_PROTOCOL] == 3, "Ack outside the window not logged once each");
  bench.check(bench.count_replays_since(mark) == 0, "Ack outside the window started a replay");

  // Nothing was purged: Nak at 4095 replays all four.
  mark = bench.cycle;
  bench.send_dllp(ack_content(true, SEQ_MASK));
  bench.run(200);
  bench.check(bench.count_replays_since(mark) == 4, "Ack outside the window purged TLPs");
  bench.send_dllp(ack_content(false, 3));
  bench.run(50);
  bench.peer_auto_ack = true;
  bench.drain();
  bench.expect_events({}, {{UNC_DL_PROTOCOL, Range(3, 3)}});
}

static void test_nak_outside(Bench& bench) {
  bench.replay_timer = 4000;
  bench.start();
  send_held(bench, 3, 8);
  bench.send_dllp(ack_content(false, 0));
  bench.run(60);

  // ACKD_SEQ 0, NEXT_TRANSMIT_SEQ 3: Nak 3 and Nak 4095 are outside.
  uint64_t mark = bench.cycle;
  bench.send_dllp(ack_content(true, 3));
  bench.run(30);
  bench.send_dllp(ack_content(true, SEQ_MASK));
  bench.run(150);
  bench.check(bench.unc_count[UNC_DL_PROTOCOL] == 2, "Nak outside the window not logged once each");
  bench.check(bench.count_replays_since(mark) == 0, "Nak outside the window started a replay");

  // Nak at 0 replays 1 and 2.
  mark = bench.cycle;
  bench.send_dllp(ack_content(true, 0));
  bench.run(150);
  bench.check(bench.count_replays_since(mark) == 2, "Nak 0 did not replay TLPs 1 and 2");
  bench.peer_auto_ack = true;
  bench.send_dllp(ack_content(false, 2));
  bench.drain();
  bench.expect_events({}, {{UNC_DL_PROTOCOL, Range(2, 2)}});
}

// An Ack for a TLP accepted but not yet sent is outside the window: a data
// link protocol error, and the DLLP is otherwise ignored.
static void test_ack_unsent(Bench& bench) {
  bench.replay_timer = 4000;
  bench.start();
  send_held(bench, 2, 8);
  bench.run(40);

  // TLP 2 is accepted and held in the pipeline by the MAC.
  bench.mac_ready_percent = 0;
  bench.tx_queue.push_back(make_tlp(bench.rng, 8));
  bench.run_until([&] { return bench.tx_queue.empty() && !bench.tx_active; }, 200);
  bench.run(4);
  bench.check(bench.tx_accepted == 3, "TLP 2 not accepted while the MAC holds the link");
  bench.check(bench.tx_expected.size() == 1, "TLP 2 reached the peer while the MAC was not ready");

  uint64_t mark = bench.cycle;
  bench.send_dllp(ack_content(false, 2));
  bench.run(40);
  bench.check(bench.unc_count[UNC_DL_PROTOCOL] == 1, "Ack for an unsent TLP not logged as a protocol error");

  // TLP 2 leaves, then a Nak at 4095 must replay all three.
  bench.mac_ready_percent = 100;
  bench.run_until([&] { return bench.tx_expected.empty(); }, 400);
  bench.check(bench.tx_expected.empty(), "TLP 2 never reached the peer");
  bench.check(bench.count_replays_since(mark) == 0, "Ack for an unsent TLP started a replay");
  mark = bench.cycle;
  bench.send_dllp(ack_content(true, SEQ_MASK));
  bench.run(200);
  bench.check(bench.count_replays_since(mark) == 3, "Ack for an unsent TLP purged TLPs");

  // Once sent, the same Ack is valid.
  bench.send_dllp(ack_content(false, 2));
  bench.run(50);
  bench.peer_auto_ack = true;
  bench.drain();
  bench.expect_events({}, {{UNC_DL_PROTOCOL, Range(1, 1)}});
}

static void test_nullified(Bench& bench) {
  bench.start();
  std::mt19937& rng = bench.rng;

  // Nullified TLP 0, then TLP 0 good, both with two beats and with one.
  for (int dwords : {20, 2}) {
    uint16_t seq = bench.peer_nts;
    Bytes tlp = make_write(rng, dwords);
    bench.peer_sent[seq] = tlp;
    bench.forced.push_back(frame_tlp(seq, tlp, true, false));
    bench.run(60);
    bench.check(bench.rx_expect_seq == seq, "nullified TLP accepted");
    bench.forced.push_back(frame_tlp(seq, tlp, false, false));
    bench.peer_nts = seq_add(seq, 1);
    bench.peer_held.push_back({seq, tlp});
    bench.run(60);
    bench.check(bench.rx_expect_seq == seq_add(seq, 1), "TLP after a nullified copy not accepted");
  }
  bench.check(bench.count_dllps_since(0, 0x10) == 0, "nullified TLP drew a Nak");
  bench.expect_events({}, {});

  // Error marker with a good LCRC is a bad TLP and draws one Nak.
  uint16_t seq = bench.peer_nts;
  Bytes tlp = make_write(rng, 4);
  Packet packet = frame_tlp(seq, tlp, false, false);
  packet.back().err = true;
  bench.forced.push_back(packet);
  bench.run(60);
  bench.check(bench.count_dllps_since(0, 0x10) == 1, "error marker with a good LCRC drew no Nak");
  bench.check(bench.cor_count[COR_BAD_TLP] == 1, "error marker with a good LCRC not a bad TLP");
  bench.drain();
}

// Acks coalesce under the AckNak timer and end with the last TLP.
static void test_ack_coalescing(Bench& bench) {
  bench.acknak_timer = 64;
  bench.start();
  uint64_t mark = bench.cycle;
  for (int i = 0; i < 40; i++) bench.peer_pending.push_back(make_tlp(bench.rng, 0));
  bench.run(300);
  int acks = bench.count_dllps_since(mark, 0x00);
  bench.check(acks >= 1 && acks <= 3, "Acks not coalesced under the AckNak timer");
  uint32_t last = 0;
  for (const auto& entry : bench.dllp_log)
    if (entry.cycle >= mark && (entry.content >> 24) == 0x00) last = entry.content;
  bench.check(last == ack_content(false, 39), "last Ack does not name the last TLP");
  bench.drain();
  bench.expect_events({}, {});
  bench.acknak_timer = 16;
}

// One Nak per NAK_SCHEDULED episode, every unexpected TLP a bad TLP.
static void test_nak_scheduled(Bench& bench) {
  bench.start();
  std::vector<Bytes> tlps;
  for (int i = 0; i < 3; i++) {
    tlps.push_back(make_tlp(bench.rng, 8));
    bench.peer_sent[uint16_t(i)] = tlps.back();
    bench.peer_held.push_back({uint16_t(i), tlps.back()});
  }
  bench.peer_nts = 3;

  // TLP 0 is lost, so 1 and 2 arrive out of sequence.
  bench.forced.push_back(frame_tlp(1, tlps[1], false, false));
  bench.forced.push_back(frame_tlp(2, tlps[2], false, false));
  bench.run_until([&] { return bench.peer_sent.empty(); }, 400);
  bench.check(bench.rx_delivered == 3, "TLPs 0 to 2 not delivered after the Nak");
  bench.check(bench.count_dllps_since(0, 0x10) == 1, "one Nak expected for two out-of-sequence TLPs");
  bench.check(bench.cor_count[COR_BAD_TLP] == 2, "out-of-sequence TLPs not logged as bad TLPs");

  // A new episode after the good TLPs: TLP 5 arrives with 3 expected.
  bench.forced.push_back(frame_tlp(5, make_tlp(bench.rng, 8), false, false));
  bench.run(80);
  bench.check(bench.count_dllps_since(0, 0x10) == 2, "second NAK_SCHEDULED episode drew no Nak");
  bench.drain();
  bench.expect_events({{COR_BAD_TLP, Range(3, 3)}}, {});
}

static void test_replay_timeout(Bench& bench) {
  bench.replay_timer = 300;
  bench.start();
  send_held(bench, 3, 16);
  uint64_t sent = bench.cycle;
  bench.run_until([&] { return bench.count_replays_since(sent) > 0; }, 1000);
  uint64_t first = 0;
  for (const auto& entry : bench.wire_log)
    if (entry.replay) {
      first = entry.cycle;
      break;
    }
  bench.check(first != 0, "replay timer never expired");
  bench.check(first >= sent + 300 - 40, "replay before the replay timer could expire");
  bench.run(100);
  bench.check(bench.cor_count[COR_REPLAY_TIMEOUT] == 1, "replay timeout not logged once");
  bench.check(bench.count_replays_since(sent) == 3, "timer replay did not resend the three TLPs");
  bench.peer_auto_ack = true;
  bench.drain();
  bench.expect_events({{COR_REPLAY_TIMEOUT, Range(1, 1)}}, {});
}

static void test_replay_rollover(Bench& bench) {
  bench.replay_timer = 200;
  bench.start();
  send_held(bench, 2, 8);

  // Three expiries replay, the fourth rolls REPLAY_NUM over.
  bench.run_until([&] { return bench.cor_count[COR_REPLAY_TIMEOUT] == 3; }, 2000);
  bench.run(60);
  bench.check(bench.retrain_count == 0, "retrain before REPLAY_NUM rolled over");
  bench.run_until([&] { return bench.cor_count[COR_REPLAY_TIMEOUT] == 4; }, 1000);
  bench.run(60);
  bench.check(bench.retrain_count == 1, "no retrain pulse on the fourth replay");
  bench.check(bench.cor_count[COR_REPLAY_ROLLOVER] == 1, "replay rollover not logged");
  bench.check(bench.top->o_dl_up, "link layer left DL_Active on a retrain");

  // Progress clears REPLAY_NUM: three more expiries give no retrain.
  bench.send_dllp(ack_content(false, 0));
  bench.run(20);
  uint64_t timeouts = bench.cor_count[COR_REPLAY_TIMEOUT];
  bench.run_until([&] { return bench.cor_count[COR_REPLAY_TIMEOUT] == timeouts + 3; }, 2000);
  bench.run(60);
  bench.check(bench.retrain_count == 1, "REPLAY_NUM not cleared by an Ack with progress");

  // Ack at ACKD_SEQ does not clear it: the fourth expiry since progress retrains.
  bench.send_dllp(ack_content(false, 0));
  bench.run_until([&] { return bench.cor_count[COR_REPLAY_TIMEOUT] == timeouts + 4; }, 1000);
  bench.run(60);
  bench.check(bench.retrain_count == 2, "Ack at ACKD_SEQ cleared REPLAY_NUM");
  bench.peer_auto_ack = true;
  bench.drain();
  bench.expect_events({{COR_REPLAY_TIMEOUT, Range(timeouts + 4, MANY)}, {COR_REPLAY_ROLLOVER, Range(2, MANY)}}, {});
}

// Naks count towards REPLAY_NUM as timer expiries do.
static void test_nak_rollover(Bench& bench) {
  bench.replay_timer = 20000;
  bench.start();
  send_held(bench, 2, 8);
  for (int nak = 1; nak <= 4; nak++) {
    bench.send_dllp(ack_content(true, SEQ_MASK));
    bench.run(80);
    uint64_t expected = nak == 4 ? 1 : 0;
    if (bench.retrain_count != expected) bench.fail("after Nak %d: %llu retrain pulses", nak, (unsigned long long)bench.retrain_count);
  }
  bench.check(bench.cor_count[COR_REPLAY_ROLLOVER] == 1, "replay rollover by Naks not logged");
  bench.peer_auto_ack = true;
  bench.drain();
  bench.expect_events({{COR_REPLAY_ROLLOVER, Range(1, 1)}}, {});
}

static void test_seq_wrap(Bench& bench) {
  bench.start();
  for (int i = 0; i < 4200; i++) {
    bench.tx_queue.push_back(make_tlp(bench.rng, 4));
    bench.peer_pending.push_back(make_tlp(bench.rng, 4));
  }
  bench.drain(200000);
  bench.check(bench.rx_delivered == 4200, "not every TLP delivered across the wrap");
  bench.check(bench.tx_accepted == 4200 && bench.peer_nrs == 4200 - 4096, "transmit side did not wrap");
  bench.expect_events({}, {});
}

static void test_bad_dllp(Bench& bench) {
  bench.replay_timer = 4000;
  bench.start();
  send_held(bench, 3, 8);
  bench.run(30);

  // A bad Ack purges nothing, a bad Nak replays nothing.
  uint64_t mark = bench.cycle;
  bench.send_dllp(ack_content(false, 2), true);
  bench.run(30);
  bench.send_dllp(ack_content(true, SEQ_MASK), true);
  bench.run(30);
  bench.send_dllp(ack_content(true, SEQ_MASK), false, true);
  bench.run(100);
  bench.check(bench.cor_count[COR_BAD_DLLP] == 3, "bad DLLPs not logged once each");
  bench.check(bench.count_replays_since(mark) == 0, "bad Nak started a replay");
  bench.send_dllp(ack_content(true, SEQ_MASK));
  bench.run(150);
  bench.check(bench.count_replays_since(mark) == 3, "bad Ack purged TLPs");

  // Bad UpdateFC leaves the limits alone.
  uint32_t before = bench.fc_limit(FC_P, pos::FC_HDR, 8);
  bench.send_dllp(fc_content(0x80, 99, 999), true);
  bench.run(20);
  bench.check(bench.fc_limit(FC_P, pos::FC_HDR, 8) == before, "bad UpdateFC changed the limit");
  bench.peer_auto_ack = true;
  bench.send_dllp(ack_content(false, 2));
  bench.drain();
  bench.expect_events({{COR_BAD_DLLP, Range(4, 4)}}, {});
}

// One flow-control initialisation scripted by the peer.
static void fc_case(Bench& bench, const char* name, const std::vector<uint32_t>& script, bool tlp_last,
                    bool resend = false) {
  bench.reset();
  bench.peer_fc_auto = false;
  bench.link_up = true;
  bench.run(10);
  bench.check(bench.top->o_dl_state == DL_INIT1, "not in DL_Init1 after link up");
  for (uint32_t content : script) {
    bench.send_dllp(content);
    bench.run(3);
  }
  if (tlp_last) {
    Bytes tlp = make_write(bench.rng, 4);
    bench.peer_sent[0] = tlp;
    bench.peer_held.push_back({0, tlp});
    bench.peer_nts = 1;
    bench.forced.push_back(frame_tlp(0, tlp, false, false));
  }
  bench.run_until([&] { return bench.top->o_dl_up; }, 200);
  // InitFC2s received in DL_Init1 count only towards DL_Init2, so the peer
  // has to repeat its round, as it would periodically.
  if (resend) {
    if (bench.top->o_dl_up) bench.fail("%s: InitFC2s of DL_Init1 also ended DL_Init2", name);
    for (int type = 0; type < 3; type++)
      bench.send_dllp(fc_content(0xC0 + 0x10 * type, bench.peer_adv_hdr[type], bench.peer_adv_data[type]));
    bench.run_until([&] { return bench.top->o_dl_up; }, 200);
  }
  if (!bench.top->o_dl_up) bench.fail("%s: DL_Active not reached", name);
  bench.peer_fc = Bench::PEER_ACTIVE;
  bench.peer_fc_auto = true;
  bench.run(100);

  for (int type = 0; type < 3; type++) {
    bool hdr_inf = bench.peer_adv_hdr[type] == 0, data_inf = bench.peer_adv_data[type] == 0;
    if (bench.fc_limit(type, pos::FC_HDR_INF, 1) != hdr_inf ||
        (!hdr_inf && int(bench.fc_limit(type, pos::FC_HDR, 8)) != bench.peer_adv_hdr[type]))
      bench.fail("%s: header limit of type %d is wrong", name, type);
    if (bench.fc_limit(type, pos::FC_DATA_INF, 1) != data_inf ||
        (!data_inf && int(bench.fc_limit(type, pos::FC_DATA, 12)) != bench.peer_adv_data[type]))
      bench.fail("%s: data limit of type %d is wrong", name, type);
    if (bench.dut_fc_hdr[type] != ADV_HDR[type] || bench.dut_fc_data[type] != ADV_DATA[type])
      bench.fail("%s: tdy_dll advertised %d/%d for type %d", name, bench.dut_fc_hdr[type], bench.dut_fc_data[type],
                 type);
  }
  std::vector<int> expected = {DL_INACTIVE, DL_INIT1, DL_INIT2, DL_ACTIVE};
  if (bench.dl_states != expected) bench.fail("%s: DL states out of order", name);
  if (tlp_last && bench.rx_delivered != 1) bench.fail("%s: TLP that completed initialisation not delivered", name);

  bench.tx_queue.push_back(make_tlp(bench.rng, 8));
  bench.peer_pending.push_back(make_tlp(bench.rng, 8));
  bench.drain();
  bench.expect_events({}, {});
}

static void test_fc_orders(Bench& bench) {
  // The peer has not seen tdy_dll's InitFC1s in the first cases, so its
  // own InitFC2s only follow once it has.
  auto fc1 = [&](int type) { return fc_content(0x40 + 0x10 * type, bench.peer_adv_hdr[type], bench.peer_adv_data[type]); };
  auto fc2 = [&](int type) { return fc_content(0xC0 + 0x10 * type, bench.peer_adv_hdr[type], bench.peer_adv_data[type]); };
  fc_case(bench, "P NP CPL", {fc1(FC_P), fc1(FC_NP), fc1(FC_CPL), fc2(FC_P), fc2(FC_NP), fc2(FC_CPL)}, false);
  fc_case(bench, "CPL NP P", {fc1(FC_CPL), fc1(FC_NP), fc1(FC_P), fc2(FC_NP), fc2(FC_CPL), fc2(FC_P)}, false);
  fc_case(bench, "InitFC2 only", {fc2(FC_NP), fc2(FC_P), fc2(FC_CPL)}, false, true);
  fc_case(bench, "mixed", {fc1(FC_NP), fc2(FC_P), fc1(FC_NP), fc2(FC_CPL), fc2(FC_NP)}, false);
  fc_case(bench, "repeated P", {fc1(FC_P), fc1(FC_P), fc1(FC_CPL), fc1(FC_P), fc1(FC_NP), fc2(FC_CPL)}, false);
  fc_case(bench, "TLP ends init", {fc1(FC_P), fc1(FC_NP), fc1(FC_CPL)}, true);

  // A later InitFC with other values changes nothing.
  bench.peer_adv_hdr[FC_P] = 5;
  bench.peer_adv_data[FC_P] = 50;
  fc_case(bench, "other values", {fc1(FC_P), fc1(FC_NP), fc1(FC_CPL), fc_content(0x40, 9, 90), fc2(FC_P)}, false);
  bench.peer_adv_hdr[FC_P] = 20;
  bench.peer_adv_data[FC_P] = 200;
}

// STARVED FLOW-CONTROL TYPES
// The peer sends TLPs of one type up to the limits tdy_dll advertised in
// InitFC, so it has no header credit or fewer than 16 data credits left.
// Credits of the first TLPs come back before that point and must not draw an
// UpdateFC ahead of the timer. One more return after it must draw one at once,
// carrying the InitFC values plus every credit returned.
struct StarveCase {
  const char* name;
  int type;
  int early;        // TLPs returned before the type starves
  int count;        // TLPs sent in all
  int dwords;       // payload of each, 0 for a MemRd
  bool next_cycle;  // return in the cycle after the last TLP leaves on o_rx
  bool decoy;       // every payload DW reads as the DW0 of a 1 DW MemWr
};

static void starve_case(Bench& bench, const StarveCase& spec) {
  const int LATENCY = 16;  // cycles from the return to the UpdateFC on o_mac_tx
  const int type_byte = 0x80 + 0x10 * spec.type;
  const int credits = (spec.dwords + 3) / 4;
  bench.updatefc_timer = 4000;
  bench.start();
  uint64_t active = bench.cycle;
  int allocated_hdr = ADV_HDR[spec.type], allocated_data = ADV_DATA[spec.type];

  auto send = [&](int count) {
    for (int i = 0; i < count; i++) {
      Bytes tlp = spec.dwords ? make_write(bench.rng, spec.dwords) : make_tlp(bench.rng, 0);
      for (size_t byte = 12; spec.decoy && byte < tlp.size(); byte += 4) {
        tlp[byte] = 0x40;
        tlp[byte + 1] = tlp[byte + 2] = 0x00;
        tlp[byte + 3] = 0x01;
      }
      bench.peer_pending.push_back(tlp);
    }
  };
  auto give_back = [&]() {
    bench.return_credits(spec.type, credits);
    allocated_hdr++;
    allocated_data += credits;
  };

  send(spec.early);
  bench.run_until([&] { return bench.rx_delivered == uint64_t(spec.early); }, 4000);
  for (int i = 0; i < spec.early; i++) give_back();
  send(spec.count - spec.early);
  bool delivered = bench.run_until([&] { return bench.rx_delivered == uint64_t(spec.count); }, 4000);
  if (!delivered)
    bench.fail("%s: %llu of %d TLPs delivered", spec.name, (unsigned long long)bench.rx_delivered, spec.count);
  if (!spec.next_cycle) bench.run(20);
  if (bench.count_dllps_since(active, type_byte))
    bench.fail("%s: UpdateFC before the return to the starved type and before the timer", spec.name);

  uint64_t mark = bench.cycle;
  give_back();
  bench.run(LATENCY);
  if (bench.cycle >= active + bench.updatefc_timer - 100)
    bench.fail("%s: ran into the UpdateFC timer, the check proves nothing", spec.name);
  const Bench::WireDllp* update = nullptr;
  for (const auto& entry : bench.dllp_log)
    if (entry.cycle >= mark && int(entry.content >> 24) == type_byte) {
      update = &entry;
      break;
    }
  if (!update) {
    bench.fail("%s: no UpdateFC within %d cycles of the return to a starved type", spec.name, LATENCY);
  } else {
    printf("  %s: UpdateFC %llu cycles after the return\n", spec.name, (unsigned long long)(update->cycle - mark));
    int hdr = (update->content >> 14) & 0xFF, data = update->content & 0xFFF;
    if (hdr != (allocated_hdr & 0xFF) || data != (allocated_data & 0xFFF))
      bench.fail("%s: UpdateFC carries %d/%d, expected %d/%d", spec.name, hdr, data, allocated_hdr & 0xFF,
                 allocated_data & 0xFFF);
  }
  bench.drain();
  bench.expect_events({}, {});
}

static void test_fc_starved(Bench& bench) {
  // writes of this many DWs until fewer than 16 data credits are left
  auto data_writes = [](int dwords) { return (ADV_DATA[FC_P] - 16) / ((dwords + 3) / 4) + 1; };
  const StarveCase cases[] = {
      {"P header, 4 returned ahead", FC_P, 4, ADV_HDR[FC_P], 1, false, false},
      {"P data", FC_P, 0, data_writes(64), 64, false, false},
      {"P data, header-like payload", FC_P, 0, data_writes(64), 64, false, true},
      {"P data, 2 returned ahead", FC_P, 2, data_writes(64), 64, false, false},
      {"P data, 41 DW writes", FC_P, 1, data_writes(41), 41, false, false},
      {"NP header, return at once", FC_NP, 0, ADV_HDR[FC_NP], 0, true, false},
      {"NP header, 5 returned ahead", FC_NP, 5, ADV_HDR[FC_NP], 0, false, false},
  };
  for (const StarveCase& spec : cases) starve_case(bench, spec);
}

static void test_duplicate(Bench& bench) {
  bench.start();
  std::mt19937& rng = bench.rng;
  bench.peer_auto_ack = false;
  std::vector<Bytes> tlps;
  for (int i = 0; i < 3; i++) {
    tlps.push_back(make_tlp(rng, 24));
    bench.peer_sent[uint16_t(i)] = tlps.back();
    bench.forced.push_back(frame_tlp(uint16_t(i), tlps.back(), false, false));
  }
  bench.peer_nts = 3;
  for (int i = 0; i < 3; i++) bench.peer_held.push_back({uint16_t(i), tlps[i]});
  bench.run(80);
  bench.check(bench.rx_delivered == 3, "three TLPs not delivered");

  // The peer lost the Ack and replays 0 to 2.
  uint64_t mark = bench.cycle;
  bench.dllp_log.clear();
  for (int i = 0; i < 3; i++) bench.forced.push_back(frame_tlp(uint16_t(i), tlps[i], false, false));
  bench.run(120);
  bench.check(bench.rx_delivered == 3, "duplicate forwarded on o_rx");
  bool acked = false;
  for (const auto& entry : bench.dllp_log)
    if (entry.cycle >= mark && entry.content == ack_content(false, 2)) acked = true;
  bench.check(acked, "duplicates not acknowledged with Ack 2");
  bench.check(bench.count_dllps_since(mark, 0x10) == 0, "duplicate drew a Nak");
  bench.peer_auto_ack = true;
  bench.drain();
  bench.expect_events({}, {});
}

static void test_link_loss(Bench& bench) {
  std::mt19937& rng = bench.rng;

  // Receive side: a three-beat TLP cut after its second beat.
  bench.start();
  Bytes tlp = make_write(rng, 60);
  bench.peer_sent[0] = tlp;
  bench.forced.push_back(frame_tlp(0, tlp, false, false));
  bench.run(2);
  bench.link_up = false;
  bench.run(20);
  bench.check(!bench.top->o_dl_up, "o_dl_up still high after link loss");
  bench.check(bench.rx_delivered == 0, "TLP cut by link loss delivered");
  bench.expect_events({}, {{UNC_SURPRISE_DOWN, Range(1, 1)}});
  bench.reset_peer();
  bench.bring_up();
  bench.tx_queue.push_back(make_tlp(rng, 8));
  bench.peer_pending.push_back(make_tlp(rng, 8));
  bench.drain();
  bench.check(bench.rx_delivered == 1 && bench.wire_log.back().seq == 0, "sequence numbers not restarted at 0");

  // Transmit side: link lost while a long TLP leaves, expected this time.
  bench.tx_queue.push_back(make_write(rng, 120));
  bench.run_until([&] { return bench.wire_in_packet; }, 200);
  bench.link_down_expected = true;
  bench.link_up = false;
  bench.run(20);
  bench.check(!bench.top->o_mac_tx_valid, "o_mac_tx_valid high with the link down");
  bench.expect_events({}, {{UNC_SURPRISE_DOWN, Range(1, 1)}});
  bench.reset_peer();
  bench.link_down_expected = false;
  bench.bring_up();
  bench.tx_queue.push_back(make_tlp(rng, 8));
  bench.drain();
}

// EVERY END POSITION
// A TLP of the given DWs, token and LCRC not counted: a MemRd for 3, a MemWr
// with a 3 DW header otherwise.
static Bytes make_sized(std::mt19937& rng, int dwords) {
  if (dwords == 3) {
    Bytes tlp = make_tlp(rng, 0);
    tlp[0] = 0x00;
    return tlp;
  }
  return make_write(rng, dwords - 3);
}

static int beats_of(int dwords) { return (dwords + BEAT_DWORDS - 1) / BEAT_DWORDS; }

// Ack and Nak contents tdy_dll sent since a cycle
static std::vector<uint32_t> acknaks_since(const Bench& bench, uint64_t since) {
  std::vector<uint32_t> contents;
  for (const auto& entry : bench.dllp_log)
    if (entry.cycle >= since && ((entry.content >> 24) == 0x00 || (entry.content >> 24) == 0x10))
      contents.push_back(entry.content);
  return contents;
}

// Received TLPs whose last DW takes every place of a beat, in one to three
// beats. Each is sent nullified, with a bad LCRC, good, and again as a
// duplicate, and tdy_dll must answer each copy on its own. The good copies
// are then sent back to back to check that o_rx keeps their beats at a fixed
// latency.
static void test_rx_end_sweep(Bench& bench) {
  bench.start();
  bench.garbage = true;
  std::vector<int> sizes;
  for (int beats = 1; beats <= 3; beats++)
    for (int end = 0; end < BEAT_DWORDS; end++) {
      int total = (beats - 1) * BEAT_DWORDS + end + 1;
      if (total >= 5) sizes.push_back(total - 2);
    }

  uint64_t bad_tlps = 0, discarded = 0;
  for (int dwords : sizes) {
    uint16_t seq = bench.peer_nts;
    Bytes tlp = make_sized(bench.rng, dwords);
    int wait = beats_of(dwords + 2) + 3 * bench.acknak_timer + 30;
    char name[64];
    snprintf(name, sizeof(name), "TLP %03x of %d DWs", seq, dwords + 2);

    // nullified: dropped silently
    uint64_t mark = bench.cycle;
    bench.forced.push_back(frame_tlp(seq, tlp, true, false));
    bench.run(wait);
    discarded++;
    if (!acknaks_since(bench, mark).empty()) bench.fail("%s nullified: tdy_dll sent an Ack or Nak", name);
    if (bench.rx_expect_seq != seq) bench.fail("%s nullified: accepted", name);

    // bad LCRC: a bad TLP and a Nak of the one before
    mark = bench.cycle;
    bench.forced.push_back(frame_tlp(seq, tlp, false, true));
    bench.run(wait);
    bad_tlps++;
    discarded++;
    if (acknaks_since(bench, mark) != std::vector<uint32_t>{ack_content(true, seq_add(seq, -1))})
      bench.fail("%s with a bad LCRC: not exactly one Nak %03x", name, seq_add(seq, -1));
    if (bench.cor_count[COR_BAD_TLP] != bad_tlps) bench.fail("%s with a bad LCRC: not one bad TLP", name);

    // good: forwarded and acknowledged
    mark = bench.cycle;
    bench.peer_sent[seq] = tlp;
    bench.peer_held.push_back({seq, tlp});
    bench.peer_nts = seq_add(seq, 1);
    bench.forced.push_back(frame_tlp(seq, tlp, false, false));
    bench.run(wait);
    if (bench.rx_expect_seq != seq_add(seq, 1)) bench.fail("%s good: not accepted", name);
    if (acknaks_since(bench, mark) != std::vector<uint32_t>{ack_content(false, seq)})
      bench.fail("%s good: not exactly one Ack %03x", name, seq);

    // duplicate: dropped and acknowledged again
    mark = bench.cycle;
    bench.forced.push_back(frame_tlp(seq, tlp, false, false));
    bench.run(wait);
    if (acknaks_since(bench, mark) != std::vector<uint32_t>{ack_content(false, seq)})
      bench.fail("%s duplicate: not exactly one Ack %03x", name, seq);
    if (bench.rx_discarded != discarded)
      bench.fail("%s: %llu TLPs ended bad on o_rx, expected %llu", name, (unsigned long long)bench.rx_discarded,
                 (unsigned long long)discarded);
    if (bench.failures.size() > 10) break;
  }
  bench.check(bench.rx_delivered == sizes.size(), "not every good TLP delivered");

  // back to back
  bench.rate_log = true;
  bench.rx_in_cycles.clear();
  bench.rx_out_cycles.clear();
  for (int dwords : sizes) bench.peer_pending.push_back(make_sized(bench.rng, dwords));
  bench.drain();
  bench.rate_log = false;
  if (bench.rx_in_cycles.size() != bench.rx_out_cycles.size()) {
    bench.fail("%zu TLP beats in, %zu on o_rx", bench.rx_in_cycles.size(), bench.rx_out_cycles.size());
  } else {
    for (size_t i = 0; i < bench.rx_in_cycles.size(); i++)
      if (bench.rx_out_cycles[i] != bench.rx_in_cycles[i] + 4) {
        bench.fail("beat %zu of the burst on o_rx %lld cycles after i_mac_rx, expected 4", i,
                   (long long)(bench.rx_out_cycles[i] - bench.rx_in_cycles[i]));
        break;
      }
  }
  bench.check(bench.rx_delivered == 2 * sizes.size(), "not every TLP of the burst delivered");
  bench.expect_events({{COR_BAD_TLP, Range(bad_tlps, bad_tlps)}}, {});
}

// Back-to-back short TLPs on receive, each good copy in order preceded by
// random other copies: nullified, with a bad LCRC, a duplicate of an earlier
// TLP or a later TLP out of sequence. The model gives what o_rx forwards, the
// bad TLP count and the most Naks one per NAK_SCHEDULED episode can give.
static void test_rx_burst(Bench& bench) {
  const int COUNT = 300;
  bench.start();
  bench.garbage = true;
  bench.peer_replay_on_nak = false;
  bench.peer_replay_timeout = 1000000;
  std::vector<Bytes> tlps;
  uint16_t base = bench.peer_nts;
  for (int i = 0; i < COUNT; i++) {
    int span = bench.rng() % 5 < 3 ? BEAT_DWORDS - 4 : 2 * BEAT_DWORDS - 4;  // mostly one beat
    int dwords = 3 + int(bench.rng() % span);
    tlps.push_back(make_sized(bench.rng, dwords));
    uint16_t seq = seq_add(base, i);
    bench.peer_sent[seq] = tlps.back();
    bench.peer_held.push_back({seq, tlps.back()});
  }
  bench.peer_nts = seq_add(base, COUNT);

  uint64_t bad = 0, discarded = 0, episodes = 0;
  bool nak_scheduled = false;
  auto bad_tlp = [&] {
    bad++;
    if (!nak_scheduled) episodes++;
    nak_scheduled = true;
  };
  for (int i = 0; i < COUNT; i++) {
    uint16_t seq = seq_add(base, i);
    int extra = int(bench.rng() % 3);
    for (int j = 0; j < extra; j++) {
      int kind = int(bench.rng() % 4);
      if (kind == 0) {
        bench.forced.push_back(frame_tlp(seq, tlps[i], true, false));
        discarded++;
      } else if (kind == 1) {
        bench.forced.push_back(frame_tlp(seq, tlps[i], false, true));
        discarded++;
        bad_tlp();
      } else if (kind == 2 && i > 0) {
        int back = 1 + int(bench.rng() % std::min(i, 4));
        bench.forced.push_back(frame_tlp(seq_add(seq, -back), tlps[i - back], false, false));
      } else if (kind == 3 && i + 1 < COUNT) {
        int ahead = 1 + int(bench.rng() % std::min(COUNT - 1 - i, 4));
        bench.forced.push_back(frame_tlp(seq_add(seq, ahead), tlps[i + ahead], false, false));
        bad_tlp();
      }
    }
    bench.forced.push_back(frame_tlp(seq, tlps[i], false, false));
    nak_scheduled = false;
  }

  uint64_t mark = bench.cycle;
  bench.run_until([&] { return bench.forced.empty() && bench.current_beat >= bench.current.size(); }, 20000);
  bench.run(3 * bench.acknak_timer + 40);
  bench.check(bench.peer_sent.empty(), "not every TLP of the burst forwarded");
  if (bench.rx_delivered != uint64_t(COUNT))
    bench.fail("%llu TLPs of the burst forwarded, expected %d", (unsigned long long)bench.rx_delivered, COUNT);
  if (bench.rx_discarded != discarded)
    bench.fail("%llu TLPs ended bad on o_rx, expected %llu", (unsigned long long)bench.rx_discarded,
               (unsigned long long)discarded);
  std::vector<uint32_t> acknaks = acknaks_since(bench, mark);
  uint64_t naks = 0;
  for (uint32_t content : acknaks) {
    naks += (content >> 24) == 0x10;
    if (seq_diff(uint16_t(content & SEQ_MASK), seq_add(base, -1)) > COUNT)
      bench.fail("Ack or Nak %08x outside the burst", content);
  }
  if (naks > episodes) bench.fail("%llu Naks for %llu NAK_SCHEDULED episodes", (unsigned long long)naks,
                                  (unsigned long long)episodes);
  if (acknaks.empty() || acknaks.back() != ack_content(false, seq_add(base, COUNT - 1)))
    bench.fail("the burst does not end with Ack %03x", seq_add(base, COUNT - 1));
  printf("  %d TLPs, %llu bad, %llu ended bad on o_rx, %llu Naks in %llu episodes\n", COUNT, (unsigned long long)bad,
         (unsigned long long)discarded, (unsigned long long)naks, (unsigned long long)episodes);
  bench.peer_held.clear();
  bench.peer_ackd = seq_add(base, COUNT - 1);
  bench.peer_replay_on_nak = true;
  bench.peer_replay_timeout = 600;
  bench.drain();
  bench.expect_events({{COR_BAD_TLP, Range(bad, bad)}}, {});
}

// Idle cycles of one first transmission with the MAC always ready and no
// Ack in between, the replay buffer empty at the start. Inside a TLP the
// input never waits and the wire never idles. Before each later TLP the input
// waits one cycle if the TLP before needs an extra end beat, and at most one
// more while fewer than MAX_TLP_LINES lines are free, which is also the only
// cause of an idle wire cycle between TLPs. With DLLPs on the wire the FIFO
// room rule may also hold the input one cycle for each of them, inside a TLP
// or between two, counted over the whole stream.
static void check_rate(Bench& bench, const std::vector<Bytes>& batch, bool with_dllps = false) {
  const auto& rate = bench.rate;
  int first_out = -1, last_out = -1;
  for (int i = 0; i < int(rate.size()); i++)
    if (rate[i].out_valid && !rate[i].out_dllp) {
      if (first_out < 0 && rate[i].out_sop) first_out = i;
      if (rate[i].out_eop) last_out = i;
    }

  // input, TLP by TLP
  size_t tlp = 0;
  int beat = 0, waits = 0, waits_inside = 0, low_tlps = 0, used = 0;
  int first_in = -1, waits_total = 0, waits_allowed = 0;
  bool started = false;
  for (int i = 0; i < int(rate.size()) && tlp < batch.size(); i++) {
    const auto& cycle = rate[i];
    if (!cycle.in_valid) {
      if (started && beat > 0) waits_inside++;
      continue;
    }
    if (!cycle.in_ready) {
      if (beat > 0)
        waits_inside++;
      else if (started)
        waits++;
      continue;
    }
    if (first_in < 0) first_in = i;
    if (beat == 0 && started) {
      int dwords = int(batch[tlp - 1].size() / 4);
      int extra = beats_of(dwords + 2) - beats_of(dwords);
      bool low = REPLAY_LINES - used < MAX_TLP_LINES;
      low_tlps += low;
      waits_total += waits;
      waits_allowed += extra + int(low);
      if (waits < extra || (!with_dllps && waits > extra + int(low)))
        bench.fail("TLP %zu of the stream taken after %d waits, %d extra end beats, %s", tlp, waits, extra,
                   low ? "replay buffer low" : "replay buffer not low");
    }
    started = true;
    waits = 0;
    if (beat == 0) used += tlp_lines(batch[tlp]);
    if (++beat == beats_of(int(batch[tlp].size() / 4))) {
      beat = 0;
      tlp++;
    }
  }
  if (tlp != batch.size()) bench.fail("%zu of %zu TLPs taken in the throughput window", tlp, batch.size());
  if (waits_inside && !with_dllps) bench.fail("input waited or dropped valid %d cycles inside TLPs", waits_inside);

  // output
  int out_beats = 0;
  for (const Bytes& tlp_bytes : batch) out_beats += beats_of(int(tlp_bytes.size() / 4) + 2);
  int idle = 0, dllps = 0, tlp_beats = 0;
  for (int i = first_out; first_out >= 0 && i <= last_out; i++) {
    if (!rate[i].out_valid)
      idle++;
    else if (rate[i].out_dllp)
      dllps++;
    else
      tlp_beats++;
  }
  if (tlp_beats != out_beats) bench.fail("%d TLP beats on o_mac_tx, expected %d", tlp_beats, out_beats);
  if (with_dllps && waits_total + waits_inside > waits_allowed + dllps)
    bench.fail("input waited %d cycles between and %d inside TLPs, %d allowed and %d DLLPs", waits_total, waits_inside,
               waits_allowed, dllps);
  if (!with_dllps && first_out - first_in != 5)
    bench.fail("first beat on o_mac_tx %d cycles after it was taken, expected 5", first_out - first_in);
  if (idle > low_tlps)
    bench.fail("o_mac_tx idle %d cycles in a stream of %d beats and %d DLLPs, %d TLPs taken with the buffer low", idle,
               tlp_beats, dllps, low_tlps);
  printf("  %zu TLPs: %d output beats, %d idle output cycles, %d DLLPs, %d TLPs with the buffer low\n", batch.size(),
         out_beats, idle, dllps, low_tlps);
}

// Transmitted TLPs whose last input beat and last output beat end in every
// DW of a beat, first sent at one beat per cycle with the MAC always ready,
// then replayed whole after a Nak, then sent again with Acks on the wire
// between them, and again with MAC ready toggling.
static void test_tx_end_sweep(Bench& bench) {
  bench.replay_timer = 20000;
  bench.updatefc_timer = 60000;
  bench.start();
  bench.garbage = true;
  std::vector<Bytes> batch;
  for (int dwords = 3; dwords <= 3 * BEAT_DWORDS + 2; dwords++) batch.push_back(make_sized(bench.rng, dwords));
  uint64_t batch_bytes = 0;
  for (const Bytes& tlp : batch) batch_bytes += tlp.size() + 8;

  bench.peer_auto_ack = false;
  bench.rate.clear();
  bench.rate_log = true;
  for (const Bytes& tlp : batch) bench.tx_queue.push_back(tlp);
  bench.run_until([&] { return bench.tx_expected.empty() && bench.tx_queue.empty() && !bench.tx_active; }, 4000);
  bench.run(10);
  bench.rate_log = false;
  bench.check(bench.tx_expected.empty(), "peer did not receive the batch");
  check_rate(bench, batch);

  // Ack and Nak with bad CRCs, then a good Nak at ACKD_SEQ
  uint64_t mark = bench.cycle;
  bench.send_dllp(ack_content(false, uint16_t(batch.size() - 1)), true);
  bench.send_dllp(ack_content(true, SEQ_MASK), true);
  bench.run(60);
  bench.check(bench.replays_since(mark).empty(), "Nak with a bad CRC started a replay");
  bench.check(bench.cor_count[COR_BAD_DLLP] == 2, "Ack and Nak with bad CRCs not logged once each");
  mark = bench.cycle;
  bench.send_dllp(ack_content(true, SEQ_MASK));
  bench.run(400 + 4 * int(batch.size()));
  std::vector<uint16_t> replayed = bench.replays_since(mark);
  bench.check(replayed.size() == batch.size(), "replay of the batch incomplete");
  for (size_t i = 0; i < replayed.size(); i++)
    if (replayed[i] != uint16_t(i)) {
      bench.fail("replay sends TLP %03x in place %zu", replayed[i], i);
      break;
    }
  if (bench.replayed_bytes_since(mark) != batch_bytes)
    bench.fail("replay sends %llu bytes, %llu held", (unsigned long long)bench.replayed_bytes_since(mark),
               (unsigned long long)batch_bytes);
  bench.send_dllp(ack_content(false, uint16_t(batch.size() - 1)));
  bench.run(50);

  // Acks for the peer's own TLPs between the TLPs of the batch
  bench.peer_auto_ack = true;
  bench.rate.clear();
  bench.rate_log = true;
  for (size_t i = 0; i < 2 * batch.size(); i++) bench.peer_pending.push_back(make_sized(bench.rng, 3 + int(i % 40)));
  bench.run(10);
  for (const Bytes& tlp : batch) bench.tx_queue.push_back(tlp);
  bench.run_until([&] { return bench.tx_expected.empty() && bench.tx_queue.empty() && !bench.tx_active; }, 4000);
  bench.run(10);
  bench.rate_log = false;
  check_rate(bench, batch, true);
  bench.drain();

  // MAC ready toggling, with Acks in between
  int passes = 2;
  for (int toggle : {1, 3, 5, 8}) {
    bench.mac_ready_toggle = toggle;
    for (const Bytes& tlp : batch) bench.tx_queue.push_back(tlp);
    for (size_t i = 0; i < batch.size() / 2; i++) bench.peer_pending.push_back(make_sized(bench.rng, 3 + int(i % 20)));
    bench.drain();
    passes++;
  }
  bench.mac_ready_toggle = 0;
  for (int percent : {30, 70}) {
    bench.mac_ready_percent = percent;
    for (const Bytes& tlp : batch) bench.tx_queue.push_back(tlp);
    bench.drain();
    passes++;
  }
  bench.mac_ready_percent = 100;
  bench.check(bench.tx_accepted == uint64_t(passes) * batch.size(), "not every TLP of the passes accepted");
  bench.expect_events({{COR_BAD_DLLP, Range(2, 2)}}, {});
}

// Without Acks at most MAX_HELD one-line TLPs are unacknowledged. A Nak
// replays them all, and an Ack lets exactly as many more in as it purges.
static void test_held_limit(Bench& bench) {
  bench.replay_timer = 20000;
  bench.start();
  bench.peer_auto_ack = false;
  for (int i = 0; i < REPLAY_LINES + 20; i++) bench.tx_queue.push_back(make_sized(bench.rng, 3));
  bench.run(3 * REPLAY_LINES + 400);
  if (bench.tx_accepted != uint64_t(MAX_HELD))
    bench.fail("%llu one-line TLPs taken without an Ack, expected %d", (unsigned long long)bench.tx_accepted, MAX_HELD);
  uint64_t taken = bench.tx_accepted;

  // every held TLP replayed in order, however full the buffer is
  uint64_t mark = bench.cycle;
  bench.send_dllp(ack_content(true, SEQ_MASK));
  bench.run(3 * REPLAY_LINES + 200);
  std::vector<uint16_t> replayed = bench.replays_since(mark);
  if (replayed.size() != taken)
    bench.fail("Nak replays %zu of %llu held TLPs", replayed.size(), (unsigned long long)taken);
  for (size_t i = 0; i < replayed.size(); i++)
    if (replayed[i] != uint16_t(i)) {
      bench.fail("replay sends TLP %03x in place %zu", replayed[i], i);
      break;
    }
  bench.send_dllp(ack_content(false, 9));
  bench.run(200);
  if (bench.tx_accepted != taken + 10)
    bench.fail("%llu TLPs taken after an Ack of 10, expected %llu", (unsigned long long)bench.tx_accepted,
               (unsigned long long)(taken + 10));
  bench.peer_auto_ack = true;
  bench.drain();
  bench.expect_events({}, {});
}

// COUNTEREXAMPLES OF THE PIPELINE MODEL
// Replay timer expiry while TLPs are still in the LCRC stages, swept over
// every offset, with short and long TLPs back to back.
static void test_ce_drain(Bench& bench) {
  for (int timer = 1; timer <= 14; timer++) {
    bench.replay_timer = uint16_t(timer);
    bench.start();
    bench.peer_ack_delay = 30;
    for (int i = 0; i < 6; i++) bench.tx_queue.push_back(i % 2 ? make_write(bench.rng, 40) : make_tlp(bench.rng, 0));
    bench.drain();
    bench.expect_events({{COR_REPLAY_TIMEOUT, Range(0, MANY)}, {COR_REPLAY_ROLLOVER, Range(0, MANY)}}, {});
  }
  bench.peer_ack_delay = 8;
  bench.replay_timer = 400;
}

// The replay buffer is filled with long TLPs, then replayed whole, then
// refilled while Acks free it a little at a time.
static void test_ce_space(Bench& bench) {
  bench.replay_timer = 20000;
  bench.start();
  bench.peer_auto_ack = false;
  int queued = REPLAY_LINES * BEAT_DWORDS / 100 + 8;
  std::vector<int> lines;
  for (int i = 0; i < queued; i++) {
    Bytes tlp = make_write(bench.rng, 100 + int(bench.rng() % 28));
    lines.push_back(tlp_lines(tlp));
    bench.tx_queue.push_back(tlp);
  }

  // A waiting head is taken exactly when its own lines are free.
  int expected = 0, used = 0;
  while (expected < queued && expected < MAX_HELD && used + lines[expected] <= REPLAY_LINES) used += lines[expected++];
  std::vector<Bytes> taken(bench.tx_queue.begin(), bench.tx_queue.begin() + expected);
  bench.rate.clear();
  bench.rate_log = true;
  bench.run(3000 + 2 * REPLAY_LINES);
  bench.rate_log = false;
  bench.check(!bench.tx_queue.empty(), "replay buffer never filled");
  int held = int(bench.tx_accepted);
  if (held != expected)
    bench.fail("%d TLPs held, expected %d in %d of %d lines", held, expected, used, REPLAY_LINES);
  if (held == expected) check_rate(bench, taken);
  uint64_t held_bytes = 0;
  for (int i = 0; i < held; i++) held_bytes += bench.wire_first[uint16_t(i)].size() + 8;

  uint64_t mark = bench.cycle;
  bench.send_dllp(ack_content(true, SEQ_MASK));
  bench.run(1000 + 2 * REPLAY_LINES);
  std::vector<uint16_t> replayed = bench.replays_since(mark);
  bench.check(int(replayed.size()) == held, "replay of a full buffer incomplete");
  for (size_t i = 0; i < replayed.size(); i++)
    if (replayed[i] != uint16_t(i)) {
      bench.fail("replay of a full buffer sends TLP %03x in place %zu", replayed[i], i);
      break;
    }
  if (bench.replayed_bytes_since(mark) != held_bytes)
    bench.fail("replay of a full buffer sends %llu bytes, %llu held",
               (unsigned long long)bench.replayed_bytes_since(mark), (unsigned long long)held_bytes);

  for (int i = 0; i < held; i++) {
    bench.send_dllp(ack_content(false, uint16_t(i)));
    bench.run(40);
  }
  bench.peer_auto_ack = true;
  bench.drain(40000);
  bench.expect_events({}, {});
}

// An Ack that empties the buffer, or a Nak of the last TLP, in the cycles
// around replay timer expiry.
static void test_ce_stale(Bench& bench) {
  for (int offset = -4; offset <= 4; offset++) {
    for (bool nak : {false, true}) {
      bench.replay_timer = 150;
      bench.start();
      send_held(bench, 1, 4);
      uint64_t sent = 0;
      for (const auto& entry : bench.wire_log) sent = entry.cycle;
      bench.run_until([&] { return bench.cycle + 3 >= sent + 150 + offset; }, 400);
      bench.send_dllp(ack_content(nak, 0));
      uint64_t mark = bench.cycle;
      bench.run(300);
      int replays = bench.count_replays_since(mark + 20);
      if (replays != 0) bench.fail("offset %d: %d TLPs replayed after everything was acknowledged", offset, replays);
      bench.peer_auto_ack = true;
      bench.tx_queue.push_back(make_tlp(bench.rng, 8));
      bench.drain();
      bench.expect_events({{COR_REPLAY_TIMEOUT, Range(0, 1)}}, {});
    }
  }
  bench.replay_timer = 400;
}

// A TLP accepted in the cycle the replay timer expires must be replayed.
static void test_ce_end(Bench& bench) {
  for (int gap = 0; gap <= 12; gap++) {
    bench.replay_timer = 40;
    bench.start();
    bench.peer_auto_ack = false;
    bench.tx_queue.push_back(make_write(bench.rng, 20));
    bench.run(40 - 12 + gap);
    bench.tx_queue.push_back(make_write(bench.rng, 30));
    bench.run(200);
    bench.peer_auto_ack = true;
    bench.drain();
    bench.expect_events({{COR_REPLAY_TIMEOUT, Range(1, MANY)}, {COR_REPLAY_ROLLOVER, Range(0, MANY)}}, {});
  }
  bench.replay_timer = 400;
}

// A Nak at every point of a replay of multi-beat TLPs.
static void test_ce_restart(Bench& bench) {
  for (int offset = 0; offset <= 24; offset++) {
    bench.replay_timer = 4000;
    bench.start();
    send_held(bench, 4, 40);
    bench.run(20);
    bench.send_dllp(ack_content(true, SEQ_MASK));
    bench.run(offset);
    bench.send_dllp(ack_content(true, uint16_t(offset % 3 == 0 ? SEQ_MASK : 0)));
    bench.run(200);
    bench.peer_auto_ack = true;
    bench.drain();
    bench.expect_events({}, {});
  }
}

// Acks during a replay free lines while the source keeps offering.
static void test_ce_new_during_replay(Bench& bench) {
  for (int offset = 0; offset <= 16; offset += 2) {
    bench.replay_timer = 4000;
    bench.start();
    send_held(bench, 5, 40);
    bench.run(20);
    for (int i = 0; i < 5; i++) bench.tx_queue.push_back(make_write(bench.rng, 12));
    bench.send_dllp(ack_content(true, SEQ_MASK));
    bench.run(offset);
    bench.send_dllp(ack_content(false, 2));
    bench.run(200);
    bench.peer_auto_ack = true;
    bench.drain();
    bench.expect_events({}, {});
  }
}

// Random errors both ways, dropped DLLPs and MAC backpressure.
static void test_link_errors(Bench& bench) {
  bench.replay_timer = 500;
  bench.start();
  bench.mac_ready_percent = 80;
  bench.rx_gap_percent = 10;
  bench.tlp_corrupt_permille = 20;
  bench.tlp_nullify_permille = 5;
  bench.tlp_drop_permille = 5;
  bench.dllp_corrupt_permille = 20;
  bench.wire_corrupt_permille = 20;
  bench.wire_dllp_drop_permille = 50;
  bench.peer_replay_timeout = 500;
  for (int i = 0; i < 1500; i++) {
    bench.tx_queue.push_back(make_tlp(bench.rng, 64));
    bench.peer_pending.push_back(make_tlp(bench.rng, 64));
  }
  bench.run(40000);
  bench.tlp_corrupt_permille = bench.tlp_nullify_permille = bench.tlp_drop_permille = 0;
  bench.dllp_corrupt_permille = bench.wire_corrupt_permille = bench.wire_dllp_drop_permille = 0;
  bench.drain(60000);
  bench.mac_ready_percent = 100;
  bench.rx_gap_percent = 0;
  bench.check(bench.rx_delivered == 1500, "not every peer TLP delivered once");
  bench.check(bench.corrupted_sent > 0 && bench.nullified_sent > 0 && bench.bad_dllps_sent > 0,
              "no errors injected towards tdy_dll");
  bench.check(bench.count_replays_since(0) > 0 && bench.naks_sent > 0, "no Nak and no replay in either direction");
  bench.check(bench.cor_count[COR_BAD_TLP] >= bench.corrupted_sent, "corrupted TLPs not all logged as bad TLPs");
  bench.check(bench.cor_count[COR_BAD_DLLP] == bench.bad_dllps_sent, "bad DLLPs not logged once each");
  bench.expect_events({{COR_BAD_TLP, Range(bench.corrupted_sent, MANY)},
                       {COR_BAD_DLLP, Range(bench.bad_dllps_sent, bench.bad_dllps_sent)},
                       {COR_REPLAY_TIMEOUT, Range(0, MANY)},
                       {COR_REPLAY_ROLLOVER, Range(0, MANY)}},
                      {});
}

// PEER READS AT LINK LOSS
// Random TLPs, a third of them peer reads, with the link lost at a random
// point and brought up again.
static void peer_mix(Bench& bench, int count, int& next_id) {
  for (int i = 0; i < count; i++) bench.queue_tx(make_tlp(bench.rng, 32), bench.rng() % 3 == 0 ? next_id++ : -1);
}

static void lose_link(Bench& bench) {
  bench.link_up = false;
  bench.run(3 * PEER_READS + 40);
  bench.check_loss_reports();
  bench.reset_peer();
  bench.bring_up();
}

static void test_peer_loss(Bench& bench) {
  int next_id = 1;
  bench.start();
  bench.drop_hold_percent = 30;
  bench.mac_ready_percent = 70;
  bench.peer_ack_delay = 60;
  for (int round = 0; round < 30; round++) {
    peer_mix(bench, 40, next_id);
    bench.run(10 + int(bench.rng() % 150));
    lose_link(bench);
  }
  peer_mix(bench, 40, next_id);
  bench.drain();
  bench.check(bench.owed.empty(), "peer reads owed after the final drain");
  bench.owed.clear();
  printf("  %llu peer reads taken, %llu reported at a link loss\n", (unsigned long long)bench.owed_taken,
         (unsigned long long)bench.owed_reported);
  bench.check(bench.owed_reported > 40, "too few peer reads reported at a link loss");
}

// Acks withheld, then one Ack for part of the reads, then the link is lost.
static void test_peer_partial_ack(Bench& bench) {
  int next_id = 1;
  bench.replay_timer = 4000;
  bench.start();
  for (int round = 0; round < 6; round++) {
    bench.peer_auto_ack = false;
    peer_mix(bench, 24, next_id);
    bench.run_until([&] { return bench.tx_queue.empty() && !bench.tx_active; }, 2000);
    bench.run(60);
    uint16_t last = seq_add(bench.wire_new_seq, -1);
    uint16_t ack = seq_add(last, -int(1 + bench.rng() % 12));
    bench.send_dllp(ack_content(false, ack));
    bench.run(40);
    uint64_t before = bench.owed_reported;
    int pending = 0;
    for (const auto& entry : bench.owed)
      if (seq_diff(entry.second.seq, ack) > 0 && seq_diff(entry.second.seq, ack) < 2048) pending++;
    lose_link(bench);
    bench.check(bench.owed_reported - before == uint64_t(pending), "reports after a partial Ack");
    bench.peer_auto_ack = true;
  }
  bench.drain();
  bench.check(bench.owed.empty(), "peer reads owed after the final drain");
  bench.check(bench.owed_reported > 10, "too few peer reads reported after a partial Ack");
}

// The link is lost while a replay after a Nak is on the wire.
static void test_peer_replay(Bench& bench) {
  int next_id = 1;
  bench.replay_timer = 4000;
  bench.start();
  int losses_in_replay = 0;
  for (int round = 0; round < 8; round++) {
    bench.peer_auto_ack = false;
    for (int i = 0; i < 20; i++) bench.queue_tx(make_tlp(bench.rng, 64), bench.rng() % 2 ? next_id++ : -1);
    bench.run_until([&] { return bench.tx_queue.empty() && !bench.tx_active; }, 4000);
    bench.run(100);
    uint16_t ack = seq_add(bench.wire_new_seq, -int(8 + bench.rng() % 8));
    bench.send_dllp(ack_content(true, ack));
    uint64_t mark = bench.cycle;
    bench.run_until([&] { return bench.count_replays_since(mark) >= 1 + int(round % 4); }, 1000);
    if (bench.count_replays_since(mark) >= 1) losses_in_replay++;
    lose_link(bench);
    bench.peer_auto_ack = true;
  }
  bench.drain();
  bench.check(losses_in_replay == 8, "link not lost during a replay");
  bench.check(bench.owed_reported > 20, "too few peer reads reported during a replay");
}

// Without Acks tdy_dll takes at most PEER_READS peer reads, and the next
// ones wait until an Ack frees room.
static void test_peer_full(Bench& bench) {
  int next_id = 1;
  bench.start();
  bench.peer_auto_ack = false;
  for (int i = 0; i < 40; i++) bench.queue_tx(make_tlp(bench.rng, 8), i % 4 == 3 ? -1 : next_id++);
  bench.run(600);
  bench.check(bench.owed.size() == size_t(PEER_READS), "tdy_dll did not take exactly its room of peer reads");
  bench.check(bench.top->o_peer_free == 0, "o_peer_free not zero with the record full");
  bench.check(bench.free_waits > 100, "no peer read waited for room");
  bench.peer_auto_ack = true;
  bench.drain();
  bench.check(bench.owed.empty() && bench.owed_reported == 0, "peer reads owed or reported after every Ack");
  bench.check(bench.top->o_peer_free == PEER_READS, "o_peer_free not back to the full room");
}

// Zero-length peer reads of one round with distinct requester IDs and 10-bit
// tags, each tag moved by round_step a round and read_step a read, sent and
// left 60 cycles for tdy_dll to take. dw0_extra adds format, TC and
// attribute bits to DW0.
static void send_keyed_reads(Bench& bench, int count, int round, int round_step, int read_step, int& next_id,
                             int* ids, uint16_t* rids, int* tags, uint32_t dw0_extra = 0) {
  for (int r = 0; r < count; r++) {
    ids[r] = next_id++;
    rids[r] = uint16_t(0x0100 * (r + 1) + round);
    tags[r] = (round * round_step + r * read_step + 0x100 * (r % 4)) & 0x3FF;
    uint32_t dw0 = (uint32_t((tags[r] >> 9) & 1) << 23) | (uint32_t((tags[r] >> 8) & 1) << 19) | dw0_extra | 1u;
    uint32_t dw1 = (uint32_t(rids[r]) << 16) | (uint32_t(tags[r] & 0xFF) << 8) | 0x0Fu;
    bench.fixed_hdr[ids[r]] = {dw0, dw1};
    bench.queue_tx(make_tlp(bench.rng, 0), ids[r]);
  }
  bench.run_until([&] { return bench.tx_queue.empty() && !bench.tx_active; }, 2000);
  bench.run(60);
}

// Completions from the partner before its Ack: a read whose final completion
// is taken by its requester's port in one of the last cycles of DL_Active is
// not reported, while completions for another tag or another requester leave
// their reads reported. Round lead hands the matching completion on lead
// cycles before i_link_up falls (0: in the cycle it falls).
static void test_peer_answered(Bench& bench) {
  const int READS = 5, LEADS = 6;
  int next_id = 1;
  bench.replay_timer = 4000;
  bench.start();
  for (int lead = 0; lead < LEADS; lead++) {
    bench.peer_auto_ack = false;
    bench.drop_hold_percent = lead % 2 ? 30 : 0;
    int ids[READS];
    uint16_t rids[READS];
    int tags[READS];
    send_keyed_reads(bench, READS, lead, 37, 101, next_id, ids, rids, tags);
    bench.check(bench.owed.size() == size_t(READS), "peer reads not all taken before the completions");

    // read 0: last of two splits, read 1: UR, read 2: other tag, read 3:
    // other requester, read 4: no completion
    Bytes completions[READS - 1] = {
        make_completion(rids[0], tags[0], 0, 4),
        make_completion(rids[1], tags[1], 1, 4),
        make_completion(rids[2], tags[2] ^ (lead % 2 ? 0x001 : 0x200), 0, 4),
        make_completion(uint16_t(rids[3] ^ 0x8000), tags[3], 0, 4),
    };
    Bytes accepted[READS - 1];
    for (int c = READS - 2; c >= 0; c--) {
      uint64_t before = bench.rx_delivered;
      bench.peer_pending.push_back(completions[c]);
      if (!bench.run_until([&] { return bench.rx_delivered > before; }, 500)) {
        bench.fail("completion %d from the partner not accepted", c);
        return;
      }
      accepted[c] = bench.rx_last;
      if (accepted[c] != completions[c]) bench.fail("completion %d accepted with other contents", c);
    }
    uint64_t drop = bench.cycle + 20;
    for (int c = READS - 2; c >= 0; c--) {
      Bench::Answer answer;
      answer.cycle = drop - uint64_t(lead) - uint64_t(c);
      answer.hdr[3] = be_word(accepted[c], 0);
      answer.hdr[2] = be_word(accepted[c], 4);
      answer.hdr[1] = be_word(accepted[c], 8);
      answer.hdr[0] = 0;
      bench.answers.push_back(answer);
    }
    bench.run_until([&] { return bench.cycle >= drop; }, 200);
    uint64_t reported = bench.owed_reported;
    lose_link(bench);
    bench.check(bench.answered.count(ids[0]) && bench.answered.count(ids[1]) && !bench.answered.count(ids[2]) &&
                    !bench.answered.count(ids[3]) && !bench.answered.count(ids[4]),
                "model did not mark exactly reads 0 and 1 answered");
    bench.check(bench.answers.empty(), "completion hand-overs left over after the loss");
    if (bench.owed_reported - reported != uint64_t(READS - 2))
      bench.fail("%llu reports at the loss with lead %d, expected %d", (unsigned long long)(bench.owed_reported - reported),
                 lead, READS - 2);
    bench.peer_auto_ack = true;
  }
  bench.drop_hold_percent = 0;
  bench.drain();
  bench.check(bench.answers_given == uint64_t(LEADS * (READS - 1)), "not every completion handed on");
}

// Random completions handed on in DL_Active during the traffic of
// peer_loss, half of them for one of the last reads still owed. Half are
// splits, and a read lost after one must be reported for the bytes still
// owed.
static void test_peer_answered_random(Bench& bench) {
  int next_id = 1;
  bench.start();
  bench.drop_hold_percent = 30;
  bench.mac_ready_percent = 70;
  bench.peer_ack_delay = 60;
  bench.answer_percent = 10;
  for (int round = 0; round < 30; round++) {
    peer_mix(bench, 40, next_id);
    bench.run(10 + int(bench.rng() % 150));
    lose_link(bench);
  }
  bench.answer_percent = 0;
  peer_mix(bench, 40, next_id);
  bench.drain();
  bench.check(bench.owed.empty(), "peer reads owed after the final drain");
  printf("  %llu peer reads taken, %zu answered, %llu reported at a link loss, %llu of them after a split\n",
         (unsigned long long)bench.owed_taken, bench.answered.size(), (unsigned long long)bench.owed_reported,
         (unsigned long long)bench.split_reported);
  bench.check(bench.answered.size() > 20 && bench.owed_reported > 20, "too few peer reads answered or reported");
  bench.check(bench.split_reported > 3, "too few peer reads reported after a split");
}

// Final completions taken after the loss: the requester ports of the peer
// router still take completions of the lost link while i_peer_cpl_held is
// set, several in one cycle. Their reads are not reported, nothing is
// reported and no peer read may be granted until i_peer_cpl_held has
// fallen, and o_peer_busy covers the walk and the two cycles after its last
// report. Round r holds the answers 20 + 37 r cycles.
static void test_peer_answered_late(Bench& bench) {
  const int READS = 8, ROUNDS = 6;
  int next_id = 1;
  bench.replay_timer = 4000;
  bench.start();
  for (int round = 0; round < ROUNDS; round++) {
    bench.peer_auto_ack = false;
    bench.drop_hold_percent = round % 2 ? 30 : 0;
    int ids[READS];
    uint16_t rids[READS];
    int tags[READS];
    send_keyed_reads(bench, READS, round, 41, 97, next_id, ids, rids, tags);
    bench.check(bench.owed.size() == size_t(READS), "peer reads not all taken before the loss");

    // reads 0 and 1 answered together right after the loss, read 2 in the
    // last held cycle, read 3 halfway, reads 4 to 7 not at all
    const int hold = 20 + 37 * round;
    uint64_t loss = bench.cycle;
    uint64_t at[4] = {loss + 1, loss + 1, loss + uint64_t(hold) - 1, loss + uint64_t(hold / 2)};
    int order[4] = {0, 1, 3, 2};
    for (int k : order) {
      Bench::Answer answer;
      answer.cycle = at[k];
      answer.hdr[3] = (uint32_t((tags[k] >> 9) & 1) << 23) | (uint32_t((tags[k] >> 8) & 1) << 19) | 0x4A000001u;
      answer.hdr[2] = 0x00000004u;
      answer.hdr[1] = (uint32_t(rids[k]) << 16) | (uint32_t(tags[k] & 0xFF) << 8);
      answer.hdr[0] = 0;
      bench.answers.push_back(answer);
    }
    uint64_t reported = bench.owed_reported;
    bench.answers_held = true;
    bench.link_up = false;
    for (int c = 0; c < hold; c++) {
      bench.run(1);
      if (bench.cycle < loss + 4) continue;
      if (bench.top->o_peer_free != 0) bench.fail("o_peer_free %d while the walk waits", int(bench.top->o_peer_free));
      if (!bench.top->o_peer_busy) bench.fail("o_peer_busy clear while the walk waits");
    }
    bench.check(bench.owed_reported == reported, "reads reported while answers were held");
    bench.answers_held = false;
    uint64_t last_report = 0;
    for (int c = 0; c < 3 * PEER_READS + 40; c++) {
      bool busy = bench.top->o_peer_busy;
      bool report = bench.top->o_peer_drop_valid && !bench.top->i_peer_drop_hold;
      if (report) last_report = bench.cycle;
      if (!busy && (report || (last_report && bench.cycle <= last_report + 2)))
        bench.fail("o_peer_busy clear with a report at most two cycles before");
      if (bench.top->o_peer_free != 0 && bench.owed_reported - reported < uint64_t(READS - 4))
        bench.fail("o_peer_free %d before the walk reported", int(bench.top->o_peer_free));
      bench.run(1);
    }
    bench.check(!bench.top->o_peer_busy, "o_peer_busy still set after the walk");
    bench.check(bench.answers.empty(), "completion hand-overs left over after the loss");
    for (int r = 0; r < READS; r++)
      if (bench.answered.count(ids[r]) != (r < 4 ? 1u : 0u))
        bench.fail("model marked read %d %s", r, r < 4 ? "unanswered" : "answered");
    if (bench.owed_reported - reported != uint64_t(READS - 4))
      bench.fail("%llu reports after a hold of %d cycles, expected %d",
                 (unsigned long long)(bench.owed_reported - reported), hold, READS - 4);
    bench.check_loss_reports();
    bench.reset_peer();
    bench.bring_up();
    bench.peer_auto_ack = true;
  }
  bench.drop_hold_percent = 0;
  bench.drain();
  bench.check(bench.answers_given == uint64_t(ROUNDS * 4), "not every completion handed on");
}

// A peer read taken in the first cycle out of DL_Active, into an empty
// record: the read is reported, and o_peer_busy is set from that cycle on.
// The transmitter may start a TLP up to three cycles after i_link_up falls,
// and the read moves one cycle a round against the loss.
static void test_peer_take_at_loss(Bench& bench) {
  const int ROUNDS = 12;
  int next_id = 1, hits = 0;
  bench.start();
  bench.offer_after_loss = 3;
  for (int lead = -4; lead < ROUNDS - 4; lead++) {
    bench.peer_auto_ack = true;
    bench.run_until([&] { return bench.owed.empty() && bench.tx_queue.empty() && !bench.tx_active; }, 2000);
    bench.run(20);
    bench.peer_auto_ack = false;
    uint64_t reported = bench.owed_reported;
    if (lead < 0) {
      bench.link_up = false;
      bench.run(-lead - 1);
      bench.queue_tx(make_tlp(bench.rng, 0), next_id++);
    } else {
      bench.queue_tx(make_tlp(bench.rng, 0), next_id++);
      bench.run(lead);
      bench.link_up = false;
    }
    bench.run(3 * PEER_READS + 40);
    if (bench.take_cycle == bench.dl_down_cycle) {
      hits++;
      if (bench.owed_reported - reported != 1) bench.fail("read taken in the loss cycle not reported (lead %d)", lead);
    }
    bench.check_loss_reports();
    bench.reset_peer();
    bench.bring_up();
  }
  bench.offer_after_loss = 0;
  bench.peer_auto_ack = true;
  bench.drain();
  printf("  %d of %d rounds took the read in the loss cycle\n", hits, ROUNDS);
  bench.check(hits > 0, "no round took a peer read in the loss cycle");
}

// SPLIT COMPLETIONS
// Worked cases of the owed bytes after a split: Length, Byte Count and Lower
// Address of the split, then Length, First BE, Last BE and address bits 6:2
// of the report. The last case cannot occur in legal traffic but fills the
// 10-bit Length.
static void check_owed_cases(Bench& bench) {
  static const int CASES[][7] = {
      {16, 0, 0x00, 0x3F0, 0xF, 0xF, 0x10}, {1, 0, 0x00, 0x3FF, 0xF, 0xF, 0x01}, {2, 9, 0x3D, 1, 0x3, 0x0, 0x11},
      {30, 200, 0x7A, 21, 0xF, 0x3, 0x1C},  {1, 8, 0x03, 2, 0xF, 0x7, 0x01},    {0, 0, 0x02, 1, 0x3, 0x0, 0x00},
      {3, 16, 0x44, 1, 0xF, 0x0, 0x14},     {1, 4, 0x01, 1, 0x1, 0x0, 0x01},    {1, 0, 0x03, 0, 0xF, 0x7, 0x01},
  };
  Report before = {0, 0x0000005Cu, 0xABCD5A0Fu, 0x00F83155u};
  for (const auto& c : CASES) {
    uint32_t split[4];
    completion_hdr(split, 0xABCD, 0x35A, 0x00703000u, 0, true, c[0], c[1], c[2]);
    Report report = owed_report(before, split);
    bool good = !cpl_ends(split) && int(report[3] & 0x3FF) == c[3] && int(report[2] & 0xF) == c[4] &&
                int((report[2] >> 4) & 0xF) == c[5] && int(report[1] >> 2) == c[6] &&
                (report[3] & ~0x3FFu) == 0x00F83000u && (report[2] & 0xFFFFFF00u) == 0xABCD5A00u && report[0] == 0;
    if (!good)
      bench.fail("owed bytes after a split of %d DWs, Byte Count %d, Lower Address %02x: %08x %08x %08x", c[0], c[1],
                 c[2], report[3], report[2], report[1]);
  }
  uint32_t final_parts[4][4];
  completion_hdr(final_parts[0], 1, 1, 0, 0, true, 1, 4, 0x00);
  completion_hdr(final_parts[1], 1, 1, 0, 0, true, 0, 0, 0x00);
  completion_hdr(final_parts[2], 1, 1, 0, 1, false, 0, 200, 0x00);
  completion_hdr(final_parts[3], 1, 1, 0, 0, false, 0, 200, 0x00);
  for (const auto& hdr : final_parts)
    if (!cpl_ends(hdr)) bench.fail("completion %08x %08x %08x taken for a split", hdr[3], hdr[2], hdr[1]);
}

// A read of total bytes from byte address start (bits 6:0), answered in
// parts that end at the byte offsets in cuts, which fall on DW boundaries,
// and a last part with the rest
struct ReadParts {
  int start = 0, total = 0;
  std::vector<int> cuts;
};

static void part_hdr(uint32_t* hdr, const ReadParts& read, size_t index, uint16_t rid, int tag, uint32_t attrs) {
  int from = index ? read.cuts[index - 1] : 0;
  int to = index < read.cuts.size() ? read.cuts[index] : read.total;
  int addr = read.start + from;
  int length = (addr + (to - from) + 3) / 4 - addr / 4;
  completion_hdr(hdr, rid, tag, attrs, 0, true, length, read.total - from, addr);
}

// Report of a read after its first `parts` parts, from the geometry of the
// read rather than the split header
static Report geometry_report(const ReadParts& read, size_t parts, uint16_t rid, int tag, uint32_t attrs) {
  int cut = read.cuts[parts - 1];
  int owed = read.total - cut;
  int dwords = (owed + 3) / 4;
  uint32_t tail = owed % 4 ? (1u << (owed % 4)) - 1 : 0xF;
  Report report;
  report[3] = (uint32_t((tag >> 9) & 1) << 23) | (uint32_t((tag >> 8) & 1) << 19) | (attrs & 0x00703000u) |
              uint32_t(dwords & 0x3FF);
  report[2] = (uint32_t(rid) << 16) | (uint32_t(tag & 0xFF) << 8) | (dwords == 1 ? tail : (tail << 4) | 0xF);
  report[1] = uint32_t(((read.start + cut) >> 2) & 0x1F) << 2;
  report[0] = 0;
  return report;
}

// Splits and final completions for twelve reads held without Acks, then the
// loss. Each round gives every case below to another read, and hands the
// completions over well before the loss, in its last cycles, or partly while
// i_peer_cpl_held is held after it. A read that gets a completion ending it
// (FINAL, SPLIT_FINAL, SPLIT_UR) must not be reported. Every other read must
// be reported once, for the bytes still owed after its last split.
static void test_peer_split(Bench& bench) {
  enum {
    NONE,
    ONE_SPLIT,
    ONE_DW_OWED,
    TWO_SPLITS,
    SPLIT_FINAL,
    FINAL,
    SPLIT_UR,
    READ_4K,
    READ_4K_MOST,
    OTHER_TAG,
    OTHER_REQUESTER,
    BACK_TO_BACK,
    CASES
  };
  const int ROUNDS = 6;
  const int PARTS[CASES] = {0, 1, 1, 2, 2, 1, 1, 1, 1, 1, 1, 3};        // parts of the read handed over
  const int SPLIT_PARTS[CASES] = {0, 1, 1, 2, 0, 0, 0, 1, 1, 0, 0, 3};  // splits the report stands after
  int next_id = 1;
  check_owed_cases(bench);
  bench.replay_timer = 4000;
  bench.start();
  for (int round = 0; round < ROUNDS; round++) {
    int mode = round % 3;  // 0 well before the loss, 1 in its last cycles, 2 partly after it
    int low = round % 4;
    bench.peer_auto_ack = false;
    bench.drop_hold_percent = round % 2 ? 30 : 0;
    uint32_t attrs =
        (uint32_t((3 * round + 1) % 8) << 20) | (uint32_t(round & 1) << 13) | (uint32_t((round >> 1) & 1) << 12);
    uint32_t dw0_extra = attrs | (uint32_t(round & 1) << 29);
    int ids[CASES];
    uint16_t rids[CASES];
    int tags[CASES];
    send_keyed_reads(bench, CASES, round, 43, 89, next_id, ids, rids, tags, dw0_extra);
    bench.check(bench.owed.size() == size_t(CASES), "peer reads not all taken before the completions");

    // PARTS OF EACH READ
    ReadParts reads[CASES];
    int kinds[CASES];
    for (int r = 0; r < CASES; r++) {
      int kind = kinds[r] = (r + round) % CASES;
      ReadParts& read = reads[r];
      switch (kind) {
        case ONE_SPLIT:
        case OTHER_TAG:
        case OTHER_REQUESTER:
          read.start = 0x40 * (round % 2) + 4 * round + low;
          read.total = 300 + 17 * round;
          read.cuts = {64 - read.start % 64};
          break;
        case ONE_DW_OWED:
          read.start = 0x24 + low;
          read.cuts = {64 - read.start % 64};
          read.total = read.cuts[0] + 1 + round % 4;
          break;
        case TWO_SPLITS:
          read.start = 0x10 * round + 3 - low;
          read.total = 500 + 3 * round;
          read.cuts = {64 - read.start % 64, 64 - read.start % 64 + 128};
          break;
        case SPLIT_FINAL:
          read.start = 4 * round + low;
          read.total = 100 + round;
          read.cuts = {64 - read.start % 64};
          break;
        case FINAL:
          read.start = 8 + low;
          read.total = 10 + round;
          break;
        case SPLIT_UR:
          read.start = 0x30 + low;
          read.total = 200;
          read.cuts = {64 - read.start % 64};
          break;
        case READ_4K:
          read.total = 4096;
          read.cuts = {64 * (round + 1)};
          break;
        case READ_4K_MOST:
          read.total = 4096;
          read.cuts = {round % 2 ? 2048 : 4};
          break;
        case BACK_TO_BACK:
          read.start = 0x38 + low;
          read.cuts = {64 - read.start % 64, 64 - read.start % 64 + 64, 64 - read.start % 64 + 128};
          read.total = read.cuts[2] + 70 + round;
          break;
        default:
          break;
      }
    }

    // HAND-OVERS
    // In mode 2 the last completion of four reads comes after the loss, at
    // the cycle after it, halfway through the hold or in its last cycle.
    // The others are placed from cycle 0 on and moved to end lead cycles
    // before the loss.
    struct Handover {
      int64_t at;
      bool late;
      uint32_t hdr[4];
    };
    int lead = mode == 0 ? 30 : round == 1 ? 3 : 0;
    int hold = 20 + 7 * round;
    std::vector<Handover> handovers;
    std::map<int64_t, int> used;
    for (int r = 0; r < CASES; r++) {
      int kind = kinds[r];
      uint16_t rid = kind == OTHER_REQUESTER ? uint16_t(rids[r] ^ 0x8000) : rids[r];
      int tag = kind == OTHER_TAG ? tags[r] ^ (round % 2 ? 0x200 : 0x100) : tags[r];
      std::vector<Handover> own(size_t(PARTS[kind]) + (kind == SPLIT_UR));
      for (size_t p = 0; p < own.size(); p++) {
        if (p < size_t(PARTS[kind]))
          part_hdr(own[p].hdr, reads[r], p, rid, tag, attrs);
        else
          completion_hdr(own[p].hdr, rid, tag, attrs, 1, false, 0, reads[r].total - reads[r].cuts[0], 0);
      }
      bool late_last =
          mode == 2 && (kind == ONE_SPLIT || kind == ONE_DW_OWED || kind == SPLIT_UR || kind == BACK_TO_BACK);
      int64_t at = (mode == 0 ? 6 * r : 0) + r % 3;
      for (size_t p = 0; p < own.size(); p++) {
        own[p].late = late_last && p + 1 == own.size();
        if (own[p].late) {
          own[p].at = kind == SPLIT_UR ? hold / 2 : kind == BACK_TO_BACK ? hold - 1 : 1;
        } else {
          while (used[at] == PEER_CPLS) at++;
          used[at]++;
          own[p].at = at;
          at += kind == BACK_TO_BACK ? 1 : 4;
        }
        handovers.push_back(own[p]);
      }
    }
    int64_t last = 0;
    for (const auto& handover : handovers)
      if (!handover.late) last = std::max(last, handover.at);
    uint64_t drop = bench.cycle + 20 + uint64_t(last + lead);
    std::vector<Bench::Answer> timeline;
    for (const auto& handover : handovers) {
      Bench::Answer answer;
      answer.cycle = handover.late ? drop + uint64_t(handover.at) : drop - uint64_t(lead + last - handover.at);
      for (int i = 0; i < 4; i++) answer.hdr[i] = handover.hdr[i];
      timeline.push_back(answer);
    }
    std::stable_sort(timeline.begin(), timeline.end(),
                     [](const Bench::Answer& a, const Bench::Answer& b) { return a.cycle < b.cycle; });
    bench.answers.insert(bench.answers.end(), timeline.begin(), timeline.end());

    // LOSS
    uint64_t reported = bench.owed_reported, split_reported = bench.split_reported;
    bench.run_until([&] { return bench.cycle >= drop; }, 400);
    if (mode == 2) {
      bench.answers_held = true;
      bench.link_up = false;
      bench.run(hold);
      bench.answers_held = false;
    }
    lose_link(bench);
    bench.check(bench.answers.empty(), "completion hand-overs left over after the loss");

    // OUTCOME PER READ
    for (int r = 0; r < CASES; r++) {
      int kind = kinds[r];
      bool answered = kind == SPLIT_FINAL || kind == FINAL || kind == SPLIT_UR;
      auto seen = bench.reported_as.find(ids[r]);
      if (bench.answered.count(ids[r]) != (answered ? 1u : 0u))
        bench.fail("model marked read %d (case %d) %s", r, kind, answered ? "unanswered" : "answered");
      if (answered || seen == bench.reported_as.end()) continue;
      Report expect;
      if (SPLIT_PARTS[kind]) {
        expect = geometry_report(reads[r], size_t(SPLIT_PARTS[kind]), rids[r], tags[r], attrs);
      } else {
        expect[3] = (uint32_t((tags[r] >> 9) & 1) << 23) | (uint32_t((tags[r] >> 8) & 1) << 19) | attrs | 1u;
        expect[2] = (uint32_t(rids[r]) << 16) | (uint32_t(tags[r] & 0xFF) << 8) | 0x0Fu;
        expect[1] = seen->second[1];
        expect[0] = 0;
      }
      if (seen->second != expect)
        bench.fail("read %d (case %d, round %d) reported as %08x %08x %08x, the read leaves %08x %08x %08x", r, kind,
                   round, seen->second[3], seen->second[2], seen->second[1], expect[3], expect[2], expect[1]);
    }
    if (bench.owed_reported - reported != uint64_t(CASES - 3) || bench.split_reported - split_reported != 6)
      bench.fail("%llu reports, %llu after a split, in round %d, expected %d and 6",
                 (unsigned long long)(bench.owed_reported - reported),
                 (unsigned long long)(bench.split_reported - split_reported), round, CASES - 3);
    bench.peer_auto_ack = true;
  }
  bench.drop_hold_percent = 0;
  bench.drain();
  bench.check(bench.owed.empty(), "peer reads owed after the final drain");
  printf("  %llu completions handed on, %llu splits applied, %llu reads reported, %llu after a split\n",
         (unsigned long long)bench.answers_given, (unsigned long long)bench.splits_applied,
         (unsigned long long)bench.owed_reported, (unsigned long long)bench.split_reported);
}

struct TestCase {
  const char* name;
  void (*body)(Bench&);
};

static const TestCase TESTS[] = {
    {"crc", test_crc},
    {"basic", test_basic},
    {"backpressure", test_backpressure},
    {"r1_at_ackd", test_r1_at_ackd},
    {"r1_outside", test_r1_outside},
    {"nak_outside", test_nak_outside},
    {"ack_unsent", test_ack_unsent},
    {"nullified", test_nullified},
    {"ack_coalescing", test_ack_coalescing},
    {"nak_scheduled", test_nak_scheduled},
    {"replay_timeout", test_replay_timeout},
    {"replay_rollover", test_replay_rollover},
    {"nak_rollover", test_nak_rollover},
    {"seq_wrap", test_seq_wrap},
    {"bad_dllp", test_bad_dllp},
    {"fc_orders", test_fc_orders},
    {"fc_starved", test_fc_starved},
    {"duplicate", test_duplicate},
    {"rx_end_sweep", test_rx_end_sweep},
    {"rx_burst", test_rx_burst},
    {"tx_end_sweep", test_tx_end_sweep},
    {"held_limit", test_held_limit},
    {"link_loss", test_link_loss},
    {"ce_drain", test_ce_drain},
    {"ce_space", test_ce_space},
    {"ce_stale", test_ce_stale},
    {"ce_end", test_ce_end},
    {"ce_restart", test_ce_restart},
    {"ce_new_during_replay", test_ce_new_during_replay},
    {"link_errors", test_link_errors},
    {"peer_loss", test_peer_loss},
    {"peer_partial_ack", test_peer_partial_ack},
    {"peer_replay", test_peer_replay},
    {"peer_full", test_peer_full},
    {"peer_answered", test_peer_answered},
    {"peer_answered_random", test_peer_answered_random},
    {"peer_answered_late", test_peer_answered_late},
    {"peer_take_at_loss", test_peer_take_at_loss},
    {"peer_split", test_peer_split},
};

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  // Each match overwrites the buffer of the last one, so it is copied at once.
  std::string only = Verilated::commandArgsPlusMatch("test=");
  std::string seed_arg = Verilated::commandArgsPlusMatch("seed=");
  std::string trace_arg = Verilated::commandArgsPlusMatch("trace=");
  FILE* trace = trace_arg.empty() ? nullptr : fopen(trace_arg.substr(7).c_str(), "w");
  std::string wanted = only.empty() ? "" : only.substr(6);
  int seed = seed_arg.empty() ? 1 : atoi(seed_arg.substr(6).c_str());

  int passed = 0, failed = 0;
  for (const TestCase& test : TESTS) {
    if (!wanted.empty() && wanted != test.name) continue;
    Bench bench(seed);
    bench.trace = trace;
    try {
      test.body(bench);
    } catch (const TestAbort&) {
    }
#if VM_COVERAGE
    // One file per test, because every test has its own model and context
    std::string file = Verilated::defaultContextp()->coverageFilename();
    size_t dot = file.rfind(".dat");
    bench.context->coveragep()->write((dot == std::string::npos ? file : file.substr(0, dot)) + "." + test.name + ".dat");
#endif
    if (bench.failures.empty()) {
      printf("PASS %s\n", test.name);
      passed++;
    } else {
      printf("FAIL %s (%zu failures)\n", test.name, bench.failures.size());
      failed++;
    }
    fflush(stdout);
  }
  if (trace) fclose(trace);
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
