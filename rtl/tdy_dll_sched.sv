// DLLP transmit scheduler: advertised credits, InitFC rounds, UpdateFC timer and Ack/Nak staging.
module tdy_dll_sched
  import tdy_pkg::*;
#(
    parameter int unsigned ADV_P_HDR = 64,  // advertised credits, 0 is infinite
    parameter int unsigned ADV_P_DATA = 512,
    parameter int unsigned ADV_NP_HDR = 32,
    parameter int unsigned ADV_NP_DATA = 32,
    parameter int unsigned ADV_CPL_HDR = 0,
    parameter int unsigned ADV_CPL_DATA = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic          i_link_up,
    input tdy_dl_state_e i_dl_state,

    // Credits taken by received TLPs and returned by the transaction layer
    input logic                           i_credit_valid,
    input tdy_fc_type_e                   i_credit_type,
    input logic           [DATA_FC_W-1:0] i_credit_data,
    input tdy_fc_return_t                 i_fc_return,
    input logic           [         15:0] i_updatefc_timer_cycles,

    // Ack/Nak requests of the receive side
    input  logic             i_ack_due,
    input  logic             i_nak_due,
    input  logic [SEQ_W-1:0] i_acknak_seq,
    output logic             o_ack_sent,
    output logic             o_nak_sent,

    // DLLP CRC, outside this unit
    output logic [31:0] o_stage_content,  // as sent, first byte in [7:0]
    input  logic [15:0] i_stage_crc,

    output logic        o_staged,
    output logic [47:0] o_staged_dllp,  // CRC above content
    input  logic        i_staged_taken
);

  localparam int unsigned INIT_PERIOD = 32;  // cycles between InitFC rounds, power of 2
  localparam int unsigned INIT_TIMER_W = $clog2(INIT_PERIOD);
  localparam int unsigned STARVED_DATA = 16;  // data credits of one 256-byte payload

  localparam logic [NUM_FC_TYPES-1:0][HDR_FC_W-1:0] ADV_HDR = {
    HDR_FC_W'(ADV_CPL_HDR), HDR_FC_W'(ADV_NP_HDR), HDR_FC_W'(ADV_P_HDR)
  };
  localparam logic [NUM_FC_TYPES-1:0][DATA_FC_W-1:0] ADV_DATA = {
    DATA_FC_W'(ADV_CPL_DATA), DATA_FC_W'(ADV_NP_DATA), DATA_FC_W'(ADV_P_DATA)
  };

  logic active;
  logic in_init;

  assign active  = (i_dl_state == DL_ACTIVE);
  assign in_init = (i_dl_state == DL_INIT1) || (i_dl_state == DL_INIT2);

  // ADVERTISED CREDITS
  logic [NUM_FC_TYPES-1:0][ HDR_FC_W-1:0] alloc_hdr_r;  // CREDITS_ALLOCATED
  logic [NUM_FC_TYPES-1:0][DATA_FC_W-1:0] alloc_data_r;
  logic [NUM_FC_TYPES-1:0][ HDR_FC_W-1:0] rcvd_hdr_r;  // CREDITS_RECEIVED
  logic [NUM_FC_TYPES-1:0][DATA_FC_W-1:0] rcvd_data_r;
  logic [NUM_FC_TYPES-1:0][ HDR_FC_W-1:0] sent_hdr_r;  // limits of the last UpdateFC or InitFC
  logic [NUM_FC_TYPES-1:0][DATA_FC_W-1:0] sent_data_r;
  logic [NUM_FC_TYPES-1:0]                starved_r;
  logic [NUM_FC_TYPES-1:0]                returned;
  logic [NUM_FC_TYPES-1:0]                returned_r;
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

  for (genvar t = 0; t < NUM_FC_TYPES; t++) begin : g_returned
    assign returned[t] = i_fc_return.valid && (i_fc_return.fc_type == tdy_fc_type_e'(t))
        && type_finite[t];
  end

  assign update_expire = active && (update_timer_r >= i_updatefc_timer_cycles);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !active) begin
      alloc_hdr_r <= ADV_HDR;
      alloc_data_r <= ADV_DATA;
      rcvd_hdr_r <= '0;
      rcvd_data_r <= '0;
      sent_hdr_r <= ADV_HDR;
      sent_data_r <= ADV_DATA;
      starved_r <= '0;
      returned_r <= '0;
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
        // Starvation is judged against the limits the partner holds, not
        // CREDITS_ALLOCATED, which already counts returns still unadvertised.
        starved_r[t] <= ((ADV_HDR[t] != '0) && (sent_hdr_r[t] == rcvd_hdr_r[t]))
            || ((ADV_DATA[t] != '0)
                && (DATA_FC_W'(sent_data_r[t] - rcvd_data_r[t]) < DATA_FC_W'(STARVED_DATA)));
        if (i_credit_valid && i_credit_type == tdy_fc_type_e'(t)) begin
          rcvd_hdr_r[t]  <= rcvd_hdr_r[t] + HDR_FC_W'(1);
          rcvd_data_r[t] <= rcvd_data_r[t] + i_credit_data;
        end
        if (update_staged[t]) begin
          sent_hdr_r[t]  <= alloc_hdr_r[t];
          sent_data_r[t] <= alloc_data_r[t];
          fc_dirty_r[t]  <= 1'b0;
          fc_due_r[t]    <= 1'b0;
        end
        if (update_expire && type_finite[t] && (fc_dirty_r[t] || update_rounds_r == 2'd3)) begin
          fc_due_r[t] <= 1'b1;
        end

        // A return is held for a cycle to meet the starvation verdict on the
        // counts of its own cycle, which starved_r shows one cycle late.
        returned_r[t] <= returned[t];
        if (starved_r[t] && returned_r[t]) begin
          fc_due_r[t] <= 1'b1;
        end
        if (returned[t]) begin
          alloc_hdr_r[t]  <= alloc_hdr_r[t] + HDR_FC_W'(1);
          alloc_data_r[t] <= alloc_data_r[t] + i_fc_return.data_credits;
          fc_dirty_r[t]   <= 1'b1;
        end
      end
    end
  end

  // DLLP CHOICE
  // One DLLP waits in the staging register with its CRC until the output
  // takes it. Nak goes before Ack, and Ack before UpdateFC.
  logic                    staged_r;
  logic [            31:0] staged_content_r;
  logic [            15:0] staged_crc_r;
  logic                    stage;
  logic                    ack_sent;
  logic                    nak_sent;
  logic [             7:0] stage_type;
  logic [            23:0] stage_field;
  logic [NUM_FC_TYPES-1:0] init_pending_r;
  logic [INIT_TIMER_W-1:0] init_timer_r;
  logic [NUM_FC_TYPES-1:0] init_staged;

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
        if (i_nak_due) begin
          stage = 1'b1;
          nak_sent = 1'b1;
          stage_type = DLLP_NAK;
          stage_field = {12'h000, i_acknak_seq};
        end else if (i_ack_due) begin
          stage = 1'b1;
          ack_sent = 1'b1;
          stage_type = DLLP_ACK;
          stage_field = {12'h000, i_acknak_seq};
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
            stage_type = ((i_dl_state == DL_INIT1) ? DLLP_INIT_FC1_P : DLLP_INIT_FC2_P) | 8'(t << 4);
            stage_field = fc_field(ADV_HDR[t], ADV_DATA[t]);
          end
        end
      end
    end
  end

  assign o_stage_content = tdy_dw_swap({stage_type, stage_field});
  assign o_ack_sent = ack_sent;
  assign o_nak_sent = nak_sent;

  // STAGING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      staged_r <= 1'b0;
      init_pending_r <= '0;
      init_timer_r <= '0;
    end else begin
      if (stage) begin
        staged_r <= 1'b1;
      end else if (i_staged_taken) begin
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
      staged_content_r <= o_stage_content;
      staged_crc_r <= i_stage_crc;
    end
  end

  assign o_staged = staged_r;
  assign o_staged_dllp = {staged_crc_r, staged_content_r};

`ifndef SYNTHESIS
  // ASSERTIONS
  a_one_staging :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage |-> !staged_r);

  a_taken_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      i_staged_taken |-> staged_r);

  a_acknak_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ack_sent && nak_sent));

  a_due_finite_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fc_due_r & ~type_finite) == '0);

  for (genvar t = 0; t < NUM_FC_TYPES; t++) begin : g_fc_assert
    // Every credit returned since the last UpdateFC leaves fc_dirty_r set.
    a_clean_is_advertised :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !fc_dirty_r[t] |-> sent_hdr_r[t] == alloc_hdr_r[t] && sent_data_r[t] == alloc_data_r[t]);

    a_starved_return_due :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !active)
        starved_r[t] && returned_r[t] |=> fc_due_r[t]);
  end
`endif

endmodule
