// Testbench of tdy_ord_rx and tdy_msg together: MSI hold and release against B responses (review case S5).
module tb_msg_ord;
  import tdy_pkg::*;

  localparam int PORT = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  tb_watchdog #(.LIMIT(1_000_000)) u_watchdog (.clk(clk));

  // RECEIVE ORDERING
  logic         p_valid = 1'b0;
  tdy_rx_line_t p_line = '0;
  logic         p_ready;
  logic         host_wr_valid;
  tdy_rx_line_t host_wr;
  logic   [7:0] host_wr_seq;
  logic         msg_valid;
  tdy_rx_line_t msg_line;
  logic   [7:0] msg_seq;
  logic         msg_ready;
  logic         retire_valid = 1'b0;
  logic   [5:0] retire_slot = '0;
  logic         msi_issued;
  logic   [7:0] retire_seq;

  // verilator lint_off PINCONNECTEMPTY
  tdy_ord_rx #(
      .STAMP_W        (8),
      .HOST_RETIRE_EXT(1'b1),
      .MSI_ISSUE_EXT  (1'b1)
  ) u_ord_rx (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dl_up         (1'b1),
      .i_p_valid       (p_valid),
      .i_p             (p_line),
      .o_p_ready       (p_ready),
      .i_np_valid      (1'b0),
      .i_np            ('0),
      .i_np_stamp      ('0),
      .o_np_ready      (),
      .i_cpl_valid     (1'b0),
      .i_cpl           ('0),
      .i_cpl_stamp     ('0),
      .o_cpl_ready     (),
      .o_host_wr_valid (host_wr_valid),
      .o_host_wr       (host_wr),
      .o_host_wr_seq   (host_wr_seq),
      .i_host_wr_ready (1'b1),
      .o_msg_valid     (msg_valid),
      .o_msg           (msg_line),
      .o_msg_seq       (msg_seq),
      .i_msg_ready     (msg_ready),
      .o_peer_p_valid  (),
      .o_peer_p        (),
      .o_peer_p_seq    (),
      .i_peer_p_ready  (1'b1),
      .o_host_rd_valid (),
      .o_host_rd       (),
      .i_host_rd_ready (1'b1),
      .o_peer_np_valid (),
      .o_peer_np       (),
      .i_peer_np_ready (1'b1),
      .o_ur_valid      (),
      .o_ur            (),
      .i_ur_ready      (1'b1),
      .o_cpl_valid     (),
      .o_cpl           (),
      .i_cpl_ready     (1'b1),
      .i_p_retire_valid(retire_valid),
      .i_p_retire_slot (retire_slot),
      .i_msi_issued    (msi_issued),
      .o_retire_seq    (retire_seq)
  );

  // MESSAGE UNIT
  logic          wr_valid;
  tdy_msi_wr_t   wr;
  logic          wr_ready = 1'b0;
  logic          aw_done = 1'b0;
  logic          b_done = 1'b0;
  tdy_glb_ctl_t  glb_ctl = '0;
  tdy_port_ctl_t port_ctl = '0;
  tdy_cfg_msg_t  cfg = '0;

  tdy_msg #(
      .PORT      (PORT),
      .HOTPLUG_EN(1'b0)
  ) u_msg (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tick_1us    (1'b0),
      .i_msg_valid   (msg_valid),
      .i_msg         (msg_line),
      .i_msg_seq     (msg_seq),
      .o_msg_ready   (msg_ready),
      .i_retire_seq  (retire_seq),
      .o_msi_issued  (msi_issued),
      .o_msi_wr_valid(wr_valid),
      .o_msi_wr      (wr),
      .i_msi_wr_ready(wr_ready),
      .i_msi_aw_done (aw_done),
      .i_msi_b_done  (b_done),
      .i_msi_bresp   (2'b00),
      .o_txp_valid   (),
      .o_txp         (),
      .i_txp_ready   (1'b1),
      .i_pm_l1_req   (1'b0),
      .i_dl_up       (1'b1),
      .i_contained   (1'b0),
      .i_glb_ctl     (glb_ctl),
      .i_port_ctl    (port_ctl),
      .i_reg_wr      ('0),
      .i_cfg         (cfg),
      .o_cfg         (),
      .i_err_irq     (1'b0),
      .i_dpc_irq     (1'b0),
      .o_sts         (),
      .o_intx        (),
      .o_err_evt     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // CHECKS
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("ERROR %0t %s", $time, what);
    end
  endfunction

  // STREAM
  // Each TLP carries its arrival number in the payload DW, so the outputs can
  // be matched to the stream whatever the sequence numbers.
  typedef struct {
    bit msi;
    bit ro;
  } tlp_t;

  tlp_t   arrivals[$];
  longint b_cycle[int];  // host write arrival number to the cycle of its B
  longint aw_cycle[int];  // MSI arrival number to the cycle of its AW report
  longint b_msi_cycle[int];  // MSI arrival number to the cycle of its B
  int     host_seen[$];  // arrival numbers of host writes in dispatch order
  int     msi_seen[$];
  bit     strict = 1'b0;
  longint cycle = 0;

  function automatic tdy_rx_line_t make(input int number, input bit msi, input bit ro);
    tdy_rx_line_t line;
    line = '0;
    line.sop = 1'b1;
    line.eop = 1'b1;
    line.desc.fc_type = FC_P;
    line.desc.route = msi ? ROUTE_MSI : ROUTE_HOST_WRITE;
    line.desc.lines = 8'd1;
    line.desc.hdr.dw0.fmt = FMT_3DW_DATA;
    line.desc.hdr.dw0.ro = ro;
    line.desc.hdr.dw0.length = LEN_W'(1);
    line.desc.hdr.dw1 = {16'h0100, 8'h00, 4'h0, 4'hF};
    line.desc.hdr.dw2 = 32'hFEE0_0000 + 32'(4 * (number % 16));
    line.data[4*32+:32] = 32'(number);
    return line;
  endfunction

  // Host writes: B after a random latency, retired one per cycle in B order
  typedef struct {
    longint due;
    int     number;
    logic [5:0] slot;
  } pending_b_t;

  pending_b_t pending_b[$];
  int retire_queue[$];
  logic [5:0] retire_slots[$];

  // Write path: one interrupt write at a time
  bit     wr_busy = 1'b0;
  longint aw_due;
  longint b_due;
  int     wr_number;

  always @(posedge clk) begin
    #1;
    cycle++;
    if (rst_n) begin
      // host write dispatch
      if (host_wr_valid && host_wr.sop) begin
        int number;
        number = int'(host_wr.data[4*32+:32]);
        host_seen.push_back(number);
        // a write without RO never passes an MSI that is not yet issued
        if (!arrivals[number].ro) begin
          for (int m = 0; m < number; m++) begin
            if (arrivals[m].msi) begin
              longint released;
              released = strict ? (b_msi_cycle.exists(m) ? b_msi_cycle[m] : -1)
                                : (aw_cycle.exists(m) ? aw_cycle[m] : -1);
              check(released >= 0 && released < cycle, $sformatf(
                    "write %0d passed MSI %0d before its report", number, m));
            end
          end
        end
        pending_b.push_back('{cycle + $urandom_range(120, 2), number, host_wr_seq[5:0]});
      end

      // B responses and retirement
      for (int i = pending_b.size() - 1; i >= 0; i--) begin
        if (pending_b[i].due <= cycle) begin
          b_cycle[pending_b[i].number] = cycle;
          retire_slots.push_back(pending_b[i].slot);
          pending_b.delete(i);
        end
      end
      retire_valid = retire_slots.size() > 0;
      retire_slot  = retire_valid ? retire_slots.pop_front() : '0;

      // write path
      aw_done = 1'b0;
      b_done  = 1'b0;
      if (wr_busy && aw_due == cycle) begin
        aw_done = 1'b1;
        aw_cycle[wr_number] = cycle;
      end
      if (wr_busy && b_due == cycle) begin
        b_done = 1'b1;
        b_msi_cycle[wr_number] = cycle;
        wr_busy = 1'b0;
      end
      wr_ready = !wr_busy && ($urandom_range(3) != 0);
      if (wr_valid && wr_ready) begin
        int number;
        number = int'(wr.data);
        msi_seen.push_back(number);
        // every earlier host write has its B
        for (int h = 0; h < number; h++) begin
          if (!arrivals[h].msi) begin
            check(b_cycle.exists(h) && b_cycle[h] < cycle, $sformatf(
                  "MSI %0d written before the B of write %0d", number, h));
          end
        end
        wr_busy = 1'b1;
        wr_number = number;
        aw_due = cycle + $urandom_range(20, 1);
        b_due = aw_due + $urandom_range(150, 10);
      end
    end
  end

  // Offer one posted TLP and wait until the ordering stage takes it
  task automatic put(input bit msi, input bit ro);
    int number;
    number = arrivals.size();
    arrivals.push_back('{msi, ro});
    p_line  = make(number, msi, ro);
    p_valid = 1'b1;
    do @(posedge clk); while (!p_ready);
    #2;
    p_valid = 1'b0;
  endtask

  initial begin
    int msis;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #2;

    for (int phase = 0; phase < 2; phase++) begin
      strict = phase[0];
      glb_ctl.strict_order = phase[0];
      for (int n = 0; n < 1500; n++) begin
        put($urandom_range(99) < 15, 1'($urandom_range(99) < 30));
      end
      // wait until every MSI has been written and every B has come
      repeat (20000) @(posedge clk);
      #2;
      msis = 0;
      foreach (arrivals[i]) if (arrivals[i].msi) msis++;
      check(msi_seen.size() == msis, $sformatf("%0d of %0d MSIs written", msi_seen.size(), msis));
      check(host_seen.size() == arrivals.size() - msis, "every host write dispatched");
      check(!wr_busy && pending_b.size() == 0, "nothing outstanding");
      for (int i = 1; i < msi_seen.size(); i++) begin
        check(msi_seen[i] > msi_seen[i-1], "MSIs written in order");
      end
      $display("phase %0d (strict %0d): %0d TLPs, %0d MSIs, %0d errors", phase, strict,
               arrivals.size(), msi_seen.size(), errors);
    end

    $display("%0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "tdy_ord_rx with tdy_msg failed");
    $finish;
  end

endmodule
