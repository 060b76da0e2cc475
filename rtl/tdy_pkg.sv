// Shared widths, PCI Express encodings and inter-unit types of the root complex.
package tdy_pkg;

  // SIZES
  localparam int unsigned MAX_PORTS = 4;
  localparam int unsigned PORT_W = 2;

  localparam int unsigned MAC_W = 256;  // MAC interface of one port
  localparam int unsigned MAC_DWORDS = MAC_W / 32;
  localparam int unsigned MAC_END_W = $clog2(MAC_DWORDS);

  // Link datapath beat: LINK_W on the even ports, MAC_W on the odd ports.
  // Link-datapath types are LINK_W wide; a unit built for MAC_W reads only
  // the low MAC_W bits and drives the rest to zero.
  localparam int unsigned LINK_W = 512;
  localparam int unsigned LINK_DWORDS = LINK_W / 32;
  localparam int unsigned LINK_END_W = $clog2(LINK_DWORDS);

  // Receive credits of a 512-bit port, sized for a x8 link (checked in tdy_rxq)
  localparam int unsigned X8_ADV_P_HDR = 42;
  localparam int unsigned X8_ADV_P_DATA = 672;
  localparam int unsigned X8_ADV_NP_HDR = 24;
  localparam int unsigned X8_ADV_NP_DATA = 24;

  localparam int unsigned LINE_W = 512;  // AXI beat and buffer line
  localparam int unsigned LINE_BYTES = LINE_W / 8;
  localparam int unsigned LINE_DWORDS = LINE_W / 32;

  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = LINE_W;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_USER_W = 16;
  localparam int unsigned MGR_ID_W = 8;  // {port in pair, slot}
  localparam int unsigned NUM_MGRS = 2;

  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  localparam int unsigned SEQ_W = 12;
  localparam int unsigned TAG_W = 10;
  localparam int unsigned TAG_ENTRY_W = 6;
  localparam int unsigned TAG_ENTRIES = 1 << TAG_ENTRY_W;
  localparam int unsigned TAG_GEN_W = TAG_W - TAG_ENTRY_W;

  localparam int unsigned TRACK_W = 8;  // outbound read and NP tracker index
  localparam int unsigned LEN_W = 10;  // TLP Length field, 0 means 1024
  localparam int unsigned BCNT_W = 12;  // completion Byte Count, 0 means 4096
  localparam int unsigned HDR_FC_W = 8;
  localparam int unsigned DATA_FC_W = 12;
  localparam int unsigned TIMER_US_W = 24;  // programmable intervals in microseconds
  localparam int unsigned CTO_DEFAULT_US = 50_000;  // completion timeout while CTO_US reads 0

  // Link datapath width of a root port
  function automatic int unsigned tdy_port_beat_w(input int unsigned port);
    return (port % 2 == 0) ? LINK_W : MAC_W;
  endfunction

  // TLP HEADER FIELDS
  typedef enum logic [2:0] {
    FMT_3DW = 3'b000,
    FMT_4DW = 3'b001,
    FMT_3DW_DATA = 3'b010,
    FMT_4DW_DATA = 3'b011,
    FMT_PREFIX = 3'b100
  } tdy_fmt_e;

  typedef enum logic [4:0] {
    TYPE_MEM = 5'b00000,
    TYPE_MEM_LOCKED = 5'b00001,
    TYPE_IO = 5'b00010,
    TYPE_CFG0 = 5'b00100,
    TYPE_CFG1 = 5'b00101,
    TYPE_CPL = 5'b01010,
    TYPE_CPL_LOCKED = 5'b01011,
    TYPE_FETCH_ADD = 5'b01100,
    TYPE_SWAP = 5'b01101,
    TYPE_CAS = 5'b01110,
    TYPE_MSG_TO_RC = 5'b10000,
    TYPE_MSG_ADDR = 5'b10001,
    TYPE_MSG_ID = 5'b10010,
    TYPE_MSG_BCAST = 5'b10011,
    TYPE_MSG_LOCAL = 5'b10100,
    TYPE_MSG_GATHER = 5'b10101
  } tdy_type_e;

  typedef enum logic [2:0] {
    CPL_SC  = 3'b000,
    CPL_UR  = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA  = 3'b100
  } tdy_cpl_status_e;

  typedef enum logic [7:0] {
    MSG_UNLOCK = 8'h00,
    MSG_PM_AS_NAK = 8'h14,
    MSG_PM_PME = 8'h18,
    MSG_PME_TURN_OFF = 8'h19,
    MSG_PME_TO_ACK = 8'h1A,
    MSG_ASSERT_INTA = 8'h20,
    MSG_ASSERT_INTB = 8'h21,
    MSG_ASSERT_INTC = 8'h22,
    MSG_ASSERT_INTD = 8'h23,
    MSG_DEASSERT_INTA = 8'h24,
    MSG_DEASSERT_INTB = 8'h25,
    MSG_DEASSERT_INTC = 8'h26,
    MSG_DEASSERT_INTD = 8'h27,
    MSG_ERR_COR = 8'h30,
    MSG_ERR_NONFATAL = 8'h31,
    MSG_ERR_FATAL = 8'h33,
    MSG_SET_SPL = 8'h50,
    MSG_VENDOR_0 = 8'h7E,
    MSG_VENDOR_1 = 8'h7F
  } tdy_msg_code_e;

  // Header DWs are held with the first byte on the wire in bits [31:24],
  // the bit order of the specification's figures. Beats on the MAC and in
  // the buffers hold the first byte in bits [7:0], so tdy_dw_swap converts.
  typedef struct packed {
    logic [2:0]       fmt;
    logic [4:0]       typ;
    logic             tag9;
    logic [2:0]       tc;
    logic             tag8;
    logic             ido;     // Attr[2]
    logic             ln;
    logic             th;
    logic             td;
    logic             ep;
    logic             ro;      // Attr[1]
    logic             ns;      // Attr[0]
    logic [1:0]       at;
    logic [LEN_W-1:0] length;
  } tdy_hdr_dw0_t;

  typedef struct packed {
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic [3:0]  last_be;
    logic [3:0]  first_be;
  } tdy_req_dw1_t;

  typedef struct packed {
    logic [15:0]       completer_id;
    logic [2:0]        status;
    logic              bcm;
    logic [BCNT_W-1:0] byte_count;
  } tdy_cpl_dw1_t;

  typedef struct packed {
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic        rsvd;
    logic [6:0]  lower_addr;
  } tdy_cpl_dw2_t;

  typedef struct packed {
    logic [7:0] bus;
    logic [4:0] dev;
    logic [2:0] func;
    logic [3:0] rsvd;
    logic [3:0] ext_reg;
    logic [5:0] reg_num;
    logic [1:0] rsvd2;
  } tdy_cfg_dw2_t;

  // Four header DWs, DW0 in the top bits, each in specification bit order
  typedef struct packed {
    tdy_hdr_dw0_t dw0;
    logic [31:0]  dw1;
    logic [31:0]  dw2;
    logic [31:0]  dw3;
  } tdy_tlp_hdr_t;

  localparam int unsigned HDR_W = $bits(tdy_tlp_hdr_t);

  function automatic logic [31:0] tdy_dw_swap(input logic [31:0] dw);
    return {dw[7:0], dw[15:8], dw[23:16], dw[31:24]};
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // Each helper reads one bit of Fmt, and takes the whole field for clarity at the call.
  function automatic logic tdy_fmt_has_data(input logic [2:0] fmt);
    return fmt[1];
  endfunction

  function automatic logic tdy_fmt_is_4dw(input logic [2:0] fmt);
    return fmt[0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // DATA LINK LAYER
  typedef enum logic [7:0] {
    DLLP_ACK = 8'h00,
    DLLP_NAK = 8'h10,
    DLLP_PM_ENTER_L1 = 8'h20,
    DLLP_PM_ENTER_L23 = 8'h21,
    DLLP_PM_AS_REQ_L1 = 8'h23,
    DLLP_PM_REQ_ACK = 8'h24,
    DLLP_VENDOR = 8'h30,
    DLLP_NOP = 8'h31,
    DLLP_INIT_FC1_P = 8'h40,
    DLLP_INIT_FC1_NP = 8'h50,
    DLLP_INIT_FC1_CPL = 8'h60,
    DLLP_INIT_FC2_P = 8'hC0,
    DLLP_INIT_FC2_NP = 8'hD0,
    DLLP_INIT_FC2_CPL = 8'hE0,
    DLLP_UPDATE_FC_P = 8'h80,
    DLLP_UPDATE_FC_NP = 8'h90,
    DLLP_UPDATE_FC_CPL = 8'hA0
  } tdy_dllp_type_e;

  typedef enum logic [1:0] {
    DL_INACTIVE = 2'd0,
    DL_INIT1 = 2'd1,
    DL_INIT2 = 2'd2,
    DL_ACTIVE = 2'd3
  } tdy_dl_state_e;

  typedef enum logic [1:0] {
    FC_P   = 2'd0,
    FC_NP  = 2'd1,
    FC_CPL = 2'd2
  } tdy_fc_type_e;

  localparam int unsigned NUM_FC_TYPES = 3;

  // Credit limit granted by the link partner for one type
  typedef struct packed {
    logic                 hdr_inf;
    logic [HDR_FC_W-1:0]  hdr_limit;
    logic                 data_inf;
    logic [DATA_FC_W-1:0] data_limit;
  } tdy_fc_limit_t;

  // Credits freed in the receive buffer, one TLP at a time
  typedef struct packed {
    logic                 valid;
    tdy_fc_type_e         fc_type;
    logic [DATA_FC_W-1:0] data_credits;
  } tdy_fc_return_t;

  // MAC BEATS
  // STP token in DW0: byte 0 {length[3:0], 4'hF}, byte 1 {parity, length[10:4]},
  // byte 2 {frame CRC, seq[11:8]}, byte 3 seq[7:0]; length counts every DW
  // from the token to the LCRC.
  typedef struct packed {
    logic                 sop;
    logic                 eop;
    logic                 dllp;    // with sop, this packet is a DLLP
    logic                 err;     // with eop, nullified or framing error
    logic [MAC_END_W-1:0] end_dw;  // with eop, index of the last valid DW
    logic [MAC_W-1:0]     data;
  } tdy_mac_beat_t;

  // The same packet format on the link datapath of a port
  typedef struct packed {
    logic                  sop;
    logic                  eop;
    logic                  dllp;
    logic                  err;
    logic [LINK_END_W-1:0] end_dw;
    logic [LINK_W-1:0]     data;
  } tdy_link_beat_t;

  // TRANSACTION LAYER STREAMS
  // Receive stream from tdy_dll: the MAC beats of one accepted-sequence TLP,
  // STP token still in DW0 and LCRC in the last DW, with the LCRC verdict on
  // the end beat.
  typedef struct packed {
    logic                  sop;
    logic                  eop;
    logic                  ok;      // with eop, LCRC good and sequence expected
    logic [LINK_END_W-1:0] end_dw;
    logic [LINK_W-1:0]     data;
  } tdy_rx_beat_t;

  // Transmit stream into tdy_dll: TLP bytes (header, payload, digest) from
  // DW0 of the first beat, no STP token and no LCRC
  typedef struct packed {
    logic                  sop;
    logic                  eop;
    logic [LINK_END_W-1:0] end_dw;
    logic [10:0]           len_dw;  // with sop, TLP length without token and LCRC
    logic [LINK_W-1:0]     data;
  } tdy_tx_beat_t;

  // Request or completion handed to a transmit queue: the header travels with
  // the first line, and payload starts at byte 0 of the first line.
  typedef struct packed {
    logic              sop;
    logic              eop;
    logic              peer;  // peer-routed, retired on leaving the queue
    logic              cut;   // with eop, the queue discards the TLP, whose source was lost
    tdy_tlp_hdr_t      hdr;
    logic [LINE_W-1:0] data;
  } tdy_tx_line_t;

  // INBOUND AXI MANAGER CHANNELS
  // Between a port's tdy_inb and its pair's tdy_axi_mst. AxSIZE is 64 bytes,
  // AxBURST INCR and AxPROT 010b on every request, so they are not carried.
  localparam int unsigned MGR_SLOT_W = MGR_ID_W - 1;  // AxID below the port-in-pair bit

  typedef struct packed {
    logic [MGR_SLOT_W-1:0] slot;   // read slot, zero for writes
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [3:0]            cache;
    logic [AXI_USER_W-1:0] user;   // requester ID
  } tdy_axi_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } tdy_axi_wbeat_t;

  typedef struct packed {
    logic [MGR_SLOT_W-1:0] slot;
    logic [1:0]            resp;
  } tdy_axi_bresp_t;

  typedef struct packed {
    logic [MGR_SLOT_W-1:0] slot;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } tdy_axi_rbeat_t;

  // One-line interrupt write from tdy_msg into the port's write path
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;          // 64-byte aligned
    logic [5:0]            lane;          // byte lane of the first data byte
    logic [AXI_STRB_W-1:0] strb;
    logic [31:0]           data;
    logic [15:0]           requester_id;
  } tdy_msi_wr_t;

  // ROUTING
  typedef enum logic [3:0] {
    ROUTE_HOST_WRITE = 4'd0,
    ROUTE_HOST_READ = 4'd1,
    ROUTE_MSI = 4'd2,
    ROUTE_LOCAL_MSG = 4'd3,
    ROUTE_CPL = 4'd4,
    ROUTE_PEER0 = 4'd8,
    ROUTE_PEER1 = 4'd9,
    ROUTE_PEER2 = 4'd10,
    ROUTE_PEER3 = 4'd11,
    ROUTE_UR = 4'd12,
    ROUTE_DROP = 4'd13
  } tdy_route_e;

  // Descriptor kept with each TLP in the receive buffer
  typedef struct packed {
    tdy_fc_type_e fc_type;
    tdy_route_e   route;
    logic         poisoned;
    logic [7:0]   lines;     // buffer lines used, STP token and LCRC included
    tdy_tlp_hdr_t hdr;
  } tdy_rx_desc_t;

  // Receive buffer and dispatch stream, one buffer line per transfer. The
  // line holds the received beats as they arrived: STP token in DW0 of the
  // first line, header from DW1.
  typedef struct packed {
    logic              sop;
    logic              eop;
    tdy_rx_desc_t      desc;  // valid on every line of the TLP
    logic [LINE_W-1:0] data;
  } tdy_rx_line_t;

  // BRIDGE CONFIGURATION EXPORTED BY tdy_cfg
  typedef struct packed {
    logic        io_en;               // Command: I/O Space Enable
    logic        mem_en;              // Command: Memory Space Enable
    logic        bus_master_en;
    logic        serr_en;
    logic [7:0]  pri_bus;
    logic [7:0]  sec_bus;
    logic [7:0]  sub_bus;
    logic [31:0] io_base;             // inclusive, 4 KB granular
    logic [31:0] io_limit;            // inclusive, low 12 bits all ones
    logic [31:0] mem_base;            // 1 MB granular
    logic [31:0] mem_limit;
    logic [63:0] pref_base;
    logic [63:0] pref_limit;
    logic [2:0]  mps;                 // Device Control encoding, 128 << mps bytes
    logic [2:0]  mrrs;
    logic        ext_tag_en;
    logic        tag10_req_en;
    logic        ro_en;
    logic        crs_sv_en;           // Root Control: CRS Software Visibility Enable
    logic        cor_report_en;       // Device Control reporting enables
    logic        nonfatal_report_en;
    logic        fatal_report_en;
    logic        ur_report_en;
    logic        sec_bus_reset;       // Bridge Control
    logic        link_disable;        // Link Control
    logic        ari_fwd_en;
  } tdy_bridge_cfg_t;

  // ROOT-PORT INTERRUPT AND POWER STATE EXCHANGED BETWEEN tdy_cfg AND tdy_msg
  typedef struct packed {
    logic        msi_enable;        // MSI capability
    logic        msi_mask;
    logic [63:0] msi_addr;
    logic [15:0] msi_data;
    logic        intx_disable;      // Command: Interrupt Disable
    logic        pme_int_en;        // Root Control: PME Interrupt Enable
    logic        hp_event;          // enabled hot-plug status bit set
    logic [9:0]  slot_power;        // Slot Capabilities {scale, value}
    logic        slot_power_wr;     // pulse, Slot Capabilities written
    logic        pme_status_clear;  // pulse, PME Status written with 1
  } tdy_cfg_msg_t;

  typedef struct packed {
    logic [31:0] root_status;  // {14'd0, PME Pending, PME Status, PME Requester ID}
    logic        msi_pending;  // MSI capability Pending Bits
    logic        intx_status;  // Status: Interrupt Status of the port's own INTx
  } tdy_msg_cfg_t;

  // PM_CTL fields held by tdy_msg, read through tdy_regs
  typedef struct packed {
    logic to_timeout;
    logic turn_off_busy;
    logic to_ack;
  } tdy_msg_sts_t;

  // ERROR EVENTS
  // Bit positions follow the AER status registers.
  // verilator lint_off UNUSEDPARAM
  // The whole AER map is listed, including bits that no unit raises yet.
  localparam int unsigned COR_RECEIVER = 0;
  localparam int unsigned COR_BAD_TLP = 6;
  localparam int unsigned COR_BAD_DLLP = 7;
  localparam int unsigned COR_REPLAY_ROLLOVER = 8;
  localparam int unsigned COR_REPLAY_TIMEOUT = 12;
  localparam int unsigned COR_ADVISORY_NF = 13;
  localparam int unsigned COR_HDR_LOG_OVERFLOW = 15;

  localparam int unsigned UNC_DL_PROTOCOL = 4;
  localparam int unsigned UNC_SURPRISE_DOWN = 5;
  localparam int unsigned UNC_POISONED = 12;
  localparam int unsigned UNC_FC_PROTOCOL = 13;
  localparam int unsigned UNC_CPL_TIMEOUT = 14;
  localparam int unsigned UNC_CA = 15;
  localparam int unsigned UNC_UNEXPECTED_CPL = 16;
  localparam int unsigned UNC_RX_OVERFLOW = 17;
  localparam int unsigned UNC_MALFORMED = 18;
  localparam int unsigned UNC_ECRC = 19;
  localparam int unsigned UNC_UR = 20;
  localparam int unsigned UNC_ACS = 21;
  localparam int unsigned UNC_TX_STALL = 22;  // Uncorrectable Internal Error position
  // verilator lint_on UNUSEDPARAM

  // Events of one unit in one cycle. hdr_valid marks a TLP header that the
  // first uncorrectable error logs.
  typedef struct packed {
    logic [15:0]  cor;
    logic [31:0]  unc;
    logic         advisory;   // the unc bits are reported as Advisory Non-Fatal
    logic         hdr_valid;
    tdy_tlp_hdr_t hdr;
  } tdy_err_evt_t;

  // ERR_COR, ERR_NONFATAL or ERR_FATAL received from below
  typedef enum logic [1:0] {
    SEV_NONE = 2'd0,
    SEV_COR = 2'd1,
    SEV_NONFATAL = 2'd2,
    SEV_FATAL = 2'd3
  } tdy_severity_e;

  typedef struct packed {
    tdy_severity_e severity;
    logic [15:0]   source_id;
  } tdy_err_msg_t;

  // OUTBOUND RESPONSES
  typedef enum logic [2:0] {
    RSP_OK = 3'd0,
    RSP_UR = 3'd1,  // mapped by the UR response mode
    RSP_CA = 3'd2,
    RSP_TIMEOUT = 3'd3,
    RSP_POISONED = 3'd4,
    RSP_MALFORMED = 3'd5,
    RSP_CONTAINED = 3'd6,
    RSP_CRS_VISIBLE = 3'd7  // read returns 0001h in the Vendor ID
  } tdy_rsp_status_e;

  // CONTROL REGISTERS
  typedef enum logic [1:0] {
    WIN_OFF = 2'd0,
    WIN_MEM = 2'd1,
    WIN_IO  = 2'd2,
    WIN_CFG = 2'd3
  } tdy_win_type_e;

  localparam int unsigned NUM_OUT_WINDOWS = 8;
  localparam int unsigned NUM_IN_WINDOWS = 4;

  typedef struct packed {
    tdy_win_type_e win_type;
    logic [5:0]    size_log2;    // 12 to 63
    logic [63:0]   base;
    logic [63:0]   translation;
  } tdy_out_window_t;

  typedef struct packed {
    logic        enable;
    logic [5:0]  size_log2;
    logic [63:0] base;
    logic [63:0] translation;
  } tdy_in_window_t;

  // Window match on an address: the hit, and the bits 63:12 below SIZE_LOG2
  typedef struct packed {
    logic                   hit;
    logic [AXI_ADDR_W-13:0] offset;
  } tdy_win_match_t;

  function automatic tdy_win_match_t tdy_win_match(input logic [AXI_ADDR_W-1:0] addr,
                                                   input logic [AXI_ADDR_W-1:0] base,
                                                   input logic [5:0] size_log2);
    tdy_win_match_t match;
    logic [AXI_ADDR_W-1:0] below;  // bits below SIZE_LOG2
    for (int b = 0; b < AXI_ADDR_W; b++) begin
      below[b] = (7'(b) < {1'b0, size_log2});
    end
    match.hit = (((addr ^ base) & ~below) == '0);
    match.offset = (AXI_ADDR_W - 12)'((addr & below) >> 12);
    return match;
  endfunction

  // REQUESTER BUS BELOW A PORT
  // Completions travel to the port whose secondary to subordinate range holds
  // the requester bus. The root bus is never below a port, so a bridge whose
  // bus numbers are still 0 claims nothing.
  function automatic logic tdy_bus_below(input logic [7:0] bus, input logic [7:0] root_bus,
                                         input logic [7:0] sec_bus, input logic [7:0] sub_bus);
    return (bus != root_bus) && (bus >= sec_bus) && (bus <= sub_bus);
  endfunction

  // BYTE ENABLES OF A MEMORY READ
  // Bytes left out before the first and after the last enabled byte, and the
  // zero-length read (Length 1 with First BE 0000b)
  typedef struct packed {
    logic [1:0] head_skip;
    logic [1:0] tail_skip;
    logic       zero;
  } tdy_be_skip_t;

  function automatic tdy_be_skip_t tdy_be_skip(
      input logic [LEN_W-1:0] length, input logic [3:0] first_be, input logic [3:0] last_be);
    tdy_be_skip_t skip;
    logic [3:0] tail_be;
    tail_be = (length == LEN_W'(1)) ? first_be : last_be;
    casez (first_be)
      4'b???1: skip.head_skip = 2'd0;
      4'b??10: skip.head_skip = 2'd1;
      4'b?100: skip.head_skip = 2'd2;
      default: skip.head_skip = 2'd3;
    endcase
    casez (tail_be)
      4'b1???: skip.tail_skip = 2'd0;
      4'b01??: skip.tail_skip = 2'd1;
      4'b001?: skip.tail_skip = 2'd2;
      default: skip.tail_skip = 2'd3;
    endcase
    skip.zero = (length == LEN_W'(1)) && (first_be == 4'b0000);
    return skip;
  endfunction

  typedef struct packed {
    tdy_out_window_t [NUM_OUT_WINDOWS-1:0] out_win;
    tdy_in_window_t [NUM_IN_WINDOWS-1:0]   in_win;
    logic [7:0]                            root_bus;
    logic [7:0]                            ecam_bus_last;
    logic                                  msi_enable;
    logic [63:0]                           msi_base;
    logic [5:0]                            msi_size_log2;
    logic                                  ur_cfg_slverr;  // 0: OKAY with all ones
    logic                                  ur_mem_slverr;  // 1: SLVERR
    logic [1:0]                            max_burst;      // 64 << max_burst bytes
    logic                                  strict_order;
    logic [MAX_PORTS-1:0]                  ras_irq_en;
  } tdy_glb_ctl_t;

  typedef struct packed {
    logic [31:0] unc_mask;
    logic [31:0] unc_severity;  // 1: fatal
    logic [15:0] cor_mask;
    logic [2:0] root_err_cmd;  // {fatal, nonfatal, cor} reporting enables
    logic ecrc_gen_en;
    logic [1:0] dpc_trigger_en;  // 0 off, 1 fatal, 2 non-fatal and fatal
    logic dpc_cpl_ca;  // synthesized completion status CA, else UR
    logic dpc_int_en;
    logic [6:0] acs_ctl;  // {egress, direct, upstream, cpl redir, req redir, blocking, source}
    logic [MAX_PORTS-1:0] acs_egress;
    logic cto_disable;
    logic [TIMER_US_W-1:0] cto_us;
    logic [15:0] crs_interval_us;
    logic [TIMER_US_W-1:0] crs_limit_us;
    logic [TIMER_US_W-1:0] tx_stall_us;
    logic [15:0] replay_timer_cycles;
    logic [15:0] acknak_timer_cycles;
    logic [15:0] updatefc_timer_cycles;
    logic [TIMER_US_W-1:0] pme_to_us;  // PME_TO_Ack wait limit
  } tdy_port_ctl_t;

  // Write of software to a status register held by a unit
  typedef struct packed {
    logic        valid;
    logic [9:0]  offset;  // byte offset inside the port bank, DW aligned
    logic [31:0] data;
  } tdy_reg_wr_t;

  // OUTBOUND NON-POSTED REQUESTS
  // Request handed by tdy_axi_out to the port's tdy_tag, which fills in the
  // tag, keeps what a retry needs and sends the TLP to the NP queue as one line.
  typedef struct packed {
    logic [TRACK_W-1:0] track;     // tracker entry answered on completion
    logic               is_cfg;    // configuration request, CRS rules apply
    logic               vid_read;  // configuration read covering the Vendor ID
    logic [6:0]         lines;     // completion-buffer lines to reserve (1 to 64), 0 for writes
    logic [5:0]         lane;      // byte lane of the first requested byte
    tdy_tlp_hdr_t       hdr;       // tag left zero
    logic [31:0]        data;      // write data DW, zero for reads
  } tdy_np_req_t;

  // Final answer for one non-posted request
  typedef struct packed {
    logic [TRACK_W-1:0] track;
    tdy_rsp_status_e    status;
    logic [5:0]         line_base;  // first completion-buffer line of the data
    logic [6:0]         lines;
  } tdy_np_rsp_t;

  // Access of tdy_axi_out to a root port's own configuration header
  typedef struct packed {
    logic        write;
    logic [9:0]  dw_addr;  // register number, DW index into 4 KB
    logic [3:0]  be;
    logic [31:0] wdata;
  } tdy_lcfg_req_t;

  // Error registers held by tdy_err, read through tdy_regs
  typedef struct packed {
    logic [15:0] cor_status;
    logic [31:0] unc_status;
    logic [4:0] first_err_ptr;
    tdy_tlp_hdr_t hdr_log;
    logic [6:0]   root_status;  // {fatal rcvd, nonfatal rcvd, first unc fatal, multi unc, unc rcvd, multi cor, cor rcvd}
    logic [15:0] cor_source_id;
    logic [15:0] unc_source_id;
  } tdy_err_sts_t;

  // CONTAINMENT
  typedef enum logic [2:0] {
    DPC_UNC_ERROR = 3'd0,
    DPC_ERR_NONFATAL = 3'd1,
    DPC_ERR_FATAL = 3'd2,
    DPC_SURPRISE_DOWN = 3'd3,
    DPC_TX_STALL = 3'd4,
    DPC_SOFTWARE = 3'd5
  } tdy_dpc_reason_e;

  // DPC_STATUS held by tdy_dpc, read through tdy_regs
  typedef struct packed {
    logic            busy;
    tdy_dpc_reason_e reason;
    logic            trigger_status;
  } tdy_dpc_sts_t;

  // RECEIVE BUFFER REGIONS
  // A TLP with k data credits fills ceil((7 + 4k) / 16) lines: token, four
  // header DWs, digest and LCRC. A second line costs three credits and each
  // further line four, so the worst case gives every header its second line
  // first.
  function automatic int unsigned tdy_rx_worst_lines(
      input int unsigned hdr, input int unsigned data, input int unsigned max_credits);
    int unsigned largest;
    int unsigned second;
    int unsigned extra;
    largest = (7 + 4 * max_credits + 15) / 16;
    second  = 0;
    extra   = 0;
    if (largest >= 2) begin
      second = (data / 3 < hdr) ? data / 3 : hdr;
    end
    if (largest > 2) begin
      extra = (data - 3 * second) / 4;
      if (extra > second * (largest - 2)) begin
        extra = second * (largest - 2);
      end
    end
    return hdr + second + extra;
  endfunction

  // COMPLETIONS
  // verilator lint_off UNUSEDSIGNAL
  // Each rule reads a few fields and takes the whole header for clarity at the call.
  function automatic logic [BCNT_W:0] tdy_cpl_remaining(input tdy_tlp_hdr_t hdr);
    tdy_cpl_dw1_t dw1;
    dw1 = hdr.dw1;
    return (dw1.byte_count == '0) ? (BCNT_W + 1)'(1 << BCNT_W) : {1'b0, dw1.byte_count};
  endfunction

  // Length 0 stands for 1024 DWs
  function automatic logic [BCNT_W:0] tdy_cpl_carried(input tdy_tlp_hdr_t hdr);
    tdy_cpl_dw2_t dw2;
    dw2 = hdr.dw2;
    return ((hdr.dw0.length == '0) ? (BCNT_W + 1)'(1 << BCNT_W)
                                   : (BCNT_W + 1)'({hdr.dw0.length, 2'b00}))
        - (BCNT_W + 1)'(dw2.lower_addr[1:0]);
  endfunction

  // A completion ends its read when it reports an error, carries no data or
  // holds every byte still owed.
  function automatic logic tdy_cpl_ends(input tdy_tlp_hdr_t hdr);
    tdy_cpl_dw1_t dw1;
    logic         holds_rest;
    dw1 = hdr.dw1;
    holds_rest = tdy_cpl_remaining(hdr) <= tdy_cpl_carried(hdr);
    return (dw1.status != CPL_SC) || !tdy_fmt_has_data(hdr.dw0.fmt) || holds_rest;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
