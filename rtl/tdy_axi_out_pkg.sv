// Types shared by the submodules of the outbound AXI subordinate.
package tdy_axi_out_pkg;

  import tdy_pkg::*;

  // SIZES
  localparam int unsigned NPW_SLOTS = 16;  // non-posted write slots, top of the track space
  localparam int unsigned NPW_SLOT_W = $clog2(NPW_SLOTS);
  localparam int unsigned NPW_DEPTH = 4;  // per-port non-posted write queue
  localparam int unsigned NPW_PORT_SLOTS = 4;  // slots one port may hold
  localparam int unsigned B_SLOTS = 32;
  localparam int unsigned B_SLOT_W = $clog2(B_SLOTS);
  localparam int unsigned PAGE_W = 12;  // bits below the 4 KB page
  localparam int unsigned BEATS_W = 9;  // beats of one split, up to 256
  localparam int unsigned REFUSALS = 256;  // refused reads held outside the tracker
  localparam int unsigned REFUSAL_W = $clog2(REFUSALS);
  localparam int unsigned WPACK_BEATS = 16;  // beat buffer of the posted write packer
  localparam int unsigned WPACK_LINES = 8;  // lines of a 512-byte TLP
  localparam int unsigned WPACK_LINES_W = $clog2(WPACK_LINES + 1);
  localparam int unsigned WPACK_SPAN_W = $clog2(WPACK_LINES + 2);  // beats one TLP touches

  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // What a decoded request becomes
  typedef enum logic [2:0] {
    KIND_MEM = 3'd0,
    KIND_IO = 3'd1,
    KIND_CFG0 = 3'd2,
    KIND_CFG1 = 3'd3,
    KIND_LOCAL = 3'd4,
    KIND_ANSWER = 3'd5  // answered at once, no TLP
  } tdy_out_kind_e;

  // Decoded AR or AW
  typedef struct packed {
    tdy_out_kind_e         kind;
    logic [PORT_W-1:0]     port;
    logic                  cfg_class;  // UR follows ur_cfg_slverr
    logic [1:0]            resp;       // immediate answer
    logic                  ones;       // immediate read answer with all-ones data
    logic [AXI_ADDR_W-1:0] addr;       // translated, [11:0] as on AXI
    logic [7:0]            len;
    logic [2:0]            size;
  } tdy_out_cmd_t;

  // R-side description of one tracker entry
  typedef struct packed {
    logic [PORT_W-1:0]  port;
    tdy_out_kind_e      kind;
    logic               cfg_class;
    logic [1:0]         resp;
    logic               ones;
    logic [PAGE_W-1:0]  addr;       // first beat address
    logic [2:0]         size;
    logic [BEATS_W-1:0] beats;
    logic               last;       // last split of the burst
    logic               tlp;        // entry counts in its port's share
  } tdy_out_rinfo_t;

  // Posted write TLP cut by the packer's scan stage
  typedef struct packed {
    logic                         marker;    // last beat of a burst without a TLP
    logic                         bdone;     // last TLP of the burst
    logic [PORT_W-1:0]            port;
    logic [B_SLOT_W-1:0]          slot;
    logic [AXI_ADDR_W-PAGE_W-1:0] addr_hi;
    logic [PAGE_W-3:0]            first;     // first DW in the page
    logic [LEN_W-1:0]             length;
    logic [3:0]                   first_be;
    logic [3:0]                   last_be;
    logic [WPACK_SPAN_W-1:0]      span;
    logic                         shared;    // the next TLP starts in the last beat
    logic [WPACK_LINES_W-1:0]     lines;
  } tdy_out_wdesc_t;

  // Completion of one write response slot
  typedef struct packed {
    logic                valid;
    logic [B_SLOT_W-1:0] slot;
    logic [1:0]          resp;
  } tdy_out_bdone_t;

  // Map a non-posted status to an AXI response
  function automatic logic [1:0] tdy_out_map_resp(input tdy_rsp_status_e status,
                                                  input logic ur_slverr);
    logic [1:0] resp;
    case (status)
      RSP_OK: resp = AXI_OKAY;
      RSP_UR: resp = ur_slverr ? AXI_SLVERR : AXI_OKAY;
      RSP_CRS_VISIBLE: resp = AXI_OKAY;
      default: resp = AXI_SLVERR;
    endcase
    return resp;
  endfunction

  // Byte mask of [lo, hi) inside a 64-byte line, hi up to 64
  function automatic logic [LINE_BYTES-1:0] tdy_out_lane_mask(input logic [6:0] lo,
                                                              input logic [6:0] hi);
    logic [LINE_BYTES-1:0] mask;
    for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      mask[i] = (7'(i) >= lo) && (7'(i) < hi);
    end
    return mask;
  endfunction

  // Requester ID of a root port
  function automatic logic [15:0] tdy_out_rid(input logic [7:0] root_bus,
                                              input logic [PORT_W-1:0] port);
    return {root_bus, 5'(port), 3'd0};
  endfunction

  // Request header. Memory requests use 3DW below 4 GB, I/O and
  // configuration requests are always 3DW with one DW. Address bits [1:0]
  // are carried by the byte enables.
  // verilator lint_off UNUSEDSIGNAL
  function automatic tdy_tlp_hdr_t tdy_out_req_hdr(
      input tdy_out_kind_e kind, input logic [AXI_ADDR_W-1:0] addr, input logic [LEN_W-1:0] length,
      input logic [3:0] first_be, input logic [3:0] last_be, input logic [15:0] requester_id,
      input logic with_data);
    tdy_tlp_hdr_t hdr;
    tdy_req_dw1_t dw1;
    tdy_cfg_dw2_t cfg;
    logic         four_dw;

    four_dw = (kind == KIND_MEM) && (addr[AXI_ADDR_W-1:32] != '0);
    hdr = '0;
    hdr.dw0.fmt = {1'b0, with_data, four_dw};
    hdr.dw0.length = length;
    dw1 = '0;
    dw1.requester_id = requester_id;
    dw1.first_be = first_be;
    dw1.last_be = last_be;
    hdr.dw1 = dw1;

    cfg = '0;
    cfg.bus = addr[27:20];
    cfg.dev = addr[19:15];
    cfg.func = addr[14:12];
    cfg.ext_reg = addr[11:8];
    cfg.reg_num = addr[7:2];

    case (kind)
      KIND_MEM: begin
        hdr.dw0.typ = TYPE_MEM;
        if (four_dw) begin
          hdr.dw2 = addr[AXI_ADDR_W-1:32];
          hdr.dw3 = {addr[31:2], 2'b00};
        end else begin
          hdr.dw2 = {addr[31:2], 2'b00};
        end
      end
      KIND_IO: begin
        hdr.dw0.typ = TYPE_IO;
        hdr.dw2 = {addr[31:2], 2'b00};
      end
      KIND_CFG0: begin
        hdr.dw0.typ = TYPE_CFG0;
        hdr.dw2 = cfg;
      end
      default: begin
        hdr.dw0.typ = TYPE_CFG1;
        hdr.dw2 = cfg;
      end
    endcase
    return hdr;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
