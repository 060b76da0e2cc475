// Inbound host reads of one port: window lookup, burst split, AXI reads into the read-return buffer.
module tdy_inb_rd
  import tdy_pkg::*;
  import tdy_inb_rd_pkg::*;
#(
    parameter int unsigned PORT = 0,  // root port number, for the Completer ID device field
    parameter int unsigned RDBUF_BYTES = 65536,  // read-return buffer, LINE_BYTES per line
    parameter int unsigned READ_SLOTS = 128
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_dl_up,
    input logic            i_contained,
    // verilator lint_off UNUSEDSIGNAL
    // Only the inbound windows, MAX_BURST and the root bus are used here.
    input tdy_glb_ctl_t    i_glb_ctl,
    input tdy_bridge_cfg_t i_bridge,
    // verilator lint_on UNUSEDSIGNAL

    // REQUESTS FROM tdy_ord_rx
    input  logic         i_host_rd_valid,
    // verilator lint_off UNUSEDSIGNAL
    // A read is one line, and only its header is used.
    input  tdy_rx_line_t i_host_rd,
    // verilator lint_on UNUSEDSIGNAL
    output logic         o_host_rd_ready,
    input  logic         i_ur_valid,
    input  tdy_rx_line_t i_ur,
    output logic         o_ur_ready,

    // AXI READ ADDRESS AND DATA
    output logic           o_ar_valid,
    output tdy_axi_req_t   o_ar,
    input  logic           i_ar_ready,
    input  logic           i_r_valid,
    input  tdy_axi_rbeat_t i_r,

    // COMPLETIONS
    output logic         o_txc_valid,
    output tdy_tx_line_t o_txc,
    input  logic         i_txc_ready,

    output logic         o_idle,
    output tdy_err_evt_t o_err_evt
);

  localparam int unsigned RD_LINES = RDBUF_BYTES / LINE_BYTES;
  localparam int unsigned LINE_IDX_W = $clog2(RD_LINES);
  localparam int unsigned LPTR_W = LINE_IDX_W + 1;
  localparam int unsigned SLOT_W = $clog2(READ_SLOTS);
  localparam int unsigned SPTR_W = SLOT_W + 1;
  localparam int unsigned RQ_DEPTH = 8;
  localparam int unsigned RQ_COUNT_W = $clog2(RQ_DEPTH + 1);
  // A request enters the builder's queue with its last AR, so one entry per
  // slot lets every slot carry a one-burst request.
  localparam int unsigned REQ_DEPTH = READ_SLOTS;
  localparam int unsigned BURST_LINES_W = 4;
  localparam int unsigned BURST_LEN_W = 3;  // lines of a burst, minus 1

  // LINK STATE
  logic down;
  logic down_r;

  assign down = !i_dl_up || i_contained;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      down_r <= 1'b1;
    end else begin
      down_r <= down;
    end
  end

  // REQUEST INTAKE
  // Three stages: header capture, window compare with the byte range, and
  // the translation add.
  logic                          in_valid_r;
  tdy_tlp_hdr_t                  in_hdr_r;
  logic                          win_valid_r;
  tdy_tlp_hdr_t                  win_hdr_r;
  tdy_rd_span_t                  win_span_r;
  logic                          win_hit_r;
  logic         [    PAGE_W-1:0] win_xlat_r;
  logic         [    PAGE_W-1:0] win_offset_r;
  logic                          xl_valid_r;
  tdy_rd_req_t                   xl_req_r;

  logic                          rq_push_ready;
  logic                          rq_pop_valid;
  tdy_rd_req_t                   rq_head;
  logic                          rq_pop;
  logic         [RQ_COUNT_W-1:0] rq_count;
  logic         [RQ_COUNT_W+1:0] rq_pending;
  logic                          rq_push;
  logic         [RQ_COUNT_W-1:0] rq_dead_r;  // requests at the head of a lost link
  logic                          rq_head_dead;

  assign rq_pending = (RQ_COUNT_W + 2)'(rq_count) + (RQ_COUNT_W + 2)'(in_valid_r)
      + (RQ_COUNT_W + 2)'(win_valid_r) + (RQ_COUNT_W + 2)'(xl_valid_r);
  assign o_host_rd_ready = down_r || (rq_pending < (RQ_COUNT_W + 2)'(RQ_DEPTH));

  // window hits on the registered header
  logic [AXI_ADDR_W-1:0] in_addr;
  logic [NUM_IN_WINDOWS-1:0] in_hit;
  tdy_win_match_t in_match[NUM_IN_WINDOWS];

  assign in_addr = tdy_rd_addr(in_hdr_r);

  for (genvar w = 0; w < NUM_IN_WINDOWS; w++) begin : g_win
    assign in_match[w] = tdy_win_match(
        in_addr, i_glb_ctl.in_win[w].base, i_glb_ctl.in_win[w].size_log2
    );
    assign in_hit[w] = i_glb_ctl.in_win[w].enable && in_match[w].hit;
  end

  logic [PAGE_W-1:0] sel_xlat;
  logic [PAGE_W-1:0] sel_offset;

  always_comb begin
    sel_xlat   = '0;
    sel_offset = '0;
    for (int w = NUM_IN_WINDOWS - 1; w >= 0; w--) begin
      if (in_hit[w]) begin
        sel_xlat   = i_glb_ctl.in_win[w].translation[AXI_ADDR_W-1:12];
        sel_offset = in_match[w].offset;
      end
    end
  end

  tdy_rd_req_t xl_req_nxt;

  always_comb begin
    xl_req_nxt = '0;
    xl_req_nxt.page = win_xlat_r + win_offset_r;
    xl_req_nxt.cpl.start = win_span_r.start;
    xl_req_nxt.cpl.stop = win_span_r.stop;
    xl_req_nxt.cpl.zero = win_span_r.zero;
    xl_req_nxt.cpl.ur = !win_hit_r;
    xl_req_nxt.cpl.hdr = win_hdr_r;
    xl_req_nxt.cpl.lines = (win_span_r.zero || !win_hit_r) ? '0 :
        tdy_rd_lines(win_span_r.start, win_span_r.stop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r  <= 1'b0;
      win_valid_r <= 1'b0;
      xl_valid_r  <= 1'b0;
    end else begin
      in_valid_r  <= i_host_rd_valid && o_host_rd_ready && i_host_rd.sop && !down_r;
      win_valid_r <= in_valid_r && !down_r;
      xl_valid_r  <= win_valid_r && !down_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_host_rd_valid && o_host_rd_ready && i_host_rd.sop) begin
      in_hdr_r <= i_host_rd.desc.hdr;
    end
    if (in_valid_r) begin
      win_hdr_r    <= in_hdr_r;
      win_span_r   <= tdy_rd_span(in_hdr_r);
      win_hit_r    <= |in_hit;
      win_xlat_r   <= sel_xlat;
      win_offset_r <= sel_offset;
    end
    if (win_valid_r) begin
      xl_req_r <= xl_req_nxt;
    end
  end

  tdy_fifo #(
      .WIDTH($bits(tdy_rd_req_t)),
      .DEPTH(RQ_DEPTH)
  ) u_rq_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(rq_push),
      .i_push_data (xl_req_r),
      .o_push_ready(rq_push_ready),
      .o_pop_valid (rq_pop_valid),
      .o_pop_data  (rq_head),
      .i_pop_ready (rq_pop),
      .o_count     (rq_count)
  );

  // LOST-LINK MARK
  // Every request queued when the link goes down is counted as dead at that
  // cycle, so it is discarded however late it reaches the head and however
  // many link losses pass before it does.
  assign rq_push = xl_valid_r && !down_r;
  assign rq_head_dead = down || (rq_dead_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_dead_r <= '0;
    end else if (down) begin
      rq_dead_r <= rq_count + RQ_COUNT_W'(rq_push) - RQ_COUNT_W'(rq_pop);
    end else if (rq_pop && rq_dead_r != '0) begin
      rq_dead_r <= rq_dead_r - 1'b1;
    end
  end

  // BURST SPLIT
  // The head request is cut at every multiple of the burst size, sampled
  // when its first burst goes. Each burst takes the next slot and the next
  // lines of the read-return buffer, both rings in AR order.
  logic                                sp_active_r;
  logic            [        OFF_W-1:0] sp_cur_r;
  logic            [              1:0] sp_bsel_r;
  logic            [  REQ_LINES_W-1:0] sp_lines_r;

  logic            [       LPTR_W-1:0] line_head_r;
  logic            [       LPTR_W-1:0] line_tail;
  logic            [       SPTR_W-1:0] slot_head_r;
  logic            [       SPTR_W-1:0] scan_ptr_r;

  logic            [        OFF_W-1:0] sp_start;
  logic            [              1:0] sp_bsel;
  logic            [        END_W-1:0] sp_bmask;
  logic            [        END_W-1:0] sp_next;
  logic            [        END_W-1:0] sp_end;
  logic                                sp_last;
  logic            [BURST_LINES_W-1:0] sp_blines;
  logic            [       LPTR_W-1:0] lines_used;
  logic            [       SPTR_W-1:0] slots_used;
  logic                                room;
  logic                                ar_free;
  logic                                issue;
  logic                                cq_push;
  logic                                cq_ready;
  tdy_rd_cpl_req_t                     cq_req;

  assign sp_start = sp_active_r ? sp_cur_r : rq_head.cpl.start;
  assign sp_bsel = sp_active_r ? sp_bsel_r : i_glb_ctl.max_burst;
  assign sp_bmask = (END_W'(LINE_BYTES) << sp_bsel) - END_W'(1);
  assign sp_next = ({1'b0, sp_start} | sp_bmask) + END_W'(1);
  assign sp_last = (sp_next >= rq_head.cpl.stop);
  assign sp_end = sp_last ? rq_head.cpl.stop : sp_next;
  assign sp_blines = BURST_LINES_W'(tdy_rd_lines(sp_start, sp_end));

  assign lines_used = line_head_r - line_tail;
  assign slots_used = slot_head_r - scan_ptr_r;
  assign room = (slots_used != SPTR_W'(READ_SLOTS))
      && ((LPTR_W + 1)'(lines_used) + (LPTR_W + 1)'(sp_blines) <= (LPTR_W + 1)'(RD_LINES));
  assign ar_free = !o_ar_valid || i_ar_ready;

  always_comb begin
    issue = 1'b0;
    cq_push = 1'b0;
    rq_pop = 1'b0;
    cq_req = rq_head.cpl;
    cq_req.dead = rq_head_dead;
    if (rq_pop_valid) begin
      if (rq_head_dead) begin
        // a request cut by link loss keeps only the lines already reserved
        rq_pop = !sp_active_r || cq_ready;
        cq_push = sp_active_r && cq_ready;
        cq_req.stop = {1'b0, sp_cur_r};
        cq_req.lines = sp_lines_r;
      end else if (rq_head.cpl.zero || rq_head.cpl.ur) begin
        cq_push = cq_ready;
        rq_pop  = cq_ready;
      end else if (room && ar_free && (!sp_last || cq_ready)) begin
        issue   = 1'b1;
        cq_push = sp_last;
        rq_pop  = sp_last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_active_r <= 1'b0;
      sp_cur_r    <= '0;
      sp_bsel_r   <= '0;
      sp_lines_r  <= '0;
      line_head_r <= '0;
      slot_head_r <= '0;
    end else begin
      if (rq_pop) begin
        sp_active_r <= 1'b0;
        sp_lines_r  <= '0;
      end else if (issue) begin
        sp_active_r <= 1'b1;
        sp_cur_r    <= sp_next[OFF_W-1:0];
        sp_bsel_r   <= sp_bsel;
        sp_lines_r  <= sp_lines_r + REQ_LINES_W'(sp_blines);
      end
      if (issue) begin
        line_head_r <= line_head_r + LPTR_W'(sp_blines);
        slot_head_r <= slot_head_r + 1'b1;
      end
    end
  end

  // AR OUTPUT
  logic         ar_valid_r;
  tdy_axi_req_t ar_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (issue) begin
      ar_valid_r <= 1'b1;
    end else if (i_ar_ready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      ar_r.slot  <= MGR_SLOT_W'(slot_head_r[SLOT_W-1:0]);
      ar_r.addr  <= {rq_head.page, sp_start[OFF_W-1:6], 6'd0};
      ar_r.len   <= 8'(sp_blines - 1'b1);
      ar_r.cache <= rq_head.cpl.hdr.dw0.ns ? 4'b0001 : 4'b0011;
      ar_r.user  <= rq_head.cpl.hdr.dw1[31:16];
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar = ar_r;

  // SLOT TABLE
  logic           [       LPTR_W-1:0] slot_line_r [READ_SLOTS];  // first line
  logic           [  BURST_LEN_W-1:0] slot_len_r  [READ_SLOTS];  // lines, minus 1
  logic           [BURST_LINES_W-1:0] slot_beat_r [READ_SLOTS];
  logic           [   READ_SLOTS-1:0] slot_done_r;
  logic           [   READ_SLOTS-1:0] slot_err_r;

  // R WRITE
  // R beats are registered, then written at the slot's first line plus the
  // beats already received. Lines were reserved before AR, so R never waits.
  logic                               r_valid_r;
  tdy_axi_rbeat_t                     r_r;
  logic           [       SLOT_W-1:0] r_slot;
  logic           [       LPTR_W-1:0] r_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_r_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_r_valid) begin
      r_r <= i_r;
    end
  end

  assign r_slot = r_r.slot[SLOT_W-1:0];
  assign r_line = slot_line_r[r_slot] + LPTR_W'(slot_beat_r[r_slot]);

  // SCANNER
  // Done bursts are passed in slot order, one per cycle, moving the done
  // line pointer. The first failed burst is held for the completion builder,
  // and the scan stops at a second one until the first is taken.
  logic [SLOT_W-1:0] scan_slot;
  logic scan_go;
  logic [LPTR_W-1:0] done_line_r;
  logic err_pending_r;
  logic [LPTR_W-1:0] err_line_r;
  logic err_clear;

  assign scan_slot = scan_ptr_r[SLOT_W-1:0];
  assign scan_go = (scan_ptr_r != slot_head_r) && slot_done_r[scan_slot]
      && !(slot_err_r[scan_slot] && err_pending_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_done_r   <= '0;
      slot_err_r    <= '0;
      scan_ptr_r    <= '0;
      done_line_r   <= '0;
      err_pending_r <= 1'b0;
      err_line_r    <= '0;
    end else begin
      if (r_valid_r && r_r.last) begin
        slot_done_r[r_slot] <= 1'b1;
      end
      if (r_valid_r && r_r.resp[1]) begin
        slot_err_r[r_slot] <= 1'b1;
      end
      if (err_clear) begin
        err_pending_r <= 1'b0;
      end
      if (scan_go) begin
        scan_ptr_r <= scan_ptr_r + 1'b1;
        done_line_r <= slot_line_r[scan_slot] + LPTR_W'(slot_len_r[scan_slot]) + 1'b1;
        slot_done_r[scan_slot] <= 1'b0;
        slot_err_r[scan_slot] <= 1'b0;
        if (slot_err_r[scan_slot]) begin
          err_pending_r <= 1'b1;
          err_line_r <= slot_line_r[scan_slot];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < READ_SLOTS; s++) begin
        slot_beat_r[s] <= '0;
      end
    end else begin
      if (r_valid_r) begin
        slot_beat_r[r_slot] <= slot_beat_r[r_slot] + 1'b1;
      end
      if (issue) begin
        slot_beat_r[slot_head_r[SLOT_W-1:0]] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      slot_line_r[slot_head_r[SLOT_W-1:0]] <= line_head_r;
      slot_len_r[slot_head_r[SLOT_W-1:0]]  <= BURST_LEN_W'(sp_blines - 1'b1);
    end
  end

  // READ-RETURN BUFFER
  logic                  rd_en;
  logic [LINE_IDX_W-1:0] rd_addr;
  logic [    LINE_W-1:0] rd_data;

  tdy_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(RD_LINES)
  ) u_rdbuf (
      .i_clk  (i_clk),
      .i_we   (r_valid_r),
      .i_waddr(r_line[LINE_IDX_W-1:0]),
      .i_wdata(r_r.data),
      .i_re   (rd_en),
      .i_raddr(rd_addr),
      .o_rdata(rd_data)
  );

  // COMPLETIONS
  logic cpl_idle;

  tdy_inb_cplgen #(
      .PORT     (PORT),
      .RD_LINES (RD_LINES),
      .REQ_DEPTH(REQ_DEPTH)
  ) u_cplgen (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_down       (down_r),
      .i_root_bus   (i_glb_ctl.root_bus),
      .i_mps        (i_bridge.mps),
      .i_req_valid  (cq_push),
      .i_req        (cq_req),
      .o_req_ready  (cq_ready),
      .i_ur_valid   (i_ur_valid),
      .i_ur         (i_ur),
      .o_ur_ready   (o_ur_ready),
      .i_done_line  (done_line_r),
      .i_err_pending(err_pending_r),
      .i_err_line   (err_line_r),
      .o_err_clear  (err_clear),
      .o_line_tail  (line_tail),
      .o_rd_en      (rd_en),
      .o_rd_addr    (rd_addr),
      .i_rd_data    (rd_data),
      .o_txc_valid  (o_txc_valid),
      .o_txc        (o_txc),
      .i_txc_ready  (i_txc_ready),
      .o_idle       (cpl_idle),
      .o_err_evt    (o_err_evt)
  );

  assign o_idle = !in_valid_r && !win_valid_r && !xl_valid_r && !rq_pop_valid && !ar_valid_r
      && (slot_head_r == scan_ptr_r) && !r_valid_r && !err_pending_r
      && (line_head_r == line_tail) && cpl_idle;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rq_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) xl_valid_r && !down_r |-> rq_push_ready);

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar
  ));

  a_no_ar_when_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !down);

  // no AR for a request of a lost link
  a_no_ar_when_dead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> rq_dead_r == '0);

  a_dead_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_dead_r <= rq_count);

  a_no_live_push_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cq_push && down |-> cq_req.dead);

  a_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rq_pop_valid |-> rq_head.cpl.stop <= END_W'(4096) && {1'b0, rq_head.cpl.start} < rq_head.cpl.stop);

  a_burst_in_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> ({1'b0, sp_start[OFF_W-1:6], 6'd0} + (END_W'(sp_blines) << 6)) <= END_W'(4096));

  a_lines_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lines_used <= LPTR_W'(RD_LINES));

  a_slots_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_used <= SPTR_W'(READ_SLOTS));

  // R beats only for outstanding slots, never past the lines of their burst
  logic [LPTR_W-1:0] r_end;  // line after the burst
  assign r_end = slot_line_r[r_slot] + LPTR_W'(slot_len_r[r_slot]) + 1'b1;

  a_r_slot_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_valid_r |-> ((SPTR_W'(r_slot) - scan_ptr_r[SLOT_W-1:0]) & SPTR_W'(READ_SLOTS - 1))
        < slots_used && !slot_done_r[r_slot]);

  a_r_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_valid_r |-> (r_line != r_end));

  a_r_last_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_valid_r && r_r.last |-> (r_line + 1'b1) == r_end);

  a_done_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (done_line_r - line_tail) <= lines_used);

`endif

endmodule
