// Write command intake: AW credit and the queue of decoded write commands.
module tdy_axi_out_wr_cmd
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned CMD_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // DECODED AW
    output logic                        o_aw_ready,
    input  logic                        i_aw_accept,
    input  logic                        i_cmd_valid,
    input  logic         [B_SLOT_W-1:0] i_cmd_slot,
    input  tdy_out_cmd_t                i_cmd,

    // HEAD COMMAND
    output logic                        o_head_valid,
    output logic         [B_SLOT_W-1:0] o_head_slot,
    output tdy_out_cmd_t                o_head,
    input  logic                        i_head_pop
);

  localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 1);

  // AW CREDIT
  // An AW takes its credit at the handshake, ahead of its decode, so the
  // queue always has room when the decoded command arrives.
  logic [CMD_COUNT_W-1:0] credit_used_r;
  logic                   aw_ready_r;
  logic [CMD_COUNT_W-1:0] credit_used_nxt;

  always_comb begin
    credit_used_nxt = credit_used_r;
    if (i_aw_accept) credit_used_nxt = credit_used_nxt + 1'b1;
    if (i_head_pop) credit_used_nxt = credit_used_nxt - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_used_r <= '0;
      aw_ready_r    <= 1'b0;
    end else begin
      credit_used_r <= credit_used_nxt;
      aw_ready_r    <= (32'(credit_used_nxt) < CMD_DEPTH);
    end
  end

  assign o_aw_ready = aw_ready_r;

  // COMMAND QUEUE
  logic push_ready;

  // Unused FIFO outputs are left open
  // verilator lint_off PINCONNECTEMPTY
  tdy_fifo #(
      .WIDTH(B_SLOT_W + $bits(tdy_out_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_cmd_valid),
      .i_push_data ({i_cmd_slot, i_cmd}),
      .o_push_ready(push_ready),
      .o_pop_valid (o_head_valid),
      .o_pop_data  ({o_head_slot, o_head}),
      .i_pop_ready (i_head_pop),
      .o_count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

`ifndef SYNTHESIS
  // ASSERTIONS
  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> push_ready);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid);

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(credit_used_r) <= CMD_DEPTH);
`endif

endmodule
