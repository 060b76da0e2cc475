#pragma once

#include "tb.h"

namespace tdy {

// PEER-TO-PEER REFERENCE MODEL
// Routes every memory request an endpoint sends as the receive check stage
// does with peer windows and ACS, and checks each peer request, completion and
// synthesized completion where it reaches an endpoint.
class PeerModel {
 public:
  explicit PeerModel(Sim &sim);
  ~PeerModel();

  // target functions: the endpoint of every port is one, functions below a
  // switch are added with the port they sit behind
  void add_function(int port, Endpoint &function);
  void add_switch(int port, Endpoint &link);  // the endpoint that carries a switch's link
  void set_acs(int port, uint32_t ctl, uint32_t egress);

  // link or containment events of a port, told by the test when they happen
  void target_down(int port, bool contained, bool cpl_ca);
  void target_up(int port);      // also ends a transmit stall flush
  void target_flush(int port);   // a transmit stall flush may come while the target stays up
  void source_down(int port);    // the port's own requests may be cut short, its reads go unanswered
  void source_up(int port);
  bool down(int port) const { return down_[port]; }

  struct Decision {
    Route route = Route::UR;
    int target = -1;
    uint32_t error = 0;
  };
  Decision classify(int port, const Tlp &tlp) const;
  int port_of_bus(int bus) const;  // port whose secondary to subordinate range holds the bus, or -1
  uint16_t root_id(int port) const;

  bool idle() const;  // every peer request delivered or accounted for
  void wait_idle(uint64_t timeout);
  void check_end();
  void check_unrouted_ur(int port, uint32_t unc, bool optional = false);  // then counts the port afresh
  void check_memory();
  std::string summary() const;

  uint32_t acs_ctl[NUM_PORTS] = {}, acs_egress[NUM_PORTS] = {};
  uint64_t pref_base[NUM_PORTS] = {1, 1, 1, 1}, pref_limit[NUM_PORTS] = {};  // prefetchable windows, closed by default
  bool ur_allowed[NUM_PORTS] = {};  // UNC_UR may be logged by a request met by a target going down
  bool answer_left_reads = false;   // a read already sent to a target that goes down may get the synthesized completion
  // A read that left for a target whose link partner had not acknowledged it
  // when the target went down is owed one completion by the block, as one
  // that never left. Off by default, see the testbench document.
  bool answer_unacked = false;

  // statistics
  uint64_t writes_sent = 0, writes_arrived = 0, writes_lost = 0;
  uint64_t reads_sent = 0, reads_completed = 0, reads_refused = 0, reads_vanished = 0, reads_race_ur = 0;
  uint64_t completions_forwarded = 0, strays_forwarded = 0, unexpected_sent[NUM_PORTS] = {};
  uint64_t writes_before_b = 0;        // peer writes with RO seen before an earlier host write had its B
  uint64_t payload_arrived[NUM_PORTS] = {};  // peer write payload bytes per target
  uint64_t first_arrival[NUM_PORTS] = {}, last_arrival[NUM_PORTS] = {};

  // reduced build: requests to another port's window, which get no peer route
  uint64_t unrouted_writes = 0, unrouted_reads = 0, unrouted_refused = 0, unrouted_to_host = 0;
  uint64_t unrouted_answered = 0, unrouted_unanswered = 0;

 private:
  struct Function {
    int port;
    Endpoint *ep;
    Bytes baseline;
    std::map<uint64_t, uint8_t> shadow;  // BAR offset to byte, as sent
    std::map<uint64_t, uint8_t> landed;  // BAR offset to byte, as arrived
  };
  struct Write {
    int source = 0, target = 0;
    Bytes bytes;
    uint64_t seq = 0;
    uint64_t sent = 0;
    bool ro = false;
    bool old_link = false;  // sent before its source went down
  };
  struct Read {
    int source = 0, target = 0;
    Tlp tlp;
    Bytes bytes;
    uint64_t sent = 0;
    uint64_t stamp = 0;          // posted TLPs of the source sent before it
    uint64_t writes_before = 0;  // peer writes of the source to the target sent before it
    std::map<uint64_t, uint8_t> expect;  // address to byte
    Function *function = nullptr;
    bool arrived = false, left = false;
    uint16_t link_seq = 0;  // sequence number of its last transmission
    bool vanish_ok = false;  // left for the target before it went down
    int refuse_status = -1;  // synthesized completion expected with this status
    bool race = false;       // sent as the target went down
    uint64_t next_addr = 0;
    int owed_bytes = -1;     // after the completions delivered so far, -1 before the first
    uint8_t owed_lower = 0;  // Lower Address of the first byte still owed
    struct Sent {
      Bytes bytes;
      uint64_t writes_before;
      uint64_t stamp;
    };
    std::deque<Sent> completions;  // sent by the target, not yet forwarded
  };

  void on_sent(int port, const Bytes &bytes);
  bool on_request(int port, Endpoint *ep, const Tlp &tlp);
  bool on_completion(int port, const Tlp &tlp);
  void on_write_arrival(int port, const Tlp &tlp);
  void on_read_arrival(int port, const Tlp &tlp);
  void finish_read(std::map<uint32_t, Read>::iterator it);
  void monitor();
  Function *function_at(int port, uint64_t addr);
  Function *function_of(Endpoint *ep);
  uint64_t resolved(int source, int target) const { return resolved_[source][target]; }
  int window_port(int port, const Tlp &tlp) const;
  void on_unrouted(int port, const Tlp &tlp);
  void on_unrouted_completion(int port, const Tlp &tlp);
  void check_reduced();

  Sim &sim_;
  std::vector<std::unique_ptr<Function>> functions_;
  std::function<void(int, const Bytes &)> prior_sent_[NUM_PORTS];
  std::function<void(int, const Tlp &)> prior_request_[NUM_PORTS];
  std::deque<Write> writes_[NUM_PORTS][NUM_PORTS];  // source, target: sent, not yet arrived
  uint64_t sent_count_[NUM_PORTS][NUM_PORTS] = {};
  uint64_t resolved_[NUM_PORTS][NUM_PORTS] = {};    // arrived or lost, in send order
  std::vector<Bytes> forbidden_[NUM_PORTS];         // writes discarded by a flush of the target
  std::map<uint32_t, Read> reads_;                  // requester ID << 10 | tag
  std::deque<Bytes> strays_[NUM_PORTS];             // completions forwarded without a peer read
  bool down_[NUM_PORTS] = {}, lossy_[NUM_PORTS] = {}, switched_[NUM_PORTS] = {}, source_lossy_[NUM_PORTS] = {};
  uint64_t down_cycle_[NUM_PORTS] = {};
  Bytes tx_packet_[NUM_PORTS];
  int acked_seq_[NUM_PORTS] = {-1, -1, -1, -1};  // last AckNak_Seq_Num the block received on the link, -1 none
  int settled_seq_[NUM_PORTS] = {-1, -1, -1, -1};  // last one received ACK_PIPE_CYCLES or more ago
  std::deque<std::pair<uint64_t, int>> recent_acks_[NUM_PORTS];  // cycle and number of the newer ones
  bool tx_open_[NUM_PORTS] = {};
  std::map<uint32_t, int> unrouted_open_;           // refused reads by requester ID and tag, to their source
  uint64_t unrouted_refused_since_[NUM_PORTS] = {};  // since UNC_STATUS was last compared
};

}  // namespace tdy
