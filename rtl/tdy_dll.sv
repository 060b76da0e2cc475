// Data link layer of one root port: sequence numbers, LCRC, replay, ACK/NAK, flow control.
module tdy_dll
  import tdy_pkg::*;
#(
    parameter int unsigned BEAT_W = MAC_W,  // link datapath, 256 or 512
    parameter int unsigned REPLAY_BYTES = 16384,  // replay buffer, BEAT_W / 8 bytes a line
    parameter int unsigned ADV_P_HDR = 64,  // advertised credits, 0 is infinite
    parameter int unsigned ADV_P_DATA = 512,
    parameter int unsigned ADV_NP_HDR = 32,
    parameter int unsigned ADV_NP_DATA = 32,
    parameter int unsigned ADV_CPL_HDR = 0,
    parameter int unsigned ADV_CPL_DATA = 0,
    parameter int unsigned PEER_READS = 16,  // unacknowledged peer reads held, power of 2
    parameter int unsigned PEER_CPLS = 4  // peer completions taken per cycle
) (
    input logic i_clk,
    input logic i_rst_n,

    // MAC
    input  logic           i_mac_rx_valid,
    input  tdy_link_beat_t i_mac_rx,
    output logic           o_mac_tx_valid,
    output tdy_link_beat_t o_mac_tx,
    input  logic           i_mac_tx_ready,
    input  logic           i_link_up,
    input  logic           i_link_down_expected,  // disable or hot reset requested
    output logic           o_retrain_req,         // one-cycle pulse on replay rollover

    // TRANSACTION LAYER
    output logic                              o_rx_valid,
    output tdy_rx_beat_t                      o_rx,
    input  logic                              i_tx_valid,
    input  tdy_tx_beat_t                      i_tx,
    output logic                              o_tx_ready,
    output tdy_fc_limit_t  [NUM_FC_TYPES-1:0] o_fc_limit,
    input  tdy_fc_return_t                    i_fc_return,
    output tdy_dl_state_e                     o_dl_state,
    output logic                              o_dl_up,
    output logic                              o_pm_l1_req,  // PM_Active_State_Request_L1 received

    // PEER READS
    input logic i_tx_owe,  // with a first beat, a peer read
    input tdy_tlp_hdr_t i_tx_owe_hdr,
    output logic [$clog2(PEER_READS+1)-1:0] o_peer_free,  // peer reads that may be granted
    input logic i_peer_drop_hold,  // report path taken this cycle
    input logic [PEER_CPLS-1:0] i_peer_cpl_taken,  // completion taken whole by the requester's port
    input tdy_tlp_hdr_t [PEER_CPLS-1:0] i_peer_cpl_taken_hdr,
    input logic i_peer_cpl_held,  // a completion of this link may still be taken
    output logic o_peer_drop_valid,  // lost before its Ack
    output tdy_tlp_hdr_t o_peer_drop,
    output logic o_peer_busy,  // reads of a lost link not yet reported

    // CONTROL AND ERRORS
    input  logic         [15:0] i_replay_timer_cycles,
    input  logic         [15:0] i_acknak_timer_cycles,
    input  logic         [15:0] i_updatefc_timer_cycles,
    output tdy_err_evt_t        o_err_evt
);

  if (BEAT_W != 256 && BEAT_W != 512) begin : g_width_err
    $fatal(1, "tdy_dll: BEAT_W is %0d, only 256 and 512 are built", BEAT_W);
    tdy_dll_beat_width_unsupported u_beat_width_unsupported ();
  end

  // RECEIVE SIDE
  logic                         active;
  logic                         tlp_start;
  logic                         dllp_valid;
  logic         [          7:0] dllp_type;
  logic         [         23:0] dllp_field;
  logic                         bad_dllp;
  logic                         bad_tlp;
  logic                         credit_valid;
  tdy_fc_type_e                 credit_type;
  logic         [DATA_FC_W-1:0] credit_data;
  logic                         ack_sent;
  logic                         nak_sent;
  logic                         ack_due;
  logic                         nak_due;
  logic         [    SEQ_W-1:0] acknak_seq;

  tdy_dll_rx #(
      .BEAT_W(BEAT_W)
  ) u_rx (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_link_up            (i_link_up),
      .i_active             (active),
      .i_mac_rx_valid       (i_mac_rx_valid),
      .i_mac_rx             (i_mac_rx),
      .o_rx_valid           (o_rx_valid),
      .o_rx                 (o_rx),
      .o_tlp_start          (tlp_start),
      .o_dllp_valid         (dllp_valid),
      .o_dllp_type          (dllp_type),
      .o_dllp_field         (dllp_field),
      .o_bad_dllp           (bad_dllp),
      .o_bad_tlp            (bad_tlp),
      .o_credit_valid       (credit_valid),
      .o_credit_type        (credit_type),
      .o_credit_data        (credit_data),
      .i_acknak_timer_cycles(i_acknak_timer_cycles),
      .i_ack_sent           (ack_sent),
      .i_nak_sent           (nak_sent),
      .o_ack_due            (ack_due),
      .o_nak_due            (nak_due),
      .o_acknak_seq         (acknak_seq)
  );

  // DL STATE AND PARTNER CREDITS
  logic acknak_valid;
  logic acknak_nak;
  logic replay_timeout;
  logic replay_rollover;
  logic dl_protocol;

  tdy_dll_ctl u_ctl (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_link_up           (i_link_up),
      .i_link_down_expected(i_link_down_expected),
      .o_active            (active),
      .i_dllp_valid        (dllp_valid),
      .i_dllp_type         (dllp_type),
      .i_dllp_field        (dllp_field),
      .i_tlp_start         (tlp_start),
      .o_acknak_valid      (acknak_valid),
      .o_acknak_nak        (acknak_nak),
      .i_bad_tlp           (bad_tlp),
      .i_bad_dllp          (bad_dllp),
      .i_replay_timeout    (replay_timeout),
      .i_replay_rollover   (replay_rollover),
      .i_dl_protocol       (dl_protocol),
      .o_fc_limit          (o_fc_limit),
      .o_dl_state          (o_dl_state),
      .o_dl_up             (o_dl_up),
      .o_pm_l1_req         (o_pm_l1_req),
      .o_err_evt           (o_err_evt)
  );

  // DLLP SCHEDULER
  logic        staged;
  logic [47:0] staged_dllp;
  logic        staged_taken;
  logic [31:0] stage_content;
  logic [15:0] stage_crc;

  tdy_dll_sched #(
      .ADV_P_HDR   (ADV_P_HDR),
      .ADV_P_DATA  (ADV_P_DATA),
      .ADV_NP_HDR  (ADV_NP_HDR),
      .ADV_NP_DATA (ADV_NP_DATA),
      .ADV_CPL_HDR (ADV_CPL_HDR),
      .ADV_CPL_DATA(ADV_CPL_DATA)
  ) u_sched (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_link_up              (i_link_up),
      .i_dl_state             (o_dl_state),
      .i_credit_valid         (credit_valid),
      .i_credit_type          (credit_type),
      .i_credit_data          (credit_data),
      .i_fc_return            (i_fc_return),
      .i_updatefc_timer_cycles(i_updatefc_timer_cycles),
      .i_ack_due              (ack_due),
      .i_nak_due              (nak_due),
      .i_acknak_seq           (acknak_seq),
      .o_ack_sent             (ack_sent),
      .o_nak_sent             (nak_sent),
      .o_stage_content        (stage_content),
      .i_stage_crc            (stage_crc),
      .o_staged               (staged),
      .o_staged_dllp          (staged_dllp),
      .i_staged_taken         (staged_taken)
  );

  tdy_crc16 u_dllp_crc (
      .i_data(stage_content),
      .o_crc (stage_crc)
  );

  // TRANSMIT SIDE
  logic                       tx_beat_valid;
  tdy_link_beat_t             tx_beat;
  logic                       tx_beat_pop;
  logic           [SEQ_W-1:0] next_seq;
  logic           [SEQ_W-1:0] ackd_seq;

  tdy_dll_tx #(
      .BEAT_W      (BEAT_W),
      .REPLAY_BYTES(REPLAY_BYTES)
  ) u_tx (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_active             (active),
      .i_tx_valid           (i_tx_valid),
      .i_tx                 (i_tx),
      .o_tx_ready           (o_tx_ready),
      .i_acknak_valid       (acknak_valid),
      .i_acknak_nak         (acknak_nak),
      .i_acknak_seq         (dllp_field[SEQ_W-1:0]),
      .i_replay_timer_cycles(i_replay_timer_cycles),
      .o_beat_valid         (tx_beat_valid),
      .o_beat               (tx_beat),
      .i_beat_pop           (tx_beat_pop),
      .i_mac_taken          (o_mac_tx_valid && i_mac_tx_ready),
      .o_next_seq           (next_seq),
      .o_ackd_seq           (ackd_seq),
      .o_retrain_req        (o_retrain_req),
      .o_replay_timeout     (replay_timeout),
      .o_replay_rollover    (replay_rollover),
      .o_dl_protocol        (dl_protocol)
  );

  // PEER READS
  // A peer read taken here is owed a completion until the partner
  // acknowledges it or the completion that ends it goes on to the requester,
  // so the unanswered reads of a lost link are reported to tdy_p2p with the
  // bytes still owed.
  tdy_dll_peer #(
      .ENTRIES(PEER_READS),
      .CPLS   (PEER_CPLS)
  ) u_peer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_active      (active),
      .i_take        (i_tx_valid && o_tx_ready && i_tx.sop),
      .i_take_owe    (i_tx_owe),
      .i_take_hdr    (i_tx_owe_hdr),
      .i_next_seq    (next_seq),
      .i_ackd_seq    (ackd_seq),
      .i_cpl         (i_peer_cpl_taken),
      .i_cpl_hdr     (i_peer_cpl_taken_hdr),
      .i_cpl_held    (i_peer_cpl_held),
      .o_busy        (o_peer_busy),
      .o_free        (o_peer_free),
      .i_hold        (i_peer_drop_hold),
      .o_report_valid(o_peer_drop_valid),
      .o_report      (o_peer_drop)
  );

  // MAC OUTPUT
  tdy_dll_out #(
      .BEAT_W(BEAT_W)
  ) u_out (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_link_up     (i_link_up),
      .i_staged      (staged),
      .i_staged_dllp (staged_dllp),
      .o_staged_taken(staged_taken),
      .i_beat_valid  (tx_beat_valid),
      .i_beat        (tx_beat),
      .o_beat_pop    (tx_beat_pop),
      .o_mac_tx_valid(o_mac_tx_valid),
      .o_mac_tx      (o_mac_tx),
      .i_mac_tx_ready(i_mac_tx_ready)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  a_rx_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rx_valid |-> ({1'b0, o_rx.data} >> BEAT_W) == '0 && 32'(o_rx.end_dw) < BEAT_W / 32);

  a_dl_up_is_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dl_up == (o_dl_state == DL_ACTIVE));
`endif

endmodule
