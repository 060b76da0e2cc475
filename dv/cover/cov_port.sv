// Cover points of one root port: TLP types, completions, tags, messages and link events.
`default_nettype none

module tdy_cov_port
  import tdy_pkg::*;
#(
    parameter int unsigned PORT = 0  // keeps the points of each port apart
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_rx_valid,
    input tdy_rx_beat_t    i_rx,
    input logic            i_tx_valid,
    input logic            i_tx_ready,
    input tdy_tx_beat_t    i_tx,
    input logic            i_link_up,
    input logic            i_mac_rx_valid,
    input tdy_mac_beat_t   i_mac_rx,
    input logic            i_mac_tx_valid,
    input logic            i_mac_tx_ready,
    input tdy_mac_beat_t   i_mac_tx,
    input logic            i_cto,
    input logic            i_unexpected_cpl,
    input logic            i_crs_cpl,
    input logic            i_err_msg_valid,
    input tdy_err_msg_t    i_err_msg,
    input logic [7:0]      i_sec_bus,
    input logic            i_contained,
    input logic            i_replay_active
);

  // RECEIVED TLP, TOKEN IN DW0 AND HEADER FROM DW1
  logic        rx_sop;
  logic [ 7:0] rx_ft;
  logic [ 7:0] rx_code;
  logic [ 2:0] rx_status;
  logic [12:0] rx_len_bytes;
  logic [12:0] rx_count;
  logic [ 6:0] rx_lower;
  logic [ 7:0] rx_tag;
  logic        rx_np;
  logic        rx_cpl;
  logic        rx_msg;

  assign rx_sop = i_rx_valid && i_rx.sop;
  assign rx_ft = i_rx.data[39:32];
  assign rx_code = i_rx.data[95:88];
  assign rx_status = i_rx.data[87:85];
  assign rx_len_bytes = {i_rx.data[49:48], i_rx.data[63:56]} == 10'd0 ? 13'd4096
      : 13'({i_rx.data[49:48], i_rx.data[63:56]}) << 2;
  assign rx_count = {i_rx.data[83:80], i_rx.data[95:88]} == 12'd0 ? 13'd4096
      : 13'({i_rx.data[83:80], i_rx.data[95:88]});
  assign rx_lower = i_rx.data[126:120];
  assign rx_tag = i_rx.data[87:80];
  assign rx_np = rx_ft inside {8'h00, 8'h20, 8'h01, 8'h21, 8'h02, 8'h42, 8'h04, 8'h44, 8'h05, 8'h45,
      8'h4C, 8'h6C, 8'h4D, 8'h6D, 8'h4E, 8'h6E};
  assign rx_cpl = rx_ft inside {8'h0A, 8'h4A, 8'h0B, 8'h4B};
  assign rx_msg = rx_ft[7:3] inside {5'b00110, 5'b01110};

  // SENT TLP, HEADER FROM DW0
  logic        tx_sop;
  logic [ 7:0] tx_ft;
  logic [ 7:0] tx_code;
  logic [ 2:0] tx_status;
  logic [12:0] tx_len_bytes;
  logic [12:0] tx_count;
  logic [ 6:0] tx_lower;
  logic [ 7:0] tx_tag;
  logic        tx_np;
  logic        tx_cpl;
  logic        tx_msg;

  assign tx_sop = i_tx_valid && i_tx_ready && i_tx.sop;
  assign tx_ft = i_tx.data[7:0];
  assign tx_code = i_tx.data[63:56];
  assign tx_status = i_tx.data[55:53];
  assign tx_len_bytes = {i_tx.data[17:16], i_tx.data[31:24]} == 10'd0 ? 13'd4096
      : 13'({i_tx.data[17:16], i_tx.data[31:24]}) << 2;
  assign tx_count = {i_tx.data[51:48], i_tx.data[63:56]} == 12'd0 ? 13'd4096
      : 13'({i_tx.data[51:48], i_tx.data[63:56]});
  assign tx_lower = i_tx.data[94:88];
  assign tx_tag = i_tx.data[55:48];
  assign tx_np = tx_ft inside {8'h00, 8'h20, 8'h01, 8'h21, 8'h02, 8'h42, 8'h04, 8'h44, 8'h05, 8'h45,
      8'h4C, 8'h6C, 8'h4D, 8'h6D, 8'h4E, 8'h6E};
  assign tx_cpl = tx_ft inside {8'h0A, 8'h4A, 8'h0B, 8'h4B};
  assign tx_msg = tx_ft[7:3] inside {5'b00110, 5'b01110};

  // LINK STATE AND HISTORY
  logic link_up_r;
  logic rx_in_tlp_r;
  logic tx_in_tlp_r;
  logic cto_seen_r;
  logic crs_seen_r;
  logic contained_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_up_r   <= 1'b0;
      rx_in_tlp_r <= 1'b0;
      tx_in_tlp_r <= 1'b0;
      cto_seen_r  <= 1'b0;
      crs_seen_r  <= 1'b0;
      contained_r <= 1'b0;
    end else begin
      link_up_r   <= i_link_up;
      contained_r <= i_contained;
      if (i_mac_rx_valid && i_mac_rx.eop) begin
        rx_in_tlp_r <= 1'b0;
      end else if (i_mac_rx_valid && i_mac_rx.sop && !i_mac_rx.dllp) begin
        rx_in_tlp_r <= 1'b1;
      end
      if (i_mac_tx_valid && i_mac_tx_ready && i_mac_tx.eop) begin
        tx_in_tlp_r <= 1'b0;
      end else if (i_mac_tx_valid && i_mac_tx_ready && i_mac_tx.sop && !i_mac_tx.dllp) begin
        tx_in_tlp_r <= 1'b1;
      end
      if (i_cto) begin
        cto_seen_r <= 1'b1;
      end
      if (i_crs_cpl) begin
        crs_seen_r <= 1'b1;
      end
    end
  end

  // TLP TYPES RECEIVED
  c_rx_mrd32 : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft == 8'h00);
  c_rx_mrd64 : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft == 8'h20);
  c_rx_mrdlk : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft inside {8'h01, 8'h21});
  c_rx_mwr32 : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft == 8'h40);
  c_rx_mwr64 : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft == 8'h60);
  c_rx_iord : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft == 8'h02);
  c_rx_iowr : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft == 8'h42);
  c_rx_cfgrd0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft == 8'h04);
  c_rx_cfgwr0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft == 8'h44);
  c_rx_cfgrd1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft == 8'h05);
  c_rx_cfgwr1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft == 8'h45);
  c_rx_cpl : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft == 8'h0A);
  c_rx_cpld : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft == 8'h4A);
  c_rx_cpllk : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft inside {8'h0B, 8'h4B});
  c_rx_msg : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft[7:3] == 5'b00110);
  c_rx_msgd : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft[7:3] == 5'b01110);
  c_rx_fetchadd : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft inside {8'h4C, 8'h6C});
  c_rx_swap : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft inside {8'h4D, 8'h6D});
  c_rx_cas : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft inside {8'h4E, 8'h6E});
  c_rx_prefix : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_ft[7:5] == 3'b100);

  // TLP TYPES SENT
  c_tx_mrd32 : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft == 8'h00);
  c_tx_mrd64 : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft == 8'h20);
  c_tx_mwr32 : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft == 8'h40);
  c_tx_mwr64 : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft == 8'h60);
  c_tx_iord : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft == 8'h02);
  c_tx_iowr : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft == 8'h42);
  c_tx_cfgrd0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft == 8'h04);
  c_tx_cfgwr0 : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft == 8'h44);
  c_tx_cfgrd1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft == 8'h05);
  c_tx_cfgwr1 : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft == 8'h45);
  c_tx_cpl : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft == 8'h0A);
  c_tx_cpld : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft == 8'h4A);
  c_tx_msg : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft[7:3] == 5'b00110);
  c_tx_msgd : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft[7:3] == 5'b01110);
  c_tx_fetchadd : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft inside {8'h4C, 8'h6C});
  c_tx_swap : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft inside {8'h4D, 8'h6D});
  c_tx_cas : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_ft inside {8'h4E, 8'h6E});

  // COMPLETION STATUS
  c_rx_cpl_sc : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_cpl && rx_status == CPL_SC);
  c_rx_cpl_ur : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_cpl && rx_status == CPL_UR);
  c_rx_cpl_ca : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_cpl && rx_status == CPL_CA);
  c_rx_cpl_crs : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_cpl && rx_status == CPL_CRS);
  c_tx_cpl_sc : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_cpl && tx_status == CPL_SC);
  c_tx_cpl_ur : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_cpl && tx_status == CPL_UR);
  c_tx_cpl_ca : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_cpl && tx_status == CPL_CA);
  c_tx_cpl_crs : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_cpl && tx_status == CPL_CRS);

  // SPLIT READS
  // A CplD whose Byte Count exceeds its own payload is not the last one of
  // its read. One that starts off a 64-byte boundary and ends on one is an
  // RCB split.
  c_rx_cpld_not_last : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_sop && rx_ft == 8'h4A && rx_count > rx_len_bytes);
  c_rx_cpld_rcb_split : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_sop && rx_ft == 8'h4A && rx_count > rx_len_bytes && rx_lower[5:0] != 6'd0
      && 6'(rx_lower[5:0] + rx_len_bytes[5:0]) == 6'd0);
  c_tx_cpld_not_last : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tx_sop && tx_ft == 8'h4A && tx_count > tx_len_bytes);
  c_tx_cpld_rcb_split : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tx_sop && tx_ft == 8'h4A && tx_count > tx_len_bytes && tx_lower[5:0] != 6'd0
      && 6'(tx_lower[5:0] + tx_len_bytes[5:0]) == 6'd0);

  // REQUEST TAGS
  c_rx_req_tag5 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_sop && rx_np && !i_rx.data[47] && !i_rx.data[43] && rx_tag[7:5] == 3'd0);
  c_rx_req_tag8 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_sop && rx_np && !i_rx.data[47] && !i_rx.data[43] && rx_tag[7:5] != 3'd0);
  c_rx_req_tag10 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_sop && rx_np && (i_rx.data[47] || i_rx.data[43]));
  c_tx_req_tag5 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tx_sop && tx_np && !i_tx.data[15] && !i_tx.data[11] && tx_tag[7:5] == 3'd0);
  c_tx_req_tag8 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tx_sop && tx_np && !i_tx.data[15] && !i_tx.data[11] && tx_tag[7:5] != 3'd0);
  c_tx_req_tag10 : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      tx_sop && tx_np && (i_tx.data[15] || i_tx.data[11]));

  // ORDERING ATTRIBUTES SEEN
  c_rx_ro : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && i_rx.data[53]);
  c_rx_ido : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && i_rx.data[42]);
  c_tx_ro : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && i_tx.data[21]);
  c_tx_ido : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && i_tx.data[10]);

  // MESSAGES RECEIVED
  c_rx_msg_pm_pme : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_msg && rx_code == MSG_PM_PME);
  c_rx_msg_pme_to_ack : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_msg && rx_code == MSG_PME_TO_ACK);
  c_rx_msg_pm_as_nak : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_msg && rx_code == MSG_PM_AS_NAK);
  c_rx_msg_assert_inta : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_msg && rx_code == MSG_ASSERT_INTA);
  c_rx_msg_assert_intb : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_msg && rx_code == MSG_ASSERT_INTB);
  c_rx_msg_assert_intc : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_msg && rx_code == MSG_ASSERT_INTC);
  c_rx_msg_assert_intd : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_msg && rx_code == MSG_ASSERT_INTD);
  c_rx_msg_deassert_inta : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_msg && rx_code == MSG_DEASSERT_INTA);
  c_rx_msg_deassert_intb : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_msg && rx_code == MSG_DEASSERT_INTB);
  c_rx_msg_deassert_intc : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_msg && rx_code == MSG_DEASSERT_INTC);
  c_rx_msg_deassert_intd : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_msg && rx_code == MSG_DEASSERT_INTD);
  c_rx_msg_err_cor : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_msg && rx_code == MSG_ERR_COR);
  c_rx_msg_err_nonfatal : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_msg && rx_code == MSG_ERR_NONFATAL);
  c_rx_msg_err_fatal : cover property (@(posedge i_clk) disable iff (!i_rst_n) rx_sop && rx_msg && rx_code == MSG_ERR_FATAL);
  c_rx_msg_vendor : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_sop && rx_msg && rx_code inside {MSG_VENDOR_0, MSG_VENDOR_1});

  // MESSAGES SENT
  c_tx_msg_pme_turn_off : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_msg && tx_code == MSG_PME_TURN_OFF);
  c_tx_msg_pm_as_nak : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_msg && tx_code == MSG_PM_AS_NAK);
  c_tx_msg_set_slot_power : cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_sop && tx_msg && tx_code == MSG_SET_SPL);

  // COMPLETION TIMEOUT, CRS AND CONTAINMENT
  c_cpl_timeout : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cto);
  c_unexpected_cpl_after_timeout : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unexpected_cpl && cto_seen_r);
  c_err_fatal_below_switch : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_err_msg_valid && i_err_msg.severity == SEV_FATAL && i_err_msg.source_id[15:8] != i_sec_bus);
  c_err_fatal_below_switch_after_crs : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_err_msg_valid && i_err_msg.severity == SEV_FATAL && i_err_msg.source_id[15:8] != i_sec_bus
      && crs_seen_r);
  c_contained_in_replay : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_contained && !contained_r && i_replay_active);

  // LINK LOSS
  c_link_loss_mid_rx_tlp : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      link_up_r && !i_link_up && rx_in_tlp_r);
  c_link_loss_mid_tx_tlp : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      link_up_r && !i_link_up && tx_in_tlp_r);

endmodule

bind tdy_port tdy_cov_port #(
    .PORT(PORT)
) u_cov_port (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_rx_valid      (rx_valid),
    .i_rx            (rx_beat),
    .i_tx_valid      (dll_tx_valid),
    .i_tx_ready      (dll_tx_ready),
    .i_tx            (dll_tx),
    .i_link_up       (i_link_up),
    .i_mac_rx_valid  (i_mac_rx_valid),
    .i_mac_rx        (i_mac_rx),
    .i_mac_tx_valid  (o_mac_tx_valid),
    .i_mac_tx_ready  (i_mac_tx_ready),
    .i_mac_tx        (o_mac_tx),
    .i_cto           (tag_err_evt.unc[UNC_CPL_TIMEOUT]),
    .i_unexpected_cpl(cpl_err_evt.unc[UNC_UNEXPECTED_CPL]),
    .i_crs_cpl       (u_req.upd_valid && u_req.upd_crs),
    .i_err_msg_valid (err_msg_valid),
    .i_err_msg       (err_msg),
    .i_sec_bus       (o_bridge.sec_bus),
    .i_contained     (o_contained),
    .i_replay_active (u_dll.u_tx.replay_run_r || u_dll.u_tx.replay_req_r)
);

`default_nettype wire
