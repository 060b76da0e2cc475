// One-line skid buffer with a registered ready that passes the input through while it is empty.
module tdy_p2p_skid #(
    parameter int unsigned WIDTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_ready,

    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_ready
);

  logic             held_r;
  logic [WIDTH-1:0] data_r;

  assign o_ready = !held_r;
  assign o_valid = held_r || i_valid;
  assign o_data  = held_r ? data_r : i_data;

  // A line offered while the ready output is high and not taken is kept
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else if (held_r) begin
      held_r <= !i_ready;
    end else begin
      held_r <= i_valid && !i_ready;
    end
  end

  // Data needs no reset, it is read only while held_r is set
  always_ff @(posedge i_clk) begin
    if (!held_r) begin
      data_r <= i_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(
      o_data
  )));
`endif

endmodule
