// One transmit queue: TLP entries in a FIFO and payload lines in a two-port RAM.
module tdy_ord_tx_queue
  import tdy_pkg::*;
  import tdy_ord_tx_pkg::*;
#(
    parameter int unsigned BEAT_W = MAC_W,
    parameter int unsigned LINES = 32,  // data lines, power of two, 0 keeps one DW in the entry
    parameter int unsigned HDRS = 16  // TLPs held, the partly received one included
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,       // empty everything, discard input from next cycle
    input logic i_drop_queued, // empty the queue, keep lines of popped TLPs

    input  logic         i_in_valid,
    input  tdy_tx_line_t i_in,
    output logic         o_in_ready,
    output logic         o_in_wait,   // a line waits for room
    output logic         o_enq,       // first line of a kept TLP accepted
    output logic         o_enq_ro,

    output logic          o_head_valid,
    output tdy_tx_entry_t o_head,
    input  logic          i_pop,

    // verilator lint_off UNUSEDSIGNAL
    // Pointers are wider than a small queue needs, and the NP queue has no RAM.
    input  logic                  i_rd_en,
    input  logic [LINE_PTR_W-1:0] i_rd_addr,
    output logic [    LINE_W-1:0] o_rd_data,
    input  logic                  i_release,     // lines before i_release_ptr have been read
    input  logic [LINE_PTR_W-1:0] i_release_ptr
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_W / 32);
  localparam int unsigned RAM_LINES = (LINES > 0) ? LINES : 2;
  localparam int unsigned PTR_W = $clog2(RAM_LINES);
  localparam int unsigned COUNT_W = $clog2(HDRS + 1);
  localparam logic [COUNT_W-1:0] HDRS_FULL = COUNT_W'(HDRS);
  localparam logic [PTR_W:0] LINES_FULL = (PTR_W + 1)'(LINES);

  logic [PTR_W:0] wptr_r;
  logic [PTR_W:0] rptr_r;
  logic [PTR_W:0] popped_ptr_r;  // end of the last popped TLP

  // ENTRY OF THE ARRIVING TLP
  // A header with TD set comes from a peer line, which carries the received
  // digest right after its payload. That DW is sent and stored like payload
  // but takes no data credit.
  tdy_tlp_hdr_t in_hdr;
  logic in_has_data;
  logic in_stored;  // lines of the TLP go into the data RAM
  logic [TLP_DW_W-1:0] in_payload_dw;
  logic [TLP_DW_W-1:0] in_data_dw;
  tdy_tx_entry_t in_entry;

  assign in_hdr = i_in.hdr;
  assign in_has_data = tdy_fmt_has_data(in_hdr.dw0.fmt);
  assign in_stored = in_has_data || in_hdr.dw0.td;

  always_comb begin
    in_payload_dw = '0;
    if (in_has_data) begin
      in_payload_dw = (in_hdr.dw0.length == '0) ? TLP_DW_W'(1024) : TLP_DW_W'(in_hdr.dw0.length);
    end

    in_data_dw = in_payload_dw + TLP_DW_W'(in_hdr.dw0.td);

    in_entry = '0;
    in_entry.hdr = in_hdr;
    in_entry.hdr_4dw = tdy_fmt_is_4dw(in_hdr.dw0.fmt);
    in_entry.peer = i_in.peer;
    in_entry.total_dw = in_data_dw + (in_entry.hdr_4dw ? TLP_DW_W'(4) : TLP_DW_W'(3));
    in_entry.beats = BEATS_W'((in_entry.total_dw + TLP_DW_W'(BEAT_W / 32 - 1)) >> BEAT_SHIFT);
    in_entry.data_credits = DATA_FC_W'((in_payload_dw + TLP_DW_W'(3)) >> 2);
    if (LINES > 0) begin
      in_entry.lines = TLP_LINES_W'((in_data_dw + TLP_DW_W'(15)) >> 4);
    end
    if (LINES == 0) begin
      in_entry.first_dw = i_in.data[31:0];
    end
    in_entry.start = LINE_PTR_W'(wptr_r);
  end

  // INPUT FRAMING
  logic ready_r;
  logic discard_r;
  logic in_tlp_r;
  logic drop_r;
  logic stored_r;
  tdy_tx_entry_t build_r;
  logic accept;
  logic drop_line;
  logic abort;
  logic keep_sop;
  logic keep_eop;
  logic write_line;
  logic in_tlp_nxt;
  logic drop_nxt;

  assign accept = i_in_valid && ready_r;

  always_comb begin
    drop_line = discard_r || i_flush || i_drop_queued;
    if (!i_in.sop) begin
      drop_line = drop_line || drop_r || !in_tlp_r;
    end
  end

  // A cut line ends a peer TLP whose source port was lost before its last
  // line. Nothing of a TLP leaves before its last line is in, so the lines
  // written so far are given back and the TLP is never entered.
  assign abort      = accept && i_in.cut && !i_in.sop && !drop_line;
  assign keep_sop   = accept && i_in.sop && !drop_line;
  assign keep_eop   = accept && i_in.eop && !drop_line && !abort;
  assign write_line = (LINES > 0) && accept && !drop_line && !abort
      && (i_in.sop ? in_stored : stored_r);

  // A flush in the middle of a TLP drops the rest of it, because those lines
  // arrive without a first line.
  always_comb begin
    in_tlp_nxt = in_tlp_r;
    drop_nxt   = drop_r;
    if (accept) begin
      in_tlp_nxt = !i_in.eop;
      drop_nxt   = drop_line;
    end
    if (i_flush || i_drop_queued) begin
      drop_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_tlp_r  <= 1'b0;
      drop_r    <= 1'b0;
      stored_r  <= 1'b0;
      discard_r <= 1'b0;
    end else begin
      in_tlp_r  <= in_tlp_nxt;
      drop_r    <= drop_nxt;
      discard_r <= i_flush;
      if (accept && i_in.sop) begin
        stored_r <= in_stored;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (keep_sop) begin
      build_r <= in_entry;
    end
  end

  // LINE POINTERS
  logic [PTR_W:0] wptr_nxt;
  logic [PTR_W:0] rptr_nxt;
  logic [PTR_W:0] used_nxt;
  logic room_nxt;

  always_comb begin
    wptr_nxt = wptr_r + (PTR_W + 1)'(write_line);
    rptr_nxt = i_release ? i_release_ptr[PTR_W:0] : rptr_r;
    if (abort) begin
      wptr_nxt = build_r.start[PTR_W:0];
    end
    if (i_flush) begin
      wptr_nxt = '0;
      rptr_nxt = '0;
    end else if (i_drop_queued) begin
      wptr_nxt = popped_ptr_r;
    end
    used_nxt = wptr_nxt - rptr_nxt;
    room_nxt = (LINES == 0) || (used_nxt != LINES_FULL);
  end

  // ENTRY FIFO
  tdy_tx_entry_t push_entry;
  logic fifo_push;
  logic fifo_push_ready;
  logic fifo_pop_valid;
  tdy_tx_entry_t fifo_pop_entry;
  logic fifo_pop;
  logic [COUNT_W-1:0] fifo_count;

  always_comb begin
    push_entry = i_in.sop ? in_entry : build_r;
    push_entry.stop = LINE_PTR_W'(wptr_r + (PTR_W + 1)'(write_line));
  end

  assign fifo_push = keep_eop;

  tdy_fifo #(
      .WIDTH($bits(tdy_tx_entry_t)),
      .DEPTH(HDRS)
  ) u_entries (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush || i_drop_queued),
      .i_push_valid(fifo_push),
      .i_push_data (push_entry),
      .o_push_ready(fifo_push_ready),
      .o_pop_valid (fifo_pop_valid),
      .o_pop_data  (fifo_pop_entry),
      .i_pop_ready (fifo_pop),
      .o_count     (fifo_count)
  );

  // HEAD REGISTER
  logic head_valid_r;
  tdy_tx_entry_t head_r;
  logic head_load;

  assign head_load = !head_valid_r || i_pop;
  assign fifo_pop  = head_load && !i_flush && !i_drop_queued;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_drop_queued) begin
      head_valid_r <= 1'b0;
    end else if (head_load) begin
      head_valid_r <= fifo_pop_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop && fifo_pop_valid) begin
      head_r <= fifo_pop_entry;
    end
  end

  // TLP COUNT AND READY
  logic [COUNT_W-1:0] tlp_count_r;
  logic [COUNT_W-1:0] tlp_count_nxt;
  logic ready_nxt;

  always_comb begin
    tlp_count_nxt = tlp_count_r + COUNT_W'(keep_sop) - COUNT_W'(abort) - COUNT_W'(i_pop);
    if (i_flush || i_drop_queued) begin
      tlp_count_nxt = '0;
    end
    ready_nxt = i_flush || (in_tlp_nxt && drop_nxt) ||
        (room_nxt && (in_tlp_nxt || tlp_count_nxt != HDRS_FULL));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r       <= '0;
      rptr_r       <= '0;
      popped_ptr_r <= '0;
      tlp_count_r  <= '0;
      ready_r      <= 1'b0;
    end else begin
      wptr_r      <= wptr_nxt;
      rptr_r      <= rptr_nxt;
      tlp_count_r <= tlp_count_nxt;
      ready_r     <= ready_nxt;
      if (i_flush) begin
        popped_ptr_r <= '0;
      end else if (i_pop) begin
        popped_ptr_r <= head_r.stop[PTR_W:0];
      end
    end
  end

  // DATA RAM
  if (LINES > 0) begin : g_ram
    tdy_ram_1r1w #(
        .WIDTH(LINE_W),
        .DEPTH(LINES)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (write_line),
        .i_waddr(wptr_r[PTR_W-1:0]),
        .i_wdata(i_in.data),
        .i_re   (i_rd_en),
        .i_raddr(i_rd_addr[PTR_W-1:0]),
        .o_rdata(o_rd_data)
    );
  end else begin : g_no_ram
    assign o_rd_data = '0;
  end

  // OUTPUTS
  assign o_in_ready   = ready_r;
  assign o_in_wait    = i_in_valid && !ready_r;
  // A peer TLP is counted for ordering at its last line, as it may still be
  // cut before then. Only reads and completions of its own source are held
  // behind it, and tdy_p2p releases those after its last line.
  assign o_enq        = (i_in.sop ? i_in.peer : build_r.peer) ? keep_eop : keep_sop;
  assign o_enq_ro     = i_in.sop ? in_hdr.dw0.ro : build_r.hdr.dw0.ro;
  assign o_head_valid = head_valid_r;
  assign o_head       = head_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [TLP_LINES_W-1:0] lines_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_seen_r <= '0;
    end else if (write_line) begin
      lines_seen_r <= i_in.eop ? '0 : (i_in.sop ? TLP_LINES_W'(1) : lines_seen_r + 1'b1);
    end else if (accept && i_in.eop) begin
      lines_seen_r <= '0;
    end
  end

  a_entry_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_push_ready);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tlp_count_r <= HDRS_FULL);

  a_fifo_within_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fifo_count + COUNT_W'(head_valid_r) <= tlp_count_r);

  a_lines_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wptr_r - rptr_r) <= LINES_FULL);

  a_pop_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> head_valid_r);

  a_pop_not_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pop && i_drop_queued));

  a_abort_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    abort |-> in_tlp_r && !drop_r && i_in.eop && build_r.peer);

  a_first_line_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (i_in.sop != in_tlp_r));

  if (LINES == 0) begin : g_single_line
    a_single_line_queue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      keep_sop |-> i_in.eop && in_entry.total_dw <= TLP_DW_W'(5));
  end else begin : g_multi_line
    a_lines_match_length :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      keep_eop && (i_in.sop ? in_stored : stored_r) |->
        (i_in.sop ? TLP_LINES_W'(1) : lines_seen_r + 1'b1) ==
        (i_in.sop ? in_entry.lines : build_r.lines));
  end

  if (LINES > 0) begin : g_release_check
    a_release_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release && !i_flush |-> i_release_ptr[PTR_W:0] == rptr_r + 1'b1);
  end

  a_ready_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_line |-> (wptr_r - rptr_r) < LINES_FULL);
`endif

endmodule
