// R beat intake of the inbound read path, and the read-return buffer it writes.
module tdy_inb_rd_rbeat
  import tdy_pkg::*;
#(
    parameter int unsigned RD_LINES = 1024,
    parameter int unsigned READ_SLOTS = 128,
    localparam int unsigned LINE_IDX_W = $clog2(RD_LINES),
    localparam int unsigned LPTR_W = LINE_IDX_W + 1,
    localparam int unsigned SLOT_W = $clog2(READ_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI READ DATA
    input logic           i_r_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the slot bits below READ_SLOTS and resp bit 1 are read.
    input tdy_axi_rbeat_t i_r,
    // verilator lint_on UNUSEDSIGNAL

    // REGISTERED BEAT TO THE SLOT TABLE
    output logic              o_r_valid,
    output logic [SLOT_W-1:0] o_r_slot,
    output logic              o_r_last,
    output logic              o_r_err,    // SLVERR or DECERR
    // verilator lint_off UNUSEDSIGNAL
    // The ring pointer carries a wrap bit above the line index.
    input  logic [LPTR_W-1:0] i_r_line,
    // verilator lint_on UNUSEDSIGNAL

    // BUFFER READ
    input  logic                  i_rd_en,
    input  logic [LINE_IDX_W-1:0] i_rd_addr,
    output logic [    LINE_W-1:0] o_rd_data
);

  // R REGISTER
  logic           r_valid_r;
  tdy_axi_rbeat_t r_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_r_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_r_valid) begin
      r_r <= i_r;
    end
  end

  assign o_r_valid = r_valid_r;
  assign o_r_slot  = r_r.slot[SLOT_W-1:0];
  assign o_r_last  = r_r.last;
  assign o_r_err   = r_r.resp[1];

  // READ-RETURN BUFFER
  tdy_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(RD_LINES)
  ) u_rdbuf (
      .i_clk  (i_clk),
      .i_we   (r_valid_r),
      .i_waddr(i_r_line[LINE_IDX_W-1:0]),
      .i_wdata(r_r.data),
      .i_re   (i_rd_en),
      .i_raddr(i_rd_addr),
      .o_rdata(o_rd_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_r_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> !$isunknown(r_r.slot));
`endif

endmodule
