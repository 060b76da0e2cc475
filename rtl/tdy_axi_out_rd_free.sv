// Free read tracker entries, handed out by a counter until first use and by a FIFO after.
module tdy_axi_out_rd_free
  import tdy_pkg::*;
#(
    parameter int unsigned READ_ENTRIES = 240
) (
    input logic i_clk,
    input logic i_rst_n,

    // NEXT ENTRY
    output logic               o_avail,
    output logic [TRACK_W-1:0] o_entry,
    input  logic               i_take,

    // ENTRY LEAVING THE TRACKER
    input logic               i_release,
    input logic [TRACK_W-1:0] i_release_entry
);

  localparam int unsigned FREE_COUNT_W = $clog2(READ_ENTRIES + 1);

  // FREE ENTRIES
  // Entries never used since reset are handed out by a counter, returned
  // entries come back through a FIFO, so reset needs no fill loop.
  logic [FREE_COUNT_W-1:0] never_used_r;
  logic                    fifo_valid;
  logic [     TRACK_W-1:0] fifo_entry;
  logic                    fresh_avail;

  assign fresh_avail = (32'(never_used_r) < READ_ENTRIES);
  assign o_avail     = fresh_avail || fifo_valid;
  assign o_entry     = fresh_avail ? TRACK_W'(never_used_r) : fifo_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      never_used_r <= '0;
    end else if (i_take && fresh_avail) begin
      never_used_r <= never_used_r + 1'b1;
    end
  end

  // Unused FIFO outputs are left open
  // verilator lint_off PINCONNECTEMPTY
  tdy_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(READ_ENTRIES)
  ) u_free_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_release),
      .i_push_data (i_release_entry),
      .o_push_ready(),
      .o_pop_valid (fifo_valid),
      .o_pop_data  (fifo_entry),
      .i_pop_ready (i_take && !fresh_avail),
      .o_count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

`ifndef SYNTHESIS
  // ASSERTIONS
  a_take_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_avail);

  a_free_entry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> 32'(o_entry) < READ_ENTRIES);

  a_release_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> 32'(i_release_entry) < READ_ENTRIES);
`endif

endmodule
