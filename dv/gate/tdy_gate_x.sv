// Reset of the gate-level netlist from an unknown state, with every control output checked for X and Z.
module tdy_gate_x;
  import tdy_pkg::*;

  localparam int unsigned NUM_PORTS = 2;
  localparam int unsigned S_ID_W = 8;
  localparam int unsigned RESET_CYCLES = 64;
  localparam int unsigned CHECK_CYCLES = 512;
  localparam int unsigned TICK_CYCLES = 320;

  // CLOCK, RESET, TICK
  logic i_clk;
  logic i_rst_n;
  logic i_tick_1us;

  // AXI4 SUBORDINATE
  logic [S_ID_W-1:0] i_s_awid;
  logic [AXI_ADDR_W-1:0] i_s_awaddr;
  logic [7:0] i_s_awlen;
  logic [2:0] i_s_awsize;
  logic [1:0] i_s_awburst;
  logic i_s_awlock;
  logic [3:0] i_s_awcache;
  logic [2:0] i_s_awprot;
  logic i_s_awvalid;
  wire o_s_awready;
  logic [AXI_DATA_W-1:0] i_s_wdata;
  logic [AXI_STRB_W-1:0] i_s_wstrb;
  logic i_s_wlast;
  logic i_s_wvalid;
  wire o_s_wready;
  wire [S_ID_W-1:0] o_s_bid;
  wire [1:0] o_s_bresp;
  wire o_s_bvalid;
  logic i_s_bready;
  logic [S_ID_W-1:0] i_s_arid;
  logic [AXI_ADDR_W-1:0] i_s_araddr;
  logic [7:0] i_s_arlen;
  logic [2:0] i_s_arsize;
  logic [1:0] i_s_arburst;
  logic i_s_arlock;
  logic [3:0] i_s_arcache;
  logic [2:0] i_s_arprot;
  logic i_s_arvalid;
  wire o_s_arready;
  wire [S_ID_W-1:0] o_s_rid;
  wire [AXI_DATA_W-1:0] o_s_rdata;
  wire [1:0] o_s_rresp;
  wire o_s_rlast;
  wire o_s_rvalid;
  logic i_s_rready;

  // AXI4 MANAGERS
  wire [NUM_MGRS*MGR_ID_W-1:0] o_m_awid;
  wire [NUM_MGRS*AXI_ADDR_W-1:0] o_m_awaddr;
  wire [NUM_MGRS*8-1:0] o_m_awlen;
  wire [NUM_MGRS*3-1:0] o_m_awsize;
  wire [NUM_MGRS*2-1:0] o_m_awburst;
  wire [NUM_MGRS-1:0] o_m_awlock;
  wire [NUM_MGRS*4-1:0] o_m_awcache;
  wire [NUM_MGRS*3-1:0] o_m_awprot;
  wire [NUM_MGRS*AXI_USER_W-1:0] o_m_awuser;
  wire [NUM_MGRS-1:0] o_m_awvalid;
  logic [NUM_MGRS-1:0] i_m_awready;
  wire [NUM_MGRS*AXI_DATA_W-1:0] o_m_wdata;
  wire [NUM_MGRS*AXI_STRB_W-1:0] o_m_wstrb;
  wire [NUM_MGRS-1:0] o_m_wlast;
  wire [NUM_MGRS-1:0] o_m_wvalid;
  logic [NUM_MGRS-1:0] i_m_wready;
  logic [NUM_MGRS*MGR_ID_W-1:0] i_m_bid;
  logic [NUM_MGRS*2-1:0] i_m_bresp;
  logic [NUM_MGRS-1:0] i_m_bvalid;
  wire [NUM_MGRS-1:0] o_m_bready;
  wire [NUM_MGRS*MGR_ID_W-1:0] o_m_arid;
  wire [NUM_MGRS*AXI_ADDR_W-1:0] o_m_araddr;
  wire [NUM_MGRS*8-1:0] o_m_arlen;
  wire [NUM_MGRS*3-1:0] o_m_arsize;
  wire [NUM_MGRS*2-1:0] o_m_arburst;
  wire [NUM_MGRS-1:0] o_m_arlock;
  wire [NUM_MGRS*4-1:0] o_m_arcache;
  wire [NUM_MGRS*3-1:0] o_m_arprot;
  wire [NUM_MGRS*AXI_USER_W-1:0] o_m_aruser;
  wire [NUM_MGRS-1:0] o_m_arvalid;
  logic [NUM_MGRS-1:0] i_m_arready;
  logic [NUM_MGRS*MGR_ID_W-1:0] i_m_rid;
  logic [NUM_MGRS*AXI_DATA_W-1:0] i_m_rdata;
  logic [NUM_MGRS*2-1:0] i_m_rresp;
  logic [NUM_MGRS-1:0] i_m_rlast;
  logic [NUM_MGRS-1:0] i_m_rvalid;
  wire [NUM_MGRS-1:0] o_m_rready;

  // APB4
  logic i_apb_psel;
  logic i_apb_penable;
  logic i_apb_pwrite;
  logic [APB_ADDR_W-1:0] i_apb_paddr;
  logic [APB_DATA_W-1:0] i_apb_pwdata;
  logic [3:0] i_apb_pstrb;
  logic [2:0] i_apb_pprot;
  wire [APB_DATA_W-1:0] o_apb_prdata;
  wire o_apb_pready;
  wire o_apb_pslverr;

  // MAC
  logic [NUM_PORTS-1:0] i_mac_rx_valid;
  logic [NUM_PORTS-1:0] i_mac_rx_sop;
  logic [NUM_PORTS-1:0] i_mac_rx_eop;
  logic [NUM_PORTS-1:0] i_mac_rx_dllp;
  logic [NUM_PORTS-1:0] i_mac_rx_err;
  logic [NUM_PORTS*MAC_END_W-1:0] i_mac_rx_end;
  logic [NUM_PORTS*MAC_W-1:0] i_mac_rx_data;
  wire [NUM_PORTS-1:0] o_mac_tx_valid;
  wire [NUM_PORTS-1:0] o_mac_tx_sop;
  wire [NUM_PORTS-1:0] o_mac_tx_eop;
  wire [NUM_PORTS-1:0] o_mac_tx_dllp;
  wire [NUM_PORTS-1:0] o_mac_tx_err;
  wire [NUM_PORTS*MAC_END_W-1:0] o_mac_tx_end;
  wire [NUM_PORTS*MAC_W-1:0] o_mac_tx_data;
  logic [NUM_PORTS-1:0] i_mac_tx_ready;

  // LINK, SLOT, INTERRUPTS
  logic [NUM_PORTS-1:0] i_link_up;
  logic [NUM_PORTS*6-1:0] i_link_width;
  logic [NUM_PORTS*4-1:0] i_link_speed;
  wire [NUM_PORTS-1:0] o_link_retrain;
  wire [NUM_PORTS-1:0] o_link_hot_reset;
  wire [NUM_PORTS-1:0] o_link_disable;
  logic [NUM_PORTS-1:0] i_slot_present;
  wire o_ras_irq;
  wire [NUM_PORTS*4-1:0] o_intx;

  tdy_rc_gate u_gate (.*);

  // CONTROL OUTPUTS
  // Valid, ready, interrupt and link-control outputs, in one vector so a
  // single check covers them. Data outputs may stay unknown while invalid.
  wire [7+NUM_MGRS*5+NUM_PORTS*8-1:0] control = {
    o_s_awready,
    o_s_wready,
    o_s_bvalid,
    o_s_arready,
    o_s_rvalid,
    o_m_awvalid,
    o_m_wvalid,
    o_m_bready,
    o_m_arvalid,
    o_m_rready,
    o_apb_pready,
    o_mac_tx_valid,
    o_link_retrain,
    o_link_hot_reset,
    o_link_disable,
    o_ras_irq,
    o_intx
  };

  task automatic report_unknown(input int unsigned cycle);
    $display("FAIL cycle %0d after reset: %b", cycle, control);
    if ($isunknown({o_s_awready, o_s_wready, o_s_bvalid, o_s_arready, o_s_rvalid})) $display("  AXI subordinate handshake");
    if ($isunknown({o_m_awvalid, o_m_wvalid, o_m_bready, o_m_arvalid, o_m_rready})) $display("  AXI manager handshake");
    if ($isunknown(o_apb_pready)) $display("  APB ready");
    if ($isunknown(o_mac_tx_valid)) $display("  MAC transmit valid %b", o_mac_tx_valid);
    if ($isunknown({o_link_retrain, o_link_hot_reset, o_link_disable})) $display("  link requests");
    if ($isunknown({o_ras_irq, o_intx})) $display("  interrupts");
  endtask

  // STIMULUS
  // Every input is known and idle, the links are down and the slots present.
  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = !i_clk;
  end

  int unsigned failures = 0;
  int unsigned cycle = 0;

  initial begin
    {i_s_awid, i_s_awaddr, i_s_awlen, i_s_awsize, i_s_awburst, i_s_awlock, i_s_awcache, i_s_awprot, i_s_awvalid} = '0;
    {i_s_wdata, i_s_wstrb, i_s_wlast, i_s_wvalid, i_s_bready} = '0;
    {i_s_arid, i_s_araddr, i_s_arlen, i_s_arsize, i_s_arburst, i_s_arlock, i_s_arcache, i_s_arprot, i_s_arvalid} = '0;
    i_s_rready = 1'b0;
    {i_m_awready, i_m_wready, i_m_bid, i_m_bresp, i_m_bvalid, i_m_arready} = '0;
    {i_m_rid, i_m_rdata, i_m_rresp, i_m_rlast, i_m_rvalid} = '0;
    {i_apb_psel, i_apb_penable, i_apb_pwrite, i_apb_paddr, i_apb_pwdata, i_apb_pstrb, i_apb_pprot} = '0;
    {i_mac_rx_valid, i_mac_rx_sop, i_mac_rx_eop, i_mac_rx_dllp, i_mac_rx_err, i_mac_rx_end, i_mac_rx_data} = '0;
    i_mac_tx_ready = '1;
    {i_link_up, i_link_width, i_link_speed} = '0;
    i_slot_present = '1;
    i_tick_1us = 1'b0;
    i_rst_n = 1'b0;

    repeat (RESET_CYCLES) @(posedge i_clk);
    #1 i_rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge i_clk);
      i_tick_1us = (cycle % TICK_CYCLES) == TICK_CYCLES - 1;
      if ($isunknown(control)) begin
        if (failures < 8) report_unknown(cycle);
        failures++;
      end
    end
    if (failures == 0) $display("PASS %0d control outputs known for %0d cycles after reset", $bits(control), CHECK_CYCLES);
    else $display("FAIL control outputs unknown in %0d of %0d cycles after reset", failures, CHECK_CYCLES);
    $finish;
  end

endmodule
