// Root complex top: four PCI Express root ports between their MACs and the SoC's AXI and APB ports.
module tdy_rc
  import tdy_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned S_ID_W = 8,
    parameter bit P2P_EN = 1'b1,
    parameter bit ECRC_EN = 1'b1,
    parameter bit HOTPLUG_EN = 1'b1,
    parameter int unsigned REPLAY_BYTES = 16384,  // odd ports, 256-bit datapath
    parameter int unsigned RXQ_BYTES = 16384,
    parameter int unsigned REPLAY_WIDE_BYTES = 32768,  // even ports, 512-bit datapath
    parameter int unsigned RXQ_WIDE_BYTES = 32768,
    parameter int unsigned RDBUF_BYTES = 65536,
    // verilator lint_off UNUSEDPARAM
    // The completion buffer is fixed at 64 lines.
    parameter int unsigned CBUF_BYTES = 4096,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned PFIFO_BYTES = 2048,
    parameter int unsigned STAGE_BYTES = 1024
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

  // CONTROL REGISTERS
  tdy_glb_ctl_t                  glb_ctl;
  tdy_port_ctl_t [NUM_PORTS-1:0] port_ctl;
  tdy_reg_wr_t   [NUM_PORTS-1:0] reg_wr;
  tdy_err_sts_t  [NUM_PORTS-1:0] err_sts;
  tdy_dl_state_e [NUM_PORTS-1:0] dl_state;
  logic          [NUM_PORTS-1:0] fence;
  logic          [NUM_PORTS-1:0] contained;
  tdy_dpc_sts_t  [NUM_PORTS-1:0] dpc_sts;
  logic          [NUM_PORTS-1:0] port_irq;
  tdy_msg_sts_t  [NUM_PORTS-1:0] msg_sts;

  tdy_regs #(
      .NUM_PORTS (NUM_PORTS),
      .P2P_EN    (P2P_EN),
      .ECRC_EN   (ECRC_EN),
      .HOTPLUG_EN(HOTPLUG_EN)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_apb_psel   (i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .i_apb_pstrb  (i_apb_pstrb),
      .i_apb_pprot  (i_apb_pprot),
      .o_apb_prdata (o_apb_prdata),
      .o_apb_pready (o_apb_pready),
      .o_apb_pslverr(o_apb_pslverr),
      .o_glb_ctl    (glb_ctl),
      .o_port_ctl   (port_ctl),
      .o_reg_wr     (reg_wr),
      .i_err_sts    (err_sts),
      .i_dl_state   (dl_state),
      .i_link_up    (i_link_up),
      .i_link_width (i_link_width),
      .i_link_speed (i_link_speed),
      .i_fence      (fence),
      .i_dpc_sts    (dpc_sts),
      .i_port_irq   (port_irq),
      .i_msg_sts    (msg_sts),
      .o_ras_irq    (o_ras_irq)
  );

  // OUTBOUND PATH
  tdy_bridge_cfg_t [NUM_PORTS-1:0]                 bridge;
  logic            [NUM_PORTS-1:0]                 port_up;
  logic            [NUM_PORTS-1:0][TIMER_US_W-1:0] tx_stall_us;
  logic            [NUM_PORTS-1:0]                 txp_valid;
  tdy_tx_line_t    [NUM_PORTS-1:0]                 txp;
  logic            [NUM_PORTS-1:0]                 txp_ready;
  logic            [NUM_PORTS-1:0]                 np_valid;
  tdy_np_req_t     [NUM_PORTS-1:0]                 np;
  logic            [NUM_PORTS-1:0]                 np_ready;
  logic            [NUM_PORTS-1:0]                 tag_free;
  logic            [NUM_PORTS-1:0]                 rsp_valid;
  tdy_np_rsp_t     [NUM_PORTS-1:0]                 rsp;
  logic            [NUM_PORTS-1:0]                 line_free_valid;
  logic            [NUM_PORTS-1:0][           5:0] line_free_base;
  logic            [NUM_PORTS-1:0][           3:0] line_free_count;
  logic            [NUM_PORTS-1:0]                 cbuf_rd;
  logic            [NUM_PORTS-1:0][           5:0] cbuf_addr;
  logic            [NUM_PORTS-1:0][    LINE_W-1:0] cbuf_data;
  logic            [NUM_PORTS-1:0]                 lcfg_valid;
  tdy_lcfg_req_t   [NUM_PORTS-1:0]                 lcfg;
  logic            [NUM_PORTS-1:0]                 lcfg_ready;
  logic            [NUM_PORTS-1:0]                 lcfg_rsp_valid;
  logic            [NUM_PORTS-1:0][          31:0] lcfg_rdata;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stall
    assign tx_stall_us[p] = port_ctl[p].tx_stall_us;
  end

  tdy_axi_out #(
      .NUM_PORTS(NUM_PORTS),
      .S_ID_W   (S_ID_W)
  ) u_axi_out (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tick_1us       (i_tick_1us),
      .i_s_awid         (i_s_awid),
      .i_s_awaddr       (i_s_awaddr),
      .i_s_awlen        (i_s_awlen),
      .i_s_awsize       (i_s_awsize),
      .i_s_awburst      (i_s_awburst),
      .i_s_awlock       (i_s_awlock),
      .i_s_awcache      (i_s_awcache),
      .i_s_awprot       (i_s_awprot),
      .i_s_awvalid      (i_s_awvalid),
      .o_s_awready      (o_s_awready),
      .i_s_wdata        (i_s_wdata),
      .i_s_wstrb        (i_s_wstrb),
      .i_s_wlast        (i_s_wlast),
      .i_s_wvalid       (i_s_wvalid),
      .o_s_wready       (o_s_wready),
      .o_s_bid          (o_s_bid),
      .o_s_bresp        (o_s_bresp),
      .o_s_bvalid       (o_s_bvalid),
      .i_s_bready       (i_s_bready),
      .i_s_arid         (i_s_arid),
      .i_s_araddr       (i_s_araddr),
      .i_s_arlen        (i_s_arlen),
      .i_s_arsize       (i_s_arsize),
      .i_s_arburst      (i_s_arburst),
      .i_s_arlock       (i_s_arlock),
      .i_s_arcache      (i_s_arcache),
      .i_s_arprot       (i_s_arprot),
      .i_s_arvalid      (i_s_arvalid),
      .o_s_arready      (o_s_arready),
      .o_s_rid          (o_s_rid),
      .o_s_rdata        (o_s_rdata),
      .o_s_rresp        (o_s_rresp),
      .o_s_rlast        (o_s_rlast),
      .o_s_rvalid       (o_s_rvalid),
      .i_s_rready       (i_s_rready),
      .i_glb_ctl        (glb_ctl),
      .i_bridge         (bridge),
      .i_port_up        (port_up),
      .i_port_contained (contained),
      .i_tx_stall_us    (tx_stall_us),
      .o_txp_valid      (txp_valid),
      .o_txp            (txp),
      .i_txp_ready      (txp_ready),
      .o_np_valid       (np_valid),
      .o_np             (np),
      .i_np_ready       (np_ready),
      .i_tag_free       (tag_free),
      .i_rsp_valid      (rsp_valid),
      .i_rsp            (rsp),
      .o_line_free_valid(line_free_valid),
      .o_line_free_base (line_free_base),
      .o_line_free_count(line_free_count),
      .o_cbuf_rd        (cbuf_rd),
      .o_cbuf_addr      (cbuf_addr),
      .i_cbuf_data      (cbuf_data),
      .o_lcfg_valid     (lcfg_valid),
      .o_lcfg           (lcfg),
      .i_lcfg_ready     (lcfg_ready),
      .i_lcfg_rsp_valid (lcfg_rsp_valid),
      .i_lcfg_rdata     (lcfg_rdata)
  );

  // ROOT PORTS
  logic           [NUM_MGRS*2-1:0] mgr_aw_valid;
  tdy_axi_req_t   [NUM_MGRS*2-1:0] mgr_aw;
  logic           [NUM_MGRS*2-1:0] mgr_aw_ready;
  logic           [NUM_MGRS*2-1:0] mgr_w_valid;
  tdy_axi_wbeat_t [NUM_MGRS*2-1:0] mgr_w;
  logic           [NUM_MGRS*2-1:0] mgr_w_ready;
  logic           [NUM_MGRS*2-1:0] mgr_b_valid;
  tdy_axi_bresp_t [  NUM_MGRS-1:0] mgr_b;
  logic           [NUM_MGRS*2-1:0] mgr_ar_valid;
  tdy_axi_req_t   [NUM_MGRS*2-1:0] mgr_ar;
  logic           [NUM_MGRS*2-1:0] mgr_ar_ready;
  logic           [NUM_MGRS*2-1:0] mgr_r_valid;
  tdy_axi_rbeat_t [  NUM_MGRS-1:0] mgr_r;

  // PEER TRAFFIC
  // verilator lint_off UNUSEDSIGNAL
  // Without P2P_EN nothing reads the peer outputs of the ports.
  logic           [ NUM_PORTS-1:0] peer_p_valid;
  tdy_rx_line_t   [ NUM_PORTS-1:0] peer_p;
  logic           [ NUM_PORTS-1:0] peer_np_valid;
  tdy_rx_line_t   [ NUM_PORTS-1:0] peer_np;
  logic           [ NUM_PORTS-1:0] peer_cpl_valid;
  tdy_rx_line_t   [ NUM_PORTS-1:0] peer_cpl;
  logic           [ NUM_PORTS-1:0] peer_txp_ready;
  logic           [ NUM_PORTS-1:0] peer_txn_ready;
  logic           [ NUM_PORTS-1:0] peer_txc_ready;
  logic           [ NUM_PORTS-1:0] np_drop_valid;
  tdy_tlp_hdr_t   [ NUM_PORTS-1:0] np_drop;
  logic           [ NUM_PORTS-1:0] peer_link_busy;
  // verilator lint_on UNUSEDSIGNAL
  logic           [ NUM_PORTS-1:0] peer_p_ready;
  logic           [ NUM_PORTS-1:0] peer_np_ready;
  logic           [ NUM_PORTS-1:0] peer_cpl_ready;
  logic           [ NUM_PORTS-1:0] peer_txp_valid;
  tdy_tx_line_t   [ NUM_PORTS-1:0] peer_txp;
  logic           [ NUM_PORTS-1:0] peer_txn_valid;
  tdy_tx_line_t   [ NUM_PORTS-1:0] peer_txn;
  logic           [ NUM_PORTS-1:0] peer_txc_valid;
  tdy_tx_line_t   [ NUM_PORTS-1:0] peer_txc;
  logic           [ NUM_PORTS-1:0] p2p_busy;
  logic           [ NUM_PORTS-1:0][NUM_PORTS-1:0] peer_cpl_taken;
  tdy_tlp_hdr_t   [ NUM_PORTS-1:0] peer_cpl_taken_hdr;
  logic           [ NUM_PORTS-1:0] peer_cpl_held;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    tdy_mac_beat_t mac_rx;
    tdy_mac_beat_t mac_tx;

    assign mac_rx.sop    = i_mac_rx_sop[p];
    assign mac_rx.eop    = i_mac_rx_eop[p];
    assign mac_rx.dllp   = i_mac_rx_dllp[p];
    assign mac_rx.err    = i_mac_rx_err[p];
    assign mac_rx.end_dw = i_mac_rx_end[p];
    assign mac_rx.data   = i_mac_rx_data[p];

    assign o_mac_tx_sop[p]  = mac_tx.sop;
    assign o_mac_tx_eop[p]  = mac_tx.eop;
    assign o_mac_tx_dllp[p] = mac_tx.dllp;
    assign o_mac_tx_err[p]  = mac_tx.err;
    assign o_mac_tx_end[p]  = mac_tx.end_dw;
    assign o_mac_tx_data[p] = mac_tx.data;

    tdy_port #(
        .NUM_PORTS   (NUM_PORTS),
        .PORT        (p),
        .BEAT_W      (tdy_port_beat_w(p)),
        .P2P_EN      (P2P_EN),
        .ECRC_EN     (ECRC_EN),
        .HOTPLUG_EN  (HOTPLUG_EN),
        .REPLAY_BYTES((p % 2 == 0) ? REPLAY_WIDE_BYTES : REPLAY_BYTES),
        .RXQ_BYTES   ((p % 2 == 0) ? RXQ_WIDE_BYTES : RXQ_BYTES),
        .PFIFO_BYTES (PFIFO_BYTES),
        .RDBUF_BYTES (RDBUF_BYTES),
        .STAGE_BYTES (STAGE_BYTES)
    ) u_port (
        .i_clk               (i_clk),
        .i_rst_n             (i_rst_n),
        .i_tick_1us          (i_tick_1us),
        .i_mac_rx_valid      (i_mac_rx_valid[p]),
        .i_mac_rx            (mac_rx),
        .o_mac_tx_valid      (o_mac_tx_valid[p]),
        .o_mac_tx            (mac_tx),
        .i_mac_tx_ready      (i_mac_tx_ready[p]),
        .i_link_up           (i_link_up[p]),
        .i_link_width        (i_link_width[p]),
        .i_link_speed        (i_link_speed[p]),
        .o_link_retrain      (o_link_retrain[p]),
        .o_link_hot_reset    (o_link_hot_reset[p]),
        .o_link_disable      (o_link_disable[p]),
        .i_slot_present      (i_slot_present[p]),
        .o_intx              (o_intx[p]),
        .i_glb_ctl           (glb_ctl),
        .i_port_ctl          (port_ctl[p]),
        .i_reg_wr            (reg_wr[p]),
        .o_err_sts           (err_sts[p]),
        .o_irq               (port_irq[p]),
        .o_msg_sts           (msg_sts[p]),
        .i_bridge            (bridge),
        .i_port_up           (port_up),
        .o_bridge            (bridge[p]),
        .o_dl_up             (port_up[p]),
        .o_dl_state          (dl_state[p]),
        .o_fence             (fence[p]),
        .o_contained         (contained[p]),
        .o_dpc_status        (dpc_sts[p]),
        .i_txp_valid         (txp_valid[p]),
        .i_txp               (txp[p]),
        .o_txp_ready         (txp_ready[p]),
        .i_np_valid          (np_valid[p]),
        .i_np                (np[p]),
        .o_np_ready          (np_ready[p]),
        .o_tag_free          (tag_free[p]),
        .o_rsp_valid         (rsp_valid[p]),
        .o_rsp               (rsp[p]),
        .i_line_free_valid   (line_free_valid[p]),
        .i_line_free_base    (line_free_base[p]),
        .i_line_free_count   (line_free_count[p]),
        .i_cbuf_rd           (cbuf_rd[p]),
        .i_cbuf_addr         (cbuf_addr[p]),
        .o_cbuf_data         (cbuf_data[p]),
        .i_lcfg_valid        (lcfg_valid[p]),
        .i_lcfg              (lcfg[p]),
        .o_lcfg_ready        (lcfg_ready[p]),
        .o_lcfg_rsp_valid    (lcfg_rsp_valid[p]),
        .o_lcfg_rdata        (lcfg_rdata[p]),
        .o_aw_valid          (mgr_aw_valid[p]),
        .o_aw                (mgr_aw[p]),
        .i_aw_ready          (mgr_aw_ready[p]),
        .o_w_valid           (mgr_w_valid[p]),
        .o_w                 (mgr_w[p]),
        .i_w_ready           (mgr_w_ready[p]),
        .i_b_valid           (mgr_b_valid[p]),
        .i_b                 (mgr_b[p/2]),
        .o_ar_valid          (mgr_ar_valid[p]),
        .o_ar                (mgr_ar[p]),
        .i_ar_ready          (mgr_ar_ready[p]),
        .i_r_valid           (mgr_r_valid[p]),
        .i_r                 (mgr_r[p/2]),
        .o_peer_p_valid      (peer_p_valid[p]),
        .o_peer_p            (peer_p[p]),
        .i_peer_p_ready      (peer_p_ready[p]),
        .o_peer_np_valid     (peer_np_valid[p]),
        .o_peer_np           (peer_np[p]),
        .i_peer_np_ready     (peer_np_ready[p]),
        .o_peer_cpl_valid    (peer_cpl_valid[p]),
        .o_peer_cpl          (peer_cpl[p]),
        .i_peer_cpl_ready    (peer_cpl_ready[p]),
        .i_peer_txp_valid    (peer_txp_valid[p]),
        .i_peer_txp          (peer_txp[p]),
        .o_peer_txp_ready    (peer_txp_ready[p]),
        .i_peer_txn_valid    (peer_txn_valid[p]),
        .i_peer_txn          (peer_txn[p]),
        .o_peer_txn_ready    (peer_txn_ready[p]),
        .i_peer_txc_valid    (peer_txc_valid[p]),
        .i_peer_txc          (peer_txc[p]),
        .o_peer_txc_ready    (peer_txc_ready[p]),
        .o_peer_np_drop_valid(np_drop_valid[p]),
        .o_peer_np_drop      (np_drop[p]),
        .i_p2p_busy          (p2p_busy[p]),
        .i_peer_cpl_taken    (peer_cpl_taken[p]),
        .i_peer_cpl_taken_hdr(peer_cpl_taken_hdr),
        .i_peer_cpl_held     (peer_cpl_held[p]),
        .o_peer_link_busy    (peer_link_busy[p])
    );
  end

  // PEER ROUTER
  if (P2P_EN) begin : g_p2p
    logic [NUM_PORTS-1:0] cpl_ca;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_cpl_ca
      assign cpl_ca[p] = port_ctl[p].dpc_cpl_ca;
    end

    tdy_p2p #(
        .NUM_PORTS(NUM_PORTS)
    ) u_p2p (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_root_bus      (glb_ctl.root_bus),
        .i_bridge        (bridge),
        .i_port_up       (port_up),
        .i_contained     (contained),
        .i_cpl_ca        (cpl_ca),
        .i_peer_p_valid  (peer_p_valid),
        .i_peer_p        (peer_p),
        .o_peer_p_ready  (peer_p_ready),
        .i_peer_np_valid (peer_np_valid),
        .i_peer_np       (peer_np),
        .o_peer_np_ready (peer_np_ready),
        .i_peer_cpl_valid(peer_cpl_valid),
        .i_peer_cpl      (peer_cpl),
        .o_peer_cpl_ready(peer_cpl_ready),
        .o_txp_valid     (peer_txp_valid),
        .o_txp           (peer_txp),
        .i_txp_ready     (peer_txp_ready),
        .o_txn_valid     (peer_txn_valid),
        .o_txn           (peer_txn),
        .i_txn_ready     (peer_txn_ready),
        .o_txc_valid     (peer_txc_valid),
        .o_txc           (peer_txc),
        .i_txc_ready     (peer_txc_ready),
        .i_np_drop_valid (np_drop_valid),
        .i_np_drop       (np_drop),
        .i_link_busy     (peer_link_busy),
        .o_busy          (p2p_busy),
        .o_cpl_taken     (peer_cpl_taken),
        .o_cpl_taken_hdr (peer_cpl_taken_hdr),
        .o_cpl_held      (peer_cpl_held)
    );
  end else begin : g_no_p2p
    // No TLP gets a peer route in this build, so peer streams are taken and
    // nothing is sent to the ports.
    assign peer_p_ready     = '1;
    assign peer_np_ready    = '1;
    assign peer_cpl_ready   = '1;
    assign peer_txp_valid   = '0;
    assign peer_txp         = '0;
    assign peer_txn_valid   = '0;
    assign peer_txn         = '0;
    assign peer_txc_valid   = '0;
    assign peer_txc         = '0;
    assign p2p_busy         = '0;
    assign peer_cpl_taken     = '0;
    assign peer_cpl_taken_hdr = '0;
    assign peer_cpl_held      = '0;
  end

  // A build with fewer ports leaves the unused manager inputs idle
  for (genvar p = NUM_PORTS; p < NUM_MGRS * 2; p++) begin : g_no_port
    assign mgr_aw_valid[p] = 1'b0;
    assign mgr_aw[p]       = '0;
    assign mgr_w_valid[p]  = 1'b0;
    assign mgr_w[p]        = '0;
    assign mgr_ar_valid[p] = 1'b0;
    assign mgr_ar[p]       = '0;
  end

  // AXI MANAGERS
  // Manager 0 serves ports 0 and 1, manager 1 ports 2 and 3
  for (genvar m = 0; m < NUM_MGRS; m++) begin : g_mgr
    tdy_axi_mst u_mst (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_aw_valid (mgr_aw_valid[2*m+:2]),
        .i_aw       (mgr_aw[2*m+:2]),
        .o_aw_ready (mgr_aw_ready[2*m+:2]),
        .i_w_valid  (mgr_w_valid[2*m+:2]),
        .i_w        (mgr_w[2*m+:2]),
        .o_w_ready  (mgr_w_ready[2*m+:2]),
        .o_b_valid  (mgr_b_valid[2*m+:2]),
        .o_b        (mgr_b[m]),
        .i_ar_valid (mgr_ar_valid[2*m+:2]),
        .i_ar       (mgr_ar[2*m+:2]),
        .o_ar_ready (mgr_ar_ready[2*m+:2]),
        .o_r_valid  (mgr_r_valid[2*m+:2]),
        .o_r        (mgr_r[m]),
        .o_m_awid   (o_m_awid[m]),
        .o_m_awaddr (o_m_awaddr[m]),
        .o_m_awlen  (o_m_awlen[m]),
        .o_m_awsize (o_m_awsize[m]),
        .o_m_awburst(o_m_awburst[m]),
        .o_m_awlock (o_m_awlock[m]),
        .o_m_awcache(o_m_awcache[m]),
        .o_m_awprot (o_m_awprot[m]),
        .o_m_awuser (o_m_awuser[m]),
        .o_m_awvalid(o_m_awvalid[m]),
        .i_m_awready(i_m_awready[m]),
        .o_m_wdata  (o_m_wdata[m]),
        .o_m_wstrb  (o_m_wstrb[m]),
        .o_m_wlast  (o_m_wlast[m]),
        .o_m_wvalid (o_m_wvalid[m]),
        .i_m_wready (i_m_wready[m]),
        .i_m_bid    (i_m_bid[m]),
        .i_m_bresp  (i_m_bresp[m]),
        .i_m_bvalid (i_m_bvalid[m]),
        .o_m_bready (o_m_bready[m]),
        .o_m_arid   (o_m_arid[m]),
        .o_m_araddr (o_m_araddr[m]),
        .o_m_arlen  (o_m_arlen[m]),
        .o_m_arsize (o_m_arsize[m]),
        .o_m_arburst(o_m_arburst[m]),
        .o_m_arlock (o_m_arlock[m]),
        .o_m_arcache(o_m_arcache[m]),
        .o_m_arprot (o_m_arprot[m]),
        .o_m_aruser (o_m_aruser[m]),
        .o_m_arvalid(o_m_arvalid[m]),
        .i_m_arready(i_m_arready[m]),
        .i_m_rid    (i_m_rid[m]),
        .i_m_rdata  (i_m_rdata[m]),
        .i_m_rresp  (i_m_rresp[m]),
        .i_m_rlast  (i_m_rlast[m]),
        .i_m_rvalid (i_m_rvalid[m]),
        .o_m_rready (o_m_rready[m])
    );
  end

endmodule
