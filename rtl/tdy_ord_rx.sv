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

  // POSTED SCOREBOARD
  logic [STAMP_W-1:0] issue_seq;
  logic [STAMP_W-1:0] retire_seq;
  logic retire_go;
  logic sb_room;
  logic msi_held;
  logic p_first;
  logic p_first_host;
  logic p_first_msi;
  logic p_leave_valid;
  logic [SLOT_W-1:0] p_leave_slot;
  logic peer_done_valid;
  logic [SLOT_W-1:0] peer_done_slot;
  logic np_match;
  logic cpl_match;

  tdy_ord_rx_sb #(
      .STAMP_W        (STAMP_W),
      .SB_ENTRIES     (SB_ENTRIES),
      .HOST_RETIRE_EXT(HOST_RETIRE_EXT),
      .MSI_ISSUE_EXT  (MSI_ISSUE_EXT)
  ) u_sb (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_issue         (p_first),
      .i_issue_host    (p_first_host),
      .i_issue_msi     (p_first_msi),
      .i_issue_rid     (i_p.desc.hdr.dw1[31:16]),
      .o_issue_seq     (issue_seq),
      .o_room          (sb_room),
      .o_msi_held      (msi_held),
      .i_leave_valid   (p_leave_valid),
      .i_leave_slot    (p_leave_slot),
      .i_peer_valid    (peer_done_valid),
      .i_peer_slot     (peer_done_slot),
      .i_p_retire_valid(i_p_retire_valid),
      .i_p_retire_slot (i_p_retire_slot),
      .i_msi_issued    (i_msi_issued),
      .o_retire_seq    (retire_seq),
      .o_retire_go     (retire_go),
      .i_np_stamp      (i_np_stamp),
      .i_np_rid        (i_np.desc.hdr.dw1[31:16]),
      .o_np_match      (np_match),
      .i_cpl_stamp     (i_cpl_stamp),
      .i_cpl_rid       (i_cpl.desc.hdr.dw1[31:16]),
      .o_cpl_match     (cpl_match)
  );

  assign o_retire_seq = retire_seq;
  assign o_issue_seq  = issue_seq;

  // P HEAD
  tdy_ord_rx_p #(
      .STAMP_W        (STAMP_W),
      .SB_ENTRIES     (SB_ENTRIES),
      .HOST_RETIRE_EXT(HOST_RETIRE_EXT)
  ) u_p (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dl_up        (i_dl_up),
      .i_p_valid      (i_p_valid),
      .i_p            (i_p),
      .o_p_ready      (o_p_ready),
      .o_host_wr_valid(o_host_wr_valid),
      .o_host_wr      (o_host_wr),
      .o_host_wr_seq  (o_host_wr_seq),
      .i_host_wr_ready(i_host_wr_ready),
      .o_msg_valid    (o_msg_valid),
      .o_msg          (o_msg),
      .o_msg_seq      (o_msg_seq),
      .i_msg_ready    (i_msg_ready),
      .o_peer_p_valid (o_peer_p_valid),
      .o_peer_p       (o_peer_p),
      .o_peer_p_seq   (o_peer_p_seq),
      .i_peer_p_ready (i_peer_p_ready),
      .i_issue_seq    (issue_seq),
      .i_retire_seq   (retire_seq),
      .i_room         (sb_room),
      .i_msi_held     (msi_held),
      .o_issue        (p_first),
      .o_issue_host   (p_first_host),
      .o_issue_msi    (p_first_msi),
      .o_leave_valid  (p_leave_valid),
      .o_leave_slot   (p_leave_slot),
      .o_peer_valid   (peer_done_valid),
      .o_peer_slot    (peer_done_slot)
  );

  // NP HEAD
  logic np_start;
  // verilator lint_off UNUSEDSIGNAL
  // The first-line strobes are read by the ordering cover points.
  logic np_first;
  logic cpl_first;
  // verilator lint_on UNUSEDSIGNAL
  logic np_first_ordered;
  logic np_seen;
  logic np_retired;
  logic np_issued;

  tdy_ord_rx_np #(
      .STAMP_W(STAMP_W)
  ) u_np (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dl_up        (i_dl_up),
      .i_np_valid     (i_np_valid),
      .i_np           (i_np),
      .i_np_stamp     (i_np_stamp),
      .i_np_retired   (i_np_retired),
      .i_np_issued    (i_np_issued),
      .o_np_ready     (o_np_ready),
      .o_host_rd_valid(o_host_rd_valid),
      .o_host_rd      (o_host_rd),
      .i_host_rd_ready(i_host_rd_ready),
      .o_peer_np_valid(o_peer_np_valid),
      .o_peer_np      (o_peer_np),
      .i_peer_np_ready(i_peer_np_ready),
      .o_ur_valid     (o_ur_valid),
      .o_ur           (o_ur),
      .i_ur_ready     (i_ur_ready),
      .i_retire_seq   (retire_seq),
      .i_issue_seq    (issue_seq),
      .i_match        (np_match),
      .o_start        (np_start),
      .o_first        (np_first),
      .o_first_ordered(np_first_ordered),
      .o_seen         (np_seen),
      .o_retired      (np_retired),
      .o_issued       (np_issued)
  );

  // CPL HEAD
  logic cpl_start;
  logic cpl_first_ordered;
  logic cpl_seen;
  logic cpl_retired;
  logic cpl_issued;

  tdy_ord_rx_cpl #(
      .STAMP_W(STAMP_W)
  ) u_cpl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dl_up        (i_dl_up),
      .i_cpl_valid    (i_cpl_valid),
      .i_cpl          (i_cpl),
      .i_cpl_stamp    (i_cpl_stamp),
      .i_cpl_retired  (i_cpl_retired),
      .i_cpl_issued   (i_cpl_issued),
      .o_cpl_ready    (o_cpl_ready),
      .o_cpl_valid    (o_cpl_valid),
      .o_cpl          (o_cpl),
      .i_cpl_ready    (i_cpl_ready),
      .i_retire_seq   (retire_seq),
      .i_issue_seq    (issue_seq),
      .i_match        (cpl_match),
      .o_start        (cpl_start),
      .o_first        (cpl_first),
      .o_first_ordered(cpl_first_ordered),
      .o_seen         (cpl_seen),
      .o_retired      (cpl_retired),
      .o_issued       (cpl_issued)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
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
    ahead = stamp - retire_seq;
    if (ahead[STAMP_W-1]) begin
      return retired_total_r - longint'(STAMP_W'(-ahead));
    end
    return retired_total_r + longint'(ahead);
  endfunction

  assign np_stamp_total  = np_seen ? np_stamp_total_r : stamp_total(i_np_stamp);
  assign cpl_stamp_total = cpl_seen ? cpl_stamp_total_r : stamp_total(i_cpl_stamp);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_total_r  <= '0;
      retired_total_r <= '0;
    end else begin
      issued_total_r  <= issued_total_r + longint'(p_first);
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
    np_first_ordered |-> i_np_retired || retired_total_r >= np_stamp_total);

  a_cpl_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cpl_first_ordered |-> i_cpl_retired || retired_total_r >= cpl_stamp_total);
`endif

endmodule
