// Flip-flop FIFO that takes up to two entries per cycle and gives one.
module tdy_fifo_pair #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,  // a power of two
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_push_first,
    input logic [WIDTH-1:0] i_first_data,
    input logic             i_push_second,  // enters behind the first
    input logic [WIDTH-1:0] i_second_data,

    output logic               o_pop_valid,
    output logic [  WIDTH-1:0] o_pop_data,
    input  logic               i_pop_ready,
    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $fatal(1, "tdy_fifo_pair: DEPTH must be a power of two of at least 2");
  end

  logic [  WIDTH-1:0] mem_r   [DEPTH];
  logic [  PTR_W-1:0] wptr_r;
  logic [  PTR_W-1:0] rptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [        1:0] pushes;
  logic               pop;

  assign pushes = 2'(i_push_first) + 2'(i_push_second);
  assign pop = o_pop_valid && i_pop_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r  <= '0;
      rptr_r  <= '0;
      count_r <= '0;
    end else begin
      wptr_r  <= wptr_r + PTR_W'(pushes);
      rptr_r  <= rptr_r + PTR_W'(pop);
      count_r <= count_r + COUNT_W'(pushes) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push_first) begin
      mem_r[wptr_r] <= i_first_data;
    end
    if (i_push_second) begin
      mem_r[wptr_r+PTR_W'(i_push_first)] <= i_second_data;
    end
  end

  assign o_pop_valid = count_r != '0;
  assign o_pop_data = mem_r[rptr_r];
  assign o_count = count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) + 32'(pushes) <= DEPTH + 32'(pop));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  a_count_ptrs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r != COUNT_W'(DEPTH) |-> PTR_W'(wptr_r - rptr_r) == PTR_W'(count_r));
`endif

endmodule
