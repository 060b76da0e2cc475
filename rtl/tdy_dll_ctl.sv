// DL state machine with flow-control initialisation, partner credit limits and link events.
module tdy_dll_ctl
  import tdy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_link_up,
    input  logic i_link_down_expected,  // disable or hot reset requested
    output logic o_active,              // DL_Active

    // Received DLLPs
    input  logic        i_dllp_valid,
    input  logic [ 7:0] i_dllp_type,
    // verilator lint_off UNUSEDSIGNAL
    // Scale fields are ignored because scaled flow control is not supported.
    input  logic [23:0] i_dllp_field,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        i_tlp_start,     // first beat of a received TLP
    output logic        o_acknak_valid,
    output logic        o_acknak_nak,

    // Events of the receive and transmit units
    input logic i_bad_tlp,
    input logic i_bad_dllp,
    input logic i_replay_timeout,
    input logic i_replay_rollover,
    input logic i_dl_protocol,

    output tdy_fc_limit_t [NUM_FC_TYPES-1:0] o_fc_limit,
    output tdy_dl_state_e                    o_dl_state,
    output logic                             o_dl_up,
    output logic                             o_pm_l1_req,
    output tdy_err_evt_t                     o_err_evt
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
  logic                 init2_exit;

  assign is_ack = i_dllp_valid && (i_dllp_type == DLLP_ACK);
  assign is_nak = i_dllp_valid && (i_dllp_type == DLLP_NAK);
  assign is_pm_l1 = i_dllp_valid && (i_dllp_type == DLLP_PM_AS_REQ_L1);
  assign fc_index = i_dllp_type[5:4];
  assign fc_dllp = i_dllp_valid && (i_dllp_type[3:0] == 4'h0) && (fc_index != 2'd3);
  assign is_init_fc1 = fc_dllp && (i_dllp_type[7:6] == 2'b01);
  assign is_init_fc2 = fc_dllp && (i_dllp_type[7:6] == 2'b11);
  assign is_update_fc = fc_dllp && (i_dllp_type[7:6] == 2'b10);
  assign rx_hdr_fc = i_dllp_field[21:14];
  assign rx_data_fc = i_dllp_field[11:0];
  assign init2_exit = is_init_fc2 || is_update_fc || i_tlp_start;

  // DL STATE
  tdy_dl_state_e                    dl_state_r;
  tdy_dl_state_e                    dl_state_nxt;
  logic                             active;
  logic                             link_up_r;
  logic          [NUM_FC_TYPES-1:0] fc_seen_r;  // InitFC of each type received in DL_Init1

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
      err_evt_r.cor[COR_BAD_TLP] <= i_bad_tlp;
      err_evt_r.cor[COR_BAD_DLLP] <= i_bad_dllp;
      err_evt_r.cor[COR_REPLAY_TIMEOUT] <= i_replay_timeout;
      err_evt_r.cor[COR_REPLAY_ROLLOVER] <= i_replay_rollover;
      err_evt_r.unc[UNC_DL_PROTOCOL] <= i_dl_protocol;
      err_evt_r.unc[UNC_SURPRISE_DOWN] <= surprise_down;
    end
  end

  assign o_active = active;
  assign o_acknak_valid = active && (is_ack || is_nak);
  assign o_acknak_nak = is_nak;
  assign o_fc_limit = fc_limit_r;
  assign o_dl_state = dl_state_r;
  assign o_dl_up = dl_up_r;
  assign o_pm_l1_req = pm_l1_r;
  assign o_err_evt = err_evt_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_dl_up_is_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dl_up == active);

  a_init_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dl_state_r == DL_INIT2 && i_link_up |-> &fc_seen_r);
`endif

endmodule
