// Read request intake: window lookup and translation, queued in front of the burst splitter.
module tdy_inb_rd_req
  import tdy_pkg::*;
  import tdy_inb_rd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,
    input logic i_contained,
    // verilator lint_off UNUSEDSIGNAL
    // Translations are 4 KB aligned, so their low 12 bits are never read.
    input tdy_in_window_t [NUM_IN_WINDOWS-1:0] i_in_win,
    // verilator lint_on UNUSEDSIGNAL

    // REQUESTS FROM tdy_ord_rx
    input  logic         i_host_rd_valid,
    input  logic         i_host_rd_sop,
    input  tdy_tlp_hdr_t i_host_rd_hdr,
    output logic         o_host_rd_ready,

    // HEAD REQUEST TO THE SPLITTER
    output logic        o_head_valid,
    output tdy_rd_req_t o_head,
    output logic        o_head_dead,   // received on a lost link
    input  logic        i_head_pop,

    output logic o_down,  // link lost, registered
    output logic o_idle
);

  localparam int unsigned RQ_DEPTH = 8;
  localparam int unsigned RQ_COUNT_W = $clog2(RQ_DEPTH + 1);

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

  assign o_down = down_r;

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
  logic         [RQ_COUNT_W-1:0] rq_count;
  logic         [RQ_COUNT_W+1:0] rq_pending;
  logic                          rq_push;
  logic         [RQ_COUNT_W-1:0] rq_dead_r;  // requests at the head of a lost link
  logic                          take;

  assign rq_pending = (RQ_COUNT_W + 2)'(rq_count) + (RQ_COUNT_W + 2)'(in_valid_r)
      + (RQ_COUNT_W + 2)'(win_valid_r) + (RQ_COUNT_W + 2)'(xl_valid_r);
  assign o_host_rd_ready = down_r || (rq_pending < (RQ_COUNT_W + 2)'(RQ_DEPTH));
  assign take = i_host_rd_valid && o_host_rd_ready && i_host_rd_sop;

  // window hits on the registered header
  logic [AXI_ADDR_W-1:0] in_addr;
  logic [NUM_IN_WINDOWS-1:0] in_hit;
  tdy_win_match_t in_match[NUM_IN_WINDOWS];

  assign in_addr = tdy_rd_addr(in_hdr_r);

  for (genvar w = 0; w < NUM_IN_WINDOWS; w++) begin : g_win
    assign in_match[w] = tdy_win_match(in_addr, i_in_win[w].base, i_in_win[w].size_log2);
    assign in_hit[w]   = i_in_win[w].enable && in_match[w].hit;
  end

  logic [PAGE_W-1:0] sel_xlat;
  logic [PAGE_W-1:0] sel_offset;

  always_comb begin
    sel_xlat   = '0;
    sel_offset = '0;
    for (int w = NUM_IN_WINDOWS - 1; w >= 0; w--) begin
      if (in_hit[w]) begin
        sel_xlat   = i_in_win[w].translation[AXI_ADDR_W-1:12];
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
      in_valid_r  <= take && !down_r;
      win_valid_r <= in_valid_r && !down_r;
      xl_valid_r  <= win_valid_r && !down_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      in_hdr_r <= i_host_rd_hdr;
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

  // REQUEST QUEUE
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
      .o_pop_valid (o_head_valid),
      .o_pop_data  (o_head),
      .i_pop_ready (i_head_pop),
      .o_count     (rq_count)
  );

  // LOST-LINK MARK
  // Every request queued when the link goes down is counted as dead at that
  // cycle, so it is discarded however late it reaches the head and however
  // many link losses pass before it does.
  assign rq_push = xl_valid_r && !down_r;
  assign o_head_dead = down || (rq_dead_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_dead_r <= '0;
    end else if (down) begin
      rq_dead_r <= rq_count + RQ_COUNT_W'(rq_push) - RQ_COUNT_W'(i_head_pop);
    end else if (i_head_pop && rq_dead_r != '0) begin
      rq_dead_r <= rq_dead_r - 1'b1;
    end
  end

  assign o_idle = !in_valid_r && !win_valid_r && !xl_valid_r && !o_head_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rq_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) xl_valid_r && !down_r |-> rq_push_ready);

  a_dead_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_dead_r <= rq_count);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid);

  a_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_head_valid |-> o_head.cpl.stop <= END_W'(4096) && {1'b0, o_head.cpl.start} < o_head.cpl.stop);
`endif

endmodule
