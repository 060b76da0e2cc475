// Testbench top joining tdy_regs with four tdy_err and four tdy_cfg, with flat ports for the C++ harness.
module tb_ctl
  import tdy_pkg::*;
#(
    parameter bit P2P_EN = 1'b1,
    parameter bit ECRC_EN = 1'b1,
    parameter bit HOTPLUG_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [15:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    input  logic [ 3:0] i_apb_pstrb,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pready,
    output logic        o_apb_pslverr,

    // Error events into one port, two sources per cycle
    input logic [ 1:0] i_evt_port,
    input logic        i_evt_a_valid,
    input logic [ 2:0] i_evt_a_source,
    input logic [15:0] i_evt_a_cor,
    input logic [31:0] i_evt_a_unc,
    input logic        i_evt_a_advisory,
    input logic        i_evt_a_hdr_valid,
    input logic [63:0] i_evt_a_hdr_hi,     // DW0 in bits 63:32
    input logic [63:0] i_evt_a_hdr_lo,
    input logic        i_evt_b_valid,
    input logic [ 2:0] i_evt_b_source,
    input logic [31:0] i_evt_b_unc,
    input logic        i_evt_b_hdr_valid,
    input logic [63:0] i_evt_b_hdr_hi,
    input logic [63:0] i_evt_b_hdr_lo,
    input logic        i_msg_valid,
    input logic [ 1:0] i_msg_severity,
    input logic [15:0] i_msg_source_id,

    // Local configuration access
    input  logic [  3:0] i_lcfg_valid,
    input  logic         i_lcfg_write,
    input  logic [  9:0] i_lcfg_dw_addr,
    input  logic [  3:0] i_lcfg_be,
    input  logic [ 31:0] i_lcfg_wdata,
    output logic [  3:0] o_lcfg_ready,
    output logic [  3:0] o_lcfg_rsp_valid,
    output logic [127:0] o_lcfg_rdata,

    // Link
    input  logic [ 3:0] i_link_up,
    input  logic [23:0] i_link_width,
    input  logic [15:0] i_link_speed,
    input  logic [ 3:0] i_dl_up,
    input  logic [ 3:0] i_slot_present,
    input  logic [ 3:0] i_fence,
    output logic [ 3:0] o_link_retrain,
    output logic [ 3:0] o_link_disable,
    output logic [ 3:0] o_hot_reset,

    // Interrupts
    output logic       o_ras_irq,
    output logic [3:0] o_port_irq,
    output logic [3:0] o_dpc_trigger,
    output logic [11:0] o_dpc_reason,  // 3 bits per port

    // Exported control of one selected port and window
    input  logic [ 1:0] i_sel_port,
    input  logic [ 2:0] i_sel_window,
    output logic [63:0] o_br_pref_base,
    output logic [63:0] o_br_pref_limit,
    output logic [63:0] o_br_mem,          // {base, limit}
    output logic [63:0] o_br_io,           // {base, limit}
    output logic [23:0] o_br_bus,          // {sub, sec, pri}
    output logic [31:0] o_br_flags,
    output logic [63:0] o_owin_base,
    output logic [63:0] o_owin_xlat,
    output logic [15:0] o_owin_ctl,        // {size_log2, type} as in the register
    output logic [63:0] o_iwin_base,
    output logic [63:0] o_iwin_xlat,
    output logic [15:0] o_iwin_ctl,
    output logic [63:0] o_msi_base,
    output logic [31:0] o_glb_misc,
    output logic [31:0] o_p_unc_mask,
    output logic [31:0] o_p_unc_severity,
    output logic [31:0] o_p_misc,
    output logic [31:0] o_p_cto,
    output logic [31:0] o_p_replay,
    output logic [63:0] o_cfg_msi_addr,
    output logic [16:0] o_cfg_msi,         // {enable, data}
    output logic        o_cfg_msi_mask,
    output logic [10:0] o_cfg_slot_power,  // {write pulse, scale, value}
    output logic [ 3:0] o_hp_event         // hot-plug interrupt condition per port
);

  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned NUM_SOURCES = 9;  // as in tdy_port

  tdy_glb_ctl_t                          glb_ctl;
  tdy_port_ctl_t   [NUM_PORTS-1:0]       port_ctl;
  tdy_reg_wr_t     [NUM_PORTS-1:0]       reg_wr;
  tdy_err_sts_t    [NUM_PORTS-1:0]       err_sts;
  tdy_dl_state_e   [NUM_PORTS-1:0]       dl_state;
  tdy_bridge_cfg_t [NUM_PORTS-1:0]       bridge;
  logic            [NUM_PORTS-1:0]       port_irq;
  logic            [NUM_PORTS-1:0][ 5:0] link_width;
  logic            [NUM_PORTS-1:0][ 3:0] link_speed;
  tdy_cfg_msg_t    [NUM_PORTS-1:0]       cfg_msg;

  assign link_width = i_link_width;
  assign link_speed = i_link_speed;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_dl_state
    assign dl_state[p] = i_dl_up[p] ? DL_ACTIVE : DL_INACTIVE;
  end

  tdy_regs #(
      .NUM_PORTS(NUM_PORTS),
      .P2P_EN(P2P_EN),
      .ECRC_EN(ECRC_EN),
      .HOTPLUG_EN(HOTPLUG_EN)
  ) u_regs (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_apb_psel(i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite(i_apb_pwrite),
      .i_apb_paddr(i_apb_paddr),
      .i_apb_pwdata(i_apb_pwdata),
      .i_apb_pstrb(i_apb_pstrb),
      .i_apb_pprot(3'd0),
      .o_apb_prdata(o_apb_prdata),
      .o_apb_pready(o_apb_pready),
      .o_apb_pslverr(o_apb_pslverr),
      .o_glb_ctl(glb_ctl),
      .o_port_ctl(port_ctl),
      .o_reg_wr(reg_wr),
      .i_err_sts(err_sts),
      .i_dl_state(dl_state),
      .i_link_up(i_link_up),
      .i_link_width(link_width),
      .i_link_speed(link_speed),
      .i_fence(i_fence),
      .i_port_irq(port_irq),
      .i_msg_sts('0),
      .o_ras_irq(o_ras_irq)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    tdy_err_evt_t [NUM_SOURCES-1:0] evt;
    tdy_err_msg_t                   msg;
    logic         [           31:0] lcfg_rdata;

    always_comb begin
      evt = '0;
      if (i_evt_port == 2'(p)) begin
        if (i_evt_a_valid) begin
          evt[i_evt_a_source].cor       = i_evt_a_cor;
          evt[i_evt_a_source].unc       = i_evt_a_unc;
          evt[i_evt_a_source].advisory  = i_evt_a_advisory;
          evt[i_evt_a_source].hdr_valid = i_evt_a_hdr_valid;
          evt[i_evt_a_source].hdr       = {i_evt_a_hdr_hi, i_evt_a_hdr_lo};
        end
        if (i_evt_b_valid) begin
          evt[i_evt_b_source].unc       = i_evt_b_unc;
          evt[i_evt_b_source].hdr_valid = i_evt_b_hdr_valid;
          evt[i_evt_b_source].hdr       = {i_evt_b_hdr_hi, i_evt_b_hdr_lo};
        end
      end
      msg.severity  = tdy_severity_e'(i_msg_severity);
      msg.source_id = i_msg_source_id;
    end

    tdy_dpc_reason_e dpc_reason;
    assign o_dpc_reason[3*p+:3] = dpc_reason;

    tdy_err #(
        .NUM_SOURCES(NUM_SOURCES)
    ) u_err (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_evt(evt),
        .i_err_msg_valid(i_msg_valid && i_evt_port == 2'(p)),
        .i_err_msg(msg),
        .i_requester_id({glb_ctl.root_bus, 5'(p), 3'd0}),
        .i_port_ctl(port_ctl[p]),
        .i_bridge(bridge[p]),
        .i_reg_wr(reg_wr[p]),
        .o_sts(err_sts[p]),
        .o_irq(port_irq[p]),
        .o_dpc_trigger(o_dpc_trigger[p]),
        .o_dpc_reason(dpc_reason)
    );

    tdy_lcfg_req_t lcfg;
    assign lcfg.write   = i_lcfg_write;
    assign lcfg.dw_addr = i_lcfg_dw_addr;
    assign lcfg.be      = i_lcfg_be;
    assign lcfg.wdata   = i_lcfg_wdata;

    tdy_cfg #(
        .PORT(p),
        .HOTPLUG_EN(HOTPLUG_EN)
    ) u_cfg (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_lcfg_valid(i_lcfg_valid[p]),
        .i_lcfg(lcfg),
        .o_lcfg_ready(o_lcfg_ready[p]),
        .o_lcfg_rsp_valid(o_lcfg_rsp_valid[p]),
        .o_lcfg_rdata(lcfg_rdata),
        .o_bridge(bridge[p]),
        .o_msg(cfg_msg[p]),
        .i_msg('0),
        .i_link_up(i_link_up[p]),
        .i_link_width(link_width[p]),
        .i_link_speed(link_speed[p]),
        .i_dl_up(i_dl_up[p]),
        .i_slot_present(i_slot_present[p]),
        .o_link_retrain(o_link_retrain[p]),
        .o_link_disable(o_link_disable[p]),
        .o_hot_reset(o_hot_reset[p])
    );

    assign o_lcfg_rdata[32*p+:32] = lcfg_rdata;
  end

  assign o_port_irq = port_irq;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_hp_event
    assign o_hp_event[p] = cfg_msg[p].hp_event;
  end

  // SELECTED EXPORTS
  tdy_bridge_cfg_t sel_bridge;
  // verilator lint_off UNUSEDSIGNAL
  // Only the fields that the harness compares are brought out.
  tdy_port_ctl_t   sel_port_ctl;
  // verilator lint_on UNUSEDSIGNAL
  tdy_out_window_t sel_owin;
  tdy_in_window_t  sel_iwin;

  assign sel_bridge = bridge[i_sel_port];
  assign sel_port_ctl = port_ctl[i_sel_port];
  assign sel_owin = glb_ctl.out_win[i_sel_window];
  assign sel_iwin = glb_ctl.in_win[i_sel_window[1:0]];

  assign o_br_pref_base = sel_bridge.pref_base;
  assign o_br_pref_limit = sel_bridge.pref_limit;
  assign o_br_mem = {sel_bridge.mem_base, sel_bridge.mem_limit};
  assign o_br_io = {sel_bridge.io_base, sel_bridge.io_limit};
  assign o_br_bus = {sel_bridge.sub_bus, sel_bridge.sec_bus, sel_bridge.pri_bus};
  assign o_br_flags = {
    10'd0,
    sel_bridge.mps,
    sel_bridge.mrrs,
    sel_bridge.io_en,
    sel_bridge.mem_en,
    sel_bridge.bus_master_en,
    sel_bridge.serr_en,
    sel_bridge.ext_tag_en,
    sel_bridge.tag10_req_en,
    sel_bridge.ro_en,
    sel_bridge.crs_sv_en,
    sel_bridge.cor_report_en,
    sel_bridge.nonfatal_report_en,
    sel_bridge.fatal_report_en,
    sel_bridge.ur_report_en,
    sel_bridge.sec_bus_reset,
    sel_bridge.link_disable,
    sel_bridge.ari_fwd_en,
    1'b0
  };

  assign o_owin_base = sel_owin.base;
  assign o_owin_xlat = sel_owin.translation;
  assign o_owin_ctl = {2'd0, sel_owin.size_log2, 6'd0, sel_owin.win_type};
  assign o_iwin_base = sel_iwin.base;
  assign o_iwin_xlat = sel_iwin.translation;
  assign o_iwin_ctl = {2'd0, sel_iwin.size_log2, 7'd0, sel_iwin.enable};
  assign o_msi_base = glb_ctl.msi_base;
  assign o_glb_misc = {
    glb_ctl.root_bus,
    glb_ctl.ecam_bus_last,
    glb_ctl.ras_irq_en,
    glb_ctl.msi_enable,
    glb_ctl.msi_size_log2,
    glb_ctl.ur_cfg_slverr,
    glb_ctl.ur_mem_slverr,
    glb_ctl.max_burst,
    glb_ctl.strict_order
  };

  assign o_p_unc_mask = sel_port_ctl.unc_mask;
  assign o_p_unc_severity = sel_port_ctl.unc_severity;
  assign o_p_misc = {
    sel_port_ctl.ecrc_gen_en,
    sel_port_ctl.cor_mask,
    sel_port_ctl.acs_egress,
    sel_port_ctl.acs_ctl,
    sel_port_ctl.dpc_int_en,
    sel_port_ctl.dpc_cpl_ca,
    sel_port_ctl.dpc_trigger_en
  };
  assign o_p_cto = {sel_port_ctl.cto_disable, 7'd0, sel_port_ctl.cto_us};
  assign o_p_replay = {sel_port_ctl.acknak_timer_cycles, sel_port_ctl.replay_timer_cycles};

  assign o_cfg_msi_addr = cfg_msg[i_sel_port].msi_addr;
  assign o_cfg_msi = {cfg_msg[i_sel_port].msi_enable, cfg_msg[i_sel_port].msi_data};
  assign o_cfg_msi_mask = cfg_msg[i_sel_port].msi_mask;
  assign o_cfg_slot_power = {cfg_msg[i_sel_port].slot_power_wr, cfg_msg[i_sel_port].slot_power};

endmodule
