// Merge of transmit line streams into one transmit queue input, round robin at TLP boundaries.
module tdy_tx_merge
  import tdy_pkg::*;
#(
    parameter int unsigned INPUTS = 2,
    parameter logic [INPUTS-1:0] CUT = '0  // inputs that give up the rest of a TLP on a flush
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,  // the queue discards every line

    input  logic         [INPUTS-1:0] i_valid,
    input  tdy_tx_line_t [INPUTS-1:0] i_line,
    output logic         [INPUTS-1:0] o_ready,

    output logic         o_valid,
    output tdy_tx_line_t o_line,
    input  logic         i_ready
);

  localparam int unsigned SEL_W = (INPUTS > 1) ? $clog2(INPUTS) : 1;

  // ARBITRATION
  // A grant holds from the first line of a TLP to its last. At a boundary the
  // search starts after the input that sent the last TLP. An input in CUT
  // never sends the rest of a TLP that a flush cut, so a flush ends its grant,
  // and the merge then sends one end line of its own. The queue discards that
  // line like every line of the flush, and its framing stays whole.
  logic locked_r;
  logic closing_r;
  tdy_tx_line_t close_line;
  logic [SEL_W-1:0] owner_r;
  logic [SEL_W-1:0] last_r;
  logic [SEL_W-1:0] pick;
  logic [SEL_W-1:0] sel;
  logic transfer;

  always_comb begin
    pick = last_r;
    for (int step = INPUTS; step >= 1; step--) begin
      logic [SEL_W-1:0] candidate;
      candidate = (32'(last_r) + step >= INPUTS) ? SEL_W'(32'(last_r) + step - INPUTS)
          : SEL_W'(32'(last_r) + step);
      if (i_valid[candidate]) begin
        pick = candidate;
      end
    end
    sel = locked_r ? owner_r : pick;
  end

  always_comb begin
    close_line = '0;
    close_line.eop = 1'b1;
  end

  assign o_valid  = closing_r || i_valid[sel];
  assign o_line   = closing_r ? close_line : i_line[sel];
  assign transfer = o_valid && i_ready;

  always_comb begin
    o_ready = '0;
    o_ready[sel] = i_ready && !closing_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r  <= 1'b0;
      closing_r <= 1'b0;
      owner_r   <= '0;
      last_r    <= SEL_W'(INPUTS - 1);
    end else if (closing_r) begin
      closing_r <= !transfer;
    end else if (transfer) begin
      locked_r <= !o_line.eop;
      owner_r  <= sel;
      if (o_line.eop) begin
        last_r <= sel;
      end
    end else if (i_flush && locked_r && CUT[owner_r]) begin
      locked_r  <= 1'b0;
      closing_r <= 1'b1;
      last_r    <= owner_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_first_line_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (transfer && !locked_r && !closing_r) |-> o_line.sop);

  a_locked_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (transfer && locked_r) |-> !o_line.sop);

  a_cut_input_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flush && transfer && !closing_r |-> !CUT[sel]);

  a_owner_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(sel) < INPUTS);
`endif

endmodule
