// Inbound DMA of one port: host writes and reads towards the pair's AXI manager, completions back.
module tdy_inb
  import tdy_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned STAMP_W = 8,
    parameter int unsigned STAGE_BYTES = 1024,
    parameter int unsigned RDBUF_BYTES = 65536,
    parameter int unsigned READ_SLOTS = 128
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_dl_up,
    input logic            i_contained,
    input tdy_glb_ctl_t    i_glb_ctl,
    input tdy_bridge_cfg_t i_bridge,

    // REQUESTS FROM tdy_ord_rx
    input  logic                       i_host_wr_valid,
    input  tdy_rx_line_t               i_host_wr,
    input  logic         [STAMP_W-1:0] i_host_wr_seq,
    output logic                       o_host_wr_ready,
    input  logic                       i_host_rd_valid,
    input  tdy_rx_line_t               i_host_rd,
    output logic                       o_host_rd_ready,
    input  logic                       i_ur_valid,
    input  tdy_rx_line_t               i_ur,
    output logic                       o_ur_ready,
    output logic                       o_p_retire_valid,
    output logic         [        5:0] o_p_retire_slot,

    // INTERRUPT WRITES FROM tdy_msg
    input  logic              i_msi_wr_valid,
    input  tdy_msi_wr_t       i_msi_wr,
    output logic              o_msi_wr_ready,
    output logic              o_msi_aw_done,
    output logic              o_msi_b_done,
    output logic        [1:0] o_msi_bresp,

    // AXI MANAGER
    output logic           o_aw_valid,
    output tdy_axi_req_t   o_aw,
    input  logic           i_aw_ready,
    output logic           o_w_valid,
    output tdy_axi_wbeat_t o_w,
    input  logic           i_w_ready,
    input  logic           i_b_valid,
    input  tdy_axi_bresp_t i_b,
    output logic           o_ar_valid,
    output tdy_axi_req_t   o_ar,
    input  logic           i_ar_ready,
    input  logic           i_r_valid,
    input  tdy_axi_rbeat_t i_r,

    // COMPLETIONS TO tdy_ord_tx
    output logic         o_txc_valid,
    output tdy_tx_line_t o_txc,
    input  logic         i_txc_ready,

    output logic         o_idle,
    output tdy_err_evt_t o_wr_err_evt,
    output tdy_err_evt_t o_rd_err_evt
);

  // WRITE PATH
  logic         wr_idle;
  tdy_err_evt_t wr_evt;

  tdy_inb_wr #(
      .STAGE_BYTES(STAGE_BYTES),
      .STAMP_W    (STAMP_W)
  ) u_wr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dl_up         (i_dl_up),
      .i_contained     (i_contained),
      .i_glb_ctl       (i_glb_ctl),
      .i_host_wr_valid (i_host_wr_valid),
      .i_host_wr       (i_host_wr),
      .i_host_wr_seq   (i_host_wr_seq),
      .o_host_wr_ready (o_host_wr_ready),
      .i_msi_wr_valid  (i_msi_wr_valid),
      .i_msi_wr        (i_msi_wr),
      .o_msi_wr_ready  (o_msi_wr_ready),
      .o_msi_aw_done   (o_msi_aw_done),
      .o_msi_b_done    (o_msi_b_done),
      .o_msi_bresp     (o_msi_bresp),
      .o_aw_valid      (o_aw_valid),
      .o_aw            (o_aw),
      .i_aw_ready      (i_aw_ready),
      .o_w_valid       (o_w_valid),
      .o_w             (o_w),
      .i_w_ready       (i_w_ready),
      .i_b_valid       (i_b_valid),
      .i_b             (i_b),
      .o_p_retire_valid(o_p_retire_valid),
      .o_p_retire_slot (o_p_retire_slot),
      .o_idle          (wr_idle),
      .o_err_evt       (wr_evt)
  );

  // READ PATH AND COMPLETIONS
  logic         rd_idle;
  tdy_err_evt_t rd_evt;

  tdy_inb_rd #(
      .PORT       (PORT),
      .RDBUF_BYTES(RDBUF_BYTES),
      .READ_SLOTS (READ_SLOTS)
  ) u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dl_up        (i_dl_up),
      .i_contained    (i_contained),
      .i_glb_ctl      (i_glb_ctl),
      .i_bridge       (i_bridge),
      .i_host_rd_valid(i_host_rd_valid),
      .i_host_rd      (i_host_rd),
      .o_host_rd_ready(o_host_rd_ready),
      .i_ur_valid     (i_ur_valid),
      .i_ur           (i_ur),
      .o_ur_ready     (o_ur_ready),
      .o_ar_valid     (o_ar_valid),
      .o_ar           (o_ar),
      .i_ar_ready     (i_ar_ready),
      .i_r_valid      (i_r_valid),
      .i_r            (i_r),
      .o_txc_valid    (o_txc_valid),
      .o_txc          (o_txc),
      .i_txc_ready    (i_txc_ready),
      .o_idle         (rd_idle),
      .o_err_evt      (rd_evt)
  );

  // ERROR EVENTS
  // The two paths report to tdy_err as sources of their own, so events of
  // both in one cycle keep their own headers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_err_evt <= '0;
      o_rd_err_evt <= '0;
    end else begin
      o_wr_err_evt <= wr_evt;
      o_rd_err_evt <= rd_evt;
    end
  end

  assign o_idle = wr_idle && rd_idle;

endmodule
