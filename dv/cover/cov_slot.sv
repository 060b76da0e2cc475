// Cover points of hot-plug events, INTx wires and power-management messages.
`default_nettype none

module tdy_cov_cfg (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_presence_change,
    input logic i_slot_present,
    input logic i_dl_change,
    input logic i_dl_up,
    input logic i_hp_event,
    input logic i_clear_pdc,
    input logic i_clear_dllsc
);

  logic hp_event_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hp_event_r <= 1'b0;
    end else begin
      hp_event_r <= i_hp_event;
    end
  end

  c_hp_insertion : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_presence_change && i_slot_present);
  c_hp_removal : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_presence_change && !i_slot_present);
  c_hp_surprise_removal : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_presence_change && !i_slot_present && i_dl_up);
  c_hp_dl_up : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dl_change && i_dl_up);
  c_hp_dl_down : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dl_change && !i_dl_up);
  c_hp_interrupt : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hp_event && !hp_event_r);
  c_hp_clear_pdc : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_pdc);
  c_hp_clear_dllsc : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_dllsc);

endmodule

bind tdy_cfg tdy_cov_cfg u_cov_cfg (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_presence_change(HOTPLUG_EN && presence_change),
    .i_slot_present   (i_slot_present),
    .i_dl_change      (HOTPLUG_EN && dl_change),
    .i_dl_up          (i_dl_up),
    .i_hp_event       (o_msg.hp_event),
    .i_clear_pdc      (HOTPLUG_EN && clear_pdc),
    .i_clear_dllsc    (HOTPLUG_EN && clear_dllsc)
);

module tdy_cov_msg (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_intx_set,
    input logic       i_intx_clear,
    input logic [1:0] i_pin,
    input logic [3:0] i_intx,
    input logic       i_pme,
    input logic       i_pme_status,
    input logic       i_pme_pending,
    input logic       i_to_ack,
    input logic       i_pm_l1_req,
    input logic       i_to_timeout
);

  logic [3:0] intx_r;
  logic       to_timeout_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intx_r       <= '0;
      to_timeout_r <= 1'b0;
    end else begin
      intx_r       <= i_intx;
      to_timeout_r <= i_to_timeout;
    end
  end

  c_inta_assert : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_intx_set && i_pin == 2'd0);
  c_intb_assert : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_intx_set && i_pin == 2'd1);
  c_intc_assert : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_intx_set && i_pin == 2'd2);
  c_intd_assert : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_intx_set && i_pin == 2'd3);
  c_inta_deassert : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_intx_clear && i_pin == 2'd0);
  c_intb_deassert : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_intx_clear && i_pin == 2'd1);
  c_intc_deassert : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_intx_clear && i_pin == 2'd2);
  c_intd_deassert : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_intx_clear && i_pin == 2'd3);
  c_inta_wire_rise : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_intx[0] && !intx_r[0]);
  c_inta_wire_fall : cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_intx[0] && intx_r[0]);
  c_intd_wire_rise : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_intx[3] && !intx_r[3]);
  c_intd_wire_fall : cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_intx[3] && intx_r[3]);
  c_pm_pme_to_status : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pme && !i_pme_status);
  c_pm_pme_to_pending : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pme && i_pme_status && !i_pme_pending);
  c_pm_pme_dropped : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pme && i_pme_status && i_pme_pending);
  c_pme_to_ack : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_to_ack);
  c_pm_l1_request : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pm_l1_req);
  c_pme_turn_off_timeout : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_to_timeout && !to_timeout_r);

endmodule

bind tdy_msg tdy_cov_msg u_cov_msg (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_intx_set   (act && head.kind == KIND_INTX_SET),
    .i_intx_clear (act && head.kind == KIND_INTX_CLEAR),
    .i_pin        (pin),
    .i_intx       (o_intx),
    .i_pme        (act && head.kind == KIND_PME),
    .i_pme_status (pme_status_r),
    .i_pme_pending(pme_pending_r),
    .i_to_ack     (to_ack),
    .i_pm_l1_req  (i_pm_l1_req),
    .i_to_timeout (o_sts.to_timeout)
);

`default_nettype wire
