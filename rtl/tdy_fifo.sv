// Synchronous FIFO in flip-flops with valid/ready on both sides.
module tdy_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_push_valid,
    input  logic [          WIDTH-1:0] i_push_data,
    output logic                       o_push_ready,
    output logic                       o_pop_valid,
    output logic [          WIDTH-1:0] o_pop_data,
    input  logic                       i_pop_ready,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);
  localparam int unsigned FLOP_LIMIT = 4096;

  // FLOP LIMIT
  // Under -Wno-fatal a $fatal is only a warning, so the instance of a module
  // that does not exist stops every tool on an array above the limit.
  if (WIDTH * DEPTH > FLOP_LIMIT) begin : g_size_err
    $fatal(
        1,
        "tdy_fifo: %0d x %0d bits is above the %0d-bit flip-flop limit, use a RAM",
        WIDTH,
        DEPTH,
        FLOP_LIMIT
    );
    tdy_fifo_above_flop_limit u_above_flop_limit ();
  end

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wptr_r;
  logic [PTR_W-1:0] rptr_r;
  logic [COUNT_W-1:0] count_r;
  logic push;
  logic pop;

  assign o_push_ready = (count_r != FULL);
  assign o_pop_valid = (count_r != '0);
  assign o_pop_data = mem_r[rptr_r];
  assign o_count = count_r;

  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wptr_r  <= '0;
      rptr_r  <= '0;
      count_r <= '0;
    end else begin
      if (push) begin
        wptr_r <= (wptr_r == LAST) ? '0 : wptr_r + 1'b1;
      end
      if (pop) begin
        rptr_r <= (rptr_r == LAST) ? '0 : rptr_r + 1'b1;
      end
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge i_clk) begin
    if (push && !i_flush) begin
      mem_r[wptr_r] <= i_push_data;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  a_ptr_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(wptr_r) < DEPTH && 32'(rptr_r) < DEPTH);

  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < FULL);

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r > 0);

  a_ptr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '0 || count_r == FULL) |-> wptr_r == rptr_r);

  a_count_ptrs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r != FULL) |-> 32'(count_r) == ((wptr_r >= rptr_r) ?
      32'(wptr_r) - 32'(rptr_r) : 32'(wptr_r) + DEPTH - 32'(rptr_r)));
`endif

endmodule
