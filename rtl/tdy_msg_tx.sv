// Messages sent by a root port: PME_Turn_Off with its acknowledge timer, PM_Active_State_Nak, Set_Slot_Power_Limit.
module tdy_msg_tx
  import tdy_pkg::*;
  import tdy_regs_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter bit HOTPLUG_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,
    input logic i_dl_up,

    input logic         [          15:0] i_requester_id,
    input logic                          i_pm_l1_req,     // PM_Active_State_Request_L1
    input logic                          i_to_ack,        // PME_TO_Ack acted on
    // verilator lint_off UNUSEDSIGNAL
    // Only PM_CTL writes are decoded here
    input tdy_reg_wr_t                   i_reg_wr,
    // Only the slot power fields are used here
    input tdy_cfg_msg_t                  i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [TIMER_US_W-1:0] i_pme_to_us,

    output logic         o_txp_valid,
    output tdy_tx_line_t o_txp,
    input  logic         i_txp_ready,
    output tdy_msg_sts_t o_sts
);

  localparam int unsigned TURN_OFF_BIT = 0;
  localparam int unsigned TO_ACK_BIT = 8;
  localparam int unsigned TO_TIMEOUT_BIT = 10;

  // PM_CTL WRITES
  logic pm_ctl_wr;
  logic turn_off_wr;
  logic to_ack_clear;
  logic to_timeout_clear;

  assign pm_ctl_wr        = i_reg_wr.valid && i_reg_wr.offset == PORT_PM_CTL;
  assign turn_off_wr      = pm_ctl_wr && i_reg_wr.data[TURN_OFF_BIT];
  assign to_ack_clear     = pm_ctl_wr && i_reg_wr.data[TO_ACK_BIT];
  assign to_timeout_clear = pm_ctl_wr && i_reg_wr.data[TO_TIMEOUT_BIT];

  // MESSAGES OWED
  // Each message is owed at most once. Everything owed is discarded while
  // the link is down.
  logic dl_up_r;
  logic slot_power_owed_r;
  logic nak_owed_r;
  logic turn_off_owed_r;
  logic out_valid_r;
  logic out_free;
  logic send_slot_power;
  logic send_nak;
  logic send_turn_off;
  logic turn_off_start;

  assign out_free = !out_valid_r || i_txp_ready;
  assign send_slot_power = out_free && slot_power_owed_r;
  assign send_nak = out_free && !slot_power_owed_r && nak_owed_r;
  assign send_turn_off = out_free && !slot_power_owed_r && !nak_owed_r && turn_off_owed_r;
  assign turn_off_start = turn_off_wr && !o_sts.turn_off_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dl_up_r           <= 1'b0;
      slot_power_owed_r <= 1'b0;
      nak_owed_r        <= 1'b0;
      turn_off_owed_r   <= 1'b0;
    end else begin
      dl_up_r <= i_dl_up;
      if (!i_dl_up) begin
        slot_power_owed_r <= 1'b0;
        nak_owed_r        <= 1'b0;
        turn_off_owed_r   <= 1'b0;
      end else begin
        if (HOTPLUG_EN && (!dl_up_r || i_cfg.slot_power_wr)) begin
          slot_power_owed_r <= 1'b1;
        end else if (send_slot_power) begin
          slot_power_owed_r <= 1'b0;
        end
        if (i_pm_l1_req) begin
          nak_owed_r <= 1'b1;
        end else if (send_nak) begin
          nak_owed_r <= 1'b0;
        end
        if (turn_off_start) begin
          turn_off_owed_r <= 1'b1;
        end else if (send_turn_off) begin
          turn_off_owed_r <= 1'b0;
        end
      end
    end
  end

  // MESSAGE HEADERS
  function automatic tdy_tx_line_t message(input logic [7:0] code, input tdy_type_e routing,
                                           input logic with_data, input logic [31:0] data_dw,
                                           input logic [15:0] requester_id);
    tdy_tx_line_t line;
    line                = '0;
    line.sop            = 1'b1;
    line.eop            = 1'b1;
    line.hdr.dw0.fmt    = with_data ? FMT_4DW_DATA : FMT_4DW;
    line.hdr.dw0.typ    = routing;
    line.hdr.dw0.length = with_data ? LEN_W'(1) : '0;
    line.hdr.dw1        = {requester_id, 8'h00, code};
    // The payload DW is a data DW, so bits 7:0 go first on the wire.
    line.data[31:0]     = data_dw;
    return line;
  endfunction

  // The output register keeps the message and its two variable fields, not
  // the whole transmit line, whose other bits are constant.
  typedef enum logic [1:0] {
    OUT_SLOT_POWER,
    OUT_NAK,
    OUT_TURN_OFF
  } out_kind_e;

  out_kind_e           out_kind_r;
  logic         [ 9:0] out_power_r;
  logic         [15:0] out_id_r;
  tdy_tx_line_t        out_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (!i_dl_up) begin
      out_valid_r <= 1'b0;
    end else if (send_slot_power || send_nak || send_turn_off) begin
      out_valid_r <= 1'b1;
    end else if (i_txp_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_slot_power || send_nak || send_turn_off) begin
      out_power_r <= i_cfg.slot_power;
      out_id_r    <= i_requester_id;
    end
    if (send_slot_power) begin
      out_kind_r <= OUT_SLOT_POWER;
    end else if (send_nak) begin
      out_kind_r <= OUT_NAK;
    end else if (send_turn_off) begin
      out_kind_r <= OUT_TURN_OFF;
    end
  end

  always_comb begin
    case (out_kind_r)
      OUT_SLOT_POWER:
      out_line = message(MSG_SET_SPL, TYPE_MSG_LOCAL, 1'b1, {22'd0, out_power_r}, out_id_r);
      OUT_NAK: out_line = message(MSG_PM_AS_NAK, TYPE_MSG_LOCAL, 1'b0, '0, out_id_r);
      default: out_line = message(MSG_PME_TURN_OFF, TYPE_MSG_BCAST, 1'b0, '0, out_id_r);
    endcase
  end

  // Only the Turn_Off of PM_CTL needs to know it is in the output register
  logic turn_off_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_off_out_r <= 1'b0;
    end else if (!i_dl_up) begin
      turn_off_out_r <= 1'b0;
    end else if (out_free) begin
      turn_off_out_r <= send_turn_off;
    end
  end

  assign o_txp_valid = out_valid_r;
  assign o_txp = out_line;

  // ACKNOWLEDGE WAIT
  // The wait starts with the TURN_OFF write, so a message lost with the link
  // still ends in TO_TIMEOUT.
  logic                  waiting_r;
  logic [TIMER_US_W-1:0] wait_us_r;
  logic                  to_ack_r;
  logic                  to_timeout_r;
  logic                  expired;

  assign expired = waiting_r && (i_pme_to_us != '0) && (wait_us_r >= i_pme_to_us);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r    <= 1'b0;
      wait_us_r    <= '0;
      to_ack_r     <= 1'b0;
      to_timeout_r <= 1'b0;
    end else begin
      if (turn_off_start) begin
        waiting_r <= 1'b1;
        wait_us_r <= '0;
      end else if (i_to_ack || expired) begin
        waiting_r <= 1'b0;
      end else if (waiting_r && i_tick_1us && wait_us_r != '1) begin
        wait_us_r <= wait_us_r + 1'b1;
      end

      if (i_to_ack) begin
        to_ack_r <= 1'b1;
      end else if (to_ack_clear) begin
        to_ack_r <= 1'b0;
      end

      if (expired && !i_to_ack && !turn_off_start) begin
        to_timeout_r <= 1'b1;
      end else if (to_timeout_clear) begin
        to_timeout_r <= 1'b0;
      end
    end
  end

  assign o_sts.to_ack        = to_ack_r;
  assign o_sts.to_timeout    = to_timeout_r;
  assign o_sts.turn_off_busy = turn_off_owed_r || turn_off_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_txp_valid && !i_txp_ready && i_dl_up) |=> (o_txp_valid && $stable(
      o_txp
  ) || !i_dl_up));

  a_one_message_per_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {send_slot_power, send_nak, send_turn_off}
  ));

  a_nothing_owed_when_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_dl_up |=> !(slot_power_owed_r || nak_owed_r || turn_off_owed_r || o_txp_valid));

  if (!HOTPLUG_EN) begin : g_no_slot_power
    a_no_slot_power :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !slot_power_owed_r);
  end

  a_port_in_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_requester_id[7:3] == 5'(PORT));
`endif

endmodule
