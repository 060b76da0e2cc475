// Head queues of the receive buffer: read lines with their descriptor and header, per region.
module tdy_rxq_head
  import tdy_pkg::*;
  import tdy_rxq_pkg::*;
#(
    parameter int unsigned STAMP_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // LINE READ IN THE LAST CYCLE
    input logic                         i_rd_valid,
    input logic           [        1:0] i_rd_region,
    input logic                         i_rd_sop,
    input logic                         i_rd_eop,
    input logic                         i_rd_old,
    // verilator lint_off UNUSEDSIGNAL
    // Credits are returned by the read side, not with the line.
    input tdy_rxq_entry_t               i_rd_entry,
    // verilator lint_on UNUSEDSIGNAL
    input logic           [STAMP_W-1:0] i_rd_stamp,
    input logic           [ LINE_W-1:0] i_ram_rdata,

    output logic [RXQ_REGIONS-1:0][RXQ_HEAD_COUNT_W-1:0] o_count,

    // HEADS
    output logic         [RXQ_REGIONS-1:0]              o_valid,
    output tdy_rx_line_t [RXQ_REGIONS-1:0]              o_line,
    output logic         [RXQ_REGIONS-1:0][STAMP_W-1:0] o_stamp,
    input  logic         [RXQ_REGIONS-1:0]              i_ready,

    // COMPLETIONS OUT, TO tdy_rxq_room
    output logic         o_cpl_left_valid,  // last line of a completion read
    output tdy_rx_desc_t o_cpl_left
);

  typedef struct packed {
    tdy_rx_line_t       line;
    logic [STAMP_W-1:0] stamp;
  } rxq_head_t;

  // HEADER
  // The first line holds the STP token in DW0 and the header from DW1.
  tdy_tlp_hdr_t rd_hdr;
  tdy_tlp_hdr_t cur_hdr_r[RXQ_REGIONS];
  rxq_head_t push_entry;

  assign rd_hdr = {
    tdy_dw_swap(i_ram_rdata[63:32]),
    tdy_dw_swap(i_ram_rdata[95:64]),
    tdy_dw_swap(i_ram_rdata[127:96]),
    tdy_dw_swap(i_ram_rdata[159:128])
  };

  always_ff @(posedge i_clk) begin
    if (i_rd_valid && i_rd_sop) begin
      cur_hdr_r[i_rd_region] <= rd_hdr;
    end
  end

  always_comb begin
    push_entry.line.sop = i_rd_sop;
    push_entry.line.eop = i_rd_eop;
    push_entry.line.desc.fc_type = tdy_fc_type_e'(i_rd_region);
    push_entry.line.desc.route = i_rd_entry.route;
    push_entry.line.desc.poisoned = i_rd_entry.poisoned;
    push_entry.line.desc.lines = i_rd_entry.lines;
    push_entry.line.desc.hdr = i_rd_sop ? rd_hdr : cur_hdr_r[i_rd_region];
    push_entry.line.data = i_ram_rdata;
    push_entry.stamp = i_rd_stamp;
  end

  // Its lines are free from this cycle on
  assign o_cpl_left_valid = i_rd_valid && i_rd_eop && (i_rd_region == 2'(FC_CPL)) && !i_rd_old;
  assign o_cpl_left = push_entry.line.desc;

  // QUEUES
  logic [RXQ_REGIONS-1:0] push_ready;

  for (genvar r = 0; r < RXQ_REGIONS; r++) begin : g_head
    rxq_head_t pop_entry;

    tdy_fifo #(
        .WIDTH($bits(rxq_head_t)),
        .DEPTH(RXQ_HEAD_DEPTH)
    ) u_head (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (1'b0),
        .i_push_valid(i_rd_valid && i_rd_region == 2'(r)),
        .i_push_data (push_entry),
        .o_push_ready(push_ready[r]),
        .o_pop_valid (o_valid[r]),
        .o_pop_data  (pop_entry),
        .i_pop_ready (i_ready[r]),
        .o_count     (o_count[r])
    );

    assign o_line[r]  = pop_entry.line;
    assign o_stamp[r] = pop_entry.stamp;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> push_ready[i_rd_region]);

  a_valid_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_rd_region != 2'd3);

  for (genvar r = 0; r < RXQ_REGIONS; r++) begin : g_hold
    a_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid[r] && !i_ready[r] |=> o_valid[r] && $stable(
        o_line[r]
    ));
  end
`endif

endmodule
