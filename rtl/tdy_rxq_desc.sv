// Descriptor queues of the receive buffer, one per region, from commit to the start of the read.
module tdy_rxq_desc
  import tdy_pkg::*;
  import tdy_rxq_pkg::*;
#(
    parameter int unsigned P_DEPTH = 22,
    parameter int unsigned NP_DEPTH = 12,
    parameter int unsigned CPL_DEPTH = 133,
    parameter bit [RXQ_REGIONS-1:0] DATA_FINITE = 3'b011,
    parameter int unsigned STAMP_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,

    input  logic           [RXQ_REGIONS-1:0] i_push,
    input  tdy_rxq_entry_t                   i_push_entry,
    input  logic           [    STAMP_W-1:0] i_push_stamp,
    output logic           [RXQ_REGIONS-1:0] o_push_ready,

    output logic           [RXQ_REGIONS-1:0]              o_pop_valid,
    output tdy_rxq_entry_t [RXQ_REGIONS-1:0]              o_pop_entry,
    output logic           [RXQ_REGIONS-1:0][STAMP_W-1:0] o_pop_stamp,
    input  logic           [RXQ_REGIONS-1:0]              i_pop
);

  localparam int unsigned DEPTH[RXQ_REGIONS] = '{P_DEPTH, NP_DEPTH, CPL_DEPTH};
  localparam int unsigned ENTRY_W = $bits(tdy_rxq_entry_t);

  // The queues are flushed while the link is down, which erases every TLP
  // that has not started to be read.
  for (genvar r = 0; r < RXQ_REGIONS; r++) begin : g_dq
    localparam int unsigned STORE_W = DATA_FINITE[r] ? ENTRY_W + STAMP_W
                                                     : ENTRY_W - RXQ_CREDIT_W + STAMP_W;
    logic [$clog2(DEPTH[r]+1)-1:0] count;
    logic [STORE_W-1:0] push_word;
    logic [STORE_W-1:0] pop_word;

    // The data credits of an infinite type are never returned, so they are
    // not stored. This keeps the completion queue inside the flip-flop limit.
    if (DATA_FINITE[r]) begin : g_credits
      assign push_word = {i_push_entry, i_push_stamp};
      assign {o_pop_entry[r], o_pop_stamp[r]} = pop_word;
    end else begin : g_no_credits
      assign push_word = {
        i_push_entry.route, i_push_entry.poisoned, i_push_entry.lines, i_push_stamp
      };

      always_comb begin
        o_pop_entry[r] = '0;
        {o_pop_entry[r].route, o_pop_entry[r].poisoned, o_pop_entry[r].lines,
         o_pop_stamp[r]} = pop_word;
      end
    end

    tdy_fifo #(
        .WIDTH(STORE_W),
        .DEPTH(DEPTH[r])
    ) u_dq (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (!i_dl_up),
        .i_push_valid(i_push[r]),
        .i_push_data (push_word),
        .o_push_ready(o_push_ready[r]),
        .o_pop_valid (o_pop_valid[r]),
        .o_pop_data  (pop_word),
        .i_pop_ready (i_pop[r]),
        .o_count     (count)
    );

    // verilator lint_off UNUSEDSIGNAL
    // The write side checks room at the start beat instead of the count.
    logic unused_count;
    assign unused_count = ^count;
    // verilator lint_on UNUSEDSIGNAL
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_pop & ~o_pop_valid) == '0);
`endif

endmodule
