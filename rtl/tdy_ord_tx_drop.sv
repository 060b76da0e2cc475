// Report of the peer reads that the transmit queues and the link layer discard, one per cycle.
module tdy_ord_tx_drop
  import tdy_pkg::*;
  import tdy_p2p_pkg::*;
#(
    parameter int unsigned NP_HDRS = 8,
    parameter int unsigned LINK_READS = 16,  // peer reads granted or held by tdy_dll, power of two
    parameter int unsigned ORDER = 32  // TLPs between the grant and tdy_dll, power of two
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hard_flush,  // link down or containment, granted TLPs go too
    input logic i_drop_queued, // stall flush of the queues

    input logic         i_accept,   // NP line taken from the writer
    // verilator lint_off UNUSEDSIGNAL
    // Only the first-line flag, the peer flag and the read fields are recorded.
    input tdy_tx_line_t i_line,
    // verilator lint_on UNUSEDSIGNAL
    input logic         i_enq,      // that line was kept by the queue
    input logic         i_grant,    // any queue granted
    input logic         i_grant_np, // the NP head granted

    // Hand-over to tdy_dll
    input logic i_link_take,  // first beat taken by tdy_dll
    output logic o_link_owe,  // that TLP is a granted peer read
    output tdy_p2p_read_t o_link_owe_read,
    input logic [$clog2(LINK_READS+1)-1:0] i_link_free,  // peer reads tdy_dll can still take
    output logic o_peer_room,  // a peer read may be granted
    input logic i_link_drop_valid,  // peer read lost by tdy_dll
    input tdy_p2p_read_t i_link_drop,
    output logic o_link_hold,  // tdy_dll may not report

    output logic          o_drop_valid,
    output tdy_p2p_read_t o_drop
);

  localparam int unsigned QUEUED = 1 << $clog2(NP_HDRS);
  localparam int unsigned LINK_COUNT_W = $clog2(LINK_READS + 1);

  // QUEUED REQUESTS
  // A line the queue drops at its input arrives only while the queue is empty
  // after a flush, so it is walked at once like a flushed entry.
  logic          queued_owe;
  tdy_p2p_read_t queued_read;
  logic          queued_report;
  tdy_p2p_read_t queued_report_read;

  // verilator lint_off PINCONNECTEMPTY
  // Emptiness and use are only checked inside the record.
  tdy_ord_tx_owe #(
      .ENTRIES(QUEUED)
  ) u_queued (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_accept && i_line.sop),
      .i_push_read  (tdy_p2p_read(i_line.hdr)),
      .i_push_owe   (i_line.peer),
      .i_push_gone  (!i_enq),
      .i_leave      (i_grant_np),
      .i_flush      (i_hard_flush || i_drop_queued),
      .i_hold       (1'b0),
      .o_head_owe   (queued_owe),
      .o_head_read  (queued_read),
      .o_report     (queued_report),
      .o_report_read(queued_report_read),
      .o_empty      (),
      .o_used       ()
  );

  // GRANTED PEER READS
  // Every grant records whether it was a peer read, so the TLPs that tdy_dll
  // takes can be told apart. A granted peer read leaves the record when
  // tdy_dll takes it, and from then on tdy_dll owes its report.
  logic                             order_valid;
  logic                             order_owe;
  logic                             order_ready;
  logic                             grant_owe;
  logic                             granted_report;
  tdy_p2p_read_t                    granted_report_read;
  logic          [LINK_COUNT_W-1:0] granted_used;

  assign grant_owe = i_grant_np && queued_owe;

  tdy_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER)
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_hard_flush),
      .i_push_valid(i_grant),
      .i_push_data (grant_owe),
      .o_push_ready(order_ready),
      .o_pop_valid (order_valid),
      .o_pop_data  (order_owe),
      .i_pop_ready (i_link_take),
      .o_count     ()
  );

  tdy_ord_tx_owe #(
      .ENTRIES(LINK_READS)
  ) u_granted (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (grant_owe),
      .i_push_read  (queued_read),
      .i_push_owe   (1'b1),
      .i_push_gone  (1'b0),
      .i_leave      (i_link_take && order_owe),
      .i_flush      (i_hard_flush),
      .i_hold       (queued_report),
      .o_head_owe   (),
      .o_head_read  (o_link_owe_read),
      .o_report     (granted_report),
      .o_report_read(granted_report_read),
      .o_empty      (),
      .o_used       (granted_used)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_link_owe  = order_valid && order_owe;

  // Room is counted over both records, so neither ever fills.
  assign o_peer_room = granted_used < i_link_free;

  // REPORT
  // The queued record goes first, then the granted one, then tdy_dll.
  assign o_link_hold = queued_report || granted_report;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_drop_valid <= 1'b0;
    end else begin
      o_drop_valid <= queued_report || granted_report || i_link_drop_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queued_report) begin
      o_drop <= queued_report_read;
    end else if (granted_report) begin
      o_drop <= granted_report_read;
    end else if (i_link_drop_valid) begin
      o_drop <= i_link_drop;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_take |-> order_valid);

  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> order_ready);

  a_keep_first_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enq |-> i_accept && i_line.sop && !i_hard_flush && !i_drop_queued);

  a_grant_outside_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_grant |-> !i_hard_flush && !i_drop_queued);

  a_peer_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_owe |-> o_peer_room);

  a_one_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {queued_report, granted_report, i_link_drop_valid}
  ));
`endif

endmodule
