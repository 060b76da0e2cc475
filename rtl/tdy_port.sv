// One root port: link layer, receive path, transmit queues, outstanding requests, header and errors.
module tdy_port
  import tdy_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned PORT = 0,
    parameter bit P2P_EN = 1'b1,
    parameter bit ECRC_EN = 1'b1,
    parameter bit HOTPLUG_EN = 1'b1,
    parameter int unsigned REPLAY_BYTES = 16384,
    parameter int unsigned RXQ_BYTES = 16384,
    parameter int unsigned PFIFO_BYTES = 2048,
    parameter int unsigned RDBUF_BYTES = 8192,
    parameter int unsigned STAGE_BYTES = 1024
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,

    // MAC AND LINK
    input  logic                i_mac_rx_valid,
    input  tdy_mac_beat_t       i_mac_rx,
    output logic                o_mac_tx_valid,
    output tdy_mac_beat_t       o_mac_tx,
    input  logic                i_mac_tx_ready,
    input  logic                i_link_up,
    input  logic          [5:0] i_link_width,
    input  logic          [3:0] i_link_speed,
    output logic                o_link_retrain,
    output logic                o_link_hot_reset,
    output logic                o_link_disable,
    input  logic                i_slot_present,
    output logic          [3:0] o_intx,

    // CONTROL AND STATUS
    input  tdy_glb_ctl_t                    i_glb_ctl,
    input  tdy_port_ctl_t                   i_port_ctl,
    input  tdy_reg_wr_t                     i_reg_wr,
    output tdy_err_sts_t                    o_err_sts,
    output logic                            o_irq,
    output tdy_msg_sts_t                    o_msg_sts,
    input  tdy_bridge_cfg_t [NUM_PORTS-1:0] i_bridge,     // every port's bridge, for peer routing
    input  logic            [NUM_PORTS-1:0] i_port_up,
    output tdy_bridge_cfg_t                 o_bridge,
    output logic                            o_dl_up,
    output tdy_dl_state_e                   o_dl_state,
    output logic                            o_fence,
    output logic                            o_contained,
    output tdy_dpc_sts_t                    o_dpc_status,

    // OUTBOUND REQUESTS FROM tdy_axi_out
    input  logic                       i_txp_valid,
    input  tdy_tx_line_t               i_txp,
    output logic                       o_txp_ready,
    input  logic                       i_np_valid,
    input  tdy_np_req_t                i_np,
    output logic                       o_np_ready,
    output logic                       o_tag_free,
    output logic                       o_rsp_valid,
    output tdy_np_rsp_t                o_rsp,
    input  logic                       i_line_free_valid,
    input  logic          [       5:0] i_line_free_base,
    input  logic          [       3:0] i_line_free_count,
    input  logic                       i_cbuf_rd,
    input  logic          [       5:0] i_cbuf_addr,
    output logic          [LINE_W-1:0] o_cbuf_data,
    input  logic                       i_lcfg_valid,
    input  tdy_lcfg_req_t              i_lcfg,
    output logic                       o_lcfg_ready,
    output logic                       o_lcfg_rsp_valid,
    output logic          [      31:0] o_lcfg_rdata,

    // INBOUND DMA TO THE PAIR'S tdy_axi_mst
    output logic           o_aw_valid,
    output tdy_axi_req_t   o_aw,
    input  logic           i_aw_ready,
    output logic           o_w_valid,
    output tdy_axi_wbeat_t o_w,
    input  logic           i_w_ready,
    input  logic           i_b_valid,
    input  tdy_axi_bresp_t i_b,
    output logic           o_ar_valid,
    output tdy_axi_req_t   o_ar,
    input  logic           i_ar_ready,
    input  logic           i_r_valid,
    input  tdy_axi_rbeat_t i_r,

    // PEER TRAFFIC, to and from tdy_p2p (tied off in tdy_rc without P2P_EN)
    output logic         o_peer_p_valid,
    output tdy_rx_line_t o_peer_p,
    input  logic         i_peer_p_ready,
    output logic         o_peer_np_valid,
    output tdy_rx_line_t o_peer_np,
    input  logic         i_peer_np_ready,
    output logic         o_peer_cpl_valid,
    output tdy_rx_line_t o_peer_cpl,
    input  logic         i_peer_cpl_ready,
    input  logic         i_peer_txp_valid,
    input  tdy_tx_line_t i_peer_txp,
    output logic         o_peer_txp_ready,
    input  logic         i_peer_txn_valid,
    input  tdy_tx_line_t i_peer_txn,
    output logic         o_peer_txn_ready,
    input  logic         i_peer_txc_valid,
    input  tdy_tx_line_t i_peer_txc,
    output logic         o_peer_txc_ready,
    output logic         o_peer_np_drop_valid,
    output tdy_tlp_hdr_t o_peer_np_drop,
    input  logic         i_p2p_busy
);

  localparam int unsigned REPLAY_LINES = REPLAY_BYTES / (MAC_W / 8);
  localparam int unsigned RXQ_LINES = RXQ_BYTES / LINE_BYTES;
  localparam int unsigned PFIFO_LINES = PFIFO_BYTES / LINE_BYTES;
  localparam int unsigned STAMP_W = 16;

  // Advertised receive credits, sized to the receive buffer regions. The
  // posted credits cover one UpdateFC period plus the credit round trip at
  // 90 % of the link, which leaves the completion region its 132 lines.
  localparam int unsigned ADV_P_HDR = 22;
  localparam int unsigned ADV_P_DATA = 336;
  localparam int unsigned ADV_NP_HDR = 12;
  localparam int unsigned ADV_NP_DATA = 12;
  localparam int unsigned ADV_CPL_HDR = 0;
  localparam int unsigned ADV_CPL_DATA = 0;

  // Error sources of tdy_err, lower index logs first
  localparam int unsigned SRC_DLL = 0;
  localparam int unsigned SRC_CHK = 1;
  localparam int unsigned SRC_RXQ = 2;
  localparam int unsigned SRC_CPL = 3;
  localparam int unsigned SRC_TAG = 4;
  localparam int unsigned SRC_ORD = 5;
  localparam int unsigned SRC_INB = 6;
  localparam int unsigned SRC_MSG = 7;
  localparam int unsigned NUM_SOURCES = 8;

  logic [15:0] requester_id;
  assign requester_id = {i_glb_ctl.root_bus, 5'(PORT), 3'd0};

  tdy_err_evt_t [NUM_SOURCES-1:0] err_evt;

  // LINK REQUESTS
  logic cfg_link_disable;
  logic cfg_hot_reset;
  logic cfg_retrain;
  logic dll_retrain;
  logic dll_link_up;
  logic dpc_link_disable;
  logic link_disable;

  // Disable wins over hot reset and retrain
  assign link_disable = cfg_link_disable | dpc_link_disable;
  assign o_link_disable = link_disable;
  assign o_link_hot_reset = cfg_hot_reset & ~link_disable;
  assign o_link_retrain = (cfg_retrain | dll_retrain) & ~link_disable;

  // The link layer sees a disabled link as down, so no flow-control
  // initialisation starts on a link that stayed up through a block reset or
  // a containment trigger.
  assign dll_link_up = i_link_up & ~link_disable;

  // A link lost with the slot already empty is a removal, not a surprise down
  logic link_down_expected;
  assign link_down_expected = link_disable | cfg_hot_reset | (HOTPLUG_EN & ~i_slot_present);

  // DATA LINK LAYER
  logic                              rx_valid;
  tdy_rx_beat_t                      rx_beat;
  logic                              tx_valid;
  tdy_tx_beat_t                      tx_beat;
  logic                              tx_ready;
  // verilator lint_off UNUSEDSIGNAL
  // Only the ECRC stage reads the peer flag of a beat.
  logic                              tx_peer;
  // verilator lint_on UNUSEDSIGNAL
  logic                              dll_tx_valid;
  tdy_tx_beat_t                      dll_tx;
  logic                              dll_tx_ready;
  tdy_fc_limit_t  [NUM_FC_TYPES-1:0] fc_limit;
  tdy_fc_return_t                    fc_return;
  logic                              dl_up;
  logic                              pm_l1_req;
  localparam int unsigned PEER_READS = 16;
  logic                                    link_owe;
  tdy_tlp_hdr_t                            link_owe_hdr;
  logic         [$clog2(PEER_READS+1)-1:0] link_free;
  logic                                    link_hold;
  logic                                    link_drop_valid;
  tdy_tlp_hdr_t                            link_drop;

  tdy_dll #(
      .REPLAY_LINES(REPLAY_LINES),
      .ADV_P_HDR   (ADV_P_HDR),
      .ADV_P_DATA  (ADV_P_DATA),
      .ADV_NP_HDR  (ADV_NP_HDR),
      .ADV_NP_DATA (ADV_NP_DATA),
      .ADV_CPL_HDR (ADV_CPL_HDR),
      .ADV_CPL_DATA(ADV_CPL_DATA),
      .PEER_READS  (PEER_READS)
  ) u_dll (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_mac_rx_valid         (i_mac_rx_valid),
      .i_mac_rx               (i_mac_rx),
      .o_mac_tx_valid         (o_mac_tx_valid),
      .o_mac_tx               (o_mac_tx),
      .i_mac_tx_ready         (i_mac_tx_ready),
      .i_link_up              (dll_link_up),
      .i_link_down_expected   (link_down_expected),
      .o_retrain_req          (dll_retrain),
      .o_rx_valid             (rx_valid),
      .o_rx                   (rx_beat),
      .i_tx_valid             (dll_tx_valid),
      .i_tx                   (dll_tx),
      .o_tx_ready             (dll_tx_ready),
      .o_fc_limit             (fc_limit),
      .i_fc_return            (fc_return),
      .o_dl_state             (o_dl_state),
      .o_dl_up                (dl_up),
      .o_pm_l1_req            (pm_l1_req),
      .i_tx_owe               (link_owe),
      .i_tx_owe_hdr           (link_owe_hdr),
      .o_peer_free            (link_free),
      .i_peer_drop_hold       (link_hold),
      .o_peer_drop_valid      (link_drop_valid),
      .o_peer_drop            (link_drop),
      .i_replay_timer_cycles  (i_port_ctl.replay_timer_cycles),
      .i_acknak_timer_cycles  (i_port_ctl.acknak_timer_cycles),
      .i_updatefc_timer_cycles(i_port_ctl.updatefc_timer_cycles),
      .o_err_evt              (err_evt[SRC_DLL])
  );

  assign o_dl_up = dl_up;

  // RECEIVE CHECK STAGE
  logic            chk_valid;
  tdy_rx_beat_t    chk_beat;
  tdy_rx_desc_t    chk_desc;
  logic            chk_commit;
  logic            ovf_trigger_en;
  logic            ovf_fence;
  logic            cpl_fence_close;
  logic            chk_dpc_trigger;
  tdy_dpc_reason_e chk_dpc_reason;
  logic            dpc_fence_close;
  logic            dpc_fence_release;
  logic            err_msg_valid;
  tdy_err_msg_t    err_msg;

  tdy_inb_chk #(
      .NUM_PORTS(NUM_PORTS),
      .PORT     (PORT),
      .P2P_EN   (P2P_EN),
      .ECRC_EN  (ECRC_EN)
  ) u_chk (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dl_up         (dl_up),
      .i_rx_valid      (rx_valid),
      .i_rx            (rx_beat),
      .o_beat_valid    (chk_valid),
      .o_beat          (chk_beat),
      .o_desc          (chk_desc),
      .o_commit        (chk_commit),
      .o_ovf_trigger_en(ovf_trigger_en),
      .i_ovf_fence     (ovf_fence),
      .i_glb_ctl       (i_glb_ctl),
      .i_port_ctl      (i_port_ctl),
      .i_bridge        (i_bridge),
      .i_port_up       (i_port_up),
      .i_fence_close   (cpl_fence_close | dpc_fence_close),
      .i_fence_release (dpc_fence_release),
      .o_fence         (o_fence),
      .o_dpc_trigger   (chk_dpc_trigger),
      .o_dpc_reason    (chk_dpc_reason),
      .o_err_evt       (err_evt[SRC_CHK]),
      .o_err_msg_valid (err_msg_valid),
      .o_err_msg       (err_msg)
  );

  // RECEIVE BUFFER
  logic                       rxq_p_valid;
  tdy_rx_line_t               rxq_p;
  logic                       rxq_p_ready;
  logic                       rxq_np_valid;
  tdy_rx_line_t               rxq_np;
  logic         [STAMP_W-1:0] rxq_np_stamp;
  logic                       rxq_np_ready;
  logic                       rxq_cpl_valid;
  tdy_rx_line_t               rxq_cpl;
  logic         [STAMP_W-1:0] rxq_cpl_stamp;
  logic                       rxq_cpl_ready;

  tdy_rxq #(
      .LINES       (RXQ_LINES),
      .ADV_P_HDR   (ADV_P_HDR),
      .ADV_P_DATA  (ADV_P_DATA),
      .ADV_NP_HDR  (ADV_NP_HDR),
      .ADV_NP_DATA (ADV_NP_DATA),
      .ADV_CPL_HDR (ADV_CPL_HDR),
      .ADV_CPL_DATA(ADV_CPL_DATA),
      .STAMP_W     (STAMP_W)
  ) u_rxq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dl_up         (dl_up),
      .i_beat_valid    (chk_valid),
      .i_beat          (chk_beat),
      .i_desc          (chk_desc),
      .i_commit        (chk_commit),
      .i_ovf_trigger_en(ovf_trigger_en),
      .o_ovf_fence     (ovf_fence),
      .o_fc_return     (fc_return),
      .o_p_valid       (rxq_p_valid),
      .o_p             (rxq_p),
      .i_p_ready       (rxq_p_ready),
      .o_np_valid      (rxq_np_valid),
      .o_np            (rxq_np),
      .o_np_stamp      (rxq_np_stamp),
      .i_np_ready      (rxq_np_ready),
      .o_cpl_valid     (rxq_cpl_valid),
      .o_cpl           (rxq_cpl),
      .o_cpl_stamp     (rxq_cpl_stamp),
      .i_cpl_ready     (rxq_cpl_ready),
      .o_err_evt       (err_evt[SRC_RXQ])
  );

  // RECEIVE ORDERING
  logic                       rx_cpl_valid;
  tdy_rx_line_t               rx_cpl;
  logic                       rx_cpl_ready;
  logic                       host_wr_valid;
  tdy_rx_line_t               host_wr;
  logic         [STAMP_W-1:0] host_wr_seq;
  logic                       host_wr_ready;
  logic                       host_rd_valid;
  tdy_rx_line_t               host_rd;
  logic                       host_rd_ready;
  logic                       ur_valid;
  tdy_rx_line_t               ur_line;
  logic                       ur_ready;
  logic                       p_retire_valid;
  logic         [        5:0] p_retire_slot;
  logic                       msg_valid;
  tdy_rx_line_t               msg_line;
  logic         [STAMP_W-1:0] msg_seq;
  logic                       msg_ready;
  logic                       msi_issued;
  logic         [STAMP_W-1:0] retire_seq;

  // verilator lint_off PINCONNECTEMPTY
  // tdy_p2p keeps its own order and takes no sequence number
  tdy_ord_rx #(
      .STAMP_W        (STAMP_W),
      .HOST_RETIRE_EXT(1'b1),
      .MSI_ISSUE_EXT  (1'b1)
  ) u_ord_rx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dl_up         (dl_up),
      .i_p_valid       (rxq_p_valid),
      .i_p             (rxq_p),
      .o_p_ready       (rxq_p_ready),
      .i_np_valid      (rxq_np_valid),
      .i_np            (rxq_np),
      .i_np_stamp      (rxq_np_stamp),
      .o_np_ready      (rxq_np_ready),
      .i_cpl_valid     (rxq_cpl_valid),
      .i_cpl           (rxq_cpl),
      .i_cpl_stamp     (rxq_cpl_stamp),
      .o_cpl_ready     (rxq_cpl_ready),
      .o_host_wr_valid (host_wr_valid),
      .o_host_wr       (host_wr),
      .o_host_wr_seq   (host_wr_seq),
      .i_host_wr_ready (host_wr_ready),
      .o_msg_valid     (msg_valid),
      .o_msg           (msg_line),
      .o_msg_seq       (msg_seq),
      .i_msg_ready     (msg_ready),
      .o_peer_p_valid  (o_peer_p_valid),
      .o_peer_p        (o_peer_p),
      .o_peer_p_seq    (),
      .i_peer_p_ready  (i_peer_p_ready),
      .o_host_rd_valid (host_rd_valid),
      .o_host_rd       (host_rd),
      .i_host_rd_ready (host_rd_ready),
      .o_peer_np_valid (o_peer_np_valid),
      .o_peer_np       (o_peer_np),
      .i_peer_np_ready (i_peer_np_ready),
      .o_ur_valid      (ur_valid),
      .o_ur            (ur_line),
      .i_ur_ready      (ur_ready),
      .o_cpl_valid     (rx_cpl_valid),
      .o_cpl           (rx_cpl),
      .i_cpl_ready     (rx_cpl_ready),
      .i_p_retire_valid(p_retire_valid),
      .i_p_retire_slot (p_retire_slot),
      .i_msi_issued    (msi_issued),
      .o_retire_seq    (retire_seq)
  );
  // verilator lint_on PINCONNECTEMPTY

  // COMPLETION SPLIT
  // The check stage gives a completion for a requester behind another port a
  // peer route, the same on every line.
  logic         rx_cpl_peer;
  logic         cpl_valid;
  tdy_rx_line_t cpl_line;
  logic         cpl_ready;

  assign rx_cpl_peer = rx_cpl.desc.route inside {ROUTE_PEER0, ROUTE_PEER1, ROUTE_PEER2, ROUTE_PEER3};
  assign cpl_valid = rx_cpl_valid && !rx_cpl_peer;
  assign cpl_line = rx_cpl;
  assign o_peer_cpl_valid = rx_cpl_valid && rx_cpl_peer;
  assign o_peer_cpl = rx_cpl;
  assign rx_cpl_ready = rx_cpl_peer ? i_peer_cpl_ready : cpl_ready;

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

  assign tx_flush = ~dl_up | o_contained;

  logic         [2:0] txp_in_valid;
  tdy_tx_line_t [2:0] txp_in;
  logic         [2:0] txp_in_ready;
  logic               txp_valid;
  tdy_tx_line_t       txp_line;
  logic               txp_ready;
  logic               msg_txp_valid;
  tdy_tx_line_t       msg_txp;
  logic               msg_txp_ready;

  assign txp_in_valid[TXP_AXI] = i_txp_valid;
  assign txp_in[TXP_AXI] = i_txp;
  assign txp_in_valid[TXP_MSG] = msg_txp_valid;
  assign txp_in[TXP_MSG] = msg_txp;
  assign txp_in_valid[TXP_PEER] = i_peer_txp_valid;
  assign txp_in[TXP_PEER] = i_peer_txp;
  assign o_txp_ready = txp_in_ready[TXP_AXI];
  assign msg_txp_ready = txp_in_ready[TXP_MSG];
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
  logic               tag_txn_valid;
  tdy_tx_line_t       tag_txn;
  logic               tag_txn_ready;
  logic               txn_valid;
  tdy_tx_line_t       txn_line;
  logic               txn_ready;

  assign txn_in_valid[TX_OWN] = tag_txn_valid;
  assign txn_in[TX_OWN] = tag_txn;
  assign txn_in_valid[TX_PEER] = i_peer_txn_valid;
  assign txn_in[TX_PEER] = i_peer_txn;
  assign tag_txn_ready = txn_in_ready[TX_OWN];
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
  logic               inb_txc_valid;
  tdy_tx_line_t       inb_txc;
  logic               inb_txc_ready;
  logic               txc_valid;
  tdy_tx_line_t       txc_line;
  logic               txc_ready;

  assign txc_in_valid[TX_OWN] = inb_txc_valid;
  assign txc_in[TX_OWN] = inb_txc;
  assign txc_in_valid[TX_PEER] = i_peer_txc_valid;
  assign txc_in[TX_PEER] = i_peer_txc;
  assign inb_txc_ready = txc_in_ready[TX_OWN];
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

  // INBOUND DMA
  logic              inb_idle;
  logic              msi_wr_valid;
  tdy_msi_wr_t       msi_wr;
  logic              msi_wr_ready;
  logic              msi_aw_done;
  logic              msi_b_done;
  logic        [1:0] msi_bresp;

  tdy_inb #(
      .PORT       (PORT),
      .STAMP_W    (STAMP_W),
      .STAGE_BYTES(STAGE_BYTES),
      .RDBUF_BYTES(RDBUF_BYTES)
  ) u_inb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dl_up         (dl_up),
      .i_contained     (o_contained),
      .i_glb_ctl       (i_glb_ctl),
      .i_bridge        (o_bridge),
      .i_host_wr_valid (host_wr_valid),
      .i_host_wr       (host_wr),
      .i_host_wr_seq   (host_wr_seq),
      .o_host_wr_ready (host_wr_ready),
      .i_host_rd_valid (host_rd_valid),
      .i_host_rd       (host_rd),
      .o_host_rd_ready (host_rd_ready),
      .i_ur_valid      (ur_valid),
      .i_ur            (ur_line),
      .o_ur_ready      (ur_ready),
      .o_p_retire_valid(p_retire_valid),
      .o_p_retire_slot (p_retire_slot),
      .i_msi_wr_valid  (msi_wr_valid),
      .i_msi_wr        (msi_wr),
      .o_msi_wr_ready  (msi_wr_ready),
      .o_msi_aw_done   (msi_aw_done),
      .o_msi_b_done    (msi_b_done),
      .o_msi_bresp     (msi_bresp),
      .o_aw_valid      (o_aw_valid),
      .o_aw            (o_aw),
      .i_aw_ready      (i_aw_ready),
      .o_w_valid       (o_w_valid),
      .o_w             (o_w),
      .i_w_ready       (i_w_ready),
      .i_b_valid       (i_b_valid),
      .i_b             (i_b),
      .o_ar_valid      (o_ar_valid),
      .o_ar            (o_ar),
      .i_ar_ready      (i_ar_ready),
      .i_r_valid       (i_r_valid),
      .i_r             (i_r),
      .o_txc_valid     (inb_txc_valid),
      .o_txc           (inb_txc),
      .i_txc_ready     (inb_txc_ready),
      .o_idle          (inb_idle),
      .o_err_evt       (err_evt[SRC_INB])
  );

  // TRANSMIT QUEUES
  logic tx_stall;

  tdy_ord_tx #(
      .PFIFO_LINES(PFIFO_LINES),
      .LINK_READS (PEER_READS)
  ) u_ord_tx (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_tick_1us          (i_tick_1us),
      .i_dl_up             (dl_up),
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
      .i_fc_limit          (fc_limit),
      .i_tx_stall_us       (i_port_ctl.tx_stall_us),
      .o_stall             (tx_stall),
      .o_err_evt           (err_evt[SRC_ORD]),
      .i_link_take         (dll_tx_valid && dll_tx_ready && dll_tx.sop),
      .o_link_owe          (link_owe),
      .o_link_owe_hdr      (link_owe_hdr),
      .i_link_free         (link_free),
      .i_link_drop_valid   (link_drop_valid),
      .i_link_drop         (link_drop),
      .o_link_hold         (link_hold),
      .o_peer_np_drop_valid(o_peer_np_drop_valid),
      .o_peer_np_drop      (o_peer_np_drop)
  );

  // TRANSMIT DIGEST
  if (ECRC_EN) begin : g_ecrc_gen
    tdy_ecrc_gen u_ecrc_gen (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_flush   (~dl_up | o_contained),
        .i_enable  (i_port_ctl.ecrc_gen_en),
        .i_tx_valid(tx_valid),
        .i_tx      (tx_beat),
        .i_tx_peer (tx_peer),
        .o_tx_ready(tx_ready),
        .o_tx_valid(dll_tx_valid),
        .o_tx      (dll_tx),
        .i_tx_ready(dll_tx_ready)
    );
  end else begin : g_no_ecrc_gen
    assign dll_tx_valid = tx_valid;
    assign dll_tx       = tx_beat;
    assign tx_ready     = dll_tx_ready;
  end

  // OUTSTANDING REQUESTS
  logic            [TAG_ENTRIES-1:0]                live;
  logic            [TAG_ENTRIES-1:0][TAG_GEN_W-1:0] live_gen;
  logic                                             alloc_valid;
  logic            [TAG_ENTRY_W-1:0]                alloc_entry;
  logic            [       BCNT_W:0]                alloc_bytes;
  logic            [            6:0]                alloc_lower_addr;
  logic            [            5:0]                alloc_lane;
  logic            [            5:0]                alloc_line_base;
  logic                                             alloc_read;
  logic                                             alloc_cfg;
  logic                                             upd_valid;
  logic            [TAG_ENTRY_W-1:0]                upd_entry;
  logic            [  TAG_GEN_W-1:0]                upd_gen;
  logic                                             upd_crs;
  tdy_rsp_status_e                                  upd_status;
  logic                                             dpc_flush;
  tdy_rsp_status_e                                  dpc_flush_status;
  logic                                             walk_busy;

  // A transmit stall also flushes the tag table through tdy_dpc, so the
  // requests the queues held are answered now, not at their timeout.
  tdy_tag u_tag (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_tick_1us        (i_tick_1us),
      .i_flush           (~dl_up | dpc_flush),
      .i_flush_status    (dpc_flush_status),
      .o_flush_active    (walk_busy),
      .i_np_valid        (i_np_valid),
      .i_np              (i_np),
      .o_np_ready        (o_np_ready),
      .o_tag_free        (o_tag_free),
      .o_txn_valid       (tag_txn_valid),
      .o_txn             (tag_txn),
      .i_txn_ready       (tag_txn_ready),
      .o_rsp_valid       (o_rsp_valid),
      .o_rsp             (o_rsp),
      .i_line_free_valid (i_line_free_valid),
      .i_line_free_base  (i_line_free_base),
      .i_line_free_count (i_line_free_count),
      .o_live            (live),
      .o_live_gen        (live_gen),
      .o_alloc_valid     (alloc_valid),
      .o_alloc_entry     (alloc_entry),
      .o_alloc_bytes     (alloc_bytes),
      .o_alloc_lower_addr(alloc_lower_addr),
      .o_alloc_lane      (alloc_lane),
      .o_alloc_line_base (alloc_line_base),
      .o_alloc_read      (alloc_read),
      .o_alloc_cfg       (alloc_cfg),
      .i_upd_valid       (upd_valid),
      .i_upd_entry       (upd_entry),
      .i_upd_gen         (upd_gen),
      .i_upd_crs         (upd_crs),
      .i_upd_status      (upd_status),
      .i_bridge          (o_bridge),
      .i_cto_disable     (i_port_ctl.cto_disable),
      .i_cto_us          (i_port_ctl.cto_us),
      .i_crs_interval_us (i_port_ctl.crs_interval_us),
      .i_crs_limit_us    (i_port_ctl.crs_limit_us),
      .o_err_evt         (err_evt[SRC_TAG])
  );

  // COMPLETIONS
  tdy_cpl u_cpl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cpl_valid       (cpl_valid),
      .i_cpl             (cpl_line),
      .o_cpl_ready       (cpl_ready),
      .i_cbuf_rd         (i_cbuf_rd),
      .i_cbuf_addr       (i_cbuf_addr),
      .o_cbuf_data       (o_cbuf_data),
      .i_live            (live),
      .i_live_gen        (live_gen),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_entry     (alloc_entry),
      .i_alloc_bytes     (alloc_bytes),
      .i_alloc_lower_addr(alloc_lower_addr),
      .i_alloc_lane      (alloc_lane),
      .i_alloc_line_base (alloc_line_base),
      .i_alloc_read      (alloc_read),
      .i_alloc_cfg       (alloc_cfg),
      .o_upd_valid       (upd_valid),
      .o_upd_entry       (upd_entry),
      .o_upd_gen         (upd_gen),
      .o_upd_crs         (upd_crs),
      .o_upd_status      (upd_status),
      .i_requester_id    (requester_id),
      .i_bridge          (o_bridge),
      .i_port_ctl        (i_port_ctl),
      .o_fence_close     (cpl_fence_close),
      .o_err_evt         (err_evt[SRC_CPL])
  );

  // CONFIGURATION HEADER
  tdy_cfg_msg_t cfg_msg;
  tdy_msg_cfg_t msg_cfg;

  tdy_cfg #(
      .PORT      (PORT),
      .HOTPLUG_EN(HOTPLUG_EN)
  ) u_cfg (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lcfg_valid    (i_lcfg_valid),
      .i_lcfg          (i_lcfg),
      .o_lcfg_ready    (o_lcfg_ready),
      .o_lcfg_rsp_valid(o_lcfg_rsp_valid),
      .o_lcfg_rdata    (o_lcfg_rdata),
      .o_bridge        (o_bridge),
      .o_msg           (cfg_msg),
      .i_msg           (msg_cfg),
      .i_link_up       (i_link_up),
      .i_link_width    (i_link_width),
      .i_link_speed    (i_link_speed),
      .i_dl_up         (dl_up),
      .i_slot_present  (i_slot_present),
      .o_link_retrain  (cfg_retrain),
      .o_link_disable  (cfg_link_disable),
      .o_hot_reset     (cfg_hot_reset)
  );

  // ERRORS
  logic            err_irq;
  logic            err_dpc_trigger;
  tdy_dpc_reason_e err_dpc_reason;

  tdy_err #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_err (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_evt          (err_evt),
      .i_err_msg_valid(err_msg_valid),
      .i_err_msg      (err_msg),
      .i_requester_id (requester_id),
      .i_port_ctl     (i_port_ctl),
      .i_bridge       (o_bridge),
      .i_reg_wr       (i_reg_wr),
      .o_sts          (o_err_sts),
      .o_irq          (err_irq),
      .o_dpc_trigger  (err_dpc_trigger),
      .o_dpc_reason   (err_dpc_reason)
  );

  // CONTAINMENT
  // An error that tdy_cpl finds closes the fence at detection and is a
  // trigger of its own, so a closed fence always comes with containment.
  logic            dpc_trigger;
  tdy_dpc_reason_e dpc_reason;
  logic            dpc_irq;

  assign dpc_trigger = chk_dpc_trigger | cpl_fence_close;
  assign dpc_reason  = chk_dpc_trigger ? chk_dpc_reason : DPC_UNC_ERROR;

  tdy_dpc u_dpc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chk_trigger  (dpc_trigger),
      .i_chk_reason   (dpc_reason),
      .i_err_trigger  (err_dpc_trigger),
      .i_err_reason   (err_dpc_reason),
      .i_stall        (tx_stall),
      .i_port_ctl     (i_port_ctl),
      .i_reg_wr       (i_reg_wr),
      .i_link_up      (i_link_up),
      .i_walk_busy    (walk_busy),
      .i_inb_idle     (inb_idle),
      .i_p2p_busy     (i_p2p_busy),
      .o_contained    (o_contained),
      .o_flush        (dpc_flush),
      .o_flush_status (dpc_flush_status),
      .o_link_disable (dpc_link_disable),
      .o_fence_close  (dpc_fence_close),
      .o_fence_release(dpc_fence_release),
      .o_status       (o_dpc_status),
      .o_irq          (dpc_irq)
  );

  assign o_irq = err_irq | dpc_irq;

  // MESSAGES
  tdy_msg #(
      .PORT      (PORT),
      .HOTPLUG_EN(HOTPLUG_EN),
      .STAMP_W   (STAMP_W)
  ) u_msg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick_1us    (i_tick_1us),
      .i_msg_valid   (msg_valid),
      .i_msg         (msg_line),
      .i_msg_seq     (msg_seq),
      .o_msg_ready   (msg_ready),
      .i_retire_seq  (retire_seq),
      .o_msi_issued  (msi_issued),
      .o_msi_wr_valid(msi_wr_valid),
      .o_msi_wr      (msi_wr),
      .i_msi_wr_ready(msi_wr_ready),
      .i_msi_aw_done (msi_aw_done),
      .i_msi_b_done  (msi_b_done),
      .i_msi_bresp   (msi_bresp),
      .o_txp_valid   (msg_txp_valid),
      .o_txp         (msg_txp),
      .i_txp_ready   (msg_txp_ready),
      .i_pm_l1_req   (pm_l1_req),
      .i_dl_up       (dl_up),
      .i_contained   (o_contained),
      .i_glb_ctl     (i_glb_ctl),
      .i_port_ctl    (i_port_ctl),
      .i_reg_wr      (i_reg_wr),
      .i_cfg         (cfg_msg),
      .o_cfg         (msg_cfg),
      .i_err_irq     (err_irq),
      .i_dpc_irq     (dpc_irq),
      .o_sts         (o_msg_sts),
      .o_intx        (o_intx),
      .o_err_evt     (err_evt[SRC_MSG])
  );

endmodule
