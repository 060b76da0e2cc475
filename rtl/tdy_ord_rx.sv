// Receive-side ordering: dispatch of P, NP and CPL heads against posted-write retirement.
module tdy_ord_rx
  import tdy_pkg::*;
#(
    parameter int unsigned STAMP_W = 8,
    parameter int unsigned SB_ENTRIES = 64,  // posted scoreboard, a power of two
    parameter bit HOST_RETIRE_EXT = 1'b0,  // host writes retire on i_p_retire, else when they leave
    parameter bit MSI_ISSUE_EXT = 1'b0  // held MSIs end on i_msi_issued, else none is held
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,

    // HEADS FROM tdy_rxq
    input  logic                       i_p_valid,
    input  tdy_rx_line_t               i_p,
    output logic                       o_p_ready,
    input  logic                       i_np_valid,
    input  tdy_rx_line_t               i_np,
    input  logic         [STAMP_W-1:0] i_np_stamp,
    input  logic                       i_np_retired,   // marks of tdy_rxq, exact at any age
    input  logic                       i_np_issued,
    output logic                       o_np_ready,
    input  logic                       i_cpl_valid,
    input  tdy_rx_line_t               i_cpl,
    input  logic         [STAMP_W-1:0] i_cpl_stamp,
    input  logic                       i_cpl_retired,
    input  logic                       i_cpl_issued,
    output logic                       o_cpl_ready,

    // POSTED TARGETS
    output logic                       o_host_wr_valid,  // to tdy_inb
    output tdy_rx_line_t               o_host_wr,
    output logic         [STAMP_W-1:0] o_host_wr_seq,
    input  logic                       i_host_wr_ready,
    output logic                       o_msg_valid,      // to tdy_msg, MSIs and local messages
    output tdy_rx_line_t               o_msg,
    output logic         [STAMP_W-1:0] o_msg_seq,
    input  logic                       i_msg_ready,
    output logic                       o_peer_p_valid,   // to tdy_p2p
    output tdy_rx_line_t               o_peer_p,
    output logic         [STAMP_W-1:0] o_peer_p_seq,
    input  logic                       i_peer_p_ready,

    // NON-POSTED TARGETS
    output logic         o_host_rd_valid,  // to tdy_inb
    output tdy_rx_line_t o_host_rd,
    input  logic         i_host_rd_ready,
    output logic         o_peer_np_valid,  // to tdy_p2p
    output tdy_rx_line_t o_peer_np,
    input  logic         i_peer_np_ready,
    output logic         o_ur_valid,       // to tdy_inb, answered with a UR completion
    output tdy_rx_line_t o_ur,
    input  logic         i_ur_ready,

    output logic         o_cpl_valid,  // to tdy_cpl
    output tdy_rx_line_t o_cpl,
    input  logic         i_cpl_ready,

    // RETIREMENT
    input  logic                          i_p_retire_valid,  // B of a host write
    input  logic [$clog2(SB_ENTRIES)-1:0] i_p_retire_slot,
    input  logic                          i_msi_issued,      // one held MSI issued
    output logic [           STAMP_W-1:0] o_retire_seq,
    output logic [           STAMP_W-1:0] o_issue_seq
);

  localparam int unsigned SLOT_W = $clog2(SB_ENTRIES);
  localparam int unsigned HELD_W = SLOT_W + 1;

  typedef enum logic [1:0] {
    TGT_DISCARD,
    TGT_A,  // host write, host read or completion
    TGT_B,  // message or peer read
    TGT_C  // peer write or UR request
  } target_e;

  // True when sequence count a has reached b
  function automatic logic reached(input logic [STAMP_W-1:0] a, input logic [STAMP_W-1:0] b);
    logic [STAMP_W-1:0] diff;
    diff = a - b;
    return !diff[STAMP_W-1];
  endfunction

  function automatic logic is_peer(input tdy_route_e route);
    return route inside {ROUTE_PEER0, ROUTE_PEER1, ROUTE_PEER2, ROUTE_PEER3};
  endfunction

  // POSTED SCOREBOARD
  logic [STAMP_W-1:0] issue_seq_r;
  logic [STAMP_W-1:0] retire_seq_r;
  logic [SB_ENTRIES-1:0] done_r;
  logic [15:0] rid_r[SB_ENTRIES];
  logic [HELD_W-1:0] msi_held_r;
  logic [STAMP_W-1:0] in_flight;
  logic sb_room;
  logic [SLOT_W-1:0] retire_slot;
  logic retire_go;

  assign in_flight = issue_seq_r - retire_seq_r;
  assign sb_room = in_flight < STAMP_W'(SB_ENTRIES);
  assign retire_slot = retire_seq_r[SLOT_W-1:0];
  assign retire_go = (retire_seq_r != issue_seq_r) && done_r[retire_slot];

  // P HEAD
  logic p_busy_r;
  target_e p_tgt_r;
  logic [STAMP_W-1:0] p_seq_r;
  logic p_out_valid_r;
  target_e p_out_tgt_r;
  tdy_rx_line_t p_out_r;
  logic [STAMP_W-1:0] p_out_seq_r;
  logic p_out_ready;
  logic p_out_free;
  logic p_start;
  target_e p_route_tgt;
  logic p_write;
  logic p_ro;
  logic p_gate;
  target_e p_tgt;
  logic p_take;
  logic [STAMP_W-1:0] p_seq;
  logic p_retire_now;
  logic p_msi;

  assign p_start = !p_busy_r;
  assign p_ro = i_p.desc.hdr.dw0.ro;
  assign p_write = (i_p.desc.route == ROUTE_HOST_WRITE) || (i_p.desc.route == ROUTE_MSI) || is_peer(
      i_p.desc.route
  );
  assign p_msi = (i_p.desc.route == ROUTE_MSI);

  always_comb begin
    if (!i_dl_up) begin
      p_route_tgt = TGT_DISCARD;
    end else if (i_p.desc.route == ROUTE_HOST_WRITE) begin
      p_route_tgt = TGT_A;
    end else if (i_p.desc.route == ROUTE_MSI || i_p.desc.route == ROUTE_LOCAL_MSG) begin
      p_route_tgt = TGT_B;
    end else if (is_peer(i_p.desc.route)) begin
      p_route_tgt = TGT_C;
    end else begin
      p_route_tgt = TGT_DISCARD;
    end
  end

  // A write without RO waits for held MSIs, and a peer write without RO for
  // the B of every earlier host write.
  always_comb begin
    p_gate = sb_room;
    if (i_dl_up && !p_ro && p_write && (msi_held_r != '0)) begin
      p_gate = 1'b0;
    end
    if (i_dl_up && !p_ro && is_peer(i_p.desc.route) && (retire_seq_r != issue_seq_r)) begin
      p_gate = 1'b0;
    end
  end

  always_comb begin
    case (p_out_tgt_r)
      TGT_A:   p_out_ready = i_host_wr_ready;
      TGT_B:   p_out_ready = i_msg_ready;
      default: p_out_ready = i_peer_p_ready;
    endcase
  end

  assign p_out_free = !p_out_valid_r || p_out_ready;
  assign p_tgt = p_start ? p_route_tgt : p_tgt_r;
  assign o_p_ready = (p_start ? p_gate : 1'b1) && ((p_tgt == TGT_DISCARD) || p_out_free);
  assign p_take = i_p_valid && o_p_ready;
  assign p_seq = p_start ? issue_seq_r : p_seq_r;
  assign p_retire_now = !(HOST_RETIRE_EXT && p_tgt == TGT_A) && (p_tgt != TGT_C);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_busy_r <= 1'b0;
    end else if (p_take) begin
      p_busy_r <= !i_p.eop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p_take && p_start) begin
      p_tgt_r <= p_route_tgt;
      p_seq_r <= issue_seq_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_out_valid_r <= 1'b0;
    end else if (p_take && p_tgt != TGT_DISCARD) begin
      p_out_valid_r <= 1'b1;
    end else if (p_out_ready) begin
      p_out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p_take && p_tgt != TGT_DISCARD) begin
      p_out_tgt_r <= p_tgt;
      p_out_r <= i_p;
      p_out_seq_r <= p_seq;
    end
  end

  assign o_host_wr_valid = p_out_valid_r && (p_out_tgt_r == TGT_A);
  assign o_msg_valid = p_out_valid_r && (p_out_tgt_r == TGT_B);
  assign o_peer_p_valid = p_out_valid_r && (p_out_tgt_r == TGT_C);
  assign o_host_wr = p_out_r;
  assign o_msg = p_out_r;
  assign o_peer_p = p_out_r;
  assign o_host_wr_seq = p_out_seq_r;
  assign o_msg_seq = p_out_seq_r;
  assign o_peer_p_seq = p_out_seq_r;

  // A peer write retires when tdy_p2p takes its last line
  logic peer_p_last;

  assign peer_p_last = o_peer_p_valid && i_peer_p_ready && o_peer_p.eop;

  // SCOREBOARD UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_seq_r <= '0;
      retire_seq_r <= '0;
      done_r <= '0;
      msi_held_r <= '0;
    end else begin
      if (retire_go) begin
        done_r[retire_slot] <= 1'b0;
        retire_seq_r <= retire_seq_r + STAMP_W'(1);
      end
      if (p_take && p_start) begin
        issue_seq_r <= issue_seq_r + STAMP_W'(1);
      end
      if (p_take && i_p.eop && p_retire_now) begin
        done_r[p_seq[SLOT_W-1:0]] <= 1'b1;
      end
      if (HOST_RETIRE_EXT && i_p_retire_valid) begin
        done_r[i_p_retire_slot] <= 1'b1;
      end
      if (peer_p_last) begin
        done_r[p_out_seq_r[SLOT_W-1:0]] <= 1'b1;
      end
      if (MSI_ISSUE_EXT) begin
        msi_held_r <= msi_held_r + HELD_W'(p_take && p_start && p_msi && p_tgt == TGT_B)
            - HELD_W'(i_msi_issued);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (p_take && p_start) begin
      rid_r[issue_seq_r[SLOT_W-1:0]] <= i_p.desc.hdr.dw1[31:16];
    end
  end

  assign o_retire_seq = retire_seq_r;
  assign o_issue_seq  = issue_seq_r;

  // HEAD JUDGEMENT
  // The stamp comparison wraps after 2**(STAMP_W-1) posted TLPs, so a head
  // that has aged in tdy_rxq comes with the marks of tdy_rxq set, and a head
  // waiting at its first line keeps its judgement in a latch. The stamp
  // decides for a head the pointer has not yet passed, which is always in
  // range, and in the cycle the pointer passes it.
  logic np_seen_r;  // same NP head waiting in the cycle before
  logic cpl_seen_r;
  logic np_retired_r;
  logic np_issued_r;
  logic cpl_retired_r;
  logic cpl_issued_r;
  logic np_retired;
  logic np_issued;
  logic cpl_retired;
  logic cpl_issued;

  assign np_retired = i_np_retired || (np_seen_r && np_retired_r) || reached(
      retire_seq_r, i_np_stamp
  );
  assign np_issued = i_np_issued || (np_seen_r && np_issued_r) || reached(issue_seq_r, i_np_stamp);
  assign cpl_retired = i_cpl_retired || (cpl_seen_r && cpl_retired_r) || reached(
      retire_seq_r, i_cpl_stamp
  );
  assign cpl_issued = i_cpl_issued || (cpl_seen_r && cpl_issued_r) || reached(
      issue_seq_r, i_cpl_stamp
  );

  // IDO CHECK
  // A head with IDO waits for earlier scoreboard entries with its ID. The
  // match is registered, and it is used only when the same head was waiting in
  // the cycle before and every earlier posted TLP had been issued then, so no
  // earlier entry can appear after the snapshot. The span is only meaningful
  // before the head's retirement latch is set, and once it is set the head
  // goes without a match.
  logic [SLOT_W-1:0] offset[SB_ENTRIES];
  logic [STAMP_W-1:0] np_span;
  logic [STAMP_W-1:0] cpl_span;
  logic [SB_ENTRIES-1:0] np_match;
  logic [SB_ENTRIES-1:0] cpl_match;
  logic np_ido_ok_r;
  logic cpl_ido_ok_r;
  logic np_ido_now;
  logic cpl_ido_now;

  assign np_span = i_np_stamp - retire_seq_r;
  assign cpl_span = i_cpl_stamp - retire_seq_r;

  assign np_ido_now = np_retired || (np_issued && !(|np_match));
  assign cpl_ido_now = cpl_retired || (cpl_issued && !(|cpl_match));

  for (genvar s = 0; s < SB_ENTRIES; s++) begin : g_match
    assign offset[s] = SLOT_W'(s) - retire_slot;
    assign np_match[s] = !done_r[s] && (STAMP_W'(offset[s]) < np_span)
        && (rid_r[s] == i_np.desc.hdr.dw1[31:16]);
    assign cpl_match[s] = !done_r[s] && (STAMP_W'(offset[s]) < cpl_span)
        && (rid_r[s] == i_cpl.desc.hdr.dw1[31:16]);
  end

  // NP HEAD
  logic np_busy_r;
  target_e np_tgt_r;
  logic np_out_valid_r;
  target_e np_out_tgt_r;
  tdy_rx_line_t np_out_r;
  logic np_out_ready;
  logic np_out_free;
  logic np_start;
  target_e np_route_tgt;
  logic np_gate;
  target_e np_tgt;
  logic np_take;

  assign np_start = !np_busy_r;

  always_comb begin
    if (!i_dl_up) begin
      np_route_tgt = TGT_DISCARD;
    end else if (i_np.desc.route == ROUTE_HOST_READ) begin
      np_route_tgt = TGT_A;
    end else if (is_peer(i_np.desc.route)) begin
      np_route_tgt = TGT_B;
    end else if (i_np.desc.route == ROUTE_UR) begin
      np_route_tgt = TGT_C;
    end else begin
      np_route_tgt = TGT_DISCARD;
    end
  end

  always_comb begin
    if (np_route_tgt == TGT_DISCARD || np_route_tgt == TGT_C) begin
      np_gate = 1'b1;
    end else if (i_np.desc.hdr.dw0.ido) begin
      np_gate = np_seen_r && np_ido_ok_r;
    end else begin
      np_gate = np_retired;
    end
  end

  always_comb begin
    case (np_out_tgt_r)
      TGT_A:   np_out_ready = i_host_rd_ready;
      TGT_B:   np_out_ready = i_peer_np_ready;
      default: np_out_ready = i_ur_ready;
    endcase
  end

  assign np_out_free = !np_out_valid_r || np_out_ready;
  assign np_tgt = np_start ? np_route_tgt : np_tgt_r;
  assign o_np_ready = (np_start ? np_gate : 1'b1) && ((np_tgt == TGT_DISCARD) || np_out_free);
  assign np_take = i_np_valid && o_np_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      np_busy_r <= 1'b0;
      np_out_valid_r <= 1'b0;
      np_seen_r <= 1'b0;
      np_ido_ok_r <= 1'b0;
      np_retired_r <= 1'b0;
      np_issued_r <= 1'b0;
    end else begin
      if (np_take) begin
        np_busy_r <= !i_np.eop;
      end
      if (np_take && np_tgt != TGT_DISCARD) begin
        np_out_valid_r <= 1'b1;
      end else if (np_out_ready) begin
        np_out_valid_r <= 1'b0;
      end
      np_seen_r    <= i_np_valid && np_start && !np_take;
      np_ido_ok_r  <= np_ido_now;
      np_retired_r <= np_retired;
      np_issued_r  <= np_issued;
    end
  end

  always_ff @(posedge i_clk) begin
    if (np_take && np_start) begin
      np_tgt_r <= np_route_tgt;
    end
    if (np_take && np_tgt != TGT_DISCARD) begin
      np_out_tgt_r <= np_tgt;
      np_out_r <= i_np;
    end
  end

  assign o_host_rd_valid = np_out_valid_r && (np_out_tgt_r == TGT_A);
  assign o_peer_np_valid = np_out_valid_r && (np_out_tgt_r == TGT_B);
  assign o_ur_valid = np_out_valid_r && (np_out_tgt_r == TGT_C);
  assign o_host_rd = np_out_r;
  assign o_peer_np = np_out_r;
  assign o_ur = np_out_r;

  // CPL HEAD
  logic cpl_busy_r;
  logic cpl_discard_r;
  logic cpl_out_valid_r;
  tdy_rx_line_t cpl_out_r;
  logic cpl_start;
  logic cpl_discard;
  logic cpl_gate;
  logic cpl_take;

  assign cpl_start   = !cpl_busy_r;
  assign cpl_discard = cpl_start ? !i_dl_up : cpl_discard_r;

  always_comb begin
    if (!i_dl_up || i_cpl.desc.hdr.dw0.ro) begin
      cpl_gate = 1'b1;
    end else if (i_cpl.desc.hdr.dw0.ido) begin
      cpl_gate = cpl_seen_r && cpl_ido_ok_r;
    end else begin
      cpl_gate = cpl_retired;
    end
  end

  assign o_cpl_ready = (cpl_start ? cpl_gate : 1'b1)
      && (cpl_discard || !cpl_out_valid_r || i_cpl_ready);
  assign cpl_take = i_cpl_valid && o_cpl_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_busy_r <= 1'b0;
      cpl_discard_r <= 1'b0;
      cpl_out_valid_r <= 1'b0;
      cpl_seen_r <= 1'b0;
      cpl_ido_ok_r <= 1'b0;
      cpl_retired_r <= 1'b0;
      cpl_issued_r <= 1'b0;
    end else begin
      if (cpl_take) begin
        cpl_busy_r <= !i_cpl.eop;
        cpl_discard_r <= cpl_discard;
      end
      if (cpl_take && !cpl_discard) begin
        cpl_out_valid_r <= 1'b1;
      end else if (i_cpl_ready) begin
        cpl_out_valid_r <= 1'b0;
      end
      cpl_seen_r    <= i_cpl_valid && cpl_start && !cpl_take;
      cpl_ido_ok_r  <= cpl_ido_now;
      cpl_retired_r <= cpl_retired;
      cpl_issued_r  <= cpl_issued;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cpl_take && !cpl_discard) begin
      cpl_out_r <= i_cpl;
    end
  end

  assign o_cpl_valid = cpl_out_valid_r;
  assign o_cpl = cpl_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_sb_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(in_flight) <= SB_ENTRIES);

  a_retire_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire_go |-> done_r[retire_slot] && (in_flight != '0));

  if (HOST_RETIRE_EXT) begin : g_retire_check
    // Slots that wait for their B
    logic [SB_ENTRIES-1:0] host_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        host_r <= '0;
      end else begin
        if (retire_go) begin
          host_r[retire_slot] <= 1'b0;
        end
        if (p_take && p_start) begin
          host_r[issue_seq_r[SLOT_W-1:0]] <= (p_tgt == TGT_A);
        end
      end
    end

    // Slots whose B has come since their issue
    logic [SB_ENTRIES-1:0] b_seen_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        b_seen_r <= '0;
      end else begin
        if (p_take && p_start) begin
          b_seen_r[issue_seq_r[SLOT_W-1:0]] <= 1'b0;
        end
        if (i_p_retire_valid) begin
          b_seen_r[i_p_retire_slot] <= 1'b1;
        end
      end
    end

    // The pointer passes a host write only after its B, so an MSI that
    // tdy_msg holds until the pointer passes it follows every earlier B.
    a_retire_after_b :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_go && host_r[retire_slot] |-> b_seen_r[retire_slot]);

    a_retire_in_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p_retire_valid |-> host_r[i_p_retire_slot] && !done_r[i_p_retire_slot]
                           && (STAMP_W'(SLOT_W'(i_p_retire_slot - retire_slot)) < in_flight));
  end

  // Only the P head's own gate and output hold it
  a_p_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_p_valid && !o_p_ready |-> (p_start && !p_gate) || (p_tgt != TGT_DISCARD && !p_out_free));

  a_no_issue_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_take && p_start |-> sb_room);

  if (MSI_ISSUE_EXT) begin : g_msi_check
    a_msi_issued_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msi_issued |-> msi_held_r != '0);
  end

  // Posted counts that never wrap, and the stamp of each head taken against
  // them when it arrives. A head with a mark of tdy_rxq can carry an aged
  // stamp, and tdy_rxq checks its marks against counts of its own.
  longint unsigned issued_total_r;
  longint unsigned retired_total_r;
  longint unsigned np_stamp_total_r;
  longint unsigned cpl_stamp_total_r;
  longint unsigned np_stamp_total;
  longint unsigned cpl_stamp_total;

  function automatic longint unsigned stamp_total(input logic [STAMP_W-1:0] stamp);
    logic [STAMP_W-1:0] ahead;
    ahead = stamp - retire_seq_r;
    if (ahead[STAMP_W-1]) begin
      return retired_total_r - longint'(STAMP_W'(-ahead));
    end
    return retired_total_r + longint'(ahead);
  endfunction

  assign np_stamp_total  = np_seen_r ? np_stamp_total_r : stamp_total(i_np_stamp);
  assign cpl_stamp_total = cpl_seen_r ? cpl_stamp_total_r : stamp_total(i_cpl_stamp);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_total_r  <= '0;
      retired_total_r <= '0;
    end else begin
      issued_total_r  <= issued_total_r + longint'(p_take && p_start);
      retired_total_r <= retired_total_r + longint'(retire_go);
    end
    np_stamp_total_r  <= np_stamp_total;
    cpl_stamp_total_r <= cpl_stamp_total;
  end

  // The judgement of a waiting head follows the whole posted counts
  a_np_retired_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_np_valid && np_start && !i_np_retired
    |-> np_retired == (retired_total_r >= np_stamp_total));

  a_np_issued_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_np_valid && np_start && !i_np_retired && !i_np_issued
    |-> np_issued == (issued_total_r >= np_stamp_total));

  a_cpl_retired_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid && cpl_start && !i_cpl_retired
    |-> cpl_retired == (retired_total_r >= cpl_stamp_total));

  a_cpl_issued_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid && cpl_start && !i_cpl_retired && !i_cpl_issued
    |-> cpl_issued == (issued_total_r >= cpl_stamp_total));

  a_np_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    np_take && np_start && i_dl_up && np_tgt != TGT_C && !i_np.desc.hdr.dw0.ido
    |-> i_np_retired || retired_total_r >= np_stamp_total);

  a_cpl_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cpl_take && cpl_start && i_dl_up && !i_cpl.desc.hdr.dw0.ro && !i_cpl.desc.hdr.dw0.ido
    |-> i_cpl_retired || retired_total_r >= cpl_stamp_total);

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
    o_peer_p_valid && !i_peer_p_ready |=> o_peer_p_valid && $stable(
      o_peer_p
  ));

  a_host_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_host_rd_valid && !i_host_rd_ready |=> o_host_rd_valid && $stable(
      o_host_rd
  ));

  a_peer_np_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_peer_np_valid && !i_peer_np_ready |=> o_peer_np_valid && $stable(
      o_peer_np
  ));

  a_ur_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ur_valid && !i_ur_ready |=> o_ur_valid && $stable(
      o_ur
  ));

  a_cpl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(
      o_cpl
  ));

  a_p_sop_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p_valid |-> (i_p.sop == p_start));

  a_np_sop_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_np_valid |-> (i_np.sop == np_start));

  a_cpl_sop_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid |-> (i_cpl.sop == cpl_start));
`endif

endmodule
