// Two link layers connected MAC to MAC, each sending a TLP stream to the other.
module tb_loop #(
    parameter int unsigned BEAT_W = 256,
    parameter int unsigned REPLAY_BYTES = 16384
);
  import tdy_pkg::*;

  localparam int unsigned DWORDS = BEAT_W / 32;
  localparam int unsigned REPLAY_LINES = REPLAY_BYTES / (BEAT_W / 8);

  localparam int unsigned SIDES = 2;
  localparam int unsigned TIMEOUT_CYCLES = 400000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        link_up = 1'b0;
  logic        down_expected = 1'b0;
  int          passed = 0;
  int          failed = 0;
  int          cycle = 0;

  // Knobs, 0 turns an injection off; N injects one in N packets
  int unsigned tlps = 2000;
  int unsigned seed = 1;
  int unsigned ready_pct = 100;
  int unsigned corrupt_every = 0;
  int unsigned nullify_every = 0;
  int unsigned drop_tlp_every = 0;
  int unsigned drop_dllp_every = 0;
  int unsigned max_payload = 64;
  bit          throughput = 1'b0;  // side 0 sends 256-byte writes only, side 1 nothing
  int unsigned blackout = 0;  // cycles without Ack or Nak from side 1, once

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      if (failed < 30) $display("FAIL @%0d %s", cycle, what);
    end
  endtask

  // DUTS
  logic                              mac_rx_valid[SIDES];
  tdy_link_beat_t                    mac_rx      [SIDES];
  logic                              mac_tx_valid[SIDES];
  tdy_link_beat_t                    mac_tx      [SIDES];
  logic                              mac_tx_ready[SIDES];
  logic                              retrain     [SIDES];
  logic                              rx_valid    [SIDES];
  tdy_rx_beat_t                      rx          [SIDES];
  logic                              tx_valid    [SIDES];
  tdy_tx_beat_t                      tx          [SIDES];
  logic                              tx_ready    [SIDES];
  tdy_fc_limit_t  [NUM_FC_TYPES-1:0] fc_limit    [SIDES];
  tdy_fc_return_t                    fc_return   [SIDES];
  tdy_dl_state_e                     dl_state    [SIDES];
  logic                              dl_up       [SIDES];
  logic                              pm_l1_req   [SIDES];
  tdy_err_evt_t                      err_evt     [SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_side
    tdy_dll #(
        .BEAT_W      (BEAT_W),
        .REPLAY_BYTES(REPLAY_BYTES)
    ) u_dll (
        .i_clk                  (clk),
        .i_rst_n                (rst_n),
        .i_mac_rx_valid         (mac_rx_valid[s]),
        .i_mac_rx               (mac_rx[s]),
        .o_mac_tx_valid         (mac_tx_valid[s]),
        .o_mac_tx               (mac_tx[s]),
        .i_mac_tx_ready         (mac_tx_ready[s]),
        .i_link_up              (link_up),
        .i_link_down_expected   (down_expected),
        .o_retrain_req          (retrain[s]),
        .o_rx_valid             (rx_valid[s]),
        .o_rx                   (rx[s]),
        .i_tx_valid             (tx_valid[s]),
        .i_tx                   (tx[s]),
        .o_tx_ready             (tx_ready[s]),
        .o_fc_limit             (fc_limit[s]),
        .i_fc_return            (fc_return[s]),
        .o_dl_state             (dl_state[s]),
        .o_dl_up                (dl_up[s]),
        .o_pm_l1_req            (pm_l1_req[s]),
        .i_tx_owe               (1'b0),
        .i_tx_owe_hdr           ('0),
        .o_peer_free            (),
        .i_peer_drop_hold       (1'b0),
        .i_peer_cpl_taken       ('0),
        .i_peer_cpl_taken_hdr   ('0),
        .i_peer_cpl_held        (1'b0),
        .o_peer_drop_valid      (),
        .o_peer_drop            (),
        .o_peer_busy            (),
        .i_replay_timer_cycles  (16'd512),
        .i_acknak_timer_cycles  (16'd64),
        .i_updatefc_timer_cycles(16'd128),
        .o_err_evt              (err_evt[s])
    );
  end

  // TLP MODEL
  // A TLP is a list of DWs in beat order (first wire byte in bits 7:0).
  typedef logic [31:0] dw_list_t[$];

  function automatic logic [31:0] header_dw0(input logic [7:0] fmt_type, input int length);
    logic [9:0] field;
    field = 10'(length);
    return {field[7:0], 6'b0, field[9:8], 8'h00, fmt_type};
  endfunction

  function automatic void make_tlp(input int side, input int serial, output dw_list_t dws,
                                   output tdy_fc_type_e kind, output int data_credits);
    int payload;
    int pick;
    dws.delete();
    pick = throughput ? 0 : $urandom_range(9);
    if (pick < 6) begin
      kind = FC_P;
      payload = throughput ? 64 : $urandom_range(1, max_payload);
      dws.push_back(header_dw0(8'h40, payload));  // MWr, 3 DW
    end else if (pick < 8) begin
      kind = FC_NP;
      payload = 0;
      dws.push_back(header_dw0(8'h00, 1));  // MRd, 3 DW
    end else begin
      kind = FC_CPL;
      payload = $urandom_range(1, max_payload);
      dws.push_back(header_dw0(8'h4A, payload));  // CplD
    end
    dws.push_back({16'(serial), 8'(side), 8'hA5});
    dws.push_back(32'(serial) * 32'h9E37_79B9);
    for (int i = 0; i < payload; i++) dws.push_back({16'(i), 16'(serial)});
    data_credits = (payload + 3) / 4;
  endfunction

  // SOURCES
  dw_list_t        expected     [SIDES] [           $];  // indexed by the sending side
  int              sent         [SIDES];
  int              delivered    [SIDES];
  logic     [ 7:0] hdr_consumed [SIDES] [NUM_FC_TYPES];
  logic     [11:0] data_consumed[SIDES] [NUM_FC_TYPES];

  function automatic bit credit_ok(input int side, input tdy_fc_type_e kind,
                                   input int data_credits);
    tdy_fc_limit_t limit;
    logic [7:0]    hdr_left;
    logic [11:0]   data_left;
    limit = fc_limit[side][kind];
    hdr_left = limit.hdr_limit - hdr_consumed[side][kind] - 8'd1;
    data_left = limit.data_limit - data_consumed[side][kind] - 12'(data_credits);
    return (limit.hdr_inf || hdr_left < 8'd128) && (limit.data_inf || data_left < 12'd2048);
  endfunction

  for (genvar s = 0; s < SIDES; s++) begin : g_source
    initial begin
      dw_list_t     dws;
      tdy_fc_type_e kind;
      int           data_credits;
      int           beats;
      tx_valid[s] = 1'b0;
      tx[s] = '0;
      sent[s] = 0;
      for (int t = 0; t < NUM_FC_TYPES; t++) begin
        hdr_consumed[s][t]  = '0;
        data_consumed[s][t] = '0;
      end
      wait (rst_n);
      while (sent[s] < int'(tlps) && !(throughput && s == 1)) begin
        make_tlp(s, sent[s], dws, kind, data_credits);
        beats = (dws.size() + DWORDS - 1) / DWORDS;
        for (int b = 0; b < beats; b++) begin
          @(negedge clk);
          if (b == 0) begin
            while (!(dl_up[s] && credit_ok(
                s, kind, data_credits
            ))) begin
              tx_valid[s] = 1'b0;
              @(negedge clk);
            end
            hdr_consumed[s][kind] += 8'd1;
            data_consumed[s][kind] += 12'(data_credits);
            expected[s].push_back(dws);
          end
          tx_valid[s] = 1'b1;
          tx[s].sop = (b == 0);
          tx[s].eop = (b == beats - 1);
          tx[s].end_dw = LINK_END_W'((dws.size() - 1) % DWORDS);
          tx[s].len_dw = 11'(dws.size());
          for (int d = 0; d < int'(LINK_DWORDS); d++) begin
            if (d >= int'(DWORDS)) tx[s].data[d*32+:32] = $urandom();
            else if (b * DWORDS + d < dws.size()) tx[s].data[d*32+:32] = dws[b*DWORDS+d];
            else tx[s].data[d*32+:32] = 32'hDEAD_BEEF;
          end
          while (!tx_ready[s]) @(negedge clk);
        end
        if (!throughput && $urandom_range(3) == 0) begin
          @(negedge clk);
          tx_valid[s] = 1'b0;
          repeat ($urandom_range(1, 20)) @(negedge clk);
        end
        sent[s]++;
      end
      @(negedge clk);
      tx_valid[s] = 1'b0;
    end
  end

  // SINKS AND CREDIT RETURN
  // Side s receives what side 1 - s sent, and frees its credits after a delay.
  tdy_fc_return_t returns[SIDES][$];

  for (genvar s = 0; s < SIDES; s++) begin : g_sink
    dw_list_t got;
    bit       in_packet = 1'b0;
    int       return_wait = 0;

    always @(posedge clk) begin
      tdy_fc_return_t       ret;
      dw_list_t             want;
      logic           [7:0] fmt_type;
      int                   length;
      if (rx_valid[s]) begin
        check(rx[s].sop == !in_packet, $sformatf("side %0d: sop marks the first beat", s));
        if (rx[s].sop) got.delete();
        in_packet = !rx[s].eop;
        check((rx[s].data >> BEAT_W) == '0 && int'(rx[s].end_dw) < int'(DWORDS), $sformatf(
              "side %0d: o_rx zero above the beat", s));
        for (int d = 0; d < int'(DWORDS); d++) begin
          if (!rx[s].eop || d <= int'(rx[s].end_dw)) got.push_back(rx[s].data[d*32+:32]);
        end
        if (rx[s].eop && rx[s].ok) begin
          void'(got.pop_front());  // token
          void'(got.pop_back());  // LCRC
          if (expected[1-s].size() == 0) begin
            check(1'b0, $sformatf("side %0d: TLP delivered that was never sent", s));
          end else begin
            want = expected[1-s].pop_front();
            check(got == want, $sformatf(
                  "side %0d: TLP %0d delivered once and in order", s, delivered[s]));
            delivered[s]++;
            fmt_type = got[0][7:0];
            length = (got[0][31:24] | (int'(got[0][17:16]) << 8));
            ret.valid = 1'b1;
            ret.fc_type = (fmt_type == 8'h40) ? FC_P : (fmt_type == 8'h00) ? FC_NP : FC_CPL;
            ret.data_credits = (fmt_type == 8'h00) ? '0 : 12'((length + 3) / 4);
            returns[s].push_back(ret);
          end
        end
      end

      fc_return[s] <= '0;
      if (return_wait > 0) return_wait--;
      else if (returns[s].size() > 0) begin
        fc_return[s] <= returns[s].pop_front();
        return_wait = $urandom_range(0, 6);
      end
    end
  end

  // CHANNELS
  // Beats cross with one cycle of delay. Injection decisions are made per
  // packet on its first beat. During the blackout every Ack and Nak from
  // side 1 is lost, so side 0 fills its replay buffer and replays it whole.
  bit          blackout_on = 1'b0;
  int unsigned replay_run_lines   [SIDES];  // lines of the replayed TLPs in a row
  int unsigned replay_most_lines  [SIDES];
  int unsigned new_tlps           [SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_channel
    bit          drop_packet = 1'b0;
    bit          corrupt_packet = 1'b0;
    bit          nullify_packet = 1'b0;
    bit          in_tlp = 1'b0;
    logic [11:0] next_new_seq = '0;
    logic [11:0] replay_last_seq = '0;

    always @(posedge clk) begin
      tdy_link_beat_t        beat;
      bit                    take;
      int                    flip;
      logic           [11:0] seq;
      mac_tx_ready[s] <= ($urandom_range(99) < ready_pct);
      take = mac_tx_valid[s] && mac_tx_ready[s];
      mac_rx_valid[1-s] <= 1'b0;
      if (!link_up) begin
        next_new_seq = '0;
        replay_run_lines[s] = 0;
      end
      if (in_tlp && link_up) begin
        check(mac_tx_valid[s], $sformatf("side %0d: transmit valid held inside a packet", s));
      end
      if (take) begin
        beat = mac_tx[s];
        check((beat.data >> BEAT_W) == '0 && int'(beat.end_dw) < int'(DWORDS), $sformatf(
              "side %0d: MAC beat zero above the beat", s));
        if (beat.sop) begin
          check(!in_tlp, $sformatf("side %0d: first beat outside a packet", s));
          if (beat.dllp) begin
            check(beat.eop && beat.end_dw == 1, $sformatf("side %0d: DLLP is one beat", s));
            drop_packet = (drop_dllp_every != 0) && ($urandom_range(drop_dllp_every - 1) == 0);
            if (blackout_on && s == 1 && (beat.data[7:0] == 8'h00 || beat.data[7:0] == 8'h10)) begin
              drop_packet = 1'b1;
            end
            corrupt_packet = (corrupt_every != 0) && ($urandom_range(corrupt_every - 1) == 0);
            nullify_packet = 1'b0;
            flip = $urandom_range(47);
            if (corrupt_packet) beat.data[flip] ^= 1'b1;
          end else begin
            seq = {beat.data[19:16], beat.data[31:24]};
            if (seq == next_new_seq) begin
              next_new_seq = next_new_seq + 12'd1;
              new_tlps[s]++;
              replay_run_lines[s] = 0;
            end else begin
              // A replay starts again from the oldest TLP
              if (seq != replay_last_seq + 12'd1) replay_run_lines[s] = 0;
              replay_last_seq = seq;
              replay_run_lines[s] += (int'({beat.data[14:8], beat.data[7:4]}) + DWORDS - 1) / DWORDS;
              if (replay_run_lines[s] > replay_most_lines[s]) begin
                replay_most_lines[s] = replay_run_lines[s];
              end
            end
            drop_packet = (drop_tlp_every != 0) && ($urandom_range(drop_tlp_every - 1) == 0);
            corrupt_packet = (corrupt_every != 0) && ($urandom_range(corrupt_every - 1) == 0);
            nullify_packet = (nullify_every != 0) && ($urandom_range(nullify_every - 1) == 0);
            flip = 32 + $urandom_range(31);
            if (corrupt_packet) beat.data[flip] ^= 1'b1;
          end
        end else begin
          check(in_tlp, $sformatf("side %0d: beat without a first beat", s));
        end
        in_tlp = !beat.eop;
        if (beat.eop && nullify_packet) begin
          beat.err = 1'b1;
          beat.data[32*beat.end_dw+:32] = ~beat.data[32*beat.end_dw+:32];
        end
        for (int d = DWORDS; d < int'(LINK_DWORDS); d++) beat.data[d*32+:32] = $urandom();
        mac_rx_valid[1-s] <= !drop_packet;
        mac_rx[1-s] <= beat;
      end
    end
  end

  // ERROR EVENTS AND RUN
  int injected;
  int cor_seen[SIDES];
  int unc_seen[SIDES];
  int bad_tlp_seen[SIDES];
  int bad_dllp_seen[SIDES];
  int timeout_seen[SIDES];
  int rollover_seen[SIDES];

  for (genvar s = 0; s < SIDES; s++) begin : g_events
    always @(posedge clk) begin
      if (rst_n && err_evt[s].cor != 0) cor_seen[s]++;
      if (rst_n && err_evt[s].cor[COR_BAD_TLP]) bad_tlp_seen[s]++;
      if (rst_n && err_evt[s].cor[COR_BAD_DLLP]) bad_dllp_seen[s]++;
      if (rst_n && err_evt[s].cor[COR_REPLAY_TIMEOUT]) timeout_seen[s]++;
      if (rst_n && err_evt[s].cor[COR_REPLAY_ROLLOVER]) rollover_seen[s]++;
      if (rst_n && err_evt[s].unc != 0) begin
        unc_seen[s]++;
        $display("side %0d: uncorrectable event %h @%0d", s, err_evt[s].unc, cycle);
      end
    end
  end

  int tlp_beats;
  int window_cycles;

  initial begin
    int start_cycle;
    void'($value$plusargs("tlps=%d", tlps));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("corrupt=%d", corrupt_every));
    void'($value$plusargs("nullify=%d", nullify_every));
    void'($value$plusargs("drop_tlp=%d", drop_tlp_every));
    void'($value$plusargs("drop_dllp=%d", drop_dllp_every));
    void'($value$plusargs("max_payload=%d", max_payload));
    void'($value$plusargs("blackout=%d", blackout));
    throughput = $test$plusargs("throughput");
    void'($urandom(seed));
    injected = corrupt_every + nullify_every + drop_tlp_every + drop_dllp_every + blackout;
    for (int s = 0; s < SIDES; s++) begin
      replay_run_lines[s] = 0;
      replay_most_lines[s] = 0;
      new_tlps[s] = 0;
      delivered[s] = 0;
      cor_seen[s] = 0;
      unc_seen[s] = 0;
      bad_tlp_seen[s] = 0;
      bad_dllp_seen[s] = 0;
      timeout_seen[s] = 0;
      rollover_seen[s] = 0;
      mac_rx_valid[s] = 1'b0;
      mac_rx[s] = '0;
      fc_return[s] = '0;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    check(dl_state[0] == DL_INACTIVE && dl_state[1] == DL_INACTIVE,
          "DL_Inactive while the link is down");
    link_up <= 1'b1;
    start_cycle = cycle;
    while (!(dl_up[0] && dl_up[1]) && cycle - start_cycle < 2000) @(posedge clk);
    check(dl_up[0] && dl_up[1], "both sides reach DL_Active");
    check(fc_limit[0][FC_P].hdr_limit == 8'd64 && fc_limit[0][FC_CPL].hdr_inf,
          "limits from InitFC");

    start_cycle = cycle;
    while ((delivered[1] < int'(tlps) || (!throughput && delivered[0] < int'(tlps)))
           && cycle - start_cycle < int'(TIMEOUT_CYCLES)) begin
      @(posedge clk);
    end
    $display("sent %0d %0d delivered %0d %0d", sent[0], sent[1], delivered[0], delivered[1]);
    check(delivered[1] == int'(tlps), $sformatf("side 1 got %0d of %0d TLPs", delivered[1], tlps));
    if (!throughput) begin
      check(delivered[0] == int'(tlps), $sformatf("side 0 got %0d of %0d TLPs", delivered[0], tlps
            ));
    end
    check(unc_seen[0] == 0 && unc_seen[1] == 0, "no uncorrectable event");
    if (injected == 0) begin
      check(cor_seen[0] == 0 && cor_seen[1] == 0, "no correctable event without injection");
    end
    if (corrupt_every != 0) begin
      check(bad_tlp_seen[0] > 0 && bad_tlp_seen[1] > 0, "corrupted TLPs logged as Bad TLP");
      check(bad_dllp_seen[0] > 0 && bad_dllp_seen[1] > 0, "corrupted DLLPs logged as Bad DLLP");
    end
    for (int s = 0; s < SIDES; s++) begin
      $display("side %0d: bad TLP %0d, bad DLLP %0d, replay timeouts %0d, rollovers %0d", s,
               bad_tlp_seen[s], bad_dllp_seen[s], timeout_seen[s], rollover_seen[s]);
    end
    repeat (2000) @(posedge clk);
    check(expected[0].size() == 0 && expected[1].size() == 0,
          "nothing delivered twice or left over");
    if (throughput) begin
      check(tlp_beats * 100 >= window_cycles * 95, $sformatf(
            "TLP beats in %0d of %0d MAC-ready cycles", tlp_beats, window_cycles));
    end
    for (int s = 0; s < SIDES; s++) begin
      $display("side %0d: %0d TLPs sent new, longest replay %0d of %0d lines", s, new_tlps[s],
               replay_most_lines[s], REPLAY_LINES);
      check(new_tlps[s] == sent[s], $sformatf("side %0d: every TLP on the wire once as new", s));
    end
    // A full buffer leaves less room than the largest TLP of the run
    if (blackout != 0) begin
      check(replay_most_lines[0] + (max_payload + 5 + DWORDS - 1) / DWORDS > REPLAY_LINES,
            $sformatf("side 0 replayed a full buffer (%0d lines)", replay_most_lines[0]));
    end

    // Link loss, first unexpected, then requested
    for (int flap = 0; flap < 2; flap++) begin
      int unc_before[SIDES];
      for (int s = 0; s < SIDES; s++) unc_before[s] = unc_seen[s];
      down_expected <= (flap == 1);
      @(posedge clk);
      link_up <= 1'b0;
      repeat (4) @(posedge clk);
      for (int s = 0; s < SIDES; s++) begin
        check(dl_state[s] == DL_INACTIVE && !dl_up[s] && !tx_ready[s] && !rx_valid[s], $sformatf(
              "side %0d: DL_Inactive after link loss %0d", s, flap));
        check(!fc_limit[s][FC_P].hdr_inf && fc_limit[s][FC_P].hdr_limit == '0, $sformatf(
              "side %0d: credit limits cleared", s));
        check(unc_seen[s] - unc_before[s] == ((flap == 0) ? 1 : 0), $sformatf(
              "side %0d: surprise down logged only when not expected", s));
      end
      repeat (20) @(posedge clk);
      link_up <= 1'b1;
      start_cycle = cycle;
      while (!(dl_up[0] && dl_up[1]) && cycle - start_cycle < 2000) @(posedge clk);
      check(dl_up[0] && dl_up[1], $sformatf("DL_Active again after link loss %0d", flap));
      check(fc_limit[1][FC_NP].hdr_limit == 8'd32, "limits recorded again");
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_loop failed");
    $finish;
  end

  // Blackout, once a quarter of the TLPs have arrived
  initial begin
    wait (rst_n);
    if (blackout != 0) begin
      wait (delivered[1] >= int'(tlps) / 4);
      blackout_on = 1'b1;
      repeat (blackout) @(posedge clk);
      blackout_on = 1'b0;
    end
  end

  // Throughput: TLP beats that side 0 sends while its source is busy
  initial begin
    tlp_beats = 0;
    window_cycles = 0;
  end

  always @(posedge clk) begin
    if (throughput && dl_up[0] && sent[0] > 8 && sent[0] < int'(tlps) - 8) begin
      if (mac_tx_ready[0]) window_cycles++;
      if (mac_tx_valid[0] && mac_tx_ready[0] && !mac_tx[0].dllp) tlp_beats++;
    end
  end

  final begin
    if (throughput && window_cycles > 0) begin
      $display("side 0 TLP beats %0d in %0d cycles, %0d%% of MAC-ready cycles", tlp_beats,
               window_cycles, tlp_beats * 100 / window_cycles);
    end
  end

  // CYCLE WATCHDOG
  tb_watchdog u_watchdog (.clk(clk));

endmodule
