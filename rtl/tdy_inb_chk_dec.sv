// Header decode and header-only checks of the receive check stage.
module tdy_inb_chk_dec
  import tdy_pkg::*;
#(
    parameter int unsigned DW_CNT_W  = 12,
    parameter int unsigned STP_LEN_W = 11,
    parameter int unsigned LINES_W   = 8
) (
    input tdy_tlp_hdr_t                 i_hdr,
    input logic         [STP_LEN_W-1:0] i_stp_len,
    input logic         [          2:0] i_mps,
    input logic         [          2:0] i_mrrs,
    input logic                         i_bus_master_en,
    input logic         [          7:0] i_sec_bus,
    input logic         [          7:0] i_sub_bus,
    input logic                         i_source_valid_en,

    output logic          [        63:0] o_addr,
    output logic          [DW_CNT_W-1:0] o_exp_dws,
    output logic          [ LINES_W-1:0] o_lines,       // from the STP length
    output tdy_fc_type_e                 o_fc_type,
    output logic                         o_malformed,
    output logic                         o_type_ur,     // request type the port does not serve
    output logic                         o_at_bad,
    output logic                         o_bme_ur,
    output logic                         o_src_bad,
    output logic                         o_is_wr,
    output logic                         o_is_msg,
    output logic                         o_is_cpl,
    output tdy_route_e                   o_msg_route,
    output tdy_severity_e                o_err_msg_sev
);

  // verilator lint_off UNUSEDSIGNAL
  // Attribute, TH and tag bits do not take part in any check.
  tdy_hdr_dw0_t dw0;
  tdy_req_dw1_t req_dw1;
  // verilator lint_on UNUSEDSIGNAL
  logic [7:0] msg_code;
  logic [2:0] msg_routing;
  logic has_data;
  logic is_4dw;
  logic is_mem_rd;
  logic is_mem_rdlk;
  logic is_io;
  logic is_cfg;
  logic is_atomic;
  logic is_mem_req;
  logic fmt_type_ok;
  logic [LEN_W:0] len_dws;  // Length with 0 read as 1024
  logic [LEN_W:0] mps_dws;
  logic mps_bad;
  logic [LEN_W:0] mrrs_dws;
  logic mrrs_bad;
  logic cross_4k;
  logic first_contig;
  logic last_contig;
  logic be_bad;
  logic single_dw_bad;
  logic msg_known;
  logic msg_route_bad;
  logic msg_data_bad;

  assign dw0 = i_hdr.dw0;
  assign req_dw1 = i_hdr.dw1;
  assign msg_code = i_hdr.dw1[7:0];
  assign msg_routing = dw0.typ[2:0];
  assign has_data = tdy_fmt_has_data(dw0.fmt);
  assign is_4dw = tdy_fmt_is_4dw(dw0.fmt);
  assign len_dws = (dw0.length == '0) ? (LEN_W + 1)'(1024) : {1'b0, dw0.length};

  // Fmt and Type
  assign is_mem_rd = (dw0.fmt[2:1] == 2'b00) && (dw0.typ == TYPE_MEM);
  assign is_mem_rdlk = (dw0.fmt[2:1] == 2'b00) && (dw0.typ == TYPE_MEM_LOCKED);
  assign o_is_wr = (dw0.fmt[2:1] == 2'b01) && (dw0.typ == TYPE_MEM);
  assign is_io = (dw0.fmt == FMT_3DW || dw0.fmt == FMT_3DW_DATA) && (dw0.typ == TYPE_IO);
  assign is_cfg = (dw0.fmt == FMT_3DW || dw0.fmt == FMT_3DW_DATA)
      && (dw0.typ == TYPE_CFG0 || dw0.typ == TYPE_CFG1);
  assign o_is_msg = (dw0.fmt == FMT_4DW || dw0.fmt == FMT_4DW_DATA) && (dw0.typ[4:3] == 2'b10);
  assign o_is_cpl = (dw0.fmt == FMT_3DW || dw0.fmt == FMT_3DW_DATA)
      && (dw0.typ == TYPE_CPL || dw0.typ == TYPE_CPL_LOCKED);
  assign is_atomic = (dw0.fmt[2:1] == 2'b01)
      && (dw0.typ == TYPE_FETCH_ADD || dw0.typ == TYPE_SWAP || dw0.typ == TYPE_CAS);
  assign is_mem_req = is_mem_rd || is_mem_rdlk || o_is_wr;
  assign fmt_type_ok = is_mem_req || is_io || is_cfg || o_is_msg || o_is_cpl || is_atomic;

  always_comb begin
    if (o_is_cpl) begin
      o_fc_type = FC_CPL;
    end else if (is_mem_rd || is_mem_rdlk || is_io || is_cfg || is_atomic) begin
      o_fc_type = FC_NP;
    end else begin
      o_fc_type = FC_P;
    end
  end

  assign o_addr = is_4dw ? {i_hdr.dw2, i_hdr.dw3[31:2], 2'b00} : {32'h0, i_hdr.dw2[31:2], 2'b00};

  // Length and payload
  assign o_exp_dws = DW_CNT_W'(2) + (is_4dw ? DW_CNT_W'(4) : DW_CNT_W'(3))
      + (has_data ? DW_CNT_W'(len_dws) : '0) + DW_CNT_W'(dw0.td);
  assign o_lines = LINES_W'(({1'b0, i_stp_len} + (STP_LEN_W + 1)'(LINE_DWORDS - 1)) >> $clog2(
      LINE_DWORDS
  ));

  always_comb begin
    case (i_mps)
      3'd0: mps_dws = (LEN_W + 1)'(32);
      3'd1: mps_dws = (LEN_W + 1)'(64);
      3'd2: mps_dws = (LEN_W + 1)'(128);
      3'd3: mps_dws = (LEN_W + 1)'(256);
      3'd4: mps_dws = (LEN_W + 1)'(512);
      default: mps_dws = (LEN_W + 1)'(1024);
    endcase
  end

  always_comb begin
    case (i_mrrs)
      3'd0: mrrs_dws = (LEN_W + 1)'(32);
      3'd1: mrrs_dws = (LEN_W + 1)'(64);
      3'd2: mrrs_dws = (LEN_W + 1)'(128);
      3'd3: mrrs_dws = (LEN_W + 1)'(256);
      3'd4: mrrs_dws = (LEN_W + 1)'(512);
      default: mrrs_dws = (LEN_W + 1)'(1024);
    endcase
  end

  assign mps_bad = has_data && (len_dws > mps_dws);
  assign mrrs_bad = (is_mem_rd || is_mem_rdlk) && (len_dws > mrrs_dws);
  assign cross_4k = is_mem_req && (({2'b00, o_addr[11:2]} + {1'b0, len_dws}) > 12'd1024);

  // Byte enables
  assign first_contig = req_dw1.first_be inside {4'b1111, 4'b1110, 4'b1100, 4'b1000};
  assign last_contig = req_dw1.last_be inside {4'b1111, 4'b0111, 4'b0011, 4'b0001};

  always_comb begin
    be_bad = 1'b0;
    if (is_mem_req) begin
      if (len_dws == (LEN_W + 1)'(1)) begin
        be_bad = (req_dw1.last_be != 4'b0000);
      end else begin
        be_bad = (req_dw1.first_be == 4'b0000) || (req_dw1.last_be == 4'b0000);
        if (len_dws > (LEN_W + 1)'(2) || o_addr[2]) begin
          be_bad = be_bad || !first_contig || !last_contig;
        end
      end
    end
  end

  assign single_dw_bad = (is_io || is_cfg)
      && (len_dws != (LEN_W + 1)'(1) || req_dw1.last_be != 4'b0000);

  // Messages
  always_comb begin
    msg_known = 1'b1;
    msg_route_bad = msg_routing[2:1] == 2'b11;
    msg_data_bad = has_data;
    o_msg_route = ROUTE_LOCAL_MSG;
    o_err_msg_sev = SEV_NONE;
    case (msg_code)
      MSG_ASSERT_INTA, MSG_ASSERT_INTB, MSG_ASSERT_INTC, MSG_ASSERT_INTD,
      MSG_DEASSERT_INTA, MSG_DEASSERT_INTB, MSG_DEASSERT_INTC, MSG_DEASSERT_INTD,
      MSG_PM_AS_NAK: begin
        msg_route_bad = msg_routing != 3'b100;
      end
      MSG_PM_PME: begin
        msg_route_bad = msg_routing != 3'b000;
      end
      MSG_PME_TO_ACK: begin
        msg_route_bad = msg_routing != 3'b101;
      end
      MSG_PME_TURN_OFF, MSG_UNLOCK: begin
        msg_route_bad = msg_routing != 3'b011;
      end
      MSG_ERR_COR, MSG_ERR_NONFATAL, MSG_ERR_FATAL: begin
        msg_route_bad = msg_routing != 3'b000;
        // Only a message has a code in this byte. A completion has its Byte
        // Count there and a request its byte enables.
        if (o_is_msg) begin
          o_err_msg_sev = (msg_code == MSG_ERR_COR) ? SEV_COR
                       : (msg_code == MSG_ERR_NONFATAL) ? SEV_NONFATAL : SEV_FATAL;
        end
      end
      MSG_SET_SPL: begin
        msg_route_bad = msg_routing != 3'b100;
        msg_data_bad  = !has_data || len_dws != (LEN_W + 1)'(1);
      end
      MSG_VENDOR_0: begin
        msg_data_bad = 1'b0;
        o_msg_route  = ROUTE_UR;
      end
      MSG_VENDOR_1: begin
        msg_data_bad = 1'b0;
        o_msg_route  = ROUTE_DROP;
      end
      default: begin
        msg_known    = 1'b0;
        msg_data_bad = 1'b0;
        o_msg_route   = ROUTE_DROP;
      end
    endcase
  end

  assign o_malformed = !fmt_type_ok || (dw0.tc != 3'd0) || mps_bad || mrrs_bad || cross_4k || be_bad
      || single_dw_bad || (o_is_msg && (msg_route_bad || (msg_known && msg_data_bad)));

  // Requests the port does not serve
  assign o_type_ur = is_mem_rdlk || is_io || is_cfg || is_atomic;
  assign o_at_bad = is_mem_req && (dw0.at != 2'b00);
  assign o_bme_ur = (is_mem_rd || o_is_wr) && !i_bus_master_en;
  assign o_src_bad = i_source_valid_en && !o_is_cpl
      && (req_dw1.requester_id[15:8] < i_sec_bus
          || req_dw1.requester_id[15:8] > i_sub_bus);

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    a_one_class : assert ($onehot0({is_mem_req, is_io, is_cfg, o_is_msg, o_is_cpl, is_atomic}));
  end
`endif

endmodule
