// Dispatch of the P head to the host write, message and peer outputs in arrival order.
module tdy_ord_rx_p
  import tdy_pkg::*;
#(
    parameter int unsigned STAMP_W = 8,
    parameter int unsigned SB_ENTRIES = 64,
    parameter bit HOST_RETIRE_EXT = 1'b0,
    localparam int unsigned SLOT_W = $clog2(SB_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,

    input  logic         i_p_valid,
    input  tdy_rx_line_t i_p,
    output logic         o_p_ready,

    // OUTPUTS
    output logic                       o_host_wr_valid,
    output tdy_rx_line_t               o_host_wr,
    output logic         [STAMP_W-1:0] o_host_wr_seq,
    input  logic                       i_host_wr_ready,
    output logic                       o_msg_valid,
    output tdy_rx_line_t               o_msg,
    output logic         [STAMP_W-1:0] o_msg_seq,
    input  logic                       i_msg_ready,
    output logic                       o_peer_p_valid,
    output tdy_rx_line_t               o_peer_p,
    output logic         [STAMP_W-1:0] o_peer_p_seq,
    input  logic                       i_peer_p_ready,

    // SCOREBOARD
    input  logic [STAMP_W-1:0] i_issue_seq,
    input  logic [STAMP_W-1:0] i_retire_seq,
    input  logic               i_room,
    input  logic               i_msi_held,
    output logic               o_issue,
    output logic               o_issue_host,
    output logic               o_issue_msi,
    output logic               o_leave_valid,
    output logic [ SLOT_W-1:0] o_leave_slot,
    output logic               o_peer_valid,
    output logic [ SLOT_W-1:0] o_peer_slot
);

  typedef enum logic [1:0] {
    TGT_DISCARD,
    TGT_HOST,
    TGT_MSG,
    TGT_PEER
  } target_e;

  logic busy_r;  // inside a TLP
  target_e tgt_r;
  logic [STAMP_W-1:0] seq_r;
  logic out_valid_r;
  target_e out_tgt_r;
  tdy_rx_line_t out_r;
  logic [STAMP_W-1:0] out_seq_r;
  logic cut_r;  // rest of a peer TLP cut by a link loss

  logic start;
  logic peer;
  logic write;
  logic ro;
  logic msi;
  target_e route_tgt;
  target_e tgt;
  logic gate;
  logic out_ready;
  logic out_free;
  logic take;
  logic [STAMP_W-1:0] seq;
  logic retire_now;
  logic out_peer;
  logic cut;
  logic cutting;

  assign start = !busy_r;
  assign ro = i_p.desc.hdr.dw0.ro;
  assign peer = i_p.desc.route inside {ROUTE_PEER0, ROUTE_PEER1, ROUTE_PEER2, ROUTE_PEER3};
  assign msi = (i_p.desc.route == ROUTE_MSI);
  assign write = (i_p.desc.route == ROUTE_HOST_WRITE) || msi || peer;

  // ROUTE
  always_comb begin
    if (!i_dl_up) begin
      route_tgt = TGT_DISCARD;
    end else if (i_p.desc.route == ROUTE_HOST_WRITE) begin
      route_tgt = TGT_HOST;
    end else if (msi || i_p.desc.route == ROUTE_LOCAL_MSG) begin
      route_tgt = TGT_MSG;
    end else if (peer) begin
      route_tgt = TGT_PEER;
    end else begin
      route_tgt = TGT_DISCARD;
    end
  end

  // ORDERING GATE
  // A write without RO waits for held MSIs, and a peer write without RO for
  // the B of every earlier host write.
  always_comb begin
    gate = i_room;
    if (i_dl_up && !ro && write && i_msi_held) begin
      gate = 1'b0;
    end
    if (i_dl_up && !ro && peer && (i_retire_seq != i_issue_seq)) begin
      gate = 1'b0;
    end
  end

  // PEER CUT
  // A target port may take nothing for as long as its stall timer allows, so a
  // peer write of a lost link is not finished. Its line in the output register
  // is withdrawn, the rest of it is discarded at the head, and tdy_p2p drops or
  // aborts what it already took. The slot retires here instead.
  assign out_peer = out_valid_r && (out_tgt_r == TGT_PEER);
  assign cut = !i_dl_up && (out_peer || (busy_r && tgt_r == TGT_PEER && !cut_r));
  assign cutting = busy_r && (cut_r || (tgt_r == TGT_PEER && !i_dl_up));

  // HANDSHAKE
  always_comb begin
    case (out_tgt_r)
      TGT_HOST: out_ready = i_host_wr_ready;
      TGT_MSG:  out_ready = i_msg_ready;
      default:  out_ready = i_peer_p_ready;
    endcase
  end

  assign out_free = !out_valid_r || out_ready;
  assign tgt = start ? route_tgt : (cutting ? TGT_DISCARD : tgt_r);
  assign o_p_ready = (start ? gate : 1'b1) && ((tgt == TGT_DISCARD) || out_free);
  assign take = i_p_valid && o_p_ready;
  assign seq = start ? i_issue_seq : seq_r;
  assign retire_now = !(HOST_RETIRE_EXT && tgt == TGT_HOST) && (tgt != TGT_PEER) && !cutting;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      cut_r  <= 1'b0;
    end else begin
      if (take) begin
        busy_r <= !i_p.eop;
      end
      if (take && i_p.eop) begin
        cut_r <= 1'b0;
      end else if (cutting) begin
        cut_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && start) begin
      tgt_r <= route_tgt;
      seq_r <= i_issue_seq;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (take && tgt != TGT_DISCARD) begin
      out_valid_r <= 1'b1;
    end else if (out_ready || (out_peer && !i_dl_up)) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && tgt != TGT_DISCARD) begin
      out_tgt_r <= tgt;
      out_r <= i_p;
      out_seq_r <= seq;
    end
  end

  assign o_host_wr_valid = out_valid_r && (out_tgt_r == TGT_HOST);
  assign o_msg_valid = out_valid_r && (out_tgt_r == TGT_MSG);
  assign o_peer_p_valid = out_peer && i_dl_up;
  assign o_host_wr = out_r;
  assign o_msg = out_r;
  assign o_peer_p = out_r;
  assign o_host_wr_seq = out_seq_r;
  assign o_msg_seq = out_seq_r;
  assign o_peer_p_seq = out_seq_r;

  // SCOREBOARD EVENTS
  // A peer write retires when tdy_p2p takes its last line, or when it is cut.
  assign o_issue = take && start;
  assign o_issue_host = (tgt == TGT_HOST);
  assign o_issue_msi = take && start && msi && (tgt == TGT_MSG);
  assign o_leave_valid = take && i_p.eop && retire_now;
  assign o_leave_slot = seq[SLOT_W-1:0];
  assign o_peer_valid = (o_peer_p_valid && i_peer_p_ready && o_peer_p.eop) || cut;
  assign o_peer_slot = out_peer ? out_seq_r[SLOT_W-1:0] : seq_r[SLOT_W-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  // Only the head's own gate and output hold it
  a_p_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_p_valid && !o_p_ready |-> (start && !gate) || (tgt != TGT_DISCARD && !out_free));

  a_p_sop_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p_valid |-> (i_p.sop == start));

  a_host_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_host_wr_valid && !i_host_wr_ready |=> o_host_wr_valid && $stable(
      o_host_wr
  ));

  a_msg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_msg_valid && !i_msg_ready |=> o_msg_valid && $stable(
      o_msg
  ));

  a_peer_p_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_peer_p_valid && !i_peer_p_ready |=> (o_peer_p_valid && $stable(
      o_peer_p
  )) || !i_dl_up);

  // Nothing of a peer write waits on tdy_p2p while the link is down
  a_peer_p_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_dl_up |-> !o_peer_p_valid && !(i_p_valid && !o_p_ready && busy_r && tgt_r == TGT_PEER));

  // A cut peer write is counted once, by its cut or by its last line
  a_peer_cut_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cut |-> !(o_peer_p_valid && i_peer_p_ready));

  a_cut_no_leave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cutting |-> !o_leave_valid);
`endif

endmodule
