// Burst splitter of the inbound read path: read slot and buffer line allocation, and the AR register.
module tdy_inb_rd_split
  import tdy_pkg::*;
  import tdy_inb_rd_pkg::*;
#(
    parameter int unsigned RD_LINES = 1024,
    parameter int unsigned READ_SLOTS = 128,
    localparam int unsigned LPTR_W = $clog2(RD_LINES) + 1,
    localparam int unsigned SLOT_W = $clog2(READ_SLOTS),
    localparam int unsigned SPTR_W = SLOT_W + 1
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [1:0] i_max_burst,

    // HEAD REQUEST
    input  logic        i_head_valid,
    input  tdy_rd_req_t i_head,
    input  logic        i_head_dead,
    output logic        o_head_pop,

    // RING STATE
    input  logic [SPTR_W-1:0] i_scan_ptr,   // oldest slot in use
    input  logic [LPTR_W-1:0] i_line_tail,  // oldest line in use
    output logic [SPTR_W-1:0] o_slot_head,
    output logic [LPTR_W-1:0] o_line_head,

    // NEW BURST TO THE SLOT TABLE
    output logic                   o_issue,
    output logic [     SLOT_W-1:0] o_issue_slot,
    output logic [     LPTR_W-1:0] o_issue_line,  // first line
    output logic [BURST_LEN_W-1:0] o_issue_len,   // lines, minus 1

    // AXI READ ADDRESS
    output logic         o_ar_valid,
    output tdy_axi_req_t o_ar,
    input  logic         i_ar_ready,

    // REQUESTS TO THE COMPLETION BUILDER
    output logic            o_req_valid,
    output tdy_rd_cpl_req_t o_req,
    input  logic            i_req_ready,

    output logic o_idle
);

  // BURST SPLIT
  // The head request is cut at every multiple of the burst size, sampled
  // when its first burst goes. Each burst takes the next slot and the next
  // lines of the read-return buffer, both rings in AR order.
  logic                     sp_active_r;
  logic [        OFF_W-1:0] sp_cur_r;
  logic [              1:0] sp_bsel_r;
  logic [  REQ_LINES_W-1:0] sp_lines_r;

  logic [       LPTR_W-1:0] line_head_r;
  logic [       SPTR_W-1:0] slot_head_r;

  logic [        OFF_W-1:0] sp_start;
  logic [              1:0] sp_bsel;
  logic [        END_W-1:0] sp_bmask;
  logic [        END_W-1:0] sp_next;
  logic [        END_W-1:0] sp_end;
  logic                     sp_last;
  logic [BURST_LINES_W-1:0] sp_blines;
  logic [       LPTR_W-1:0] lines_used;
  logic [       SPTR_W-1:0] slots_used;
  logic                     room;
  logic                     ar_free;
  logic                     issue;

  assign sp_start = sp_active_r ? sp_cur_r : i_head.cpl.start;
  assign sp_bsel = sp_active_r ? sp_bsel_r : i_max_burst;
  assign sp_bmask = (END_W'(LINE_BYTES) << sp_bsel) - END_W'(1);
  assign sp_next = ({1'b0, sp_start} | sp_bmask) + END_W'(1);
  assign sp_last = (sp_next >= i_head.cpl.stop);
  assign sp_end = sp_last ? i_head.cpl.stop : sp_next;
  assign sp_blines = BURST_LINES_W'(tdy_rd_lines(sp_start, sp_end));

  assign lines_used = line_head_r - i_line_tail;
  assign slots_used = slot_head_r - i_scan_ptr;
  assign room = (slots_used != SPTR_W'(READ_SLOTS))
      && ((LPTR_W + 1)'(lines_used) + (LPTR_W + 1)'(sp_blines) <= (LPTR_W + 1)'(RD_LINES));
  assign ar_free = !o_ar_valid || i_ar_ready;

  always_comb begin
    issue = 1'b0;
    o_req_valid = 1'b0;
    o_head_pop = 1'b0;
    o_req = i_head.cpl;
    o_req.dead = i_head_dead;
    if (i_head_valid) begin
      if (i_head_dead) begin
        // a request cut by link loss keeps only the lines already reserved
        o_head_pop  = !sp_active_r || i_req_ready;
        o_req_valid = sp_active_r && i_req_ready;
        o_req.stop  = {1'b0, sp_cur_r};
        o_req.lines = sp_lines_r;
      end else if (i_head.cpl.zero || i_head.cpl.ur) begin
        o_req_valid = i_req_ready;
        o_head_pop  = i_req_ready;
      end else if (room && ar_free && (!sp_last || i_req_ready)) begin
        issue       = 1'b1;
        o_req_valid = sp_last;
        o_head_pop  = sp_last;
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
      if (o_head_pop) begin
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

  assign o_issue = issue;
  assign o_issue_slot = slot_head_r[SLOT_W-1:0];
  assign o_issue_line = line_head_r;
  assign o_issue_len = BURST_LEN_W'(sp_blines - 1'b1);
  assign o_slot_head = slot_head_r;
  assign o_line_head = line_head_r;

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
      ar_r.addr  <= {i_head.page, sp_start[OFF_W-1:6], 6'd0};
      ar_r.len   <= 8'(sp_blines - 1'b1);
      ar_r.cache <= i_head.cpl.hdr.dw0.ns ? 4'b0001 : 4'b0011;
      ar_r.user  <= i_head.cpl.hdr.dw1[31:16];
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar = ar_r;

  assign o_idle = !ar_valid_r && (slot_head_r == i_scan_ptr) && (line_head_r == i_line_tail);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar
  ));

  // no AR for a request of a lost link
  a_no_ar_when_dead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !i_head_dead);

  a_burst_in_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue |-> ({1'b0, sp_start[OFF_W-1:6], 6'd0} + (END_W'(sp_blines) << 6)) <= END_W'(4096));

  a_lines_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lines_used <= LPTR_W'(RD_LINES));

  a_slots_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_used <= SPTR_W'(READ_SLOTS));
`endif

endmodule
