// One bank of the posted write beat buffer, a layout unit of its own.
module tdy_axi_out_wpack_bank
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    localparam int unsigned BANK_ADDR_W = $clog2(WPACK_BEATS / 2)
) (
    input  logic                   i_clk,
    input  logic                   i_write,
    input  logic [BANK_ADDR_W-1:0] i_write_row,
    input  logic [     LINE_W-1:0] i_write_data,
    input  logic                   i_read,
    input  logic [BANK_ADDR_W-1:0] i_read_row,
    output logic [     LINE_W-1:0] o_read_data    // one cycle after i_read
);

  tdy_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(WPACK_BEATS / 2)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_write),
      .i_waddr(i_write_row),
      .i_wdata(i_write_data),
      .i_re   (i_read),
      .i_raddr(i_read_row),
      .o_rdata(o_read_data)
  );

endmodule
