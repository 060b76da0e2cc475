// Random self-checking testbench of tdy_tx_merge with three writers, one of them cut by flushes.
module tb_tx_merge;
  import tdy_pkg::*;

  localparam int INPUTS = 3;
  localparam int PEER = 2;
  localparam int CYCLES = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic [INPUTS-1:0] in_valid = '0;
  logic [INPUTS-1:0] dut_valid;
  tdy_tx_line_t [INPUTS-1:0] in_line;
  logic [INPUTS-1:0] in_ready;
  logic out_valid;
  tdy_tx_line_t out_line;
  logic out_ready = 1'b0;

  always #5 clk = ~clk;

  // The writer that may be cut offers nothing during a flush, as tdy_p2p
  // gates its valid with the port state.
  assign dut_valid = in_valid & ~(INPUTS'(flush) << PEER);

  tdy_tx_merge #(
      .INPUTS(INPUTS),
      .CUT   (3'(1) << PEER)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(flush),
      .i_valid(dut_valid),
      .i_line (in_line),
      .o_ready(in_ready),
      .o_valid(out_valid),
      .o_line (out_line),
      .i_ready(out_ready)
  );

  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR %0t %s", $time, what);
    end
  endfunction

  // WRITERS
  // A line carries its writer in hdr.dw1 and its number in hdr.dw2. The
  // writer that may be cut drops the rest of its TLP on a flush, as tdy_p2p
  // does, and the others finish theirs.
  int unsigned line_no[INPUTS];
  int unsigned left[INPUTS];  // lines of the current TLP still to send
  bit started[INPUTS];  // a line of the current TLP was taken
  tdy_tx_line_t sent_q[INPUTS][$];  // lines handed to the merge, in order
  int unsigned tlps_out[INPUTS];
  int unsigned cuts = 0;
  int unsigned contended = 0;  // boundaries with every writer waiting
  int unsigned fair_fail = 0;

  function automatic tdy_tx_line_t make_line(input int w, input bit sop, input bit eop);
    tdy_tx_line_t line;
    line = '0;
    line.sop = sop;
    line.eop = eop;
    line.peer = (w == PEER);
    line.hdr.dw1 = 32'(w);
    line.hdr.dw2 = line_no[w];
    line.data = {16{$urandom}};
    line_no[w]++;
    return line;
  endfunction

  bit [INPUTS-1:0] taken;
  int unsigned valid_pct = 60;
  int unsigned ready_pct = 80;
  longint unsigned moved = 0;  // lines passed to the queue

  task automatic record();
    for (int w = 0; w < INPUTS; w++) begin
      taken[w] = dut_valid[w] && in_ready[w];
      if (taken[w]) begin
        sent_q[w].push_back(in_line[w]);
        left[w]--;
        started[w] = (left[w] != 0);
      end
    end
  endtask

  task automatic drive();
    for (int w = 0; w < INPUTS; w++) begin
      if (w == PEER && flush && started[w]) begin
        left[w] = 0;
        started[w] = 1'b0;
        cuts++;
        in_valid[w] <= 1'b0;
      end else if (!in_valid[w] || taken[w]) begin
        if ($urandom_range(99) < valid_pct) begin
          if (left[w] == 0) begin
            left[w] = $urandom_range(4, 1);
            in_line[w] <= make_line(w, 1'b1, left[w] == 1);
          end else begin
            in_line[w] <= make_line(w, 1'b0, left[w] == 1);
          end
          in_valid[w] <= 1'b1;
        end else begin
          in_valid[w] <= 1'b0;
        end
      end
    end
    out_ready <= ($urandom_range(99) < ready_pct);
  endtask

  // MONITOR
  bit in_tlp = 1'b0;
  int owner = 0;
  int last_owner = INPUTS - 1;
  bit expect_close = 1'b0;
  int unsigned closes = 0;

  task automatic monitor();
    // One line per cycle: the line of the writer that may send leaves in
    // every cycle the queue is ready, also at a TLP boundary.
    if (out_ready && !expect_close) begin
      if (in_tlp ? dut_valid[owner] : (dut_valid != '0)) begin
        check(out_valid, $sformatf("line held back, %s", in_tlp ? "inside a TLP" : "at a boundary"));
      end
    end
    if (out_valid && out_ready) moved++;
    if (out_valid && out_ready && expect_close) begin
      // The merge ends a cut TLP with an end line of its own
      tdy_tx_line_t close_line;
      close_line = '0;
      close_line.eop = 1'b1;
      check(out_line == close_line, "cut TLP not ended by a bare end line");
      check(in_ready == '0, "a writer taken with the end line of a cut TLP");
      expect_close = 1'b0;
      closes++;
    end else if (out_valid && out_ready) begin
      int w;
      tdy_tx_line_t expect_line;
      w = int'(out_line.hdr.dw1);
      check(w < INPUTS, "line from no writer");
      if (w >= INPUTS) return;
      check(in_tlp ? (w == owner && !out_line.sop) : out_line.sop, $sformatf(
            "writer %0d line %0d interleaves another TLP", w, out_line.hdr.dw2));
      check(sent_q[w].size() != 0, $sformatf("writer %0d line not sent", w));
      if (sent_q[w].size() != 0) begin
        expect_line = sent_q[w].pop_front();
        check(out_line == expect_line, $sformatf("writer %0d line %0d changed or out of order", w,
                                                 out_line.hdr.dw2));
      end
      if (out_line.sop) begin
        // Round robin: the first writer after the last one that has a
        // first line waiting must win.
        if (&dut_valid) begin
          contended++;
          if (w != (last_owner + 1) % INPUTS) fair_fail++;
        end
        owner = w;
      end
      in_tlp = !out_line.eop;
      if (out_line.eop) begin
        last_owner = w;
        tlps_out[w]++;
      end
    end
    // A cut TLP of the peer writer ends the grant
    if (flush && in_tlp && owner == PEER) begin
      in_tlp = 1'b0;
      last_owner = PEER;
      expect_close = 1'b1;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      record();
      monitor();
      drive();
    end
  end

  initial begin
    for (int w = 0; w < INPUTS; w++) begin
      line_no[w] = 0;
      left[w] = 0;
      started[w] = 1'b0;
      tlps_out[w] = 0;
    end
    in_line = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < CYCLES; n++) begin
      @(posedge clk);
      if (!flush && $urandom_range(499) == 0) flush <= 1'b1;
      else if (flush && $urandom_range(3) == 0) flush <= 1'b0;
    end
    // Drain
    flush <= 1'b0;
    repeat (200) @(posedge clk);
    // Every writer busy and the queue always ready: a line in every cycle
    begin
      longint unsigned moved_before;
      valid_pct = 100;
      ready_pct = 100;
      repeat (10) @(posedge clk);
      moved_before = moved;
      repeat (2000) @(posedge clk);
      $display("rate: %0d lines in 2000 cycles", moved - moved_before);
      check(moved - moved_before == 2000, "merge below one line per cycle");
      valid_pct = 60;
      ready_pct = 80;
      repeat (200) @(posedge clk);
    end
    $display("TLPs out %0d %0d %0d, %0d cuts, %0d ended by the merge, %0d contended boundaries, %0d unfair",
             tlps_out[0], tlps_out[1], tlps_out[2], cuts, closes, contended, fair_fail);
    check(fair_fail == 0, "round robin order broken");
    check(cuts > 50 && contended > 1000, "too few cuts or contended boundaries");
    check(closes > 20 && !expect_close, "too few cut TLPs ended");
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_tx_merge failed");
    $finish;
  end

endmodule
