// Inbound window lookup and translation of host write TLPs, queued for the AW side in arrival order.
module tdy_inb_wr_xlat
  import tdy_pkg::*;
#(
    parameter int unsigned INFO_DEPTH = 4,  // TLPs between their first line and their last AW
    localparam int unsigned XLAT_W = AXI_ADDR_W - 12
) (
    input logic         i_clk,
    input logic         i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the inbound windows are used here.
    input tdy_glb_ctl_t i_glb_ctl,
    // verilator lint_on UNUSEDSIGNAL

    // FIRST LINE OF A TLP
    input logic                  i_valid,
    input logic [AXI_ADDR_W-1:0] i_addr,
    input logic [AXI_USER_W-1:0] i_user,
    input logic                  i_ns,
    input logic                  i_ro,
    input logic                  i_strict,
    input logic [           5:0] i_slot,    // scoreboard slot

    // HEAD TLP
    output logic                  o_valid,
    output logic [    XLAT_W-1:0] o_high,    // translated address bits 63:12
    output logic                  o_hit,
    output logic [AXI_USER_W-1:0] o_user,
    output logic                  o_ns,
    output logic                  o_ro,
    output logic                  o_strict,
    output logic [           5:0] o_slot,
    input  logic                  i_pop
);

  typedef struct packed {
    logic [XLAT_W-1:0]     high;
    logic                  hit;
    logic [AXI_USER_W-1:0] user;
    logic                  ns;
    logic                  ro;
    logic                  strict;
    logic [5:0]            slot;
  } info_t;

  logic                      x1_valid_r;
  logic [    AXI_ADDR_W-1:0] x1_addr_r;
  info_t                     x1_info_r;
  logic                      x2_valid_r;
  logic [    AXI_ADDR_W-1:0] x2_addr_r;
  logic [NUM_IN_WINDOWS-1:0] x2_hit_r;
  info_t                     x2_info_r;
  logic                      x3_valid_r;
  logic [        XLAT_W-1:0] x3_base_r;
  logic [        XLAT_W-1:0] x3_offset_r;
  info_t                     x3_info_r;
  logic [NUM_IN_WINDOWS-1:0] x1_hit;
  logic [        XLAT_W-1:0] x2_base;
  logic [        XLAT_W-1:0] x2_offset;
  info_t                     info_push;
  info_t                     info;

  // The hit is taken on the stage 1 address and the offset on stage 2
  for (genvar w = 0; w < NUM_IN_WINDOWS; w++) begin : g_win
    // verilator lint_off UNUSEDSIGNAL
    // The offset of this match is taken one stage later.
    tdy_win_match_t match;
    // verilator lint_on UNUSEDSIGNAL
    assign match = tdy_win_match(
        x1_addr_r, i_glb_ctl.in_win[w].base, i_glb_ctl.in_win[w].size_log2
    );
    assign x1_hit[w] = i_glb_ctl.in_win[w].enable && match.hit;
  end

  // verilator lint_off UNUSEDSIGNAL
  // The hit of this match was registered one stage earlier.
  always_comb begin
    tdy_win_match_t match;
    x2_base   = '0;
    x2_offset = '0;
    for (int w = NUM_IN_WINDOWS - 1; w >= 0; w--) begin
      match = tdy_win_match(x2_addr_r, i_glb_ctl.in_win[w].base, i_glb_ctl.in_win[w].size_log2);
      if (x2_hit_r[w]) begin
        x2_base   = i_glb_ctl.in_win[w].translation[AXI_ADDR_W-1:12];
        x2_offset = match.offset;
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x1_valid_r <= 1'b0;
      x2_valid_r <= 1'b0;
      x3_valid_r <= 1'b0;
    end else begin
      x1_valid_r <= i_valid;
      x2_valid_r <= x1_valid_r;
      x3_valid_r <= x2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      x1_addr_r <= i_addr;
      x1_info_r <= '{
          high: '0,
          hit: 1'b0,
          user: i_user,
          ns: i_ns,
          ro: i_ro,
          strict: i_strict,
          slot: i_slot
      };
    end
    x2_addr_r <= x1_addr_r;
    x2_hit_r <= x1_hit;
    x2_info_r <= x1_info_r;
    x3_base_r <= x2_base;
    x3_offset_r <= x2_offset;
    x3_info_r <= x2_info_r;
    x3_info_r.hit <= x2_hit_r != '0;
  end

  always_comb begin
    info_push = x3_info_r;
    info_push.high = x3_base_r + x3_offset_r;
  end

  // HEAD QUEUE
  // The credit counter of tdy_inb_wr bounds the occupancy.
  logic info_ready;

  // verilator lint_off PINCONNECTEMPTY
  tdy_fifo #(
      .WIDTH($bits(info_t)),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(x3_valid_r),
      .i_push_data (info_push),
      .o_push_ready(info_ready),
      .o_pop_valid (o_valid),
      .o_pop_data  (info),
      .i_pop_ready (i_pop),
      .o_count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_high = info.high;
  assign o_hit = info.hit;
  assign o_user = info.user;
  assign o_ns = info.ns;
  assign o_ro = info.ro;
  assign o_strict = info.strict;
  assign o_slot = info.slot;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x3_valid_r |-> info_ready);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);
`endif

endmodule
