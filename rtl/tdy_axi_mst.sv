// AXI4 manager shared by a pair of root ports: AW, W and AR arbitration, B and R routing.
module tdy_axi_mst
  import tdy_pkg::*;
#(
    parameter int unsigned ORDER_DEPTH = 4  // write bursts granted and awaiting their W beats
) (
    input logic i_clk,
    input logic i_rst_n,

    // PORT SIDE, INDEX = PORT WITHIN THE PAIR
    input  logic           [1:0] i_aw_valid,
    input  tdy_axi_req_t   [1:0] i_aw,
    output logic           [1:0] o_aw_ready,
    input  logic           [1:0] i_w_valid,
    input  tdy_axi_wbeat_t [1:0] i_w,
    output logic           [1:0] o_w_ready,
    output logic           [1:0] o_b_valid,
    output tdy_axi_bresp_t       o_b,
    input  logic           [1:0] i_ar_valid,
    input  tdy_axi_req_t   [1:0] i_ar,
    output logic           [1:0] o_ar_ready,
    output logic           [1:0] o_r_valid,
    output tdy_axi_rbeat_t       o_r,

    // AXI4 MANAGER
    output logic [  MGR_ID_W-1:0] o_m_awid,
    output logic [AXI_ADDR_W-1:0] o_m_awaddr,
    output logic [           7:0] o_m_awlen,
    output logic [           2:0] o_m_awsize,
    output logic [           1:0] o_m_awburst,
    output logic                  o_m_awlock,
    output logic [           3:0] o_m_awcache,
    output logic [           2:0] o_m_awprot,
    output logic [AXI_USER_W-1:0] o_m_awuser,
    output logic                  o_m_awvalid,
    input  logic                  i_m_awready,
    output logic [AXI_DATA_W-1:0] o_m_wdata,
    output logic [AXI_STRB_W-1:0] o_m_wstrb,
    output logic                  o_m_wlast,
    output logic                  o_m_wvalid,
    input  logic                  i_m_wready,
    input  logic [  MGR_ID_W-1:0] i_m_bid,
    input  logic [           1:0] i_m_bresp,
    input  logic                  i_m_bvalid,
    output logic                  o_m_bready,
    output logic [  MGR_ID_W-1:0] o_m_arid,
    output logic [AXI_ADDR_W-1:0] o_m_araddr,
    output logic [           7:0] o_m_arlen,
    output logic [           2:0] o_m_arsize,
    output logic [           1:0] o_m_arburst,
    output logic                  o_m_arlock,
    output logic [           3:0] o_m_arcache,
    output logic [           2:0] o_m_arprot,
    output logic [AXI_USER_W-1:0] o_m_aruser,
    output logic                  o_m_arvalid,
    input  logic                  i_m_arready,
    input  logic [  MGR_ID_W-1:0] i_m_rid,
    input  logic [AXI_DATA_W-1:0] i_m_rdata,
    input  logic [           1:0] i_m_rresp,
    input  logic                  i_m_rlast,
    input  logic                  i_m_rvalid,
    output logic                  o_m_rready
);

  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam logic [2:0] SIZE_64B = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] PROT_DATA = 3'b010;

  assign o_m_awsize  = SIZE_64B;
  assign o_m_awburst = BURST_INCR;
  assign o_m_awlock  = 1'b0;
  assign o_m_awprot  = PROT_DATA;
  assign o_m_arsize  = SIZE_64B;
  assign o_m_arburst = BURST_INCR;
  assign o_m_arlock  = 1'b0;
  assign o_m_arprot  = PROT_DATA;

  // AW ARBITRATION
  logic aw_room;
  logic aw_take;
  logic [ORDER_COUNT_W-1:0] order_count;

  assign aw_take = o_m_awvalid && i_m_awready;
  assign aw_room = (32'(order_count) + 32'(o_m_awvalid)) < ORDER_DEPTH;

  tdy_axi_mst_arb u_aw_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_aw_valid),
      .i_req  (i_aw),
      .o_ready(o_aw_ready),
      .i_room (aw_room),
      .o_id   (o_m_awid),
      .o_addr (o_m_awaddr),
      .o_len  (o_m_awlen),
      .o_cache(o_m_awcache),
      .o_user (o_m_awuser),
      .o_valid(o_m_awvalid),
      .i_ready(i_m_awready)
  );

  // W ORDER
  // A burst's beats follow its AW handshake, in AW order.
  logic order_port;
  logic order_valid;
  logic order_ready;
  logic order_pop;
  logic w_load;

  tdy_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(aw_take),
      .i_push_data (o_m_awid[MGR_ID_W-1]),
      .o_push_ready(order_ready),
      .o_pop_valid (order_valid),
      .o_pop_data  (order_port),
      .i_pop_ready (order_pop),
      .o_count     (order_count)
  );

  assign w_load = (!o_m_wvalid || i_m_wready) && order_valid && i_w_valid[order_port];
  assign order_pop = w_load && i_w[order_port].last;
  assign o_w_ready[0] = w_load && !order_port;
  assign o_w_ready[1] = w_load && order_port;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_m_wvalid <= 1'b0;
    end else if (w_load) begin
      o_m_wvalid <= 1'b1;
    end else if (i_m_wready) begin
      o_m_wvalid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      o_m_wdata <= i_w[order_port].data;
      o_m_wstrb <= i_w[order_port].strb;
      o_m_wlast <= i_w[order_port].last;
    end
  end

  // AR ARBITRATION
  tdy_axi_mst_arb u_ar_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ar_valid),
      .i_req  (i_ar),
      .o_ready(o_ar_ready),
      .i_room (1'b1),
      .o_id   (o_m_arid),
      .o_addr (o_m_araddr),
      .o_len  (o_m_arlen),
      .o_cache(o_m_arcache),
      .o_user (o_m_aruser),
      .o_valid(o_m_arvalid),
      .i_ready(i_m_arready)
  );

  // B AND R ROUTING
  logic b_take;
  logic r_take;

  assign b_take = i_m_bvalid && o_m_bready;
  assign r_take = i_m_rvalid && o_m_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_m_bready <= 1'b0;
      o_m_rready <= 1'b0;
      o_b_valid  <= '0;
      o_r_valid  <= '0;
    end else begin
      o_m_bready <= 1'b1;
      o_m_rready <= 1'b1;
      o_b_valid  <= {b_take && i_m_bid[MGR_ID_W-1], b_take && !i_m_bid[MGR_ID_W-1]};
      o_r_valid  <= {r_take && i_m_rid[MGR_ID_W-1], r_take && !i_m_rid[MGR_ID_W-1]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_take) begin
      o_b.slot <= i_m_bid[MGR_SLOT_W-1:0];
      o_b.resp <= i_m_bresp;
    end
    if (r_take) begin
      o_r.slot <= i_m_rid[MGR_SLOT_W-1:0];
      o_r.data <= i_m_rdata;
      o_r.resp <= i_m_rresp;
      o_r.last <= i_m_rlast;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
      {o_m_wdata, o_m_wstrb, o_m_wlast}
  ));

  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_take |-> order_ready);

  // Beats of one burst come from one port without a gap in its offer
  a_w_from_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_w_ready != 2'b00) |-> order_valid);

  a_w_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_load && !i_w[order_port].last |=> order_valid && $stable(
      order_port
  ));

  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_m_bready && !o_m_rready);
`endif

endmodule
