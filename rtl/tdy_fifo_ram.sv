// Synchronous FIFO in a two-port RAM with a flip-flop output stage, valid/ready on both sides.
module tdy_fifo_ram #(
    parameter int unsigned WIDTH = 128,
    parameter int unsigned DEPTH = 32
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
  // Three words keep one read per cycle without a path from i_pop_ready to
  // the RAM read enable.
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  if (DEPTH < 2) begin : g_depth_err
    $fatal(1, "tdy_fifo_ram: DEPTH %0d below 2", DEPTH);
  end

  logic [      PTR_W-1:0] wptr_r;
  logic [      PTR_W-1:0] rptr_r;
  logic [    COUNT_W-1:0] ram_count_r;  // words in the RAM not yet read
  logic [    COUNT_W-1:0] count_r;
  logic                   rd_pend_r;  // read data arrives this cycle
  logic [OUT_COUNT_W-1:0] out_count;
  logic                   out_ready;
  logic                   push;
  logic                   pop;
  logic                   bypass;
  logic                   ram_push;
  logic                   ram_read;
  logic [      WIDTH-1:0] ram_rdata;

  assign o_push_ready = (count_r != FULL);
  assign o_count = count_r;
  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;

  // A word goes straight to the output stage when nothing older is in the
  // RAM or on its way out of it.
  assign bypass = push && (ram_count_r == '0) && !rd_pend_r && out_ready;
  assign ram_push = push && !bypass;
  assign ram_read = (ram_count_r != '0)
      && ((OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(rd_pend_r)
          < (OUT_COUNT_W + 1)'(OUT_DEPTH));

  // POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wptr_r      <= '0;
      rptr_r      <= '0;
      ram_count_r <= '0;
      count_r     <= '0;
      rd_pend_r   <= 1'b0;
    end else begin
      rd_pend_r <= ram_read;
      if (ram_push) begin
        wptr_r <= (wptr_r == LAST) ? '0 : wptr_r + 1'b1;
      end
      if (ram_read) begin
        rptr_r <= (rptr_r == LAST) ? '0 : rptr_r + 1'b1;
      end
      if (ram_push && !ram_read) begin
        ram_count_r <= ram_count_r + 1'b1;
      end else if (ram_read && !ram_push) begin
        ram_count_r <= ram_count_r - 1'b1;
      end
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  // STORAGE
  tdy_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_push && !i_flush),
      .i_waddr(wptr_r),
      .i_wdata(i_push_data),
      .i_re   (ram_read),
      .i_raddr(rptr_r),
      .o_rdata(ram_rdata)
  );

  // OUTPUT STAGE
  tdy_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(rd_pend_r || bypass),
      .i_push_data (rd_pend_r ? ram_rdata : i_push_data),
      .o_push_ready(out_ready),
      .o_pop_valid (o_pop_valid),
      .o_pop_data  (o_pop_data),
      .i_pop_ready (i_pop_ready),
      .o_count     (out_count)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  a_count_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) == 32'(ram_count_r) + 32'(rd_pend_r) + 32'(out_count));

  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < FULL);

  a_read_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pend_r |-> out_ready);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rd_pend_r && bypass));

  a_ptr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(ram_count_r) == ((wptr_r >= rptr_r) ?
      32'(wptr_r) - 32'(rptr_r) : 32'(wptr_r) + DEPTH - 32'(rptr_r))
      || (32'(ram_count_r) == DEPTH && wptr_r == rptr_r));
`endif

endmodule
