// Type 1 configuration header of one root port with PCI Express and MSI capabilities.
module tdy_cfg
  import tdy_pkg::*;
  import tdy_regs_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter bit HOTPLUG_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                 i_lcfg_valid,      // from tdy_axi_out
    input  tdy_lcfg_req_t        i_lcfg,
    output logic                 o_lcfg_ready,
    output logic                 o_lcfg_rsp_valid,
    output logic          [31:0] o_lcfg_rdata,

    output tdy_bridge_cfg_t o_bridge,
    output tdy_cfg_msg_t    o_msg,     // MSI capability and interrupt settings for tdy_msg
    input  tdy_msg_cfg_t    i_msg,     // Root Status, MSI pending bit, own interrupt status

    input  logic       i_link_up,
    input  logic [5:0] i_link_width,
    input  logic [3:0] i_link_speed,
    input  logic       i_dl_up,
    input  logic       i_slot_present,
    output logic       o_link_retrain,  // pulse
    output logic       o_link_disable,  // level, Link Disable
    output logic       o_hot_reset      // level, Secondary Bus Reset
);

  // HEADER LAYOUT, DW INDEX
  localparam logic [9:0] DW_ID = 10'h00;
  localparam logic [9:0] DW_COMMAND = 10'h01;
  localparam logic [9:0] DW_CLASS = 10'h02;
  localparam logic [9:0] DW_HEADER_TYPE = 10'h03;
  localparam logic [9:0] DW_BUS = 10'h06;
  localparam logic [9:0] DW_IO = 10'h07;
  localparam logic [9:0] DW_MEM = 10'h08;
  localparam logic [9:0] DW_PREF = 10'h09;
  localparam logic [9:0] DW_PREF_BASE_UPPER = 10'h0A;
  localparam logic [9:0] DW_PREF_LIMIT_UPPER = 10'h0B;
  localparam logic [9:0] DW_IO_UPPER = 10'h0C;
  localparam logic [9:0] DW_CAP_PTR = 10'h0D;
  localparam logic [9:0] DW_BRIDGE_CTL = 10'h0F;
  localparam logic [9:0] DW_PCIE_CAP = 10'h10;
  localparam logic [9:0] DW_DEV_CAP = 10'h11;
  localparam logic [9:0] DW_DEV_CTL = 10'h12;
  localparam logic [9:0] DW_LINK_CAP = 10'h13;
  localparam logic [9:0] DW_LINK_CTL = 10'h14;
  localparam logic [9:0] DW_SLOT_CAP = 10'h15;
  localparam logic [9:0] DW_SLOT_CTL = 10'h16;
  localparam logic [9:0] DW_ROOT_CTL = 10'h17;
  localparam logic [9:0] DW_ROOT_STATUS = 10'h18;
  localparam logic [9:0] DW_DEV_CAP2 = 10'h19;
  localparam logic [9:0] DW_DEV_CTL2 = 10'h1A;
  localparam logic [9:0] DW_LINK_CAP2 = 10'h1B;
  localparam logic [9:0] DW_LINK_CTL2 = 10'h1C;
  localparam logic [9:0] DW_MSI_CAP = 10'h20;
  localparam logic [9:0] DW_MSI_ADDR = 10'h21;
  localparam logic [9:0] DW_MSI_ADDR_UPPER = 10'h22;
  localparam logic [9:0] DW_MSI_DATA = 10'h23;
  localparam logic [9:0] DW_MSI_MASK = 10'h24;
  localparam logic [9:0] DW_MSI_PENDING = 10'h25;

  // FIXED VALUES
  localparam logic [3:0] SPEED_16G = 4'd4;
  localparam logic [5:0] WIDTH_X4 = 6'd4;
  localparam logic [2:0] MPS_512 = 3'd2;
  localparam logic [15:0] PCIE_CAP_REG = {7'd0, HOTPLUG_EN, 4'd4, 4'd2};  // Root Port, version 2
  localparam logic [31:0] DEV_CAP = 32'h0000_8022;  // 512 B, extended tags, role-based reporting
  localparam logic [31:0] LINK_CAP = {
    8'(PORT), 1'b0, 1'b1, 1'b0, 1'b1, 1'b1, 7'd0, 2'd0, WIDTH_X4, SPEED_16G
  };
  localparam logic [31:0] SLOT_CAP = HOTPLUG_EN ? {13'(PORT), 1'b1, 1'b0, 10'd0, 1'b1, 1'b1, 5'd0}
                                                : 32'd0;
  localparam logic [15:0] MSI_CTL = 16'h0180;  // per-vector masking, 64-bit address
  localparam logic [31:0] DEV_CAP2 = 32'h0003_0020;  // 10-bit tags, ARI forwarding
  localparam logic [31:0] LINK_CAP2 = 32'h0000_001E;  // 2.5 to 16 GT/s

  // Closed windows after reset: base above limit
  localparam logic [3:0] IO_BASE_RESET = 4'hF;
  localparam logic [11:0] MEM_BASE_RESET = 12'hFFF;

  // REQUEST ACCEPT
  logic        ready_r;
  logic        accept;
  logic        write;
  logic [ 9:0] dw;
  logic [31:0] byte_mask;
  logic        clear_pdc;  // Slot Status W1C bits
  logic        clear_dllsc;
  logic        clear_pme;  // Root Status W1C bit

  assign accept      = i_lcfg_valid && ready_r;
  assign write       = accept && i_lcfg.write;
  assign dw          = i_lcfg.dw_addr;
  assign byte_mask   = strb_mask(i_lcfg.be);
  assign clear_pdc   = write && dw == DW_SLOT_CTL && i_lcfg.be[2] && i_lcfg.wdata[19];
  assign clear_dllsc = write && dw == DW_SLOT_CTL && i_lcfg.be[3] && i_lcfg.wdata[24];
  assign clear_pme   = write && dw == DW_ROOT_STATUS && i_lcfg.be[2] && i_lcfg.wdata[16];

  // HEADER STATE
  typedef struct packed {
    logic intx_disable;
    logic serr_en;
    logic parity_resp;
    logic bus_master_en;
    logic mem_en;
    logic io_en;
  } command_t;

  typedef struct packed {
    logic sec_bus_reset;
    logic serr_en;
    logic parity_resp;
  } bridge_ctl_t;

  typedef struct packed {
    logic [2:0] mrrs;
    logic       no_snoop_en;
    logic       aux_pm_en;           // not supported, reads 0
    logic       phantom_en;          // not supported, reads 0
    logic       ext_tag_en;
    logic [2:0] mps;
    logic       ro_en;
    logic       ur_report_en;
    logic       fatal_report_en;
    logic       nonfatal_report_en;
    logic       cor_report_en;
  } dev_ctl_t;

  typedef struct packed {
    command_t    command;
    logic [7:0]  cache_line;
    logic [7:0]  pri_bus;
    logic [7:0]  sec_bus;
    logic [7:0]  sub_bus;
    logic [3:0]  io_base;           // address bits 15:12
    logic [3:0]  io_limit;
    logic [15:0] io_base_upper;
    logic [15:0] io_limit_upper;
    logic [11:0] mem_base;          // address bits 31:20
    logic [11:0] mem_limit;
    logic [11:0] pref_base;
    logic [11:0] pref_limit;
    logic [31:0] pref_base_upper;
    logic [31:0] pref_limit_upper;
    logic [7:0]  int_line;
    bridge_ctl_t bridge_ctl;
    dev_ctl_t    dev_ctl;
    logic        link_disable;
    logic        common_clock;
    logic        extended_synch;
    logic        pdc_en;            // Slot Control
    logic        hp_int_en;
    logic        dllsc_en;
    logic        pdc;               // Slot Status, W1C
    logic        dllsc;
    logic [9:0]  slot_power;        // Slot Capabilities {scale, value}
    logic [4:0]  root_ctl;          // {CRS SV, PME int, SERR on fatal, non-fatal, correctable}
    logic        ari_fwd_en;
    logic        tag10_req_en;
    logic [3:0]  target_speed;
    logic        msi_en;
    logic [29:0] msi_addr;          // address bits 31:2
    logic [31:0] msi_addr_upper;
    logic [15:0] msi_data;
    logic        msi_mask;
  } cfg_state_t;

  function automatic cfg_state_t cfg_reset();
    cfg_state_t value;
    value                     = '0;
    value.io_base             = IO_BASE_RESET;
    value.mem_base            = MEM_BASE_RESET;
    value.pref_base           = MEM_BASE_RESET;
    value.dev_ctl.ro_en       = 1'b1;
    value.dev_ctl.no_snoop_en = 1'b1;
    value.dev_ctl.ext_tag_en  = 1'b1;
    value.dev_ctl.mrrs        = 3'd2;
    value.target_speed        = SPEED_16G;
    return value;
  endfunction

  cfg_state_t state_r;
  cfg_state_t state_nxt;

  // READ
  logic [31:0] rdata;
  logic [15:0] slot_status;
  logic [15:0] slot_control;

  always_comb begin
    if (HOTPLUG_EN) begin
      slot_status  = {7'd0, state_r.dllsc, 1'b0, i_slot_present, 2'd0, state_r.pdc, 3'd0};
      slot_control = {3'd0, state_r.dllsc_en, 6'd0, state_r.hp_int_en, 1'b0, state_r.pdc_en, 3'd0};
    end else begin
      // Presence Detect State reads as 1 on a port without a slot
      slot_status  = 16'h0040;
      slot_control = '0;
    end
  end

  always_comb begin
    rdata = '0;
    unique case (dw)
      DW_ID:               rdata = {CFG_DEVICE_ID, CFG_VENDOR_ID};
      DW_COMMAND: begin
        rdata = {
          11'd0,
          1'b1,  // Capabilities List
          i_msg.intx_status,
          3'd0,
          5'd0,
          state_r.command.intx_disable,
          1'b0,
          state_r.command.serr_en,
          1'b0,
          state_r.command.parity_resp,
          3'd0,
          state_r.command.bus_master_en,
          state_r.command.mem_en,
          state_r.command.io_en
        };
      end
      DW_CLASS:            rdata = {CFG_CLASS_CODE, 8'h00};
      DW_HEADER_TYPE:      rdata = {8'h00, 8'h01, 8'h00, state_r.cache_line};
      DW_BUS:              rdata = {8'h00, state_r.sub_bus, state_r.sec_bus, state_r.pri_bus};
      DW_IO:               rdata = {16'd0, state_r.io_limit, 4'h1, state_r.io_base, 4'h1};
      DW_MEM:              rdata = {state_r.mem_limit, 4'h0, state_r.mem_base, 4'h0};
      DW_PREF:             rdata = {state_r.pref_limit, 4'h1, state_r.pref_base, 4'h1};
      DW_PREF_BASE_UPPER:  rdata = state_r.pref_base_upper;
      DW_PREF_LIMIT_UPPER: rdata = state_r.pref_limit_upper;
      DW_IO_UPPER:         rdata = {state_r.io_limit_upper, state_r.io_base_upper};
      DW_CAP_PTR:          rdata = {24'd0, CFG_PCIE_CAP};
      DW_BRIDGE_CTL: begin
        rdata = {
          9'd0,
          state_r.bridge_ctl.sec_bus_reset,
          4'd0,
          state_r.bridge_ctl.serr_en,
          state_r.bridge_ctl.parity_resp,
          CFG_INTERRUPT_PIN,
          state_r.int_line
        };
      end
      DW_PCIE_CAP:         rdata = {PCIE_CAP_REG, CFG_MSI_CAP, 8'h10};
      DW_DEV_CAP:          rdata = DEV_CAP;
      DW_DEV_CTL:          rdata = {16'd0, 1'b0, state_r.dev_ctl};
      DW_LINK_CAP:         rdata = LINK_CAP;
      DW_LINK_CTL: begin
        rdata = {
          2'd0,
          i_dl_up,
          3'd0,
          i_link_width,
          i_link_speed,
          8'd0,
          state_r.extended_synch,
          state_r.common_clock,
          1'b0,  // Retrain Link reads 0
          state_r.link_disable,
          4'd0
        };
      end
      DW_SLOT_CAP:         rdata = SLOT_CAP | {15'd0, state_r.slot_power, 7'd0};
      DW_SLOT_CTL:         rdata = {slot_status, slot_control};
      DW_ROOT_CTL:         rdata = {15'd0, 1'b1, 11'd0, state_r.root_ctl};
      DW_ROOT_STATUS:      rdata = i_msg.root_status;
      DW_DEV_CAP2:         rdata = DEV_CAP2;
      DW_DEV_CTL2:         rdata = {19'd0, state_r.tag10_req_en, 6'd0, state_r.ari_fwd_en, 5'd0};
      DW_LINK_CAP2:        rdata = LINK_CAP2;
      DW_LINK_CTL2:        rdata = {28'd0, state_r.target_speed};
      DW_MSI_CAP:          rdata = {MSI_CTL[15:1], state_r.msi_en, 8'h00, 8'h05};
      DW_MSI_ADDR:         rdata = {state_r.msi_addr, 2'd0};
      DW_MSI_ADDR_UPPER:   rdata = state_r.msi_addr_upper;
      DW_MSI_DATA:         rdata = {16'd0, state_r.msi_data};
      DW_MSI_MASK:         rdata = {31'd0, state_r.msi_mask};
      DW_MSI_PENDING:      rdata = {31'd0, i_msg.msi_pending};
      default:             rdata = '0;
    endcase
  end

  // SLOT EVENT DETECTION
  // The previous values are sampled for one cycle after reset before any
  // change counts, so a link that stayed up through reset is not a change.
  logic presence_prev_r;
  logic dl_prev_r;
  logic primed_r;
  logic presence_change;
  logic dl_change;

  assign presence_change = primed_r && (i_slot_present != presence_prev_r);
  assign dl_change       = primed_r && (i_dl_up != dl_prev_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      presence_prev_r <= 1'b0;
      dl_prev_r       <= 1'b0;
      primed_r        <= 1'b0;
    end else begin
      presence_prev_r <= i_slot_present;
      dl_prev_r       <= i_dl_up;
      primed_r        <= 1'b1;
    end
  end

  // WRITE
  logic [31:0] wdata;
  logic        retrain_nxt;

  assign wdata = (rdata & ~byte_mask) | (i_lcfg.wdata & byte_mask);

  always_comb begin
    state_nxt   = state_r;
    retrain_nxt = 1'b0;
    if (write) begin
      unique case (dw)
        DW_COMMAND: begin
          state_nxt.command.io_en         = wdata[0];
          state_nxt.command.mem_en        = wdata[1];
          state_nxt.command.bus_master_en = wdata[2];
          state_nxt.command.parity_resp   = wdata[6];
          state_nxt.command.serr_en       = wdata[8];
          state_nxt.command.intx_disable  = wdata[10];
        end
        DW_HEADER_TYPE:      state_nxt.cache_line = wdata[7:0];
        DW_BUS: begin
          state_nxt.pri_bus = wdata[7:0];
          state_nxt.sec_bus = wdata[15:8];
          state_nxt.sub_bus = wdata[23:16];
        end
        DW_IO: begin
          state_nxt.io_base  = wdata[7:4];
          state_nxt.io_limit = wdata[15:12];
        end
        DW_MEM: begin
          state_nxt.mem_base  = wdata[15:4];
          state_nxt.mem_limit = wdata[31:20];
        end
        DW_PREF: begin
          state_nxt.pref_base  = wdata[15:4];
          state_nxt.pref_limit = wdata[31:20];
        end
        DW_PREF_BASE_UPPER:  state_nxt.pref_base_upper = wdata;
        DW_PREF_LIMIT_UPPER: state_nxt.pref_limit_upper = wdata;
        DW_IO_UPPER: begin
          state_nxt.io_base_upper  = wdata[15:0];
          state_nxt.io_limit_upper = wdata[31:16];
        end
        DW_BRIDGE_CTL: begin
          state_nxt.int_line                 = wdata[7:0];
          state_nxt.bridge_ctl.parity_resp   = wdata[16];
          state_nxt.bridge_ctl.serr_en       = wdata[17];
          state_nxt.bridge_ctl.sec_bus_reset = wdata[22];
        end
        DW_DEV_CTL: begin
          state_nxt.dev_ctl            = wdata[14:0];
          state_nxt.dev_ctl.aux_pm_en  = 1'b0;
          state_nxt.dev_ctl.phantom_en = 1'b0;
          // Payloads above the supported 512 bytes are stored as 512
          if (wdata[7:5] > MPS_512) begin
            state_nxt.dev_ctl.mps = MPS_512;
          end
        end
        DW_LINK_CTL: begin
          state_nxt.link_disable   = wdata[4];
          state_nxt.common_clock   = wdata[6];
          state_nxt.extended_synch = wdata[7];
          retrain_nxt              = i_lcfg.be[0] && i_lcfg.wdata[5];
        end
        DW_SLOT_CAP: begin
          if (HOTPLUG_EN) begin
            state_nxt.slot_power = wdata[16:7];
          end
        end
        DW_SLOT_CTL: begin
          if (HOTPLUG_EN) begin
            state_nxt.pdc_en    = wdata[3];
            state_nxt.hp_int_en = wdata[5];
            state_nxt.dllsc_en  = wdata[12];
          end
        end
        DW_ROOT_CTL:         state_nxt.root_ctl = wdata[4:0];
        DW_DEV_CTL2: begin
          state_nxt.ari_fwd_en   = wdata[5];
          state_nxt.tag10_req_en = wdata[12];
        end
        DW_LINK_CTL2:        state_nxt.target_speed = wdata[3:0];
        DW_MSI_CAP:          state_nxt.msi_en = wdata[16];
        DW_MSI_ADDR:         state_nxt.msi_addr = wdata[31:2];
        DW_MSI_ADDR_UPPER:   state_nxt.msi_addr_upper = wdata;
        DW_MSI_DATA:         state_nxt.msi_data = wdata[15:0];
        DW_MSI_MASK:         state_nxt.msi_mask = wdata[0];
        default:             ;
      endcase
    end

    // Slot events: a new change wins over a clear in the same cycle
    if (HOTPLUG_EN) begin
      state_nxt.pdc   = state_r.pdc && !clear_pdc;
      state_nxt.dllsc = state_r.dllsc && !clear_dllsc;
      if (presence_change) begin
        state_nxt.pdc = 1'b1;
      end
      if (dl_change) begin
        state_nxt.dllsc = 1'b1;
      end
    end
  end

  // LINK DISABLE AFTER RESET
  // The link may have stayed up through our reset with the partner still in
  // DL_Active. Disable is held until the MAC reports the link down, so the
  // next link up starts flow-control initialisation from scratch.
  logic reset_hold_r;
  logic link_disable_r;
  logic hot_reset_r;
  logic retrain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_hold_r   <= 1'b1;
      link_disable_r <= 1'b1;
      hot_reset_r    <= 1'b0;
      retrain_r      <= 1'b0;
    end else begin
      reset_hold_r   <= reset_hold_r && i_link_up;
      link_disable_r <= state_nxt.link_disable || (reset_hold_r && i_link_up);
      hot_reset_r    <= state_nxt.bridge_ctl.sec_bus_reset;
      retrain_r      <= retrain_nxt;
    end
  end

  // STATE AND RESPONSE
  logic        rsp_valid_r;
  logic [31:0] rsp_rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= cfg_reset();
      ready_r     <= 1'b0;
      rsp_valid_r <= 1'b0;
      rsp_rdata_r <= '0;
    end else begin
      state_r     <= state_nxt;
      ready_r     <= 1'b1;
      rsp_valid_r <= accept;
      if (accept) begin
        rsp_rdata_r <= i_lcfg.write ? '0 : rdata;
      end
    end
  end

  // BRIDGE EXPORT
  always_comb begin
    o_bridge                    = '0;
    o_bridge.io_en              = state_r.command.io_en;
    o_bridge.mem_en             = state_r.command.mem_en;
    o_bridge.bus_master_en      = state_r.command.bus_master_en;
    o_bridge.serr_en            = state_r.command.serr_en;
    o_bridge.pri_bus            = state_r.pri_bus;
    o_bridge.sec_bus            = state_r.sec_bus;
    o_bridge.sub_bus            = state_r.sub_bus;
    o_bridge.io_base            = {state_r.io_base_upper, state_r.io_base, 12'h000};
    o_bridge.io_limit           = {state_r.io_limit_upper, state_r.io_limit, 12'hFFF};
    o_bridge.mem_base           = {state_r.mem_base, 20'h00000};
    o_bridge.mem_limit          = {state_r.mem_limit, 20'hFFFFF};
    o_bridge.pref_base          = {state_r.pref_base_upper, state_r.pref_base, 20'h00000};
    o_bridge.pref_limit         = {state_r.pref_limit_upper, state_r.pref_limit, 20'hFFFFF};
    o_bridge.mps                = state_r.dev_ctl.mps;
    o_bridge.mrrs               = state_r.dev_ctl.mrrs;
    o_bridge.ext_tag_en         = state_r.dev_ctl.ext_tag_en;
    o_bridge.tag10_req_en       = state_r.tag10_req_en;
    o_bridge.ro_en              = state_r.dev_ctl.ro_en;
    o_bridge.crs_sv_en          = state_r.root_ctl[4];
    o_bridge.cor_report_en      = state_r.dev_ctl.cor_report_en;
    o_bridge.nonfatal_report_en = state_r.dev_ctl.nonfatal_report_en;
    o_bridge.fatal_report_en    = state_r.dev_ctl.fatal_report_en;
    o_bridge.ur_report_en       = state_r.dev_ctl.ur_report_en;
    o_bridge.sec_bus_reset      = state_r.bridge_ctl.sec_bus_reset;
    o_bridge.link_disable       = state_r.link_disable;
    o_bridge.ari_fwd_en         = state_r.ari_fwd_en;
  end

  // MESSAGE UNIT SETTINGS
  // The write pulses leave with the accepted request, so the message unit
  // updates its state in the same cycle as this header.
  always_comb begin
    o_msg = '0;
    o_msg.msi_enable = state_r.msi_en;
    o_msg.msi_mask = state_r.msi_mask;
    o_msg.msi_addr = {state_r.msi_addr_upper, state_r.msi_addr, 2'd0};
    o_msg.msi_data = state_r.msi_data;
    o_msg.intx_disable = state_r.command.intx_disable;
    o_msg.pme_int_en = state_r.root_ctl[3];
    o_msg.hp_event         = HOTPLUG_EN && state_r.hp_int_en
        && ((state_r.pdc && state_r.pdc_en) || (state_r.dllsc && state_r.dllsc_en));
    o_msg.slot_power = state_r.slot_power;
    o_msg.slot_power_wr = HOTPLUG_EN && write && dw == DW_SLOT_CAP && (i_lcfg.be != '0);
    o_msg.pme_status_clear = clear_pme;
  end

  // OUTPUTS
  assign o_lcfg_ready     = ready_r;
  assign o_lcfg_rsp_valid = rsp_valid_r;
  assign o_lcfg_rdata     = rsp_rdata_r;
  assign o_link_retrain   = retrain_r;
  assign o_link_disable   = link_disable_r;
  assign o_hot_reset      = hot_reset_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_response_follows_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |=> o_lcfg_rsp_valid);

  a_response_needs_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lcfg_rsp_valid |-> $past(accept));

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_lcfg_ready);

  // Disable is held after reset for as long as the link stays up
  a_disable_held :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
      (reset_hold_r && i_link_up) |=> o_link_disable
  );

  a_hold_only_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !reset_hold_r |=> !reset_hold_r);

  a_retrain_from_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_link_retrain |-> $past(
      write && dw == DW_LINK_CTL
  ));

  if (!HOTPLUG_EN) begin : g_no_slot_events
    a_slot_events_only_hotplug :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(state_r.pdc || state_r.dllsc));
  end

  a_mps_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r.dev_ctl.mps <= MPS_512);
`endif

endmodule
