// Record of peer read fields in queue order that walks the flushed ones and names those still owed.
module tdy_ord_tx_owe
  import tdy_pkg::*;
  import tdy_p2p_pkg::*;
#(
    parameter int unsigned ENTRIES = 8  // power of two
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic          i_push,
    input tdy_p2p_read_t i_push_read,
    input logic          i_push_owe,   // the entry must be reported if it is flushed
    input logic          i_push_gone,  // the entry is flushed as it arrives
    input logic          i_leave,      // oldest live entry left normally, nothing owed
    input logic          i_flush,      // every live entry is flushed
    input logic          i_hold,       // the walk may not report in this cycle

    output logic o_head_owe,  // oldest live entry
    output tdy_p2p_read_t o_head_read,
    output logic o_report,  // flushed owed entry reported in this cycle
    output tdy_p2p_read_t o_report_read,
    output logic o_empty,  // no live entry
    output logic [$clog2(ENTRIES):0] o_used  // live entries and entries still to walk
);

  localparam int unsigned PTR_W = $clog2(ENTRIES);
  localparam logic [PTR_W:0] FULL = (PTR_W + 1)'(ENTRIES);

  // Entries from rep_r to live_r are flushed or left and are walked one per
  // cycle, and entries from live_r to wr_r are live. Leaving clears the owed
  // flag, so the walk reports only flushed entries.
  tdy_p2p_read_t read_r[ENTRIES];
  logic [ENTRIES-1:0] owe_r;
  logic [PTR_W:0] wr_r;
  logic [PTR_W:0] live_r;
  logic [PTR_W:0] rep_r;

  logic [PTR_W-1:0] wr_slot;
  logic [PTR_W-1:0] live_slot;
  logic [PTR_W-1:0] rep_slot;
  logic walk;
  logic advance;
  logic [PTR_W:0] wr_nxt;
  logic [PTR_W:0] live_nxt;

  assign wr_slot = wr_r[PTR_W-1:0];
  assign live_slot = live_r[PTR_W-1:0];
  assign rep_slot = rep_r[PTR_W-1:0];
  assign walk = (rep_r != live_r);
  assign o_report = walk && owe_r[rep_slot] && !i_hold;
  assign advance = walk && !(i_hold && owe_r[rep_slot]);
  assign wr_nxt = wr_r + (PTR_W + 1)'(i_push);

  always_comb begin
    if (i_flush || (i_push && i_push_gone)) begin
      live_nxt = wr_nxt;
    end else begin
      live_nxt = live_r + (PTR_W + 1)'(i_leave);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r   <= '0;
      live_r <= '0;
      rep_r  <= '0;
      owe_r  <= '0;
    end else begin
      wr_r   <= wr_nxt;
      live_r <= live_nxt;
      rep_r  <= rep_r + (PTR_W + 1)'(advance);
      if (i_leave) begin
        owe_r[live_slot] <= 1'b0;
      end
      if (i_push) begin
        owe_r[wr_slot] <= i_push_owe;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      read_r[wr_slot] <= i_push_read;
    end
  end

  assign o_head_owe    = owe_r[live_slot];
  assign o_head_read   = read_r[live_slot];
  assign o_report_read = read_r[rep_slot];
  assign o_empty       = (live_r == wr_r);
  assign o_used        = wr_r - rep_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [PTR_W:0] used;

  assign used = o_used;

  a_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> used < FULL || advance);

  a_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used <= FULL && (wr_r - live_r) <= used);

  a_leave_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_leave |-> !o_empty);

  a_gone_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push && i_push_gone && !i_flush |-> o_empty && !i_leave);
`endif

endmodule
