// Transmit side of the link layer: framing, LCRC, replay buffer and replay.
module tdy_dll_tx
  import tdy_pkg::*;
#(
    parameter int unsigned BEAT_W = MAC_W,  // 256 or 512
    parameter int unsigned REPLAY_BYTES = 16384  // replay buffer, BEAT_W / 8 bytes a line
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active, // DL_Active, low clears every pointer

    // TLPs from tdy_ord_tx
    input  logic         i_tx_valid,
    input  tdy_tx_beat_t i_tx,
    output logic         o_tx_ready,

    // Ack and Nak from the receive side
    input logic             i_acknak_valid,
    input logic             i_acknak_nak,
    input logic [SEQ_W-1:0] i_acknak_seq,
    input logic [     15:0] i_replay_timer_cycles,

    // Output FIFO head
    output logic           o_beat_valid,
    output tdy_link_beat_t o_beat,
    input  logic           i_beat_pop,
    input  logic           i_mac_taken,   // the MAC takes the beat of the output register

    // Sequence state for the record of peer reads
    output logic [SEQ_W-1:0] o_next_seq,
    output logic [SEQ_W-1:0] o_ackd_seq,

    // Events
    output logic o_retrain_req,
    output logic o_replay_timeout,
    output logic o_replay_rollover,
    output logic o_dl_protocol
);

  localparam int unsigned DWORDS = BEAT_W / 32;
  localparam int unsigned END_W = $clog2(DWORDS);
  localparam int unsigned DW_COUNT_W = $clog2(DWORDS + 1);
  localparam int unsigned REPLAY_LINES = REPLAY_BYTES / (BEAT_W / 8);
  localparam int unsigned LINE_AW = $clog2(REPLAY_LINES);
  localparam int unsigned PTR_W = LINE_AW + 1;  // line pointer with wrap bit
  localparam int unsigned SLOTS = REPLAY_LINES;  // start table, a TLP takes one line or more
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned OUT_DEPTH = (BEAT_W == 512) ? 7 : 8;  // 7 keeps the FIFO in flops
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ROOM_W = 13;  // line arithmetic without wrap
  localparam int unsigned MAX_TLP_DW = 1031;  // 1029 DWs plus token and LCRC
  localparam int unsigned MAX_TLP_LINES = (MAX_TLP_DW + DWORDS - 1) / DWORDS;
  localparam int unsigned LEFT_W = $clog2(MAX_TLP_LINES + 1);
  localparam logic [SEQ_W-1:0] SEQ_ONE = SEQ_W'(1);

  typedef struct packed {
    logic               valid;
    logic               sop;
    logic               eop;
    logic [END_W-1:0]   end_dw;  // LCRC position on the end beat
    logic [LINE_AW-1:0] addr;
    logic [BEAT_W-1:0]  data;
  } stage_t;

  // Beat as kept in the output FIFO and the replay buffer
  typedef struct packed {
    logic              sop;
    logic              eop;
    logic [END_W-1:0]  end_dw;
    logic [BEAT_W-1:0] data;
  } beat_t;

  function automatic logic [ROOM_W-1:0] tlp_lines(input logic [10:0] len_dw);
    logic [ROOM_W-1:0] total;
    total = ROOM_W'(len_dw) + ROOM_W'(2 + DWORDS - 1);
    return total >> END_W;
  endfunction

  if (BEAT_W != 256 && BEAT_W != 512) begin : g_width_err
    $fatal(1, "tdy_dll_tx: BEAT_W is %0d, only 256 and 512 are built", BEAT_W);
    tdy_dll_tx_beat_width_unsupported u_beat_width_unsupported ();
  end

  // The window of unacknowledged TLPs must stay below half the sequence space.
  if ((REPLAY_LINES & (REPLAY_LINES - 1)) != 0 || REPLAY_LINES < 8 || REPLAY_LINES > 2048)
  begin : g_lines_err
    $fatal(1, "tdy_dll_tx: %0d replay lines, a power of 2 from 8 to 2048 is needed", REPLAY_LINES);
    tdy_dll_tx_replay_lines_unsupported u_replay_lines_unsupported ();
  end

  logic clear;
  assign clear = !i_rst_n || !i_active;

  // INPUT BEAT AT THE WIDTH OF THIS INSTANCE
  logic [BEAT_W-1:0] in_data;
  logic [ END_W-1:0] in_end_dw;

  assign in_data   = i_tx.data[BEAT_W-1:0];
  assign in_end_dw = i_tx.end_dw[END_W-1:0];

  // SEQUENCE AND ACK STATE
  // An Ack or Nak is judged against the TLPs sent, not those accepted, so a
  // TLP still in the pipeline or the output FIFO can never be purged.
  logic [SEQ_W-1:0] next_seq_r;  // NEXT_TRANSMIT_SEQ
  logic [SEQ_W-1:0] ackd_seq_r;  // ACKD_SEQ
  logic [SEQ_W-1:0] sent_seq_r;  // last TLP whose end beat left the FIFO
  logic [SEQ_W-1:0] held;
  logic [SEQ_W-1:0] sent;
  logic [SEQ_W-1:0] ack_distance;
  logic             ack_in_window;
  logic             ack_progress;
  logic             nak_replay;
  logic [SEQ_W-1:0] ackd_seq_nxt;

  assign held = next_seq_r - ackd_seq_r - SEQ_ONE;
  assign sent = sent_seq_r - ackd_seq_r;
  assign ack_distance = i_acknak_seq - ackd_seq_r;
  assign ack_in_window = ack_distance <= sent;
  assign ack_progress = i_acknak_valid && ack_in_window && (ack_distance != '0);
  assign nak_replay = i_acknak_valid && ack_in_window && i_acknak_nak && (ack_distance != held);
  assign ackd_seq_nxt = (i_acknak_valid && ack_in_window) ? i_acknak_seq : ackd_seq_r;

  // INPUT ACCEPTANCE
  // The token shifts the TLP by one DW, so an end in one of the last two DWs
  // of a beat leaves the LCRC, and perhaps the last DW, for one more beat.
  logic               ready_r;
  logic               accept;
  logic               accept_sop;
  logic               extra_next;
  logic               in_tlp_r;
  logic               extra_r;  // one more output beat owed for the LCRC
  logic               extra_carry_r;  // that beat also carries the last TLP DW
  logic [       31:0] carry_r;
  logic [  PTR_W-1:0] alloc_r;
  logic [LINE_AW-1:0] beat_addr_r;
  logic [       10:0] total_dw;
  logic [       31:0] token;
  logic [ ROOM_W-1:0] head_lines;

  assign accept = i_tx_valid && ready_r;
  assign accept_sop = accept && i_tx.sop;
  assign extra_next = accept && i_tx.eop && (in_end_dw >= END_W'(DWORDS - 2));
  assign total_dw = i_tx.len_dw + 11'd2;
  assign token = {
    next_seq_r[7:0], 4'h0, next_seq_r[11:8], 1'b0, total_dw[10:4], total_dw[3:0], 4'hF
  };
  assign head_lines = tlp_lines(i_tx.len_dw);

  always_ff @(posedge i_clk) begin
    if (clear) begin
      in_tlp_r <= 1'b0;
      extra_r <= 1'b0;
      extra_carry_r <= 1'b0;
      next_seq_r <= '0;
      alloc_r <= '0;
      beat_addr_r <= '0;
    end else begin
      if (accept) begin
        in_tlp_r <= !i_tx.eop;
      end
      extra_r <= extra_next;
      extra_carry_r <= extra_next && (in_end_dw == END_W'(DWORDS - 1));
      if (accept_sop) begin
        next_seq_r <= next_seq_r + SEQ_ONE;
        alloc_r <= alloc_r + PTR_W'(head_lines);
        beat_addr_r <= alloc_r[LINE_AW-1:0] + LINE_AW'(1);
      end else if (accept || extra_r) begin
        beat_addr_r <= beat_addr_r + LINE_AW'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      carry_r <= in_data[BEAT_W-1-:32];
    end
  end

  // STAGE 1: TOKEN SHIFT
  stage_t                  s1_nxt;
  stage_t                  s1_r;
  stage_t                  s2_r;
  stage_t                  s3_r;
  logic   [DW_COUNT_W-1:0] s1_dwords_nxt;
  logic   [DW_COUNT_W-1:0] s1_dwords_r;

  always_comb begin
    s1_nxt = '0;
    s1_dwords_nxt = '0;
    if (extra_r) begin
      s1_nxt.valid = 1'b1;
      s1_nxt.eop = 1'b1;
      s1_nxt.addr = beat_addr_r;
      s1_nxt.data = {{(BEAT_W - 32) {1'b0}}, extra_carry_r ? carry_r : 32'h0};
      s1_nxt.end_dw = extra_carry_r ? END_W'(1) : END_W'(0);
      s1_dwords_nxt = extra_carry_r ? DW_COUNT_W'(1) : DW_COUNT_W'(0);
    end else if (accept) begin
      s1_nxt.valid = 1'b1;
      s1_nxt.sop   = i_tx.sop;
      s1_nxt.addr  = i_tx.sop ? alloc_r[LINE_AW-1:0] : beat_addr_r;
      s1_nxt.data  = {in_data[BEAT_W-33:0], i_tx.sop ? token : carry_r};
      if (i_tx.eop && !extra_next) begin
        s1_nxt.eop = 1'b1;
        s1_nxt.end_dw = in_end_dw + END_W'(2);
        s1_dwords_nxt = DW_COUNT_W'(in_end_dw) + DW_COUNT_W'(2);
      end else begin
        s1_dwords_nxt = DW_COUNT_W'(DWORDS);
      end
    end
  end

  // STAGES 2 AND 3: LCRC
  logic [31:0] lcrc_state;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      s1_r.valid <= 1'b0;
      s2_r.valid <= 1'b0;
      s3_r.valid <= 1'b0;
    end else begin
      s1_r.valid <= s1_nxt.valid;
      s2_r.valid <= s1_r.valid;
      s3_r.valid <= s2_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r.sop <= s1_nxt.sop;
    s1_r.eop <= s1_nxt.eop;
    s1_r.end_dw <= s1_nxt.end_dw;
    s1_r.addr <= s1_nxt.addr;
    s1_r.data <= s1_nxt.data;
    s1_dwords_r <= s1_dwords_nxt;
    s2_r.sop <= s1_r.sop;
    s2_r.eop <= s1_r.eop;
    s2_r.end_dw <= s1_r.end_dw;
    s2_r.addr <= s1_r.addr;
    s2_r.data <= s1_r.data;
    s3_r.sop <= s2_r.sop;
    s3_r.eop <= s2_r.eop;
    s3_r.end_dw <= s2_r.end_dw;
    s3_r.addr <= s2_r.addr;
    s3_r.data <= s2_r.data;
  end

  tdy_crc32 #(
      .DWORDS    (DWORDS),
      .SKIP_BYTES(2)
  ) u_lcrc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (s1_r.valid),
      .i_start (s1_r.sop),
      .i_data  (s1_r.data),
      .i_dwords(s1_dwords_r),
      .o_state (lcrc_state)
  );

  beat_t new_beat;

  always_comb begin
    new_beat.sop = s3_r.sop;
    new_beat.eop = s3_r.eop;
    new_beat.end_dw = s3_r.eop ? s3_r.end_dw : END_W'(DWORDS - 1);
    new_beat.data = s3_r.data;
    if (s3_r.eop) begin
      new_beat.data[32*s3_r.end_dw+:32] = ~lcrc_state;
    end
  end

  // START TABLE AND OLDEST LINE
  // The table is read for the next ACKD_SEQ, so its output matches ACKD_SEQ
  // as registered. An entry written in the reading cycle is bypassed.
  logic [SEQ_W-1:0] oldest_seq_nxt;
  logic [PTR_W-1:0] start_rdata;
  logic             bypass_r;
  logic [PTR_W-1:0] bypass_ptr_r;
  logic [PTR_W-1:0] oldest;

  assign oldest_seq_nxt = ackd_seq_nxt + SEQ_ONE;

  tdy_ram_1r1w #(
      .WIDTH(PTR_W),
      .DEPTH(SLOTS)
  ) u_start_table (
      .i_clk  (i_clk),
      .i_we   (accept_sop),
      .i_waddr(next_seq_r[SLOT_W-1:0]),
      .i_wdata(alloc_r),
      .i_re   (1'b1),
      .i_raddr(oldest_seq_nxt[SLOT_W-1:0]),
      .o_rdata(start_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (clear) begin
      bypass_r <= 1'b1;
      bypass_ptr_r <= '0;
    end else begin
      bypass_r <= (oldest_seq_nxt == next_seq_r);
      bypass_ptr_r <= alloc_r;
    end
  end

  assign oldest = bypass_r ? bypass_ptr_r : start_rdata;

  // REPLAY CONTROL
  logic                   replay_req_r;
  logic                   replay_run_r;
  logic                   replay_restart_r;
  logic [      PTR_W-1:0] read_ptr_r;
  logic [      PTR_W-1:0] read_end_r;
  logic                   read_valid_r;
  logic [     LEFT_W-1:0] read_left_r;  // lines left in the TLP being read
  logic [      END_W-1:0] read_end_dw_r;
  logic [     BEAT_W-1:0] ram_rdata;
  logic                   pipe_empty;
  logic                   replay_start;
  logic                   replay_begin;
  logic                   replay_stop;
  logic                   replay_done;
  logic                   read_issue;
  logic [           15:0] timer_r;
  logic                   timer_running;
  logic                   timer_expire;
  logic [            1:0] replay_num_r;
  logic [            1:0] replay_num_base;
  logic                   rollover;
  logic [OUT_COUNT_W-1:0] out_count;

  assign pipe_empty = !ready_r && !in_tlp_r && !extra_r && !s1_r.valid && !s2_r.valid && !s3_r.valid;
  assign replay_start = replay_req_r && !replay_run_r && pipe_empty;
  assign replay_begin = replay_start && (held != '0);

  assign timer_running = (held != '0) && !replay_req_r && !replay_run_r;
  assign timer_expire = timer_running && !ack_progress && (timer_r >= i_replay_timer_cycles);

  assign replay_num_base = ack_progress ? 2'd0 : replay_num_r;
  assign rollover = replay_begin && (replay_num_base == 2'd3);

  // Read data side: boundaries come from the token length in each first line
  beat_t              replay_beat;
  logic               read_first;
  logic  [      10:0] read_len;
  logic  [LEFT_W-1:0] read_lines;
  logic  [LEFT_W-1:0] read_left_nxt;

  assign read_first = (read_left_r == '0);
  assign read_len   = {ram_rdata[14:8], ram_rdata[7:4]};
  assign read_lines = LEFT_W'((ROOM_W'(read_len) + ROOM_W'(DWORDS - 1)) >> END_W);

  always_comb begin
    replay_beat.data = ram_rdata;
    replay_beat.sop  = read_first;
    if (read_first) begin
      replay_beat.eop = (read_lines == LEFT_W'(1));
      replay_beat.end_dw = END_W'(read_len - 11'd1);
      read_left_nxt = read_lines - LEFT_W'(1);
    end else begin
      replay_beat.eop = (read_left_r == LEFT_W'(1));
      replay_beat.end_dw = read_end_dw_r;
      read_left_nxt = read_left_r - LEFT_W'(1);
    end
    if (!replay_beat.eop) begin
      replay_beat.end_dw = END_W'(DWORDS - 1);
    end
  end

  // A Nak during a replay stops the reads after the TLP being read.
  assign replay_stop = read_valid_r && replay_beat.eop && replay_restart_r;
  assign read_issue = replay_run_r && !replay_stop && (read_ptr_r != read_end_r)
      && ((OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(read_valid_r) < (OUT_COUNT_W + 1)'(OUT_DEPTH));
  assign replay_done = replay_run_r && !read_valid_r && (read_ptr_r == read_end_r);

  always_ff @(posedge i_clk) begin
    if (clear) begin
      ackd_seq_r <= '1;
      replay_req_r <= 1'b0;
      replay_run_r <= 1'b0;
      replay_restart_r <= 1'b0;
      read_ptr_r <= '0;
      read_end_r <= '0;
      read_valid_r <= 1'b0;
      read_left_r <= '0;
      read_end_dw_r <= '0;
      timer_r <= '0;
      replay_num_r <= '0;
    end else begin
      ackd_seq_r   <= ackd_seq_nxt;
      read_valid_r <= read_issue;

      // requests
      if (replay_run_r) begin
        if (nak_replay) begin
          replay_restart_r <= 1'b1;
        end
      end else if (nak_replay || timer_expire) begin
        replay_req_r <= 1'b1;
      end

      // start, stop and end
      if (replay_start) begin
        replay_req_r <= 1'b0;
        replay_run_r <= replay_begin;
        read_ptr_r   <= oldest;
        read_end_r   <= alloc_r;
        read_left_r  <= '0;
      end else if (replay_stop) begin
        replay_run_r <= 1'b0;
        replay_restart_r <= 1'b0;
        replay_req_r <= 1'b1;
      end else if (replay_done) begin
        replay_run_r <= 1'b0;
        if (replay_restart_r) begin
          replay_restart_r <= 1'b0;
          replay_req_r <= 1'b1;
        end
      end
      if (read_issue) begin
        read_ptr_r <= read_ptr_r + PTR_W'(1);
      end
      if (read_valid_r) begin
        read_left_r <= read_left_nxt;
        if (read_first) begin
          read_end_dw_r <= END_W'(read_len - 11'd1);
        end
      end

      // replay timer and REPLAY_NUM
      if (!timer_running || ack_progress || timer_expire) begin
        timer_r <= '0;
      end else if (timer_r != '1) begin
        timer_r <= timer_r + 16'd1;
      end
      if (replay_begin) begin
        replay_num_r <= rollover ? 2'd0 : replay_num_base + 2'd1;
      end else begin
        replay_num_r <= replay_num_base;
      end
    end
  end

  // REPLAY BUFFER
  logic ram_write;

  assign ram_write = s3_r.valid;

  tdy_ram_1p #(
      .WIDTH(BEAT_W),
      .DEPTH(REPLAY_LINES)
  ) u_replay_ram (
      .i_clk  (i_clk),
      .i_en   (ram_write || read_issue),
      .i_we   (ram_write),
      .i_addr (ram_write ? s3_r.addr : read_ptr_r[LINE_AW-1:0]),
      .i_wdata(new_beat.data),
      .o_rdata(ram_rdata)
  );

  // OUTPUT FIFO
  typedef struct packed {
    logic  fresh;  // first transmission, not a replay
    beat_t beat;
  } out_entry_t;

  logic       out_push;
  logic       out_push_ready;
  out_entry_t out_push_entry;
  out_entry_t out_pop_entry;
  logic       sent_end;

  assign out_push = s3_r.valid || read_valid_r;
  assign out_push_entry.fresh = s3_r.valid;
  assign out_push_entry.beat = s3_r.valid ? new_beat : replay_beat;

  tdy_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (!i_active),
      .i_push_valid(out_push),
      .i_push_data (out_push_entry),
      .o_push_ready(out_push_ready),
      .o_pop_valid (o_beat_valid),
      .o_pop_data  (out_pop_entry),
      .i_pop_ready (i_beat_pop),
      .o_count     (out_count)
  );

  // Bits above the beat of this instance are driven to zero.
  always_comb begin
    o_beat = '0;
    o_beat.sop = out_pop_entry.beat.sop;
    o_beat.eop = out_pop_entry.beat.eop;
    o_beat.end_dw = LINK_END_W'(out_pop_entry.beat.end_dw);
    o_beat.data[BEAT_W-1:0] = out_pop_entry.beat.data;
  end

  // New TLPs leave in sequence order, so counting their end beats as the MAC
  // takes them gives the sequence number of the last one sent. The MAC output
  // register holds one beat, and its flag follows it.
  logic mac_fresh_end_r;

  assign sent_end = i_mac_taken && mac_fresh_end_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      sent_seq_r <= '1;
      mac_fresh_end_r <= 1'b0;
    end else begin
      if (sent_end) begin
        sent_seq_r <= sent_seq_r + SEQ_ONE;
      end
      if (i_beat_pop) begin
        mac_fresh_end_r <= out_pop_entry.fresh && out_pop_entry.beat.eop;
      end else if (i_mac_taken) begin
        mac_fresh_end_r <= 1'b0;
      end
    end
  end

  // READY
  // Beats that will reach the FIFO are counted before the next one is taken,
  // so the FIFO covers the refill latency and a TLP never starves on the MAC.
  // Two places are kept, because an accepted end beat may force an extra
  // beat in the cycle after, whatever o_tx_ready says.
  logic [OUT_COUNT_W+1:0] pending_beats;
  logic                   fifo_ok;
  logic                   in_tlp_nxt;
  logic [      SEQ_W-1:0] held_after;
  logic                   held_ok;
  logic [     ROOM_W-1:0] used_now;
  logic [     ROOM_W-1:0] used_with_head;
  logic [     ROOM_W-1:0] used_after;
  logic                   room_any;
  logic                   room_head;
  logic                   replay_hold;
  logic                   ready_nxt;

  assign pending_beats = (OUT_COUNT_W + 2)'(out_count) + (OUT_COUNT_W + 2)'(s1_r.valid)
      + (OUT_COUNT_W + 2)'(s2_r.valid) + (OUT_COUNT_W + 2)'(s3_r.valid)
      + (OUT_COUNT_W + 2)'(s1_nxt.valid) + (OUT_COUNT_W + 2)'(read_valid_r);
  assign fifo_ok = pending_beats + (OUT_COUNT_W + 2)'(2) <= (OUT_COUNT_W + 2)'(OUT_DEPTH);
  assign in_tlp_nxt = accept ? !i_tx.eop : in_tlp_r;
  assign held_after = held + SEQ_W'(accept_sop);
  assign held_ok = held_after < SEQ_W'(SLOTS - 1);
  // One adder serves both tests: the head just accepted, or the head waiting.
  assign used_now = ROOM_W'(PTR_W'(alloc_r - oldest));
  assign used_with_head = used_now + head_lines;
  assign used_after = accept_sop ? used_with_head : used_now;
  assign room_any = (REPLAY_LINES >= MAX_TLP_LINES)
      && (used_after <= ROOM_W'(REPLAY_LINES - MAX_TLP_LINES));
  assign room_head = i_tx_valid && i_tx.sop && !accept && (used_with_head <= ROOM_W'(REPLAY_LINES));
  assign replay_hold = replay_req_r || replay_run_r || nak_replay || timer_expire;
  assign ready_nxt = !extra_next && fifo_ok
      && (in_tlp_nxt || (!replay_hold && held_ok && (room_any || room_head)));

  always_ff @(posedge i_clk) begin
    if (clear) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= ready_nxt;
    end
  end

  assign o_tx_ready = ready_r;
  assign o_next_seq = next_seq_r;
  assign o_ackd_seq = ackd_seq_r;

  // EVENTS
  logic retrain_r;
  logic timeout_r;
  logic rollover_r;
  logic protocol_r;

  always_ff @(posedge i_clk) begin
    if (clear) begin
      retrain_r  <= 1'b0;
      timeout_r  <= 1'b0;
      rollover_r <= 1'b0;
      protocol_r <= 1'b0;
    end else begin
      retrain_r  <= rollover;
      timeout_r  <= timer_expire;
      rollover_r <= rollover;
      protocol_r <= i_acknak_valid && !ack_in_window;
    end
  end

  assign o_retrain_req = retrain_r;
  assign o_replay_timeout = timeout_r;
  assign o_replay_rollover = rollover_r;
  assign o_dl_protocol = protocol_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off UNUSEDSIGNAL
  // The upper end_dw bit of a 256-bit instance is read only here.
  logic [LINK_END_W-1:0] tx_end_dw;
  // verilator lint_on UNUSEDSIGNAL
  assign tx_end_dw = i_tx.end_dw;

  a_input_end_in_beat :
  assert property (@(posedge i_clk) disable iff (clear)
      accept && i_tx.eop |-> 32'(tx_end_dw) < DWORDS);

  a_input_length :
  assert property (@(posedge i_clk) disable iff (clear)
      accept_sop |-> i_tx.len_dw != '0 && 32'(i_tx.len_dw) <= MAX_TLP_DW - 2);

  a_no_write_in_replay :
  assert property (@(posedge i_clk) disable iff (clear) ram_write |-> !replay_run_r && !read_valid_r);

  a_ram_one_access :
  assert property (@(posedge i_clk) disable iff (clear) !(ram_write && read_issue));

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (clear) out_push |-> out_push_ready);

  a_one_push_source :
  assert property (@(posedge i_clk) disable iff (clear) !(s3_r.valid && read_valid_r));

  a_no_accept_on_extra :
  assert property (@(posedge i_clk) disable iff (clear) extra_r |-> !accept);

  a_extra_follows_end :
  assert property (@(posedge i_clk) disable iff (clear) extra_r |-> !in_tlp_r);

  a_input_no_gap :
  assert property (@(posedge i_clk) disable iff (clear) in_tlp_r |-> i_tx_valid);

  a_input_sop :
  assert property (@(posedge i_clk) disable iff (clear) accept |-> (i_tx.sop == !in_tlp_r));

  a_ackd_in_window :
  assert property (@(posedge i_clk) disable iff (clear)
      ackd_seq_nxt != ackd_seq_r |-> SEQ_W'(ackd_seq_nxt - ackd_seq_r) <= held);

  a_sent_inside_held :
  assert property (@(posedge i_clk) disable iff (clear) sent <= held);

  a_held_bound :
  assert property (@(posedge i_clk) disable iff (clear) held < SEQ_W'(SLOTS));

  a_used_bound :
  assert property (@(posedge i_clk) disable iff (clear) used_now <= ROOM_W'(REPLAY_LINES));

  a_no_new_tlp_in_replay :
  assert property (@(posedge i_clk) disable iff (clear) replay_run_r |-> !accept_sop);

  a_replay_line_count :
  assert property (@(posedge i_clk) disable iff (clear)
      read_valid_r && read_first |-> read_lines != '0 && 32'(read_lines) <= MAX_TLP_LINES);
`endif

endmodule
