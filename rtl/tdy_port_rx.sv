// Receive side of one root port: check stage, receive buffer, receive ordering and completion split.
module tdy_port_rx
  import tdy_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned PORT = 0,
    parameter bit P2P_EN = 1'b1,
    parameter bit ECRC_EN = 1'b1,
    parameter int unsigned BEAT_W = MAC_W,
    parameter int unsigned RXQ_LINES = 256,
    parameter int unsigned ADV_P_HDR = 22,
    parameter int unsigned ADV_P_DATA = 336,
    parameter int unsigned ADV_NP_HDR = 12,
    parameter int unsigned ADV_NP_DATA = 12,
    parameter int unsigned ADV_CPL_HDR = 0,
    parameter int unsigned ADV_CPL_DATA = 0,
    parameter int unsigned STAMP_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,

    // FROM AND TO tdy_dll
    input  logic           i_rx_valid,
    input  tdy_rx_beat_t   i_rx,
    output tdy_fc_return_t o_fc_return,

    // CONTROL, FENCE AND ERRORS
    input tdy_glb_ctl_t i_glb_ctl,
    input tdy_port_ctl_t i_port_ctl,
    input tdy_bridge_cfg_t [NUM_PORTS-1:0] i_bridge,  // every port's bridge, for peer routing
    input logic [NUM_PORTS-1:0] i_port_up,
    input logic i_fence_close,
    input logic i_fence_release,
    output logic o_fence,
    output logic o_dpc_trigger,
    output tdy_dpc_reason_e o_dpc_reason,
    output tdy_err_evt_t o_chk_err_evt,
    output tdy_err_evt_t o_rxq_err_evt,
    output logic o_err_msg_valid,
    output tdy_err_msg_t o_err_msg,

    // HOST REQUESTS TO tdy_inb
    output logic                       o_host_wr_valid,
    output tdy_rx_line_t               o_host_wr,
    output logic         [STAMP_W-1:0] o_host_wr_seq,
    input  logic                       i_host_wr_ready,
    output logic                       o_host_rd_valid,
    output tdy_rx_line_t               o_host_rd,
    input  logic                       i_host_rd_ready,
    output logic                       o_ur_valid,
    output tdy_rx_line_t               o_ur,
    input  logic                       i_ur_ready,
    input  logic                       i_p_retire_valid,
    input  logic         [        5:0] i_p_retire_slot,

    // MESSAGES TO tdy_msg
    output logic                       o_msg_valid,
    output tdy_rx_line_t               o_msg,
    output logic         [STAMP_W-1:0] o_msg_seq,
    input  logic                       i_msg_ready,
    input  logic                       i_msi_issued,
    output logic         [STAMP_W-1:0] o_retire_seq,

    // COMPLETIONS TO tdy_cpl
    output logic         o_cpl_valid,
    output tdy_rx_line_t o_cpl,
    input  logic         i_cpl_ready,

    // PEER TRAFFIC TO tdy_p2p
    output logic         o_peer_p_valid,
    output tdy_rx_line_t o_peer_p,
    input  logic         i_peer_p_ready,
    output logic         o_peer_np_valid,
    output tdy_rx_line_t o_peer_np,
    input  logic         i_peer_np_ready,
    output logic         o_peer_cpl_valid,
    output tdy_rx_line_t o_peer_cpl,
    input  logic         i_peer_cpl_ready,

    // PEER COMPLETIONS TO tdy_rxq_room
    output logic         o_cpl_in,        // committed to the receive buffer
    output logic         o_cpl_left,      // last line read from the receive buffer
    output tdy_tlp_hdr_t o_cpl_left_hdr,
    output logic         o_cpl_old        // a completion of a lost link is still read
);

  // RECEIVE CHECK STAGE
  logic         chk_valid;
  tdy_rx_beat_t chk_beat;
  tdy_rx_desc_t chk_desc;
  logic         chk_commit;
  logic         ovf_trigger_en;
  logic         ovf_fence;

  tdy_inb_chk #(
      .NUM_PORTS(NUM_PORTS),
      .PORT     (PORT),
      .P2P_EN   (P2P_EN),
      .ECRC_EN  (ECRC_EN),
      .BEAT_W   (BEAT_W)
  ) u_chk (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dl_up         (i_dl_up),
      .i_rx_valid      (i_rx_valid),
      .i_rx            (i_rx),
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
      .i_fence_close   (i_fence_close),
      .i_fence_release (i_fence_release),
      .o_fence         (o_fence),
      .o_dpc_trigger   (o_dpc_trigger),
      .o_dpc_reason    (o_dpc_reason),
      .o_err_evt       (o_chk_err_evt),
      .o_err_msg_valid (o_err_msg_valid),
      .o_err_msg       (o_err_msg)
  );

  // RECEIVE BUFFER
  logic                       rxq_p_valid;
  tdy_rx_line_t               rxq_p;
  logic                       rxq_p_ready;
  logic                       rxq_np_valid;
  tdy_rx_line_t               rxq_np;
  logic         [STAMP_W-1:0] rxq_np_stamp;
  logic                       rxq_np_retired;
  logic                       rxq_np_issued;
  logic                       rxq_np_ready;
  logic                       rxq_cpl_valid;
  tdy_rx_line_t               rxq_cpl;
  logic         [STAMP_W-1:0] rxq_cpl_stamp;
  logic                       rxq_cpl_retired;
  logic                       rxq_cpl_issued;
  logic         [STAMP_W-1:0] issue_seq;
  logic                       rxq_cpl_ready;
  logic                       rxq_cpl_in_valid;
  tdy_route_e                 rxq_cpl_in_route;
  logic                       rxq_cpl_left_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Only the route and the header of a completion that left are needed.
  tdy_rx_desc_t               rxq_cpl_left;
  // verilator lint_on UNUSEDSIGNAL

  tdy_rxq #(
      .BEAT_W      (BEAT_W),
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
      .i_dl_up         (i_dl_up),
      .i_beat_valid    (chk_valid),
      .i_beat          (chk_beat),
      .i_desc          (chk_desc),
      .i_commit        (chk_commit),
      .i_ovf_trigger_en(ovf_trigger_en),
      .o_ovf_fence     (ovf_fence),
      .o_fc_return     (o_fc_return),
      .o_p_valid       (rxq_p_valid),
      .o_p             (rxq_p),
      .i_p_ready       (rxq_p_ready),
      .o_np_valid      (rxq_np_valid),
      .o_np            (rxq_np),
      .o_np_stamp      (rxq_np_stamp),
      .o_np_retired    (rxq_np_retired),
      .o_np_issued     (rxq_np_issued),
      .i_np_ready      (rxq_np_ready),
      .o_cpl_valid     (rxq_cpl_valid),
      .o_cpl           (rxq_cpl),
      .o_cpl_stamp     (rxq_cpl_stamp),
      .o_cpl_retired   (rxq_cpl_retired),
      .o_cpl_issued    (rxq_cpl_issued),
      .i_cpl_ready     (rxq_cpl_ready),
      .i_retire_seq    (o_retire_seq),
      .i_issue_seq     (issue_seq),
      .o_cpl_in_valid  (rxq_cpl_in_valid),
      .o_cpl_in_route  (rxq_cpl_in_route),
      .o_cpl_left_valid(rxq_cpl_left_valid),
      .o_cpl_left      (rxq_cpl_left),
      .o_cpl_old       (o_cpl_old),
      .o_err_evt       (o_rxq_err_evt)
  );

  // RECEIVE ORDERING
  logic         rx_cpl_valid;
  tdy_rx_line_t rx_cpl;
  logic         rx_cpl_ready;

  // verilator lint_off PINCONNECTEMPTY
  // tdy_p2p keeps its own order and takes no sequence number
  tdy_ord_rx #(
      .STAMP_W        (STAMP_W),
      .HOST_RETIRE_EXT(1'b1),
      .MSI_ISSUE_EXT  (1'b1)
  ) u_ord_rx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dl_up         (i_dl_up),
      .i_p_valid       (rxq_p_valid),
      .i_p             (rxq_p),
      .o_p_ready       (rxq_p_ready),
      .i_np_valid      (rxq_np_valid),
      .i_np            (rxq_np),
      .i_np_stamp      (rxq_np_stamp),
      .i_np_retired    (rxq_np_retired),
      .i_np_issued     (rxq_np_issued),
      .o_np_ready      (rxq_np_ready),
      .i_cpl_valid     (rxq_cpl_valid),
      .i_cpl           (rxq_cpl),
      .i_cpl_stamp     (rxq_cpl_stamp),
      .i_cpl_retired   (rxq_cpl_retired),
      .i_cpl_issued    (rxq_cpl_issued),
      .o_cpl_ready     (rxq_cpl_ready),
      .o_host_wr_valid (o_host_wr_valid),
      .o_host_wr       (o_host_wr),
      .o_host_wr_seq   (o_host_wr_seq),
      .i_host_wr_ready (i_host_wr_ready),
      .o_msg_valid     (o_msg_valid),
      .o_msg           (o_msg),
      .o_msg_seq       (o_msg_seq),
      .i_msg_ready     (i_msg_ready),
      .o_peer_p_valid  (o_peer_p_valid),
      .o_peer_p        (o_peer_p),
      .o_peer_p_seq    (),
      .i_peer_p_ready  (i_peer_p_ready),
      .o_host_rd_valid (o_host_rd_valid),
      .o_host_rd       (o_host_rd),
      .i_host_rd_ready (i_host_rd_ready),
      .o_peer_np_valid (o_peer_np_valid),
      .o_peer_np       (o_peer_np),
      .i_peer_np_ready (i_peer_np_ready),
      .o_ur_valid      (o_ur_valid),
      .o_ur            (o_ur),
      .i_ur_ready      (i_ur_ready),
      .o_cpl_valid     (rx_cpl_valid),
      .o_cpl           (rx_cpl),
      .i_cpl_ready     (rx_cpl_ready),
      .i_p_retire_valid(i_p_retire_valid),
      .i_p_retire_slot (i_p_retire_slot),
      .i_msi_issued    (i_msi_issued),
      .o_retire_seq    (o_retire_seq),
      .o_issue_seq     (issue_seq)
  );
  // verilator lint_on PINCONNECTEMPTY

  // COMPLETION SPLIT
  // The check stage gives a completion for a requester behind another port a
  // peer route, the same on every line.
  logic rx_cpl_peer;

  assign rx_cpl_peer = rx_cpl.desc.route inside {ROUTE_PEER0, ROUTE_PEER1, ROUTE_PEER2, ROUTE_PEER3};
  assign o_cpl_valid = rx_cpl_valid && !rx_cpl_peer;
  assign o_cpl = rx_cpl;
  assign o_peer_cpl_valid = rx_cpl_valid && rx_cpl_peer;
  assign o_peer_cpl = rx_cpl;
  assign rx_cpl_ready = rx_cpl_peer ? i_peer_cpl_ready : i_cpl_ready;

  // PEER COMPLETION IN AND LEFT
  assign o_cpl_in = rxq_cpl_in_valid
      && (rxq_cpl_in_route inside {ROUTE_PEER0, ROUTE_PEER1, ROUTE_PEER2, ROUTE_PEER3});
  assign o_cpl_left = rxq_cpl_left_valid
      && (rxq_cpl_left.route inside {ROUTE_PEER0, ROUTE_PEER1, ROUTE_PEER2, ROUTE_PEER3});
  assign o_cpl_left_hdr = rxq_cpl_left.hdr;

endmodule
