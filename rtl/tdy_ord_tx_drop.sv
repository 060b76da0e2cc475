// Report of the peer reads that the transmit queues discard, one header per cycle.
module tdy_ord_tx_drop
  import tdy_pkg::*;
#(
    parameter int unsigned NP_HDRS = 8,
    parameter int unsigned GRANTED = 16  // TLPs granted and not yet sent, power of two
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hard_flush,  // link down or containment, granted TLPs go too
    input logic i_drop_queued, // stall flush of the queues

    input logic         i_accept,    // NP line taken from the writer
    // verilator lint_off UNUSEDSIGNAL
    // Only the first-line flag, the peer flag and the header are recorded.
    input tdy_tx_line_t i_line,
    // verilator lint_on UNUSEDSIGNAL
    input logic         i_enq,       // that line was kept by the queue
    input logic         i_grant,     // any queue granted
    input logic         i_grant_np,  // the NP head granted
    input logic         i_tx_end,    // end beat taken by tdy_dll

    output logic         o_drop_valid,
    output tdy_tlp_hdr_t o_drop
);

  localparam int unsigned QUEUED = 1 << $clog2(NP_HDRS);

  // QUEUED REQUESTS
  // A line the queue drops at its input arrives only while the queue is empty
  // after a flush, so it is walked at once like a flushed entry.
  logic         queued_owe;
  tdy_tlp_hdr_t queued_hdr;
  logic         queued_report;
  tdy_tlp_hdr_t queued_report_hdr;

  // verilator lint_off PINCONNECTEMPTY
  // Emptiness is only checked inside the record.
  tdy_ord_tx_owe #(
      .ENTRIES(QUEUED)
  ) u_queued (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_accept && i_line.sop),
      .i_push_hdr  (i_line.hdr),
      .i_push_owe  (i_line.peer),
      .i_push_gone (!i_enq),
      .i_leave     (i_grant_np),
      .i_flush     (i_hard_flush || i_drop_queued),
      .i_hold      (1'b0),
      .o_head_owe  (queued_owe),
      .o_head_hdr  (queued_hdr),
      .o_report    (queued_report),
      .o_report_hdr(queued_report_hdr),
      .o_empty     ()
  );

  // GRANTED REQUESTS
  // Every grant records its queue so that the end beats on o_tx can be told
  // apart, and a granted NP leaves the record at its end beat.
  logic         order_valid;
  logic         order_np;
  logic         granted_report;
  tdy_tlp_hdr_t granted_report_hdr;

  tdy_fifo #(
      .WIDTH(1),
      .DEPTH(GRANTED)
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_hard_flush),
      .i_push_valid(i_grant),
      .i_push_data (i_grant_np),
      .o_push_ready(),
      .o_pop_valid (order_valid),
      .o_pop_data  (order_np),
      .i_pop_ready (i_tx_end),
      .o_count     ()
  );

  tdy_ord_tx_owe #(
      .ENTRIES(GRANTED)
  ) u_granted (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_grant_np),
      .i_push_hdr  (queued_hdr),
      .i_push_owe  (queued_owe),
      .i_push_gone (1'b0),
      .i_leave     (i_tx_end && order_np),
      .i_flush     (i_hard_flush),
      .i_hold      (queued_report),
      .o_head_owe  (),
      .o_head_hdr  (),
      .o_report    (granted_report),
      .o_report_hdr(granted_report_hdr),
      .o_empty     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // REPORT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_drop_valid <= 1'b0;
    end else begin
      o_drop_valid <= queued_report || granted_report;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queued_report || granted_report) begin
      o_drop <= queued_report ? queued_report_hdr : granted_report_hdr;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_end_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tx_end |-> order_valid);

  a_keep_first_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enq |-> i_accept && i_line.sop && !i_hard_flush && !i_drop_queued);

  a_grant_outside_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant |-> !i_hard_flush && !i_drop_queued);
`endif

endmodule
