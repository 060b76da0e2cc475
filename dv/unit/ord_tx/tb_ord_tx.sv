// Random and directed self-checking testbench of tdy_ord_tx with a reference queue model.
package tb_ord_tx_pkg;
  import tdy_pkg::*;

  localparam int Q_P = 0;
  localparam int Q_NP = 1;
  localparam int Q_CPL = 2;

  int unsigned checks = 0;
  int unsigned errors = 0;

  // Fields of a peer read that its completion needs; the drop report and the
  // hand-over carry only these
  function automatic logic [32+7+LEN_W+5-1:0] read_fields(input tdy_tlp_hdr_t hdr);
    logic [4:0] addr;
    addr = hdr.dw0.fmt[0] ? hdr.dw3[6:2] : hdr.dw2[6:2];
    return {hdr.dw1, hdr.dw0.tag9, hdr.dw0.tag8, hdr.dw0.tc, hdr.dw0.ro, hdr.dw0.ns, hdr.dw0.length, addr};
  endfunction

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $display("ERROR %0t %s", $time, what);
    end
  endfunction

  class tlp_c;
    int unsigned id;
    int queue;
    tdy_tlp_hdr_t hdr;
    bit hdr_4dw;
    int unsigned payload[$];
    bit ro;
    int epoch;
    longint unsigned p_stamp;  // P TLPs this one must wait for in its epoch
    longint unsigned p_before;  // P TLPs taken before this one in its epoch
    bit p_pending;  // some of them were still queued when this one was taken
    bit optional;  // may be missing after a stall flush
    bit peer;  // forwarded, marked on o_tx_peer
    bit td;  // forwarded with its digest DW after the payload
    int unsigned digest;
    tdy_tx_line_t lines[$];

    function int unsigned data_credits();
      return (payload.size() + 3) / 4;
    endfunction

    // Wire DWs as they must appear on the beats, first byte in bits [7:0]
    function void wire_dws(ref int unsigned dws[$]);
      dws.delete();
      dws.push_back(tdy_dw_swap(hdr[127:96]));
      dws.push_back(tdy_dw_swap(hdr[95:64]));
      dws.push_back(tdy_dw_swap(hdr[63:32]));
      if (hdr_4dw) dws.push_back(tdy_dw_swap(hdr[31:0]));
      foreach (payload[i]) dws.push_back(payload[i]);
      if (td) dws.push_back(digest);
    endfunction

    function void make_lines();
      int unsigned  nlines;
      tdy_tx_line_t line;
      int unsigned  stored[$];
      stored = payload;
      if (td) stored.push_back(digest);
      hdr.dw0.td = td;
      nlines = (stored.size() == 0) ? 1 : (stored.size() + 15) / 16;
      lines.delete();
      for (int l = 0; l < nlines; l++) begin
        line = '0;
        line.sop = (l == 0);
        line.eop = (l == nlines - 1);
        line.peer = peer;
        line.hdr = (l == 0) ? hdr : tdy_tlp_hdr_t'({$urandom, $urandom, $urandom, $urandom});
        for (int d = 0; d < 16; d++) begin
          line.data[d*32+:32] = (l * 16 + d < stored.size()) ? stored[l*16+d] : $urandom;
        end
        lines.push_back(line);
      end
    endfunction
  endclass

  // Random TLP of one queue; max_dw caps the payload
  function automatic tlp_c random_tlp(input int queue, input int unsigned id,
                                      input int unsigned max_dw, input int ro_pct);
    tlp_c t;
    int unsigned len;
    int kind;
    t = new();
    t.id = id;
    t.queue = queue;
    t.hdr = tdy_tlp_hdr_t'({$urandom, $urandom, $urandom, $urandom});
    t.hdr.dw0.th = 1'b0;
    t.hdr.dw0.td = 1'b0;
    t.hdr.dw0.ro = 1'b0;
    len = 0;
    kind = $urandom_range(99);
    case (queue)
      Q_P: begin
        if (kind < 70) begin
          t.hdr.dw0.typ = TYPE_MEM;
          t.hdr_4dw = 1'($urandom);
          t.hdr.dw0.fmt = t.hdr_4dw ? FMT_4DW_DATA : FMT_3DW_DATA;
          case ($urandom_range(
              3
          ))
            0: len = 64;
            1: len = 16;
            default: len = $urandom_range(max_dw, 1);
          endcase
        end else if (kind < 85) begin
          t.hdr.dw0.typ = TYPE_MSG_ID;
          t.hdr_4dw = 1'b1;
          t.hdr.dw0.fmt = FMT_4DW_DATA;
          len = $urandom_range(4, 1);
        end else begin
          t.hdr.dw0.typ = TYPE_MSG_LOCAL;
          t.hdr_4dw = 1'b1;
          t.hdr.dw0.fmt = FMT_4DW;
        end
      end
      Q_NP: begin
        if (kind < 50) begin
          t.hdr.dw0.typ = TYPE_MEM;
          t.hdr_4dw = 1'($urandom);
          t.hdr.dw0.fmt = t.hdr_4dw ? FMT_4DW : FMT_3DW;
        end else if (kind < 75) begin
          t.hdr.dw0.typ = TYPE_CFG0;
          t.hdr_4dw = 1'b0;
          t.hdr.dw0.fmt = FMT_3DW_DATA;
          len = 1;
        end else if (kind < 90) begin
          t.hdr.dw0.typ = TYPE_IO;
          t.hdr_4dw = 1'b0;
          t.hdr.dw0.fmt = FMT_3DW_DATA;
          len = 1;
        end else begin
          t.hdr.dw0.typ = TYPE_CFG1;
          t.hdr_4dw = 1'b0;
          t.hdr.dw0.fmt = FMT_3DW;
        end
      end
      default: begin
        t.hdr.dw0.typ = TYPE_CPL;
        t.hdr_4dw = 1'b0;
        if (kind < 20) begin
          t.hdr.dw0.fmt = FMT_3DW;
        end else begin
          t.hdr.dw0.fmt = FMT_3DW_DATA;
          len = ($urandom_range(1) == 0) ? 16 : $urandom_range(max_dw, 1);
        end
        t.ro = ($urandom_range(99) < ro_pct);
        t.hdr.dw0.ro = t.ro;
      end
    endcase
    // A request without data still carries a Length for the bytes it asks for.
    t.hdr.dw0.length = (len != 0) ? LEN_W'(len) : LEN_W'($urandom_range(1023, 1));
    t.hdr.dw1[31:16] = 16'(id);
    for (int i = 0; i < len; i++) t.payload.push_back($urandom);
    // A quarter are peer TLPs, half of them with a digest. The NP queue holds
    // one DW, so only a request without data carries one there.
    t.peer = ($urandom_range(99) < 25);
    t.td = t.peer && ($urandom_range(1) != 0) && !(queue == Q_NP && len != 0);
    t.digest = $urandom;
    t.make_lines();
    return t;
  endfunction
endpackage

module tb_ord_tx #(
    parameter int unsigned BEAT_W = MAC_W
);
  import tdy_pkg::*;
  import tb_ord_tx_pkg::*;

  localparam int BEAT_DWORDS = BEAT_W / 32;

  localparam int TICK_CYCLES = 16;
  localparam int NUM_Q = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tick_1us = 1'b0;
  logic dl_up = 1'b0;
  logic flush = 1'b0;
  logic [NUM_Q-1:0] in_valid = '0;
  tdy_tx_line_t in_line[NUM_Q];
  logic [NUM_Q-1:0] in_ready;
  logic tx_valid;
  tdy_tx_beat_t tx;
  logic tx_peer;
  logic tx_ready = 1'b0;
  tdy_fc_limit_t [NUM_FC_TYPES-1:0] fc_limit;
  logic [TIMER_US_W-1:0] stall_us = '0;
  logic stall;
  tdy_err_evt_t err_evt;
  logic np_drop_valid;
  tdy_tlp_hdr_t np_drop;

  // Hand-over of peer reads to the link layer, modelled below
  localparam int LINK_READS = 16;
  localparam int LINK_FREE_W = $clog2(LINK_READS + 1);
  logic link_take;
  logic link_owe;
  tdy_tlp_hdr_t link_owe_hdr;
  logic [LINK_FREE_W-1:0] link_free = LINK_FREE_W'(LINK_READS);
  logic link_walk_valid = 1'b0;
  tdy_tlp_hdr_t link_walk_hdr = '0;
  logic link_drop_valid;
  logic link_hold;

  assign link_take = tx_valid && tx_ready && tx.sop;
  assign link_drop_valid = link_walk_valid && !link_hold;

  always #5 clk = ~clk;

  tdy_ord_tx #(
      .BEAT_W(BEAT_W)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_tick_1us   (tick_1us),
      .i_dl_up      (dl_up),
      .i_flush      (flush),
      .i_txp_valid  (in_valid[Q_P]),
      .i_txp        (in_line[Q_P]),
      .o_txp_ready  (in_ready[Q_P]),
      .i_txn_valid  (in_valid[Q_NP]),
      .i_txn        (in_line[Q_NP]),
      .o_txn_ready  (in_ready[Q_NP]),
      .i_txc_valid  (in_valid[Q_CPL]),
      .i_txc        (in_line[Q_CPL]),
      .o_txc_ready  (in_ready[Q_CPL]),
      .o_tx_valid   (tx_valid),
      .o_tx         (tx),
      .o_tx_peer    (tx_peer),
      .i_tx_ready   (tx_ready),
      .i_fc_limit   (fc_limit),
      .i_tx_stall_us(stall_us),
      .o_stall      (stall),
      .o_err_evt    (err_evt),
      .i_link_take  (link_take),
      .o_link_owe   (link_owe),
      .o_link_owe_hdr(link_owe_hdr),
      .i_link_free  (link_free),
      .i_link_drop_valid(link_drop_valid),
      .i_link_drop  (link_walk_hdr),
      .o_link_hold  (link_hold),
      .o_peer_np_drop_valid(np_drop_valid),
      .o_peer_np_drop      (np_drop)
  );

  // TEST KNOBS
  int unsigned in_pct[NUM_Q] = '{60, 30, 30};
  int unsigned ready_pct = 70;
  int unsigned max_dw = 128;
  int unsigned ro_pct = 30;
  bit generate_on[NUM_Q] = '{0, 0, 0};
  bit infinite_hdr[NUM_Q] = '{0, 0, 0};
  bit infinite_data[NUM_Q] = '{0, 0, 0};
  bit credit_return_on = 1'b1;
  int unsigned return_delay = 40;
  longint unsigned init_hdr[NUM_Q] = '{32, 32, 32};
  longint unsigned init_data[NUM_Q] = '{256, 256, 256};

  // CREDIT MODEL OF THE LINK PARTNER
  longint unsigned limit_hdr[NUM_Q];
  longint unsigned limit_data[NUM_Q];
  longint unsigned used_hdr[NUM_Q];
  longint unsigned used_data[NUM_Q];
  longint unsigned return_time[$];
  int return_queue[$];
  int unsigned return_data[$];

  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      fc_limit[q].hdr_inf = infinite_hdr[q];
      fc_limit[q].data_inf = infinite_data[q];
      fc_limit[q].hdr_limit = infinite_hdr[q] ? '0 : HDR_FC_W'(limit_hdr[q]);
      fc_limit[q].data_limit = infinite_data[q] ? '0 : DATA_FC_W'(limit_data[q]);
    end
  end

  task automatic reset_credits();
    for (int q = 0; q < NUM_Q; q++) begin
      limit_hdr[q]  = init_hdr[q];
      limit_data[q] = init_data[q];
      used_hdr[q]   = 0;
      used_data[q]  = 0;
    end
    return_time.delete();
    return_queue.delete();
    return_data.delete();
  endtask

  // REFERENCE QUEUES
  longint unsigned cycle = 0;
  int epoch = 0;
  int unsigned next_id = 1;

  // IDs wrap at 14 bits, which is safe because output TLPs are matched
  // against the head of their own queue only.
  function automatic int unsigned new_id(input int queue);
    next_id = (next_id == 16383) ? 1 : next_id + 1;
    return (queue << 14) | next_id;
  endfunction
  tlp_c pending[NUM_Q][$];  // generated, lines not all accepted
  tlp_c expected[NUM_Q][$];  // kept by the DUT, not yet seen on o_tx
  int unsigned line_index[NUM_Q] = '{0, 0, 0};
  bit in_kept[NUM_Q];
  longint unsigned p_taken[int];  // P TLPs taken per epoch
  longint unsigned p_sent[int];  // P TLPs seen on o_tx per epoch
  bit hard_prev = 1'b1;
  bit rst_prev = 1'b1;
  int unsigned sent_count[NUM_Q] = '{0, 0, 0};
  int unsigned dropped_count = 0;
  int unsigned ordered_waits = 0;  // NP or CPL sent after P TLPs that were queued ahead of it
  int unsigned ro_passed = 0;  // RO completions sent ahead of earlier P TLPs

  // Peer reads taken and neither sent nor reported, and those reported
  tdy_tlp_hdr_t peer_owed[int unsigned];
  bit peer_reported[int unsigned];
  int unsigned peer_sent = 0;
  int unsigned peer_drops = 0;
  int unsigned granted_drops = 0;  // coverage only: reports of granted requests

  // Stall bookkeeping
  longint unsigned head_since[NUM_Q];
  int unsigned stalls_seen = 0;
  int unsigned stall_forbidden_id = 0;

  // INPUT DRIVERS
  // Lines, ready and tick change just after the clock edge. A line stays on
  // its input until it is taken.
  bit [NUM_Q-1:0] taken;

  task automatic drive_inputs();
    for (int q = 0; q < NUM_Q; q++) begin
      if (generate_on[q] && pending[q].size() < 2) begin
        pending[q].push_back(random_tlp(q, new_id(q), max_dw, ro_pct));
      end
      if (!in_valid[q] || taken[q]) begin
        if (pending[q].size() != 0 && $urandom_range(99) < in_pct[q]) begin
          in_valid[q] <= 1'b1;
          in_line[q]  <= pending[q][0].lines[line_index[q]];
        end else begin
          in_valid[q] <= 1'b0;
        end
      end
    end
    tx_ready <= ($urandom_range(99) < ready_pct);
    tick_1us <= (cycle % longint'(TICK_CYCLES) == 0);
  endtask

  // OUTPUT MONITOR
  int unsigned out_dws[$];
  int unsigned out_len;
  int unsigned out_beats;
  bit out_in_tlp = 1'b0;
  bit out_peer;
  int unsigned digests_seen = 0;
  longint unsigned first_sop_cycle;
  longint unsigned last_eop_cycle;
  longint unsigned beats_seen = 0;
  int unsigned tlps_seen = 0;
  bit one_beat_prev = 1'b0;  // a one-beat TLP was taken in the cycle before
  int unsigned one_beat_next = 0;  // one-beat TLPs with the next TLP in the cycle after

  function automatic bit find_expected(input int q, input int unsigned id, output tlp_c t);
    while (expected[q].size() != 0) begin
      if (expected[q][0].id == id) begin
        t = expected[q].pop_front();
        return 1;
      end
      if (!expected[q][0].optional) return 0;
      void'(expected[q].pop_front());
    end
    return 0;
  endfunction

  task automatic monitor_output();
    if (tx_valid) begin
      check((tx.data >> BEAT_W) == '0, "data above the beat width");
      check(32'(tx.end_dw) < BEAT_DWORDS, "end_dw beyond the beat");
    end
    if (one_beat_prev && tx_valid && tx_ready && tx.sop) one_beat_next++;
    one_beat_prev = tx_valid && tx_ready && tx.sop && tx.eop;
    if (tx_valid && tx_ready) begin
      beats_seen++;
      if (tx.sop) begin
        check(!out_in_tlp, "sop inside a TLP");
        out_dws.delete();
        out_len = 32'(tx.len_dw);
        out_beats = 0;
        out_in_tlp = 1'b1;
        out_peer = tx_peer;
        if (tlps_seen == 0) first_sop_cycle = cycle;
      end
      if (out_in_tlp) begin
        check(tx_peer == out_peer, "peer flag changes inside a TLP");
        for (int d = 0; d < BEAT_DWORDS; d++) begin
          if (out_dws.size() < out_len) out_dws.push_back(tx.data[d*32+:32]);
          else check(tx.data[d*32+:32] == 0, "DW after the end is not zero");
        end
        out_beats++;
        check(tx.eop == (out_beats * BEAT_DWORDS >= out_len), $sformatf(
              "eop at beat %0d of %0d DWs", out_beats, out_len));
      end
      if (tx.eop && out_in_tlp) begin
        int q;
        int unsigned id;
        tlp_c t;
        int unsigned dws[$];
        out_in_tlp = 1'b0;
        tlps_seen++;
        last_eop_cycle = cycle;
        check(int'(tx.end_dw) == (out_len - 1) % BEAT_DWORDS, "end_dw");
        id = tdy_dw_swap(out_dws[1]) >> 16;
        q  = id >> 14;
        if (q >= NUM_Q || !find_expected(q, id, t)) begin
          check(0, $sformatf("TLP %h not expected at the head of its queue", id));
        end else begin
          t.wire_dws(dws);
          check(out_peer == t.peer, $sformatf("TLP %h peer flag %0d expected %0d", id, out_peer,
                                              t.peer));
          if (t.td) digests_seen++;
          check(out_len == dws.size(), $sformatf(
                "TLP %h len_dw %0d expected %0d", id, out_len, dws.size()));
          for (int i = 0; i < dws.size() && i < out_dws.size(); i++) begin
            check(out_dws[i] == dws[i], $sformatf(
                  "TLP %h DW %0d %h expected %h", id, i, out_dws[i], dws[i]));
          end
          // Ordering against P TLPs taken earlier in the same epoch
          if (!p_sent.exists(t.epoch)) p_sent[t.epoch] = 0;
          check(p_sent[t.epoch] >= t.p_stamp, $sformatf(
                "TLP %h passed a P TLP (%0d sent, %0d before it)", id, p_sent[t.epoch], t.p_stamp));
          if (q == Q_P) p_sent[t.epoch]++;
          if (q != Q_P && t.p_pending) begin
            if (p_sent[t.epoch] < t.p_before) ro_passed++;
            else ordered_waits++;
          end
          // Credits of the link partner
          if (!infinite_hdr[q]) begin
            check(used_hdr[q] + 64'd1 <= limit_hdr[q], $sformatf("header credits of queue %0d", q));
          end
          if (!infinite_data[q]) begin
            check(used_data[q] + 64'(t.data_credits()) <= limit_data[q], $sformatf(
                  "data credits of queue %0d", q));
          end
          used_hdr[q] += 1;
          used_data[q] += 64'(t.data_credits());
          if (credit_return_on) begin
            return_time.push_back(cycle + 64'($urandom_range(return_delay)));
            return_queue.push_back(q);
            return_data.push_back(t.data_credits());
          end
          check(t.id != stall_forbidden_id, "a TLP flushed by the stall timer was sent");
          check(!peer_reported.exists(t.id), $sformatf("TLP %h sent after its drop report", t.id));
          check(!peer_owed.exists(t.id), $sformatf("peer read %h sent without its hand-over", t.id));
          sent_count[q]++;
        end
      end
    end
  endtask

  // INPUT ACCEPTANCE
  // A TLP is kept when its first line is taken outside a flush and no flush
  // or stall comes before its last line. A NP or CPL taken in the same cycle
  // as a P first line does not wait for that P. A forwarded P TLP counts from
  // its last line, because its source may still cut it before then.
  task automatic accept_inputs(input bit flush_event);
    bit p_first;
    p_first = 1'b0;
    taken   = '0;
    if (hard_prev) begin
      for (int q = 0; q < NUM_Q; q++) check(in_ready[q], $sformatf("ready %0d during flush", q));
    end
    if (!p_taken.exists(epoch)) p_taken[epoch] = 0;
    for (int q = 0; q < NUM_Q; q++) begin
      if (in_valid[q] && in_ready[q]) begin
        tlp_c t;
        t = pending[q][0];
        if (line_index[q] == 0) begin
          in_kept[q] = !flush_event && !hard_prev;
          if (in_kept[q]) begin
            t.epoch = epoch;
            if (!p_sent.exists(epoch)) p_sent[epoch] = 0;
            t.p_before  = p_taken[epoch];
            t.p_pending = (p_sent[epoch] < p_taken[epoch]);
            t.p_stamp   = (q == Q_P || (q == Q_CPL && t.ro)) ? 0 : p_taken[epoch];
            if (q == Q_P && !in_line[q].peer) p_first = 1'b1;
          end
        end
        taken[q] = 1'b1;
        if (q == Q_NP && line_index[q] == 0) begin
          peer_reported.delete(t.id);
          if (in_line[q].peer) peer_owed[t.id] = t.hdr;
        end
        line_index[q]++;
        if (flush_event) in_kept[q] = 1'b0;
        if (line_index[q] == t.lines.size()) begin
          void'(pending[q].pop_front());
          line_index[q] = 0;
          if (in_kept[q]) expected[q].push_back(t);
          else dropped_count++;
          if (in_kept[q] && q == Q_P && in_line[q].peer) p_first = 1'b1;
        end
      end
      if (flush_event && line_index[q] != 0) in_kept[q] = 1'b0;
    end
    if (p_first) p_taken[epoch]++;
  endtask

  // Every peer read taken is either sent or reported once on o_peer_np_drop
  task automatic monitor_drops();
    if (u_dut.u_np_drop.granted_report) granted_drops++;
    if (np_drop_valid) begin
      int unsigned id;
      id = 32'(np_drop.dw1[31:16]);
      peer_drops++;
      check(!peer_reported.exists(id), $sformatf("peer read %h reported twice", id));
      check(peer_owed.exists(id), $sformatf("drop report of %h, not an owed peer read", id));
      if (peer_owed.exists(id)) begin
        check(read_fields(peer_owed[id]) == read_fields(np_drop), $sformatf("drop report header of %h", id));
        peer_owed.delete(id);
      end
      peer_reported[id] = 1'b1;
    end
  endtask

  // LINK LAYER MODEL
  // A peer read handed over with its first beat is held until the partner
  // acknowledges it, or reported one per cycle when the link is lost.
  int unsigned link_held[$];
  int unsigned link_walk[$];
  tdy_tlp_hdr_t link_hdr[int unsigned];
  int unsigned link_ack_pct = 20;
  bit dl_up_prev = 1'b0;
  int unsigned link_taken = 0;
  int unsigned link_drops = 0;
  int unsigned link_full_waits = 0;  // cycles a peer read waited for room in the link layer

  task automatic monitor_link();
    if (link_take) begin
      int unsigned id;
      id = tdy_dw_swap(tx.data[63:32]) >> 16;
      if (link_owe) begin
        check(peer_owed.exists(id), $sformatf("TLP %h handed over as a peer read, not owed", id));
        if (peer_owed.exists(id)) begin
          check(read_fields(peer_owed[id]) == read_fields(link_owe_hdr), $sformatf("hand-over header of %h", id));
        end
        peer_owed.delete(id);
        link_held.push_back(id);
        link_hdr[id] = link_owe_hdr;
        link_taken++;
        check(link_held.size() + link_walk.size() <= LINK_READS,
              "more peer reads handed to the link layer than it holds");
      end else begin
        check(!peer_owed.exists(id), $sformatf("peer read %h taken without its hand-over", id));
      end
    end
    if (link_drop_valid) begin
      int unsigned id;
      id = link_walk.pop_front();
      peer_owed[id] = link_hdr[id];
      link_hdr.delete(id);
      link_drops++;
    end
    if (!dl_up && dl_up_prev) begin
      while (link_held.size() != 0) link_walk.push_back(link_held.pop_front());
    end else if (dl_up && link_held.size() != 0 && $urandom_range(99) < link_ack_pct) begin
      link_hdr.delete(link_held[0]);
      void'(link_held.pop_front());
      peer_sent++;
    end
    if (u_dut.head_valid[Q_NP] && u_dut.head[Q_NP].peer && !u_dut.peer_room && dl_up && !flush) begin
      link_full_waits++;
    end
    link_walk_valid <= (link_walk.size() != 0);
    link_walk_hdr <= (link_walk.size() != 0) ? link_hdr[link_walk[0]] : '0;
    link_free <= (link_walk.size() != 0) ? '0 : LINK_FREE_W'(LINK_READS - link_held.size());
    dl_up_prev = dl_up;
  endtask

  task automatic reset_link();
    link_held.delete();
    link_walk.delete();
    link_hdr.delete();
    link_walk_valid <= 1'b0;
    link_free <= LINK_FREE_W'(LINK_READS);
    dl_up_prev = 1'b0;
  endtask

  // FLUSH AND STALL MODEL
  task automatic model_flush();
    if (flush || !dl_up) begin
      for (int q = 0; q < NUM_Q; q++) expected[q].delete();
      out_in_tlp = 1'b0;
      epoch++;
      if (!dl_up) begin
        for (int q = 0; q < NUM_Q; q++) begin
          used_hdr[q]   = 0;
          used_data[q]  = 0;
          limit_hdr[q]  = init_hdr[q];
          limit_data[q] = init_data[q];
        end
        return_time.delete();
        return_queue.delete();
        return_data.delete();
      end
    end else if (stall) begin
      stalls_seen++;
      check(err_evt.unc[UNC_TX_STALL], "stall without its error event");
      for (int q = 0; q < NUM_Q; q++) begin
        foreach (expected[q][i]) expected[q][i].optional = 1'b1;
      end
      epoch++;
    end
  endtask

  // Credit returns, in order, as a receiver frees its buffer
  task automatic return_credits();
    while (return_time.size() != 0 && return_time[0] <= cycle) begin
      limit_hdr[return_queue[0]] += 1;
      limit_data[return_queue[0]] += 64'(return_data[0]);
      void'(return_time.pop_front());
      void'(return_queue.pop_front());
      void'(return_data.pop_front());
    end
  endtask

  // A reset empties the design like a link down, and the upstream units,
  // reset with it, give up a TLP they were in the middle of.
  task automatic model_reset();
    peer_owed.delete();
    for (int q = 0; q < NUM_Q; q++) begin
      expected[q].delete();
      if (line_index[q] != 0) begin
        void'(pending[q].pop_front());
        line_index[q] = 0;
        taken[q] = 1'b1;
        dropped_count++;
      end
      used_hdr[q]   = 0;
      used_data[q]  = 0;
      limit_hdr[q]  = init_hdr[q];
      limit_data[q] = init_data[q];
    end
    return_time.delete();
    return_queue.delete();
    return_data.delete();
    out_in_tlp = 1'b0;
    epoch++;
  endtask

  always @(posedge clk) begin
    cycle++;
    taken = '0;
    if (rst_n) begin
      monitor_link();
      monitor_output();
      monitor_drops();
      accept_inputs(flush || !dl_up || stall);
      model_flush();
      return_credits();
      if (!stall) check(!err_evt.unc[UNC_TX_STALL], "error event without a stall");
    end else begin
      // Outputs are registers, so they fall one cycle into the reset.
      if (!rst_prev) check(in_ready == '0 && !tx_valid, "ports quiet in reset");
      model_reset();
      reset_link();
    end
    drive_inputs();
    hard_prev <= rst_n && (flush || !dl_up);
    rst_prev  <= rst_n;
  end

  // PHASES
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(input int limit_cycles);
    int n;
    for (int q = 0; q < NUM_Q; q++) generate_on[q] = 1'b0;
    n = 0;
    while (n < limit_cycles) begin
      bit busy;
      @(posedge clk);
      busy = tx_valid || (peer_owed.size() != 0) || (link_held.size() != 0)
          || (link_walk.size() != 0);
      for (int q = 0; q < NUM_Q; q++) begin
        if (pending[q].size() != 0) busy = 1'b1;
        foreach (expected[q][i]) if (!expected[q][i].optional) busy = 1'b1;
      end
      if (!busy) break;
      n++;
    end
    for (int q = 0; q < NUM_Q; q++) begin
      int unsigned left;
      left = 0;
      foreach (expected[q][i]) if (!expected[q][i].optional) left++;
      check(left == 0 && pending[q].size() == 0, $sformatf(
            "queue %0d not drained: %0d left", q, left));
      expected[q].delete();
    end
    check(peer_owed.size() == 0 && link_held.size() == 0 && link_walk.size() == 0,
          $sformatf("%0d peer reads neither sent nor reported, %0d held by the link layer",
                    peer_owed.size(), link_held.size() + link_walk.size()));
    peer_owed.delete();
  endtask

  task automatic set_infinite(input bit on);
    for (int q = 0; q < NUM_Q; q++) begin
      infinite_hdr[q]  = on;
      infinite_data[q] = on;
    end
  endtask

  task automatic random_phase(input string name, input int n);
    int unsigned sent_before;
    sent_before = sent_count[0] + sent_count[1] + sent_count[2];
    for (int q = 0; q < NUM_Q; q++) generate_on[q] = 1'b1;
    wait_cycles(n);
    drain(20000);
    $display("%s: %0d TLPs sent (P %0d NP %0d CPL %0d), %0d dropped", name,
             sent_count[0] + sent_count[1] + sent_count[2] - sent_before, sent_count[0],
             sent_count[1], sent_count[2], dropped_count);
  endtask

  // Directed stream of one kind, always ready and infinite credits
  task automatic stream_phase(input string name, input int queue, input int unsigned len,
                              input int count, input int max_gaps);
    longint unsigned beats_before;
    tlp_c t;
    set_infinite(1);
    ready_pct = 100;
    in_pct[queue] = 100;
    for (int i = 0; i < count; i++) begin
      t = random_tlp(queue, new_id(queue), len, 0);
      if (queue == Q_P) begin
        t.hdr.dw0.typ = TYPE_MEM;
        t.hdr.dw0.fmt = FMT_4DW_DATA;
        t.hdr_4dw = 1'b1;
        t.payload.delete();
        for (int d = 0; d < len; d++) t.payload.push_back($urandom);
        t.hdr.dw0.length = LEN_W'(len);
      end else if (queue == Q_CPL) begin
        t.hdr.dw0.typ = TYPE_CPL;
        t.hdr.dw0.fmt = FMT_3DW_DATA;
        t.hdr.dw0.ro = 1'b0;
        t.hdr_4dw = 1'b0;
        t.ro = 1'b0;
        t.payload.delete();
        for (int d = 0; d < len; d++) t.payload.push_back($urandom);
        t.hdr.dw0.length = LEN_W'(len);
      end else begin
        t.hdr.dw0.typ = TYPE_MEM;
        t.hdr.dw0.fmt = FMT_3DW;
        t.hdr_4dw = 1'b0;
        t.payload.delete();
      end
      t.td = 1'b0;
      t.make_lines();
      pending[queue].push_back(t);
    end
    tlps_seen = 0;
    beats_before = beats_seen;
    drain(5000);
    begin
      longint unsigned cycles;
      longint unsigned beats;
      cycles = last_eop_cycle - first_sop_cycle + 1;
      beats  = beats_seen - beats_before;
      $display("%s: %0d TLPs, %0d beats in %0d cycles", name, tlps_seen, beats, cycles);
      check(tlps_seen == count, $sformatf("%s TLP count", name));
      check(cycles - beats <= 64'(max_gaps), $sformatf("%s idle cycles %0d", name, cycles - beats));
      if (queue == Q_P && len == 64) begin
        int unsigned per_tlp;
        per_tlp = (68 + BEAT_DWORDS - 1) / BEAT_DWORDS;
        check(beats == 64'(per_tlp * count), $sformatf("256-byte MemWr takes %0d beats", per_tlp));
      end
    end
    in_pct[queue] = 60;
  endtask

  // TLPs of mixed sizes queued while the MAC is stopped, with infinite
  // credits and every input kept busy. Once the MAC is ready it takes a beat
  // in every cycle from the first beat to the last. The TLPs are queued
  // first, because a NP or CPL TLP behind a P TLP still being received may
  // not go. Peer reads are left out, because they wait for room in the link
  // layer.
  task automatic mixed_stream_phase(input string name, input int count, input int queued_cycles,
                                    input int only_queue);
    longint unsigned beats_before;
    longint unsigned beats_expected;
    longint unsigned cycles;
    longint unsigned beats;
    int unsigned dws[$];
    tlp_c t;
    int q;
    int unsigned in_pct_before[NUM_Q];
    int unsigned tlp_beats;
    int unsigned one_beat_before;
    in_pct_before = in_pct;
    set_infinite(1);
    ready_pct = 0;
    beats_expected = 0;
    for (int i = 0; i < count; i++) begin
      q = (only_queue < 0) ? $urandom_range(NUM_Q - 1) : only_queue;
      t = random_tlp(q, new_id(q), (i % 4 == 0) ? 128 : 16, ro_pct);
      if (q == Q_NP) begin
        t.peer = 1'b0;
        t.td   = 1'b0;
        t.make_lines();
      end
      t.wire_dws(dws);
      tlp_beats = (dws.size() + BEAT_DWORDS - 1) / BEAT_DWORDS;
      beats_expected += 64'(tlp_beats);
      pending[q].push_back(t);
    end
    for (int i = 0; i < NUM_Q; i++) in_pct[i] = 100;
    tlps_seen = 0;
    beats_before = beats_seen;
    one_beat_before = one_beat_next;
    wait_cycles(queued_cycles);
    ready_pct = 100;
    drain(20000);
    cycles = last_eop_cycle - first_sop_cycle + 1;
    beats  = beats_seen - beats_before;
    $display("%s at %0d bits: %0d TLPs, %0d beats in %0d cycles, %0d one-beat TLPs followed at once",
             name, BEAT_W, tlps_seen, beats, cycles, one_beat_next - one_beat_before);
    check(tlps_seen == count, $sformatf("%s TLP count", name));
    check(beats == beats_expected, $sformatf("%s: %0d beats, expected %0d", name, beats,
                                             beats_expected));
    check(cycles == beats, $sformatf("%s: %0d idle cycles", name, cycles - beats));
    check(one_beat_next - one_beat_before >= 20, $sformatf("%s: too few one-beat TLPs back to back",
                                                           name));
    in_pct = in_pct_before;
    ready_pct = 70;
    // Credits still on their way back would reach the next phase.
    while (return_time.size() != 0) @(posedge clk);
  endtask

  // Stall of the NP head on frozen credits while P traffic flows
  task automatic stall_phase();
    tlp_c t;
    longint unsigned start;
    longint unsigned waited;
    int unsigned limit_us;
    int unsigned wait_max;
    int unsigned wait_low;
    int unsigned wait_high;
    limit_us = 6;
    set_infinite(1);
    infinite_hdr[Q_NP] = 1'b0;
    infinite_data[Q_NP] = 1'b0;
    credit_return_on = 1'b0;
    ready_pct = 100;
    stall_us = TIMER_US_W'(limit_us);
    limit_hdr[Q_NP] = used_hdr[Q_NP];
    wait_cycles(4);
    t = random_tlp(Q_NP, new_id(Q_NP), 1, 0);
    stall_forbidden_id = t.id;
    pending[Q_NP].push_back(t);
    generate_on[Q_P] = 1'b1;
    in_pct[Q_P] = 40;
    wait (line_index[Q_NP] == 0 && pending[Q_NP].size() == 0);
    start = cycle;
    stalls_seen = 0;
    wait_max = (limit_us + 4) * TICK_CYCLES;
    wait_low = limit_us * TICK_CYCLES;
    wait_high = (limit_us + 2) * TICK_CYCLES + 8;
    while (!stall && cycle - start < 64'(wait_max)) @(posedge clk);
    waited = cycle - start;
    check(stall, "stall timer did not expire");
    check(waited >= 64'(wait_low) && waited <= 64'(wait_high), $sformatf(
          "stall after %0d cycles, limit %0d us of %0d cycles", waited, limit_us, TICK_CYCLES));
    check(err_evt.unc[UNC_TX_STALL] && err_evt.hdr_valid && err_evt.hdr == t.hdr,
          "stall error event with the NP head header");
    @(posedge clk);
    check(!stall, "stall is a single pulse");
    check(u_dut.u_np_queue.o_head_valid == 1'b0, "NP queue flushed");
    generate_on[Q_P] = 1'b0;
    stall_us = '0;
    credit_return_on = 1'b1;
    set_infinite(1);
    drain(5000);
    $display("stall: expired after %0d cycles (%0d us limit, %0d cycles per us)", waited, limit_us,
             TICK_CYCLES);
  endtask

  // The MAC stops taking beats while P and NP traffic is queued
  task automatic mac_stall_phase();
    longint unsigned start;
    int unsigned limit_us;
    int unsigned stalls_before;
    limit_us = 4;
    set_infinite(1);
    ready_pct = 100;
    generate_on[Q_P] = 1'b1;
    generate_on[Q_NP] = 1'b1;
    wait_cycles(200);
    ready_pct = 0;
    stall_us = TIMER_US_W'(limit_us);
    stalls_before = stalls_seen;
    start = cycle;
    while (stalls_seen == stalls_before && cycle - start < 64'(40 * TICK_CYCLES)) @(posedge clk);
    check(stalls_seen != stalls_before, "stall timer did not expire with the MAC stopped");
    ready_pct = 100;
    stall_us  = '0;
    wait_cycles(50);
    drain(5000);
    $display("MAC stall: expired %0d cycles after the MAC stopped", cycle - start);
  endtask

  task automatic reset_phase(input int n);
    for (int q = 0; q < NUM_Q; q++) generate_on[q] = 1'b1;
    for (int i = 0; i < n; i++) begin
      wait_cycles($urandom_range(600, 100));
      rst_n <= 1'b0;
      wait_cycles($urandom_range(4, 1));
      rst_n <= 1'b1;
    end
    wait_cycles(200);
    drain(20000);
    $display("reset: %0d resets in traffic, %0d TLPs dropped so far", n, dropped_count);
  endtask

  task automatic flush_phase(input string name, input int n, input bit link_drop);
    for (int q = 0; q < NUM_Q; q++) generate_on[q] = 1'b1;
    for (int i = 0; i < n; i++) begin
      wait_cycles($urandom_range(400, 50));
      if (link_drop) dl_up <= 1'b0;
      else flush <= 1'b1;
      wait_cycles($urandom_range(6, 1));
      dl_up <= 1'b1;
      flush <= 1'b0;
    end
    wait_cycles(200);
    drain(20000);
    $display("%s: %0d flushes, %0d TLPs dropped so far", name, n, dropped_count);
  endtask

  // The link layer acknowledges nothing, so peer reads wait for its room,
  // and a link loss then reports every one it holds. No P TLPs are made, as a
  // read behind a P TLP that the full link layer cannot take would never
  // reach it.
  task automatic link_full_phase(input int n);
    int unsigned waits_before;
    int unsigned drops_before;
    waits_before = link_full_waits;
    drops_before = link_drops;
    for (int q = 0; q < NUM_Q; q++) generate_on[q] = (q != Q_P);
    set_infinite(1);
    for (int i = 0; i < n; i++) begin
      link_ack_pct = 0;
      wait_cycles(1500);
      check(link_held.size() == LINK_READS, $sformatf(
            "link layer holds %0d peer reads, not %0d", link_held.size(), LINK_READS));
      if (i % 2 == 0) begin
        dl_up <= 1'b0;
        wait_cycles($urandom_range(6, 1));
        dl_up <= 1'b1;
      end
      link_ack_pct = 20;
      wait_cycles(300);
    end
    drain(20000);
    $display("link layer full: %0d cycles of peer reads waiting for room, %0d reports of reads it held",
             link_full_waits - waits_before, link_drops - drops_before);
    check(link_full_waits - waits_before > 100, "peer reads never waited for the link layer");
    check(link_drops - drops_before >= LINK_READS, "held peer reads not reported at the link loss");
  endtask

  initial begin
    reset_credits();
    for (int q = 0; q < NUM_Q; q++) in_line[q] = '0;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);
    dl_up <= 1'b1;
    wait_cycles(2);

    random_phase("finite credits", 20000);

    set_infinite(1);
    random_phase("infinite credits", 10000);

    set_infinite(0);
    infinite_data[Q_CPL] = 1'b1;
    infinite_hdr[Q_CPL]  = 1'b1;
    random_phase("infinite completion credits", 10000);

    set_infinite(0);
    for (int q = 0; q < NUM_Q; q++) begin
      init_hdr[q]  = 64'($urandom_range(3, 1));
      init_data[q] = 64'($urandom_range(64, 32));
    end
    dl_up <= 1'b0;
    wait_cycles(3);
    dl_up <= 1'b1;
    return_delay = 200;
    random_phase("scarce credits", 20000);

    for (int q = 0; q < NUM_Q; q++) begin
      init_hdr[q]  = 127;
      init_data[q] = 2047;
    end
    return_delay = 40;
    dl_up <= 1'b0;
    wait_cycles(3);
    dl_up <= 1'b1;
    ready_pct = 95;
    max_dw = 16;
    random_phase("short TLPs", 10000);
    max_dw = 128;
    ready_pct = 70;

    flush_phase("flush", 30, 0);
    flush_phase("link down", 20, 1);
    link_full_phase(4);

    stream_phase("256-byte MemWr stream", Q_P, 64, 24, 0);
    stream_phase("MemRd stream", Q_NP, 0, 24, 23);
    stream_phase("512-byte MemWr stream", Q_P, 128, 12, 0);
    stream_phase("512-byte CplD stream", Q_CPL, 128, 12, 0);
    in_pct[Q_CPL] = 30;
    mixed_stream_phase("mixed stream", 400, 100, -1);
    mixed_stream_phase("mixed P stream", 300, 100, Q_P);
    mixed_stream_phase("mixed CPL stream", 300, 100, Q_CPL);

    stall_phase();
    stall_forbidden_id = 0;
    mac_stall_phase();
    reset_phase(10);

    // The stall left NP credits frozen, so the link retrains with new limits.
    set_infinite(0);
    dl_up <= 1'b0;
    wait_cycles(3);
    dl_up <= 1'b1;
    ready_pct = 60;
    random_phase("final random", 10000);

    $display("ordering: %0d NP or CPL TLPs waited for earlier P, %0d RO completions passed P",
             ordered_waits, ro_passed);
    check(ordered_waits > 100, "too few NP or CPL TLPs behind queued P TLPs");
    check(ro_passed > 10, "too few RO completions passing P TLPs");
    $display("forwarded digests: %0d", digests_seen);
    check(digests_seen > 100, "too few forwarded TLPs with a digest");
    check(stalls_seen >= 2, "stall timer not exercised");
    $display("peer reads: %0d acknowledged, %0d reported dropped, %0d of them after their grant",
             peer_sent, peer_drops, granted_drops);
    $display("peer reads handed to the link layer: %0d, %0d of them reported at a link loss",
             link_taken, link_drops);
    check(peer_drops > 50 && granted_drops > 5, "too few dropped peer reads reported");
    check(link_drops > 20, "too few peer reads reported by the link layer");
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_ord_tx failed");
    $finish;
  end

  tb_watchdog #(.LIMIT(2_000_000)) u_watchdog (.clk(clk));

endmodule
