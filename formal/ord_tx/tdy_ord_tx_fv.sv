// Proof harness of tdy_ord_tx with two headers per queue and one-line TLPs.
module tdy_ord_tx_fv
  import tdy_pkg::*;
  import tdy_ord_tx_pkg::*;
(
    input logic                             i_clk,
    input logic                             i_tick_1us,
    input logic                             i_dl_up,
    input logic                             i_flush,
    input logic                             i_txp_valid,
    input tdy_tx_line_t                     i_txp,
    input logic                             i_txn_valid,
    input tdy_tx_line_t                     i_txn,
    input logic                             i_txc_valid,
    input tdy_tx_line_t                     i_txc,
    input logic                             i_tx_ready,
    input tdy_fc_limit_t [NUM_FC_TYPES-1:0] i_fc_limit,
    input logic          [  TIMER_US_W-1:0] i_tx_stall_us,
    input logic                             i_link_take,
    input logic          [             4:0] i_link_free,
    input logic                             i_link_drop_valid,
    input tdy_tlp_hdr_t                     i_link_drop
);

  localparam int unsigned HDRS = 2;
  localparam int unsigned COUNT_W = 2;  // P TLPs ahead, at most HDRS

  logic init_r = 1'b1;
  logic rst_n;

  assign rst_n = !init_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // INPUTS
  // Every TLP is one line with at most 16 payload DWs and no digest, so the
  // data queues need no more than one line per header.
  function automatic logic short_tlp(input tdy_tx_line_t line);
    return line.sop && line.eop && !line.hdr.dw0.td && line.hdr.dw0.length != '0
        && line.hdr.dw0.length <= 10'd16;
  endfunction

  always_comb begin
    assume (short_tlp(i_txp));
    assume (short_tlp(i_txn));
    assume (short_tlp(i_txc));
  end

  // DESIGN
  logic txp_ready;
  logic txn_ready;
  logic txc_ready;

  tdy_ord_tx #(
      .PFIFO_LINES(16),
      .P_HDRS     (HDRS),
      .NP_HDRS    (HDRS),
      .CPL_LINES  (16),
      .CPL_HDRS   (HDRS)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_tick_1us          (i_tick_1us),
      .i_dl_up             (i_dl_up),
      .i_flush             (i_flush),
      .i_txp_valid         (i_txp_valid),
      .i_txp               (i_txp),
      .o_txp_ready         (txp_ready),
      .i_txn_valid         (i_txn_valid),
      .i_txn               (i_txn),
      .o_txn_ready         (txn_ready),
      .i_txc_valid         (i_txc_valid),
      .i_txc               (i_txc),
      .o_txc_ready         (txc_ready),
      .o_tx_valid          (),
      .o_tx                (),
      .o_tx_peer           (),
      .i_tx_ready          (i_tx_ready),
      .i_fc_limit          (i_fc_limit),
      .i_tx_stall_us       (i_tx_stall_us),
      .o_stall             (),
      .o_err_evt           (),
      .i_link_take         (i_link_take),
      .o_link_owe          (),
      .o_link_owe_hdr      (),
      .i_link_free         (i_link_free),
      .i_link_drop_valid   (i_link_drop_valid),
      .i_link_drop         (i_link_drop),
      .o_link_hold         (),
      .o_peer_np_drop_valid(),
      .o_peer_np_drop      ()
  );

  logic [2:0] enq;
  logic [2:0] grant;
  logic       cpl_ro;
  logic       clear;

  assign enq = u_dut.enq;
  assign grant = u_dut.grant;
  assign cpl_ro = u_dut.enq_ro[Q_CPL];
  assign clear = u_dut.hard_flush || u_dut.drop_queued;

  // REFERENCE COUNTS
  // P TLPs queued and not granted, and for every queued NP and CPL TLP the P
  // TLPs it must follow that are not yet granted. P is granted in order, so
  // while a TLP has P TLPs left before it, the P granted is one of them.
  logic [COUNT_W-1:0] p_open_r;
  logic [COUNT_W-1:0] p_before;
  logic [HDRS-1:0][COUNT_W-1:0] np_before_r;
  logic [HDRS-1:0][COUNT_W-1:0] cpl_before_r;
  logic [$clog2(HDRS+1)-1:0] np_count_r;
  logic [$clog2(HDRS+1)-1:0] cpl_count_r;

  assign p_before = p_open_r - COUNT_W'(grant[Q_P]);

  function automatic logic [HDRS-1:0][COUNT_W-1:0] advance(
      input logic [HDRS-1:0][COUNT_W-1:0] ahead, input logic [$clog2(HDRS+1)-1:0] count,
      input logic pop, input logic push, input logic [COUNT_W-1:0] push_before,
      input logic p_granted);
    logic [HDRS-1:0][COUNT_W-1:0] next;
    int unsigned n;
    next = ahead;
    for (int i = 0; i < HDRS; i++) begin
      if (p_granted && next[i] != '0) next[i] = next[i] - 1'b1;
    end
    n = 32'(count);
    if (pop) begin
      for (int i = 0; i < HDRS - 1; i++) next[i] = next[i+1];
      n = n - 1;
    end
    if (push && n < HDRS) next[n] = push_before;
    return next;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!rst_n || clear) begin
      p_open_r <= '0;
      np_before_r <= '0;
      cpl_before_r <= '0;
      np_count_r <= '0;
      cpl_count_r <= '0;
    end else begin
      p_open_r <= p_before + COUNT_W'(enq[Q_P]);
      np_before_r <= advance(np_before_r, np_count_r, grant[Q_NP], enq[Q_NP], p_before, grant[Q_P]);
      cpl_before_r <= advance(
          cpl_before_r, cpl_count_r, grant[Q_CPL], enq[Q_CPL], cpl_ro ? '0 : p_before, grant[Q_P]
      );
      np_count_r <= np_count_r + (($clog2(
          HDRS + 1
      ))'(enq[Q_NP])) - (($clog2(
          HDRS + 1
      ))'(grant[Q_NP]));
      cpl_count_r <= cpl_count_r + (($clog2(
          HDRS + 1
      ))'(enq[Q_CPL])) - (($clog2(
          HDRS + 1
      ))'(grant[Q_CPL]));
    end
  end

  // A P head that may go on its own terms, and the grants other queues took
  // while it stayed so
  logic p_alone;
  logic [1:0] p_passed_r;

  assign p_alone = u_dut.head_valid[Q_P] && u_dut.credit_ok[Q_P] && u_dut.job_ready
      && !u_dut.hard_flush && !u_dut.stall_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || clear || grant[Q_P] || !p_alone) begin
      p_passed_r <= '0;
    end else if (grant != '0 && p_passed_r != '1) begin
      p_passed_r <= p_passed_r + 1'b1;
    end
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
`ifdef PROVE_NP
      // A NP TLP is granted only after every P TLP queued before it
      np_after_p : assert (!grant[Q_NP] || (np_count_r != '0 && np_before_r[0] == '0));
`ifdef LEMMAS
      // Helper invariants: the queue counts agree, and free requests have no
      // P TLP left before them
      np_counts :
      assert (32'(np_count_r) <= HDRS
                          && p_open_r == COUNT_W'(u_dut.p_tail_r - u_dut.p_head_r)
                          && 32'(np_count_r) == 32'(u_dut.np_free_r) + 32'(u_dut.np_attach_r[0])
                          + 32'(u_dut.np_attach_r[1]));
      np_free_front :
      assert ((u_dut.np_free_r == '0 || np_before_r[0] == '0)
                              && (u_dut.np_free_r < 2'd2 || np_before_r[1] == '0));
`endif
`endif
`ifdef PROVE_CPL
      // A completion without RO likewise
      cpl_after_p : assert (!grant[Q_CPL] || (cpl_count_r != '0 && cpl_before_r[0] == '0));
`ifdef LEMMAS
      // Helper invariants: the queue counts agree, and free completions have
      // no P TLP left before them
      cpl_counts :
      assert (32'(cpl_count_r) <= HDRS
                           && p_open_r == COUNT_W'(u_dut.p_tail_r - u_dut.p_head_r)
                           && cpl_count_r == u_dut.cpl_free_r + u_dut.cpl_wait_r);
      cpl_free_front :
      assert ((u_dut.cpl_free_r == '0 || cpl_before_r[0] == '0)
                               && (u_dut.cpl_free_r < 2'd2 || cpl_before_r[1] == '0));
`endif
`endif
`ifdef PROVE_P
      // A P head that may go is never left waiting for NP or CPL: some queue
      // is granted, and while it may go no more than two others before it
      p_free : assert ((!p_alone || grant != '0) && p_passed_r <= 2'd2);
`endif
    end
  end

  // REACHABILITY
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      cover (grant[Q_NP] && np_count_r == 2'd2 && np_before_r[1] != '0);
      cover (grant[Q_CPL] && cpl_count_r == 2'd2 && cpl_before_r[1] != '0);
      cover (grant[Q_P] && np_count_r != '0 && cpl_count_r != '0);
    end
  end

endmodule
