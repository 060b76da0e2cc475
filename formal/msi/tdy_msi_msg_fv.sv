// Proof harness of the interrupt write port of tdy_msg, against the write path's B rule.
module tdy_msi_msg_fv
  import tdy_pkg::*;
#(
    parameter int unsigned STAMP_W = 16,
    parameter int unsigned DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,

    input logic                       i_msg_valid,
    input tdy_rx_line_t               i_msg,
    input logic         [STAMP_W-1:0] i_msg_seq,
    input logic         [STAMP_W-1:0] i_retire_seq,

    input logic       i_msi_wr_ready,
    input logic       i_msi_aw_done,
    input logic       i_msi_b_done,
    input logic [1:0] i_msi_bresp,

    input logic          i_txp_ready,
    input logic          i_pm_l1_req,
    input logic          i_dl_up,
    input logic          i_contained,
    input tdy_glb_ctl_t  i_glb_ctl,
    input tdy_port_ctl_t i_port_ctl,
    input tdy_reg_wr_t   i_reg_wr,
    input tdy_cfg_msg_t  i_cfg,
    input logic          i_err_irq,
    input logic          i_dpc_irq
);

  // RESET
  // The first cycle is a reset, later resets come from i_rst_n
  logic init_r = 1'b1;
  logic rst_n;

  assign rst_n = !init_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // MESSAGE UNIT
  logic         wr_valid;
  tdy_msi_wr_t  wr;
  logic         msi_issued;
  logic         msg_ready;
  logic         txp_valid;
  tdy_tx_line_t txp;
  tdy_msg_cfg_t cfg;
  tdy_msg_sts_t sts;
  logic   [3:0] intx;
  tdy_err_evt_t err_evt;

  tdy_msg #(
      .PORT   (0),
      .STAMP_W(STAMP_W),
      .DEPTH  (DEPTH)
  ) u_msg (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_tick_1us    (i_tick_1us),
      .i_msg_valid   (i_msg_valid),
      .i_msg         (i_msg),
      .i_msg_seq     (i_msg_seq),
      .o_msg_ready   (msg_ready),
      .i_retire_seq  (i_retire_seq),
      .o_msi_issued  (msi_issued),
      .o_msi_wr_valid(wr_valid),
      .o_msi_wr      (wr),
      .i_msi_wr_ready(i_msi_wr_ready),
      .i_msi_aw_done (i_msi_aw_done),
      .i_msi_b_done  (i_msi_b_done),
      .i_msi_bresp   (i_msi_bresp),
      .o_txp_valid   (txp_valid),
      .o_txp         (txp),
      .i_txp_ready   (i_txp_ready),
      .i_pm_l1_req   (i_pm_l1_req),
      .i_dl_up       (i_dl_up),
      .i_contained   (i_contained),
      .i_glb_ctl     (i_glb_ctl),
      .i_port_ctl    (i_port_ctl),
      .i_reg_wr      (i_reg_wr),
      .i_cfg         (i_cfg),
      .o_cfg         (cfg),
      .i_err_irq     (i_err_irq),
      .i_dpc_irq     (i_dpc_irq),
      .o_sts         (sts),
      .o_intx        (intx),
      .o_err_evt     (err_evt)
  );

  // WRITES HANDED OVER
  // Counted from the handshake to the B, as the write path sees them
  logic [1:0] held_r;
  logic       wait_r;  // valid without ready in the cycle before
  tdy_msi_wr_t wr_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      held_r <= '0;
      wait_r <= 1'b0;
    end else begin
      held_r <= held_r + 2'(wr_valid && i_msi_wr_ready) - 2'(i_msi_b_done);
      wait_r <= wr_valid && !i_msi_wr_ready;
    end
    wr_r <= wr;
  end

  // WRITE PATH RULE
  // The write path gives a B only for a write it has taken, which
  // formal/msi proves for tdy_inb_wr in the wr task
  always_comb begin
    if (rst_n) begin
      assume (!i_msi_b_done || held_r != '0);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (!wr_valid || held_r == '0);
      assert (held_r <= 2'd1);
      if (wait_r) begin
        assert (wr_valid && wr == wr_r);
      end
    end
  end

endmodule
