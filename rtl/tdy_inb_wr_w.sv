// W beats of the inbound write path: staged lines and interrupt data of each granted AW, in AW order.
module tdy_inb_wr_w
  import tdy_pkg::*;
#(
    parameter int unsigned STAGE_LINES = 16,  // two burst slots
    localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_LINES),
    localparam int unsigned STAGE_W = LINE_W + AXI_STRB_W,
    localparam int unsigned BURST_LINE_W = 3  // up to 8 lines of 64 bytes
) (
    input logic i_clk,
    input logic i_rst_n,

    // GRANTED AW
    input logic                    i_aw_valid,
    input logic                    i_aw_msi,
    input logic                    i_aw_slot,
    input logic [BURST_LINE_W-1:0] i_aw_len,

    // INTERRUPT WRITE DATA, HELD UNTIL ITS BEAT
    input logic [          31:0] i_msi_data,
    input logic [           5:0] i_msi_lane,
    input logic [AXI_STRB_W-1:0] i_msi_strb,
    output logic                 o_msi_pending,  // AW granted, beat not yet taken

    // STAGING BUFFER READ
    output logic                    o_stage_re,
    output logic [STAGE_ADDR_W-1:0] o_stage_raddr,
    input  logic [     STAGE_W-1:0] i_stage_rdata,
    output logic                    o_free,         // last line of a slot read
    output logic                    o_free_slot,

    output logic           o_w_valid,
    output tdy_axi_wbeat_t o_w,
    input  logic           i_w_ready,

    output logic o_idle
);

  localparam int unsigned SLOT_LINE_W = STAGE_ADDR_W - 1;
  localparam int unsigned SKID_DEPTH = 3;

  // W ORDER OF GRANTED BURSTS
  typedef struct packed {
    logic                    msi;
    logic                    slot;
    logic [BURST_LINE_W-1:0] len;
  } wq_t;

  wq_t  wq_push;
  wq_t  wq_head;
  logic wq_valid;
  logic wq_ready;
  logic wq_pop;

  assign wq_push = '{msi: i_aw_msi, slot: i_aw_slot, len: i_aw_len};

  // verilator lint_off PINCONNECTEMPTY
  // Two slots and one interrupt write are the most that can wait here
  tdy_fifo #(
      .WIDTH($bits(wq_t)),
      .DEPTH(4)
  ) u_wq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_aw_valid),
      .i_push_data (wq_push),
      .o_push_ready(wq_ready),
      .o_pop_valid (wq_valid),
      .o_pop_data  (wq_head),
      .i_pop_ready (wq_pop),
      .o_count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // W BEATS
  logic [BURST_LINE_W-1:0] rd_line_r;
  logic rd_valid_r;
  logic rd_msi_r;
  logic rd_last_r;
  logic msi_pending_r;
  logic rd_issue;
  logic rd_line_last;
  logic [$clog2(SKID_DEPTH+1)-1:0] skid_count;
  tdy_axi_wbeat_t skid_push;
  logic skid_ready;
  logic [LINE_W-1:0] msi_line;

  assign rd_issue = wq_valid && (32'(skid_count) + 32'(rd_valid_r) < SKID_DEPTH);
  assign rd_line_last = wq_head.msi || (rd_line_r == wq_head.len);
  assign wq_pop = rd_issue && rd_line_last;
  assign o_stage_re = rd_issue && !wq_head.msi;
  assign o_stage_raddr = {wq_head.slot, SLOT_LINE_W'(rd_line_r)};
  assign o_free = rd_issue && !wq_head.msi && rd_line_last;
  assign o_free_slot = wq_head.slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_line_r <= '0;
      rd_valid_r <= 1'b0;
      rd_msi_r <= 1'b0;
      rd_last_r <= 1'b0;
      msi_pending_r <= 1'b0;
    end else begin
      if (rd_issue) begin
        rd_line_r <= rd_line_last ? '0 : rd_line_r + BURST_LINE_W'(1);
      end
      rd_valid_r <= rd_issue;
      rd_msi_r   <= rd_issue && wq_head.msi;
      rd_last_r  <= rd_line_last;
      if (i_aw_valid && i_aw_msi) begin
        msi_pending_r <= 1'b1;
      end else if (rd_valid_r && rd_msi_r) begin
        msi_pending_r <= 1'b0;
      end
    end
  end

  assign o_msi_pending = msi_pending_r;
  assign msi_line = LINE_W'(i_msi_data) << {i_msi_lane, 3'b000};

  always_comb begin
    skid_push.last = rd_last_r;
    if (rd_msi_r) begin
      skid_push.data = msi_line;
      skid_push.strb = i_msi_strb;
    end else begin
      skid_push.data = i_stage_rdata[LINE_W-1:0];
      skid_push.strb = i_stage_rdata[STAGE_W-1:LINE_W];
    end
  end

  tdy_fifo #(
      .WIDTH($bits(tdy_axi_wbeat_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(rd_valid_r),
      .i_push_data (skid_push),
      .o_push_ready(skid_ready),
      .o_pop_valid (o_w_valid),
      .o_pop_data  (o_w),
      .i_pop_ready (i_w_ready),
      .o_count     (skid_count)
  );

  assign o_idle = !wq_valid && !o_w_valid && !rd_valid_r && !msi_pending_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A staged burst leaves for W without a gap once started
  a_w_gapless :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_valid && i_w_ready && !o_w.last |=> o_w_valid);

  a_wq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_valid |-> wq_ready);

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r |-> skid_ready);
`endif

endmodule
