// Self-checking testbench of tdy_axi_out_rr against a round-robin reference.
module tb_axi_out_rr;

  localparam int CYCLES = 200000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  tb_watchdog u_watchdog (.clk(clk));

  // DUTS
  // One width that fills its index and one that does not
  logic [31:0] req_32;
  logic        take_32;
  logic        valid_32;
  logic [ 4:0] index_32;
  logic [ 5:0] req_6;
  logic        take_6;
  logic        valid_6;
  logic [ 2:0] index_6;
  logic        rst_n;

  tdy_axi_out_rr #(
      .N(32)
  ) u_rr_32 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (req_32),
      .i_take (take_32),
      .o_valid(valid_32),
      .o_index(index_32)
  );

  tdy_axi_out_rr #(
      .N(6)
  ) u_rr_6 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_req  (req_6),
      .i_take (take_6),
      .o_valid(valid_6),
      .o_index(index_6)
  );

  // REFERENCE
  // The next pick is the first request after the last taken index, wrapping
  // round, and index 0 first after reset.
  function automatic int expected_pick(input logic [31:0] req, input int n, input int last);
    for (int step = 1; step <= n; step++) begin
      int index;
      index = (last + step) % n;
      if (req[index]) return index;
    end
    return -1;
  endfunction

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

  // STIMULUS AND CHECKS
  int last_32;
  int last_6;
  int wait_32[32];  // picks of others while a request waits
  int density;

  initial begin
    rst_n   = 1'b0;
    req_32  = '0;
    req_6   = '0;
    take_32 = 1'b0;
    take_6  = 1'b0;
    last_32 = 31;
    last_6  = 5;
    foreach (wait_32[i]) wait_32[i] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Dense and sparse phases
      density = ((cycle / 5000) % 2 == 0) ? 80 : 10;
      for (int i = 0; i < 32; i++) req_32[i] = ($urandom % 100) < density;
      for (int i = 0; i < 6; i++) req_6[i] = ($urandom % 100) < density;
      take_32 = ($urandom % 100) < 70;
      take_6  = ($urandom % 100) < 70;
      #1;

      check(valid_32 == (req_32 != '0), "valid of N=32");
      check(valid_6 == (req_6 != '0), "valid of N=6");
      if (req_32 != '0) begin
        check(int'(index_32) == expected_pick(req_32, 32, last_32), "pick of N=32");
      end
      if (req_6 != '0) begin
        check(int'(index_6) == expected_pick({26'd0, req_6}, 6, last_6), "pick of N=6");
      end

      // No request waits through more than 31 picks of others
      if (take_32 && valid_32) begin
        for (int i = 0; i < 32; i++) begin
          if (req_32[i] && i != int'(index_32)) begin
            wait_32[i]++;
            check(wait_32[i] < 32, "request of N=32 starved");
          end else begin
            wait_32[i] = 0;
          end
        end
        last_32 = expected_pick(req_32, 32, last_32);
      end
      if (take_6 && valid_6) last_6 = expected_pick({26'd0, req_6}, 6, last_6);

      // A reset in the middle starts again from index 0
      if (cycle == CYCLES / 2) begin
        @(negedge clk);
        rst_n = 1'b0;
        req_32 = '0;
        req_6 = '0;
        @(negedge clk);
        rst_n = 1'b1;
        last_32 = 31;
        last_6 = 5;
        foreach (wait_32[i]) wait_32[i] = 0;
      end
      @(negedge clk);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "axi_out_rr failed");
    $finish;
  end

endmodule
