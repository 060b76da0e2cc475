// Random testbench of the receive packer and the transmit unpacker against beat models.
package tb_mac_pack_pkg;
  import tdy_pkg::*;

  localparam int unsigned HALF_DWORDS = MAC_DWORDS;  // DWs in one half of a link beat

  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("FAIL %0t %s", $time, what);
    end
  endfunction

  function automatic logic [MAC_W-1:0] random_half();
    logic [MAC_W-1:0] half;
    for (int d = 0; d < int'(HALF_DWORDS); d++) half[d*32+:32] = $urandom;
    return half;
  endfunction

  // TLP length in DWs, token to LCRC: short ones, ones that end near a half
  // boundary, and any length up to 140
  function automatic int unsigned random_length();
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(1, 20);
      1: return 8 * $urandom_range(1, 17) - 1 + $urandom_range(2);
      default: return $urandom_range(1, 140);
    endcase
  endfunction
endpackage

// RECEIVE PACKER
module tb_mac_pack_packer
  import tdy_pkg::*;
  import tb_mac_pack_pkg::*;
#(
    parameter int unsigned SEED = 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done
);

  logic           link_up;
  logic           in_valid;
  tdy_mac_beat_t  in_beat;
  logic           out_valid;
  tdy_link_beat_t out_beat;

  tdy_mac_pack u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_link_up(link_up),
      .i_valid  (in_valid),
      .i_beat   (in_beat),
      .o_valid  (out_valid),
      .o_beat   (out_beat)
  );

  typedef struct {
    bit            link_up;
    bit            valid;
    tdy_mac_beat_t beat;
    int unsigned   packet;
    int unsigned   index;
  } cycle_t;

  typedef struct {
    tdy_link_beat_t beat;
    bit             lower_only;  // upper half must be zero
    bit             cut;         // held half sent on by a new start
    longint         due;
    bit             reported;
    string          what;
  } out_t;

  cycle_t      stimulus                                                         [          $];
  out_t        expected                                                         [          $];
  string       packet_names                                                     [int unsigned];
  int unsigned packets = 0;

  // STIMULUS CONTROLS
  int          gap_pct = 0;  // idle cycle inside a packet
  int          idle_pct = 0;  // idle cycle between packets
  int          dllp_pct = 30;
  int          cut_pct = 0;
  int          loss_pct = 0;

  // Cases reached
  int unsigned end_seen                                                         [LINK_DWORDS];
  int unsigned cut_multi = 0;  // held half sent on by the start of a longer TLP
  int unsigned cut_single = 0;  // held half sent on by a DLLP or a one-beat TLP
  int unsigned loss_held = 0;
  int unsigned loss_even = 0;
  int unsigned gaps_held = 0;

  function automatic void push_idle(input bit up);
    cycle_t c;
    c.link_up = up;
    // beats that arrive while the link is down are dropped
    c.valid = !up && ($urandom_range(1) == 0);
    c.beat.sop = 1'($urandom);
    c.beat.eop = 1'($urandom);
    c.beat.dllp = 1'($urandom);
    c.beat.err = 1'($urandom);
    c.beat.end_dw = MAC_END_W'($urandom);
    c.beat.data = random_half();
    // such a beat still keeps the framing rules: a DLLP is one beat, err only with eop
    if (c.valid) begin
      c.beat.dllp = c.beat.dllp && c.beat.sop;
      c.beat.eop  = c.beat.eop || c.beat.dllp;
      c.beat.err  = c.beat.err && c.beat.eop && !c.beat.dllp;
      if (c.beat.dllp) c.beat.end_dw = MAC_END_W'(1);
    end
    c.packet = 0;
    c.index  = 0;
    stimulus.push_back(c);
  endfunction

  function automatic void push_dllp();
    cycle_t c;
    c.link_up = 1'b1;
    c.valid = 1'b1;
    c.beat.sop = 1'b1;
    c.beat.eop = 1'b1;
    c.beat.dllp = 1'b1;
    c.beat.err = 1'b0;
    c.beat.end_dw = MAC_END_W'(1);
    c.beat.data = random_half();
    c.packet = packets;
    c.index = 0;
    packet_names[packets] = "DLLP";
    packets++;
    stimulus.push_back(c);
  endfunction

  // A TLP of LENGTH DWs; BEATS below the full count cuts it without an end
  function automatic void push_tlp(input int unsigned length, input int unsigned beats);
    cycle_t c;
    int unsigned full;
    full = (length + HALF_DWORDS - 1) / HALF_DWORDS;
    if (beats == 0 || beats > full) beats = full;
    packet_names[packets] = (beats == full) ? $sformatf("TLP of %0d DWs", length) :
        $sformatf("TLP of %0d DWs cut after %0d beats", length, beats);
    for (int unsigned index = 0; index < beats; index++) begin
      c.link_up = 1'b1;
      c.valid = 1'b1;
      c.beat.sop = (index == 0);
      c.beat.eop = (index == full - 1);
      c.beat.dllp = 1'b0;
      c.beat.err = c.beat.eop && ($urandom_range(9) == 0);
      c.beat.end_dw = c.beat.eop ? MAC_END_W'((length - 1) % HALF_DWORDS) : MAC_END_W'($urandom);
      c.beat.data = random_half();
      c.packet = packets;
      c.index = index;
      stimulus.push_back(c);
      if (index + 1 < beats) begin
        while ($urandom_range(
            99
        ) < gap_pct) begin
          push_idle(1'b1);
          if (index % 2 == 0) gaps_held++;
        end
      end
    end
    packets++;
  endfunction

  function automatic void push_traffic(input int count);
    int unsigned length;
    int unsigned beats;
    int unsigned full;
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(99) < dllp_pct) push_dllp();
      length = random_length();
      full   = (length + HALF_DWORDS - 1) / HALF_DWORDS;
      if (full > 1 && $urandom_range(99) < cut_pct) begin
        beats = $urandom_range(1, full - 1);
        push_tlp(length, beats);
        // the next start finds a held half when an odd number of beats came
        if (beats % 2 == 1) begin
          if ($urandom_range(1) == 0) begin
            push_tlp($urandom_range(HALF_DWORDS + 1, 140), 0);
            cut_multi++;
          end else begin
            if ($urandom_range(1) == 0) push_dllp();
            else push_tlp($urandom_range(1, HALF_DWORDS), 0);
            cut_single++;
          end
        end
      end else if (full > 1 && $urandom_range(99) < loss_pct) begin
        beats = $urandom_range(1, full - 1);
        push_tlp(length, beats);
        if (beats % 2 == 1) loss_held++;
        else loss_even++;
        repeat (2) push_idle(1'b1);
        repeat ($urandom_range(1, 6)) push_idle(1'b0);
        repeat ($urandom_range(0, 2)) push_idle(1'b1);
      end else begin
        push_tlp(length, 0);
      end
      while ($urandom_range(99) < idle_pct) push_idle(1'b1);
    end
  endfunction

  // MODEL
  bit            held;
  tdy_mac_beat_t held_beat;
  int unsigned   held_packet;
  longint        last_due;

  function automatic void emit(input tdy_mac_beat_t lower, input logic [MAC_W-1:0] upper,
                               input bit lower_only, input bit sop, input bit dllp, input bit eop,
                               input bit err, input int unsigned end_dw, input bit cut,
                               input longint cycle, input string what);
    out_t o;
    o.beat.sop = sop;
    o.beat.eop = eop;
    o.beat.dllp = dllp;
    o.beat.err = err;
    o.beat.end_dw = LINK_END_W'(end_dw);
    o.beat.data = {upper, lower.data};
    o.lower_only = lower_only;
    o.cut = cut;
    o.due = (cycle + 1 > last_due + 1) ? cycle + 1 : last_due + 1;
    o.reported = 1'b0;
    o.what = what;
    last_due = o.due;
    expected.push_back(o);
  endfunction

  function automatic void model(input cycle_t c, input longint cycle);
    tdy_mac_beat_t b;
    string name;
    b = c.beat;
    name = $sformatf("packet %0d (%s) beat %0d", c.packet, packet_names[c.packet], c.index);
    if (!c.link_up) begin
      held = 1'b0;
    end else if (c.valid) begin
      if (b.sop && held) begin
        emit(held_beat, '0, 1'b1, held_beat.sop, held_beat.dllp, 1'b0, 1'b0, 0, 1'b1, cycle,
             $sformatf(
             "held half of packet %0d (%s), sent on by the start of %s",
             held_packet,
             packet_names[held_packet],
             name
             ));
        held = 1'b0;
      end
      if (held) begin
        emit(held_beat, b.data, 1'b0, held_beat.sop, held_beat.dllp, b.eop, b.err,
             HALF_DWORDS + 32'(b.end_dw), 1'b0, cycle, $sformatf("%s in the upper half", name));
        held = 1'b0;
      end else if (b.eop || (b.sop && b.dllp)) begin
        emit(b, '0, 1'b1, b.sop, b.dllp, b.eop, b.err, 32'(b.end_dw), 1'b0, cycle, $sformatf(
             "%s alone in the lower half", name));
      end else begin
        held = 1'b1;
        held_beat = b;
        held_packet = c.packet;
      end
    end
  endfunction

  function automatic void compare(input out_t o, input longint cycle);
    string where;
    where = $sformatf("packer cycle %0d, %s:", cycle, o.what);
    check(out_beat.sop == o.beat.sop && out_beat.eop == o.beat.eop && out_beat.dllp == o.beat.dllp,
          $sformatf(
          "%s sop %0d eop %0d dllp %0d, expected %0d %0d %0d",
          where,
          out_beat.sop,
          out_beat.eop,
          out_beat.dllp,
          o.beat.sop,
          o.beat.eop,
          o.beat.dllp
          ));
    if (o.beat.eop) begin
      check(out_beat.end_dw == o.beat.end_dw && out_beat.err == o.beat.err, $sformatf(
            "%s end_dw %0d err %0d, expected %0d %0d",
            where,
            out_beat.end_dw,
            out_beat.err,
            o.beat.end_dw,
            o.beat.err
            ));
      end_seen[o.beat.end_dw]++;
    end
    for (int d = 0; d < int'(LINK_DWORDS); d++) begin
      if (o.lower_only && d >= int'(HALF_DWORDS)) begin
        check(out_beat.data[d*32+:32] == '0, $sformatf(
              "%s DW %0d of the upper half is %h, expected zero", where, d, out_beat.data[d*32+:32]
              ));
      end else if (!o.beat.eop || d <= int'(o.beat.end_dw)) begin
        check(
            out_beat.data[d*32+:32] == o.beat.data[d*32+:32], $sformatf(
            "%s DW %0d is %h, expected %h", where, d, out_beat.data[d*32+:32], o.beat.data[d*32+:32]
            ));
      end
    end
  endfunction

  // DRIVE, MODEL AND CHECK
  // One block in a fixed order: the output of this edge is checked, then the
  // input sampled at this edge enters the model, then the next input is driven.
  cycle_t applied;
  longint cycle = 0;
  int unsigned out_beats = 0;

  initial begin
    applied.link_up = 1'b0;
    applied.valid = 1'b0;
    link_up = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
  end

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      held = 1'b0;
      last_due = 0;
      expected.delete();
      applied.link_up = 1'b0;
      applied.valid   = 1'b0;
      link_up  <= 1'b0;
      in_valid <= 1'b0;
    end else begin
      if (out_valid) begin
        out_beats++;
        if (expected.size() == 0) begin
          check(1'b0, $sformatf(
                "packer cycle %0d: beat out with none expected (sop %0d eop %0d)",
                cycle,
                out_beat.sop,
                out_beat.eop
                ));
        end else begin
          out_t o;
          o = expected.pop_front();
          compare(o, cycle);
          check(cycle == o.due, $sformatf(
                "packer cycle %0d, %s: beat out at cycle %0d, expected %0d",
                cycle,
                o.what,
                cycle,
                o.due
                ));
        end
      end else if (expected.size() != 0 && expected[0].due <= cycle && !expected[0].reported) begin
        check(1'b0, $sformatf(
              "packer cycle %0d, %s: no beat out, expected one", cycle, expected[0].what));
        expected[0].reported = 1'b1;
      end

      model(applied, cycle);

      if (stimulus.size() != 0) begin
        applied = stimulus.pop_front();
      end else begin
        applied.link_up = 1'b1;
        applied.valid   = 1'b0;
      end
      link_up  <= applied.link_up;
      in_valid <= applied.valid;
      in_beat  <= applied.beat;
    end
  end

  // PHASES
  task automatic run_phase(input string name, input int count);
    int unsigned start;
    start = out_beats;
    push_traffic(count);
    while (stimulus.size() != 0) @(posedge i_clk);
    repeat (6) @(posedge i_clk);
    check(expected.size() == 0, $sformatf("packer %s: %0d beats never left", name, expected.size()
          ));
    expected.delete();
    $display("packer %s: %0d beats out", name, out_beats - start);
  endtask

  initial begin
    begin
      int unsigned run_seed;
      if (!$value$plusargs("seed=%d", run_seed)) run_seed = 0;
      void'($urandom(SEED + 1000 * run_seed));
    end
    o_done = 1'b0;
    foreach (end_seen[i]) end_seen[i] = 0;
    @(posedge i_clk);
    while (!i_rst_n) @(posedge i_clk);
    repeat (2) @(posedge i_clk);

    run_phase("back_to_back", 800);

    gap_pct  = 30;
    idle_pct = 30;
    run_phase("gaps", 800);

    cut_pct = 25;
    run_phase("cuts", 1200);

    gap_pct  = 0;
    idle_pct = 0;
    run_phase("cuts_back_to_back", 800);

    cut_pct  = 0;
    gap_pct  = 20;
    idle_pct = 10;
    loss_pct = 20;
    run_phase("link_loss", 1000);

    foreach (end_seen[i]) begin
      check(end_seen[i] >= 20, $sformatf("packer: only %0d beats end in DW %0d", end_seen[i], i));
    end
    check(cut_multi > 50 && cut_single > 50 && loss_held > 30 && loss_even > 30 && gaps_held > 500,
          "packer: too few cuts, losses or gaps on a held half");
    $display(
        "packer: %0d packets, %0d cut by a longer TLP, %0d by a one-beat packet, %0d losses with a held half, %0d without",
        packets, cut_multi, cut_single, loss_held, loss_even);
    o_done = 1'b1;
  end

endmodule

// TRANSMIT UNPACKER
module tb_mac_pack_unpacker
  import tdy_pkg::*;
  import tb_mac_pack_pkg::*;
#(
    parameter int unsigned SEED = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_done
);

  logic           in_valid;
  tdy_link_beat_t in_beat;
  logic           in_ready;
  logic           out_valid;
  tdy_mac_beat_t  out_beat;
  logic           out_ready;

  tdy_mac_unpack u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_link_up(1'b1),
      .i_valid(in_valid),
      .i_beat (in_beat),
      .o_ready(in_ready),
      .o_valid(out_valid),
      .o_beat (out_beat),
      .i_ready(out_ready)
  );

  typedef struct {
    tdy_link_beat_t beat;
    int unsigned    idle_before;  // cycles with valid low ahead of the beat
    int unsigned    packet;
    int unsigned    index;
  } item_t;

  typedef struct {
    tdy_mac_beat_t beat;
    longint        taken;          // cycle the link beat was taken
    bit            lower_of_pair;
    bit            seen;
    bit            reported;
    string         what;
  } out_t;

  item_t       stimulus                                                            [          $];
  out_t        expected                                                            [          $];
  string       packet_names                                                        [int unsigned];
  int unsigned packets = 0;

  // STIMULUS CONTROLS
  int          ready_pct = 100;
  int          gap_pct = 0;  // idle cycle inside a packet, against the source rule
  int          idle_pct = 0;  // idle cycle between packets
  int          dllp_pct = 30;
  bit          full_only = 1'b0;  // every TLP ends in DW 15
  bit          gapless_check = 1'b1;

  int unsigned end_seen                                                            [LINK_DWORDS];

  function automatic int unsigned idle_count(input int pct);
    int unsigned count;
    count = 0;
    while ($urandom_range(99) < pct) count++;
    return count;
  endfunction

  function automatic void push_dllp();
    item_t item;
    item.beat = '0;
    item.beat.sop = 1'b1;
    item.beat.eop = 1'b1;
    item.beat.dllp = 1'b1;
    item.beat.end_dw = LINK_END_W'(1);
    item.beat.data = {random_half(), random_half()};
    item.idle_before = idle_count(idle_pct);
    item.packet = packets;
    item.index = 0;
    packet_names[packets] = "DLLP";
    packets++;
    stimulus.push_back(item);
  endfunction

  function automatic void push_tlp(input int unsigned length);
    item_t item;
    int unsigned beats;
    beats = (length + LINK_DWORDS - 1) / LINK_DWORDS;
    packet_names[packets] = $sformatf("TLP of %0d DWs", length);
    for (int unsigned index = 0; index < beats; index++) begin
      item.beat.sop = (index == 0);
      item.beat.eop = (index == beats - 1);
      item.beat.dllp = 1'b0;
      item.beat.err = item.beat.eop && ($urandom_range(9) == 0);
      item.beat.end_dw = item.beat.eop ? LINK_END_W'((length - 1) % LINK_DWORDS) :
          LINK_END_W'($urandom);
      item.beat.data = {random_half(), random_half()};
      item.idle_before = (index == 0) ? idle_count(idle_pct) : idle_count(gap_pct);
      item.packet = packets;
      item.index = index;
      stimulus.push_back(item);
    end
    packets++;
  endfunction

  function automatic void push_traffic(input int count);
    for (int i = 0; i < count; i++) begin
      if (full_only) begin
        push_tlp(LINK_DWORDS * $urandom_range(1, 9));
      end else begin
        if ($urandom_range(99) < dllp_pct) push_dllp();
        push_tlp(random_length());
      end
    end
  endfunction

  // MODEL
  // A link beat leaves as its lower half, then its upper half unless the
  // packet ends in the lower half or is a DLLP.
  function automatic void split(input item_t item, input longint cycle);
    out_t o;
    tdy_link_beat_t b;
    bit one;
    b = item.beat;
    one = b.dllp || (b.eop && b.end_dw < LINK_END_W'(HALF_DWORDS));
    o.taken = cycle;
    o.seen = 1'b0;
    o.reported = 1'b0;
    o.beat.sop = b.sop;
    o.beat.dllp = b.dllp;
    o.beat.eop = one && b.eop;
    o.beat.err = one && b.err;
    o.beat.end_dw = MAC_END_W'(one ? b.end_dw : HALF_DWORDS - 1);
    o.beat.data = b.data[MAC_W-1:0];
    o.lower_of_pair = !one;
    o.what = $sformatf("packet %0d (%s) beat %0d lower half", item.packet,
                       packet_names[item.packet], item.index);
    expected.push_back(o);
    if (!one) begin
      o.beat.sop = 1'b0;
      o.beat.dllp = 1'b0;
      o.beat.eop = b.eop;
      o.beat.err = b.err;
      o.beat.end_dw = MAC_END_W'(b.end_dw - LINK_END_W'(HALF_DWORDS));
      o.beat.data = b.data[LINK_W-1:MAC_W];
      o.lower_of_pair = 1'b0;
      o.what = $sformatf("packet %0d (%s) beat %0d upper half", item.packet,
                         packet_names[item.packet], item.index);
      expected.push_back(o);
    end
  endfunction

  function automatic void compare(input out_t o, input longint cycle);
    string where;
    where = $sformatf("unpacker cycle %0d, %s:", cycle, o.what);
    check(out_beat.sop == o.beat.sop && out_beat.eop == o.beat.eop && out_beat.dllp == o.beat.dllp,
          $sformatf(
          "%s sop %0d eop %0d dllp %0d, expected %0d %0d %0d",
          where,
          out_beat.sop,
          out_beat.eop,
          out_beat.dllp,
          o.beat.sop,
          o.beat.eop,
          o.beat.dllp
          ));
    if (o.beat.eop) begin
      check(out_beat.end_dw == o.beat.end_dw && out_beat.err == o.beat.err, $sformatf(
            "%s end_dw %0d err %0d, expected %0d %0d",
            where,
            out_beat.end_dw,
            out_beat.err,
            o.beat.end_dw,
            o.beat.err
            ));
    end else if (o.lower_of_pair) begin
      check(out_beat.end_dw == MAC_END_W'(HALF_DWORDS - 1), $sformatf(
            "%s end_dw %0d on the lower beat of a pair, expected %0d",
            where,
            out_beat.end_dw,
            HALF_DWORDS - 1
            ));
    end
    for (int d = 0; d < int'(HALF_DWORDS); d++) begin
      if (!o.beat.eop || d <= int'(o.beat.end_dw)) begin
        check(
            out_beat.data[d*32+:32] == o.beat.data[d*32+:32], $sformatf(
            "%s DW %0d is %h, expected %h", where, d, out_beat.data[d*32+:32], o.beat.data[d*32+:32]
            ));
      end
    end
  endfunction

  // DRIVE, MODEL AND CHECK
  item_t         current;
  bit            presenting = 1'b0;
  bit            have_current = 1'b0;
  int unsigned   idle_left = 0;
  longint        cycle = 0;
  longint        last_accept = 0;  // cycle the last output beat was taken
  string         last_what = "";
  longint        last_take = 0;  // cycle the last link beat was taken
  int unsigned   take_gap_max = 0;
  int unsigned   out_beats = 0;
  int unsigned   takes = 0;
  bit            held_prev = 1'b0;
  tdy_mac_beat_t held_beat;
  bit            out_open = 1'b0;  // a packet is under way on the output
  longint        first_out;
  longint        last_out;

  initial begin
    in_valid  = 1'b0;
    in_beat   = '0;
    out_ready = 1'b0;
  end

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      expected.delete();
      presenting = 1'b0;
      have_current = 1'b0;
      held_prev = 1'b0;
      out_open = 1'b0;
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      // output side
      if (held_prev) begin
        check(out_valid, $sformatf(
              "unpacker cycle %0d: o_valid fell before the beat was taken", cycle));
        check(!out_valid || out_beat == held_beat, $sformatf(
              "unpacker cycle %0d: beat changed while i_ready was low", cycle));
      end
      if (gapless_check && out_open) begin
        check(out_valid, $sformatf(
              "unpacker cycle %0d: gap inside a packet after %s", cycle, last_what));
      end
      if (out_valid) begin
        if (expected.size() == 0) begin
          check(1'b0, $sformatf(
                "unpacker cycle %0d: beat out with none expected (sop %0d eop %0d)",
                cycle,
                out_beat.sop,
                out_beat.eop
                ));
        end else begin
          if (!expected[0].seen) begin
            longint due;
            due = expected[0].taken + 1;
            if (last_accept + 1 > due) due = last_accept + 1;
            compare(expected[0], cycle);
            check(cycle == due, $sformatf(
                  "unpacker cycle %0d, %s: out at cycle %0d, expected %0d",
                  cycle,
                  expected[0].what,
                  cycle,
                  due
                  ));
            expected[0].seen = 1'b1;
            if (expected[0].beat.sop) out_open = 1'b1;
          end
          if (out_ready) begin
            out_beats++;
            if (out_beats == 1) first_out = cycle;
            last_out = cycle;
            last_accept = cycle;
            last_what = expected[0].what;
            if (expected[0].beat.eop) out_open = 1'b0;
            expected.pop_front();
          end
        end
      end else if (expected.size() != 0 && !expected[0].seen && !expected[0].reported) begin
        longint due;
        due = expected[0].taken + 1;
        if (last_accept + 1 > due) due = last_accept + 1;
        if (due < cycle) begin
          check(
              1'b0, $sformatf(
              "unpacker cycle %0d, %s: not out, expected at cycle %0d", cycle, expected[0].what, due
              ));
          expected[0].reported = 1'b1;
        end
      end
      held_prev = out_valid && !out_ready;
      held_beat = out_beat;

      // input side
      if (in_valid && in_ready) begin
        split(current, cycle);
        if (takes != 0 && cycle - last_take > longint'(take_gap_max))
          take_gap_max = 32'(cycle - last_take);
        takes++;
        last_take = cycle;
        have_current = 1'b0;
        if (current.beat.eop) end_seen[current.beat.end_dw]++;
      end
      if (!have_current && stimulus.size() != 0) begin
        current = stimulus.pop_front();
        have_current = 1'b1;
        idle_left = current.idle_before;
      end
      if (have_current && idle_left != 0) begin
        idle_left--;
        presenting = 1'b0;
      end else begin
        presenting = have_current;
      end
      in_valid <= presenting;
      if (presenting) begin
        in_beat <= current.beat;
      end else begin
        in_beat <= '{
            sop: 1'($urandom),
            eop: 1'($urandom),
            dllp: 1'($urandom),
            err: 1'($urandom),
            end_dw: LINK_END_W'($urandom),
            data: {random_half(), random_half()}
        };
      end
      out_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  // PHASES
  task automatic run_phase(input string name, input int count);
    int unsigned start;
    start = out_beats;
    push_traffic(count);
    while (stimulus.size() != 0 || have_current) @(posedge i_clk);
    repeat (10) @(posedge i_clk);
    while (expected.size() != 0 && ready_pct != 0) begin
      repeat (20) @(posedge i_clk);
      if (expected.size() != 0) break;
    end
    check(expected.size() == 0, $sformatf("unpacker %s: %0d beats never left", name, expected.size()
          ));
    expected.delete();
    out_open = 1'b0;
    $display("unpacker %s: %0d beats out", name, out_beats - start);
  endtask

  // With i_ready high and the source always offering, a link beat is taken
  // at least every two cycles. Full beats also keep the output busy in every
  // cycle.
  task automatic run_rate(input string name, input int count, input bit full);
    int unsigned start;
    ready_pct = 100;
    gap_pct   = 0;
    idle_pct  = 0;
    full_only = full;
    repeat (4) @(posedge i_clk);
    start = out_beats;
    take_gap_max = 0;
    takes = 0;
    push_traffic(count);
    while (stimulus.size() != 0 || have_current || expected.size() != 0) @(posedge i_clk);
    repeat (4) @(posedge i_clk);
    check(take_gap_max <= 2, $sformatf(
          "unpacker %s: %0d cycles between two link beats taken", name, take_gap_max));
    if (full) begin
      check(last_out - first_out + 1 == longint'(out_beats) - longint'(start), $sformatf(
            "unpacker %s: %0d beats took %0d cycles",
            name,
            out_beats - start,
            last_out - first_out + 1
            ));
    end
    $display("unpacker %s: %0d link beats, %0d beats out in %0d cycles, longest take gap %0d",
             name, takes, out_beats - start, last_out - first_out + 1, take_gap_max);
    full_only = 1'b0;
  endtask

  initial begin
    begin
      int unsigned run_seed;
      if (!$value$plusargs("seed=%d", run_seed)) run_seed = 0;
      void'($urandom(SEED + 1000 * run_seed));
    end
    o_done = 1'b0;
    foreach (end_seen[i]) end_seen[i] = 0;
    @(posedge i_clk);
    while (!i_rst_n) @(posedge i_clk);
    repeat (2) @(posedge i_clk);

    ready_pct = 70;
    idle_pct  = 30;
    run_phase("ready_toggle", 1000);

    ready_pct = 30;
    run_phase("ready_slow", 500);

    ready_pct = 90;
    idle_pct  = 0;
    run_phase("back_to_back", 800);

    // first output beats count from the rate phase on
    out_beats = 0;
    run_rate("rate_full", 200, 1'b1);
    out_beats = 0;
    run_rate("rate_mixed", 500, 1'b0);

    // the source breaks the rule: its valid drops inside packets
    gapless_check = 1'b0;
    ready_pct = 70;
    gap_pct = 30;
    idle_pct = 20;
    run_phase("source_gaps", 1000);
    gapless_check = 1'b1;

    foreach (end_seen[i]) begin
      check(end_seen[i] >= 20, $sformatf(
            "unpacker: only %0d link beats end in DW %0d", end_seen[i], i));
    end
    $display("unpacker: %0d packets", packets);
    o_done = 1'b1;
  end

endmodule

module tb_mac_pack;
  import tb_mac_pack_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic packer_done;
  logic unpacker_done;

  tb_mac_pack_packer #(
      .SEED(31)
  ) u_packer (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_done (packer_done)
  );

  tb_mac_pack_unpacker #(
      .SEED(32)
  ) u_unpacker (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .o_done (unpacker_done)
  );

  tb_watchdog u_watchdog (.clk(clk));

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (!(packer_done && unpacker_done)) @(posedge clk);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_mac_pack failed");
    $finish;
  end

endmodule
