// Dispatch of the CPL head under the posted ordering rules, with RO and IDO passing.
module tdy_ord_rx_cpl
  import tdy_pkg::*;
#(
    parameter int unsigned STAMP_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,

    input  logic                       i_cpl_valid,
    input  tdy_rx_line_t               i_cpl,
    input  logic         [STAMP_W-1:0] i_cpl_stamp,
    input  logic                       i_cpl_retired,
    input  logic                       i_cpl_issued,
    output logic                       o_cpl_ready,

    output logic         o_cpl_valid,
    output tdy_rx_line_t o_cpl,
    input  logic         i_cpl_ready,

    // SCOREBOARD
    input logic [STAMP_W-1:0] i_retire_seq,
    input logic [STAMP_W-1:0] i_issue_seq,
    input logic               i_match,

    // JUDGEMENT, FOR THE CHECKS OF tdy_ord_rx
    output logic o_start,
    output logic o_first,
    output logic o_first_ordered,
    output logic o_seen,
    output logic o_retired,
    output logic o_issued
);

  logic busy_r;
  logic discard_r;
  logic peer_r;  // the TLP goes to tdy_p2p
  logic out_valid_r;
  tdy_rx_line_t out_r;

  logic start;
  logic ro;
  logic ido;
  logic discard;
  logic gate;
  logic take;
  logic retired;
  logic issued;
  logic ido_ok;
  logic peer;
  logic out_peer;

  // A peer completion of a lost link is cut like a peer write, because the
  // requester's port may take nothing. The rest is discarded and the line in
  // the output register is withdrawn.
  assign start = !busy_r;
  assign ro = i_cpl.desc.hdr.dw0.ro;
  assign ido = i_cpl.desc.hdr.dw0.ido;
  assign peer = i_cpl.desc.route inside {ROUTE_PEER0, ROUTE_PEER1, ROUTE_PEER2, ROUTE_PEER3};
  assign discard = start ? !i_dl_up : (discard_r || (peer_r && !i_dl_up));

  // JUDGEMENT
  tdy_ord_rx_judge #(
      .STAMP_W(STAMP_W)
  ) u_judge (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wait        (i_cpl_valid && start && !take),
      .i_stamp       (i_cpl_stamp),
      .i_mark_retired(i_cpl_retired),
      .i_mark_issued (i_cpl_issued),
      .i_retire_seq  (i_retire_seq),
      .i_issue_seq   (i_issue_seq),
      .i_match       (i_match),
      .o_seen        (o_seen),
      .o_retired     (retired),
      .o_issued      (issued),
      .o_ido_ok      (ido_ok)
  );

  // ORDERING GATE
  always_comb begin
    if (!i_dl_up || ro) begin
      gate = 1'b1;
    end else if (ido) begin
      gate = retired || ido_ok;
    end else begin
      gate = retired;
    end
  end

  // HANDSHAKE
  assign o_cpl_ready = (start ? gate : 1'b1) && (discard || !out_valid_r || i_cpl_ready);
  assign take = i_cpl_valid && o_cpl_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      discard_r <= 1'b0;
      peer_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (take) begin
        busy_r <= !i_cpl.eop;
        discard_r <= discard;
      end
      if (take && start) begin
        peer_r <= peer;
      end
      if (take && !discard) begin
        out_valid_r <= 1'b1;
      end else if (i_cpl_ready || (out_peer && !i_dl_up)) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (take && !discard) begin
      out_r <= i_cpl;
    end
  end

  assign out_peer = out_valid_r
      && (out_r.desc.route inside {ROUTE_PEER0, ROUTE_PEER1, ROUTE_PEER2, ROUTE_PEER3});
  assign o_cpl_valid = out_valid_r && !(out_peer && !i_dl_up);
  assign o_cpl = out_r;

  assign o_start = start;
  assign o_first = take && start;
  assign o_first_ordered = take && start && i_dl_up && !ro && !ido;
  assign o_retired = retired;
  assign o_issued = issued;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cpl_sop_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid |-> (i_cpl.sop == start));

  a_cpl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cpl_valid && !i_cpl_ready |=> (o_cpl_valid && $stable(
      o_cpl
  )) || (out_peer && !i_dl_up));

  a_peer_cpl_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_dl_up |-> !(out_peer && o_cpl_valid) && !(i_cpl_valid && !o_cpl_ready && busy_r && peer_r));
`endif

endmodule
