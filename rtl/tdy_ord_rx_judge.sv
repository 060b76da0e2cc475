// Judgement of a NP or CPL head against the posted retirement and issue pointers.
module tdy_ord_rx_judge #(
    parameter int unsigned STAMP_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_wait,          // first line offered and not taken
    input logic [STAMP_W-1:0] i_stamp,
    input logic               i_mark_retired,  // marks of tdy_rxq, exact at any age
    input logic               i_mark_issued,
    input logic [STAMP_W-1:0] i_retire_seq,
    input logic [STAMP_W-1:0] i_issue_seq,
    input logic               i_match,         // IDO match of the scoreboard

    output logic o_seen,     // same head waited in the cycle before
    output logic o_retired,  // every earlier posted TLP retired
    output logic o_issued,   // every earlier posted TLP issued
    output logic o_ido_ok    // IDO rule met by the snapshot of the cycle before
);

  // True when sequence count a has reached b
  function automatic logic reached(input logic [STAMP_W-1:0] a, input logic [STAMP_W-1:0] b);
    logic [STAMP_W-1:0] diff;
    diff = a - b;
    return !diff[STAMP_W-1];
  endfunction

  // The stamp comparison wraps after 2**(STAMP_W-1) posted TLPs, so a head
  // that has aged in tdy_rxq comes with the marks set, and a head waiting at
  // its first line keeps its judgement in the latches below. The stamp
  // decides for a head the pointer has not yet passed, which is always in
  // range, and in the cycle the pointer passes it.
  logic seen_r;
  logic retired_r;
  logic issued_r;
  logic ido_ok_r;
  logic ido_now;

  assign o_seen = seen_r;
  assign o_retired = i_mark_retired || (seen_r && retired_r) || reached(i_retire_seq, i_stamp);
  assign o_issued = i_mark_issued || (seen_r && issued_r) || reached(i_issue_seq, i_stamp);

  // The match is registered, and it is used only when the same head was
  // waiting in the cycle before and every earlier posted TLP had been issued
  // then, so no earlier entry can appear after the snapshot.
  assign ido_now = o_retired || (o_issued && !i_match);
  assign o_ido_ok = seen_r && ido_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r    <= 1'b0;
      retired_r <= 1'b0;
      issued_r  <= 1'b0;
      ido_ok_r  <= 1'b0;
    end else begin
      seen_r    <= i_wait;
      retired_r <= o_retired;
      issued_r  <= o_issued;
      ido_ok_r  <= ido_now;
    end
  end

endmodule
