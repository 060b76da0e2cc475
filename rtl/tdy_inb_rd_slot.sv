// Read slot table of the inbound read path: burst lines, R beat count, and the scan of done bursts in slot order.
module tdy_inb_rd_slot
  import tdy_inb_rd_pkg::*;
#(
    parameter int unsigned RD_LINES = 1024,
    parameter int unsigned READ_SLOTS = 128,
    localparam int unsigned LPTR_W = $clog2(RD_LINES) + 1,
    localparam int unsigned SLOT_W = $clog2(READ_SLOTS),
    localparam int unsigned SPTR_W = SLOT_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // NEW BURST FROM THE SPLITTER
    input logic                   i_issue,
    input logic [     SLOT_W-1:0] i_issue_slot,
    input logic [     LPTR_W-1:0] i_issue_line,  // first line
    input logic [BURST_LEN_W-1:0] i_issue_len,   // lines, minus 1
    input logic [     SPTR_W-1:0] i_slot_head,

    // R BEAT
    input  logic              i_r_valid,
    input  logic [SLOT_W-1:0] i_r_slot,
    input  logic              i_r_last,
    input  logic              i_r_err,
    output logic [LPTR_W-1:0] o_r_line,   // buffer line of the beat

    // DONE BURSTS
    output logic [SPTR_W-1:0] o_scan_ptr,
    output logic [LPTR_W-1:0] o_done_line,    // lines before it hold their data
    output logic              o_err_pending,
    output logic [LPTR_W-1:0] o_err_line,     // first line of the first failed burst
    input  logic              i_err_clear,

    output logic o_idle
);

  // SLOT TABLE
  logic [       LPTR_W-1:0] slot_line_r [READ_SLOTS];  // first line
  logic [  BURST_LEN_W-1:0] slot_len_r  [READ_SLOTS];  // lines, minus 1
  logic [BURST_LINES_W-1:0] slot_beat_r [READ_SLOTS];
  logic [   READ_SLOTS-1:0] slot_done_r;
  logic [   READ_SLOTS-1:0] slot_err_r;

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      slot_line_r[i_issue_slot] <= i_issue_line;
      slot_len_r[i_issue_slot]  <= i_issue_len;
    end
  end

  // BEAT COUNT
  // Beat k of a burst goes to its first line plus k. Lines were reserved
  // before AR, so R never waits.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < READ_SLOTS; s++) begin
        slot_beat_r[s] <= '0;
      end
    end else begin
      if (i_r_valid) begin
        slot_beat_r[i_r_slot] <= slot_beat_r[i_r_slot] + 1'b1;
      end
      if (i_issue) begin
        slot_beat_r[i_issue_slot] <= '0;
      end
    end
  end

  assign o_r_line = slot_line_r[i_r_slot] + LPTR_W'(slot_beat_r[i_r_slot]);

  // SCANNER
  // Done bursts are passed in slot order, one per cycle, moving the done
  // line pointer. The first failed burst is held for the completion builder,
  // and the scan stops at a second one until the first is taken.
  logic [SPTR_W-1:0] scan_ptr_r;
  logic [SLOT_W-1:0] scan_slot;
  logic scan_go;
  logic [LPTR_W-1:0] done_line_r;
  logic err_pending_r;
  logic [LPTR_W-1:0] err_line_r;

  assign scan_slot = scan_ptr_r[SLOT_W-1:0];
  assign scan_go = (scan_ptr_r != i_slot_head) && slot_done_r[scan_slot]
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
      if (i_r_valid && i_r_last) begin
        slot_done_r[i_r_slot] <= 1'b1;
      end
      if (i_r_valid && i_r_err) begin
        slot_err_r[i_r_slot] <= 1'b1;
      end
      if (i_err_clear) begin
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

  assign o_scan_ptr = scan_ptr_r;
  assign o_done_line = done_line_r;
  assign o_err_pending = err_pending_r;
  assign o_err_line = err_line_r;
  assign o_idle = !err_pending_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [SPTR_W-1:0] slots_used;
  logic [LPTR_W-1:0] r_end;  // line after the burst

  assign slots_used = i_slot_head - scan_ptr_r;
  assign r_end = slot_line_r[i_r_slot] + LPTR_W'(slot_len_r[i_r_slot]) + 1'b1;

  a_issue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue |-> i_issue_slot == i_slot_head[SLOT_W-1:0] && slots_used != SPTR_W'(READ_SLOTS));

  // R beats only for outstanding slots, never past the lines of their burst
  a_r_slot_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid |-> ((SPTR_W'(i_r_slot) - scan_ptr_r[SLOT_W-1:0]) & SPTR_W'(READ_SLOTS - 1))
        < slots_used && !slot_done_r[i_r_slot]);

  a_r_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> (o_r_line != r_end));

  a_r_last_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_r_valid && i_r_last |-> (o_r_line + 1'b1) == r_end);
`endif

endmodule
