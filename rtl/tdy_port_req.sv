// Outstanding requests of one root port: tag table and completion checks with the completion buffer.
module tdy_port_req
  import tdy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,
    input logic i_dl_up,

    // NON-POSTED REQUESTS FROM tdy_axi_out
    input  logic                      i_np_valid,
    input  tdy_np_req_t               i_np,
    output logic                      o_np_ready,
    output logic                      o_tag_free,
    output logic                      o_txn_valid,
    output tdy_tx_line_t              o_txn,
    input  logic                      i_txn_ready,
    output logic                      o_rsp_valid,
    output tdy_np_rsp_t               o_rsp,
    input  logic                      i_line_free_valid,
    input  logic         [       5:0] i_line_free_base,
    input  logic         [       3:0] i_line_free_count,
    input  logic                      i_cbuf_rd,
    input  logic         [       5:0] i_cbuf_addr,
    output logic         [LINE_W-1:0] o_cbuf_data,

    // COMPLETIONS FROM tdy_ord_rx
    input  logic         i_cpl_valid,
    input  tdy_rx_line_t i_cpl,
    output logic         o_cpl_ready,

    // CONTROL AND CONTAINMENT
    input  logic            [15:0] i_requester_id,
    input  tdy_bridge_cfg_t        i_bridge,
    input  tdy_port_ctl_t          i_port_ctl,
    input  logic                   i_dpc_flush,
    input  tdy_rsp_status_e        i_dpc_flush_status,
    output logic                   o_walk_busy,
    output logic                   o_alloc_valid,       // oldest request given a tag
    output logic                   o_fence_close,
    output tdy_err_evt_t           o_tag_err_evt,
    output tdy_err_evt_t           o_cpl_err_evt
);

  // OUTSTANDING REQUESTS
  logic            [TAG_ENTRIES-1:0]                live;
  logic            [TAG_ENTRIES-1:0][TAG_GEN_W-1:0] live_gen;
  logic                                             alloc_valid;
  logic            [TAG_ENTRY_W-1:0]                alloc_entry;
  logic            [       BCNT_W:0]                alloc_bytes;
  logic            [            6:0]                alloc_lower_addr;
  logic            [            5:0]                alloc_lane;
  logic            [            5:0]                alloc_line_base;
  logic                                             alloc_read;
  logic                                             alloc_cfg;
  logic                                             upd_valid;
  logic            [TAG_ENTRY_W-1:0]                upd_entry;
  logic            [  TAG_GEN_W-1:0]                upd_gen;
  logic                                             upd_crs;
  tdy_rsp_status_e                                  upd_status;

  // A transmit stall also flushes the tag table through tdy_dpc, so the
  // requests the queues held are answered now, not at their timeout. Only a
  // link loss or containment makes the device drop its requests. After a
  // stall it may still answer them, so that walk quarantines their tags.
  tdy_tag u_tag (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_tick_1us        (i_tick_1us),
      .i_flush           (~i_dl_up | i_dpc_flush),
      .i_flush_status    (i_dpc_flush_status),
      .i_flush_quarantine(i_dl_up && (i_dpc_flush_status != RSP_CONTAINED)),
      .o_flush_active    (o_walk_busy),
      .i_np_valid        (i_np_valid),
      .i_np              (i_np),
      .o_np_ready        (o_np_ready),
      .o_tag_free        (o_tag_free),
      .o_txn_valid       (o_txn_valid),
      .o_txn             (o_txn),
      .i_txn_ready       (i_txn_ready),
      .o_rsp_valid       (o_rsp_valid),
      .o_rsp             (o_rsp),
      .i_line_free_valid (i_line_free_valid),
      .i_line_free_base  (i_line_free_base),
      .i_line_free_count (i_line_free_count),
      .o_live            (live),
      .o_live_gen        (live_gen),
      .o_alloc_valid     (alloc_valid),
      .o_alloc_entry     (alloc_entry),
      .o_alloc_bytes     (alloc_bytes),
      .o_alloc_lower_addr(alloc_lower_addr),
      .o_alloc_lane      (alloc_lane),
      .o_alloc_line_base (alloc_line_base),
      .o_alloc_read      (alloc_read),
      .o_alloc_cfg       (alloc_cfg),
      .i_upd_valid       (upd_valid),
      .i_upd_entry       (upd_entry),
      .i_upd_gen         (upd_gen),
      .i_upd_crs         (upd_crs),
      .i_upd_status      (upd_status),
      .i_bridge          (i_bridge),
      .i_cto_disable     (i_port_ctl.cto_disable),
      .i_cto_us          (i_port_ctl.cto_us),
      .i_crs_interval_us (i_port_ctl.crs_interval_us),
      .i_crs_limit_us    (i_port_ctl.crs_limit_us),
      .o_err_evt         (o_tag_err_evt)
  );

  assign o_alloc_valid = alloc_valid;

  // COMPLETIONS
  tdy_cpl u_cpl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cpl_valid       (i_cpl_valid),
      .i_cpl             (i_cpl),
      .o_cpl_ready       (o_cpl_ready),
      .i_cbuf_rd         (i_cbuf_rd),
      .i_cbuf_addr       (i_cbuf_addr),
      .o_cbuf_data       (o_cbuf_data),
      .i_live            (live),
      .i_live_gen        (live_gen),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_entry     (alloc_entry),
      .i_alloc_bytes     (alloc_bytes),
      .i_alloc_lower_addr(alloc_lower_addr),
      .i_alloc_lane      (alloc_lane),
      .i_alloc_line_base (alloc_line_base),
      .i_alloc_read      (alloc_read),
      .i_alloc_cfg       (alloc_cfg),
      .o_upd_valid       (upd_valid),
      .o_upd_entry       (upd_entry),
      .o_upd_gen         (upd_gen),
      .o_upd_crs         (upd_crs),
      .o_upd_status      (upd_status),
      .i_requester_id    (i_requester_id),
      .i_bridge          (i_bridge),
      .i_port_ctl        (i_port_ctl),
      .o_fence_close     (o_fence_close),
      .o_err_evt         (o_cpl_err_evt)
  );

endmodule
