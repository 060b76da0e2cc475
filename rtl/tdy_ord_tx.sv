// Transmit queues and arbitration of one port with flow-control credits and stall timer.
module tdy_ord_tx
  import tdy_pkg::*;
  import tdy_ord_tx_pkg::*;
  import tdy_p2p_pkg::*;
#(
    parameter int unsigned BEAT_W = MAC_W,
    parameter int unsigned PFIFO_LINES = 32,  // 2 KB posted data
    parameter int unsigned P_HDRS = 16,
    parameter int unsigned NP_HDRS = 8,
    parameter int unsigned CPL_LINES = 16,  // 1 KB completion data
    parameter int unsigned CPL_HDRS = 8,
    parameter int unsigned LINK_READS = 16  // PEER_READS of tdy_dll
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,
    input logic i_dl_up,
    input logic i_flush,     // link down or containment, discard queued TLPs

    input  logic         i_txp_valid,  // posted
    input  tdy_tx_line_t i_txp,
    output logic         o_txp_ready,
    input  logic         i_txn_valid,  // non-posted, tag filled in
    input  tdy_tx_line_t i_txn,
    output logic         o_txn_ready,
    input  logic         i_txc_valid,  // completions
    input  tdy_tx_line_t i_txc,
    output logic         o_txc_ready,

    output logic                             o_tx_valid,
    output tdy_tx_beat_t                     o_tx,
    output logic                             o_tx_peer,   // with o_tx, a beat of a forwarded TLP
    input  logic                             i_tx_ready,
    input  tdy_fc_limit_t [NUM_FC_TYPES-1:0] i_fc_limit,

    input  logic         [TIMER_US_W-1:0] i_tx_stall_us,
    output logic                          o_stall,        // pulse, a head waited past the limit
    output tdy_err_evt_t                  o_err_evt,

    // Peer reads handed to tdy_dll
    input logic i_link_take,  // first beat taken by tdy_dll
    output logic o_link_owe,  // that TLP is a peer read
    output tdy_tlp_hdr_t o_link_owe_hdr,
    input logic [$clog2(LINK_READS+1)-1:0] i_link_free,  // peer reads tdy_dll can take
    input logic i_link_drop_valid,  // peer read lost by tdy_dll
    input tdy_tlp_hdr_t i_link_drop,
    output logic o_link_hold,  // tdy_dll may not report

    output logic         o_peer_np_drop_valid,  // discarded NP entry with peer set
    output tdy_tlp_hdr_t o_peer_np_drop
);

  localparam int unsigned NUM_Q = NUM_FC_TYPES;
  localparam int unsigned SLOT_IDX_W = $clog2(P_HDRS);
  localparam int unsigned SLOTS = 1 << SLOT_IDX_W;
  localparam int unsigned SLOT_W = SLOT_IDX_W + 1;
  localparam int unsigned NP_CNT_W = $clog2(NP_HDRS + 1);
  localparam int unsigned CPL_CNT_W = $clog2(CPL_HDRS + 1);
  localparam int unsigned MAX_TLP_LINES = 9;  // 512-byte MPS and a forwarded digest

  logic hard_flush;
  logic stall_r;
  logic drop_queued;

  assign hard_flush  = i_flush || !i_dl_up;
  assign drop_queued = stall_r && !hard_flush;

  // QUEUES
  logic [NUM_Q-1:0] in_wait;
  logic [NUM_Q-1:0] enq;
  logic [NUM_Q-1:0] enq_ro;
  logic [NUM_Q-1:0] head_valid;
  tdy_tx_entry_t [NUM_Q-1:0] head;
  logic [NUM_Q-1:0] grant;
  logic p_rd_en;
  logic cpl_rd_en;
  logic [LINE_PTR_W-1:0] rd_addr;
  logic [LINE_W-1:0] p_rd_data;
  logic [LINE_W-1:0] cpl_rd_data;
  logic p_release;
  logic cpl_release;
  logic [LINE_PTR_W-1:0] release_ptr;

  tdy_ord_tx_queue #(
      .BEAT_W(BEAT_W),
      .LINES (PFIFO_LINES),
      .HDRS  (P_HDRS)
  ) u_p_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (hard_flush),
      .i_drop_queued(drop_queued),
      .i_in_valid   (i_txp_valid),
      .i_in         (i_txp),
      .o_in_ready   (o_txp_ready),
      .o_in_wait    (in_wait[Q_P]),
      .o_enq        (enq[Q_P]),
      .o_enq_ro     (enq_ro[Q_P]),
      .o_head_valid (head_valid[Q_P]),
      .o_head       (head[Q_P]),
      .i_pop        (grant[Q_P]),
      .i_rd_en      (p_rd_en),
      .i_rd_addr    (rd_addr),
      .o_rd_data    (p_rd_data),
      .i_release    (p_release),
      .i_release_ptr(release_ptr)
  );

  tdy_ord_tx_queue #(
      .BEAT_W(BEAT_W),
      .LINES (0),
      .HDRS  (NP_HDRS)
  ) u_np_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (hard_flush),
      .i_drop_queued(drop_queued),
      .i_in_valid   (i_txn_valid),
      .i_in         (i_txn),
      .o_in_ready   (o_txn_ready),
      .o_in_wait    (in_wait[Q_NP]),
      .o_enq        (enq[Q_NP]),
      .o_enq_ro     (enq_ro[Q_NP]),
      .o_head_valid (head_valid[Q_NP]),
      .o_head       (head[Q_NP]),
      .i_pop        (grant[Q_NP]),
      .i_rd_en      (1'b0),
      .i_rd_addr    ('0),
      // verilator lint_off PINCONNECTEMPTY
      // The NP queue keeps its one data DW in the entry and has no RAM.
      .o_rd_data    (),
      // verilator lint_on PINCONNECTEMPTY
      .i_release    (1'b0),
      .i_release_ptr('0)
  );

  tdy_ord_tx_queue #(
      .BEAT_W(BEAT_W),
      .LINES (CPL_LINES),
      .HDRS  (CPL_HDRS)
  ) u_cpl_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (hard_flush),
      .i_drop_queued(drop_queued),
      .i_in_valid   (i_txc_valid),
      .i_in         (i_txc),
      .o_in_ready   (o_txc_ready),
      .o_in_wait    (in_wait[Q_CPL]),
      .o_enq        (enq[Q_CPL]),
      .o_enq_ro     (enq_ro[Q_CPL]),
      .o_head_valid (head_valid[Q_CPL]),
      .o_head       (head[Q_CPL]),
      .i_pop        (grant[Q_CPL]),
      .i_rd_en      (cpl_rd_en),
      .i_rd_addr    (rd_addr),
      .o_rd_data    (cpl_rd_data),
      .i_release    (cpl_release),
      .i_release_ptr(release_ptr)
  );

  // ORDERING BARRIERS
  // Every P TLP owns a slot from its first line until it is granted. A NP or
  // CPL TLP that arrives behind queued P TLPs is counted on the newest slot
  // and becomes free when that slot is granted. Free TLPs always form the
  // front of their queue, because slots are granted in order.
  logic [SLOT_W-1:0] p_tail_r;
  logic [SLOT_W-1:0] p_head_r;
  logic [SLOTS-1:0][NP_CNT_W-1:0] np_attach_r;
  logic [SLOTS-1:0][CPL_CNT_W-1:0] cpl_attach_r;
  logic [NP_CNT_W-1:0] np_free_r;
  logic [CPL_CNT_W-1:0] cpl_free_r;
  logic [CPL_CNT_W-1:0] cpl_wait_r;
  logic [SLOT_IDX_W-1:0] cpl_last_slot_r;

  logic [SLOT_W-1:0] p_ahead;
  logic [SLOT_IDX_W-1:0] tail_slot;
  logic [SLOT_IDX_W-1:0] head_slot;
  logic [NP_CNT_W-1:0] np_freed;
  logic [CPL_CNT_W-1:0] cpl_freed;
  logic [CPL_CNT_W-1:0] cpl_wait_left;
  logic np_attach;
  logic np_enq_free;
  logic cpl_attach;
  logic cpl_enq_free;
  logic [SLOT_IDX_W-1:0] cpl_slot;

  always_comb begin
    p_ahead = p_tail_r - p_head_r - SLOT_W'(grant[Q_P]);
    tail_slot = SLOT_IDX_W'(p_tail_r - 1'b1);
    head_slot = SLOT_IDX_W'(p_head_r);
    np_freed = grant[Q_P] ? np_attach_r[head_slot] : '0;
    cpl_freed = grant[Q_P] ? cpl_attach_r[head_slot] : '0;
    cpl_wait_left = cpl_wait_r - cpl_freed;

    np_attach = enq[Q_NP] && (p_ahead != '0);
    np_enq_free = enq[Q_NP] && (p_ahead == '0);

    // An RO completion may pass P TLPs but not the completions ahead of it,
    // so it waits on the slot of the newest waiting completion, if any.
    if (enq_ro[Q_CPL]) begin
      cpl_attach = enq[Q_CPL] && (cpl_wait_left != '0);
      cpl_slot   = cpl_last_slot_r;
    end else begin
      cpl_attach = enq[Q_CPL] && (p_ahead != '0);
      cpl_slot   = tail_slot;
    end
    cpl_enq_free = enq[Q_CPL] && !cpl_attach;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || hard_flush || drop_queued) begin
      p_tail_r        <= '0;
      p_head_r        <= '0;
      np_attach_r     <= '0;
      cpl_attach_r    <= '0;
      np_free_r       <= '0;
      cpl_free_r      <= '0;
      cpl_wait_r      <= '0;
      cpl_last_slot_r <= '0;
    end else begin
      p_tail_r   <= p_tail_r + SLOT_W'(enq[Q_P]);
      p_head_r   <= p_head_r + SLOT_W'(grant[Q_P]);
      np_free_r  <= np_free_r + np_freed + NP_CNT_W'(np_enq_free) - NP_CNT_W'(grant[Q_NP]);
      cpl_free_r <= cpl_free_r + cpl_freed + CPL_CNT_W'(cpl_enq_free) - CPL_CNT_W'(grant[Q_CPL]);
      cpl_wait_r <= cpl_wait_left + CPL_CNT_W'(cpl_attach);
      if (grant[Q_P]) begin
        np_attach_r[head_slot]  <= '0;
        cpl_attach_r[head_slot] <= '0;
      end
      if (np_attach) begin
        np_attach_r[tail_slot] <= np_attach_r[tail_slot] + 1'b1;
      end
      if (cpl_attach) begin
        cpl_attach_r[cpl_slot] <= cpl_attach_r[cpl_slot] + 1'b1;
        cpl_last_slot_r        <= cpl_slot;
      end
    end
  end

  // CREDITS
  tdy_fc_limit_t [NUM_Q-1:0] fc_limit_r;
  logic [NUM_Q-1:0][HDR_FC_W-1:0] hdr_consumed_r;
  logic [NUM_Q-1:0][DATA_FC_W-1:0] data_consumed_r;
  logic [NUM_Q-1:0] credit_ok;

  // A TLP may go when CREDIT_LIMIT - (CREDITS_CONSUMED + needed) modulo the
  // field range is at most half the range.
  function automatic logic hdr_credit_ok(input logic [HDR_FC_W-1:0] limit,
                                         input logic [HDR_FC_W-1:0] consumed);
    logic [HDR_FC_W-1:0] margin;
    margin = limit - consumed - 1'b1;
    return !margin[HDR_FC_W-1] || (margin == {1'b1, {(HDR_FC_W - 1) {1'b0}}});
  endfunction

  function automatic logic data_credit_ok(input logic [DATA_FC_W-1:0] limit,
                                          input logic [DATA_FC_W-1:0] consumed,
                                          input logic [DATA_FC_W-1:0] needed);
    logic [DATA_FC_W-1:0] margin;
    margin = limit - consumed - needed;
    return (needed == '0) || !margin[DATA_FC_W-1] || (margin == {1'b1, {(DATA_FC_W - 1) {1'b0}}});
  endfunction

  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      credit_ok[q] = (fc_limit_r[q].hdr_inf ||
                      hdr_credit_ok(fc_limit_r[q].hdr_limit, hdr_consumed_r[q])) &&
          (fc_limit_r[q].data_inf ||
           data_credit_ok(fc_limit_r[q].data_limit, data_consumed_r[q], head[q].data_credits));
    end
  end

  // The limits are cleared with the consumed counts, so the first cycle of a
  // new link never grants on the limits of the old one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      fc_limit_r <= '0;
    end else begin
      fc_limit_r <= i_fc_limit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      hdr_consumed_r  <= '0;
      data_consumed_r <= '0;
    end else begin
      for (int q = 0; q < NUM_Q; q++) begin
        if (grant[q]) begin
          hdr_consumed_r[q]  <= hdr_consumed_r[q] + 1'b1;
          data_consumed_r[q] <= data_consumed_r[q] + head[q].data_credits;
        end
      end
    end
  end

  // ARBITER
  logic job_ready;
  logic peer_room;
  logic [NUM_Q-1:0] eligible;
  logic [QUEUE_W-1:0] last_grant_r;
  logic [QUEUE_W-1:0] grant_queue;
  logic grant_any;
  tdy_tx_job_t job;

  always_comb begin
    eligible[Q_P] = head_valid[Q_P] && credit_ok[Q_P];
    eligible[Q_NP]  = head_valid[Q_NP] && credit_ok[Q_NP] && (np_free_r != '0)
        && (!head[Q_NP].peer || peer_room);
    eligible[Q_CPL] = head_valid[Q_CPL] && credit_ok[Q_CPL] && (cpl_free_r != '0);
    if (!job_ready || hard_flush || stall_r) begin
      eligible = '0;
    end

    // Round robin, starting after the last queue granted
    grant = '0;
    grant_queue = '0;
    for (int step = NUM_Q; step >= 1; step--) begin
      logic [QUEUE_W-1:0] candidate;
      candidate = (32'(last_grant_r) + step >= NUM_Q) ?
          QUEUE_W'(32'(last_grant_r) + step - NUM_Q) : QUEUE_W'(32'(last_grant_r) + step);
      if (eligible[candidate]) begin
        grant = '0;
        grant[candidate] = 1'b1;
        grant_queue = candidate;
      end
    end
    grant_any = |grant;

    job = '0;
    job.source = grant_queue;
    job.entry = head[grant_queue];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_grant_r <= Q_CPL;
    end else if (grant_any) begin
      last_grant_r <= grant_queue;
    end
  end

  // SERIALISER
  tdy_ord_tx_ser #(
      .BEAT_W(BEAT_W)
  ) u_ser (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (hard_flush),
      .i_job_valid  (grant_any),
      .i_job        (job),
      .o_job_ready  (job_ready),
      .o_p_rd_en    (p_rd_en),
      .o_cpl_rd_en  (cpl_rd_en),
      .o_rd_addr    (rd_addr),
      .i_p_rd_data  (p_rd_data),
      .i_cpl_rd_data(cpl_rd_data),
      .o_p_release  (p_release),
      .o_cpl_release(cpl_release),
      .o_release_ptr(release_ptr),
      .o_tx_valid   (o_tx_valid),
      .o_tx         (o_tx),
      .o_tx_peer    (o_tx_peer),
      .i_tx_ready   (i_tx_ready)
  );

  // DISCARDED PEER READS
  // The record keeps the read fields only, and the headers to tdy_dll and
  // tdy_p2p carry them with the other fields zero.
  tdy_p2p_read_t link_owe_read;
  tdy_p2p_read_t peer_np_drop;

  assign o_link_owe_hdr = tdy_p2p_read_hdr(link_owe_read);
  assign o_peer_np_drop = tdy_p2p_read_hdr(peer_np_drop);

  tdy_ord_tx_drop #(
      .NP_HDRS   (NP_HDRS),
      .LINK_READS(LINK_READS)
  ) u_np_drop (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hard_flush     (hard_flush),
      .i_drop_queued    (drop_queued),
      .i_accept         (i_txn_valid && o_txn_ready),
      .i_line           (i_txn),
      .i_enq            (enq[Q_NP]),
      .i_grant          (grant_any),
      .i_grant_np       (grant[Q_NP]),
      .i_link_take      (i_link_take),
      .o_link_owe       (o_link_owe),
      .o_link_owe_read  (link_owe_read),
      .i_link_free      (i_link_free),
      .o_peer_room      (peer_room),
      .i_link_drop_valid(i_link_drop_valid),
      .i_link_drop      (tdy_p2p_read(i_link_drop)),
      .o_link_hold      (o_link_hold),
      .o_drop_valid     (o_peer_np_drop_valid),
      .o_drop           (peer_np_drop)
  );

  // STALL TIMER
  // A queue waits while it has a head, or while a line is held back for room.
  // Only a TLP leaving the queue restarts its count.
  logic [NUM_Q-1:0][TIMER_US_W-1:0] wait_us_r;
  logic [NUM_Q-1:0] over_limit;
  logic stall_nxt;
  logic [QUEUE_W-1:0] stall_queue;
  tdy_err_evt_t err_nxt;
  tdy_err_evt_t err_r;

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_Q; q++) begin
      if (!i_rst_n || hard_flush || stall_r || grant[q] || !(head_valid[q] || in_wait[q])) begin
        wait_us_r[q] <= '0;
      end else if (i_tick_1us && wait_us_r[q] != '1) begin
        wait_us_r[q] <= wait_us_r[q] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      over_limit[q] = (i_tx_stall_us != '0) && (wait_us_r[q] > i_tx_stall_us);
    end
    stall_nxt   = |over_limit && !stall_r && !hard_flush;

    stall_queue = Q_CPL;
    for (int q = NUM_Q - 1; q >= 0; q--) begin
      if (over_limit[q]) begin
        stall_queue = QUEUE_W'(q);
      end
    end

    err_nxt = '0;
    err_nxt.unc[UNC_TX_STALL] = stall_nxt;
    err_nxt.hdr_valid = stall_nxt && head_valid[stall_queue];
    err_nxt.hdr = head[stall_queue].hdr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= 1'b0;
      err_r   <= '0;
    end else begin
      stall_r <= stall_nxt;
      err_r   <= err_nxt;
    end
  end

  assign o_stall   = stall_r;
  assign o_err_evt = err_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (PFIFO_LINES >= MAX_TLP_LINES && CPL_LINES >= MAX_TLP_LINES)
    else $error("a data queue must hold the largest TLP");
    assert ((PFIFO_LINES & (PFIFO_LINES - 1)) == 0 && (CPL_LINES & (CPL_LINES - 1)) == 0)
    else $error("data queue lines must be a power of two");
    assert (PFIFO_LINES <= 128 && CPL_LINES <= 128)
    else $error("data queue lines are limited by LINE_PTR_W");
  end

  // Reference stamps: the number of P TLPs taken before each NP or CPL, kept
  // in wide counters that never wrap in simulation.
  longint unsigned p_taken_total;
  longint unsigned p_sent_total;
  longint unsigned np_stamps[$];
  longint unsigned cpl_stamps[$];
  logic np_order_ok;
  logic cpl_order_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || hard_flush || drop_queued) begin
      p_taken_total <= 0;
      p_sent_total  <= 0;
      np_stamps.delete();
      cpl_stamps.delete();
    end else begin
      if (enq[Q_NP]) np_stamps.push_back(p_taken_total);
      if (enq[Q_CPL]) cpl_stamps.push_back(enq_ro[Q_CPL] ? 0 : p_taken_total);
      if (grant[Q_NP]) void'(np_stamps.pop_front());
      if (grant[Q_CPL]) void'(cpl_stamps.pop_front());
      p_taken_total <= p_taken_total + longint'(enq[Q_P]);
      p_sent_total  <= p_sent_total + longint'(grant[Q_P]);
    end
  end

  always_comb begin
    np_order_ok  = (np_stamps.size() != 0) && (p_sent_total >= np_stamps[0]);
    cpl_order_ok = (cpl_stamps.size() != 0) && (p_sent_total >= cpl_stamps[0]);
  end

  a_np_after_p :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant[Q_NP] |-> np_order_ok);

  a_cpl_after_p :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant[Q_CPL] |-> cpl_order_ok);

  // A P head that may go on its own terms is never held for a NP or CPL head:
  // something is granted, and while it may go at most two other grants come
  // before it.
  logic p_alone;
  logic [1:0] p_passed_r;

  assign p_alone = head_valid[Q_P] && credit_ok[Q_P] && job_ready && !hard_flush && !stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || grant[Q_P] || !p_alone) begin
      p_passed_r <= '0;
    end else if (grant_any && p_passed_r != '1) begin
      p_passed_r <= p_passed_r + 1'b1;
    end
  end

  a_p_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_alone |-> grant_any);

  a_p_passed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_passed_r <= 2'd2);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_grant_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~head_valid) == '0);

  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_any |-> job_ready);

  a_free_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(np_free_r) <= NP_HDRS && 32'(cpl_free_r) + 32'(cpl_wait_r) <= CPL_HDRS);

  a_slots_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(SLOT_W'(p_tail_r - p_head_r)) <= P_HDRS);

  for (genvar q = 0; q < NUM_Q; q++) begin : g_credit_checks
    logic [ HDR_FC_W-1:0] hdr_margin;
    logic [DATA_FC_W-1:0] data_margin;
    assign hdr_margin  = fc_limit_r[q].hdr_limit - hdr_consumed_r[q];
    assign data_margin = fc_limit_r[q].data_limit - data_consumed_r[q];

    a_hdr_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      !fc_limit_r[q].hdr_inf |-> 32'(hdr_margin) <= 32'(1 << (HDR_FC_W - 1)));

    a_data_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      !fc_limit_r[q].data_inf |-> 32'(data_margin) <= 32'(1 << (DATA_FC_W - 1)));
  end

  a_stall_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stall |=> !o_stall);
`endif

endmodule
