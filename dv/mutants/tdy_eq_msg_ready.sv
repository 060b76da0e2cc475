// Message unit whose write ready is high whenever its write valid is, as the write path of tdy_port keeps it.
module tdy_eq_msg_ready
  import tdy_pkg::*;
#(
    parameter int unsigned STAMP_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,

    input  logic                       i_msg_valid,
    input  tdy_rx_line_t               i_msg,
    input  logic         [STAMP_W-1:0] i_msg_seq,
    output logic                       o_msg_ready,
    input  logic         [STAMP_W-1:0] i_retire_seq,
    output logic                       o_msi_issued,

    output logic              o_msi_wr_valid,
    output tdy_msi_wr_t       o_msi_wr,
    input  logic              i_msi_wr_ready,
    input  logic              i_msi_aw_done,
    input  logic              i_msi_b_done,
    input  logic        [1:0] i_msi_bresp,

    output logic         o_txp_valid,
    output tdy_tx_line_t o_txp,
    input  logic         i_txp_ready,

    input  logic                i_pm_l1_req,
    input  logic                i_dl_up,
    input  logic                i_contained,
    input  tdy_glb_ctl_t        i_glb_ctl,
    input  tdy_port_ctl_t       i_port_ctl,
    input  tdy_reg_wr_t         i_reg_wr,
    input  tdy_cfg_msg_t        i_cfg,
    output tdy_msg_cfg_t        o_cfg,
    input  logic                i_err_irq,
    input  logic                i_dpc_irq,
    output tdy_msg_sts_t        o_sts,
    output logic          [3:0] o_intx,
    output tdy_err_evt_t        o_err_evt
);

  // WRITE READY
  // formal/msi proves that the write path of a port is ready in every cycle
  // the message unit holds a write valid, so ready is forced high there and
  // free in every other cycle.
  logic wr_ready;

  assign wr_ready = i_msi_wr_ready || o_msi_wr_valid;

  tdy_msg #(
      .PORT      (0),
      .HOTPLUG_EN(1'b1),
      .STAMP_W   (STAMP_W)
  ) u_msg (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick_1us    (i_tick_1us),
      .i_msg_valid   (i_msg_valid),
      .i_msg         (i_msg),
      .i_msg_seq     (i_msg_seq),
      .o_msg_ready   (o_msg_ready),
      .i_retire_seq  (i_retire_seq),
      .o_msi_issued  (o_msi_issued),
      .o_msi_wr_valid(o_msi_wr_valid),
      .o_msi_wr      (o_msi_wr),
      .i_msi_wr_ready(wr_ready),
      .i_msi_aw_done (i_msi_aw_done),
      .i_msi_b_done  (i_msi_b_done),
      .i_msi_bresp   (i_msi_bresp),
      .o_txp_valid   (o_txp_valid),
      .o_txp         (o_txp),
      .i_txp_ready   (i_txp_ready),
      .i_pm_l1_req   (i_pm_l1_req),
      .i_dl_up       (i_dl_up),
      .i_contained   (i_contained),
      .i_glb_ctl     (i_glb_ctl),
      .i_port_ctl    (i_port_ctl),
      .i_reg_wr      (i_reg_wr),
      .i_cfg         (i_cfg),
      .o_cfg         (o_cfg),
      .i_err_irq     (i_err_irq),
      .i_dpc_irq     (i_dpc_irq),
      .o_sts         (o_sts),
      .o_intx        (o_intx),
      .o_err_evt     (o_err_evt)
  );

endmodule
