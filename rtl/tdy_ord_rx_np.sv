// Dispatch of the NP head to the host read, peer and UR outputs under the posted ordering rules.
module tdy_ord_rx_np
  import tdy_pkg::*;
#(
    parameter int unsigned STAMP_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,

    input  logic                       i_np_valid,
    input  tdy_rx_line_t               i_np,
    input  logic         [STAMP_W-1:0] i_np_stamp,
    input  logic                       i_np_retired,
    input  logic                       i_np_issued,
    output logic                       o_np_ready,

    // OUTPUTS
    output logic         o_host_rd_valid,
    output tdy_rx_line_t o_host_rd,
    input  logic         i_host_rd_ready,
    output logic         o_peer_np_valid,
    output tdy_rx_line_t o_peer_np,
    input  logic         i_peer_np_ready,
    output logic         o_ur_valid,
    output tdy_rx_line_t o_ur,
    input  logic         i_ur_ready,

    // SCOREBOARD
    input logic [STAMP_W-1:0] i_retire_seq,
    input logic [STAMP_W-1:0] i_issue_seq,
    input logic               i_match,

    // JUDGEMENT, FOR THE CHECKS OF tdy_ord_rx
    output logic o_start,
    output logic o_first,          // first line taken
    output logic o_first_ordered,  // first line taken under the retirement rule
    output logic o_seen,
    output logic o_retired,
    output logic o_issued
);

  typedef enum logic [1:0] {
    TGT_DISCARD,
    TGT_HOST,
    TGT_PEER,
    TGT_UR
  } target_e;

  logic busy_r;
  target_e tgt_r;
  logic out_valid_r;
  target_e out_tgt_r;
  tdy_rx_line_t out_r;

  logic start;
  logic ido;
  target_e route_tgt;
  target_e tgt;
  logic gate;
  logic out_ready;
  logic out_free;
  logic take;
  logic retired;
  logic issued;
  logic ido_ok;
  logic out_peer;

  assign start = !busy_r;
  assign ido   = i_np.desc.hdr.dw0.ido;

  // JUDGEMENT
  tdy_ord_rx_judge #(
      .STAMP_W(STAMP_W)
  ) u_judge (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wait        (i_np_valid && start && !take),
      .i_stamp       (i_np_stamp),
      .i_mark_retired(i_np_retired),
      .i_mark_issued (i_np_issued),
      .i_retire_seq  (i_retire_seq),
      .i_issue_seq   (i_issue_seq),
      .i_match       (i_match),
      .o_seen        (o_seen),
      .o_retired     (retired),
      .o_issued      (issued),
      .o_ido_ok      (ido_ok)
  );

  // ROUTE
  always_comb begin
    if (!i_dl_up) begin
      route_tgt = TGT_DISCARD;
    end else if (i_np.desc.route == ROUTE_HOST_READ) begin
      route_tgt = TGT_HOST;
    end else if (i_np.desc.route inside {ROUTE_PEER0, ROUTE_PEER1, ROUTE_PEER2, ROUTE_PEER3}) begin
      route_tgt = TGT_PEER;
    end else if (i_np.desc.route == ROUTE_UR) begin
      route_tgt = TGT_UR;
    end else begin
      route_tgt = TGT_DISCARD;
    end
  end

  // ORDERING GATE
  // An IDO head that has already retired goes at once, and otherwise it
  // waits a cycle for the registered match.
  always_comb begin
    if (route_tgt == TGT_DISCARD || route_tgt == TGT_UR) begin
      gate = 1'b1;
    end else if (ido) begin
      gate = retired || ido_ok;
    end else begin
      gate = retired;
    end
  end

  // HANDSHAKE
  always_comb begin
    case (out_tgt_r)
      TGT_HOST: out_ready = i_host_rd_ready;
      TGT_PEER: out_ready = i_peer_np_ready;
      default:  out_ready = i_ur_ready;
    endcase
  end

  assign out_free = !out_valid_r || out_ready;
  assign tgt = start ? route_tgt : tgt_r;
  assign o_np_ready = (start ? gate : 1'b1) && ((tgt == TGT_DISCARD) || out_free);
  assign take = i_np_valid && o_np_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      if (take) begin
        busy_r <= !i_np.eop;
      end
      if (take && tgt != TGT_DISCARD) begin
        out_valid_r <= 1'b1;
      end else if (out_ready || (out_peer && !i_dl_up)) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && start) begin
      tgt_r <= route_tgt;
    end
    if (take && tgt != TGT_DISCARD) begin
      out_tgt_r <= tgt;
      out_r <= i_np;
    end
  end

  // OUTPUT REGISTER
  // A peer read of a lost link is withdrawn, as its target may never take it.
  assign out_peer = out_valid_r && (out_tgt_r == TGT_PEER);
  assign o_host_rd_valid = out_valid_r && (out_tgt_r == TGT_HOST);
  assign o_peer_np_valid = out_peer && i_dl_up;
  assign o_ur_valid = out_valid_r && (out_tgt_r == TGT_UR);
  assign o_host_rd = out_r;
  assign o_peer_np = out_r;
  assign o_ur = out_r;

  assign o_start = start;
  assign o_first = take && start;
  assign o_first_ordered = take && start && i_dl_up && (tgt != TGT_UR) && !ido;
  assign o_retired = retired;
  assign o_issued = issued;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_np_sop_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_np_valid |-> (i_np.sop == start));

  a_host_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_host_rd_valid && !i_host_rd_ready |=> o_host_rd_valid && $stable(
      o_host_rd
  ));

  a_peer_np_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_peer_np_valid && !i_peer_np_ready |=> (o_peer_np_valid && $stable(
      o_peer_np
  )) || !i_dl_up);

  a_peer_np_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_dl_up |=> !out_peer);

  a_ur_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ur_valid && !i_ur_ready |=> o_ur_valid && $stable(
      o_ur
  ));
`endif

endmodule
