// Completion-region room testbench: tdy_rxq_room against a model of the reads it holds.
module tb_room;
  import tdy_pkg::*;

  // FIGURES OF THE SPECIFICATION
  localparam int POOL_LINES = 129;  // 133 completion lines less four non-posted writes
  localparam int SLOTS = 16;
  localparam int CBUF_LINES = 64;
  localparam int CTO_US = 20;  // timeout phase
  localparam int CTO_LONG_US = 2000;  // longer than any read of the other phases
  localparam int TICK_CYCLES = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  tb_watchdog #(.LIMIT(2000000)) u_watchdog (.clk(clk));

  // DUT
  logic tick_1us = 1'b0;
  logic dl_up = 1'b1;
  logic cto_disable = 1'b0;
  logic [TIMER_US_W-1:0] cto_us = TIMER_US_W'(CTO_LONG_US);
  logic own_ok_s;
  logic peer_ok_s;
  logic own_valid = 1'b0;
  logic [6:0] own_lines = '0;
  logic [TRACK_W-1:0] own_track = '0;
  logic own_ready = 1'b0;
  logic own_ok;
  logic own_alloc = 1'b0;
  logic rsp_valid = 1'b0;
  tdy_np_rsp_t rsp = '0;
  logic line_free_valid = 1'b0;
  logic [3:0] line_free_count = '0;
  logic peer_valid = 1'b0;
  tdy_tlp_hdr_t peer_hdr = '0;
  logic peer_ok;
  logic peer_take;
  logic merge_ready = 1'b0;
  logic drop_valid = 1'b0;
  tdy_tlp_hdr_t drop_hdr = '0;
  logic cpl_in_valid = 1'b0;
  logic cpl_left_valid = 1'b0;
  tdy_tlp_hdr_t cpl_left_hdr = '0;
  logic cpl_old = 1'b0;

  assign peer_take = peer_valid && peer_ok && merge_ready;

  // Outputs as the next edge samples them
  always @(negedge clk) begin
    own_ok_s  <= own_ok;
    peer_ok_s <= peer_ok;
  end

  tdy_rxq_room #(
      .POOL_LINES(POOL_LINES),
      .SLOTS     (SLOTS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_tick_1us       (tick_1us),
      .i_dl_up          (dl_up),
      .i_cto_disable    (cto_disable),
      .i_cto_us         (cto_us),
      .i_own_valid      (own_valid),
      .i_own_lines      (own_lines),
      .i_own_track      (own_track),
      .i_own_ready      (own_ready),
      .o_own_ok         (own_ok),
      .i_own_alloc      (own_alloc),
      .i_rsp_valid      (rsp_valid),
      .i_rsp_track      (rsp.track),
      .i_rsp_lines      (rsp.lines),
      .i_line_free_valid(line_free_valid),
      .i_line_free_count(line_free_count),
      .i_peer_valid     (peer_valid),
      .i_peer_hdr       (peer_hdr),
      .o_peer_ok        (peer_ok),
      .i_peer_take      (peer_take),
      .i_drop_valid     (drop_valid),
      .i_drop_hdr       (drop_hdr),
      .i_cpl_in_valid   (cpl_in_valid),
      .i_cpl_left_valid (cpl_left_valid),
      .i_cpl_left_hdr   (cpl_left_hdr),
      .i_cpl_old        (cpl_old)
  );

  // MODEL
  // Every read holds its worst case from the cycle it is taken until the
  // model says its completions have left: twice its completion-buffer lines
  // for an own read, two lines per 64-byte block for a peer read.
  typedef struct {
    logic [15:0] rid;
    logic [9:0]  tag;
    int          first_byte;  // offset in the 4 KB page
    int          bytes;
    int          need;
    int          sent;        // bytes answered so far
    bit          answer;      // answered by the device, otherwise left to time out
  } peer_rd_t;

  typedef struct {
    logic [TRACK_W-1:0] track;
    int                 lines;
  } own_rd_t;

  peer_rd_t               peer_live           [$];  // taken by the port
  peer_rd_t               offer;
  own_rd_t                tag_head            [$];  // accepted, not yet given a tag
  own_rd_t                own_live            [$];  // given a tag, lines not yet freed
  own_rd_t                refuse_next         [$];
  int                     alloc_next;
  bit                     flush = 1'b0;
  bit       [TRACK_W-1:0] track_busy = '0;
  int                     own_held = 0;
  int                     peer_held = 0;
  int                     cbuf_used = 0;
  int                     failed = 0;
  int                     passed = 0;
  int                     peer_taken = 0;
  int                     own_taken = 0;
  int                     max_held = 0;
  int                     unanswered_room = 0;
  logic     [        9:0] next_tag = '0;

  function automatic int blocks(input int first_byte, input int bytes);
    int count;
    count = 0;
    for (int b = first_byte & ~63; b < first_byte + bytes; b += 64) begin
      count++;
    end
    return count;
  endfunction

  function automatic tdy_tlp_hdr_t read_hdr(input peer_rd_t rd, input bit four_dw);
    tdy_tlp_hdr_t hdr;
    int dws;
    hdr = '0;
    dws = ((rd.first_byte + rd.bytes + 3) / 4) - rd.first_byte / 4;
    hdr.dw0.fmt = four_dw ? 3'b001 : 3'b000;
    hdr.dw0.length = LEN_W'(dws);
    hdr.dw0.tag9 = rd.tag[9];
    hdr.dw0.tag8 = rd.tag[8];
    hdr.dw1 = {rd.rid, rd.tag[7:0], 8'hFF};
    if (four_dw) begin
      hdr.dw2 = 32'h0000_0001;
      hdr.dw3 = 32'h4000_0000 | 32'(rd.first_byte & ~3);
    end else begin
      hdr.dw2 = 32'h4000_0000 | 32'(rd.first_byte & ~3);
    end
    return hdr;
  endfunction

  // Next completion of a read: up to the next RCB boundary of 64 or 128
  // bytes, or one error completion.
  function automatic tdy_tlp_hdr_t cpl_hdr(input peer_rd_t rd, input int chunk, input bit error);
    tdy_tlp_hdr_t hdr;
    int addr;
    int remaining;
    int dws;
    hdr = '0;
    addr = rd.first_byte + rd.sent;
    remaining = rd.bytes - rd.sent;
    dws = ((addr + chunk + 3) / 4) - addr / 4;
    hdr.dw0.fmt = error ? 3'b000 : 3'b010;
    hdr.dw0.length = error ? LEN_W'(0) : LEN_W'(dws);
    hdr.dw0.tag9 = rd.tag[9];
    hdr.dw0.tag8 = rd.tag[8];
    hdr.dw1 = {16'h0100, error ? 3'b001 : 3'b000, 1'b0, BCNT_W'(remaining)};
    hdr.dw2 = {rd.rid, rd.tag[7:0], 1'b0, 7'(addr)};
    return hdr;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s at %0t", what, $time);
    end
  endtask

  // TICKS
  int tick_count = 0;
  always @(posedge clk) begin
    tick_count <= (tick_count == TICK_CYCLES - 1) ? 0 : tick_count + 1;
    tick_1us   <= (tick_count == TICK_CYCLES - 1);
  end

  // Offer settings of the running phase
  int own_rate = 0;  // percent
  int peer_rate = 0;
  int answer_rate = 100;  // percent of peer reads the device answers
  int error_rate = 0;
  int drop_rate = 0;
  int cpl_rate = 50;
  int max_read = 512;
  bit own_only = 1'b0;
  bit tag_stall = 1'b0;  // tdy_tag takes nothing
  bit own_offered = 1'b0;  // offered at the last edge, not taken

  // One cycle: drive after the edge, evaluate the model from what was sampled.
  task automatic step();
    int pick;
    peer_rd_t rd;
    own_rd_t own;
    @(posedge clk);

    // tdy_tag requires an offered request to stay offered until taken
    if (own_offered) begin
      check(own_valid && own_ok_s, "own read held once offered to tdy_tag");
    end
    own_offered = own_valid && own_ok_s && !own_ready;

    // Results of the edge
    if (own_valid && own_ready && own_ok_s) begin
      own = '{track: own_track, lines: int'(own_lines)};
      tag_head.push_back(own);
      own_held += 2 * own.lines;
      own_taken++;
      own_valid <= 1'b0;
    end else if (own_valid && own_only) begin
      check(own_ok_s, "own read waits without peer reads");
    end
    if (peer_valid && peer_ok_s && merge_ready) begin
      peer_live.push_back(offer);
      peer_held += offer.need;
      peer_taken++;
      check(u_dut.peer_need == 8'(offer.need), "peer read need");
      peer_valid <= 1'b0;
    end
    if (own_held + peer_held > max_held) max_held = own_held + peer_held;
    check(own_held + peer_held <= POOL_LINES, "worst case of held reads within the pool");

    // Tag model: allocation or refusal of the oldest accepted request
    own_alloc <= 1'b0;
    rsp_valid <= 1'b0;
    if (tag_head.size() != 0 && $urandom_range(0, 3) != 0) begin
      own = tag_head.pop_front();
      if (flush) begin
        own_alloc <= 1'b0;
        rsp_valid <= 1'b1;
        rsp <= '{track: own.track, status: tdy_rsp_status_e'(0), line_base: '0, lines: '0};
        own_held -= 2 * own.lines;
        track_busy[own.track] = 1'b0;
      end else begin
        own_alloc <= 1'b1;
        own_live.push_back(own);
        cbuf_used += own.lines;
      end
    end
    own_ready <= !tag_stall && (tag_head.size() < 2);

    // Lines read out by tdy_axi_out
    line_free_valid <= 1'b0;
    if (own_live.size() != 0 && !flush && $urandom_range(0, 5) == 0) begin
      pick = $urandom_range(0, own_live.size() - 1);
      own  = own_live[pick];
      own_live.delete(pick);
      if (own.lines != 0) begin
        line_free_valid <= 1'b1;
        line_free_count <= 4'(own.lines);
      end
      // the answer of a write, or a late answer of a read, is no refusal
      if (!flush) begin
        rsp_valid <= 1'b1;
        rsp <= '{
            track: own.track,
            status: tdy_rsp_status_e'(0),
            line_base: '0,
            lines: 7'(own.lines)
        };
      end
      own_held -= 2 * own.lines;
      cbuf_used -= own.lines;
      track_busy[own.track] = 1'b0;
    end

    // New own request
    if (!own_valid && $urandom_range(0, 99) < own_rate) begin
      int lines;
      int track;
      lines = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 9);
      track = $urandom_range(0, (1 << TRACK_W) - 1);
      if (!track_busy[track] && cbuf_used + lines <= CBUF_LINES - 16) begin
        track_busy[track] = 1'b1;
        own_valid <= 1'b1;
        own_lines <= 7'(lines);
        own_track <= TRACK_W'(track);
      end
    end

    // New peer read, kept offered until taken
    merge_ready <= $urandom_range(0, 3) != 0;
    if (!peer_valid && dl_up && $urandom_range(0, 99) < peer_rate) begin
      rd.rid = 16'h0300 | 16'($urandom_range(0, 7));
      rd.tag = next_tag;
      next_tag = next_tag + 10'd1;
      rd.bytes = $urandom_range(1, max_read);
      rd.first_byte = $urandom_range(0, 4096 - rd.bytes);
      rd.need = 2 * blocks(rd.first_byte, rd.bytes);
      rd.sent = 0;
      rd.answer = $urandom_range(0, 99) < answer_rate;
      offer = rd;
      peer_valid <= 1'b1;
      peer_hdr   <= read_hdr(rd, $urandom_range(0, 1));
    end

    // Completions of taken peer reads leave the buffer, or a report drops one
    cpl_in_valid <= 1'b0;
    cpl_left_valid <= 1'b0;
    drop_valid <= 1'b0;
    if (peer_live.size() != 0 && $urandom_range(0, 99) < cpl_rate) begin
      begin
        pick = $urandom_range(0, peer_live.size() - 1);
        rd   = peer_live[pick];
        if (rd.answer) begin
          if ($urandom_range(0, 99) < drop_rate && rd.sent == 0) begin
            drop_valid <= 1'b1;
            drop_hdr   <= read_hdr(rd, 1'b0);
            peer_held -= rd.need;
            peer_live.delete(pick);
          end else if ($urandom_range(0, 99) < error_rate && rd.sent == 0) begin
            cpl_in_valid   <= 1'b1;
            cpl_left_valid <= 1'b1;
            cpl_left_hdr   <= cpl_hdr(rd, 0, 1'b1);
            peer_held -= rd.need;
            peer_live.delete(pick);
          end else begin
            int rcb;
            int addr;
            int chunk;
            rcb   = $urandom_range(0, 1) ? 64 : 128;
            addr  = rd.first_byte + rd.sent;
            chunk = ((addr / rcb) + 1) * rcb - addr;
            if ($urandom_range(0, 1) == 0) chunk += rcb;
            if (chunk > rd.bytes - rd.sent) chunk = rd.bytes - rd.sent;
            cpl_in_valid   <= 1'b1;
            cpl_left_valid <= 1'b1;
            cpl_left_hdr   <= cpl_hdr(rd, chunk, 1'b0);
            rd.sent += chunk;
            if (rd.sent == rd.bytes) begin
              peer_held -= rd.need;
              peer_live.delete(pick);
            end else begin
              peer_live[pick] = rd;
            end
          end
        end
      end
    end
  endtask

  task automatic offer_peer(input int first_byte, input int bytes);
    peer_rd_t rd;
    rd.rid = 16'h0300;
    rd.tag = next_tag;
    next_tag = next_tag + 10'd1;
    rd.first_byte = first_byte;
    rd.bytes = bytes;
    rd.need = 2 * blocks(first_byte, bytes);
    rd.sent = 0;
    rd.answer = 1'b1;
    offer = rd;
    peer_valid <= 1'b1;
    peer_hdr   <= read_hdr(rd, 1'b0);
  endtask

  // Completion timeout and link loss give back reads the device never answers
  task automatic forget_unanswered();
    peer_rd_t keep[$];
    foreach (peer_live[i]) begin
      if (peer_live[i].answer) begin
        keep.push_back(peer_live[i]);
      end else begin
        peer_held -= peer_live[i].need;
      end
    end
    peer_live = keep;
  endtask

  task automatic drain();
    own_rate  = 0;
    peer_rate = 0;
    cpl_rate  = 100;
    for (int c = 0; c < 4000; c++) begin
      step();
      if (!peer_valid && !own_valid && tag_head.size() == 0 && own_live.size() == 0
          && peer_live.size() == 0) begin
        break;
      end
    end
    repeat (4) step();
  endtask

  // Nothing leaks: a 4 KB peer read fits once every read has gone
  task automatic expect_empty(input string name);
    check(peer_live.size() == 0 && own_held == 0 && peer_held == 0, {name, ": model empty"});
    check(u_dut.own_r == '0 && u_dut.peer_r == '0, {name, ": room given back"});
    merge_ready <= 1'b0;
    peer_hdr <= read_hdr(
        '{
            rid: 16'h0300,
            tag: 10'h3FF,
            first_byte: 0,
            bytes: 4096,
            need: 128,
            sent: 0,
            answer: 1
        },
        1'b0
    );
    peer_valid <= 1'b1;
    @(posedge clk);
    check(peer_ok, {name, ": 4 KB peer read fits"});
    peer_valid <= 1'b0;
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // own reads alone never wait for room
    own_only = 1'b1;
    own_rate = 60;
    repeat (3000) step();
    own_only = 1'b0;
    drain();
    expect_empty("own_only");

    // peer reads of 512 bytes into a region that own reads nearly fill
    own_rate  = 80;
    peer_rate = 40;
    cpl_rate  = 10;
    max_read  = 512;
    repeat (6000) step();
    drain();
    expect_empty("peer_nearly_full");

    // every size up to 4 KB, errors and reports
    own_rate   = 30;
    peer_rate  = 30;
    cpl_rate   = 40;
    error_rate = 10;
    drop_rate  = 10;
    max_read   = 4096;
    repeat (8000) step();
    drain();
    expect_empty("sizes_errors_reports");
    error_rate = 0;
    drop_rate  = 0;
    max_read   = 512;

    // An own read that tdy_tag has not yet taken keeps its room when a peer
    // read arrives that fits the pool alone but not beside it: 100 lines of
    // a held peer read, 18 of the own read and 24 of the new peer read.
    begin
      int taken_before;
      cpl_rate = 0;
      offer_peer(0, 3200);
      for (int c = 0; c < 200 && peer_valid; c++) step();
      check(peer_held == 100, "offer_held: 100 lines held");
      tag_stall = 1'b1;
      repeat (2) step();
      track_busy[0] = 1'b1;
      own_valid <= 1'b1;
      own_lines <= 7'd9;
      own_track <= '0;
      step();
      check(own_offered, "offer_held: own read offered while tdy_tag is full");
      taken_before = peer_taken;
      offer_peer(64, 768);
      repeat (20) step();
      check(peer_taken == taken_before, "offer_held: peer read waits for the offered own read");
      tag_stall = 1'b0;
      drain();
      check(!own_valid && !peer_valid, "offer_held: both reads taken");
      expect_empty("offer_held");
    end

    // reads the device never answers come back within two timeout periods,
    // counted while no peer completion is held in the buffer
    peer_rate = 50;
    answer_rate = 60;
    cpl_rate = 30;
    repeat (1500) step();
    peer_rate = 0;
    own_rate  = 0;
    repeat (2) step();
    peer_valid <= 1'b0;
    forget_unanswered();
    drain();
    unanswered_room = int'(u_dut.peer_r);
    check(unanswered_room != 0, "timeout: reads left unanswered");
    cpl_in_valid <= 1'b1;
    cto_us <= TIMER_US_W'(CTO_US);
    repeat (3 * (CTO_US + 1) * TICK_CYCLES) step();
    check(int'(u_dut.peer_r) == unanswered_room, "timeout: room kept while a completion is held");
    cpl_left_valid <= 1'b1;
    cpl_left_hdr <= cpl_hdr(
        '{
            rid: 16'h0F00,
            tag: 10'h001,
            first_byte: 0,
            bytes: 128,
            need: 4,
            sent: 0,
            answer: 1
        },
        64,
        1'b0
    );
    repeat (2 * (CTO_US + 1) * TICK_CYCLES + SLOTS + 8) step();
    cto_us <= TIMER_US_W'(CTO_LONG_US);
    drain();
    expect_empty("timeout");

    // link loss while reads are held, with a completion of the old link
    // still read out
    answer_rate = 100;
    peer_rate = 50;
    own_rate = 40;
    cpl_rate = 5;
    repeat (1000) step();
    peer_rate = 0;
    own_rate  = 0;
    cpl_rate  = 0;
    repeat (2) step();
    peer_valid <= 1'b0;
    cpl_old <= 1'b1;
    dl_up <= 1'b0;
    flush = 1'b1;
    repeat (10) step();
    check(u_dut.peer_r != '0 || peer_taken == 0,
          "link_loss: held while the old completion is read");
    cpl_old <= 1'b0;
    foreach (peer_live[i]) peer_live[i].answer = 1'b0;
    forget_unanswered();
    repeat (SLOTS + 4) step();
    dl_up <= 1'b1;
    flush = 1'b0;
    drain();
    expect_empty("link_loss");

    // a completion after its room was given back changes nothing
    cpl_in_valid <= 1'b1;
    cpl_left_valid <= 1'b1;
    cpl_left_hdr <= cpl_hdr(
        '{
            rid: 16'h0301,
            tag: 10'h001,
            first_byte: 0,
            bytes: 64,
            need: 2,
            sent: 0,
            answer: 1
        },
        64,
        1'b0
    );
    @(posedge clk);
    cpl_in_valid   <= 1'b0;
    cpl_left_valid <= 1'b0;
    repeat (4) @(posedge clk);
    check(u_dut.peer_r == '0, "late completion: nothing given back twice");

    $display("peer reads %0d, own requests %0d, most lines held %0d of %0d", peer_taken, own_taken,
             max_held, POOL_LINES);
    check(peer_taken > 400 && own_taken > 600, "enough traffic");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "room tests failed");
    $finish;
  end

endmodule
