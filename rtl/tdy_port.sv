// One root port: link layer, receive and transmit sides, inbound DMA, outstanding requests and control.
module tdy_port
  import tdy_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned PORT = 0,
    parameter int unsigned BEAT_W = MAC_W,  // link datapath, MAC_W or LINK_W
    parameter bit P2P_EN = 1'b1,
    parameter bit ECRC_EN = 1'b1,
    parameter bit HOTPLUG_EN = 1'b1,
    parameter int unsigned REPLAY_BYTES = 16384,
    parameter int unsigned RXQ_BYTES = 16384,
    parameter int unsigned PFIFO_BYTES = 2048,
    parameter int unsigned RDBUF_BYTES = 65536,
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
    input  logic         i_p2p_busy,

    // PEER COMPLETIONS OF THIS PORT TAKEN BY THE REQUESTER PORTS
    input  logic         [NUM_PORTS-1:0] i_peer_cpl_taken,
    input  tdy_tlp_hdr_t [NUM_PORTS-1:0] i_peer_cpl_taken_hdr,
    input  logic                         i_peer_cpl_held,   // one may still be taken
    output logic                         o_peer_link_busy   // tdy_dll still reports peer reads
);

  localparam int unsigned RXQ_LINES = RXQ_BYTES / LINE_BYTES;
  localparam int unsigned PFIFO_LINES = PFIFO_BYTES / LINE_BYTES;
  localparam int unsigned STAMP_W = 16;

  // Advertised receive credits, sized to the receive buffer regions. The
  // posted credits cover one UpdateFC period plus the credit round trip at
  // 90 % of the link, which leaves the completion region its 132 lines. A
  // 512-bit port advertises credits for a x8 link in either mode.
  localparam bit WIDE = (BEAT_W == LINK_W);
  localparam int unsigned ADV_P_HDR = WIDE ? X8_ADV_P_HDR : 22;
  localparam int unsigned ADV_P_DATA = WIDE ? X8_ADV_P_DATA : 336;
  localparam int unsigned ADV_NP_HDR = WIDE ? X8_ADV_NP_HDR : 12;
  localparam int unsigned ADV_NP_DATA = WIDE ? X8_ADV_NP_DATA : 12;
  localparam int unsigned ADV_CPL_HDR = 0;
  localparam int unsigned ADV_CPL_DATA = 0;

  // Reads of the port and peer reads to it share the completion region less
  // one line for each non-posted write the port may hold.
  localparam int unsigned NP_WRITE_SLOTS = 4;
  localparam int unsigned PEER_SLOTS = 16;
  localparam int unsigned ROOM_LINES = RXQ_LINES - tdy_rx_worst_lines(
      ADV_P_HDR, ADV_P_DATA, 256
  ) - tdy_rx_worst_lines(
      ADV_NP_HDR, ADV_NP_DATA, 2
  ) - NP_WRITE_SLOTS;

  logic [15:0] requester_id;
  assign requester_id = {i_glb_ctl.root_bus, 5'(PORT), 3'd0};

  // Error events of tdy_err
  tdy_err_evt_t                      dll_err_evt;
  tdy_err_evt_t                      chk_err_evt;
  tdy_err_evt_t                      rxq_err_evt;
  tdy_err_evt_t                      cpl_err_evt;
  tdy_err_evt_t                      tag_err_evt;
  tdy_err_evt_t                      ord_err_evt;
  tdy_err_evt_t                      inb_wr_err_evt;
  tdy_err_evt_t                      inb_rd_err_evt;

  // DATA LINK LAYER
  logic                              dll_link_up;
  logic                              link_down_expected;
  logic                              dll_retrain;
  logic                              rx_valid;
  tdy_rx_beat_t                      rx_beat;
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

  // LINK BEATS
  // An even port takes its x4 MAC's beats two at a time, so that its 512-bit
  // datapath runs at half its beat rate.
  logic           link_rx_valid;
  tdy_link_beat_t link_rx;
  logic           link_tx_valid;
  tdy_link_beat_t link_tx;
  logic           link_tx_ready;

  if (WIDE) begin : g_wide
    tdy_mac_pack u_pack (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_link_up(dll_link_up),
        .i_valid  (i_mac_rx_valid),
        .i_beat   (i_mac_rx),
        .o_valid  (link_rx_valid),
        .o_beat   (link_rx)
    );

    tdy_mac_unpack u_unpack (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_link_up(dll_link_up),
        .i_valid  (link_tx_valid),
        .i_beat   (link_tx),
        .o_ready  (link_tx_ready),
        .o_valid  (o_mac_tx_valid),
        .o_beat   (o_mac_tx),
        .i_ready  (i_mac_tx_ready)
    );
  end else begin : g_narrow
    always_comb begin
      link_rx                    = '0;
      link_rx.sop                = i_mac_rx.sop;
      link_rx.eop                = i_mac_rx.eop;
      link_rx.dllp               = i_mac_rx.dllp;
      link_rx.err                = i_mac_rx.err;
      link_rx.end_dw             = LINK_END_W'(i_mac_rx.end_dw);
      link_rx.data[MAC_W-1:0]    = i_mac_rx.data;
    end

    assign link_rx_valid   = i_mac_rx_valid;
    assign o_mac_tx_valid  = link_tx_valid;
    assign o_mac_tx.sop    = link_tx.sop;
    assign o_mac_tx.eop    = link_tx.eop;
    assign o_mac_tx.dllp   = link_tx.dllp;
    assign o_mac_tx.err    = link_tx.err;
    assign o_mac_tx.end_dw = MAC_END_W'(link_tx.end_dw);
    assign o_mac_tx.data   = link_tx.data[MAC_W-1:0];
    assign link_tx_ready   = i_mac_tx_ready;
  end

  tdy_dll #(
      .BEAT_W      (BEAT_W),
      .REPLAY_BYTES(REPLAY_BYTES),
      .ADV_P_HDR   (ADV_P_HDR),
      .ADV_P_DATA  (ADV_P_DATA),
      .ADV_NP_HDR  (ADV_NP_HDR),
      .ADV_NP_DATA (ADV_NP_DATA),
      .ADV_CPL_HDR (ADV_CPL_HDR),
      .ADV_CPL_DATA(ADV_CPL_DATA),
      .PEER_READS  (PEER_READS),
      .PEER_CPLS   (NUM_PORTS)
  ) u_dll (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_mac_rx_valid         (link_rx_valid),
      .i_mac_rx               (link_rx),
      .o_mac_tx_valid         (link_tx_valid),
      .o_mac_tx               (link_tx),
      .i_mac_tx_ready         (link_tx_ready),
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
      .i_peer_cpl_taken       (i_peer_cpl_taken),
      .i_peer_cpl_taken_hdr   (i_peer_cpl_taken_hdr),
      .i_peer_cpl_held        (i_peer_cpl_held),
      .o_peer_busy            (o_peer_link_busy),
      .i_replay_timer_cycles  (i_port_ctl.replay_timer_cycles),
      .i_acknak_timer_cycles  (i_port_ctl.acknak_timer_cycles),
      .i_updatefc_timer_cycles(i_port_ctl.updatefc_timer_cycles),
      .o_err_evt              (dll_err_evt)
  );

  assign o_dl_up = dl_up;

  // RECEIVE SIDE
  logic                          cpl_fence_close;
  logic                          dpc_fence_close;
  logic                          dpc_fence_release;
  logic                          chk_dpc_trigger;
  tdy_dpc_reason_e               chk_dpc_reason;
  logic                          err_msg_valid;
  tdy_err_msg_t                  err_msg;
  logic                          host_wr_valid;
  tdy_rx_line_t                  host_wr;
  logic            [STAMP_W-1:0] host_wr_seq;
  logic                          host_wr_ready;
  logic                          host_rd_valid;
  tdy_rx_line_t                  host_rd;
  logic                          host_rd_ready;
  logic                          ur_valid;
  tdy_rx_line_t                  ur_line;
  logic                          ur_ready;
  logic                          p_retire_valid;
  logic            [        5:0] p_retire_slot;
  logic                          msg_valid;
  tdy_rx_line_t                  msg_line;
  logic            [STAMP_W-1:0] msg_seq;
  logic                          msg_ready;
  logic                          msi_issued;
  logic            [STAMP_W-1:0] retire_seq;
  logic                          cpl_valid;
  tdy_rx_line_t                  cpl_line;
  logic                          cpl_ready;
  logic                          cpl_in;
  logic                          cpl_left;
  tdy_tlp_hdr_t                  cpl_left_hdr;
  logic                          cpl_old;

  tdy_port_rx #(
      .NUM_PORTS   (NUM_PORTS),
      .PORT        (PORT),
      .P2P_EN      (P2P_EN),
      .ECRC_EN     (ECRC_EN),
      .BEAT_W      (BEAT_W),
      .RXQ_LINES   (RXQ_LINES),
      .ADV_P_HDR   (ADV_P_HDR),
      .ADV_P_DATA  (ADV_P_DATA),
      .ADV_NP_HDR  (ADV_NP_HDR),
      .ADV_NP_DATA (ADV_NP_DATA),
      .ADV_CPL_HDR (ADV_CPL_HDR),
      .ADV_CPL_DATA(ADV_CPL_DATA),
      .STAMP_W     (STAMP_W)
  ) u_rx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dl_up         (dl_up),
      .i_rx_valid      (rx_valid),
      .i_rx            (rx_beat),
      .o_fc_return     (fc_return),
      .i_glb_ctl       (i_glb_ctl),
      .i_port_ctl      (i_port_ctl),
      .i_bridge        (i_bridge),
      .i_port_up       (i_port_up),
      .i_fence_close   (cpl_fence_close | dpc_fence_close),
      .i_fence_release (dpc_fence_release),
      .o_fence         (o_fence),
      .o_dpc_trigger   (chk_dpc_trigger),
      .o_dpc_reason    (chk_dpc_reason),
      .o_chk_err_evt   (chk_err_evt),
      .o_rxq_err_evt   (rxq_err_evt),
      .o_err_msg_valid (err_msg_valid),
      .o_err_msg       (err_msg),
      .o_host_wr_valid (host_wr_valid),
      .o_host_wr       (host_wr),
      .o_host_wr_seq   (host_wr_seq),
      .i_host_wr_ready (host_wr_ready),
      .o_host_rd_valid (host_rd_valid),
      .o_host_rd       (host_rd),
      .i_host_rd_ready (host_rd_ready),
      .o_ur_valid      (ur_valid),
      .o_ur            (ur_line),
      .i_ur_ready      (ur_ready),
      .i_p_retire_valid(p_retire_valid),
      .i_p_retire_slot (p_retire_slot),
      .o_msg_valid     (msg_valid),
      .o_msg           (msg_line),
      .o_msg_seq       (msg_seq),
      .i_msg_ready     (msg_ready),
      .i_msi_issued    (msi_issued),
      .o_retire_seq    (retire_seq),
      .o_cpl_valid     (cpl_valid),
      .o_cpl           (cpl_line),
      .i_cpl_ready     (cpl_ready),
      .o_peer_p_valid  (o_peer_p_valid),
      .o_peer_p        (o_peer_p),
      .i_peer_p_ready  (i_peer_p_ready),
      .o_peer_np_valid (o_peer_np_valid),
      .o_peer_np       (o_peer_np),
      .i_peer_np_ready (i_peer_np_ready),
      .o_peer_cpl_valid(o_peer_cpl_valid),
      .o_peer_cpl      (o_peer_cpl),
      .i_peer_cpl_ready(i_peer_cpl_ready),
      .o_cpl_in        (cpl_in),
      .o_cpl_left      (cpl_left),
      .o_cpl_left_hdr  (cpl_left_hdr),
      .o_cpl_old       (cpl_old)
  );

  // INBOUND DMA
  logic               inb_idle;
  logic               msi_wr_valid;
  tdy_msi_wr_t        msi_wr;
  logic               msi_wr_ready;
  logic               msi_aw_done;
  logic               msi_b_done;
  logic         [1:0] msi_bresp;
  logic               inb_txc_valid;
  tdy_tx_line_t       inb_txc;
  logic               inb_txc_ready;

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
      .o_wr_err_evt    (inb_wr_err_evt),
      .o_rd_err_evt    (inb_rd_err_evt)
  );

  // TRANSMIT SIDE
  logic         msg_txp_valid;
  tdy_tx_line_t msg_txp;
  logic         msg_txp_ready;
  logic         tag_txn_valid;
  tdy_tx_line_t tag_txn;
  logic         tag_txn_ready;
  logic         tx_stall;
  logic         peer_room_ok;
  logic         peer_txn_ready;

  assign o_peer_txn_ready = peer_txn_ready && peer_room_ok;

  tdy_port_tx #(
      .ECRC_EN    (ECRC_EN),
      .BEAT_W     (BEAT_W),
      .PFIFO_LINES(PFIFO_LINES),
      .LINK_READS (PEER_READS)
  ) u_tx (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_tick_1us          (i_tick_1us),
      .i_dl_up             (dl_up),
      .i_contained         (o_contained),
      .i_port_ctl          (i_port_ctl),
      .i_txp_valid         (i_txp_valid),
      .i_txp               (i_txp),
      .o_txp_ready         (o_txp_ready),
      .i_msg_txp_valid     (msg_txp_valid),
      .i_msg_txp           (msg_txp),
      .o_msg_txp_ready     (msg_txp_ready),
      .i_peer_txp_valid    (i_peer_txp_valid),
      .i_peer_txp          (i_peer_txp),
      .o_peer_txp_ready    (o_peer_txp_ready),
      .i_tag_txn_valid     (tag_txn_valid),
      .i_tag_txn           (tag_txn),
      .o_tag_txn_ready     (tag_txn_ready),
      .i_peer_txn_valid    (i_peer_txn_valid && peer_room_ok),
      .i_peer_txn          (i_peer_txn),
      .o_peer_txn_ready    (peer_txn_ready),
      .i_inb_txc_valid     (inb_txc_valid),
      .i_inb_txc           (inb_txc),
      .o_inb_txc_ready     (inb_txc_ready),
      .i_peer_txc_valid    (i_peer_txc_valid),
      .i_peer_txc          (i_peer_txc),
      .o_peer_txc_ready    (o_peer_txc_ready),
      .o_tx_valid          (dll_tx_valid),
      .o_tx                (dll_tx),
      .i_tx_ready          (dll_tx_ready),
      .i_fc_limit          (fc_limit),
      .o_stall             (tx_stall),
      .o_ord_err_evt       (ord_err_evt),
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

  // OUTSTANDING REQUESTS
  logic            dpc_flush;
  tdy_rsp_status_e dpc_flush_status;
  logic            walk_busy;
  logic            own_room_ok;
  logic            own_alloc;
  logic            req_np_ready;

  assign o_np_ready = req_np_ready && own_room_ok;

  tdy_port_req u_req (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_tick_1us        (i_tick_1us),
      .i_dl_up           (dl_up),
      .i_np_valid        (i_np_valid && own_room_ok),
      .i_np              (i_np),
      .o_np_ready        (req_np_ready),
      .o_tag_free        (o_tag_free),
      .o_txn_valid       (tag_txn_valid),
      .o_txn             (tag_txn),
      .i_txn_ready       (tag_txn_ready),
      .o_rsp_valid       (o_rsp_valid),
      .o_rsp             (o_rsp),
      .i_line_free_valid (i_line_free_valid),
      .i_line_free_base  (i_line_free_base),
      .i_line_free_count (i_line_free_count),
      .i_cbuf_rd         (i_cbuf_rd),
      .i_cbuf_addr       (i_cbuf_addr),
      .o_cbuf_data       (o_cbuf_data),
      .i_cpl_valid       (cpl_valid),
      .i_cpl             (cpl_line),
      .o_cpl_ready       (cpl_ready),
      .i_requester_id    (requester_id),
      .i_bridge          (o_bridge),
      .i_port_ctl        (i_port_ctl),
      .i_dpc_flush       (dpc_flush),
      .i_dpc_flush_status(dpc_flush_status),
      .o_walk_busy       (walk_busy),
      .o_alloc_valid     (own_alloc),
      .o_fence_close     (cpl_fence_close),
      .o_tag_err_evt     (tag_err_evt),
      .o_cpl_err_evt     (cpl_err_evt)
  );

  // COMPLETION-REGION ROOM
  tdy_rxq_room #(
      .POOL_LINES(ROOM_LINES),
      .SLOTS     (PEER_SLOTS)
  ) u_room (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tick_1us       (i_tick_1us),
      .i_dl_up          (dl_up),
      .i_cto_disable    (i_port_ctl.cto_disable),
      .i_cto_us         (i_port_ctl.cto_us),
      .i_own_valid      (i_np_valid),
      .i_own_lines      (i_np.lines),
      .i_own_track      (i_np.track),
      .i_own_ready      (req_np_ready),
      .o_own_ok         (own_room_ok),
      .i_own_alloc      (own_alloc),
      .i_rsp_valid      (o_rsp_valid),
      .i_rsp_track      (o_rsp.track),
      .i_rsp_lines      (o_rsp.lines),
      .i_line_free_valid(i_line_free_valid),
      .i_line_free_count(i_line_free_count),
      .i_peer_valid     (i_peer_txn_valid),
      .i_peer_hdr       (i_peer_txn.hdr),
      .o_peer_ok        (peer_room_ok),
      .i_peer_take      (i_peer_txn_valid && o_peer_txn_ready),
      .i_drop_valid     (o_peer_np_drop_valid),
      .i_drop_hdr       (o_peer_np_drop),
      .i_cpl_in_valid   (cpl_in),
      .i_cpl_left_valid (cpl_left),
      .i_cpl_left_hdr   (cpl_left_hdr),
      .i_cpl_old        (cpl_old)
  );

  // CONTROL, ERRORS AND CONTAINMENT
  tdy_port_ctl #(
      .PORT      (PORT),
      .HOTPLUG_EN(HOTPLUG_EN),
      .STAMP_W   (STAMP_W)
  ) u_ctl (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_tick_1us          (i_tick_1us),
      .i_link_up           (i_link_up),
      .i_link_width        (i_link_width),
      .i_link_speed        (i_link_speed),
      .i_slot_present      (i_slot_present),
      .o_link_retrain      (o_link_retrain),
      .o_link_hot_reset    (o_link_hot_reset),
      .o_link_disable      (o_link_disable),
      .i_dll_retrain       (dll_retrain),
      .o_dll_link_up       (dll_link_up),
      .o_link_down_expected(link_down_expected),
      .i_dl_up             (dl_up),
      .i_pm_l1_req         (pm_l1_req),
      .i_lcfg_valid        (i_lcfg_valid),
      .i_lcfg              (i_lcfg),
      .o_lcfg_ready        (o_lcfg_ready),
      .o_lcfg_rsp_valid    (o_lcfg_rsp_valid),
      .o_lcfg_rdata        (o_lcfg_rdata),
      .o_bridge            (o_bridge),
      .i_glb_ctl           (i_glb_ctl),
      .i_port_ctl          (i_port_ctl),
      .i_reg_wr            (i_reg_wr),
      .i_requester_id      (requester_id),
      .o_err_sts           (o_err_sts),
      .o_irq               (o_irq),
      .o_msg_sts           (o_msg_sts),
      .o_intx              (o_intx),
      .i_dll_err_evt       (dll_err_evt),
      .i_chk_err_evt       (chk_err_evt),
      .i_rxq_err_evt       (rxq_err_evt),
      .i_cpl_err_evt       (cpl_err_evt),
      .i_tag_err_evt       (tag_err_evt),
      .i_ord_err_evt       (ord_err_evt),
      .i_inb_wr_err_evt    (inb_wr_err_evt),
      .i_inb_rd_err_evt    (inb_rd_err_evt),
      .i_err_msg_valid     (err_msg_valid),
      .i_err_msg           (err_msg),
      .i_chk_dpc_trigger   (chk_dpc_trigger),
      .i_chk_dpc_reason    (chk_dpc_reason),
      .i_cpl_fence_close   (cpl_fence_close),
      .i_stall             (tx_stall),
      .i_walk_busy         (walk_busy),
      .i_inb_idle          (inb_idle),
      .i_p2p_busy          (i_p2p_busy),
      .o_contained         (o_contained),
      .o_dpc_flush         (dpc_flush),
      .o_dpc_flush_status  (dpc_flush_status),
      .o_dpc_fence_close   (dpc_fence_close),
      .o_dpc_fence_release (dpc_fence_release),
      .o_dpc_status        (o_dpc_status),
      .i_msg_valid         (msg_valid),
      .i_msg               (msg_line),
      .i_msg_seq           (msg_seq),
      .o_msg_ready         (msg_ready),
      .i_retire_seq        (retire_seq),
      .o_msi_issued        (msi_issued),
      .o_msi_wr_valid      (msi_wr_valid),
      .o_msi_wr            (msi_wr),
      .i_msi_wr_ready      (msi_wr_ready),
      .i_msi_aw_done       (msi_aw_done),
      .i_msi_b_done        (msi_b_done),
      .i_msi_bresp         (msi_bresp),
      .o_msg_txp_valid     (msg_txp_valid),
      .o_msg_txp           (msg_txp),
      .i_msg_txp_ready     (msg_txp_ready)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  // The message unit raises an interrupt write only after the B of the one
  // before, when the write path holds none, so the write is taken in the
  // cycle it is raised.
  a_msi_taken_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(msi_wr_valid) |-> msi_wr_ready);

  a_own_np_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_np_valid && own_room_ok && !req_np_ready |=> i_np_valid && own_room_ok && $stable(
      i_np
  ));
`endif

endmodule
