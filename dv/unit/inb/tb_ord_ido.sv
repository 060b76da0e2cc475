// Directed testbench of the IDO rules of tdy_ord_rx with external retirement.
module tb_ord_ido;
  import tdy_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic p_valid = 1'b0;
  logic np_valid = 1'b0;
  logic cpl_valid = 1'b0;
  tdy_rx_line_t p_line = '0;
  tdy_rx_line_t np_line = '0;
  tdy_rx_line_t cpl_line = '0;
  logic [7:0] np_stamp = '0;
  logic [7:0] cpl_stamp = '0;
  logic p_ready;
  logic np_ready;
  logic cpl_ready;
  logic retire_valid = 1'b0;
  logic [5:0] retire_slot = '0;
  logic [7:0] retire_seq;
  logic host_wr_valid;
  logic host_rd_valid;
  logic cpl_out_valid;

  // verilator lint_off PINCONNECTEMPTY
  tdy_ord_rx #(
      .STAMP_W        (8),
      .HOST_RETIRE_EXT(1'b1),
      .MSI_ISSUE_EXT  (1'b0)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dl_up         (1'b1),
      .i_p_valid       (p_valid),
      .i_p             (p_line),
      .o_p_ready       (p_ready),
      .i_np_valid      (np_valid),
      .i_np            (np_line),
      .i_np_stamp      (np_stamp),
      .o_np_ready      (np_ready),
      .i_cpl_valid     (cpl_valid),
      .i_cpl           (cpl_line),
      .i_cpl_stamp     (cpl_stamp),
      .o_cpl_ready     (cpl_ready),
      .o_host_wr_valid (host_wr_valid),
      .o_host_wr       (),
      .o_host_wr_seq   (),
      .i_host_wr_ready (1'b1),
      .o_msg_valid     (),
      .o_msg           (),
      .o_msg_seq       (),
      .i_msg_ready     (1'b1),
      .o_peer_p_valid  (),
      .o_peer_p        (),
      .o_peer_p_seq    (),
      .i_peer_p_ready  (1'b1),
      .o_host_rd_valid (host_rd_valid),
      .o_host_rd       (),
      .i_host_rd_ready (1'b1),
      .o_peer_np_valid (),
      .o_peer_np       (),
      .i_peer_np_ready (1'b1),
      .o_ur_valid      (),
      .o_ur            (),
      .i_ur_ready      (1'b1),
      .o_cpl_valid     (cpl_out_valid),
      .o_cpl           (),
      .i_cpl_ready     (1'b1),
      .i_p_retire_valid(retire_valid),
      .i_p_retire_slot (retire_slot),
      .i_msi_issued    (1'b0),
      .o_retire_seq    (retire_seq)
  );
  // verilator lint_on PINCONNECTEMPTY

  int passed = 0;
  int failed = 0;
  int errors = 0;
  int reads = 0;
  int cpls = 0;

  always @(posedge clk) begin
    if (rst_n && host_rd_valid) reads++;
    if (rst_n && cpl_out_valid) cpls++;
  end

  // A head leaves the buffer once taken
  bit np_taken = 1'b0;
  bit cpl_taken = 1'b0;
  always @(posedge clk) begin
    if (np_valid && np_ready) np_taken = 1'b1;
    if (cpl_valid && cpl_ready) cpl_taken = 1'b1;
  end
  always @(negedge clk) begin
    if (np_taken) np_valid = 1'b0;
    if (cpl_taken) cpl_valid = 1'b0;
    np_taken  = 1'b0;
    cpl_taken = 1'b0;
  end

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR %0t %s", $time, what);
    end
  endfunction

  function automatic tdy_rx_line_t make(input tdy_fc_type_e fc, input tdy_route_e route,
                                        input bit ido, input logic [15:0] id);
    tdy_rx_line_t line;
    line = '0;
    line.sop = 1'b1;
    line.eop = 1'b1;
    line.desc.fc_type = fc;
    line.desc.route = route;
    line.desc.lines = 8'd1;
    line.desc.hdr.dw0.ido = ido;
    line.desc.hdr.dw1 = {id, 16'h0};
    return line;
  endfunction

  task automatic put_write(input logic [15:0] id);
    @(negedge clk);
    p_line  = make(FC_P, ROUTE_HOST_WRITE, 1'b0, id);
    p_valid = 1'b1;
    do @(posedge clk); while (!p_ready);
    @(negedge clk);
    p_valid = 1'b0;
  endtask

  task automatic retire(input int slot);
    @(negedge clk);
    retire_valid = 1'b1;
    retire_slot  = 6'(slot);
    @(negedge clk);
    retire_valid = 1'b0;
  endtask

  task automatic finish(input string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
    errors = 0;
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Writes 0 and 1 of requester 0100 retire, write 2 of the same requester
    // stays. A read and a completion stamped after write 0 must not wait for
    // write 2, which came after them.
    put_write(16'h0100);
    put_write(16'h0100);
    retire(0);
    retire(1);
    put_write(16'h0100);
    repeat (4) @(negedge clk);
    check(retire_seq == 8'd2, "retirement pointer");
    np_line = make(FC_NP, ROUTE_HOST_READ, 1'b1, 16'h0100);
    np_stamp = 8'd1;
    np_valid = 1'b1;
    cpl_line = make(FC_CPL, ROUTE_CPL, 1'b1, 16'h0100);
    cpl_stamp = 8'd1;
    cpl_valid = 1'b1;
    repeat (8) @(negedge clk);
    check(reads == 1, "IDO read held by a later write of its requester");
    check(cpls == 1, "IDO completion held by a later write of its completer");
    np_valid  = 1'b0;
    cpl_valid = 1'b0;
    finish("ido_stamp_passed");

    // An IDO read stamped after write 2 waits for it, and a read of another
    // requester goes at once.
    np_line = make(FC_NP, ROUTE_HOST_READ, 1'b1, 16'h0100);
    np_stamp = 8'd3;
    np_valid = 1'b1;
    repeat (8) @(negedge clk);
    check(reads == 1, "IDO read passed an earlier write of its requester");
    retire(2);
    repeat (6) @(negedge clk);
    check(reads == 2, "IDO read not released after the write retired");
    np_valid = 1'b0;
    put_write(16'h0100);
    @(negedge clk);
    np_line = make(FC_NP, ROUTE_HOST_READ, 1'b1, 16'h0200);
    np_stamp = 8'd4;
    np_valid = 1'b1;
    repeat (6) @(negedge clk);
    check(reads == 3, "IDO read of another requester held");
    np_valid = 1'b0;
    retire(3);
    finish("ido_same_requester");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "IDO tests failed");
    $finish;
  end

  tb_watchdog #(.LIMIT(100000)) u_watchdog (.clk(clk));

endmodule
