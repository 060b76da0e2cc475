// Random self-checking testbench of tdy_ecrc_gen with its own bit-serial CRC-32.
package tb_ecrc_pkg;
  import tdy_pkg::*;

  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned beat_dw = 8;  // DWs of a beat, set by the testbench

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $display("ERROR %0t %s", $time, what);
    end
  endfunction

  // Reference digest: CRC-32 of 04C11DB7h, reflected, preset all ones, over
  // the bytes in wire order (bits 7:0 of each DW first), complemented at the
  // end. Type bit 0 and EP of the header are taken as 1.
  function automatic logic [31:0] ref_digest(input logic [31:0] dws[$]);
    logic [31:0] crc;
    logic [31:0] dw;
    logic [ 7:0] value;
    crc = 32'hFFFF_FFFF;
    foreach (dws[i]) begin
      dw = dws[i];
      if (i == 0) begin
        dw[0]  = 1'b1;
        dw[22] = 1'b1;
      end
      for (int b = 0; b < 4; b++) begin
        value = dw[b*8+:8];
        crc   = crc ^ {24'd0, value};
        for (int k = 0; k < 8; k++) begin
          crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
        end
      end
    end
    return ~crc;
  endfunction

  class tlp_c;
    logic [31:0] dws[$];  // as queued: header, payload, received digest of a peer TLP
    bit peer;
    bit gen;  // digest expected, decided when the first beat is taken
    logic [31:0] out_dws[$];

    function automatic int unsigned beats();
      return (dws.size() + beat_dw - 1) / beat_dw;
    endfunction

    function automatic tdy_tx_beat_t beat(input int unsigned index);
      tdy_tx_beat_t b;
      b        = '0;
      b.sop    = (index == 0);
      b.eop    = (index == beats() - 1);
      b.end_dw = LINK_END_W'(b.eop ? (dws.size() - 1) % beat_dw : beat_dw - 1);
      b.len_dw = b.sop ? 11'(dws.size()) : '0;
      for (int d = 0; d < beat_dw; d++) begin
        if (index * beat_dw + d < dws.size()) b.data[d*32+:32] = dws[index*beat_dw+d];
      end
      return b;
    endfunction

    // Data above the beat width and the end_dw bits above the last DW are
    // filled with noise, which the stage must not read.
    function automatic tdy_tx_beat_t beat_with_noise(input int unsigned index);
      tdy_tx_beat_t b;
      b = beat(index);
      for (int d = beat_dw; d < LINK_DWORDS; d++) b.data[d*32+:32] = $urandom;
      if (beat_dw < LINK_DWORDS) b.end_dw[LINK_END_W-1] = 1'($urandom);
      return b;
    endfunction

    // What must leave the stage, fixed at the accept of the first beat
    function automatic void expect_out(input bit enable);
      gen = enable && !peer && !dws[0][23];
      out_dws = dws;
      if (gen) begin
        out_dws[0][23] = 1'b1;
        out_dws.push_back(ref_digest(out_dws));
      end
    endfunction
  endclass

  // Random TLP: 3 or 4 header DWs, payload biased to short and to sizes that
  // fill the last beat, TD only on peer TLPs that carry their digest.
  function automatic tlp_c random_tlp(input int peer_pct, input int max_payload);
    tlp_c t;
    int unsigned hdr_dws;
    int unsigned payload;
    bit td;
    int unsigned total;
    t = new();
    hdr_dws = ($urandom_range(1) != 0) ? 4 : 3;
    t.peer = ($urandom_range(99) < peer_pct);
    // TD on a TLP of the block's own would be a queueing fault, but the
    // stage must still not add a second digest.
    td = t.peer ? ($urandom_range(1) != 0) : ($urandom_range(99) < 3);
    case ($urandom_range(3))
      0: payload = 0;
      1: payload = $urandom_range(16);
      2: payload = $urandom_range(max_payload);
      default: begin
        // the last beat ends on its last DW
        total = beat_dw * $urandom_range(1, (max_payload + 4) / beat_dw);
        payload = total - hdr_dws - 32'(td);
      end
    endcase
    if (payload > 1024) payload = 1024;
    for (int i = 0; i < int'(hdr_dws + payload); i++) t.dws.push_back($urandom);
    t.dws[0][23] = td;
    if (td) t.dws.push_back($urandom);
    return t;
  endfunction
endpackage

module tb_ecrc #(
    parameter int unsigned BEAT_W = MAC_W
);
  import tdy_pkg::*;
  import tb_ecrc_pkg::*;

  localparam int unsigned BEAT_DWORDS = BEAT_W / 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic         flush;
  logic         enable;
  logic         in_valid;
  tdy_tx_beat_t in_beat;
  logic         in_peer;
  logic         in_ready;
  logic         out_valid;
  tdy_tx_beat_t out_beat;
  logic         out_ready;

  tdy_ecrc_gen #(
      .BEAT_W(BEAT_W)
  ) u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_flush   (flush),
      .i_enable  (enable),
      .i_tx_valid(in_valid),
      .i_tx      (in_beat),
      .i_tx_peer (in_peer),
      .o_tx_ready(in_ready),
      .o_tx_valid(out_valid),
      .o_tx      (out_beat),
      .i_tx_ready(out_ready)
  );

  tb_watchdog u_watchdog (.clk(clk));

  // TEST CONTROLS
  int ready_pct = 100;
  int gap_pct = 0;
  int enable_flip_pct = 0;
  int flush_pct = 0;  // per mille of cycles
  int peer_pct = 0;
  int max_payload = 128;
  bit fixed_enable = 1'b1;

  // DRIVER
  // Beats of one TLP follow each other without a gap, as tdy_ord_tx sends
  // them, and a beat is held until it is taken.
  tlp_c stimulus[$];
  tlp_c expected[$];
  tlp_c current;
  int unsigned beat_index;
  longint unsigned sent_tlps = 0;
  longint unsigned flushes = 0;

  task automatic drive_next();
    if (current == null && stimulus.size() != 0 && $urandom_range(99) >= gap_pct) begin
      current = stimulus.pop_front();
      beat_index = 0;
    end
    if (current != null) begin
      in_valid <= 1'b1;
      in_beat  <= current.beat_with_noise(beat_index);
      in_peer  <= current.peer;
    end else begin
      tdy_tx_beat_t junk;
      junk = '0;
      junk.sop = 1'($urandom);
      junk.eop = 1'($urandom);
      junk.end_dw = LINK_END_W'($urandom);
      for (int d = 0; d < LINK_DWORDS; d++) junk.data[d*32+:32] = $urandom;
      in_valid <= 1'b0;
      in_beat  <= junk;
      in_peer  <= 1'($urandom);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      current = null;
      in_valid <= 1'b0;
    end else begin
      if (flush) begin
        current = null;
      end else if (in_valid && in_ready) begin
        if (beat_index == 0) begin
          current.expect_out(enable);
          expected.push_back(current);
        end
        beat_index++;
        if (beat_index == current.beats()) begin
          current = null;
          sent_tlps++;
        end
      end
      drive_next();
    end
  end

  // CONTROLS DRIVEN EACH CYCLE
  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < ready_pct);
    if (enable_flip_pct != 0) begin
      if ($urandom_range(99) < enable_flip_pct) enable <= !enable;
    end else begin
      enable <= fixed_enable;
    end
    flush <= rst_n && ($urandom_range(999) < flush_pct);
  end

  // MONITOR
  logic [31:0] got[$];
  bit in_tlp = 1'b0;
  int unsigned got_len;
  longint unsigned done_tlps = 0;
  longint unsigned digests = 0;
  longint unsigned full_end = 0;
  longint unsigned end_seen[BEAT_DWORDS];  // digests by the end DW of the TLP before it
  longint unsigned out_beats = 0;
  longint unsigned cycle = 0;
  longint unsigned first_cycle;
  longint unsigned last_cycle;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n || flush) begin
      in_tlp = 1'b0;
      got.delete();
      expected.delete();
    end else begin
      check(!(in_tlp && !out_valid), "gap inside an output TLP");
      if (out_valid) begin
        check((out_beat.data >> BEAT_W) == '0, "data above the beat width");
        check(32'(out_beat.end_dw) < BEAT_DWORDS, "end_dw beyond the beat");
      end
      if (out_valid && out_ready) begin
        out_beats++;
        if (out_beats == 1) first_cycle = cycle;
        last_cycle = cycle;
        check(out_beat.sop == !in_tlp, $sformatf("framing: sop %0d inside TLP %0d", out_beat.sop,
                                                 in_tlp));
        if (out_beat.sop) begin
          got.delete();
          got_len = 32'(out_beat.len_dw);
        end
        check(out_beat.eop || 32'(out_beat.end_dw) == BEAT_DWORDS - 1,
              "end_dw not the last DW before the end beat");
        for (int d = 0; d < BEAT_DWORDS; d++) begin
          if (!out_beat.eop || d <= int'(out_beat.end_dw)) begin
            got.push_back(out_beat.data[d*32+:32]);
          end else begin
            check(out_beat.data[d*32+:32] == '0, "DW after end_dw not zero");
          end
        end
        in_tlp = !out_beat.eop;
        if (out_beat.eop) begin
          if (expected.size() == 0) begin
            check(1'b0, "TLP out with none expected");
          end else begin
            tlp_c t;
            t = expected.pop_front();
            check(got.size() == t.out_dws.size(), $sformatf(
                  "TLP %0d: %0d DWs, expected %0d (gen %0d peer %0d)", done_tlps, got.size(),
                  t.out_dws.size(), t.gen, t.peer));
            check(got_len == t.out_dws.size(), $sformatf(
                  "TLP %0d: len_dw %0d, expected %0d", done_tlps, got_len, t.out_dws.size()));
            for (int i = 0; i < got.size() && i < t.out_dws.size(); i++) begin
              check(got[i] == t.out_dws[i], $sformatf(
                    "TLP %0d DW %0d of %0d: %h, expected %h (gen %0d)", done_tlps, i,
                    t.out_dws.size(), got[i], t.out_dws[i], t.gen));
            end
            if (t.gen) begin
              digests++;
              end_seen[(t.dws.size()-1)%BEAT_DWORDS]++;
            end
            if (t.gen && t.dws.size() % BEAT_DWORDS == 0) full_end++;
          end
          done_tlps++;
        end
      end
    end
  end

  // PHASES
  task automatic run_phase(input string name, input int count);
    longint unsigned start_done;
    start_done = done_tlps;
    for (int i = 0; i < count; i++) stimulus.push_back(random_tlp(peer_pct, max_payload));
    while (stimulus.size() != 0 || current != null || expected.size() != 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    check(expected.size() == 0, $sformatf("%s: %0d TLPs never left", name, expected.size()));
    $display("%s: %0d TLPs checked, %0d with a digest, %0d with a digest beat", name,
             done_tlps - start_done, digests, full_end);
  endtask

  // Back-to-back TLPs with the output always ready: the output must be busy
  // every cycle from the first beat to the last.
  task automatic run_rate(input string name, input int count, input bit gen_on);
    longint unsigned beats_in;
    longint unsigned beats_out;
    int unsigned wire_dws;
    tlp_c t;
    ready_pct = 100;
    gap_pct = 0;
    peer_pct = 0;
    enable_flip_pct = 0;
    fixed_enable = gen_on;
    repeat (5) @(posedge clk);
    out_beats = 0;
    beats_in  = 0;
    beats_out = 0;
    for (int i = 0; i < count; i++) begin
      t = random_tlp(0, max_payload);
      beats_in += 64'(t.beats());
      wire_dws = t.dws.size() + ((gen_on && !t.dws[0][23]) ? 1 : 0);
      wire_dws = (wire_dws + BEAT_DWORDS - 1) / BEAT_DWORDS;
      beats_out += 64'(wire_dws);
      stimulus.push_back(t);
    end
    while (stimulus.size() != 0 || current != null || expected.size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    check(out_beats == beats_out, $sformatf("%s: %0d beats out, expected %0d", name, out_beats,
                                            beats_out));
    check(last_cycle - first_cycle + 1 == beats_out, $sformatf(
          "%s: %0d beats took %0d cycles", name, beats_out, last_cycle - first_cycle + 1));
    $display("%s: %0d TLPs, %0d beats in, %0d beats out in %0d cycles", name, count, beats_in,
             out_beats, last_cycle - first_cycle + 1);
  endtask

  initial begin
    beat_dw = BEAT_DWORDS;
    foreach (end_seen[d]) end_seen[d] = 0;
    in_valid = 1'b0;
    enable = 1'b0;
    flush = 1'b0;
    out_ready = 1'b0;
    repeat (4) @(posedge clk);
    check(!in_ready && !out_valid, "ready or valid in reset");
    rst_n <= 1'b1;

    // generation on, random backpressure and gaps
    ready_pct = 70;
    gap_pct = 30;
    fixed_enable = 1'b1;
    run_phase("gen_on", 1500);

    // generation off: every TLP unchanged
    fixed_enable = 1'b0;
    run_phase("gen_off", 500);

    // peer TLPs among generated ones, enable toggled at any cycle
    peer_pct = 30;
    enable_flip_pct = 3;
    ready_pct = 50;
    gap_pct = 20;
    run_phase("peer_mix", 1500);

    // short TLPs back to back with a slow output
    max_payload = 12;
    ready_pct = 30;
    gap_pct = 0;
    run_phase("short_slow", 1000);
    max_payload = 128;

    // output toggling fast, no gaps at the input
    ready_pct = 90;
    enable_flip_pct = 0;
    fixed_enable = 1'b1;
    peer_pct = 10;
    run_phase("ready_toggle", 1000);

    // flushes in mid-traffic
    flush_pct = 5;
    ready_pct = 60;
    gap_pct = 10;
    run_phase("flush", 1500);
    flush_pct = 0;
    @(posedge clk);
    while (flush) @(posedge clk);
    repeat (20) @(posedge clk);

    // reset in mid-traffic, then traffic again
    for (int i = 0; i < 40; i++) stimulus.push_back(random_tlp(20, 128));
    repeat (60) @(posedge clk);
    rst_n <= 1'b0;
    stimulus.delete();
    repeat (3) @(posedge clk);
    check(!in_ready && !out_valid, "ready or valid in a reset under traffic");
    rst_n <= 1'b1;
    run_phase("after_reset", 300);

    // rates
    run_rate("rate_gen_on", 200, 1'b1);
    run_rate("rate_gen_off", 200, 1'b0);
    max_payload = 12;
    run_rate("rate_short_gen_on", 300, 1'b1);

    check(digests > 1000, "too few TLPs with a digest");
    check(full_end > 100, "too few digests in a beat of their own");
    foreach (end_seen[d]) check(end_seen[d] > 10, $sformatf("too few digests after DW %0d", d));
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_ecrc failed");
    $finish;
  end

endmodule
