// Transmit side of one root port: queue input merges, transmit queues and the ECRC stage.
module tdy_port_tx
  import tdy_pkg::*;
#(
    parameter bit ECRC_EN = 1'b1,
    parameter int unsigned BEAT_W = MAC_W,
    parameter int unsigned PFIFO_LINES = 32,
    parameter int unsigned LINK_READS = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,
    input logic i_dl_up,
    input logic i_contained,

    // verilator lint_off UNUSEDSIGNAL
    // Only the stall limit and the ECRC generation enable are used here.
    input tdy_port_ctl_t i_port_ctl,
    // verilator lint_on UNUSEDSIGNAL

    // POSTED WRITERS
    input  logic         i_txp_valid,
    input  tdy_tx_line_t i_txp,
    output logic         o_txp_ready,
    input  logic         i_msg_txp_valid,
    input  tdy_tx_line_t i_msg_txp,
    output logic         o_msg_txp_ready,
    input  logic         i_peer_txp_valid,
    input  tdy_tx_line_t i_peer_txp,
    output logic         o_peer_txp_ready,

    // NON-POSTED WRITERS
    input  logic         i_tag_txn_valid,
    input  tdy_tx_line_t i_tag_txn,
    output logic         o_tag_txn_ready,
    input  logic         i_peer_txn_valid,
    input  tdy_tx_line_t i_peer_txn,
    output logic         o_peer_txn_ready,

    // COMPLETION WRITERS
    input  logic         i_inb_txc_valid,
    input  tdy_tx_line_t i_inb_txc,
    output logic         o_inb_txc_ready,
    input  logic         i_peer_txc_valid,
    input  tdy_tx_line_t i_peer_txc,
    output logic         o_peer_txc_ready,

    // TO AND FROM tdy_dll
    output logic                             o_tx_valid,
    output tdy_tx_beat_t                     o_tx,
    input  logic                             i_tx_ready,
    input  tdy_fc_limit_t [NUM_FC_TYPES-1:0] i_fc_limit,

    output logic         o_stall,
    output tdy_err_evt_t o_ord_err_evt,

    // PEER READS HELD BY tdy_dll
    input  logic                                    i_link_take,
    output logic                                    o_link_owe,
    output tdy_tlp_hdr_t                            o_link_owe_hdr,
    input  logic         [$clog2(LINK_READS+1)-1:0] i_link_free,
    input  logic                                    i_link_drop_valid,
    input  tdy_tlp_hdr_t                            i_link_drop,
    output logic                                    o_link_hold,

    output logic         o_peer_np_drop_valid,
    output tdy_tlp_hdr_t o_peer_np_drop
);

  // TRANSMIT MERGES
  // Each queue input is shared round robin at TLP boundaries: posted by
  // tdy_axi_out, tdy_msg and tdy_p2p, non-posted by tdy_tag and tdy_p2p, and
  // completions by tdy_inb and tdy_p2p.
  // tdy_p2p drops the rest of a TLP that a flush of this port cut.
  localparam int unsigned TXP_AXI = 0;
  localparam int unsigned TXP_MSG = 1;
  localparam int unsigned TXP_PEER = 2;
  localparam int unsigned TX_OWN = 0;
  localparam int unsigned TX_PEER = 1;

  logic tx_flush;

  assign tx_flush = ~i_dl_up | i_contained;

  logic         [2:0] txp_in_valid;
  tdy_tx_line_t [2:0] txp_in;
  logic         [2:0] txp_in_ready;
  logic               txp_valid;
  tdy_tx_line_t       txp_line;
  logic               txp_ready;

  assign txp_in_valid[TXP_AXI] = i_txp_valid;
  assign txp_in[TXP_AXI] = i_txp;
  assign txp_in_valid[TXP_MSG] = i_msg_txp_valid;
  assign txp_in[TXP_MSG] = i_msg_txp;
  assign txp_in_valid[TXP_PEER] = i_peer_txp_valid;
  assign txp_in[TXP_PEER] = i_peer_txp;
  assign o_txp_ready = txp_in_ready[TXP_AXI];
  assign o_msg_txp_ready = txp_in_ready[TXP_MSG];
  assign o_peer_txp_ready = txp_in_ready[TXP_PEER];

  tdy_tx_merge #(
      .INPUTS(3),
      .CUT   (3'(1) << TXP_PEER)
  ) u_txp_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(tx_flush),
      .i_valid(txp_in_valid),
      .i_line (txp_in),
      .o_ready(txp_in_ready),
      .o_valid(txp_valid),
      .o_line (txp_line),
      .i_ready(txp_ready)
  );

  logic         [1:0] txn_in_valid;
  tdy_tx_line_t [1:0] txn_in;
  logic         [1:0] txn_in_ready;
  logic               txn_valid;
  tdy_tx_line_t       txn_line;
  logic               txn_ready;

  assign txn_in_valid[TX_OWN] = i_tag_txn_valid;
  assign txn_in[TX_OWN] = i_tag_txn;
  assign txn_in_valid[TX_PEER] = i_peer_txn_valid;
  assign txn_in[TX_PEER] = i_peer_txn;
  assign o_tag_txn_ready = txn_in_ready[TX_OWN];
  assign o_peer_txn_ready = txn_in_ready[TX_PEER];

  tdy_tx_merge #(
      .INPUTS(2),
      .CUT   (2'(1) << TX_PEER)
  ) u_txn_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(tx_flush),
      .i_valid(txn_in_valid),
      .i_line (txn_in),
      .o_ready(txn_in_ready),
      .o_valid(txn_valid),
      .o_line (txn_line),
      .i_ready(txn_ready)
  );

  logic         [1:0] txc_in_valid;
  tdy_tx_line_t [1:0] txc_in;
  logic         [1:0] txc_in_ready;
  logic               txc_valid;
  tdy_tx_line_t       txc_line;
  logic               txc_ready;

  assign txc_in_valid[TX_OWN] = i_inb_txc_valid;
  assign txc_in[TX_OWN] = i_inb_txc;
  assign txc_in_valid[TX_PEER] = i_peer_txc_valid;
  assign txc_in[TX_PEER] = i_peer_txc;
  assign o_inb_txc_ready = txc_in_ready[TX_OWN];
  assign o_peer_txc_ready = txc_in_ready[TX_PEER];

  tdy_tx_merge #(
      .INPUTS(2),
      .CUT   (2'(1) << TX_PEER)
  ) u_txc_merge (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(tx_flush),
      .i_valid(txc_in_valid),
      .i_line (txc_in),
      .o_ready(txc_in_ready),
      .o_valid(txc_valid),
      .o_line (txc_line),
      .i_ready(txc_ready)
  );

  // TRANSMIT QUEUES
  logic         tx_valid;
  tdy_tx_beat_t tx_beat;
  logic         tx_ready;
  // verilator lint_off UNUSEDSIGNAL
  // Only the ECRC stage reads the peer flag of a beat.
  logic         tx_peer;
  // verilator lint_on UNUSEDSIGNAL

  tdy_ord_tx #(
      .BEAT_W     (BEAT_W),
      .PFIFO_LINES(PFIFO_LINES),
      .LINK_READS (LINK_READS)
  ) u_ord_tx (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_tick_1us          (i_tick_1us),
      .i_dl_up             (i_dl_up),
      .i_flush             (tx_flush),
      .i_txp_valid         (txp_valid),
      .i_txp               (txp_line),
      .o_txp_ready         (txp_ready),
      .i_txn_valid         (txn_valid),
      .i_txn               (txn_line),
      .o_txn_ready         (txn_ready),
      .i_txc_valid         (txc_valid),
      .i_txc               (txc_line),
      .o_txc_ready         (txc_ready),
      .o_tx_valid          (tx_valid),
      .o_tx                (tx_beat),
      .o_tx_peer           (tx_peer),
      .i_tx_ready          (tx_ready),
      .i_fc_limit          (i_fc_limit),
      .i_tx_stall_us       (i_port_ctl.tx_stall_us),
      .o_stall             (o_stall),
      .o_err_evt           (o_ord_err_evt),
      .i_link_take         (i_link_take),
      .o_link_owe          (o_link_owe),
      .o_link_owe_hdr      (o_link_owe_hdr),
      .i_link_free         (i_link_free),
      .i_link_drop_valid   (i_link_drop_valid),
      .i_link_drop         (i_link_drop),
      .o_link_hold         (o_link_hold),
      .o_peer_np_drop_valid(o_peer_np_drop_valid),
      .o_peer_np_drop      (o_peer_np_drop)
  );

  // TRANSMIT DIGEST
  if (ECRC_EN) begin : g_ecrc_gen
    tdy_ecrc_gen #(
        .BEAT_W(BEAT_W)
    ) u_ecrc_gen (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_flush   (tx_flush),
        .i_enable  (i_port_ctl.ecrc_gen_en),
        .i_tx_valid(tx_valid),
        .i_tx      (tx_beat),
        .i_tx_peer (tx_peer),
        .o_tx_ready(tx_ready),
        .o_tx_valid(o_tx_valid),
        .o_tx      (o_tx),
        .i_tx_ready(i_tx_ready)
    );
  end else begin : g_no_ecrc_gen
    assign o_tx_valid = tx_valid;
    assign o_tx       = tx_beat;
    assign tx_ready   = i_tx_ready;
  end

endmodule
