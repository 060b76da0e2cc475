// Random and directed testbench of tdy_mac_pack against a packet model of the x4 receive packer.
module tb_mac_pack;
  import tdy_pkg::*;

  localparam int RANDOM_PACKETS = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_up = 1'b0;
  logic in_valid = 1'b0;
  tdy_mac_beat_t in_beat = '0;
  logic out_valid;
  tdy_link_beat_t out_beat;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  tb_watchdog #(.LIMIT(2000000)) u_watchdog (.clk(clk));

  tdy_mac_pack u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_link_up(link_up),
      .i_valid  (in_valid),
      .i_beat   (in_beat),
      .o_valid  (out_valid),
      .o_beat   (out_beat)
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
  // Each link beat the packer must send, with the cycle it must appear in:
  // one cycle after the MAC beat that completes it, later only behind another
  // beat of the same cycle, one beat per cycle.
  typedef struct {
    tdy_link_beat_t beat;
    longint         due;
  } expect_t;

  expect_t expect_q[$];
  bit held_valid;
  tdy_mac_beat_t held;
  longint last_due;
  int unsigned cuts_seen;
  int unsigned late_seen;
  int unsigned full_seen;
  int unsigned lower_seen;

  function automatic tdy_link_beat_t alone(input tdy_mac_beat_t beat);
    tdy_link_beat_t link;
    link = '0;
    link.sop = beat.sop;
    link.eop = beat.eop;
    link.dllp = beat.dllp;
    link.err = beat.err;
    link.end_dw = {1'b0, beat.end_dw};
    link.data[255:0] = beat.data;
    return link;
  endfunction

  function automatic void emit(input tdy_link_beat_t beat, input longint now);
    longint due;
    due = (last_due >= now + 1) ? last_due + 1 : now + 1;
    if (due > now + 1) late_seen++;
    last_due = due;
    expect_q.push_back('{beat: beat, due: due});
  endfunction

  // One MAC beat in cycle now, as the model sees it
  function automatic void model_beat(input tdy_mac_beat_t beat, input longint now);
    tdy_link_beat_t link;
    if (held_valid && beat.sop) begin
      emit(alone(held), now);
      held_valid = 1'b0;
      cuts_seen++;
    end
    if (held_valid) begin
      link.sop = held.sop;
      link.dllp = held.dllp;
      link.eop = beat.eop;
      link.err = beat.err;
      link.end_dw = 4'd8 + 4'(beat.end_dw);
      link.data = {beat.data, held.data};
      emit(link, now);
      held_valid = 1'b0;
      full_seen++;
    end else if ((beat.sop && beat.dllp) || beat.eop) begin
      emit(alone(beat), now);
      lower_seen++;
    end else begin
      held = beat;
      held_valid = 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid = 1'b0;
    end else begin
      if (out_valid) begin
        if (expect_q.size() == 0) begin
          check(1'b0, "link beat without a MAC beat");
        end else begin
          check(out_beat == expect_q[0].beat, $sformatf(
                "link beat sop %0d eop %0d end %0d, expected sop %0d eop %0d end %0d",
                out_beat.sop,
                out_beat.eop,
                out_beat.end_dw,
                expect_q[0].beat.sop,
                expect_q[0].beat.eop,
                expect_q[0].beat.end_dw
                ));
          check(cycle == expect_q[0].due, $sformatf(
                "link beat in cycle %0d, due in %0d", cycle, expect_q[0].due));
          void'(expect_q.pop_front());
        end
      end else if (expect_q.size() != 0) begin
        check(expect_q[0].due > cycle, $sformatf("link beat due in %0d missing", expect_q[0].due));
      end
      if (!link_up) begin
        held_valid = 1'b0;
      end else if (in_valid) begin
        model_beat(in_beat, cycle);
      end
    end
  end

  // STIMULUS
  task automatic beat_out(input tdy_mac_beat_t beat, input int gap_pct);
    while ($urandom_range(
        0, 99
    ) < gap_pct) begin
      @(negedge clk);
      in_valid = 1'b0;
      in_beat = {
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      };
    end
    @(negedge clk);
    in_valid = 1'b1;
    in_beat  = beat;
  endtask

  function automatic tdy_mac_beat_t random_beat();
    tdy_mac_beat_t beat;
    beat = {
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    };
    beat.sop = 1'b0;
    beat.eop = 1'b0;
    beat.dllp = 1'b0;
    beat.err = 1'b0;
    return beat;
  endfunction

  // A packet of beats MAC beats; cut leaves out its end beat
  task automatic packet(input int beats, input bit cut, input int gap_pct);
    tdy_mac_beat_t beat;
    for (int b = 0; b < beats; b++) begin
      beat = random_beat();
      beat.sop = (b == 0);
      if (b == beats - 1 && !cut) begin
        beat.eop = 1'b1;
        beat.err = ($urandom_range(0, 9) == 0);
      end else begin
        beat.end_dw = 3'd7;
      end
      beat_out(beat, gap_pct);
    end
  endtask

  task automatic dllp(input int gap_pct);
    tdy_mac_beat_t beat;
    beat = random_beat();
    beat.sop = 1'b1;
    beat.eop = 1'b1;
    beat.dllp = 1'b1;
    beat.end_dw = 3'd1;
    beat.data[255:48] = '0;
    beat_out(beat, gap_pct);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
    end
  endtask

  task automatic drain();
    idle(4);
    check(expect_q.size() == 0, $sformatf("%0d link beats never came", expect_q.size()));
    check(!u_dut.out_valid_r, "packer idle after drain");
  endtask

  task automatic random_packets(input int count, input int gap_pct, input bit cuts,
                                input bit link_drops);
    int kind;
    for (int n = 0; n < count; n++) begin
      kind = $urandom_range(0, 99);
      if (kind < 25) begin
        dllp(gap_pct);
      end else if (cuts && kind < 32) begin
        packet($urandom_range(1, 5), 1'b1, gap_pct);
      end else if (link_drops && kind < 34) begin
        packet($urandom_range(1, 6), 1'b1, gap_pct);
        @(negedge clk);
        in_valid = 1'b0;
        link_up  = 1'b0;
        // A beat while the link is down is dropped.
        if ($urandom_range(0, 1) == 0) begin
          @(negedge clk);
          in_valid = 1'b1;
          in_beat = random_beat();
          in_beat.sop = $urandom_range(0, 1);
          in_beat.eop = $urandom_range(0, 1);
        end
        idle($urandom_range(0, 3));
        link_up = 1'b1;
      end else if (kind < 60) begin
        packet(1, 1'b0, gap_pct);
      end else begin
        packet($urandom_range(2, 34), 1'b0, gap_pct);
      end
    end
  endtask

  initial begin
    last_due = 0;
    repeat (4) @(negedge clk);
    rst_n   = 1'b1;
    link_up = 1'b1;
    idle(2);

    // Directed: every end position in either half, back to back
    for (int beats = 1; beats <= 4; beats++) begin
      for (int last = 0; last < 8; last++) begin
        tdy_mac_beat_t beat;
        for (int b = 0; b < beats; b++) begin
          beat = random_beat();
          beat.sop = (b == 0);
          beat.eop = (b == beats - 1);
          beat.end_dw = (b == beats - 1) ? 3'(last) : 3'd7;
          beat_out(beat, 0);
        end
      end
    end
    drain();

    // Directed: a cut followed by a DLLP, a one-beat TLP and a longer TLP
    packet(1, 1'b1, 0);
    dllp(0);
    packet(3, 1'b1, 0);
    packet(1, 1'b0, 0);
    dllp(0);
    packet(1, 1'b1, 0);
    packet(4, 1'b0, 0);
    drain();
    check(late_seen == 3, $sformatf("%0d beats behind a cut, expected 3", late_seen));

    // Directed: a lower half held across idle cycles, and then the link drops
    packet(1, 1'b1, 0);
    idle(5);
    beat_out(random_beat(), 0);
    packet(3, 1'b1, 0);
    @(negedge clk);
    in_valid = 1'b0;
    link_up  = 1'b0;
    @(negedge clk);
    link_up = 1'b1;
    packet(2, 1'b0, 0);
    drain();

    // Random phases: back to back, with gaps, with cuts and link drops
    random_packets(RANDOM_PACKETS, 0, 1'b0, 1'b0);
    drain();
    random_packets(RANDOM_PACKETS, 30, 1'b0, 1'b0);
    drain();
    random_packets(RANDOM_PACKETS, 10, 1'b1, 1'b1);
    drain();

    // Reset with a half held
    packet(1, 1'b1, 0);
    @(negedge clk);
    in_valid = 1'b0;
    rst_n = 1'b0;
    expect_q.delete();
    @(negedge clk);
    rst_n = 1'b1;
    packet(2, 1'b0, 0);
    drain();

    check(
        cuts_seen > 100 && full_seen > 10000 && lower_seen > 10000, $sformatf(
        "coverage: %0d cuts, %0d full beats, %0d lower-half beats", cuts_seen, full_seen, lower_seen
        ));
    $display("pack: %0d cuts, %0d full beats, %0d lower-half beats, %0d behind a cut", cuts_seen,
             full_seen, lower_seen, late_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pack tests failed");
    $finish;
  end

endmodule
