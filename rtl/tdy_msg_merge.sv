// Merge of two posted TLP streams into one transmit queue input, round robin at TLP boundaries.
module tdy_msg_merge
  import tdy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic         i_a_valid,
    input  tdy_tx_line_t i_a,
    output logic         o_a_ready,
    input  logic         i_b_valid,
    input  tdy_tx_line_t i_b,
    output logic         o_b_ready,

    output logic         o_valid,
    output tdy_tx_line_t o_line,
    input  logic         i_ready
);

  // ARBITRATION
  // A grant holds from the first line of a TLP to its last, and the other
  // input is preferred at the next boundary.
  logic locked_r;
  logic owner_b_r;
  logic prefer_b_r;
  logic grant_b;
  logic transfer;

  always_comb begin
    if (locked_r) begin
      grant_b = owner_b_r;
    end else if (i_a_valid && i_b_valid) begin
      grant_b = prefer_b_r;
    end else begin
      grant_b = i_b_valid;
    end
  end

  assign o_valid   = grant_b ? i_b_valid : i_a_valid;
  assign o_line    = grant_b ? i_b : i_a;
  assign o_a_ready = i_ready && !grant_b;
  assign o_b_ready = i_ready && grant_b;
  assign transfer  = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r   <= 1'b0;
      owner_b_r  <= 1'b0;
      prefer_b_r <= 1'b0;
    end else if (transfer) begin
      locked_r  <= !o_line.eop;
      owner_b_r <= grant_b;
      if (o_line.eop) begin
        prefer_b_r <= !grant_b;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_first_line_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (transfer && !locked_r) |-> o_line.sop);

  a_locked_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (transfer && locked_r) |-> !o_line.sop);
`endif

endmodule
