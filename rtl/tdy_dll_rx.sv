// Receive side of the link layer: LCRC and sequence checks, DLLP checks, ACK and NAK scheduling.
module tdy_dll_rx
  import tdy_pkg::*;
#(
    parameter int unsigned BEAT_W = MAC_W  // 256 or 512
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,  // low clears the pipeline and NEXT_RCV_SEQ
    input logic i_active,   // DL_Active: TLPs are forwarded and acknowledged

    // MAC and check stage
    input  logic           i_mac_rx_valid,
    input  tdy_link_beat_t i_mac_rx,
    output logic           o_rx_valid,
    output tdy_rx_beat_t   o_rx,

    // Decoded traffic
    output logic                         o_tlp_start,     // first beat of a TLP, any state
    output logic                         o_dllp_valid,    // DLLP with a good CRC
    output logic         [          7:0] o_dllp_type,
    output logic         [         23:0] o_dllp_field,
    output logic                         o_bad_dllp,
    output logic                         o_bad_tlp,
    output logic                         o_credit_valid,  // TLP accepted, credits consumed
    output tdy_fc_type_e                 o_credit_type,
    output logic         [DATA_FC_W-1:0] o_credit_data,

    // ACK and NAK scheduling
    input  logic [     15:0] i_acknak_timer_cycles,
    input  logic             i_ack_sent,
    input  logic             i_nak_sent,
    output logic             o_ack_due,
    output logic             o_nak_due,
    output logic [SEQ_W-1:0] o_acknak_seq
);

  localparam int unsigned DWORDS = BEAT_W / 32;
  localparam int unsigned END_W = $clog2(DWORDS);
  localparam int unsigned DW_COUNT_W = $clog2(DWORDS + 1);
  localparam logic [31:0] LCRC_GOOD = 32'hDEBB_20E3;  // remainder of a good TLP
  localparam logic [31:0] LCRC_INVERTED = 32'h0000_0000;  // remainder with the LCRC inverted
  localparam logic [SEQ_W-1:0] HALF_SEQ = SEQ_W'(2048);

  if (BEAT_W != 256 && BEAT_W != 512) begin : g_width_err
    $fatal(1, "tdy_dll_rx: BEAT_W is %0d, only 256 and 512 are built", BEAT_W);
    tdy_dll_rx_beat_width_unsupported u_beat_width_unsupported ();
  end

  // MAC beat cut to the width of this instance
  typedef struct packed {
    logic              sop;
    logic              eop;
    logic              dllp;
    logic              err;
    logic [END_W-1:0]  end_dw;
    logic [BEAT_W-1:0] data;
  } beat_t;

  typedef struct packed {
    logic                 valid;
    logic [SEQ_W-1:0]     seq;      // from the token, first beat only
    tdy_fc_type_e         fc_type;
    logic [DATA_FC_W-1:0] credits;
    beat_t                beat;
  } stage_t;

  logic clear;
  assign clear = !i_rst_n || !i_link_up;

  // R0: INPUT REGISTER
  logic  r0_valid_r;
  beat_t r0_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      r0_valid_r <= 1'b0;
    end else begin
      r0_valid_r <= i_mac_rx_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mac_rx_valid) begin
      r0_r.sop    <= i_mac_rx.sop;
      r0_r.eop    <= i_mac_rx.eop;
      r0_r.dllp   <= i_mac_rx.dllp;
      r0_r.err    <= i_mac_rx.err;
      r0_r.end_dw <= i_mac_rx.end_dw[END_W-1:0];
      r0_r.data   <= i_mac_rx.data[BEAT_W-1:0];
    end
  end

  // R0: DLLP CHECK
  logic        r0_dllp;
  logic [15:0] dllp_crc;
  logic        dllp_good;

  assign r0_dllp = r0_r.sop && r0_r.dllp;

  tdy_crc16 u_dllp_crc (
      .i_data(r0_r.data[31:0]),
      .o_crc (dllp_crc)
  );

  assign dllp_good = r0_r.eop && !r0_r.err && (dllp_crc == r0_r.data[47:32]);

  // R0: TLP HEADER DECODE
  // Type and data credits of the TLP, for the received-credit count
  logic                         r0_tlp_first;
  logic         [          7:0] fmt_type;
  logic         [          9:0] length;
  logic                         has_data;
  tdy_fc_type_e                 r0_fc_type;
  logic         [DATA_FC_W-1:0] r0_credits;

  assign r0_tlp_first = r0_r.sop && !r0_r.dllp;
  assign fmt_type = r0_r.data[39:32];
  assign length = {r0_r.data[49:48], r0_r.data[63:56]};
  assign has_data = tdy_fmt_has_data(fmt_type[7:5]);

  always_comb begin
    if (fmt_type[4:3] == 2'b10) begin
      r0_fc_type = FC_P;
    end else if (fmt_type[4:0] == TYPE_MEM) begin
      r0_fc_type = has_data ? FC_P : FC_NP;
    end else if (fmt_type[4:1] == 4'b0101) begin
      r0_fc_type = FC_CPL;
    end else begin
      r0_fc_type = FC_NP;
    end
    if (!has_data) begin
      r0_credits = '0;
    end else if (length == '0) begin
      r0_credits = DATA_FC_W'(256);
    end else begin
      r0_credits = DATA_FC_W'((11'(length) + 11'd3) >> 2);
    end
  end

  // R0: LCRC ENGINE
  // The frame CRC nibble of the token is not covered by the LCRC.
  logic [    BEAT_W-1:0] crc_data;
  logic [DW_COUNT_W-1:0] crc_dwords;
  logic [          31:0] lcrc_state;

  always_comb begin
    crc_data = r0_r.data;
    if (r0_r.sop) begin
      crc_data[23:20] = 4'h0;
    end
    crc_dwords = r0_r.eop ? DW_COUNT_W'(r0_r.end_dw) + DW_COUNT_W'(1) : DW_COUNT_W'(DWORDS);
  end

  tdy_crc32 #(
      .DWORDS    (DWORDS),
      .SKIP_BYTES(2)
  ) u_lcrc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (r0_valid_r && !r0_dllp),
      .i_start (r0_r.sop),
      .i_data  (crc_data),
      .i_dwords(crc_dwords),
      .o_state (lcrc_state)
  );

  // R1 AND R2: DELAY FOR THE LCRC VERDICT
  stage_t r1_r;
  stage_t r2_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      r1_r.valid <= 1'b0;
      r2_r.valid <= 1'b0;
    end else begin
      r1_r.valid <= r0_valid_r && !r0_dllp;
      r2_r.valid <= r1_r.valid;
    end
  end

  // Later beats carry payload where the header was, so only a first beat
  // loads the decode and R1 holds it until the end beat has passed.
  always_ff @(posedge i_clk) begin
    r1_r.seq <= {r0_r.data[19:16], r0_r.data[31:24]};
    if (r0_tlp_first) begin
      r1_r.fc_type <= r0_fc_type;
      r1_r.credits <= r0_credits;
    end
    r1_r.beat <= r0_r;
    r2_r.seq <= r1_r.seq;
    r2_r.fc_type <= r1_r.fc_type;
    r2_r.credits <= r1_r.credits;
    r2_r.beat <= r1_r.beat;
  end

  // R2: SEQUENCE AND VERDICT
  // The sequence number is compared here, not on arrival, so the verdict
  // of the TLP just ahead has already moved NEXT_RCV_SEQ. A TLP that sits
  // whole in one beat gets its compare and its verdict in the same cycle.
  logic [SEQ_W-1:0] next_rcv_seq_r;  // NEXT_RCV_SEQ
  logic [SEQ_W-1:0] seq_distance;
  logic             expected_r;
  logic             duplicate_r;
  logic             expected;
  logic             duplicate;
  logic             r2_tlp;
  logic             r2_end;
  logic             lcrc_good;
  logic             nullified;
  logic             accept;
  logic             duplicate_end;
  logic             bad_end;
  logic             forward;

  assign seq_distance = next_rcv_seq_r - r2_r.seq;
  assign r2_tlp = r2_r.valid && i_active;
  assign expected = r2_r.beat.sop ? (seq_distance == '0) : expected_r;
  assign duplicate = r2_r.beat.sop ? ((seq_distance != '0) && (seq_distance <= HALF_SEQ)) : duplicate_r;
  assign r2_end = r2_tlp && r2_r.beat.eop;
  assign lcrc_good = (lcrc_state == LCRC_GOOD);
  assign nullified = r2_r.beat.err && (lcrc_state == LCRC_INVERTED);
  assign accept = r2_end && !r2_r.beat.err && lcrc_good && expected;
  assign duplicate_end = r2_end && !r2_r.beat.err && lcrc_good && duplicate;
  assign bad_end = r2_end && !nullified && !accept && !duplicate_end;
  assign forward = r2_tlp && expected;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      next_rcv_seq_r <= '0;
      expected_r <= 1'b0;
      duplicate_r <= 1'b0;
    end else begin
      if (r2_tlp && r2_r.beat.sop) begin
        expected_r  <= expected;
        duplicate_r <= duplicate;
      end
      if (accept) begin
        next_rcv_seq_r <= next_rcv_seq_r + SEQ_W'(1);
      end
    end
  end

  // OUTPUTS TO THE CHECK STAGE
  logic              rx_valid_r;
  logic              rx_sop_r;
  logic              rx_eop_r;
  logic              rx_ok_r;
  logic [ END_W-1:0] rx_end_dw_r;
  logic [BEAT_W-1:0] rx_data_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      rx_valid_r <= 1'b0;
    end else begin
      rx_valid_r <= forward;
    end
  end

  always_ff @(posedge i_clk) begin
    if (forward) begin
      rx_sop_r <= r2_r.beat.sop;
      rx_eop_r <= r2_r.beat.eop;
      rx_ok_r <= accept;
      rx_end_dw_r <= r2_r.beat.end_dw;
      rx_data_r <= r2_r.beat.data;
    end
  end

  // Bits above the beat of this instance are driven to zero.
  always_comb begin
    o_rx = '0;
    o_rx.sop = rx_sop_r;
    o_rx.eop = rx_eop_r;
    o_rx.ok = rx_ok_r;
    o_rx.end_dw = LINK_END_W'(rx_end_dw_r);
    o_rx.data[BEAT_W-1:0] = rx_data_r;
  end

  assign o_rx_valid = rx_valid_r;

  // ACK AND NAK SCHEDULING
  logic        nak_scheduled_r;  // NAK_SCHEDULED
  logic        nak_owed_r;
  logic        ack_owed_r;
  logic        ack_now_r;  // a duplicate asks for an ACK without waiting
  logic [15:0] acknak_timer_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      nak_scheduled_r <= 1'b0;
      nak_owed_r <= 1'b0;
      ack_owed_r <= 1'b0;
      ack_now_r <= 1'b0;
      acknak_timer_r <= '0;
    end else begin
      if (i_nak_sent) begin
        nak_owed_r <= 1'b0;
        ack_owed_r <= 1'b0;
        ack_now_r  <= 1'b0;
      end
      if (i_ack_sent) begin
        ack_owed_r <= 1'b0;
        ack_now_r  <= 1'b0;
      end

      // Events of this cycle win over the clears above, because the DLLP
      // just staged carries the sequence number from before them.
      if (accept) begin
        nak_scheduled_r <= 1'b0;
        nak_owed_r <= 1'b0;
        ack_owed_r <= 1'b1;
      end else if (duplicate_end) begin
        ack_owed_r <= 1'b1;
        ack_now_r  <= 1'b1;
      end else if (bad_end && !nak_scheduled_r) begin
        nak_scheduled_r <= 1'b1;
        nak_owed_r <= 1'b1;
      end

      if (!ack_owed_r || i_ack_sent || i_nak_sent) begin
        acknak_timer_r <= '0;
      end else if (acknak_timer_r != '1) begin
        acknak_timer_r <= acknak_timer_r + 16'd1;
      end
    end
  end

  assign o_nak_due = nak_owed_r;
  assign o_ack_due = ack_owed_r && !nak_owed_r
      && (ack_now_r || (acknak_timer_r >= i_acknak_timer_cycles));
  assign o_acknak_seq = next_rcv_seq_r - SEQ_W'(1);

  // DECODED EVENTS
  logic                         tlp_start_r;
  logic                         dllp_valid_r;
  logic         [          7:0] dllp_type_r;
  logic         [         23:0] dllp_field_r;
  logic                         bad_dllp_r;
  logic                         bad_tlp_r;
  logic                         credit_valid_r;
  tdy_fc_type_e                 credit_type_r;
  logic         [DATA_FC_W-1:0] credit_data_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      tlp_start_r <= 1'b0;
      dllp_valid_r <= 1'b0;
      bad_dllp_r <= 1'b0;
      bad_tlp_r <= 1'b0;
      credit_valid_r <= 1'b0;
    end else begin
      tlp_start_r <= r0_valid_r && r0_tlp_first;
      dllp_valid_r <= r0_valid_r && r0_dllp && dllp_good;
      bad_dllp_r <= r0_valid_r && r0_dllp && !dllp_good;
      bad_tlp_r <= bad_end;
      credit_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    dllp_type_r   <= r0_r.data[7:0];
    dllp_field_r  <= {r0_r.data[15:8], r0_r.data[23:16], r0_r.data[31:24]};
    credit_type_r <= r2_r.fc_type;
    credit_data_r <= r2_r.credits;
  end

  assign o_tlp_start = tlp_start_r;
  assign o_dllp_valid = dllp_valid_r;
  assign o_dllp_type = dllp_type_r;
  assign o_dllp_field = dllp_field_r;
  assign o_bad_dllp = bad_dllp_r;
  assign o_bad_tlp = bad_tlp_r;
  assign o_credit_valid = credit_valid_r;
  assign o_credit_type = credit_type_r;
  assign o_credit_data = credit_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off UNUSEDSIGNAL
  // The upper end_dw bit of a 256-bit instance is read only here.
  logic [LINK_END_W-1:0] mac_end_dw;
  // verilator lint_on UNUSEDSIGNAL
  assign mac_end_dw = i_mac_rx.end_dw;

  a_mac_end_in_beat :
  assert property (@(posedge i_clk) disable iff (clear)
      i_mac_rx_valid && i_mac_rx.eop |-> 32'(mac_end_dw) < DWORDS);

  a_forward_expected_only :
  assert property (@(posedge i_clk) disable iff (clear)
      forward && r2_r.beat.sop |-> r2_r.seq == next_rcv_seq_r);

  a_ok_on_end_only :
  assert property (@(posedge i_clk) disable iff (clear) rx_valid_r && rx_ok_r |-> rx_eop_r);

  a_one_verdict :
  assert property (@(posedge i_clk) disable iff (clear) $onehot0({accept, duplicate_end, bad_end}));

  a_nullified_silent :
  assert property (@(posedge i_clk) disable iff (clear) r2_end && nullified |-> !accept && !bad_end);

  a_nak_needs_scheduled :
  assert property (@(posedge i_clk) disable iff (clear) nak_owed_r |-> nak_scheduled_r);

  a_dllp_one_beat :
  assert property (@(posedge i_clk) disable iff (clear) r0_valid_r && r0_dllp |-> r0_r.eop);

  logic r1_later_beat;
  assign r1_later_beat = r1_r.valid && !r1_r.beat.sop;

  a_type_from_first_beat :
  assert property (@(posedge i_clk) disable iff (clear) r1_later_beat |-> $stable(r1_r.fc_type));

  a_credits_from_first_beat :
  assert property (@(posedge i_clk) disable iff (clear) r1_later_beat |-> $stable(r1_r.credits));

  a_rx_sequence_advances_once :
  assert property (@(posedge i_clk) disable iff (clear) accept |=> next_rcv_seq_r == SEQ_W'($past(
      next_rcv_seq_r
  ) + SEQ_W'(1)));
`endif

endmodule
