// Random and directed testbench of tdy_mac_unpack against a packet model of the x4 transmit unpacker.
module tb_mac_unpack;
  import tdy_pkg::*;

  localparam int RANDOM_PACKETS = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  tdy_link_beat_t in_beat = '0;
  logic in_ready;
  logic out_valid;
  tdy_mac_beat_t out_beat;
  logic mac_ready = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  tb_watchdog #(.LIMIT(2000000)) u_watchdog (.clk(clk));

  tdy_mac_unpack u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_link_up(1'b1),
      .i_valid(in_valid),
      .i_beat (in_beat),
      .o_ready(in_ready),
      .o_valid(out_valid),
      .o_beat (out_beat),
      .i_ready(mac_ready)
  );

  // CHECKS
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("FAIL %s at cycle %0d", what, cycle);
    end
  endfunction

  // MODEL
  tdy_mac_beat_t expect_q[$];
  bit gap_check;  // the link layer offers every beat of a packet at once
  bit out_open;
  bit must_show;  // a beat was taken into an empty unpacker
  bit held;
  tdy_mac_beat_t held_beat;
  longint takes;
  int unsigned gaps_allowed;
  int unsigned singles;
  int unsigned pairs;

  function automatic void model_take(input tdy_link_beat_t beat);
    tdy_mac_beat_t lower;
    tdy_mac_beat_t upper;
    bit one;
    one = (beat.sop && beat.dllp) || (beat.eop && beat.end_dw < 4'd8);
    lower.sop = beat.sop;
    lower.dllp = beat.dllp;
    lower.eop = one && beat.eop;
    lower.err = one && beat.err;
    lower.end_dw = one ? beat.end_dw[2:0] : 3'd7;
    lower.data = beat.data[255:0];
    expect_q.push_back(lower);
    if (!one) begin
      upper.sop = 1'b0;
      upper.dllp = 1'b0;
      upper.eop = beat.eop;
      upper.err = beat.err;
      upper.end_dw = beat.end_dw[2:0];
      upper.data = beat.data[511:256];
      expect_q.push_back(upper);
      pairs++;
    end else begin
      singles++;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (held) begin
        check(out_valid && out_beat == held_beat, "beat changed while the MAC held off");
      end
      if (must_show) begin
        check(out_valid, "beat not on the output one cycle after it was taken");
      end
      if (gap_check && out_open) begin
        check(out_valid, "gap inside a packet");
      end
      if (out_valid && mac_ready) begin
        if (expect_q.size() == 0) begin
          check(1'b0, "MAC beat without a link beat");
        end else begin
          check(out_beat == expect_q[0], $sformatf(
                "MAC beat sop %0d eop %0d end %0d err %0d, expected sop %0d eop %0d end %0d err %0d",
                out_beat.sop,
                out_beat.eop,
                out_beat.end_dw,
                out_beat.err,
                expect_q[0].sop,
                expect_q[0].eop,
                expect_q[0].end_dw,
                expect_q[0].err
                ));
          void'(expect_q.pop_front());
        end
        out_open = (out_beat.sop || out_open) && !out_beat.eop;
      end
      held = out_valid && !mac_ready;
      held_beat = out_beat;
      must_show = 1'b0;
      if (in_valid && in_ready) begin
        must_show = (expect_q.size() == 0);
        model_take(in_beat);
        takes++;
      end
    end else begin
      held = 1'b0;
      must_show = 1'b0;
      out_open = 1'b0;
    end
  end

  // MAC READY
  int ready_pct;

  always @(negedge clk) begin
    mac_ready = ($urandom_range(0, 99) < ready_pct);
  end

  // LINK LAYER
  // A beat is held until the unpacker takes it.
  task automatic offer(input tdy_link_beat_t beat, input int gap_pct);
    while ($urandom_range(
        0, 99
    ) < gap_pct) begin
      @(negedge clk);
      in_valid = 1'b0;
      in_beat  = {16{$urandom()}};
    end
    @(negedge clk);
    in_valid = 1'b1;
    in_beat  = beat;
    while (1) begin
      @(posedge clk);
      if (in_ready) break;
    end
  endtask

  function automatic tdy_link_beat_t random_beat();
    tdy_link_beat_t beat;
    for (int k = 0; k < 16; k++) beat.data[32*k+:32] = $urandom();
    beat.sop = 1'b0;
    beat.eop = 1'b0;
    beat.dllp = 1'b0;
    beat.err = 1'b0;
    beat.end_dw = 4'd15;
    return beat;
  endfunction

  // A TLP of beats link beats, its last DW at last_dw of the end beat.
  // Inside a TLP the next beat follows at once unless gaps are allowed.
  task automatic tlp(input int beats, input int last_dw, input int gap_pct, input int inner_pct);
    tdy_link_beat_t beat;
    for (int b = 0; b < beats; b++) begin
      beat = random_beat();
      beat.sop = (b == 0);
      if (b == beats - 1) begin
        beat.eop = 1'b1;
        beat.err = ($urandom_range(0, 9) == 0);
        beat.end_dw = 4'(last_dw);
        if (last_dw < 8) beat.data[511:256] = '0;
      end
      offer(beat, (b == 0) ? gap_pct : inner_pct);
    end
  endtask

  task automatic dllp(input int gap_pct);
    tdy_link_beat_t beat;
    beat = '0;
    beat.sop = 1'b1;
    beat.eop = 1'b1;
    beat.dllp = 1'b1;
    beat.end_dw = 4'd1;
    beat.data[47:0] = {$urandom(), $urandom()};
    offer(beat, gap_pct);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
    end
  endtask

  task automatic drain();
    int prior;
    prior = ready_pct;
    idle(1);
    ready_pct = 100;
    idle(8);
    check(expect_q.size() == 0, $sformatf("%0d MAC beats never came", expect_q.size()));
    check(!out_valid, "unpacker idle after drain");
    ready_pct = prior;
  endtask

  task automatic random_packets(input int count, input int gap_pct, input int inner_pct);
    int kind;
    for (int n = 0; n < count; n++) begin
      kind = $urandom_range(0, 99);
      if (kind < 25) begin
        dllp(gap_pct);
      end else if (kind < 55) begin
        tlp(1, $urandom_range(4, 15), gap_pct, inner_pct);
      end else begin
        tlp($urandom_range(2, 17), $urandom_range(0, 15), gap_pct, inner_pct);
      end
    end
  endtask

  initial begin
    longint start_cycle;
    longint start_takes;
    takes = 0;
    singles = 0;
    pairs = 0;
    ready_pct = 100;
    gap_check = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    // Directed: every end position, back to back
    for (int beats = 1; beats <= 3; beats++) begin
      for (int last = 0; last < 16; last++) begin
        tlp(beats, last, 0, 0);
      end
    end
    dllp(0);
    dllp(0);
    drain();

    // Full rate: two-half beats back to back with the MAC always ready take
    // one link beat every two cycles.
    @(negedge clk);
    start_cycle = cycle;
    start_takes = takes;
    tlp(400, 15, 0, 0);
    check(2 * (takes - start_takes) >= cycle - start_cycle - 2, $sformatf(
          "%0d link beats in %0d cycles", takes - start_takes, cycle - start_cycle));
    drain();

    // DLLPs and lower-half end beats take one cycle each
    @(negedge clk);
    start_cycle = cycle;
    start_takes = takes;
    for (int n = 0; n < 100; n++) begin
      if (n % 2 == 0) dllp(0);
      else tlp(1, 5, 0, 0);
    end
    check(takes - start_takes >= cycle - start_cycle - 2, $sformatf(
          "%0d one-half beats in %0d cycles", takes - start_takes, cycle - start_cycle));
    drain();

    // Random phases under the link-layer rule, with any MAC ready
    ready_pct = 100;
    random_packets(RANDOM_PACKETS, 20, 0);
    drain();
    ready_pct = 70;
    random_packets(RANDOM_PACKETS, 20, 0);
    drain();
    ready_pct = 20;
    random_packets(RANDOM_PACKETS / 4, 0, 0);
    drain();

    // Gaps inside packets break the rule, so only the data is checked.
    gap_check = 1'b0;
    ready_pct = 60;
    random_packets(RANDOM_PACKETS, 20, 30);
    drain();

    // Reset with beats held
    gap_check = 1'b1;
    ready_pct = 0;
    @(negedge clk);
    in_valid = 1'b1;
    in_beat = random_beat();
    in_beat.sop = 1'b1;
    repeat (6) @(negedge clk);
    in_valid = 1'b0;
    rst_n = 1'b0;
    expect_q.delete();
    @(negedge clk);
    rst_n = 1'b1;
    ready_pct = 100;
    tlp(2, 9, 0, 0);
    drain();

    check(singles > 10000 && pairs > 10000, $sformatf(
          "coverage: %0d one-half beats, %0d two-half beats", singles, pairs));
    $display("unpack: %0d link beats, %0d one-half, %0d two-half", takes, singles, pairs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unpack tests failed");
    $finish;
  end

endmodule
