// Receive buffer testbench: tdy_rxq alone, driven with check-stage beats and checked against a buffer model.
module tb_rxq #(
    parameter int unsigned BEAT_W = 512
);
  import tdy_pkg::*;

  // BUILD UNDER TEST
  // At 512 bits the credits are those of a x8 link, with P data and the
  // completion buffer moved so that the three regions fill the buffer
  // exactly. A spare line would have no owner in the specification.
  localparam bit WIDE = (BEAT_W == 512);
  localparam int LINES = WIDE ? 512 : 256;
  localparam int P_HDR = WIDE ? 42 : 22;
  localparam int P_DATA = WIDE ? 676 : 336;
  localparam int NP_HDR = WIDE ? 24 : 12;
  localparam int NP_DATA = WIDE ? 24 : 12;
  localparam int CPL_BUF = WIDE ? 131 : 64;
  localparam int NP_SLOTS = 4;
  localparam int STAMP_BITS = 16;
  localparam int BEAT_DWS = BEAT_W / 32;

  // Region sizes from the credits, as the specification gives them
  localparam int P_LINES = 2 * P_HDR + (P_DATA - 3 * P_HDR) / 4;
  localparam int NP_LINES = NP_HDR;
  localparam int CPL_LINES = 2 * CPL_BUF + NP_SLOTS + 1;

  // Lines that may have left the buffer ahead of the head outputs
  localparam int HEAD_SLACK = 6;
  // Cycles the read side may trail an ideal reader of one line per cycle
  localparam int READ_LAG = 10;
  // Cycles a credit may take from the TLP's last line out, or from its end
  // beat if dropped, to the return. Returns go out one header per cycle.
  localparam int RETURN_LAG = 32;
  localparam int DRAIN_LIMIT = 40000;

  typedef enum int {
    O_STORE,
    O_DROP,     // accepted by the link layer, not committed
    O_REJECT,   // rejected by the link layer
    O_OVF,      // no room, committed
    O_NOROOM,   // no room, not committed
    O_PARTIAL,  // cut by a link loss
    O_FENCED    // committed right behind an overflow at trigger severity
  } outcome_e;

  class Tlp;
    int id;
    int fc;
    bit [2:0] fmt;
    bit [4:0] typ;
    int len_dws;  // payload DWs, 0 without data
    bit td;
    bit ok;
    bit commit;
    bit ep;
    tdy_route_e route;
    int res_lines;  // lines given in the descriptor
    int lines;  // lines the beats fill
    int total_dws;
    logic [31:0] dws[$];  // token to LCRC, first byte in bits [7:0]
    tdy_tlp_hdr_t hdr;
    int credits;
    outcome_e outcome;
    bit old;  // committed on a link that was lost since
    bit freed;  // erased at a link loss, its lines given back in the model
    int epoch;
    int stamp;
    int out_lines;
  endclass

  // CLOCK AND STIMULUS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dl_up = 1'b0;
  logic beat_valid = 1'b0;
  tdy_rx_beat_t beat = '0;
  tdy_rx_desc_t desc = '0;
  logic commit = 1'b0;
  logic ovf_trigger_en = 1'b0;
  logic ready[3];
  longint cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  tb_watchdog #(.LIMIT(4000000)) u_watchdog (.clk(clk));

  // DUT
  logic ovf_fence;
  tdy_fc_return_t fc_return;
  logic head_valid[3];
  tdy_rx_line_t head[3];
  logic [STAMP_BITS-1:0] np_stamp, cpl_stamp;
  logic np_retired, np_issued, cpl_retired, cpl_issued;
  logic [STAMP_BITS-1:0] retire_seq = '0;
  logic [STAMP_BITS-1:0] issue_seq = '0;
  logic cpl_in_valid;
  tdy_route_e cpl_in_route;
  logic cpl_left_valid;
  tdy_rx_desc_t cpl_left;
  logic cpl_old;
  tdy_err_evt_t err_evt;

  tdy_rxq #(
      .BEAT_W        (BEAT_W),
      .LINES         (LINES),
      .ADV_P_HDR     (P_HDR),
      .ADV_P_DATA    (P_DATA),
      .ADV_NP_HDR    (NP_HDR),
      .ADV_NP_DATA   (NP_DATA),
      .ADV_CPL_HDR   (0),
      .ADV_CPL_DATA  (0),
      .CPL_BUF_LINES (CPL_BUF),
      .NP_WRITE_SLOTS(NP_SLOTS),
      .STAMP_W       (STAMP_BITS)
  ) u_rxq (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dl_up         (dl_up),
      .i_beat_valid    (beat_valid),
      .i_beat          (beat),
      .i_desc          (desc),
      .i_commit        (commit),
      .i_ovf_trigger_en(ovf_trigger_en),
      .o_ovf_fence     (ovf_fence),
      .o_fc_return     (fc_return),
      .o_p_valid       (head_valid[0]),
      .o_p             (head[0]),
      .i_p_ready       (ready[0]),
      .o_np_valid      (head_valid[1]),
      .o_np            (head[1]),
      .o_np_stamp      (np_stamp),
      .o_np_retired    (np_retired),
      .o_np_issued     (np_issued),
      .i_np_ready      (ready[1]),
      .o_cpl_valid     (head_valid[2]),
      .o_cpl           (head[2]),
      .o_cpl_stamp     (cpl_stamp),
      .o_cpl_retired   (cpl_retired),
      .o_cpl_issued    (cpl_issued),
      .i_cpl_ready     (ready[2]),
      .i_retire_seq    (retire_seq),
      .i_issue_seq     (issue_seq),
      .o_cpl_in_valid  (cpl_in_valid),
      .o_cpl_in_route  (cpl_in_route),
      .o_cpl_left_valid(cpl_left_valid),
      .o_cpl_left      (cpl_left),
      .o_cpl_old       (cpl_old),
      .o_err_evt       (err_evt)
  );

  // CHECK BOOKKEEPING
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned test_errors = 0;
  string test_name = "";

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      test_errors++;
      if (test_errors < 20) $display("ERROR %s cycle %0d: %s", test_name, cycle, what);
    end
  endfunction

  // MODEL STATE
  Tlp out_q[3][$];  // stored TLPs in region order
  Tlp ovf_q[$];  // overflows still to be reported
  Tlp cpl_left_q[$];
  Tlp cpl_in_q[$];
  int region_lines[3];
  int free_lines[3];  // lines free once every output TLP has left
  int epoch;
  longint drop_hdr[3];  // returns due at the end beat, this link
  longint drop_data[3];
  longint maybe_hdr[3];  // returns that the specification leaves open
  longint maybe_data[3];
  longint left_hdr[3];  // stored TLPs of this link fully output
  longint left_data[3];
  longint got_hdr[3];
  longint got_data[3];
  longint consumed_hdr[3];
  longint consumed_data[3];
  longint adv_hdr[3];
  longint adv_data[3];
  int p_committed;  // posted TLPs committed, for the stamps
  int p_sop_seen;
  int p_eop_seen;
  int exp_ovf_fence;
  int got_ovf_fence;
  bit link_lost;  // stamps and completion reports are not modelled after a loss
  int survivor_lines[3];
  int next_id = 1;
  bit verbose = $test$plusargs("verbose");

  // TLP BUILDER
  function automatic void push_dw(Tlp t, input logic [31:0] spec_dw);
    t.dws.push_back(tdy_dw_swap(spec_dw));
  endfunction

  // Builds the wire image; fc and type fields, len_dws and td must be set
  function automatic void build(Tlp t);
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic [31:0] hdr_dw[4];
    int hdr_dws;
    logic [9:0] len_field;
    t.id = next_id++;
    hdr_dws = t.fmt[0] ? 4 : 3;
    len_field = 10'(t.len_dws);
    if (t.len_dws == 0) len_field = 10'(1 + $urandom_range(0, 30));  // read length or reserved
    dw0 = {t.fmt, t.typ, 1'b0, 3'b000, 1'b0, 1'b0, 2'b00, t.td, t.ep, 1'b0, 1'b0, 2'b00, len_field};
    dw1 = {16'h0100, 8'(t.id), 8'hFF};
    t.dws.delete();
    t.dws.push_back(32'h0);  // token, filled in below
    push_dw(t, dw0);
    push_dw(t, dw1);
    push_dw(t, {t.id[15:0], 16'hA5A4});
    if (hdr_dws == 4) push_dw(t, 32'h1000_0000 | 32'(t.id) << 6);
    for (int k = 0; k < t.len_dws; k++) push_dw(t, $urandom());
    if (t.td) push_dw(t, $urandom());
    push_dw(t, $urandom());  // LCRC
    t.total_dws = t.dws.size();
    t.dws[0] = {t.id[7:0], 4'h0, t.id[11:8], 1'b0, 7'(t.total_dws >> 4), 4'(t.total_dws), 4'hF};
    t.lines = (t.total_dws + 15) / 16;
    t.res_lines = t.lines;
    for (int k = 0; k < 4; k++) hdr_dw[k] = (k + 1 < t.total_dws) ? tdy_dw_swap(t.dws[k+1]) : '0;
    t.hdr = {hdr_dw[0], hdr_dw[1], hdr_dw[2], hdr_dw[3]};
    t.credits = (t.fc != int'(FC_CPL) && t.fmt[1]) ? (t.len_dws + 3) / 4 : 0;
  endfunction

  function automatic Tlp new_tlp(input int fc, input int len_dws);
    Tlp t = new();
    t.fc = fc;
    t.ok = 1'b1;
    t.commit = 1'b1;
    t.td = $urandom_range(0, 3) == 0;
    t.ep = 1'b0;
    t.len_dws = len_dws;
    case (fc)
      FC_P: begin
        t.fmt = (len_dws == 0) ? 3'b001 : ($urandom_range(0, 1) ? 3'b011 : 3'b010);
        t.typ = (len_dws == 0) ? 5'b10100 : 5'b00000;
        t.route = (len_dws == 0) ? ROUTE_LOCAL_MSG
                : tdy_route_e'($urandom_range(0, 3) == 0 ? ROUTE_PEER1 : ROUTE_HOST_WRITE);
        t.ep = (len_dws != 0) && $urandom_range(0, 7) == 0;
      end
      FC_NP: begin
        if (len_dws == 0) begin
          t.fmt = $urandom_range(0, 1) ? 3'b001 : 3'b000;
          t.typ = 5'b00000;
        end else if (len_dws == 1) begin
          t.fmt = 3'b010;
          t.typ = 5'b00100;
        end else begin
          t.fmt = 3'b011;
          t.typ = 5'b01110;
        end
        t.route = tdy_route_e'($urandom_range(0, 3) == 0 ? ROUTE_UR : ROUTE_HOST_READ);
      end
      default: begin
        t.fmt = (len_dws == 0) ? 3'b000 : 3'b010;
        t.typ = 5'b01010;
        t.route = tdy_route_e'($urandom_range(0, 3) == 0 ? ROUTE_PEER2 : ROUTE_CPL);
        t.ep = (len_dws != 0) && $urandom_range(0, 7) == 0;
      end
    endcase
    build(t);
    return t;
  endfunction

  // Payload DWs that make a 4DW MWr with digest fill exactly this many lines
  function automatic Tlp posted_lines(input int lines);
    Tlp t;
    if (lines == 1) begin
      t = new_tlp(int'(FC_P), 0);
    end else begin
      t = new_tlp(int'(FC_P), 0);
      t.fmt = 3'b011;
      t.typ = 5'b00000;
      t.td = 1'b1;
      t.len_dws = 16 * lines - 20;
      t.route = ROUTE_HOST_WRITE;
      build(t);
    end
    return t;
  endfunction

  // Random size from one line to 4 KB
  function automatic int random_len(input int fc);
    int pick = $urandom_range(0, 99);
    if (fc == FC_NP) return (pick < 60) ? 0 : ((pick < 80) ? 1 : 2 * $urandom_range(1, 4));
    if (pick < 35) return 0;
    if (pick < 50) return $urandom_range(1, 8);
    if (pick < 75) return $urandom_range(9, 120);
    if (pick < 92) return $urandom_range(121, 256);
    return $urandom_range(257, 1024);
  endfunction

  function automatic Tlp random_tlp();
    int pick = $urandom_range(0, 99);
    int fc = (pick < 50) ? FC_P : ((pick < 70) ? FC_NP : FC_CPL);
    return new_tlp(fc, random_len(fc));
  endfunction

  // MODEL OF THE REGIONS
  // Lines the model cannot yet call free, because they may still sit in the
  // read pipeline: counted from the front of the region's queue.
  function automatic int window_lines(input int fc, input bit count_credits, input bit data);
    int room = HEAD_SLACK;
    int total = 0;
    foreach (out_q[fc][n]) begin
      Tlp t = out_q[fc][n];
      int rest = t.lines - t.out_lines;
      // TLPs of a lost link return nothing and may vanish, so they take no
      // room here. The monitor moves to the new link after the returns of
      // the cycle in which the link fell.
      if (count_credits) begin
        if (t.epoch != epoch) continue;
      end else if (t.old) begin
        if (!t.freed) total += t.lines;
        continue;
      end
      if (rest > room) break;
      room -= rest;
      if (!count_credits) total += t.lines;
      else total += data ? t.credits : 1;
    end
    return total;
  endfunction

  function automatic bit fits(Tlp t, output bit sure);
    int lo = free_lines[t.fc];
    int hi = lo + window_lines(t.fc, 1'b0, 1'b0);
    sure = (t.res_lines <= lo) || (t.res_lines > hi);
    return t.res_lines <= lo;
  endfunction

  function automatic bit has_credit(Tlp t);
    if (t.fc == FC_CPL) return 1'b1;
    return consumed_hdr[t.fc] + 1 <= adv_hdr[t.fc] + got_hdr[t.fc]
        && consumed_data[t.fc] + t.credits <= adv_data[t.fc] + got_data[t.fc];
  endfunction

  // DRIVER
  bit avail_pulse;  // a stored TLP committed in this cycle
  int avail_lines_add;
  bit line_write;  // a line written in this cycle (two-beat lines)
  int unsigned sent_beats;
  longint first_beat_cycle;
  longint last_beat_cycle;
  int gap_pct;
  longint ovf_fence_cycle;  // end beat of the last overflow at trigger severity

  function automatic tdy_rx_beat_t make_beat(Tlp t, input int b, input int beats);
    tdy_rx_beat_t x;
    x.sop = (b == 0);
    x.eop = (b == beats - 1);
    x.ok = x.eop ? t.ok : 1'b0;
    x.end_dw = x.eop ? LINK_END_W'((t.total_dws - 1) % BEAT_DWS) : LINK_END_W'(BEAT_DWS - 1);
    for (int k = 0; k < LINK_DWORDS; k++) begin
      int n = b * BEAT_DWS + k;
      x.data[32*k+:32] = (k < BEAT_DWS && n < t.total_dws) ? t.dws[n] : $urandom();
    end
    return x;
  endfunction

  // Drives one TLP from the next negedge. drop_at cuts the link after that
  // many beats for down cycles.
  task automatic send(Tlp t, input int drop_at = -1, input int down = 0);
    int beats;
    bit sure;
    bit room;
    tdy_rx_desc_t final_desc;
    beats = (t.total_dws + BEAT_DWS - 1) / BEAT_DWS;
    t.epoch = epoch;
    if (!t.ok) t.commit = 1'b0;  // the check stage commits only accepted TLPs
    // A TLP within the credits always has room, because the regions are
    // the worst case of the credits.
    if (t.fc != int'(FC_CPL) && has_credit(t)) begin
      room = 1'b1;
    end else begin
      room = fits(t, sure);
      if (t.ok && drop_at < 0)
        check(sure, $sformatf("stimulus: room of tlp %0d is not known", t.id));
    end
    if (room) free_lines[t.fc] -= t.res_lines;
    if (t.ok) begin
      consumed_hdr[t.fc]++;
      consumed_data[t.fc] += t.credits;
    end
    final_desc = '0;
    final_desc.fc_type = tdy_fc_type_e'(t.fc);
    final_desc.route = t.route;
    final_desc.poisoned = t.ep;
    final_desc.lines = 8'(t.res_lines);
    final_desc.hdr = t.hdr;
    for (int b = 0; b < beats; b++) begin
      while (gap_pct != 0 && b != 0 && $urandom_range(0, 99) < gap_pct) begin
        @(negedge clk);
        beat_valid = 1'b0;
        commit = 1'b0;
        beat = make_beat(t, 1, 3);
        beat.sop = 1'b0;
        beat.eop = 1'b0;
      end
      @(negedge clk);
      if (b == drop_at) begin
        t.outcome = O_PARTIAL;
        if (room) free_lines[t.fc] += t.res_lines;
        if (t.ok) begin
          consumed_hdr[t.fc]--;
          consumed_data[t.fc] -= t.credits;
        end
        link_down(down);
        return;
      end
      beat_valid = 1'b1;
      beat = make_beat(t, b, beats);
      desc = final_desc;
      if (b != beats - 1) begin
        // route and poisoned are final only on the end beat
        desc.route = tdy_route_e'($urandom_range(0, 15));
        desc.poisoned = 1'($urandom());
      end
      commit = (b == beats - 1) ? t.commit : 1'b0;
      sent_beats++;
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      line_write = (BEAT_W == 512) || (b % 2 == 1) || (b == beats - 1);
      if (b == beats - 1) end_beat(t, room);
    end
  endtask

  // Outcome at the end beat, in the cycle the DUT sees it
  function automatic void end_beat(Tlp t, input bit room);
    if (!t.ok) begin
      t.outcome = O_REJECT;
    end else if (!room) begin
      t.outcome = t.commit ? O_OVF : O_NOROOM;
    end else if (t.commit && cycle == ovf_fence_cycle + 1) begin
      t.outcome = O_FENCED;
    end else begin
      t.outcome = t.commit ? O_STORE : O_DROP;
    end
    if (room && t.outcome != O_STORE) free_lines[t.fc] += t.res_lines;
    case (t.outcome)
      O_STORE: begin
        if (t.fc == FC_P) t.stamp = -1;
        else t.stamp = p_committed;
        if (t.fc == FC_P) p_committed++;
        t.out_lines = 0;
        out_q[t.fc].push_back(t);
        if (t.fc == FC_CPL) begin
          cpl_in_q.push_back(t);
          cpl_left_q.push_back(t);
        end
        avail_pulse = 1'b1;
        avail_lines_add = t.lines;
      end
      O_DROP, O_NOROOM: begin
        drop_hdr[t.fc] += (t.fc == FC_CPL) ? 0 : 1;
        drop_data[t.fc] += t.credits;
      end
      O_OVF: begin
        ovf_q.push_back(t);
        if (ovf_trigger_en) exp_ovf_fence++;
      end
      O_FENCED: begin
        maybe_hdr[t.fc] += (t.fc == FC_CPL) ? 0 : 1;
        maybe_data[t.fc] += t.credits;
      end
      default: ;
    endcase
    if (t.outcome == O_OVF && ovf_trigger_en) ovf_fence_cycle = cycle;
    if (verbose)
      $display("  cycle %0d tlp %0d type %0d lines %0d reserved %0d ok %0d commit %0d: %s, %0d free",
               cycle, t.id, t.fc, t.lines, t.res_lines, t.ok, t.commit, t.outcome.name(),
               free_lines[t.fc]);
  endfunction

  task automatic idle(input int cycles);
    for (int k = 0; k < cycles; k++) begin
      @(negedge clk);
      beat_valid = 1'b0;
      commit = 1'b0;
      beat.sop = 1'b0;
      beat.eop = 1'b0;
    end
  endtask

  // Link loss: every stored TLP becomes old, the returns of this link end
  task automatic link_down(input int down);
    beat_valid = 1'b0;
    commit = 1'b0;
    dl_up = 1'b0;
    link_lost = 1'b1;
    if (verbose) begin
      $display("  cycle %0d link down for %0d cycles", cycle, down);
      for (int r = 0; r < 3; r++) begin
        string line = "";
        foreach (out_q[r][n])
          line = {line, $sformatf(" %0d:%0d/%0d%s", out_q[r][n].id, out_q[r][n].out_lines,
                                  out_q[r][n].lines, out_q[r][n].old ? "o" : "")};
        $display("    region %0d:%s", r, line);
      end
    end
    // Only TLPs that had started to be read survive: in the model, every
    // TLP behind the read window is erased at once.
    for (int r = 0; r < 3; r++) begin
      int ahead = 0;
      foreach (out_q[r][n]) begin
        Tlp t = out_q[r][n];
        if (!t.old && ahead > HEAD_SLACK) begin
          t.freed = 1'b1;
          free_lines[r] += t.lines;
        end
        if (!t.old && t != cur[r]) ahead += t.lines;
        t.old = 1'b1;
      end
      survivor_lines[r] = 0;
    end
    for (int k = 0; k < down; k++) @(negedge clk);
    dl_up = 1'b1;
  endtask

  // MONITORS
  Tlp cur[3];
  int cur_line[3];
  tdy_rx_line_t last_line[3];
  logic last_stall[3];
  bit dl_up_prev;
  longint served_hist[READ_LAG+1];
  longint avail_total;
  longint out_total;
  longint served;
  bit tput_on;
  int tput_errors;
  longint due_hdr_hist[RETURN_LAG+1][2];
  longint due_data_hist[RETURN_LAG+1][2];
  int late_errors;

  // Erased TLPs of a lost link never come out, and the ones that come out
  // are a prefix of each region's queue.
  function automatic void purge_old(input int r, input bit to_header = 1'b0,
                                   input tdy_tlp_hdr_t hdr = '0);
    bit found = 1'b0;
    foreach (out_q[r][n]) begin
      if (!out_q[r][n].old) break;
      if (out_q[r][n].hdr == hdr) found = 1'b1;
    end
    while (out_q[r].size() != 0 && out_q[r][0].old && !(to_header && found
                                                          && out_q[r][0].hdr == hdr)) begin
      if (!out_q[r][0].freed) free_lines[r] += out_q[r][0].lines;
      void'(out_q[r].pop_front());
    end
  endfunction

  function automatic void line_in(input int r, input tdy_rx_line_t l);
    Tlp t;
    if (l.sop) begin
      check(cur[r] == null, $sformatf("head %0d: start line inside a TLP", r));
      if (out_q[r].size() != 0 && out_q[r][0].old && out_q[r][0].hdr != l.desc.hdr)
        purge_old(r, 1'b1, l.desc.hdr);
      if (out_q[r].size() == 0) begin
        check(1'b0, $sformatf("head %0d: TLP with header %h not expected", r, l.desc.hdr));
        return;
      end
      t = out_q[r][0];
      cur[r] = t;
      cur_line[r] = 0;
      if (t.old)
        check(!t.freed, $sformatf(
              "head %0d: tlp %0d of the lost link read out, with %0d lines ahead of it", r, t.id,
              survivor_lines[r]));
      if (!link_lost && r == FC_NP)
        check(np_stamp == STAMP_BITS'(t.stamp), $sformatf(
              "tlp %0d: NP stamp %0d, expected %0d", t.id, np_stamp, t.stamp));
      if (!link_lost && r == FC_CPL)
        check(cpl_stamp == STAMP_BITS'(t.stamp), $sformatf(
              "tlp %0d: CPL stamp %0d, expected %0d", t.id, cpl_stamp, t.stamp));
    end
    t = cur[r];
    if (t == null) begin
      check(1'b0, $sformatf("head %0d: line outside a TLP", r));
      return;
    end
    for (int k = 0; k < LINE_DWORDS; k++) begin
      int n = 16 * cur_line[r] + k;
      if (n < t.total_dws)
        check(l.data[32*k+:32] == t.dws[n], $sformatf(
              "tlp %0d line %0d DW %0d: %h, expected %h", t.id, cur_line[r], k, l.data[32*k+:32],
              t.dws[n]));
    end
    check(l.eop == (cur_line[r] == t.lines - 1), $sformatf(
          "tlp %0d line %0d of %0d: eop %0d", t.id, cur_line[r], t.lines, l.eop));
    check(l.desc.fc_type == tdy_fc_type_e'(t.fc) && l.desc.route == t.route
          && l.desc.poisoned == t.ep && 32'(l.desc.lines) == t.lines && l.desc.hdr == t.hdr,
          $sformatf("tlp %0d line %0d: descriptor %p", t.id, cur_line[r], l.desc));
    cur_line[r]++;
    t.out_lines = cur_line[r];
    if (verbose && l.eop) $display("  cycle %0d head %0d tlp %0d out%s", cycle, r, t.id, t.old ? ", old" : "");
    if (l.eop || cur_line[r] == t.lines) begin
      void'(out_q[r].pop_front());
      if (!t.freed) free_lines[r] += t.lines;
      if (!t.old && t.epoch == epoch) begin
        left_hdr[r] += (r == FC_CPL) ? 0 : 1;
        left_data[r] += t.credits;
      end
      cur[r] = null;
    end
  endfunction

  function automatic void credit_in(input tdy_fc_return_t f);
    int r = int'(f.fc_type);
    if (r > 2) begin
      check(1'b0, $sformatf("credit return of type %0d", r));
      return;
    end
    got_hdr[r]++;
    got_data[r] += f.data_credits;
    if (verbose) $display("  cycle %0d return type %0d data %0d", cycle, r, f.data_credits);
    check(r != int'(FC_CPL), "credit returned for the infinite CPL type");
    check(got_hdr[r] <= left_hdr[r] + drop_hdr[r] + maybe_hdr[r] + window_lines(r, 1'b1, 1'b0),
          $sformatf("type %0d: %0d header credits returned, at most %0d had left", r, got_hdr[r],
                    left_hdr[r] + drop_hdr[r] + maybe_hdr[r] + window_lines(r, 1'b1, 1'b0)));
    check(got_data[r] <= left_data[r] + drop_data[r] + maybe_data[r] + window_lines(r, 1'b1, 1'b1),
          $sformatf("type %0d: %0d data credits returned, at most %0d had left", r, got_data[r],
                    left_data[r] + drop_data[r] + maybe_data[r] + window_lines(r, 1'b1, 1'b1)));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dl_up_prev <= 1'b0;
      issue_seq  <= '0;
      retire_seq <= '0;
    end else begin
      // Returns of the old link end with it; the output is registered, so
      // the first cycle of a loss may still carry one.
      if (fc_return.valid) begin
        check(dl_up_prev, "credit returned while the link was down");
        if (dl_up_prev) credit_in(fc_return);
      end
      if (dl_up_prev && !dl_up) begin
        epoch++;
        for (int r = 0; r < 3; r++) begin
          drop_hdr[r] = 0;
          drop_data[r] = 0;
          maybe_hdr[r] = 0;
          maybe_data[r] = 0;
          left_hdr[r] = 0;
          left_data[r] = 0;
          got_hdr[r] = 0;
          got_data[r] = 0;
          consumed_hdr[r] = 0;
          consumed_data[r] = 0;
        end
      end
      dl_up_prev <= dl_up;
      if (dl_up_prev && !dl_up) begin
        for (int k = 0; k <= RETURN_LAG; k++) begin
          due_hdr_hist[k] = '{0, 0};
          due_data_hist[k] = '{0, 0};
        end
      end

      for (int r = 0; r < 3; r++) begin
        if (last_stall[r])
          check(head_valid[r] && head[r] == last_line[r], $sformatf(
                "head %0d: line changed while not taken", r));
        if (head_valid[r] && ready[r]) begin
          line_in(r, head[r]);
          out_total++;
          if (r == int'(FC_P) && head[r].sop) p_sop_seen++;
          if (r == int'(FC_P) && head[r].eop) p_eop_seen++;
        end
        last_stall[r] <= head_valid[r] && !ready[r];
        last_line[r]  <= head[r];
      end
      // Credits due long enough ago have been returned
      for (int k = RETURN_LAG; k > 0; k--) begin
        due_hdr_hist[k]  = due_hdr_hist[k-1];
        due_data_hist[k] = due_data_hist[k-1];
      end
      for (int r = 0; r < 2; r++) begin
        due_hdr_hist[0][r]  = left_hdr[r] + drop_hdr[r];
        due_data_hist[0][r] = left_data[r] + drop_data[r];
        if ((got_hdr[r] < due_hdr_hist[RETURN_LAG][r] || got_data[r] < due_data_hist[RETURN_LAG][r])
            && late_errors < 4) begin
          late_errors++;
          check(1'b0, $sformatf(
                "type %0d: %0d/%0d credits returned, %0d/%0d were due %0d cycles ago", r,
                got_hdr[r], got_data[r], due_hdr_hist[RETURN_LAG][r],
                due_data_hist[RETURN_LAG][r], RETURN_LAG));
        end
      end
      issue_seq  <= STAMP_BITS'(p_sop_seen);
      retire_seq <= STAMP_BITS'(p_eop_seen);

      if (err_evt.unc != '0 || err_evt.hdr_valid) begin
        if (verbose) $display("  cycle %0d error %h header %h", cycle, err_evt.unc, err_evt.hdr);
        if (ovf_q.size() == 0) begin
          check(1'b0, $sformatf("error %h with header %h not expected", err_evt.unc, err_evt.hdr));
        end else begin
          check(err_evt.unc == (32'd1 << UNC_RX_OVERFLOW) && err_evt.hdr_valid
                && err_evt.hdr == ovf_q[0].hdr, $sformatf(
                "overflow of tlp %0d: error %h header %h", ovf_q[0].id, err_evt.unc, err_evt.hdr));
          void'(ovf_q.pop_front());
        end
      end
      if (ovf_fence) got_ovf_fence++;

      if (cpl_in_valid && !link_lost) begin
        if (cpl_in_q.size() == 0) begin
          check(1'b0, "completion reported in that was not stored");
        end else begin
          check(cpl_in_route == cpl_in_q[0].route, $sformatf(
                "completion in with route %s, expected %s of tlp %0d", cpl_in_route.name(),
                cpl_in_q[0].route.name(), cpl_in_q[0].id));
          void'(cpl_in_q.pop_front());
        end
      end
      if (cpl_left_valid && !link_lost) begin
        if (cpl_left_q.size() == 0) begin
          check(1'b0, "completion left that was not stored");
        end else begin
          check(cpl_left.hdr == cpl_left_q[0].hdr, $sformatf(
                "completion left with header %h, expected tlp %0d", cpl_left.hdr,
                cpl_left_q[0].id));
          void'(cpl_left_q.pop_front());
        end
      end

      // An ideal reader takes one line per cycle (at 256, each cycle without
      // a line write) from the lines committed so far.
      avail_total += avail_pulse ? avail_lines_add : 0;
      avail_pulse = 1'b0;
      served = (avail_total < served + ((WIDE || !line_write) ? 1 : 0)) ? avail_total
             : served + ((WIDE || !line_write) ? 1 : 0);
      line_write = 1'b0;
      for (int k = READ_LAG; k > 0; k--) served_hist[k] = served_hist[k-1];
      served_hist[0] = served;
      if (tput_on && out_total < served_hist[READ_LAG]) begin
        tput_errors++;
        if (tput_errors < 4)
          check(1'b0, $sformatf("read side %0d lines out, an ideal reader %0d lines %0d cycles ago",
                                out_total, served_hist[READ_LAG], READ_LAG));
      end
    end
  end

  // Heads: ready_pct per head, 100 always ready, 0 held
  int ready_pct[3];
  always @(negedge clk) begin
    for (int r = 0; r < 3; r++) ready[r] = ($urandom_range(0, 99) < ready_pct[r]);
  end

  task automatic set_ready(input int pct);
    for (int r = 0; r < 3; r++) ready_pct[r] = pct;
    idle(1);
  endtask

  // TEST CONTROL
  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    dl_up = 1'b0;
    beat_valid = 1'b0;
    commit = 1'b0;
    ovf_trigger_en = 1'b0;
    repeat (4) @(negedge clk);
    for (int r = 0; r < 3; r++) begin
      out_q[r].delete();
      free_lines[r] = region_lines[r];
      drop_hdr[r] = 0;
      drop_data[r] = 0;
      maybe_hdr[r] = 0;
      maybe_data[r] = 0;
      left_hdr[r] = 0;
      left_data[r] = 0;
      got_hdr[r] = 0;
      got_data[r] = 0;
      consumed_hdr[r] = 0;
      consumed_data[r] = 0;
      cur[r] = null;
      last_stall[r] = 1'b0;
      survivor_lines[r] = 0;
    end
    ovf_q.delete();
    cpl_left_q.delete();
    p_committed = 0;
    p_sop_seen = 0;
    p_eop_seen = 0;
    exp_ovf_fence = 0;
    got_ovf_fence = 0;
    cpl_in_q.delete();
    ovf_fence_cycle = -10;
    first_beat_cycle = -1;
    link_lost = 1'b0;
    avail_total = 0;
    out_total = 0;
    served = 0;
    foreach (served_hist[k]) served_hist[k] = 0;
    tput_on = 1'b0;
    tput_errors = 0;
    late_errors = 0;
    for (int k = 0; k <= RETURN_LAG; k++) begin
      due_hdr_hist[k] = '{0, 0};
      due_data_hist[k] = '{0, 0};
    end
    gap_pct = 0;
    rst_n = 1'b1;
    @(negedge clk);
    dl_up = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  function automatic bit drained();
    for (int r = 0; r < 3; r++) begin
      foreach (out_q[r][n]) if (!out_q[r][n].old) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic finish_test();
    int waited = 0;
    set_ready(100);
    idle(20);
    while (!drained() && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    idle(40);
    for (int r = 0; r < 3; r++) begin
      purge_old(r);
      check(out_q[r].size() == 0, $sformatf("%0d TLPs never came out of head %0d", out_q[r].size(),
                                            r));
      check(cur[r] == null, $sformatf("head %0d stopped inside a TLP", r));
      check(free_lines[r] == region_lines[r], $sformatf(
            "model: region %0d has %0d of %0d lines free", r, free_lines[r], region_lines[r]));
    end
    check(ovf_q.size() == 0, $sformatf("%0d overflows not reported", ovf_q.size()));
    for (int r = 0; r < 2; r++) begin
      check(got_hdr[r] >= left_hdr[r] + drop_hdr[r] && got_hdr[r] <= left_hdr[r] + drop_hdr[r]
            + maybe_hdr[r] && got_data[r] >= left_data[r] + drop_data[r]
            && got_data[r] <= left_data[r] + drop_data[r] + maybe_data[r], $sformatf(
            "type %0d: %0d/%0d credits returned, expected %0d/%0d (+%0d/%0d open)", r, got_hdr[r],
            got_data[r], left_hdr[r] + drop_hdr[r], left_data[r] + drop_data[r], maybe_hdr[r],
            maybe_data[r]));
    end
    check(got_ovf_fence == exp_ovf_fence, $sformatf(
          "%0d overflow fence pulses, expected %0d", got_ovf_fence, exp_ovf_fence));
    if (!link_lost) begin
      check(cpl_in_q.size() == 0, $sformatf(
            "%0d completions never reported in", cpl_in_q.size()));
      check(cpl_left_q.size() == 0, $sformatf(
            "%0d completions never reported as left", cpl_left_q.size()));
    end
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, test_errors);
    end
    test_errors = 0;
  endtask

  // +test=NAME runs one test task (test_NAME) alone
  function automatic bit want(input string name);
    string only;
    if (!$value$plusargs("test=%s", only)) return 1'b1;
    return only == name;
  endfunction

  task automatic start_test(input string name);
    test_name = $sformatf("%0d/%s", BEAT_W, name);
    reset_dut();
  endtask

  // TESTS
  // Back-to-back TLPs within the credits, every head always ready
  task automatic test_stream(input string name, input int count, input bit short_only);
    int stalls = 0;
    int unsigned beats_at_start;
    longint beats;
    start_test(name);
    set_ready(100);
    tput_on = 1'b1;
    beats_at_start = sent_beats;
    first_beat_cycle = -1;
    for (int n = 0; n < count; n++) begin
      Tlp t;
      if (short_only) begin
        int pick = $urandom_range(0, 2);
        t = new_tlp(pick, (pick == FC_NP) ? 0 : $urandom_range(0, 2));
      end else begin
        t = random_tlp();
      end
      while (!has_credit(t)) begin
        idle(1);
        stalls++;
      end
      send(t);
    end
    beats = longint'(sent_beats - beats_at_start);
    // The sender waits only for credits. At 512 bits a run of 4 KB posted
    // writes can outrun the P data credits, and at 256 bits one-beat TLPs
    // write every cycle so reads wait (design review R11).
    if (short_only && WIDE) check(stalls == 0, $sformatf("sender waited %0d cycles for credits", stalls));
    check(last_beat_cycle - first_beat_cycle + 1 == beats + stalls, $sformatf(
          "%0d beats and %0d waits took %0d cycles", beats, stalls,
          last_beat_cycle - first_beat_cycle + 1));
    idle(1);
    while (!drained() && cycle - first_beat_cycle < 4 * beats + 1000) idle(1);
    $display("  %s: %0d beats in %0d cycles (%0d waiting for credits), %0d lines out by %0d cycles later",
             test_name, beats, last_beat_cycle - first_beat_cycle + 1, stalls, out_total,
             cycle - last_beat_cycle);
    check(out_total == avail_total, $sformatf("%0d of %0d lines out", out_total, avail_total));
    tput_on = 1'b0;
    finish_test();
  endtask

  // Posted worst case of the credits: one header credit per TLP and the
  // data credits spread so that every TLP takes its most lines. The first
  // TLP is the largest, so a held head frees no line.
  function automatic void posted_fill(ref Tlp list[$]);
    int extra = (P_DATA - 3 * P_HDR) / 4;
    for (int n = 0; n < P_HDR; n++) begin
      int m = (extra > 63) ? 63 : extra;
      extra -= m;
      list.push_back(posted_lines(m + 2));
    end
  endfunction

  task automatic test_full_posted(input bit with_commit_low);
    Tlp list[$];
    Tlp t;
    int lines = 0;
    int data = 0;
    start_test(with_commit_low ? "full_posted_reject" : "full_posted");
    set_ready(0);
    gap_pct = 10;
    posted_fill(list);
    foreach (list[n]) begin
      lines += list[n].lines;
      data += list[n].credits;
    end
    check(lines == P_LINES && data <= P_DATA && list.size() == P_HDR, $sformatf(
          "stimulus: posted fill of %0d lines, %0d data credits", lines, data));
    for (int n = 0; n < list.size(); n++) begin
      if (n == list.size() - 1) begin
        // Not committed, and it has more beats than it reserved: the extra
        // lines would land on committed ones.
        t = posted_lines(list[n].lines + 2);
        t.res_lines = list[n].lines;
        t.commit = 1'b0;
        send(t);
        if (with_commit_low) begin
          t = posted_lines(1);
          t.ok = 1'b0;
          send(t);
        end
      end
      send(list[n]);
      if (with_commit_low && n % 5 == 2) begin
        t = posted_lines($urandom_range(1, 4));
        t.commit = 1'b0;
        t.ok = $urandom_range(0, 1);
        send(t);
      end
    end
    // The other regions still take TLPs
    send(new_tlp(int'(FC_NP), 0));
    send(new_tlp(int'(FC_CPL), 16));
    // Beyond the credits: no line is free
    t = posted_lines(1);
    send(t);
    t = posted_lines(3);
    t.commit = 1'b0;
    send(t);
    t = posted_lines(2);
    t.ok = 1'b0;
    send(t);
    t = posted_lines(65);
    send(t);
    t = posted_lines(1);
    t.commit = 1'b0;
    send(t);
    idle(30);
    check(!head_valid[0] || head[0].sop, "posted head started before its release");
    set_ready(100);
    // Once drained, the region holds the worst case again
    idle(300);
    while (!drained()) idle(1);
    idle(20);
    set_ready(0);
    list.delete();
    posted_fill(list);
    foreach (list[n]) send(list[n]);
    send(posted_lines(1));
    finish_test();
  endtask

  // Completion region: 4 KB completions first, then one-line ones
  task automatic test_full_cpl();
    Tlp t;
    int lines = 0;
    start_test("full_cpl");
    set_ready(0);
    while (lines + 65 <= CPL_LINES) begin
      t = new_tlp(int'(FC_CPL), 1024);
      t.td = 1'b1;
      build(t);
      check(t.lines == 65, "stimulus: 4 KB completion lines");
      send(t);
      lines += t.lines;
    end
    while (lines < CPL_LINES) begin
      send(new_tlp(int'(FC_CPL), $urandom_range(0, 8)));
      lines++;
    end
    send(new_tlp(int'(FC_P), 4));
    t = new_tlp(int'(FC_CPL), 0);
    send(t);
    t = new_tlp(int'(FC_CPL), 100);
    t.commit = 1'b0;
    send(t);
    t = new_tlp(int'(FC_CPL), 1024);
    send(t);
    idle(30);
    finish_test();
  endtask

  // Non-posted region: every request the credits allow, held
  task automatic test_full_np();
    start_test("full_np");
    set_ready(0);
    for (int n = 0; n < NP_HDR; n++) begin
      Tlp t = new_tlp(int'(FC_NP), 0);
      check(has_credit(t), "stimulus: NP credits");
      send(t);
    end
    idle(50);
    finish_test();
  endtask

  // Overflow at trigger severity: the commit right behind it is refused
  task automatic test_overflow_fence();
    Tlp list[$];
    Tlp t;
    start_test("overflow_fence");
    set_ready(0);
    posted_fill(list);
    foreach (list[n]) send(list[n]);
    idle(5);
    ovf_trigger_en = 1'b1;
    send(posted_lines(1));
    send(new_tlp(int'(FC_NP), 0));
    idle(5);
    ovf_trigger_en = 1'b0;
    send(posted_lines(2));
    idle(1);
    send(new_tlp(int'(FC_CPL), 0));
    idle(5);
    finish_test();
  endtask

  // Rejected TLPs between good ones, heads and beats with gaps
  task automatic test_rejects(input int count);
    start_test("rejects");
    set_ready(60);
    gap_pct = 15;
    for (int n = 0; n < count; n++) begin
      Tlp t = random_tlp();
      int pick = $urandom_range(0, 99);
      if (pick < 15) begin
        t.ok = 1'b0;
        t.commit = 1'b0;
      end else if (pick < 30) begin
        t.commit = 1'b0;
      end else if (pick < 35 && t.lines > 1) begin
        t.commit = 1'b0;
        t.res_lines = t.lines - 1;
      end
      while (!has_credit(t)) idle(1);
      send(t);
      if ($urandom_range(0, 9) == 0) idle($urandom_range(1, 5));
    end
    finish_test();
  endtask

  // Link loss mid-TLP under traffic, then each region filled again to its size
  task automatic test_link_loss(input int down, input int losses);
    Tlp list[$];
    start_test($sformatf("link_loss_%0d", down));
    gap_pct = 10;
    for (int loss = 0; loss < losses; loss++) begin
      set_ready((loss % 2 == 0) ? 50 : 0);
      for (int n = 0; n < 40; n++) begin
        Tlp t = random_tlp();
        if (t.fc == int'(FC_CPL) && t.lines + 70 > free_lines[FC_CPL]) continue;
        while (!has_credit(t) && ready_pct[0] != 0) idle(1);
        if (!has_credit(t)) break;
        send(t);
      end
      begin
        Tlp t = posted_lines($urandom_range(2, 8));
        send(t, $urandom_range(1, (t.total_dws + BEAT_DWS - 1) / BEAT_DWS - 1), down);
      end
      // The new link's traffic meets the TLPs still being read
      for (int n = 0; n < 10; n++) begin
        Tlp t = new_tlp($urandom_range(0, 2), 0);
        send(t);
      end
      set_ready(100);
      idle(200);
    end
    // The regions are whole again
    set_ready(0);
    idle(20);
    for (int r = 0; r < 3; r++) purge_old(r);
    posted_fill(list);
    foreach (list[n]) send(list[n]);
    send(posted_lines(1));
    for (int n = 0; n < NP_HDR; n++) send(new_tlp(int'(FC_NP), 0));
    finish_test();
  endtask

  // Credits of the old link: TLPs held at the heads across a retrain
  task automatic test_retrain_credits(input int down);
    start_test($sformatf("retrain_credits_%0d", down));
    set_ready(0);
    for (int n = 0; n < 8; n++) send(posted_lines($urandom_range(1, 10)));
    for (int n = 0; n < 6; n++) send(new_tlp(int'(FC_NP), $urandom_range(0, 1)));
    for (int n = 0; n < 6; n++) send(new_tlp(int'(FC_CPL), $urandom_range(0, 300)));
    idle(10);
    @(negedge clk);
    link_down(down);
    idle(3);
    // New link: a few TLPs of every type, then release
    for (int n = 0; n < 6; n++) send(posted_lines($urandom_range(1, 6)));
    for (int n = 0; n < 4; n++) send(new_tlp(int'(FC_NP), 1));
    begin
      Tlp t = posted_lines(3);
      t.commit = 1'b0;
      send(t);
    end
    idle(20);
    finish_test();
  endtask

  initial begin
    region_lines[FC_P] = P_LINES;
    region_lines[FC_NP] = NP_LINES;
    region_lines[FC_CPL] = CPL_LINES;
    adv_hdr[FC_P] = P_HDR;
    adv_data[FC_P] = P_DATA;
    adv_hdr[FC_NP] = NP_HDR;
    adv_data[FC_NP] = NP_DATA;
    adv_hdr[FC_CPL] = 0;
    adv_data[FC_CPL] = 0;
    for (int r = 0; r < 3; r++) ready_pct[r] = 100;
    $display("rxq %0d bits: %0d lines, regions P %0d, NP %0d, CPL %0d", BEAT_W, LINES, P_LINES,
             NP_LINES, CPL_LINES);

    if (want("stream")) test_stream("stream_mixed", WIDE ? 3000 : 1500, 1'b0);
    if (want("stream")) test_stream("stream_small", 2000, 1'b1);
    if (want("full_posted")) test_full_posted(1'b0);
    if (want("full_posted")) test_full_posted(1'b1);
    if (want("full_cpl")) test_full_cpl();
    if (want("full_np")) test_full_np();
    if (want("overflow_fence")) test_overflow_fence();
    if (want("rejects")) test_rejects(1500);
    if (want("link_loss")) test_link_loss(1, 4);
    if (want("link_loss")) test_link_loss(40, 4);
    if (want("retrain_credits")) test_retrain_credits(1);
    if (want("retrain_credits")) test_retrain_credits(40);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "receive buffer tests failed");
    $finish;
  end

endmodule
