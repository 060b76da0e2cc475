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
  localparam int unsigned NP_CNT_W = $clog2(NP_HDRS + 1);
  localparam int unsigned CPL_CNT_W = $clog2(CPL_HDRS + 1);
  localparam int unsigned MAX_TLP_LINES = 9;  // 512-byte MPS and a forwarded digest

  logic hard_flush;
  logic stall_r;  // registered in u_timer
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
  logic [ NP_CNT_W-1:0] np_free_r;  // registered in u_order
  logic [CPL_CNT_W-1:0] cpl_free_r;  // registered in u_order

  tdy_ord_tx_order #(
      .P_HDRS  (P_HDRS),
      .NP_HDRS (NP_HDRS),
      .CPL_HDRS(CPL_HDRS)
  ) u_order (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (hard_flush || drop_queued),
      .i_enq     (enq),
      .i_enq_ro  (enq_ro[Q_CPL]),
      .i_grant   (grant),
      .o_np_free (np_free_r),
      .o_cpl_free(cpl_free_r)
  );

  // CREDITS
  logic [NUM_Q-1:0][DATA_FC_W-1:0] head_credits;
  logic [NUM_Q-1:0] credit_ok;

  for (genvar q = 0; q < NUM_Q; q++) begin : g_head_credits
    assign head_credits[q] = head[q].data_credits;
  end

  tdy_ord_tx_credit u_credit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dl_up       (i_dl_up),
      .i_fc_limit    (i_fc_limit),
      .i_data_credits(head_credits),
      .i_grant       (grant),
      .o_credit_ok   (credit_ok)
  );

  // ARBITER
  logic job_ready;
  logic peer_room;
  logic grant_any;
  tdy_tx_job_t job;

  tdy_ord_tx_arb u_arb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_hold      (hard_flush || stall_r),
      .i_head_valid(head_valid),
      .i_head      (head),
      .i_credit_ok (credit_ok),
      .i_np_free   (np_free_r != '0),
      .i_cpl_free  (cpl_free_r != '0),
      .i_peer_room (peer_room),
      .o_grant     (grant),
      .o_job_valid (grant_any),
      .o_job       (job),
      .i_job_ready (job_ready)
  );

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
  tdy_tlp_hdr_t [NUM_Q-1:0] head_hdr;

  for (genvar q = 0; q < NUM_Q; q++) begin : g_head_hdr
    assign head_hdr[q] = head[q].hdr;
  end

  tdy_ord_tx_timer u_timer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tick_1us   (i_tick_1us),
      .i_hard_flush (hard_flush),
      .i_head_valid (head_valid),
      .i_head_hdr   (head_hdr),
      .i_in_wait    (in_wait),
      .i_grant      (grant),
      .i_tx_stall_us(i_tx_stall_us),
      .o_stall      (stall_r),
      .o_err_evt    (o_err_evt)
  );

  assign o_stall = stall_r;

  // FORMAL VIEW
  // The lemmas of formal/ord_tx name the barrier state at this level, so it is
  // brought up through the hierarchy in that run only.
`ifdef LEMMAS
  localparam int unsigned SLOT_IDX_W = $clog2(P_HDRS);
  localparam int unsigned SLOTS = 1 << SLOT_IDX_W;
  localparam int unsigned SLOT_W = SLOT_IDX_W + 1;

  logic [SLOT_W-1:0] p_tail_r;
  logic [SLOT_W-1:0] p_head_r;
  logic [SLOTS-1:0][NP_CNT_W-1:0] np_attach_r;
  logic [CPL_CNT_W-1:0] cpl_wait_r;

  assign p_tail_r = u_order.p_tail_r;
  assign p_head_r = u_order.p_head_r;
  assign np_attach_r = u_order.np_attach_r;
  assign cpl_wait_r = u_order.cpl_wait_r;
`endif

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

  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_any |-> job_ready);
`endif

endmodule
