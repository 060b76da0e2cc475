// AXI4 subordinate for CPU MMIO and ECAM: windows, TLP headers, read tracker and response ordering.
module tdy_axi_out
  import tdy_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned S_ID_W = 8,
    parameter int unsigned TRACK_ENTRIES = 256
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,

    // AXI4 SUBORDINATE
    input  logic [    S_ID_W-1:0] i_s_awid,
    input  logic [AXI_ADDR_W-1:0] i_s_awaddr,
    input  logic [           7:0] i_s_awlen,
    input  logic [           2:0] i_s_awsize,
    input  logic [           1:0] i_s_awburst,
    input  logic                  i_s_awlock,
    input  logic [           3:0] i_s_awcache,
    input  logic [           2:0] i_s_awprot,
    input  logic                  i_s_awvalid,
    output logic                  o_s_awready,
    input  logic [AXI_DATA_W-1:0] i_s_wdata,
    input  logic [AXI_STRB_W-1:0] i_s_wstrb,
    input  logic                  i_s_wlast,
    input  logic                  i_s_wvalid,
    output logic                  o_s_wready,
    output logic [    S_ID_W-1:0] o_s_bid,
    output logic [           1:0] o_s_bresp,
    output logic                  o_s_bvalid,
    input  logic                  i_s_bready,
    input  logic [    S_ID_W-1:0] i_s_arid,
    input  logic [AXI_ADDR_W-1:0] i_s_araddr,
    input  logic [           7:0] i_s_arlen,
    input  logic [           2:0] i_s_arsize,
    input  logic [           1:0] i_s_arburst,
    input  logic                  i_s_arlock,
    input  logic [           3:0] i_s_arcache,
    input  logic [           2:0] i_s_arprot,
    input  logic                  i_s_arvalid,
    output logic                  o_s_arready,
    output logic [    S_ID_W-1:0] o_s_rid,
    output logic [AXI_DATA_W-1:0] o_s_rdata,
    output logic [           1:0] o_s_rresp,
    output logic                  o_s_rlast,
    output logic                  o_s_rvalid,
    input  logic                  i_s_rready,

    // CONFIGURATION
    input tdy_glb_ctl_t i_glb_ctl,
    input tdy_bridge_cfg_t [NUM_PORTS-1:0] i_bridge,
    input logic [NUM_PORTS-1:0] i_port_up,  // DL_Active
    input logic [NUM_PORTS-1:0] i_port_contained,
    input logic [NUM_PORTS-1:0][TIMER_US_W-1:0] i_tx_stall_us,  // non-posted write wait limit

    // PER PORT: POSTED REQUESTS TO tdy_ord_tx
    output logic         [NUM_PORTS-1:0] o_txp_valid,
    output tdy_tx_line_t [NUM_PORTS-1:0] o_txp,
    input  logic         [NUM_PORTS-1:0] i_txp_ready,

    // PER PORT: NON-POSTED REQUESTS TO tdy_tag
    output logic        [NUM_PORTS-1:0]      o_np_valid,
    output tdy_np_req_t [NUM_PORTS-1:0]      o_np,
    input  logic        [NUM_PORTS-1:0]      i_np_ready,
    input  logic        [NUM_PORTS-1:0]      i_tag_free,         // tdy_tag can take a write at once
    input  logic        [NUM_PORTS-1:0]      i_rsp_valid,
    input  tdy_np_rsp_t [NUM_PORTS-1:0]      i_rsp,
    output logic        [NUM_PORTS-1:0]      o_line_free_valid,
    output logic        [NUM_PORTS-1:0][5:0] o_line_free_base,
    output logic        [NUM_PORTS-1:0][3:0] o_line_free_count,

    // PER PORT: COMPLETION BUFFER READ, DATA ONE CYCLE LATER
    output logic [NUM_PORTS-1:0]             o_cbuf_rd,
    output logic [NUM_PORTS-1:0][       5:0] o_cbuf_addr,
    input  logic [NUM_PORTS-1:0][LINE_W-1:0] i_cbuf_data,

    // PER PORT: ROOT PORT HEADERS IN tdy_cfg
    output logic          [NUM_PORTS-1:0]       o_lcfg_valid,
    output tdy_lcfg_req_t [NUM_PORTS-1:0]       o_lcfg,
    input  logic          [NUM_PORTS-1:0]       i_lcfg_ready,
    input  logic          [NUM_PORTS-1:0]       i_lcfg_rsp_valid,
    input  logic          [NUM_PORTS-1:0][31:0] i_lcfg_rdata
);

  import tdy_axi_out_pkg::*;

  localparam int unsigned READ_ENTRIES = TRACK_ENTRIES - NPW_SLOTS;
  localparam int unsigned NUM_WR_DONE = 3 * NUM_PORTS + 1;

  // Ready outputs stay low until the cycle after reset
  logic live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // POSTED WRITE ORDER
  // Every AW marks its response slot until its decode shows no posted write
  // or its last TLP has been taken by the port. An AR carries the marks of
  // its handshake cycle and drops each one as it clears. An AW in the same
  // cycle therefore does not count as earlier, nor does a later AW that
  // takes a freed slot.
  logic           [    B_SLOTS-1:0]              wpend_r;
  logic           [    B_SLOTS-1:0]              wdec_r;
  logic           [     PORT_W-1:0]              wport_r      [B_SLOTS];
  logic           [  NUM_PORTS-1:0][B_SLOTS-1:0] wpend_port;
  logic                                          aw_accept;
  logic           [   B_SLOT_W-1:0]              aw_slot;
  logic                                          aw_cmd_valid;
  logic           [   B_SLOT_W-1:0]              aw_cmd_slot;
  tdy_out_cmd_t                                  aw_cmd;
  tdy_out_bdone_t [NUM_WR_DONE-1:0]              wr_done;
  tdy_out_bdone_t                                lwr_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wpend_r <= '0;
      wdec_r  <= '0;
    end else begin
      if (aw_cmd_valid) begin
        wdec_r[aw_cmd_slot] <= 1'b1;
        if (aw_cmd.kind != KIND_MEM) begin
          wpend_r[aw_cmd_slot] <= 1'b0;
        end
      end
      for (int unsigned d = 0; d < NUM_WR_DONE; d++) begin
        if (wr_done[d].valid) begin
          wpend_r[wr_done[d].slot] <= 1'b0;
        end
      end
      if (lwr_done.valid) begin
        wpend_r[lwr_done.slot] <= 1'b0;
      end
      if (aw_accept) begin
        wpend_r[aw_slot] <= 1'b1;
        wdec_r[aw_slot]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_cmd_valid) begin
      wport_r[aw_cmd_slot] <= aw_cmd.port;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned s = 0; s < B_SLOTS; s++) begin
        wpend_port[p][s] = wpend_r[s] && (!wdec_r[s] || (wport_r[s] == PORT_W'(p)));
      end
    end
  end

  // READ DECODE
  logic                       ar_ready;
  logic                       ar_accept;
  logic                       ar_cmd_valid;
  logic         [ S_ID_W-1:0] ar_cmd_id;
  tdy_out_cmd_t               ar_cmd;
  logic         [B_SLOTS-1:0] ar_cmd_wait;

  assign o_s_arready = ar_ready;
  assign ar_accept   = i_s_arvalid && ar_ready;

  tdy_axi_out_dec #(
      .NUM_PORTS(NUM_PORTS),
      .ID_W     (S_ID_W),
      .SIDE_W   (B_SLOTS)
  ) u_ar_dec (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (ar_accept),
      .i_id            (i_s_arid),
      .i_side          (wpend_r),
      .i_side_keep     (wpend_r),
      .i_addr          (i_s_araddr),
      .i_len           (i_s_arlen),
      .i_size          (i_s_arsize),
      .i_burst         (i_s_arburst),
      .i_glb_ctl       (i_glb_ctl),
      .i_bridge        (i_bridge),
      .i_port_up       (i_port_up),
      .i_port_contained(i_port_contained),
      .o_valid         (ar_cmd_valid),
      .o_id            (ar_cmd_id),
      .o_side          (ar_cmd_wait),
      .o_cmd           (ar_cmd)
  );

  // WRITE DECODE
  logic aw_slot_ready;
  logic aw_queue_ready;

  assign o_s_awready = aw_slot_ready && aw_queue_ready;
  assign aw_accept   = i_s_awvalid && o_s_awready;

  tdy_axi_out_dec #(
      .NUM_PORTS(NUM_PORTS),
      .ID_W     (S_ID_W),
      .SIDE_W   (B_SLOT_W)
  ) u_aw_dec (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (aw_accept),
      .i_id            (i_s_awid),
      .i_side          (aw_slot),
      .i_side_keep     ('1),
      .i_addr          (i_s_awaddr),
      .i_len           (i_s_awlen),
      .i_size          (i_s_awsize),
      .i_burst         (i_s_awburst),
      .i_glb_ctl       (i_glb_ctl),
      .i_bridge        (i_bridge),
      .i_port_up       (i_port_up),
      .i_port_contained(i_port_contained),
      .o_valid         (aw_cmd_valid),
      // AW IDs are held by the response slots
      // verilator lint_off PINCONNECTEMPTY
      .o_id            (),
      // verilator lint_on PINCONNECTEMPTY
      .o_side          (aw_cmd_slot),
      .o_cmd           (aw_cmd)
  );

  // READ SIDE
  logic            [   NUM_PORTS-1:0] wnp_valid;
  tdy_np_req_t     [   NUM_PORTS-1:0] wnp;
  logic            [   NUM_PORTS-1:0] wnp_take;
  logic                               lrd_valid;
  logic            [     TRACK_W-1:0] lrd_entry;
  tdy_lcfg_req_t                      lrd;
  logic            [      PORT_W-1:0] lrd_port;
  logic                               lrd_take;
  logic                               lrd_done;
  logic            [     TRACK_W-1:0] lrd_done_entry;
  logic            [            31:0] lrd_data;
  logic                               rinfo_we;
  logic            [     TRACK_W-1:0] rinfo_entry;
  tdy_out_rinfo_t                     rinfo;
  logic            [READ_ENTRIES-1:0] sendable;
  logic            [     TRACK_W-1:0] pick;
  logic            [      S_ID_W-1:0] pick_id;
  tdy_rsp_status_e                    pick_status;
  logic            [             5:0] pick_line_base;
  logic            [             3:0] pick_lines;
  logic                               release_entry_valid;
  logic            [     TRACK_W-1:0] release_entry;
  logic            [      PORT_W-1:0] release_port;
  logic                               release_tlp;


  tdy_axi_out_rd #(
      .NUM_PORTS    (NUM_PORTS),
      .ID_W         (S_ID_W),
      .TRACK_ENTRIES(TRACK_ENTRIES)
  ) u_rd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_ar_ready      (ar_ready),
      .i_ar_accept     (ar_accept),
      .i_cmd_valid     (ar_cmd_valid),
      .i_cmd_id        (ar_cmd_id),
      .i_cmd           (ar_cmd),
      .i_cmd_wait      (ar_cmd_wait),
      .i_wpend         (wpend_port),
      .i_wpend_all     (wpend_r),
      .i_glb_ctl       (i_glb_ctl),
      .i_bridge        (i_bridge),
      .o_np_valid      (o_np_valid),
      .o_np            (o_np),
      .i_np_ready      (i_np_ready),
      .i_tag_free      (i_tag_free),
      .i_wnp_valid     (wnp_valid),
      .i_wnp           (wnp),
      .o_wnp_take      (wnp_take),
      .i_rsp_valid     (i_rsp_valid),
      .i_rsp           (i_rsp),
      .o_lrd_valid     (lrd_valid),
      .o_lrd_entry     (lrd_entry),
      .o_lrd           (lrd),
      .o_lrd_port      (lrd_port),
      .i_lrd_ready     (lrd_take),
      .i_lrd_done      (lrd_done),
      .i_lrd_done_entry(lrd_done_entry),
      .o_rinfo_we      (rinfo_we),
      .o_rinfo_entry   (rinfo_entry),
      .o_rinfo         (rinfo),
      .o_sendable      (sendable),
      .i_pick          (pick),
      .o_pick_id       (pick_id),
      .o_pick_status   (pick_status),
      .o_pick_line_base(pick_line_base),
      .o_pick_lines    (pick_lines),
      .i_release       (release_entry_valid),
      .i_release_entry (release_entry),
      .i_release_port  (release_port),
      .i_release_tlp   (release_tlp),
      .i_tick_1us      (i_tick_1us),
      .i_tx_stall_us   (i_tx_stall_us)
  );

  tdy_axi_out_rret #(
      .NUM_PORTS    (NUM_PORTS),
      .ID_W         (S_ID_W),
      .TRACK_ENTRIES(TRACK_ENTRIES)
  ) u_rret (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_glb_ctl        (i_glb_ctl),
      .i_rinfo_we       (rinfo_we),
      .i_rinfo_entry    (rinfo_entry),
      .i_rinfo          (rinfo),
      .i_ldata_we       (lrd_done),
      .i_ldata_entry    (lrd_done_entry),
      .i_ldata          (lrd_data),
      .i_sendable       (sendable),
      .o_pick           (pick),
      .i_pick_id        (pick_id),
      .i_pick_status    (pick_status),
      .i_pick_line_base (pick_line_base),
      .i_pick_lines     (pick_lines),
      .o_release        (release_entry_valid),
      .o_release_entry  (release_entry),
      .o_release_port   (release_port),
      .o_release_tlp    (release_tlp),
      .o_cbuf_rd        (o_cbuf_rd),
      .o_cbuf_addr      (o_cbuf_addr),
      .i_cbuf_data      (i_cbuf_data),
      .o_line_free_valid(o_line_free_valid),
      .o_line_free_base (o_line_free_base),
      .o_line_free_count(o_line_free_count),
      .o_rid            (o_s_rid),
      .o_rdata          (o_s_rdata),
      .o_rresp          (o_s_rresp),
      .o_rlast          (o_s_rlast),
      .o_rvalid         (o_s_rvalid),
      .i_rready         (i_s_rready)
  );

  // WRITE SIDE
  logic                         w_ready;
  logic                         lwr_valid;
  tdy_lcfg_req_t                lwr;
  logic          [  PORT_W-1:0] lwr_port;
  logic          [B_SLOT_W-1:0] lwr_slot;
  logic                         lwr_take;

  assign o_s_wready = w_ready && live_r;

  tdy_axi_out_wr #(
      .NUM_PORTS    (NUM_PORTS),
      .TRACK_ENTRIES(TRACK_ENTRIES)
  ) u_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tick_1us   (i_tick_1us),
      .i_tx_stall_us(i_tx_stall_us),
      .i_glb_ctl    (i_glb_ctl),
      .i_bridge     (i_bridge),
      .o_aw_ready   (aw_queue_ready),
      .i_aw_accept  (aw_accept),
      .i_cmd_valid  (aw_cmd_valid),
      .i_cmd_slot   (aw_cmd_slot),
      .i_cmd        (aw_cmd),
      .i_s_wdata    (i_s_wdata),
      .i_s_wstrb    (i_s_wstrb),
      .i_s_wlast    (i_s_wlast),
      .i_s_wvalid   (i_s_wvalid && live_r),
      .o_s_wready   (w_ready),
      .o_txp_valid  (o_txp_valid),
      .o_txp        (o_txp),
      .i_txp_ready  (i_txp_ready),
      .o_wnp_valid  (wnp_valid),
      .o_wnp        (wnp),
      .i_wnp_take   (wnp_take),
      .i_rsp_valid  (i_rsp_valid),
      .i_rsp        (i_rsp),
      .o_lwr_valid  (lwr_valid),
      .o_lwr        (lwr),
      .o_lwr_port   (lwr_port),
      .o_lwr_slot   (lwr_slot),
      .i_lwr_ready  (lwr_take),
      .o_bdone      (wr_done)
  );

  // LOCAL HEADERS
  tdy_axi_out_lcfg #(
      .NUM_PORTS(NUM_PORTS)
  ) u_lcfg (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_valid      (lrd_valid),
      .i_rd_entry      (lrd_entry),
      .i_rd            (lrd),
      .i_rd_port       (lrd_port),
      .o_rd_take       (lrd_take),
      .o_rd_done       (lrd_done),
      .o_rd_done_entry (lrd_done_entry),
      .o_rd_data       (lrd_data),
      .i_wr_valid      (lwr_valid),
      .i_wr            (lwr),
      .i_wr_port       (lwr_port),
      .i_wr_slot       (lwr_slot),
      .o_wr_take       (lwr_take),
      .o_wr_done       (lwr_done),
      .o_lcfg_valid    (o_lcfg_valid),
      .o_lcfg          (o_lcfg),
      .i_lcfg_ready    (i_lcfg_ready),
      .i_lcfg_rsp_valid(i_lcfg_rsp_valid),
      .i_lcfg_rdata    (i_lcfg_rdata)
  );

  // WRITE RESPONSES
  tdy_axi_out_bord #(
      .ID_W    (S_ID_W),
      .NUM_DONE(NUM_WR_DONE + 1)
  ) u_bord (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_alloc_ready(aw_slot_ready),
      .o_alloc_slot (aw_slot),
      .i_alloc_valid(aw_accept),
      .i_alloc_id   (i_s_awid),
      .i_done       ({lwr_done, wr_done}),
      .o_bid        (o_s_bid),
      .o_bresp      (o_s_bresp),
      .o_bvalid     (o_s_bvalid),
      .i_bready     (i_s_bready)
  );

  // AxLOCK, AxCACHE and AxPROT do not change an outbound request
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{i_s_awlock, i_s_awcache, i_s_awprot, i_s_arlock, i_s_arcache, i_s_arprot};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // ASSERTIONS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s_awvalid && !o_s_awready |=> i_s_awvalid && $stable(
      i_s_awaddr
  ) && $stable(
      i_s_awid
  ) && $stable(
      i_s_awlen
  ) && $stable(
      i_s_awsize
  ) && $stable(
      i_s_awburst
  ));

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s_arvalid && !o_s_arready |=> i_s_arvalid && $stable(
      i_s_araddr
  ) && $stable(
      i_s_arid
  ) && $stable(
      i_s_arlen
  ) && $stable(
      i_s_arsize
  ) && $stable(
      i_s_arburst
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s_wvalid && !o_s_wready |=> i_s_wvalid && $stable(
      i_s_wdata
  ) && $stable(
      i_s_wstrb
  ) && $stable(
      i_s_wlast
  ));

  // A mark never rises while an AR carries it
  a_aw_slot_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_accept |-> !wpend_r[aw_slot]);

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_s_awready && !o_s_wready && !o_s_arready);

  a_no_page_cross_ar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_accept && (i_s_arburst == BURST_INCR) |->
      ((32'(i_s_araddr[PAGE_W-1:0]) & ~((32'd1 << i_s_arsize) - 1)) +
       ((32'(i_s_arlen) + 1) << i_s_arsize)) <= 4096);
`endif

endmodule
