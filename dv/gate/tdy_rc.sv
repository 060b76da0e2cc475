// Four-port shell around the two-port gate-level netlist, for the top-level testbench.
module tdy_rc
  import tdy_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned S_ID_W = 8
) (
    // CLOCK, RESET, TICK
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,

    // AXI4 SUBORDINATE
    input  logic [             S_ID_W-1:0] i_s_awid,
    input  logic [tdy_pkg::AXI_ADDR_W-1:0] i_s_awaddr,
    input  logic [                    7:0] i_s_awlen,
    input  logic [                    2:0] i_s_awsize,
    input  logic [                    1:0] i_s_awburst,
    input  logic                           i_s_awlock,
    input  logic [                    3:0] i_s_awcache,
    input  logic [                    2:0] i_s_awprot,
    input  logic                           i_s_awvalid,
    output logic                           o_s_awready,
    input  logic [tdy_pkg::AXI_DATA_W-1:0] i_s_wdata,
    input  logic [tdy_pkg::AXI_STRB_W-1:0] i_s_wstrb,
    input  logic                           i_s_wlast,
    input  logic                           i_s_wvalid,
    output logic                           o_s_wready,
    output logic [             S_ID_W-1:0] o_s_bid,
    output logic [                    1:0] o_s_bresp,
    output logic                           o_s_bvalid,
    input  logic                           i_s_bready,
    input  logic [             S_ID_W-1:0] i_s_arid,
    input  logic [tdy_pkg::AXI_ADDR_W-1:0] i_s_araddr,
    input  logic [                    7:0] i_s_arlen,
    input  logic [                    2:0] i_s_arsize,
    input  logic [                    1:0] i_s_arburst,
    input  logic                           i_s_arlock,
    input  logic [                    3:0] i_s_arcache,
    input  logic [                    2:0] i_s_arprot,
    input  logic                           i_s_arvalid,
    output logic                           o_s_arready,
    output logic [             S_ID_W-1:0] o_s_rid,
    output logic [tdy_pkg::AXI_DATA_W-1:0] o_s_rdata,
    output logic [                    1:0] o_s_rresp,
    output logic                           o_s_rlast,
    output logic                           o_s_rvalid,
    input  logic                           i_s_rready,

    // AXI4 MANAGERS
    output logic [tdy_pkg::NUM_MGRS-1:0][  tdy_pkg::MGR_ID_W-1:0] o_m_awid,
    output logic [tdy_pkg::NUM_MGRS-1:0][tdy_pkg::AXI_ADDR_W-1:0] o_m_awaddr,
    output logic [tdy_pkg::NUM_MGRS-1:0][                    7:0] o_m_awlen,
    output logic [tdy_pkg::NUM_MGRS-1:0][                    2:0] o_m_awsize,
    output logic [tdy_pkg::NUM_MGRS-1:0][                    1:0] o_m_awburst,
    output logic [tdy_pkg::NUM_MGRS-1:0]                          o_m_awlock,
    output logic [tdy_pkg::NUM_MGRS-1:0][                    3:0] o_m_awcache,
    output logic [tdy_pkg::NUM_MGRS-1:0][                    2:0] o_m_awprot,
    output logic [tdy_pkg::NUM_MGRS-1:0][tdy_pkg::AXI_USER_W-1:0] o_m_awuser,
    output logic [tdy_pkg::NUM_MGRS-1:0]                          o_m_awvalid,
    input  logic [tdy_pkg::NUM_MGRS-1:0]                          i_m_awready,
    output logic [tdy_pkg::NUM_MGRS-1:0][tdy_pkg::AXI_DATA_W-1:0] o_m_wdata,
    output logic [tdy_pkg::NUM_MGRS-1:0][tdy_pkg::AXI_STRB_W-1:0] o_m_wstrb,
    output logic [tdy_pkg::NUM_MGRS-1:0]                          o_m_wlast,
    output logic [tdy_pkg::NUM_MGRS-1:0]                          o_m_wvalid,
    input  logic [tdy_pkg::NUM_MGRS-1:0]                          i_m_wready,
    input  logic [tdy_pkg::NUM_MGRS-1:0][  tdy_pkg::MGR_ID_W-1:0] i_m_bid,
    input  logic [tdy_pkg::NUM_MGRS-1:0][                    1:0] i_m_bresp,
    input  logic [tdy_pkg::NUM_MGRS-1:0]                          i_m_bvalid,
    output logic [tdy_pkg::NUM_MGRS-1:0]                          o_m_bready,
    output logic [tdy_pkg::NUM_MGRS-1:0][  tdy_pkg::MGR_ID_W-1:0] o_m_arid,
    output logic [tdy_pkg::NUM_MGRS-1:0][tdy_pkg::AXI_ADDR_W-1:0] o_m_araddr,
    output logic [tdy_pkg::NUM_MGRS-1:0][                    7:0] o_m_arlen,
    output logic [tdy_pkg::NUM_MGRS-1:0][                    2:0] o_m_arsize,
    output logic [tdy_pkg::NUM_MGRS-1:0][                    1:0] o_m_arburst,
    output logic [tdy_pkg::NUM_MGRS-1:0]                          o_m_arlock,
    output logic [tdy_pkg::NUM_MGRS-1:0][                    3:0] o_m_arcache,
    output logic [tdy_pkg::NUM_MGRS-1:0][                    2:0] o_m_arprot,
    output logic [tdy_pkg::NUM_MGRS-1:0][tdy_pkg::AXI_USER_W-1:0] o_m_aruser,
    output logic [tdy_pkg::NUM_MGRS-1:0]                          o_m_arvalid,
    input  logic [tdy_pkg::NUM_MGRS-1:0]                          i_m_arready,
    input  logic [tdy_pkg::NUM_MGRS-1:0][  tdy_pkg::MGR_ID_W-1:0] i_m_rid,
    input  logic [tdy_pkg::NUM_MGRS-1:0][tdy_pkg::AXI_DATA_W-1:0] i_m_rdata,
    input  logic [tdy_pkg::NUM_MGRS-1:0][                    1:0] i_m_rresp,
    input  logic [tdy_pkg::NUM_MGRS-1:0]                          i_m_rlast,
    input  logic [tdy_pkg::NUM_MGRS-1:0]                          i_m_rvalid,
    output logic [tdy_pkg::NUM_MGRS-1:0]                          o_m_rready,

    // APB4
    input  logic                           i_apb_psel,
    input  logic                           i_apb_penable,
    input  logic                           i_apb_pwrite,
    input  logic [tdy_pkg::APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [tdy_pkg::APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [                    3:0] i_apb_pstrb,
    input  logic [                    2:0] i_apb_pprot,
    output logic [tdy_pkg::APB_DATA_W-1:0] o_apb_prdata,
    output logic                           o_apb_pready,
    output logic                           o_apb_pslverr,

    // MAC RECEIVE
    input logic [NUM_PORTS-1:0]                         i_mac_rx_valid,
    input logic [NUM_PORTS-1:0]                         i_mac_rx_sop,
    input logic [NUM_PORTS-1:0]                         i_mac_rx_eop,
    input logic [NUM_PORTS-1:0]                         i_mac_rx_dllp,
    input logic [NUM_PORTS-1:0]                         i_mac_rx_err,
    input logic [NUM_PORTS-1:0][tdy_pkg::MAC_END_W-1:0] i_mac_rx_end,
    input logic [NUM_PORTS-1:0][    tdy_pkg::MAC_W-1:0] i_mac_rx_data,

    // MAC TRANSMIT
    output logic [NUM_PORTS-1:0]                         o_mac_tx_valid,
    output logic [NUM_PORTS-1:0]                         o_mac_tx_sop,
    output logic [NUM_PORTS-1:0]                         o_mac_tx_eop,
    output logic [NUM_PORTS-1:0]                         o_mac_tx_dllp,
    output logic [NUM_PORTS-1:0]                         o_mac_tx_err,
    output logic [NUM_PORTS-1:0][tdy_pkg::MAC_END_W-1:0] o_mac_tx_end,
    output logic [NUM_PORTS-1:0][    tdy_pkg::MAC_W-1:0] o_mac_tx_data,
    input  logic [NUM_PORTS-1:0]                         i_mac_tx_ready,

    // LINK STATUS AND REQUESTS
    input  logic [NUM_PORTS-1:0]      i_link_up,
    input  logic [NUM_PORTS-1:0][5:0] i_link_width,
    input  logic [NUM_PORTS-1:0][3:0] i_link_speed,
    output logic [NUM_PORTS-1:0]      o_link_retrain,
    output logic [NUM_PORTS-1:0]      o_link_hot_reset,
    output logic [NUM_PORTS-1:0]      o_link_disable,

    // SLOT AND INTERRUPTS
    input  logic [NUM_PORTS-1:0]      i_slot_present,
    output logic                      o_ras_irq,
    output logic [NUM_PORTS-1:0][3:0] o_intx
);

  // The netlist is the layout build (PNR_PARAMS in the Makefile). Ports 2 and
  // 3 of the testbench see a link that never comes up. The parameters only
  // reach an RTL top, which a partial gate-level build keeps.
  localparam int unsigned GATE_PORTS = 2;
  localparam int unsigned GATE_REPLAY_BYTES = 4096;
  localparam int unsigned GATE_RDBUF_BYTES = 4096;

  logic [GATE_PORTS-1:0]                         mac_tx_valid;
  logic [GATE_PORTS-1:0]                         mac_tx_sop;
  logic [GATE_PORTS-1:0]                         mac_tx_eop;
  logic [GATE_PORTS-1:0]                         mac_tx_dllp;
  logic [GATE_PORTS-1:0]                         mac_tx_err;
  logic [GATE_PORTS-1:0][tdy_pkg::MAC_END_W-1:0] mac_tx_end;
  logic [GATE_PORTS-1:0][    tdy_pkg::MAC_W-1:0] mac_tx_data;
  logic [GATE_PORTS-1:0]                         link_retrain;
  logic [GATE_PORTS-1:0]                         link_hot_reset;
  logic [GATE_PORTS-1:0]                         link_disable;
  logic [GATE_PORTS-1:0][                   3:0] intx;

  tdy_rc_gate #(
      .NUM_PORTS   (GATE_PORTS),
      .REPLAY_BYTES(GATE_REPLAY_BYTES),
      .RDBUF_BYTES (GATE_RDBUF_BYTES)
  ) u_gate (
      .i_mac_rx_valid  (i_mac_rx_valid[GATE_PORTS-1:0]),
      .i_mac_rx_sop    (i_mac_rx_sop[GATE_PORTS-1:0]),
      .i_mac_rx_eop    (i_mac_rx_eop[GATE_PORTS-1:0]),
      .i_mac_rx_dllp   (i_mac_rx_dllp[GATE_PORTS-1:0]),
      .i_mac_rx_err    (i_mac_rx_err[GATE_PORTS-1:0]),
      .i_mac_rx_end    (i_mac_rx_end[GATE_PORTS-1:0]),
      .i_mac_rx_data   (i_mac_rx_data[GATE_PORTS-1:0]),
      .o_mac_tx_valid  (mac_tx_valid),
      .o_mac_tx_sop    (mac_tx_sop),
      .o_mac_tx_eop    (mac_tx_eop),
      .o_mac_tx_dllp   (mac_tx_dllp),
      .o_mac_tx_err    (mac_tx_err),
      .o_mac_tx_end    (mac_tx_end),
      .o_mac_tx_data   (mac_tx_data),
      .i_mac_tx_ready  (i_mac_tx_ready[GATE_PORTS-1:0]),
      .i_link_up       (i_link_up[GATE_PORTS-1:0]),
      .i_link_width    (i_link_width[GATE_PORTS-1:0]),
      .i_link_speed    (i_link_speed[GATE_PORTS-1:0]),
      .o_link_retrain  (link_retrain),
      .o_link_hot_reset(link_hot_reset),
      .o_link_disable  (link_disable),
      .i_slot_present  (i_slot_present[GATE_PORTS-1:0]),
      .o_intx          (intx),
      .*
  );

  // PORTS 2 AND 3
  assign o_mac_tx_valid   = NUM_PORTS'(mac_tx_valid);
  assign o_mac_tx_sop     = NUM_PORTS'(mac_tx_sop);
  assign o_mac_tx_eop     = NUM_PORTS'(mac_tx_eop);
  assign o_mac_tx_dllp    = NUM_PORTS'(mac_tx_dllp);
  assign o_mac_tx_err     = NUM_PORTS'(mac_tx_err);
  assign o_mac_tx_end     = (NUM_PORTS * tdy_pkg::MAC_END_W)'(mac_tx_end);
  assign o_mac_tx_data    = (NUM_PORTS * tdy_pkg::MAC_W)'(mac_tx_data);
  assign o_link_retrain   = NUM_PORTS'(link_retrain);
  assign o_link_hot_reset = NUM_PORTS'(link_hot_reset);
  assign o_link_disable   = NUM_PORTS'(link_disable);
  assign o_intx           = (NUM_PORTS * 4)'(intx);

endmodule
