// Testbench of tdy_crc32 and of the digest of tdy_ecrc_gen against a bit-serial CRC-32.
package tb_crc_unit_pkg;
  import tdy_pkg::*;

  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("FAIL %0t %s", $time, what);
    end
  endfunction

  // REFERENCE CRC
  // Reflected shift register of 04C11DB7h: each byte enters from bit 0 up, so
  // the register shifts right and folds in EDB88320h.
  function automatic logic [31:0] crc_byte(input logic [31:0] state, input logic [7:0] value);
    logic [31:0] crc;
    crc = state ^ {24'd0, value};
    for (int k = 0; k < 8; k++) begin
      crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return crc;
  endfunction

  function automatic logic [31:0] crc_dword(input logic [31:0] state, input logic [31:0] dword);
    logic [31:0] crc;
    crc = state;
    for (int b = 0; b < 4; b++) crc = crc_byte(crc, dword[b*8+:8]);
    return crc;
  endfunction

  // zlib.crc32 form: the value sent, least significant byte first
  function automatic logic [31:0] crc_send(input logic [31:0] dwords[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (dwords[i]) crc = crc_dword(crc, dwords[i]);
    return ~crc;
  endfunction

  // Length of a test packet: short ones, ones around a beat boundary, any
  function automatic int unsigned random_length(input int unsigned max_dwords,
                                                input int unsigned beat_dwords);
    int unsigned length;
    case ($urandom_range(
        3
    ))
      0: length = $urandom_range(1, 3 * beat_dwords);
      1: length = beat_dwords * $urandom_range(1, max_dwords / beat_dwords) - 1 + $urandom_range(2);
      default: length = $urandom_range(1, max_dwords);
    endcase
    if (length < 1) length = 1;
    if (length > max_dwords) length = max_dwords;
    return length;
  endfunction
endpackage

// One tdy_crc32 instance with its own stimulus and its own check
module tb_crc_engine
  import tb_crc_unit_pkg::*;
#(
    parameter int unsigned DWORDS = 8,
    parameter int unsigned SKIP_BYTES = 0,
    parameter int unsigned STAGES = 2,  // cycles from a beat to its remainder on o_state
    parameter int unsigned MAX_DWORDS = 1032,  // 4 KB payload, 4 DW header, digest, token, LCRC
    parameter int unsigned SEED = 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done
);

  localparam int unsigned BEAT_W = DWORDS * 32;
  localparam int unsigned COUNT_W = $clog2(DWORDS + 1);

  typedef struct {
    bit                 valid;
    bit                 start;
    logic [BEAT_W-1:0]  data;
    logic [COUNT_W-1:0] dwords;
    logic [31:0]        remainder;  // reference register after the beat
    int unsigned        packet;
    int unsigned        length;
  } item_t;

  logic               valid;
  logic               start;
  logic [ BEAT_W-1:0] data;
  logic [COUNT_W-1:0] dwords;
  logic [       31:0] state;

`ifdef TB_CRC_STAGES
  tdy_crc32 #(
      .DWORDS    (DWORDS),
      .SKIP_BYTES(SKIP_BYTES),
      .STAGES    (STAGES)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid),
      .i_start (start),
      .i_data  (data),
      .i_dwords(dwords),
      .o_state (state)
  );
`else
  tdy_crc32 #(
      .DWORDS    (DWORDS),
      .SKIP_BYTES(SKIP_BYTES)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid),
      .i_start (start),
      .i_data  (data),
      .i_dwords(dwords),
      .o_state (state)
  );
`endif

  // STIMULUS BUILDING
  item_t       stimulus      [     $];
  int unsigned packets = 0;
  int unsigned residues = 0;
  int unsigned inverted = 0;
  int unsigned end_slots     [DWORDS];
  int          idle_pct = 0;
  int          empty_pct = 0;

  function automatic logic [BEAT_W-1:0] random_beat();
    logic [BEAT_W-1:0] beat;
    for (int d = 0; d < int'(DWORDS); d++) beat[d*32+:32] = $urandom;
    return beat;
  endfunction

  function automatic void push_idle();
    item_t idle;
    idle = '{
        valid: 1'b0,
        start: 1'($urandom),
        data: random_beat(),
        dwords: COUNT_W'($urandom_range(DWORDS)),
        remainder: '0,
        packet: 0,
        length: 0
    };
    stimulus.push_back(idle);
  endfunction

  // A packet of LENGTH DWs. From two DWs on, the last DW is the LCRC the
  // reference gives over the rest (inverted on some packets), so the end
  // remainder is also the residue of a good or a nullified TLP.
  function automatic void push_packet(input int unsigned length);
    logic        [31:0] dws    [$];
    logic        [31:0] crc;
    logic        [31:0] covered[$];
    bit                 flip;
    int unsigned        sent;
    item_t              beat;
    int unsigned        take;

    for (int i = 0; i < int'(length); i++) dws.push_back($urandom);
    flip = ($urandom_range(7) == 0);
    if (length >= 2) begin
      crc = 32'hFFFF_FFFF;
      for (int i = 0; i < int'(length) - 1; i++) begin
        for (int b = 0; b < 4; b++) begin
          if (i * 4 + b >= int'(SKIP_BYTES)) crc = crc_byte(crc, dws[i][b*8+:8]);
        end
      end
      dws[length-1] = flip ? crc : ~crc;
    end

    crc  = 32'hFFFF_FFFF;
    sent = 0;
    while (sent < length) begin
      beat.data  = random_beat();
      beat.start = (sent == 0);
      // An empty beat inside a packet must leave the remainder alone
      if (sent != 0 && $urandom_range(99) < empty_pct) begin
        beat.valid = 1'b1;
        beat.start = 1'b0;
        beat.dwords = '0;
        beat.remainder = crc;
        beat.packet = packets;
        beat.length = length;
        stimulus.push_back(beat);
      end
      take = length - sent;
      if (take > DWORDS) take = DWORDS;
      for (int d = 0; d < int'(take); d++) begin
        beat.data[d*32+:32] = dws[sent+d];
        for (int b = 0; b < 4; b++) begin
          if (sent != 0 || d * 4 + b >= int'(SKIP_BYTES)) crc = crc_byte(crc, dws[sent+d][b*8+:8]);
        end
      end
      beat.valid = 1'b1;
      beat.dwords = COUNT_W'(take);
      beat.remainder = crc;
      beat.packet = packets;
      beat.length = length;
      stimulus.push_back(beat);
      sent += take;
      if (sent < length) begin
        while ($urandom_range(99) < idle_pct) push_idle();
      end
    end
    end_slots[(length-1)%DWORDS]++;

    if (length >= 2) begin
      check(crc == (flip ? 32'h0000_0000 : 32'hDEBB_20E3), $sformatf(
            "reference residue %h of a %0d DW packet", crc, length));
      residues++;
      if (flip) inverted++;
    end
    packets++;
    while ($urandom_range(99) < idle_pct) push_idle();
  endfunction

  // DRIVE AND CHECK
  // hist[0] is the beat the engine samples at this edge, and o_state now
  // shows the remainder after hist[STAGES].
  item_t applied;
  item_t hist[$];
  int unsigned compared = 0;

  initial begin
    applied.valid = 1'b0;
    valid = 1'b0;
    start = 1'b0;
    data = '0;
    dwords = '0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist.delete();
      applied.valid = 1'b0;
      valid <= 1'b0;
    end else begin
      hist.push_front(applied);
      if (hist.size() > STAGES) begin
        item_t seen;
        seen = hist[STAGES];
        if (seen.valid) begin
          compared++;
          check(state == seen.remainder, $sformatf(
                "DWORDS %0d SKIP %0d: packet %0d (%0d DWs), beat of %0d DWs%s: o_state %h, expected %h",
                DWORDS,
                SKIP_BYTES,
                seen.packet,
                seen.length,
                seen.dwords,
                seen.start ? " start" : "",
                state,
                seen.remainder
                ));
        end
        hist.pop_back();
      end
      if (stimulus.size() != 0) begin
        applied = stimulus.pop_front();
      end else begin
        applied.valid = 1'b0;
      end
      valid  <= applied.valid;
      start  <= applied.start;
      data   <= applied.data;
      dwords <= applied.dwords;
    end
  end

  // PASSES
  task automatic drain();
    while (stimulus.size() != 0) @(posedge i_clk);
    repeat (STAGES + 3) @(posedge i_clk);
  endtask

  initial begin
    int unsigned order[$];
    begin
      int unsigned run_seed;
      if (!$value$plusargs("seed=%d", run_seed)) run_seed = 0;
      void'($urandom(SEED + 1000 * run_seed));
    end
    o_done = 1'b0;
    foreach (end_slots[i]) end_slots[i] = 0;
    @(posedge i_clk);
    while (!i_rst_n) @(posedge i_clk);

    // every length back to back, each start right after an end beat
    idle_pct  = 0;
    empty_pct = 0;
    for (int unsigned length = 1; length <= MAX_DWORDS; length++) push_packet(length);
    drain();

    // every length in random order with idle cycles and empty beats
    idle_pct  = 30;
    empty_pct = 5;
    for (int unsigned length = 1; length <= MAX_DWORDS; length++) order.push_back(length);
    order.shuffle();
    foreach (order[i]) push_packet(order[i]);
    drain();

    // random lengths, sparse idles, mostly short packets
    idle_pct  = 10;
    empty_pct = 2;
    for (int i = 0; i < 1500; i++) push_packet(random_length(MAX_DWORDS, DWORDS));
    drain();

    foreach (end_slots[i]) begin
      check(end_slots[i] >= 2 * (MAX_DWORDS / DWORDS), $sformatf(
            "DWORDS %0d: only %0d packets end in DW %0d", DWORDS, end_slots[i], i));
    end
    check(inverted > 100, "too few packets with an inverted LCRC");
    $display(
        "DWORDS %0d SKIP_BYTES %0d: %0d packets of 1 to %0d DWs, %0d remainders compared, %0d residues",
        DWORDS, SKIP_BYTES, packets, MAX_DWORDS, compared, residues);
    o_done = 1'b1;
  end

endmodule

// Digest of tdy_ecrc_gen: CRC-32 over the TLP as sent with TD set, with Type
// bit 0 (DW0 bit 0) and EP (DW0 bit 22) taken as 1.
module tb_crc_ecrc
  import tdy_pkg::*;
  import tb_crc_unit_pkg::*;
#(
    parameter int unsigned BEAT_W = MAC_W,
    parameter int unsigned SEED   = 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done
);

  localparam int unsigned DWORDS = BEAT_W / 32;

  logic         enable;
  logic         in_valid;
  tdy_tx_beat_t in_beat;
  logic         in_ready;
  logic         out_valid;
  tdy_tx_beat_t out_beat;
  logic         out_ready;

`ifdef TB_ECRC_BEAT_W
  tdy_ecrc_gen #(
      .BEAT_W(BEAT_W)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (1'b0),
      .i_enable  (enable),
      .i_tx_valid(in_valid),
      .i_tx      (in_beat),
      .i_tx_peer (1'b0),
      .o_tx_ready(in_ready),
      .o_tx_valid(out_valid),
      .o_tx      (out_beat),
      .i_tx_ready(out_ready)
  );
`else
  tdy_ecrc_gen u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (1'b0),
      .i_enable  (enable),
      .i_tx_valid(in_valid),
      .i_tx      (in_beat),
      .i_tx_peer (1'b0),
      .o_tx_ready(in_ready),
      .o_tx_valid(out_valid),
      .o_tx      (out_beat),
      .i_tx_ready(out_ready)
  );
`endif

  typedef struct {
    logic [31:0] dws[$];
    bit          gen;
  } tlp_t;

  tlp_t        stimulus                                                [$];
  tlp_t        expected                                                [$];
  tlp_t        current;
  bit          busy = 1'b0;
  int unsigned beat_index;
  int unsigned forced_type = 0;  // digests where Type bit 0 was forced
  int unsigned forced_ep = 0;  // digests where EP was forced
  int unsigned digests = 0;

  // 3 or 4 DW header, TD clear, Type bit 0 and EP random, up to 1024 DWs of payload
  function automatic tlp_t random_tlp();
    tlp_t t;
    int unsigned header;
    int unsigned payload;
    logic [31:0] dw0;
    header = ($urandom_range(1) != 0) ? 4 : 3;
    case ($urandom_range(
        3
    ))
      0: payload = 0;
      1: payload = $urandom_range(1, 2 * DWORDS);
      2: payload = DWORDS * $urandom_range(1, 1032 / DWORDS) - header - 1 + $urandom_range(2);
      default: payload = $urandom_range(1, 1024);
    endcase
    if (payload > 1024) payload = 1024;
    dw0 = $urandom;
    dw0[7:5] = {payload != 0, 1'b0, header == 4};
    dw0[4:1] = 4'b0000;  // memory request, Type bit 0 random
    dw0[23] = 1'b0;
    dw0[17:16] = 2'(payload >> 8);
    dw0[31:24] = 8'(payload);
    t.dws.push_back(dw0);
    for (int i = 1; i < int'(header + payload); i++) t.dws.push_back($urandom);
    t.gen = 1'b0;
    return t;
  endfunction

  function automatic tdy_tx_beat_t beat_of(input tlp_t t, input int unsigned index);
    tdy_tx_beat_t beat;
    int unsigned  beats;
    beats = (t.dws.size() + DWORDS - 1) / DWORDS;
    beat = '0;
    beat.sop = (index == 0);
    beat.eop = (index == beats - 1);
    beat.end_dw = beat.eop ? LINK_END_W'((t.dws.size() - 1) % DWORDS) : LINK_END_W'(DWORDS - 1);
    beat.len_dw = beat.sop ? 11'(t.dws.size()) : '0;
    for (int d = 0; d < int'(DWORDS); d++) begin
      if (index * DWORDS + d < t.dws.size()) beat.data[d*32+:32] = t.dws[index*DWORDS+d];
    end
    return beat;
  endfunction

  // Expected output, fixed when the first beat is taken
  function automatic tlp_t expect_out(input tlp_t t, input bit gen);
    tlp_t out;
    logic [31:0] variant[$];
    out.dws = t.dws;
    out.gen = gen;
    if (gen) begin
      out.dws[0][23] = 1'b1;
      variant = out.dws;
      variant[0][0] = 1'b1;
      variant[0][22] = 1'b1;
      out.dws.push_back(crc_send(variant));
      if (!t.dws[0][0]) forced_type++;
      if (!t.dws[0][22]) forced_ep++;
      digests++;
    end
    return out;
  endfunction

  // DRIVER
  // Beats of a TLP follow without a gap, as tdy_ord_tx sends them.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy = 1'b0;
      in_valid <= 1'b0;
      in_beat  <= '0;
      enable   <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        if (beat_index == 0) expected.push_back(expect_out(current, enable));
        beat_index++;
        if (beat_index == (current.dws.size() + DWORDS - 1) / DWORDS) busy = 1'b0;
      end
      if (!busy && stimulus.size() != 0 && $urandom_range(3) != 0) begin
        current = stimulus.pop_front();
        busy = 1'b1;
        beat_index = 0;
        enable <= ($urandom_range(7) != 0);
      end
      in_valid <= busy;
      if (busy) in_beat <= beat_of(current, beat_index);
    end
  end

  always @(posedge i_clk) out_ready <= ($urandom_range(99) < 75);

  // MONITOR
  logic        [31:0] got           [$];
  bit                 in_tlp = 1'b0;
  int unsigned        got_len;
  int unsigned        done_tlps = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && out_valid && out_ready) begin
      check(out_beat.sop == !in_tlp, $sformatf(
            "ECRC %0d: sop %0d inside a TLP %0d", BEAT_W, out_beat.sop, in_tlp));
      if (out_beat.sop) begin
        got.delete();
        got_len = 32'(out_beat.len_dw);
      end
      for (int d = 0; d < int'(DWORDS); d++) begin
        if (!out_beat.eop || d <= int'(out_beat.end_dw)) got.push_back(out_beat.data[d*32+:32]);
      end
`ifdef TB_ECRC_BEAT_W
      check(out_beat.data[LINK_W-1:BEAT_W] == '0 || BEAT_W == LINK_W, $sformatf(
            "ECRC %0d: data above the beat width not zero", BEAT_W));
`endif
      in_tlp = !out_beat.eop;
      if (out_beat.eop) begin
        if (expected.size() == 0) begin
          check(1'b0, $sformatf("ECRC %0d: TLP out with none expected", BEAT_W));
        end else begin
          tlp_t t;
          t = expected.pop_front();
          check(
              got.size() == t.dws.size(), $sformatf(
              "ECRC %0d TLP %0d: %0d DWs, expected %0d", BEAT_W, done_tlps, got.size(), t.dws.size()
              ));
          check(
              got_len == t.dws.size(), $sformatf(
              "ECRC %0d TLP %0d: len_dw %0d, expected %0d", BEAT_W, done_tlps, got_len, t.dws.size()
              ));
          for (int i = 0; i < got.size() && i < t.dws.size(); i++) begin
            check(got[i] == t.dws[i], $sformatf(
                  "ECRC %0d TLP %0d DW %0d of %0d%s: %h, expected %h",
                  BEAT_W,
                  done_tlps,
                  i,
                  t.dws.size(),
                  (t.gen && i == t.dws.size() - 1) ? " (digest)" : "",
                  got[i],
                  t.dws[i]
                  ));
          end
        end
        done_tlps++;
      end
    end
  end

  initial begin
    begin
      int unsigned run_seed;
      if (!$value$plusargs("seed=%d", run_seed)) run_seed = 0;
      void'($urandom(SEED + 1000 * run_seed));
    end
    o_done = 1'b0;
    @(posedge i_clk);
    while (!i_rst_n) @(posedge i_clk);
    for (int i = 0; i < 1500; i++) stimulus.push_back(random_tlp());
    while (stimulus.size() != 0 || busy || expected.size() != 0) @(posedge i_clk);
    repeat (10) @(posedge i_clk);
    check(done_tlps == 1500, $sformatf("ECRC %0d: %0d of 1500 TLPs left", BEAT_W, done_tlps));
    check(forced_type > 200 && forced_ep > 200, $sformatf(
          "ECRC %0d: too few digests with a forced bit (%0d Type, %0d EP)",
          BEAT_W,
          forced_type,
          forced_ep
          ));
    $display(
        "ECRC BEAT_W %0d: %0d TLPs, %0d digests, %0d with Type bit 0 forced, %0d with EP forced",
        BEAT_W, done_tlps, digests, forced_type, forced_ep);
    o_done = 1'b1;
  end

endmodule

module tb_crc_unit;
  import tb_crc_unit_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  localparam int unsigned STAGES = 2;
  localparam int unsigned ENGINES = 4;

`ifdef TB_ECRC_BEAT_W
  localparam int unsigned ECRC_RUNS = 2;
`else
  localparam int unsigned ECRC_RUNS = 1;
`endif

  logic [  ENGINES-1:0] engine_done;
  logic [ECRC_RUNS-1:0] ecrc_done;

  // LCRC engines skip the first two token bytes, ECRC engines nothing
  tb_crc_engine #(
      .DWORDS(8),
      .SKIP_BYTES(2),
      .STAGES(STAGES),
      .SEED(11)
  ) u_lcrc_256 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_done (engine_done[0])
  );

  tb_crc_engine #(
      .DWORDS(16),
      .SKIP_BYTES(2),
      .STAGES(STAGES),
      .SEED(12)
  ) u_lcrc_512 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_done (engine_done[1])
  );

  tb_crc_engine #(
      .DWORDS(8),
      .SKIP_BYTES(0),
      .STAGES(STAGES),
      .SEED(13)
  ) u_ecrc_256 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_done (engine_done[2])
  );

  tb_crc_engine #(
      .DWORDS(16),
      .SKIP_BYTES(0),
      .STAGES(STAGES),
      .SEED(14)
  ) u_ecrc_512 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_done (engine_done[3])
  );

  tb_crc_ecrc #(
      .BEAT_W(256),
      .SEED  (21)
  ) u_gen_256 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_done (ecrc_done[0])
  );

`ifdef TB_ECRC_BEAT_W
  tb_crc_ecrc #(
      .BEAT_W(512),
      .SEED  (22)
  ) u_gen_512 (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_done (ecrc_done[1])
  );
`endif

  tb_watchdog u_watchdog (.clk(clk));

  initial begin
    logic [31:0] text[$];
    // "123456789" as DWs, first byte in bits 7:0, then the last byte alone
    check(crc_byte(crc_dword(crc_dword(32'hFFFF_FFFF, 32'h3433_3231), 32'h3837_3635), 8'h39
          ) == ~32'hCBF4_3926, "reference CRC-32 of 123456789 is not CBF43926h");
    text = '{32'h3433_3231, 32'h3837_3635};
    check(crc_send(text) == 32'h9AE0_DAAF, "reference CRC-32 of 12345678 is not 9AE0DAAFh");

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (engine_done != '1 || ecrc_done != '1) @(posedge clk);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_crc_unit failed");
    $finish;
  end

endmodule
