// Register offsets, reset values and writable masks of the APB register map.
package tdy_regs_pkg;
  import tdy_pkg::*;

  localparam int unsigned BANK_OFFSET_W = 12;  // byte offset inside a bank
  localparam int unsigned PORT_OFFSET_W = 10;  // port registers sit below 0x400

  // GLOBAL BANK
  localparam logic [BANK_OFFSET_W-1:0] GLB_ID = 12'h000;
  localparam logic [BANK_OFFSET_W-1:0] GLB_VERSION = 12'h004;
  localparam logic [BANK_OFFSET_W-1:0] GLB_BUILD = 12'h008;
  localparam logic [BANK_OFFSET_W-1:0] GLB_ECAM = 12'h010;
  localparam logic [BANK_OFFSET_W-1:0] GLB_ERR_RSP = 12'h014;
  localparam logic [BANK_OFFSET_W-1:0] GLB_AXI_CTL = 12'h018;
  localparam logic [BANK_OFFSET_W-1:0] GLB_RAS_PENDING = 12'h020;
  localparam logic [BANK_OFFSET_W-1:0] GLB_RAS_ENABLE = 12'h024;
  localparam logic [BANK_OFFSET_W-1:0] GLB_MSI_BASE_LO = 12'h030;
  localparam logic [BANK_OFFSET_W-1:0] GLB_MSI_BASE_HI = 12'h034;
  localparam logic [BANK_OFFSET_W-1:0] GLB_MSI_CTL = 12'h038;
  localparam logic [3:0] GLB_OWIN_PAGE = 4'h1;  // 0x100 to 0x1FF
  localparam logic [3:0] GLB_IWIN_PAGE = 4'h2;  // 0x200 to 0x27F

  // Registers of one window, offset inside its 32-byte slot
  localparam logic [4:0] WIN_BASE_LO = 5'h00;
  localparam logic [4:0] WIN_BASE_HI = 5'h04;
  localparam logic [4:0] WIN_CTL = 5'h08;
  localparam logic [4:0] WIN_XLAT_LO = 5'h10;
  localparam logic [4:0] WIN_XLAT_HI = 5'h14;

  localparam logic [31:0] ID_VALUE = 32'h5444_5243;
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0100;
  localparam logic [5:0] WIN_SIZE_LOG2_MIN = 6'd12;

  // PORT BANK
  localparam logic [PORT_OFFSET_W-1:0] PORT_UNC_STATUS = 10'h000;
  localparam logic [PORT_OFFSET_W-1:0] PORT_UNC_MASK = 10'h004;
  localparam logic [PORT_OFFSET_W-1:0] PORT_UNC_SEVERITY = 10'h008;
  localparam logic [PORT_OFFSET_W-1:0] PORT_COR_STATUS = 10'h00C;
  localparam logic [PORT_OFFSET_W-1:0] PORT_COR_MASK = 10'h010;
  localparam logic [PORT_OFFSET_W-1:0] PORT_FIRST_ERR = 10'h014;
  localparam logic [PORT_OFFSET_W-1:0] PORT_HDR_LOG0 = 10'h018;
  localparam logic [PORT_OFFSET_W-1:0] PORT_HDR_LOG1 = 10'h01C;
  localparam logic [PORT_OFFSET_W-1:0] PORT_HDR_LOG2 = 10'h020;
  localparam logic [PORT_OFFSET_W-1:0] PORT_HDR_LOG3 = 10'h024;
  localparam logic [PORT_OFFSET_W-1:0] PORT_ROOT_ERR_CMD = 10'h028;
  localparam logic [PORT_OFFSET_W-1:0] PORT_ROOT_ERR_STATUS = 10'h02C;
  localparam logic [PORT_OFFSET_W-1:0] PORT_ERR_SRC_ID = 10'h030;
  localparam logic [PORT_OFFSET_W-1:0] PORT_ECRC_CTL = 10'h034;
  localparam logic [PORT_OFFSET_W-1:0] PORT_DPC_CTL = 10'h040;
  localparam logic [PORT_OFFSET_W-1:0] PORT_DPC_STATUS = 10'h044;
  localparam logic [PORT_OFFSET_W-1:0] PORT_ACS_CTL = 10'h050;
  localparam logic [PORT_OFFSET_W-1:0] PORT_ACS_EGRESS = 10'h054;
  localparam logic [PORT_OFFSET_W-1:0] PORT_CTO = 10'h060;
  localparam logic [PORT_OFFSET_W-1:0] PORT_CRS_INTERVAL = 10'h064;
  localparam logic [PORT_OFFSET_W-1:0] PORT_CRS_LIMIT = 10'h068;
  localparam logic [PORT_OFFSET_W-1:0] PORT_TX_STALL = 10'h06C;
  localparam logic [PORT_OFFSET_W-1:0] PORT_REPLAY_TIMER = 10'h070;
  localparam logic [PORT_OFFSET_W-1:0] PORT_ACKNAK_TIMER = 10'h074;
  localparam logic [PORT_OFFSET_W-1:0] PORT_UPDATEFC_TIMER = 10'h078;
  localparam logic [PORT_OFFSET_W-1:0] PORT_LINK_STATUS = 10'h080;
  localparam logic [PORT_OFFSET_W-1:0] PORT_PM_CTL = 10'h090;
  localparam logic [PORT_OFFSET_W-1:0] PORT_PM_TO_LIMIT = 10'h094;

  localparam logic [31:0] UNC_IMPLEMENTED = 32'h007F_F030;
  localparam logic [15:0] COR_IMPLEMENTED = 16'h31C1;
  localparam logic [31:0] UNC_SEVERITY_RESET = 32'h0046_2030;
  localparam logic [15:0] COR_MASK_RESET = 16'h2000;

  // Timer defaults
  localparam logic [15:0] CRS_INTERVAL_RESET = 16'd1000;
  localparam logic [TIMER_US_W-1:0] CRS_LIMIT_RESET = 24'd1_000_000;
  localparam logic [TIMER_US_W-1:0] TX_STALL_RESET = 24'd1000;
  localparam logic [15:0] REPLAY_TIMER_RESET = 16'd512;
  localparam logic [15:0] ACKNAK_TIMER_RESET = 16'd64;
  localparam logic [15:0] UPDATEFC_TIMER_RESET = 16'd128;
  localparam logic [TIMER_US_W-1:0] PM_TO_LIMIT_RESET = 24'd10_000;

  // ROOT PORT CONFIGURATION HEADER
  localparam logic [15:0] CFG_VENDOR_ID = 16'h1D7C;
  localparam logic [15:0] CFG_DEVICE_ID = 16'h0400;
  localparam logic [23:0] CFG_CLASS_CODE = 24'h06_04_00;
  localparam logic [7:0] CFG_PCIE_CAP = 8'h40;
  localparam logic [7:0] CFG_MSI_CAP = 8'h80;
  localparam logic [7:0] CFG_INTERRUPT_PIN = 8'h01;  // INTA

  function automatic tdy_glb_ctl_t glb_ctl_reset();
    tdy_glb_ctl_t value;
    value = '0;
    for (int w = 0; w < NUM_OUT_WINDOWS; w++) begin
      value.out_win[w].size_log2 = WIN_SIZE_LOG2_MIN;
    end
    for (int w = 0; w < NUM_IN_WINDOWS; w++) begin
      value.in_win[w].size_log2 = WIN_SIZE_LOG2_MIN;
    end
    value.ecam_bus_last = 8'hFF;
    value.msi_size_log2 = WIN_SIZE_LOG2_MIN;
    value.ur_mem_slverr = 1'b1;
    value.max_burst = 2'd3;
    return value;
  endfunction

  function automatic tdy_port_ctl_t port_ctl_reset();
    tdy_port_ctl_t value;
    value = '0;
    value.unc_severity = UNC_SEVERITY_RESET;
    value.cor_mask = COR_MASK_RESET;
    value.crs_interval_us = CRS_INTERVAL_RESET;
    value.crs_limit_us = CRS_LIMIT_RESET;
    value.tx_stall_us = TX_STALL_RESET;
    value.replay_timer_cycles = REPLAY_TIMER_RESET;
    value.acknak_timer_cycles = ACKNAK_TIMER_RESET;
    value.updatefc_timer_cycles = UPDATEFC_TIMER_RESET;
    value.pme_to_us = PM_TO_LIMIT_RESET;
    return value;
  endfunction

  // Window sizes below 4 KB are stored as 4 KB
  function automatic logic [5:0] win_size_clamp(input logic [5:0] size_log2);
    return (size_log2 < WIN_SIZE_LOG2_MIN) ? WIN_SIZE_LOG2_MIN : size_log2;
  endfunction

  function automatic logic [31:0] strb_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

endpackage
