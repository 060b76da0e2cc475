// Peer reads taken by the link layer and not yet acknowledged, reported when the link is lost.
module tdy_dll_peer
  import tdy_pkg::*;
  import tdy_p2p_pkg::*;
#(
    parameter int unsigned ENTRIES = 16,  // power of two
    parameter int unsigned CPLS = 4  // completions taken per cycle
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active, // DL_Active

    input logic                     i_take,      // first beat of a TLP taken, numbered i_next_seq
    input logic                     i_take_owe,  // that TLP is a peer read
    input tdy_tlp_hdr_t             i_take_hdr,
    input logic         [SEQ_W-1:0] i_next_seq,  // NEXT_TRANSMIT_SEQ
    input logic         [SEQ_W-1:0] i_ackd_seq,  // ACKD_SEQ

    input  logic         [CPLS-1:0] i_cpl,       // completion of this link taken whole by its requester's port
    input  tdy_tlp_hdr_t [CPLS-1:0] i_cpl_hdr,
    input  logic                    i_cpl_held,  // a completion of this link may still be taken
    output logic                    o_busy,      // reads of a lost link not yet judged or reported

    output logic [$clog2(ENTRIES+1)-1:0] o_free,  // peer reads that may still be granted
    input logic i_hold,  // the report path is taken in this cycle
    output logic o_report_valid,
    output tdy_tlp_hdr_t o_report
);

  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam logic [SEQ_W-1:0] SEQ_ONE = SEQ_W'(1);
  localparam int unsigned KEY_W = 26;  // requester ID and 10-bit tag

  // verilator lint_off UNUSEDSIGNAL
  // Each key takes the whole read or header for clarity at the call.
  function automatic logic [KEY_W-1:0] request_key(input tdy_p2p_read_t read);
    return {read.requester_id, read.tag9, read.tag8, read.tag};
  endfunction

  function automatic logic [KEY_W-1:0] completion_key(input tdy_tlp_hdr_t hdr);
    return {hdr.dw2[31:16], hdr.dw0.tag9, hdr.dw0.tag8, hdr.dw2[15:8]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  if ((ENTRIES & (ENTRIES - 1)) != 0 || ENTRIES < 2) begin : g_entries_check
    $error("ENTRIES must be a power of 2 and at least 2");
  end

  // Entries from rd_r to walk_end_r were held when the link was lost and are
  // walked one per cycle once no answer can still come for them. Entries from
  // walk_end_r to wr_r are live and leave in order as the partner acknowledges
  // them. An entry keeps only the fields of the read that its synthesized
  // completion needs, and after a split only those of the bytes still owed.
  tdy_p2p_read_t               read_r                                          [ENTRIES];
  logic          [  SEQ_W-1:0] seq_r                                           [ENTRIES];
  logic          [    PTR_W:0] wr_r;
  logic          [    PTR_W:0] rd_r;
  logic          [    PTR_W:0] walk_end_r;
  logic                        active_r;
  logic          [  SEQ_W-1:0] lost_ackd_r;  // ACKD_SEQ when the link was lost
  logic          [  SEQ_W-1:0] lost_held_r;  // TLPs unacknowledged then
  logic          [COUNT_W-1:0] free_r;

  logic          [  PTR_W-1:0] wr_slot;
  logic          [  PTR_W-1:0] rd_slot;
  logic                        push;
  logic                        loss;
  logic                        walking;
  logic                        settled_r;  // no answer of the lost link can still come
  logic                        judging;
  logic                        head_valid;
  logic          [  SEQ_W-1:0] held_now;
  logic          [  SEQ_W-1:0] head_distance;
  logic          [  SEQ_W-1:0] lost_distance;
  logic                        head_acked;
  logic                        head_owed;
  logic                        head_answered;
  logic                        purge;
  logic                        step;
  logic          [    PTR_W:0] wr_nxt;
  logic          [    PTR_W:0] rd_nxt;
  logic          [    PTR_W:0] walk_end_nxt;
  logic          [    PTR_W:0] used_nxt;

  assign wr_slot = wr_r[PTR_W-1:0];
  assign rd_slot = rd_r[PTR_W-1:0];
  assign push = i_take && i_take_owe;
  assign loss = active_r && !i_active;
  assign walking = (rd_r != walk_end_r);
  assign head_valid = (rd_r != wr_r);

  // ACKNOWLEDGE
  // The head leaves one cycle after an Ack covers it. Its sequence number is
  // acknowledged once it is outside the unacknowledged window.
  assign held_now = i_next_seq - i_ackd_seq - SEQ_ONE;
  assign head_distance = seq_r[rd_slot] - i_ackd_seq - SEQ_ONE;
  assign head_acked = head_distance >= held_now;
  assign purge = i_active && !walking && head_valid && head_acked;

  // COMPLETIONS TAKEN
  // A completion that ends its read answers it, once its requester's port has
  // taken it whole. An earlier split leaves the entry standing for the bytes
  // still owed. Several requester ports can take one in the same cycle. The
  // inputs are registered and the ring is compared in the next cycle, which
  // also writes the splits. The hits of final completions are merged one
  // cycle later. A push clears its slot in both stages, so a hit on the read
  // that left a slot never lands on the read that takes it.
  logic          [   CPLS-1:0] cpl_r;
  tdy_tlp_hdr_t  [   CPLS-1:0] cpl_hdr_r;
  logic          [   CPLS-1:0] cpl_ends;
  tdy_p2p_owed_t [   CPLS-1:0] cpl_owed;
  logic          [ENTRIES-1:0] hit_r;
  logic          [ENTRIES-1:0] answered_r;
  logic          [ENTRIES-1:0] pushed;
  logic          [ENTRIES-1:0] hit_nxt;
  logic          [ENTRIES-1:0] split_hit;
  tdy_p2p_owed_t [ENTRIES-1:0] split_owed;

  always_comb begin
    for (int a = 0; a < CPLS; a++) begin
      cpl_ends[a] = tdy_cpl_ends(cpl_hdr_r[a]);
      cpl_owed[a] = tdy_p2p_owed(cpl_hdr_r[a]);
    end
  end

  // One read has one requester port, so two splits never hit one entry
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      pushed[e]     = push && (wr_slot == PTR_W'(e));
      hit_nxt[e]    = 1'b0;
      split_hit[e]  = 1'b0;
      split_owed[e] = cpl_owed[0];
      for (int a = CPLS - 1; a >= 0; a--) begin
        if (cpl_r[a] && (request_key(read_r[e]) == completion_key(cpl_hdr_r[a]))) begin
          hit_nxt[e] |= cpl_ends[a];
          split_hit[e] |= !cpl_ends[a];
          split_owed[e] = cpl_owed[a];
        end
      end
      hit_nxt[e] &= !pushed[e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_r      <= '0;
      hit_r      <= '0;
      answered_r <= '0;
    end else begin
      cpl_r      <= i_cpl;
      hit_r      <= hit_nxt;
      answered_r <= (answered_r | hit_r) & ~pushed;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // The key, the end rule and the owed bytes read a few fields of the header.
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < CPLS; a++) begin
      if (i_cpl[a]) begin
        cpl_hdr_r[a] <= i_cpl_hdr[a];
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  assign head_answered = answered_r[rd_slot] || hit_r[rd_slot];

  // WALK START
  // After a loss a completion of the lost link can still be in the peer
  // router, for instance a last line waiting for a slow requester port, so
  // the walk judges nothing until i_cpl_held has been seen low. Every
  // completion comes with i_cpl_held set, so the last one arrives before the
  // cycle it is first seen low and its hit is read from the cycle after. The
  // first sample is taken one cycle after the loss, when the router already
  // sees the source lost and loads none of its lines.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 1'b0;
    end else begin
      settled_r <= walking && (settled_r || !i_cpl_held);
    end
  end

  assign judging = walking && settled_r;

  // WALK
  // The walk judges each entry against the window of the lost link, so an
  // entry acknowledged before the loss and not yet purged is not reported.
  assign lost_distance = seq_r[rd_slot] - lost_ackd_r - SEQ_ONE;
  assign head_owed = judging && (lost_distance < lost_held_r) && !head_answered;
  assign o_report_valid = head_owed && !i_hold;
  assign o_report = tdy_p2p_read_hdr(read_r[rd_slot]);
  assign step = judging && !(head_owed && i_hold);

  // BUSY
  // A report reaches the held FIFO of tdy_p2p two cycles after it leaves, so
  // busy stays set for two cycles after the walk.
  logic [1:0] walked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walked_r <= '0;
    end else begin
      walked_r <= {walked_r[0], walking};
    end
  end

  assign o_busy = (loss && (head_valid || push)) || walking || (walked_r != '0);

  always_comb begin
    wr_nxt = wr_r + (PTR_W + 1)'(push);
    rd_nxt = rd_r + (PTR_W + 1)'(purge || step);
    walk_end_nxt = walk_end_r;
    if (loss && !walking) begin
      walk_end_nxt = wr_nxt;
    end else if (!walking) begin
      walk_end_nxt = rd_nxt;
    end
    used_nxt = wr_nxt - rd_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r        <= '0;
      rd_r        <= '0;
      walk_end_r  <= '0;
      active_r    <= 1'b0;
      lost_ackd_r <= '0;
      lost_held_r <= '0;
      free_r      <= COUNT_W'(ENTRIES);
    end else begin
      wr_r       <= wr_nxt;
      rd_r       <= rd_nxt;
      walk_end_r <= walk_end_nxt;
      active_r   <= i_active;
      if (loss && !walking) begin
        lost_ackd_r <= i_ackd_seq;
        lost_held_r <= i_next_seq + SEQ_W'(i_take) - i_ackd_seq - SEQ_ONE;
      end
      free_r <= (rd_nxt != walk_end_nxt) ? '0 : COUNT_W'(ENTRIES) - COUNT_W'(used_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (pushed[e]) begin
        read_r[e] <= tdy_p2p_read(i_take_hdr);
      end else if (split_hit[e]) begin
        read_r[e].length   <= split_owed[e].length;
        read_r[e].last_be  <= split_owed[e].last_be;
        read_r[e].first_be <= split_owed[e].first_be;
        read_r[e].addr     <= split_owed[e].addr;
      end
    end
    if (push) begin
      seq_r[wr_slot] <= i_next_seq;
    end
  end

  assign o_free = free_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [PTR_W:0] used;

  assign used = wr_r - rd_r;

  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> 32'(used) < ENTRIES || purge || step);

  a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(used) <= ENTRIES && (PTR_W + 1)'(walk_end_r - rd_r) <= used);

  a_free_respected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> free_r != '0);

  a_no_take_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !walking);

  a_take_when_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> i_active || loss);

  // The walk start relies on every completion coming while one is held
  a_cpl_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_cpl != '0) |-> i_cpl_held);

  a_free_closed_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walking |-> free_r == '0);

  // Unpipelined reference of every completion taken for the reads in the ring
  logic          [ENTRIES-1:0] answered_ref_r;
  logic          [ENTRIES-1:0] ref_hit;
  tdy_p2p_read_t               read_ref_r     [ENTRIES];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      ref_hit[e] = 1'b0;
      for (int a = 0; a < CPLS; a++) begin
        ref_hit[e] |= i_cpl[a] && tdy_cpl_ends(i_cpl_hdr[a])
            && (request_key(read_r[e]) == completion_key(i_cpl_hdr[a]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answered_ref_r <= '0;
    end else begin
      answered_ref_r <= (answered_ref_r | ref_hit) & ~pushed;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (pushed[e]) begin
        read_ref_r[e] <= tdy_p2p_read(i_take_hdr);
      end else begin
        for (int a = CPLS - 1; a >= 0; a--) begin
          if (i_cpl[a] && !tdy_cpl_ends(i_cpl_hdr[a])
              && (request_key(read_r[e]) == completion_key(i_cpl_hdr[a]))) begin
            read_ref_r[e].length   <= tdy_p2p_owed(i_cpl_hdr[a]).length;
            read_ref_r[e].last_be  <= tdy_p2p_owed(i_cpl_hdr[a]).last_be;
            read_ref_r[e].first_be <= tdy_p2p_owed(i_cpl_hdr[a]).first_be;
            read_ref_r[e].addr     <= tdy_p2p_owed(i_cpl_hdr[a]).addr;
          end
        end
      end
    end
  end

  a_report_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report_valid |-> o_report == tdy_p2p_read_hdr(read_ref_r[rd_slot]));

  a_answered_not_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_report_valid |-> !answered_ref_r[rd_slot]);

  a_unanswered_judged_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      judging && (lost_distance < lost_held_r) && !answered_ref_r[rd_slot] |-> head_owed);
`endif

endmodule
