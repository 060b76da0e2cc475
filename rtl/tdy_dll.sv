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
    parameter int unsigned PEER_READS = 16  // unacknowledged peer reads held, power of 2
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
    input logic i_cpl_taken,  // a received completion goes on to a peer requester
    input tdy_tlp_hdr_t i_cpl_taken_hdr,
    output logic o_peer_drop_valid,  // lost before its Ack
    output tdy_tlp_hdr_t o_peer_drop,

    // CONTROL AND ERRORS
    input  logic         [15:0] i_replay_timer_cycles,
    input  logic         [15:0] i_acknak_timer_cycles,
    input  logic         [15:0] i_updatefc_timer_cycles,
    output tdy_err_evt_t        o_err_evt
);

  localparam int unsigned END_W = $clog2(BEAT_W / 32);
  localparam int unsigned INIT_PERIOD = 32;  // cycles between InitFC rounds, power of 2
  localparam int unsigned INIT_TIMER_W = $clog2(INIT_PERIOD);
  localparam int unsigned STARVED_DATA = 16;  // data credits of one 256-byte payload

  localparam logic [NUM_FC_TYPES-1:0][HDR_FC_W-1:0] ADV_HDR = {
    HDR_FC_W'(ADV_CPL_HDR), HDR_FC_W'(ADV_NP_HDR), HDR_FC_W'(ADV_P_HDR)
  };
  localparam logic [NUM_FC_TYPES-1:0][DATA_FC_W-1:0] ADV_DATA = {
    DATA_FC_W'(ADV_CPL_DATA), DATA_FC_W'(ADV_NP_DATA), DATA_FC_W'(ADV_P_DATA)
  };

  if (BEAT_W != 256 && BEAT_W != 512) begin : g_width_err
    $fatal(1, "tdy_dll: BEAT_W is %0d, only 256 and 512 are built", BEAT_W);
    tdy_dll_beat_width_unsupported u_beat_width_unsupported ();
  end

  // DL STATE
  tdy_dl_state_e                    dl_state_r;
  tdy_dl_state_e                    dl_state_nxt;
  logic                             active;
  logic                             link_up_r;
  logic          [NUM_FC_TYPES-1:0] fc_seen_r;  // InitFC of each type received in DL_Init1
  logic                             init2_exit;

  assign active = (dl_state_r == DL_ACTIVE);

  always_comb begin
    dl_state_nxt = dl_state_r;
    if (!i_link_up) begin
      dl_state_nxt = DL_INACTIVE;
    end else begin
      unique case (dl_state_r)
        DL_INACTIVE: dl_state_nxt = DL_INIT1;
        DL_INIT1: if (&fc_seen_r) dl_state_nxt = DL_INIT2;
        DL_INIT2: if (init2_exit) dl_state_nxt = DL_ACTIVE;
        default: dl_state_nxt = dl_state_r;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_state_r <= DL_INACTIVE;
      link_up_r  <= 1'b0;
    end else begin
      dl_state_r <= dl_state_nxt;
      link_up_r  <= i_link_up;
    end
  end

  // RECEIVE SIDE
  logic                         tlp_start;
  logic                         dllp_valid;
  logic         [          7:0] dllp_type;
  // verilator lint_off UNUSEDSIGNAL
  // Scale fields are ignored because scaled flow control is not supported.
  logic         [         23:0] dllp_field;
  // verilator lint_on UNUSEDSIGNAL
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

  // RECEIVED DLLP DECODE
  // FC DLLPs are accepted for VC0 only, so the low type nibble must be zero.
  logic                 is_ack;
  logic                 is_nak;
  logic                 is_pm_l1;
  logic                 fc_dllp;
  logic                 is_init_fc1;
  logic                 is_init_fc2;
  logic                 is_update_fc;
  logic [          1:0] fc_index;
  logic [ HDR_FC_W-1:0] rx_hdr_fc;
  logic [DATA_FC_W-1:0] rx_data_fc;

  assign is_ack = dllp_valid && (dllp_type == DLLP_ACK);
  assign is_nak = dllp_valid && (dllp_type == DLLP_NAK);
  assign is_pm_l1 = dllp_valid && (dllp_type == DLLP_PM_AS_REQ_L1);
  assign fc_index = dllp_type[5:4];
  assign fc_dllp = dllp_valid && (dllp_type[3:0] == 4'h0) && (fc_index != 2'd3);
  assign is_init_fc1 = fc_dllp && (dllp_type[7:6] == 2'b01);
  assign is_init_fc2 = fc_dllp && (dllp_type[7:6] == 2'b11);
  assign is_update_fc = fc_dllp && (dllp_type[7:6] == 2'b10);
  assign rx_hdr_fc = dllp_field[21:14];
  assign rx_data_fc = dllp_field[11:0];
  assign init2_exit = is_init_fc2 || is_update_fc || tlp_start;

  // PARTNER CREDIT LIMITS
  tdy_fc_limit_t [NUM_FC_TYPES-1:0] fc_limit_r;

  function automatic logic hdr_ahead(input logic [HDR_FC_W-1:0] value,
                                     input logic [HDR_FC_W-1:0] limit);
    logic [HDR_FC_W-1:0] step;
    step = value - limit;
    return !step[HDR_FC_W-1];
  endfunction

  function automatic logic data_ahead(input logic [DATA_FC_W-1:0] value,
                                      input logic [DATA_FC_W-1:0] limit);
    logic [DATA_FC_W-1:0] step;
    step = value - limit;
    return !step[DATA_FC_W-1];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || dl_state_r == DL_INACTIVE) begin
      fc_limit_r <= '0;
      fc_seen_r  <= '0;
    end else begin
      for (int t = 0; t < NUM_FC_TYPES; t++) begin
        if (dl_state_r == DL_INIT1 && (is_init_fc1 || is_init_fc2) && fc_index == 2'(t)
            && !fc_seen_r[t]) begin
          fc_seen_r[t] <= 1'b1;
          fc_limit_r[t].hdr_inf <= (rx_hdr_fc == '0);
          fc_limit_r[t].hdr_limit <= rx_hdr_fc;
          fc_limit_r[t].data_inf <= (rx_data_fc == '0);
          fc_limit_r[t].data_limit <= rx_data_fc;
        end

        // An update that would move a limit back is ignored, so the credit
        // counts of tdy_ord_tx stay consistent.
        if (active && is_update_fc && fc_index == 2'(t)) begin
          if (!fc_limit_r[t].hdr_inf && hdr_ahead(rx_hdr_fc, fc_limit_r[t].hdr_limit)) begin
            fc_limit_r[t].hdr_limit <= rx_hdr_fc;
          end
          if (!fc_limit_r[t].data_inf && data_ahead(rx_data_fc, fc_limit_r[t].data_limit)) begin
            fc_limit_r[t].data_limit <= rx_data_fc;
          end
        end
      end
    end
  end

  assign o_fc_limit = fc_limit_r;

  // ADVERTISED CREDITS
  logic [NUM_FC_TYPES-1:0][ HDR_FC_W-1:0] alloc_hdr_r;  // CREDITS_ALLOCATED
  logic [NUM_FC_TYPES-1:0][DATA_FC_W-1:0] alloc_data_r;
  logic [NUM_FC_TYPES-1:0][ HDR_FC_W-1:0] rcvd_hdr_r;  // CREDITS_RECEIVED
  logic [NUM_FC_TYPES-1:0][DATA_FC_W-1:0] rcvd_data_r;
  logic [NUM_FC_TYPES-1:0]                starved_r;
  logic [NUM_FC_TYPES-1:0]                fc_dirty_r;  // credits returned since the last UpdateFC
  logic [NUM_FC_TYPES-1:0]                fc_due_r;
  logic [NUM_FC_TYPES-1:0]                type_finite;
  logic [NUM_FC_TYPES-1:0]                update_staged;
  logic [            15:0]                update_timer_r;
  logic [             1:0]                update_rounds_r;
  logic                                   update_expire;

  for (genvar t = 0; t < NUM_FC_TYPES; t++) begin : g_finite
    assign type_finite[t] = (ADV_HDR[t] != '0) || (ADV_DATA[t] != '0);
  end

  assign update_expire = active && (update_timer_r >= i_updatefc_timer_cycles);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !active) begin
      alloc_hdr_r <= ADV_HDR;
      alloc_data_r <= ADV_DATA;
      rcvd_hdr_r <= '0;
      rcvd_data_r <= '0;
      starved_r <= '0;
      fc_dirty_r <= '0;
      fc_due_r <= '0;
      update_timer_r <= '0;
      update_rounds_r <= '0;
    end else begin
      update_timer_r <= update_expire ? '0 : update_timer_r + 16'd1;
      if (update_expire) begin
        update_rounds_r <= update_rounds_r + 2'd1;
      end
      for (int t = 0; t < NUM_FC_TYPES; t++) begin
        starved_r[t] <= ((ADV_HDR[t] != '0) && (alloc_hdr_r[t] == rcvd_hdr_r[t]))
            || ((ADV_DATA[t] != '0)
                && (DATA_FC_W'(alloc_data_r[t] - rcvd_data_r[t]) < DATA_FC_W'(STARVED_DATA)));
        if (credit_valid && credit_type == tdy_fc_type_e'(t)) begin
          rcvd_hdr_r[t]  <= rcvd_hdr_r[t] + HDR_FC_W'(1);
          rcvd_data_r[t] <= rcvd_data_r[t] + credit_data;
        end
        if (update_staged[t]) begin
          fc_dirty_r[t] <= 1'b0;
          fc_due_r[t]   <= 1'b0;
        end
        if (update_expire && type_finite[t] && (fc_dirty_r[t] || update_rounds_r == 2'd3)) begin
          fc_due_r[t] <= 1'b1;
        end
        if (i_fc_return.valid && i_fc_return.fc_type == tdy_fc_type_e'(t) && type_finite[t]) begin
          alloc_hdr_r[t]  <= alloc_hdr_r[t] + HDR_FC_W'(1);
          alloc_data_r[t] <= alloc_data_r[t] + i_fc_return.data_credits;
          fc_dirty_r[t]   <= 1'b1;
          if (starved_r[t]) begin
            fc_due_r[t] <= 1'b1;
          end
        end
      end
    end
  end

  // DLLP STAGING
  // One DLLP waits here with its CRC until the output takes it.
  logic                    staged_r;
  logic [            31:0] staged_content_r;  // as sent, first byte in [7:0]
  logic [            15:0] staged_crc_r;
  logic                    staged_taken;
  logic                    stage;
  logic [             7:0] stage_type;
  logic [            23:0] stage_field;
  logic [            31:0] stage_content;
  logic [            15:0] stage_crc;
  logic [NUM_FC_TYPES-1:0] init_pending_r;
  logic [INIT_TIMER_W-1:0] init_timer_r;
  logic [NUM_FC_TYPES-1:0] init_staged;
  logic                    in_init;

  assign in_init = (dl_state_r == DL_INIT1) || (dl_state_r == DL_INIT2);

  function automatic logic [23:0] fc_field(input logic [HDR_FC_W-1:0] hdr,
                                           input logic [DATA_FC_W-1:0] data);
    return {2'b00, hdr, 2'b00, data};
  endfunction

  always_comb begin
    stage = 1'b0;
    stage_type = DLLP_NOP;
    stage_field = '0;
    ack_sent = 1'b0;
    nak_sent = 1'b0;
    update_staged = '0;
    init_staged = '0;
    if (!staged_r) begin
      if (active) begin
        if (nak_due) begin
          stage = 1'b1;
          nak_sent = 1'b1;
          stage_type = DLLP_NAK;
          stage_field = {12'h000, acknak_seq};
        end else if (ack_due) begin
          stage = 1'b1;
          ack_sent = 1'b1;
          stage_type = DLLP_ACK;
          stage_field = {12'h000, acknak_seq};
        end else begin
          for (int t = NUM_FC_TYPES - 1; t >= 0; t--) begin
            if (fc_due_r[t]) begin
              stage = 1'b1;
              update_staged = NUM_FC_TYPES'(1) << t;
              stage_type = DLLP_UPDATE_FC_P | 8'(t << 4);
              stage_field = fc_field(ADV_HDR[t] != '0 ? alloc_hdr_r[t] : '0,
                                     ADV_DATA[t] != '0 ? alloc_data_r[t] : '0);
            end
          end
        end
      end else if (in_init) begin
        for (int t = NUM_FC_TYPES - 1; t >= 0; t--) begin
          if (init_pending_r[t]) begin
            stage = 1'b1;
            init_staged = NUM_FC_TYPES'(1) << t;
            stage_type = ((dl_state_r == DL_INIT1) ? DLLP_INIT_FC1_P : DLLP_INIT_FC2_P) | 8'(t << 4);
            stage_field = fc_field(ADV_HDR[t], ADV_DATA[t]);
          end
        end
      end
    end
  end

  assign stage_content = tdy_dw_swap({stage_type, stage_field});

  tdy_crc16 u_dllp_crc (
      .i_data(stage_content),
      .o_crc (stage_crc)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      staged_r <= 1'b0;
      init_pending_r <= '0;
      init_timer_r <= '0;
    end else begin
      if (stage) begin
        staged_r <= 1'b1;
      end else if (staged_taken) begin
        staged_r <= 1'b0;
      end
      init_timer_r <= in_init ? init_timer_r + INIT_TIMER_W'(1) : '0;
      if (in_init && init_timer_r == '0) begin
        init_pending_r <= '1;
      end else begin
        init_pending_r <= init_pending_r & ~init_staged;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage) begin
      staged_content_r <= stage_content;
      staged_crc_r <= stage_crc;
    end
  end

  // TRANSMIT SIDE
  logic                       tx_beat_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The unit drives the bits above its beat to zero, and dllp and err are never set.
  tdy_link_beat_t             tx_beat;
  // verilator lint_on UNUSEDSIGNAL
  logic                       tx_beat_pop;
  logic                       replay_timeout;
  logic                       replay_rollover;
  logic                       dl_protocol;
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
      .i_acknak_valid       (active && (is_ack || is_nak)),
      .i_acknak_nak         (is_nak),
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
  // acknowledges it or its completion goes on to the requester, so the
  // unanswered reads of a lost link are reported to tdy_p2p.
  tdy_dll_peer #(
      .ENTRIES(PEER_READS)
  ) u_peer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_active      (active),
      .i_take        (i_tx_valid && o_tx_ready && i_tx.sop),
      .i_take_owe    (i_tx_owe),
      .i_take_hdr    (i_tx_owe_hdr),
      .i_next_seq    (next_seq),
      .i_ackd_seq    (ackd_seq),
      .i_answer      (i_cpl_taken),
      .i_answer_hdr  (i_cpl_taken_hdr),
      .o_free        (o_peer_free),
      .i_hold        (i_peer_drop_hold),
      .o_report_valid(o_peer_drop_valid),
      .o_report      (o_peer_drop)
  );

  // MAC OUTPUT
  // Inside a TLP the next FIFO beat always follows; at a packet boundary a
  // staged DLLP goes ahead of the next TLP.
  logic              mac_valid_r;
  logic              mac_sop_r;
  logic              mac_eop_r;
  logic              mac_dllp_r;
  logic [ END_W-1:0] mac_end_dw_r;
  logic [BEAT_W-1:0] mac_data_r;
  logic              out_in_tlp_r;
  logic              out_load;
  logic              load_dllp;
  logic              load_tlp;

  assign out_load = !mac_valid_r || i_mac_tx_ready;
  assign load_dllp = out_load && !out_in_tlp_r && staged_r;
  assign load_tlp = out_load && tx_beat_valid && (out_in_tlp_r || !staged_r);
  assign tx_beat_pop = load_tlp;
  assign staged_taken = load_dllp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      mac_valid_r  <= 1'b0;
      out_in_tlp_r <= 1'b0;
    end else if (out_load) begin
      mac_valid_r <= load_dllp || load_tlp;
      if (load_tlp) begin
        out_in_tlp_r <= !tx_beat.eop;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_dllp) begin
      mac_sop_r <= 1'b1;
      mac_eop_r <= 1'b1;
      mac_dllp_r <= 1'b1;
      mac_end_dw_r <= END_W'(1);
      mac_data_r <= BEAT_W'({staged_crc_r, staged_content_r});
    end else if (load_tlp) begin
      mac_sop_r <= tx_beat.sop;
      mac_eop_r <= tx_beat.eop;
      mac_dllp_r <= 1'b0;
      mac_end_dw_r <= tx_beat.end_dw[END_W-1:0];
      mac_data_r <= tx_beat.data[BEAT_W-1:0];
    end
  end

  // Bits above the beat of this instance are driven to zero.
  always_comb begin
    o_mac_tx = '0;
    o_mac_tx.sop = mac_sop_r;
    o_mac_tx.eop = mac_eop_r;
    o_mac_tx.dllp = mac_dllp_r;
    o_mac_tx.end_dw = LINK_END_W'(mac_end_dw_r);
    o_mac_tx.data[BEAT_W-1:0] = mac_data_r;
  end

  assign o_mac_tx_valid = mac_valid_r;

  // STATUS AND EVENTS
  logic         dl_up_r;
  logic         pm_l1_r;
  tdy_err_evt_t err_evt_r;
  logic         surprise_down;

  assign surprise_down = link_up_r && !i_link_up && active && !i_link_down_expected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_up_r   <= 1'b0;
      pm_l1_r   <= 1'b0;
      err_evt_r <= '0;
    end else begin
      dl_up_r <= (dl_state_nxt == DL_ACTIVE);
      pm_l1_r <= active && is_pm_l1;
      err_evt_r <= '0;
      err_evt_r.cor[COR_BAD_TLP] <= bad_tlp;
      err_evt_r.cor[COR_BAD_DLLP] <= bad_dllp;
      err_evt_r.cor[COR_REPLAY_TIMEOUT] <= replay_timeout;
      err_evt_r.cor[COR_REPLAY_ROLLOVER] <= replay_rollover;
      err_evt_r.unc[UNC_DL_PROTOCOL] <= dl_protocol;
      err_evt_r.unc[UNC_SURPRISE_DOWN] <= surprise_down;
    end
  end

  assign o_dl_state = dl_state_r;
  assign o_dl_up = dl_up_r;
  assign o_pm_l1_req = pm_l1_r;
  assign o_err_evt = err_evt_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_mac_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      o_mac_tx_valid && !i_mac_tx_ready |=> o_mac_tx_valid && $stable(
      o_mac_tx
  ));

  a_mac_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      out_load && out_in_tlp_r |-> tx_beat_valid);

  a_tlp_starts_with_sop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      load_tlp |-> tx_beat.sop == !out_in_tlp_r);

  a_dl_up_is_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dl_up == active);

  a_one_staging :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage |-> !staged_r);

  a_mac_tx_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_tx_valid |-> (o_mac_tx.data >> BEAT_W) == '0 && 32'(o_mac_tx.end_dw) < BEAT_W / 32);

  a_rx_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rx_valid |-> (o_rx.data >> BEAT_W) == '0 && 32'(o_rx.end_dw) < BEAT_W / 32);

  a_dllp_between_tlps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      load_dllp |-> !out_in_tlp_r && !load_tlp);
`endif

endmodule
