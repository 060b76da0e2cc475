// Control side of one root port: link requests, configuration header, errors, containment and messages.
module tdy_port_ctl
  import tdy_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter bit HOTPLUG_EN = 1'b1,
    parameter int unsigned STAMP_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,

    // LINK
    input  logic       i_link_up,
    input  logic [5:0] i_link_width,
    input  logic [3:0] i_link_speed,
    input  logic       i_slot_present,
    output logic       o_link_retrain,
    output logic       o_link_hot_reset,
    output logic       o_link_disable,
    input  logic       i_dll_retrain,
    output logic       o_dll_link_up,
    output logic       o_link_down_expected,
    input  logic       i_dl_up,
    input  logic       i_pm_l1_req,

    // CONFIGURATION ACCESS
    input  logic                   i_lcfg_valid,
    input  tdy_lcfg_req_t          i_lcfg,
    output logic                   o_lcfg_ready,
    output logic                   o_lcfg_rsp_valid,
    output logic            [31:0] o_lcfg_rdata,
    output tdy_bridge_cfg_t        o_bridge,

    // CONTROL AND STATUS
    input  tdy_glb_ctl_t         i_glb_ctl,
    input  tdy_port_ctl_t        i_port_ctl,
    input  tdy_reg_wr_t          i_reg_wr,
    input  logic          [15:0] i_requester_id,
    output tdy_err_sts_t         o_err_sts,
    output logic                 o_irq,
    output tdy_msg_sts_t         o_msg_sts,
    output logic          [ 3:0] o_intx,

    // ERROR EVENTS
    input tdy_err_evt_t i_dll_err_evt,
    input tdy_err_evt_t i_chk_err_evt,
    input tdy_err_evt_t i_rxq_err_evt,
    input tdy_err_evt_t i_cpl_err_evt,
    input tdy_err_evt_t i_tag_err_evt,
    input tdy_err_evt_t i_ord_err_evt,
    input tdy_err_evt_t i_inb_err_evt,
    input logic         i_err_msg_valid,
    input tdy_err_msg_t i_err_msg,

    // CONTAINMENT
    input  logic            i_chk_dpc_trigger,
    input  tdy_dpc_reason_e i_chk_dpc_reason,
    input  logic            i_cpl_fence_close,
    input  logic            i_stall,
    input  logic            i_walk_busy,
    input  logic            i_inb_idle,
    input  logic            i_p2p_busy,
    output logic            o_contained,
    output logic            o_dpc_flush,
    output tdy_rsp_status_e o_dpc_flush_status,
    output logic            o_dpc_fence_close,
    output logic            o_dpc_fence_release,
    output tdy_dpc_sts_t    o_dpc_status,

    // MESSAGES FROM tdy_ord_rx
    input  logic                       i_msg_valid,
    input  tdy_rx_line_t               i_msg,
    input  logic         [STAMP_W-1:0] i_msg_seq,
    output logic                       o_msg_ready,
    input  logic         [STAMP_W-1:0] i_retire_seq,
    output logic                       o_msi_issued,

    // INTERRUPT WRITES TO tdy_inb
    output logic              o_msi_wr_valid,
    output tdy_msi_wr_t       o_msi_wr,
    input  logic              i_msi_wr_ready,
    input  logic              i_msi_aw_done,
    input  logic              i_msi_b_done,
    input  logic        [1:0] i_msi_bresp,

    // MESSAGES SENT
    output logic         o_msg_txp_valid,
    output tdy_tx_line_t o_msg_txp,
    input  logic         i_msg_txp_ready
);

  // Error sources of tdy_err, lower index logs first
  localparam int unsigned SRC_DLL = 0;
  localparam int unsigned SRC_CHK = 1;
  localparam int unsigned SRC_RXQ = 2;
  localparam int unsigned SRC_CPL = 3;
  localparam int unsigned SRC_TAG = 4;
  localparam int unsigned SRC_ORD = 5;
  localparam int unsigned SRC_INB = 6;
  localparam int unsigned SRC_MSG = 7;
  localparam int unsigned NUM_SOURCES = 8;

  tdy_err_evt_t [NUM_SOURCES-1:0] err_evt;

  assign err_evt[SRC_DLL] = i_dll_err_evt;
  assign err_evt[SRC_CHK] = i_chk_err_evt;
  assign err_evt[SRC_RXQ] = i_rxq_err_evt;
  assign err_evt[SRC_CPL] = i_cpl_err_evt;
  assign err_evt[SRC_TAG] = i_tag_err_evt;
  assign err_evt[SRC_ORD] = i_ord_err_evt;
  assign err_evt[SRC_INB] = i_inb_err_evt;

  // LINK REQUESTS
  logic cfg_link_disable;
  logic cfg_hot_reset;
  logic cfg_retrain;
  logic dpc_link_disable;
  logic link_disable;

  // Disable wins over hot reset and retrain
  assign link_disable = cfg_link_disable | dpc_link_disable;
  assign o_link_disable = link_disable;
  assign o_link_hot_reset = cfg_hot_reset & ~link_disable;
  assign o_link_retrain = (cfg_retrain | i_dll_retrain) & ~link_disable;

  // The link layer sees a disabled link as down, so no flow-control
  // initialisation starts on a link that stayed up through a block reset or
  // a containment trigger.
  assign o_dll_link_up = i_link_up & ~link_disable;

  // A link lost with the slot already empty is a removal, not a surprise down
  assign o_link_down_expected = link_disable | cfg_hot_reset | (HOTPLUG_EN & ~i_slot_present);

  // CONFIGURATION HEADER
  tdy_cfg_msg_t cfg_msg;
  tdy_msg_cfg_t msg_cfg;

  tdy_cfg #(
      .PORT      (PORT),
      .HOTPLUG_EN(HOTPLUG_EN)
  ) u_cfg (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lcfg_valid    (i_lcfg_valid),
      .i_lcfg          (i_lcfg),
      .o_lcfg_ready    (o_lcfg_ready),
      .o_lcfg_rsp_valid(o_lcfg_rsp_valid),
      .o_lcfg_rdata    (o_lcfg_rdata),
      .o_bridge        (o_bridge),
      .o_msg           (cfg_msg),
      .i_msg           (msg_cfg),
      .i_link_up       (i_link_up),
      .i_link_width    (i_link_width),
      .i_link_speed    (i_link_speed),
      .i_dl_up         (i_dl_up),
      .i_slot_present  (i_slot_present),
      .o_link_retrain  (cfg_retrain),
      .o_link_disable  (cfg_link_disable),
      .o_hot_reset     (cfg_hot_reset)
  );

  // ERRORS
  logic            err_irq;
  logic            err_dpc_trigger;
  tdy_dpc_reason_e err_dpc_reason;

  tdy_err #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_err (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_evt          (err_evt),
      .i_err_msg_valid(i_err_msg_valid),
      .i_err_msg      (i_err_msg),
      .i_requester_id (i_requester_id),
      .i_port_ctl     (i_port_ctl),
      .i_bridge       (o_bridge),
      .i_reg_wr       (i_reg_wr),
      .o_sts          (o_err_sts),
      .o_irq          (err_irq),
      .o_dpc_trigger  (err_dpc_trigger),
      .o_dpc_reason   (err_dpc_reason)
  );

  // CONTAINMENT
  // An error that tdy_cpl finds closes the fence at detection and is a
  // trigger of its own, so a closed fence always comes with containment.
  logic            dpc_trigger;
  tdy_dpc_reason_e dpc_reason;
  logic            dpc_irq;

  assign dpc_trigger = i_chk_dpc_trigger | i_cpl_fence_close;
  assign dpc_reason  = i_chk_dpc_trigger ? i_chk_dpc_reason : DPC_UNC_ERROR;

  tdy_dpc u_dpc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chk_trigger  (dpc_trigger),
      .i_chk_reason   (dpc_reason),
      .i_err_trigger  (err_dpc_trigger),
      .i_err_reason   (err_dpc_reason),
      .i_stall        (i_stall),
      .i_port_ctl     (i_port_ctl),
      .i_reg_wr       (i_reg_wr),
      .i_link_up      (i_link_up),
      .i_walk_busy    (i_walk_busy),
      .i_inb_idle     (i_inb_idle),
      .i_p2p_busy     (i_p2p_busy),
      .o_contained    (o_contained),
      .o_flush        (o_dpc_flush),
      .o_flush_status (o_dpc_flush_status),
      .o_link_disable (dpc_link_disable),
      .o_fence_close  (o_dpc_fence_close),
      .o_fence_release(o_dpc_fence_release),
      .o_status       (o_dpc_status),
      .o_irq          (dpc_irq)
  );

  assign o_irq = err_irq | dpc_irq;

  // MESSAGES
  tdy_msg #(
      .PORT      (PORT),
      .HOTPLUG_EN(HOTPLUG_EN),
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
      .i_msi_wr_ready(i_msi_wr_ready),
      .i_msi_aw_done (i_msi_aw_done),
      .i_msi_b_done  (i_msi_b_done),
      .i_msi_bresp   (i_msi_bresp),
      .o_txp_valid   (o_msg_txp_valid),
      .o_txp         (o_msg_txp),
      .i_txp_ready   (i_msg_txp_ready),
      .i_pm_l1_req   (i_pm_l1_req),
      .i_dl_up       (i_dl_up),
      .i_contained   (o_contained),
      .i_glb_ctl     (i_glb_ctl),
      .i_port_ctl    (i_port_ctl),
      .i_reg_wr      (i_reg_wr),
      .i_cfg         (cfg_msg),
      .o_cfg         (msg_cfg),
      .i_err_irq     (err_irq),
      .i_dpc_irq     (dpc_irq),
      .o_sts         (o_msg_sts),
      .o_intx        (o_intx),
      .o_err_evt     (err_evt[SRC_MSG])
  );

endmodule
