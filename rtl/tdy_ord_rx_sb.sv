// Posted scoreboard of the receive ordering: sequence numbers, retirement, held MSIs and IDO matches.
module tdy_ord_rx_sb
  import tdy_pkg::*;
#(
    parameter int unsigned STAMP_W = 8,
    parameter int unsigned SB_ENTRIES = 64,  // a power of two
    parameter bit HOST_RETIRE_EXT = 1'b0,
    parameter bit MSI_ISSUE_EXT = 1'b0,
    localparam int unsigned SLOT_W = $clog2(SB_ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ISSUE AT THE P HEAD
    input  logic               i_issue,       // first line of a posted TLP leaves
    // verilator lint_off UNUSEDSIGNAL
    // Only the retirement checks read it.
    input  logic               i_issue_host,  // host write that waits for its B
    // verilator lint_on UNUSEDSIGNAL
    input  logic               i_issue_msi,   // MSI held until tdy_msg issues it
    input  logic [       15:0] i_issue_rid,
    output logic [STAMP_W-1:0] o_issue_seq,
    output logic               o_room,
    output logic               o_msi_held,

    // DONE SLOTS
    input  logic               i_leave_valid,     // last line left, nothing later to wait for
    input  logic [ SLOT_W-1:0] i_leave_slot,
    input  logic               i_peer_valid,      // last line of a peer write taken
    input  logic [ SLOT_W-1:0] i_peer_slot,
    input  logic               i_p_retire_valid,  // B of a host write
    input  logic [ SLOT_W-1:0] i_p_retire_slot,
    input  logic               i_msi_issued,
    output logic [STAMP_W-1:0] o_retire_seq,
    output logic               o_retire_go,

    // IDO MATCH OF THE NP AND CPL HEADS
    input  logic [STAMP_W-1:0] i_np_stamp,
    input  logic [       15:0] i_np_rid,
    output logic               o_np_match,   // an earlier open host write has the ID
    input  logic [STAMP_W-1:0] i_cpl_stamp,
    input  logic [       15:0] i_cpl_rid,
    output logic               o_cpl_match
);

  localparam int unsigned HELD_W = SLOT_W + 1;

  // SCOREBOARD
  logic [STAMP_W-1:0] issue_seq_r;
  logic [STAMP_W-1:0] retire_seq_r;
  logic [SB_ENTRIES-1:0] done_r;
  logic [15:0] rid_r[SB_ENTRIES];
  logic [HELD_W-1:0] msi_held_r;
  logic [STAMP_W-1:0] in_flight;
  logic [SLOT_W-1:0] retire_slot;
  logic retire_go;

  assign in_flight   = issue_seq_r - retire_seq_r;
  assign retire_slot = retire_seq_r[SLOT_W-1:0];
  assign retire_go   = (retire_seq_r != issue_seq_r) && done_r[retire_slot];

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
      if (i_issue) begin
        issue_seq_r <= issue_seq_r + STAMP_W'(1);
      end
      if (i_leave_valid) begin
        done_r[i_leave_slot] <= 1'b1;
      end
      if (HOST_RETIRE_EXT && i_p_retire_valid) begin
        done_r[i_p_retire_slot] <= 1'b1;
      end
      if (i_peer_valid) begin
        done_r[i_peer_slot] <= 1'b1;
      end
      if (MSI_ISSUE_EXT) begin
        msi_held_r <= msi_held_r + HELD_W'(i_issue_msi) - HELD_W'(i_msi_issued);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      rid_r[issue_seq_r[SLOT_W-1:0]] <= i_issue_rid;
    end
  end

  assign o_issue_seq = issue_seq_r;
  assign o_retire_seq = retire_seq_r;
  assign o_retire_go = retire_go;
  assign o_room = in_flight < STAMP_W'(SB_ENTRIES);
  assign o_msi_held = msi_held_r != '0;

  // IDO MATCH
  // The span from the retirement pointer to the stamp is only meaningful
  // while the head has not retired, and the heads use the match only then.
  logic [SLOT_W-1:0] offset[SB_ENTRIES];
  logic [STAMP_W-1:0] np_span;
  logic [STAMP_W-1:0] cpl_span;
  logic [SB_ENTRIES-1:0] np_match;
  logic [SB_ENTRIES-1:0] cpl_match;

  assign np_span  = i_np_stamp - retire_seq_r;
  assign cpl_span = i_cpl_stamp - retire_seq_r;

  for (genvar s = 0; s < SB_ENTRIES; s++) begin : g_match
    assign offset[s] = SLOT_W'(s) - retire_slot;
    assign np_match[s] = !done_r[s] && (STAMP_W'(offset[s]) < np_span) && (rid_r[s] == i_np_rid);
    assign cpl_match[s] = !done_r[s] && (STAMP_W'(offset[s]) < cpl_span) && (rid_r[s] == i_cpl_rid);
  end

  assign o_np_match  = |np_match;
  assign o_cpl_match = |cpl_match;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_sb_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(in_flight) <= SB_ENTRIES);

  a_retire_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire_go |-> done_r[retire_slot] && (in_flight != '0));

  a_no_issue_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_room);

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
        if (i_issue) begin
          host_r[issue_seq_r[SLOT_W-1:0]] <= i_issue_host;
        end
      end
    end

    // Slots whose B has come since their issue
    logic [SB_ENTRIES-1:0] b_seen_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        b_seen_r <= '0;
      end else begin
        if (i_issue) begin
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

  if (MSI_ISSUE_EXT) begin : g_msi_check
    a_msi_issued_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msi_issued |-> msi_held_r != '0);
  end
`endif

endmodule
