// Write side: MemWr TLPs from W beats, non-posted write queues with a wait limit, B completions.
module tdy_axi_out_wr
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned TRACK_ENTRIES = 256,
    localparam int unsigned NUM_DONE = 3 * NUM_PORTS + 1
) (
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input logic                                            i_tick_1us,
    input logic            [NUM_PORTS-1:0][TIMER_US_W-1:0] i_tx_stall_us,
    input tdy_glb_ctl_t                                    i_glb_ctl,
    input tdy_bridge_cfg_t [NUM_PORTS-1:0]                 i_bridge,

    // DECODED AW
    output logic                        o_aw_ready,
    input  logic                        i_aw_accept,
    input  logic                        i_cmd_valid,
    input  logic         [B_SLOT_W-1:0] i_cmd_slot,
    input  tdy_out_cmd_t                i_cmd,

    // W CHANNEL
    input  logic [AXI_DATA_W-1:0] i_s_wdata,
    input  logic [AXI_STRB_W-1:0] i_s_wstrb,
    input  logic                  i_s_wlast,
    input  logic                  i_s_wvalid,
    output logic                  o_s_wready,

    // POSTED QUEUES
    output logic         [NUM_PORTS-1:0] o_txp_valid,
    output tdy_tx_line_t [NUM_PORTS-1:0] o_txp,
    input  logic         [NUM_PORTS-1:0] i_txp_ready,

    // NON-POSTED WRITES
    output logic        [NUM_PORTS-1:0] o_wnp_valid,
    output tdy_np_req_t [NUM_PORTS-1:0] o_wnp,
    input  logic        [NUM_PORTS-1:0] i_wnp_take,
    input  logic        [NUM_PORTS-1:0] i_rsp_valid,
    input  tdy_np_rsp_t [NUM_PORTS-1:0] i_rsp,

    // LOCAL WRITES
    output logic                         o_lwr_valid,
    output tdy_lcfg_req_t                o_lwr,
    output logic          [  PORT_W-1:0] o_lwr_port,
    output logic          [B_SLOT_W-1:0] o_lwr_slot,
    input  logic                         i_lwr_ready,

    output tdy_out_bdone_t [NUM_DONE-1:0] o_bdone
);

  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned W_DEPTH = 4;

  // COMMAND INTAKE
  logic                        cmd_valid;
  logic         [B_SLOT_W-1:0] cmd_slot;
  tdy_out_cmd_t                cmd;
  logic                        cmd_pop;

  tdy_axi_out_wr_cmd #(
      .CMD_DEPTH(CMD_DEPTH)
  ) u_cmd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_aw_ready  (o_aw_ready),
      .i_aw_accept (i_aw_accept),
      .i_cmd_valid (i_cmd_valid),
      .i_cmd_slot  (i_cmd_slot),
      .i_cmd       (i_cmd),
      .o_head_valid(cmd_valid),
      .o_head_slot (cmd_slot),
      .o_head      (cmd),
      .i_head_pop  (cmd_pop)
  );

  // W INTAKE
  logic                           pack_valid;
  logic                           pack_ready;
  logic          [    LINE_W-1:0] pack_data;
  logic          [LINE_BYTES-1:0] pack_strb;
  logic          [AXI_ADDR_W-1:6] pack_addr;
  logic          [    PORT_W-1:0] pack_port;
  logic          [  B_SLOT_W-1:0] pack_slot;
  logic          [           2:0] pack_mps;
  logic                           pack_wide;
  logic                           pack_last;
  logic                           beat_valid;
  tdy_out_kind_e                  beat_kind;
  logic          [    PORT_W-1:0] beat_port;
  logic                           beat_cfg_class;
  logic          [           1:0] beat_resp;
  logic          [          31:0] beat_addr;
  logic          [           3:0] beat_be;
  logic          [          31:0] beat_data;
  logic                           beat_last;
  logic          [  B_SLOT_W-1:0] beat_slot;

  tdy_axi_out_wr_beat #(
      .NUM_PORTS(NUM_PORTS),
      .W_DEPTH  (W_DEPTH)
  ) u_beat (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bridge        (i_bridge),
      .i_cmd_valid     (cmd_valid),
      .i_cmd_slot      (cmd_slot),
      .i_cmd           (cmd),
      .o_cmd_pop       (cmd_pop),
      .i_s_wdata       (i_s_wdata),
      .i_s_wstrb       (i_s_wstrb),
      .i_s_wlast       (i_s_wlast),
      .i_s_wvalid      (i_s_wvalid),
      .o_s_wready      (o_s_wready),
      .o_pack_valid    (pack_valid),
      .i_pack_ready    (pack_ready),
      .o_pack_data     (pack_data),
      .o_pack_strb     (pack_strb),
      .o_pack_addr     (pack_addr),
      .o_pack_port     (pack_port),
      .o_pack_slot     (pack_slot),
      .o_pack_mps      (pack_mps),
      .o_pack_wide     (pack_wide),
      .o_pack_last     (pack_last),
      .o_beat_valid    (beat_valid),
      .o_beat_kind     (beat_kind),
      .o_beat_port     (beat_port),
      .o_beat_cfg_class(beat_cfg_class),
      .o_beat_resp     (beat_resp),
      .o_beat_addr     (beat_addr),
      .o_beat_be       (beat_be),
      .o_beat_data     (beat_data),
      .o_beat_last     (beat_last),
      .o_beat_slot     (beat_slot),
      .o_lwr_valid     (o_lwr_valid),
      .o_lwr           (o_lwr),
      .o_lwr_port      (o_lwr_port),
      .o_lwr_slot      (o_lwr_slot),
      .i_lwr_ready     (i_lwr_ready)
  );

  // POSTED WRITES
  logic [NUM_PORTS-1:0]               post_done_valid;
  logic [NUM_PORTS-1:0][B_SLOT_W-1:0] post_done_slot;

  tdy_axi_out_wpack #(
      .NUM_PORTS(NUM_PORTS)
  ) u_wpack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_root_bus  (i_glb_ctl.root_bus),
      .i_beat_valid(pack_valid),
      .o_beat_ready(pack_ready),
      .i_beat_data (pack_data),
      .i_beat_strb (pack_strb),
      .i_beat_addr (pack_addr),
      .i_beat_port (pack_port),
      .i_beat_slot (pack_slot),
      .i_beat_mps  (pack_mps),
      .i_beat_wide (pack_wide),
      .i_beat_last (pack_last),
      .o_txp_valid (o_txp_valid),
      .o_txp       (o_txp),
      .i_txp_ready (i_txp_ready),
      .o_done_valid(post_done_valid),
      .o_done_slot (post_done_slot)
  );

  // NON-POSTED WRITES
  logic                               np_refuse;
  logic [NUM_PORTS-1:0]               rsp_write;
  logic [NUM_PORTS-1:0][B_SLOT_W-1:0] rsp_bslot;
  logic [NUM_PORTS-1:0]               rsp_cfg_class;
  logic [NUM_PORTS-1:0]               expire;
  logic [NUM_PORTS-1:0][B_SLOT_W-1:0] expire_bslot;

  tdy_axi_out_wr_npq #(
      .NUM_PORTS    (NUM_PORTS),
      .TRACK_ENTRIES(TRACK_ENTRIES)
  ) u_npq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tick_1us      (i_tick_1us),
      .i_tx_stall_us   (i_tx_stall_us),
      .i_root_bus      (i_glb_ctl.root_bus),
      .i_beat_valid    (beat_valid),
      .i_beat_kind     (beat_kind),
      .i_beat_port     (beat_port),
      .i_beat_cfg_class(beat_cfg_class),
      .i_beat_addr     (beat_addr),
      .i_beat_be       (beat_be),
      .i_beat_data     (beat_data),
      .i_beat_slot     (beat_slot),
      .o_refuse        (np_refuse),
      .i_post_load     (pack_valid && pack_ready && pack_last),
      .i_post_load_port(pack_port),
      .i_post_done     (post_done_valid),
      .o_wnp_valid     (o_wnp_valid),
      .o_wnp           (o_wnp),
      .i_wnp_take      (i_wnp_take),
      .i_rsp_valid     (i_rsp_valid),
      .i_rsp           (i_rsp),
      .o_rsp_write     (rsp_write),
      .o_rsp_bslot     (rsp_bslot),
      .o_rsp_cfg_class (rsp_cfg_class),
      .o_expire        (expire),
      .o_expire_bslot  (expire_bslot)
  );

  // WRITE COMPLETIONS
  tdy_axi_out_wr_bdone #(
      .NUM_PORTS(NUM_PORTS)
  ) u_bdone (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ur_cfg_slverr(i_glb_ctl.ur_cfg_slverr),
      .i_ur_mem_slverr(i_glb_ctl.ur_mem_slverr),
      .i_post_valid   (post_done_valid),
      .i_post_slot    (post_done_slot),
      .i_rsp_write    (rsp_write),
      .i_rsp          (i_rsp),
      .i_rsp_bslot    (rsp_bslot),
      .i_rsp_cfg_class(rsp_cfg_class),
      .i_expire       (expire),
      .i_expire_bslot (expire_bslot),
      .i_beat_valid   (beat_valid),
      .i_beat_kind    (beat_kind),
      .i_beat_resp    (beat_resp),
      .i_beat_last    (beat_last),
      .i_beat_slot    (beat_slot),
      .i_refuse       (np_refuse),
      .o_bdone        (o_bdone)
  );

  // Fields of the global control that the write side does not need
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{i_glb_ctl};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // ASSERTIONS
  a_aw_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_accept |-> o_aw_ready);
`endif

endmodule
