// Self-checking testbench of the read side of tdy_axi_mst: AR fields, order, stability and R routing.
module tb_axi_mst;
  import tdy_pkg::*;

  localparam int REQUESTS = 20000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  tb_watchdog u_watchdog (.clk(clk));

  // DUT
  logic                                rst_n;
  logic           [               1:0] ar_valid;
  tdy_axi_req_t   [               1:0] ar;
  logic           [               1:0] ar_ready;
  logic           [               1:0] r_valid;
  tdy_axi_rbeat_t                      r;
  logic           [      MGR_ID_W-1:0] m_arid;
  logic           [    AXI_ADDR_W-1:0] m_araddr;
  logic           [               7:0] m_arlen;
  logic           [               2:0] m_arsize;
  logic           [               1:0] m_arburst;
  logic                                m_arlock;
  logic           [               3:0] m_arcache;
  logic           [               2:0] m_arprot;
  logic           [    AXI_USER_W-1:0] m_aruser;
  logic                                m_arvalid;
  logic                                m_arready;
  logic           [      MGR_ID_W-1:0] m_rid;
  logic           [    AXI_DATA_W-1:0] m_rdata;
  logic           [               1:0] m_rresp;
  logic                                m_rlast;
  logic                                m_rvalid;
  logic                                m_rready;

  // The write side is idle here; tb_inb covers it
  tdy_axi_mst u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_aw_valid (2'b00),
      .i_aw       ('0),
      .o_aw_ready (),
      .i_w_valid  (2'b00),
      .i_w        ('0),
      .o_w_ready  (),
      .o_b_valid  (),
      .o_b        (),
      .i_ar_valid (ar_valid),
      .i_ar       (ar),
      .o_ar_ready (ar_ready),
      .o_r_valid  (r_valid),
      .o_r        (r),
      .o_m_awid   (),
      .o_m_awaddr (),
      .o_m_awlen  (),
      .o_m_awsize (),
      .o_m_awburst(),
      .o_m_awlock (),
      .o_m_awcache(),
      .o_m_awprot (),
      .o_m_awuser (),
      .o_m_awvalid(),
      .i_m_awready(1'b0),
      .o_m_wdata  (),
      .o_m_wstrb  (),
      .o_m_wlast  (),
      .o_m_wvalid (),
      .i_m_wready (1'b0),
      .i_m_bid    ('0),
      .i_m_bresp  ('0),
      .i_m_bvalid (1'b0),
      .o_m_bready (),
      .o_m_arid   (m_arid),
      .o_m_araddr (m_araddr),
      .o_m_arlen  (m_arlen),
      .o_m_arsize (m_arsize),
      .o_m_arburst(m_arburst),
      .o_m_arlock (m_arlock),
      .o_m_arcache(m_arcache),
      .o_m_arprot (m_arprot),
      .o_m_aruser (m_aruser),
      .o_m_arvalid(m_arvalid),
      .i_m_arready(m_arready),
      .i_m_rid    (m_rid),
      .i_m_rdata  (m_rdata),
      .i_m_rresp  (m_rresp),
      .i_m_rlast  (m_rlast),
      .i_m_rvalid (m_rvalid),
      .o_m_rready (m_rready)
  );

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL %s at %0t", what, $time);
    end
  endtask

  // SCOREBOARDS
  tdy_axi_req_t sent[2][$];  // requests accepted from each port, in order
  int taken[2];
  int received;
  logic held_valid;
  logic [MGR_ID_W+AXI_ADDR_W+8+4+AXI_USER_W-1:0] held_fields;
  logic r_expect;
  logic [MGR_ID_W-1:0] r_expect_id;
  logic [AXI_DATA_W-1:0] r_expect_data;
  logic [1:0] r_expect_resp;
  logic r_expect_last;

  // Port requests, sampled at the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        if (ar_valid[p] && ar_ready[p]) sent[p].push_back(ar[p]);
      end
    end
  end

  // Manager AR: fixed fields, order per port and AXI stability
  always @(posedge clk) begin
    if (rst_n) begin
      if (held_valid) begin
        check(m_arvalid, "ARVALID dropped before ARREADY");
        check({m_arid, m_araddr, m_arlen, m_arcache, m_aruser} == held_fields,
              "AR changed before ARREADY");
      end
      if (m_arvalid) begin
        check(m_arsize == 3'd6, "ARSIZE");
        check(m_arburst == 2'b01, "ARBURST");
        check(!m_arlock, "ARLOCK");
        check(m_arprot == 3'b010, "ARPROT");
      end
      if (m_arvalid && m_arready) begin
        int port;
        tdy_axi_req_t head;
        port = int'(m_arid[MGR_ID_W-1]);
        if (sent[port].size() == 0) begin
          check(1'b0, "AR without a port request");
        end else begin
          head = sent[port].pop_front();
          check(m_arid[MGR_SLOT_W-1:0] == head.slot, "ARID slot");
          check(m_araddr == head.addr, "ARADDR");
          check(m_arlen == head.len, "ARLEN");
          check(m_arcache == head.cache, "ARCACHE");
          check(m_aruser == head.user, "ARUSER");
          received++;
        end
      end
      held_valid  <= m_arvalid && !m_arready;
      held_fields <= {m_arid, m_araddr, m_arlen, m_arcache, m_aruser};

      // R routing, one cycle behind the manager beat
      check(r_valid == (r_expect ? (r_expect_id[MGR_ID_W-1] ? 2'b10 : 2'b01) : 2'b00), "R valid routing");
      if (r_expect) begin
        check(r.slot == r_expect_id[MGR_SLOT_W-1:0] && r.data == r_expect_data
              && r.resp == r_expect_resp && r.last == r_expect_last, "R beat");
      end
      r_expect      <= m_rvalid && m_rready;
      r_expect_id   <= m_rid;
      r_expect_data <= m_rdata;
      r_expect_resp <= m_rresp;
      r_expect_last <= m_rlast;
    end else begin
      held_valid <= 1'b0;
      r_expect   <= 1'b0;
    end
  end

  // Port drivers, changed away from the clock edge
  task automatic drive_port(input int p);
    for (int n = 0; n < REQUESTS; n++) begin
      repeat ($urandom % 4) @(negedge clk);
      ar[p] = '{slot: MGR_SLOT_W'($urandom), addr: {$urandom, $urandom}, len: 8'($urandom % 8),
                cache: 4'($urandom), user: 16'($urandom)};
      ar_valid[p] = 1'b1;
      do @(posedge clk); while (!ar_ready[p]);
      taken[p]++;
      @(negedge clk);
      ar_valid[p] = 1'b0;
    end
  endtask

  // Manager side: random ARREADY and R beats
  always @(negedge clk) begin
    m_arready <= ($urandom % 100) < 60;
    m_rvalid  <= ($urandom % 100) < 50;
    m_rid     <= MGR_ID_W'($urandom);
    m_rdata   <= {16{$urandom}};
    m_rresp   <= 2'($urandom);
    m_rlast   <= 1'($urandom);
  end

  initial begin
    rst_n    = 1'b0;
    ar_valid = '0;
    ar       = '0;
    taken    = '{0, 0};
    received = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    fork
      drive_port(0);
      drive_port(1);
    join
    repeat (50) @(negedge clk);
    check(received == 2 * REQUESTS, "every request reached AR");
    check(sent[0].size() == 0 && sent[1].size() == 0, "no request left behind");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "axi_mst failed");
    $finish;
  end

endmodule
