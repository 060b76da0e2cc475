// Receive path testbench: tdy_inb_chk, tdy_rxq and tdy_ord_rx against a TLP model.
module tb_rx;
  import tdy_pkg::*;

  // FIGURES OF THE SPECIFICATION
  localparam int P_REGION_LINES = 111;
  localparam int P_HDR_CREDITS = 22;
  localparam int P_DATA_CREDITS = 336;
  localparam int NP_HDR_CREDITS = 12;
  localparam int NP_DATA_CREDITS = 12;
  localparam logic [31:0] SEVERITY = 32'h0046_2030;
  localparam int MPS_BYTES = 256;
  localparam int MRRS_BYTES = 1024;
  localparam int DRAIN_LIMIT = 20000;

  // ADDRESS MAP
  localparam logic [63:0] HOST64_BASE = 64'h0000_0010_0000_0000;  // inbound window 0, 64 GB
  localparam logic [63:0] HOST32_BASE = 64'h0000_0000_0000_0000;  // inbound window 1, 2 GB
  localparam logic [63:0] MSI_BASE = 64'h0000_0000_FEE0_0000;  // 1 MB
  localparam logic [31:0] OWN_MEM_BASE = 32'h8000_0000;
  localparam logic [31:0] OWN_MEM_LIMIT = 32'h80FF_FFFF;
  localparam logic [31:0] PEER_MEM_BASE = 32'h9000_0000;  // port 1
  localparam logic [31:0] PEER_MEM_LIMIT = 32'h90FF_FFFF;
  localparam logic [31:0] PEER2_MEM_BASE = 32'hA000_0000;  // port 2
  localparam logic [31:0] PEER2_MEM_LIMIT = 32'hA0FF_FFFF;
  localparam logic [7:0] OWN_SEC_BUS = 8'd1;
  localparam logic [7:0] OWN_SUB_BUS = 8'd1;
  localparam logic [7:0] PEER_SEC_BUS = 8'd2;  // port 1
  localparam logic [7:0] PEER_SUB_BUS = 8'd3;
  localparam logic [7:0] PEER2_BUS = 8'd4;  // port 2

  // ACS_CTL BITS
  localparam int ACS_SOURCE = 0;
  localparam int ACS_BLOCKING = 1;
  localparam int ACS_EGRESS = 6;

  typedef enum int {
    T_HOST_WR,
    T_MSG,
    T_PEER_P,
    T_HOST_RD,
    T_PEER_NP,
    T_UR,
    T_CPL,
    T_NONE
  } target_e;
  localparam int NUM_TARGETS = 7;

  // TLP AND ITS EXPECTED OUTCOME
  class Tlp;
    int id;
    bit [2:0] fmt;
    bit [4:0] typ;
    bit [2:0] tc;
    bit td;
    bit ep;
    bit ro;
    bit ido;
    bit [1:0] at;
    bit [9:0] len;
    bit [15:0] rid;
    bit [7:0] tag;
    bit [3:0] fbe;
    bit [3:0] lbe;
    bit [63:0] addr;
    bit [7:0] code;
    bit [15:0] cid;
    bit [11:0] byte_count;
    int len_adjust;
    bit stp_bad;
    bit ecrc_bad;
    bit ok;
    bit exp_ovf;
    bit optional;  // committed before a link loss, may be erased
    byte unsigned bytes[$];  // token to LCRC
    byte unsigned padded[$];  // beats as driven
    int total_dws;
    int stp_len;
    logic [31:0] hdr_dw[4];
    // model results
    int fc;
    tdy_route_e route;
    bit poisoned;
    int err_bit;
    bit drop;
    bit commit;
    bit trigger;
    tdy_severity_e msg_sev;
    target_e target;
    int arrival;
    int lines;
    int credits;
    longint sop_cycle;  // first cycle its start line is valid at the output
    longint eop_cycle;  // same for its end line

    function new();
      ok = 1'b1;
      err_bit = -1;
      target = T_NONE;
      sop_cycle = -1;
      eop_cycle = -1;
      msg_sev = SEV_NONE;
    endfunction
  endclass

  // CLOCK, RESET, STIMULUS SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dl_up = 1'b0;
  logic rx_valid = 1'b0;
  tdy_rx_beat_t rx = '0;
  tdy_glb_ctl_t glb_ctl;
  tdy_port_ctl_t port_ctl;
  tdy_bridge_cfg_t [MAX_PORTS-1:0] bridge;
  logic fence_release = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic chk_beat_valid;
  tdy_rx_beat_t chk_beat;
  tdy_rx_desc_t chk_desc;
  logic chk_commit;
  logic ovf_trigger_en;
  logic ovf_fence;
  logic fence;
  logic dpc_trigger;
  tdy_dpc_reason_e dpc_reason;
  tdy_err_evt_t chk_err;
  logic err_msg_valid;
  tdy_err_msg_t err_msg;
  tdy_fc_return_t fc_return;
  tdy_err_evt_t rxq_err;
  logic p_valid, np_valid, cpl_valid;
  logic p_ready, np_ready, cpl_ready;
  tdy_rx_line_t p_line, np_line, cpl_line;
  logic [7:0] np_stamp, cpl_stamp;
  logic [7:0] retire_seq;
  logic [7:0] issue_seq;
  logic np_retired, np_issued, cpl_retired, cpl_issued;
  logic [7:0] host_wr_seq, msg_seq, peer_p_seq;
  logic out_valid[NUM_TARGETS];
  logic out_ready[NUM_TARGETS];
  tdy_rx_line_t out_line[NUM_TARGETS];

  tdy_inb_chk #(
      .NUM_PORTS(MAX_PORTS),
      .PORT     (0),
      .P2P_EN   (1'b1),
      .ECRC_EN  (1'b1)
  ) u_chk (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dl_up         (dl_up),
      .i_rx_valid      (rx_valid),
      .i_rx            (rx),
      .o_beat_valid    (chk_beat_valid),
      .o_beat          (chk_beat),
      .o_desc          (chk_desc),
      .o_commit        (chk_commit),
      .o_ovf_trigger_en(ovf_trigger_en),
      .i_ovf_fence     (ovf_fence),
      .i_glb_ctl       (glb_ctl),
      .i_port_ctl      (port_ctl),
      .i_bridge        (bridge),
      .i_port_up       (4'hF),
      .i_fence_close   (1'b0),
      .i_fence_release (fence_release),
      .o_fence         (fence),
      .o_dpc_trigger   (dpc_trigger),
      .o_dpc_reason    (dpc_reason),
      .o_err_evt       (chk_err),
      .o_err_msg_valid (err_msg_valid),
      .o_err_msg       (err_msg)
  );

  tdy_rxq u_rxq (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dl_up         (dl_up),
      .i_beat_valid    (chk_beat_valid),
      .i_beat          (chk_beat),
      .i_desc          (chk_desc),
      .i_commit        (chk_commit),
      .i_ovf_trigger_en(ovf_trigger_en),
      .o_ovf_fence     (ovf_fence),
      .o_fc_return     (fc_return),
      .o_p_valid       (p_valid),
      .o_p             (p_line),
      .i_p_ready       (p_ready),
      .o_np_valid      (np_valid),
      .o_np            (np_line),
      .o_np_stamp      (np_stamp),
      .o_np_retired    (np_retired),
      .o_np_issued     (np_issued),
      .i_np_ready      (np_ready),
      .o_cpl_valid     (cpl_valid),
      .o_cpl           (cpl_line),
      .o_cpl_stamp     (cpl_stamp),
      .o_cpl_retired   (cpl_retired),
      .o_cpl_issued    (cpl_issued),
      .i_cpl_ready     (cpl_ready),
      .i_retire_seq    (retire_seq),
      .i_issue_seq     (issue_seq),
      .o_err_evt       (rxq_err)
  );

  tdy_ord_rx u_ord (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dl_up         (dl_up),
      .i_p_valid       (p_valid),
      .i_p             (p_line),
      .o_p_ready       (p_ready),
      .i_np_valid      (np_valid),
      .i_np            (np_line),
      .i_np_stamp      (np_stamp),
      .i_np_retired    (np_retired),
      .i_np_issued     (np_issued),
      .o_np_ready      (np_ready),
      .i_cpl_valid     (cpl_valid),
      .i_cpl           (cpl_line),
      .i_cpl_stamp     (cpl_stamp),
      .i_cpl_retired   (cpl_retired),
      .i_cpl_issued    (cpl_issued),
      .o_cpl_ready     (cpl_ready),
      .o_host_wr_valid (out_valid[T_HOST_WR]),
      .o_host_wr       (out_line[T_HOST_WR]),
      .o_host_wr_seq   (host_wr_seq),
      .i_host_wr_ready (out_ready[T_HOST_WR]),
      .o_msg_valid     (out_valid[T_MSG]),
      .o_msg           (out_line[T_MSG]),
      .o_msg_seq       (msg_seq),
      .i_msg_ready     (out_ready[T_MSG]),
      .o_peer_p_valid  (out_valid[T_PEER_P]),
      .o_peer_p        (out_line[T_PEER_P]),
      .o_peer_p_seq    (peer_p_seq),
      .i_peer_p_ready  (out_ready[T_PEER_P]),
      .o_host_rd_valid (out_valid[T_HOST_RD]),
      .o_host_rd       (out_line[T_HOST_RD]),
      .i_host_rd_ready (out_ready[T_HOST_RD]),
      .o_peer_np_valid (out_valid[T_PEER_NP]),
      .o_peer_np       (out_line[T_PEER_NP]),
      .i_peer_np_ready (out_ready[T_PEER_NP]),
      .o_ur_valid      (out_valid[T_UR]),
      .o_ur            (out_line[T_UR]),
      .i_ur_ready      (out_ready[T_UR]),
      .o_cpl_valid     (out_valid[T_CPL]),
      .o_cpl           (out_line[T_CPL]),
      .i_cpl_ready     (out_ready[T_CPL]),
      .i_p_retire_valid(1'b0),
      .i_p_retire_slot (6'd0),
      .i_msi_issued    (1'b0),
      .o_retire_seq    (retire_seq),
      .o_issue_seq     (issue_seq)
  );

  // CHECK BOOKKEEPING
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned test_errors = 0;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      test_errors++;
      if (test_errors < 30) $display("ERROR %0t %s", $time, what);
    end
  endfunction

  // MODEL STATE
  Tlp expect_q[NUM_TARGETS][$];
  Tlp committed[$];
  int exp_chk_err_bit[$];
  logic [127:0] exp_chk_err_hdr[$];
  logic [127:0] exp_ovf_hdr[$];
  tdy_severity_e exp_msg_sev[$];
  logic [15:0] exp_msg_src[$];
  longint exp_hdr_ret[3];
  longint exp_data_ret[3];
  longint got_hdr_ret[3];
  longint got_data_ret[3];
  int dpc_triggers_seen;
  int exp_dpc_triggers;
  tdy_dpc_reason_e exp_dpc_reason[$];  // REASON of each trigger
  bit model_fence;
  int arrival_count;
  int next_id;
  int ready_pct[NUM_TARGETS];
  bit monitor_on;

  function automatic void model_clear();
    for (int t = 0; t < NUM_TARGETS; t++) expect_q[t].delete();
    committed.delete();
    exp_chk_err_bit.delete();
    exp_chk_err_hdr.delete();
    exp_ovf_hdr.delete();
    exp_msg_sev.delete();
    exp_msg_src.delete();
    for (int k = 0; k < 3; k++) begin
      exp_hdr_ret[k]  = 0;
      exp_data_ret[k] = 0;
      got_hdr_ret[k]  = 0;
      got_data_ret[k] = 0;
    end
    dpc_triggers_seen = 0;
    exp_dpc_triggers = 0;
    exp_dpc_reason.delete();
    model_fence = 1'b0;
    arrival_count = 0;
  endfunction

  // WIRE IMAGE
  function automatic void put_dw(Tlp t, input logic [31:0] dw);
    t.bytes.push_back(dw[31:24]);
    t.bytes.push_back(dw[23:16]);
    t.bytes.push_back(dw[15:8]);
    t.bytes.push_back(dw[7:0]);
  endfunction

  function automatic void build_wire(Tlp t);
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic [31:0] dw2;
    logic [31:0] dw3;
    int data_dws;
    int start;
    logic [31:0] crc;
    byte unsigned value;
    t.bytes.delete();
    dw0 = {t.fmt, t.typ, 1'b0, t.tc, 1'b0, t.ido, 2'b00, t.td, t.ep, t.ro, 1'b0, t.at, t.len};
    if (t.typ inside {5'b01010, 5'b01011}) begin
      dw1 = {t.cid, 3'b000, 1'b0, t.byte_count};
      dw2 = {t.rid, t.tag, 1'b0, t.addr[6:0]};
      dw3 = 32'h0;
    end else if (t.typ[4:3] == 2'b10) begin
      dw1 = {t.rid, t.tag, t.code};
      dw2 = 32'h0;
      dw3 = 32'h0;
    end else begin
      dw1 = {t.rid, t.tag, t.lbe, t.fbe};
      dw2 = t.fmt[0] ? t.addr[63:32] : {t.addr[31:2], 2'b00};
      dw3 = {t.addr[31:2], 2'b00};
    end
    t.bytes = {8'h00, 8'h00, 8'h00, 8'h00};  // token, filled in below
    put_dw(t, dw0);
    put_dw(t, dw1);
    put_dw(t, dw2);
    if (t.fmt[0]) put_dw(t, dw3);
    data_dws = t.fmt[1] ? ((t.len == 0) ? 1024 : int'(t.len)) : 0;
    data_dws += t.len_adjust;
    for (int k = 0; k < data_dws; k++) put_dw(t, $urandom());
    if (t.td) begin
      // ECRC over the TLP with the variant bits set, sent like zlib's CRC-32
      crc = 32'hFFFF_FFFF;
      for (int k = 4; k < t.bytes.size(); k++) begin
        value = t.bytes[k];
        if (k == 4) value[0] = 1'b1;
        if (k == 6) value[6] = 1'b1;
        crc = crc ^ {24'h0, value};
        for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
      for (int k = 0; k < 4; k++) begin
        value = ~crc[8*k+:8];
        if (t.ecrc_bad && k == 1) value = value ^ 8'h10;
        t.bytes.push_back(value);
      end
    end
    put_dw(t, $urandom());  // LCRC, judged by the ok flag
    t.total_dws = t.bytes.size() / 4;
    t.stp_len   = t.total_dws + (t.stp_bad ? 1 : 0);
    t.bytes[0]  = {4'(t.stp_len), 4'hF};
    t.bytes[1]  = {1'b0, 7'(t.stp_len >> 4)};
    t.bytes[2]  = 8'h00;
    t.bytes[3]  = 8'(t.id);
    for (int k = 0; k < 4; k++) begin
      start = 4 + 4 * k;
      t.hdr_dw[k] = {t.bytes[start], t.bytes[start+1], t.bytes[start+2], t.bytes[start+3]};
    end
    t.lines = (t.stp_len + 15) / 16;
  endfunction

  // REFERENCE MODEL
  function automatic void model_classify(Tlp t);
    bit has_data;
    bit four;
    int ldw;
    bit mrd, mrdlk, mwr, io, cfg, msg, cpl, atomic, mem;
    bit valid_type;
    bit malformed;
    bit be_bad;
    bit msg_bad;
    bit ur;
    bit msg_known;
    tdy_route_e route;
    int kind_bit;
    bit [2:0] routing;
    bit acs;
    bit [7:0] bus;

    has_data = t.fmt[1];
    four = t.fmt[0];
    ldw = (t.len == 0) ? 1024 : int'(t.len);
    mrd = (t.fmt inside {3'b000, 3'b001}) && t.typ == 5'b00000;
    mrdlk = (t.fmt inside {3'b000, 3'b001}) && t.typ == 5'b00001;
    mwr = (t.fmt inside {3'b010, 3'b011}) && t.typ == 5'b00000;
    io = (t.fmt inside {3'b000, 3'b010}) && t.typ == 5'b00010;
    cfg = (t.fmt inside {3'b000, 3'b010}) && (t.typ inside {5'b00100, 5'b00101});
    msg = (t.fmt inside {3'b001, 3'b011}) && t.typ[4:3] == 2'b10;
    cpl = (t.fmt inside {3'b000, 3'b010}) && (t.typ inside {5'b01010, 5'b01011});
    atomic = (t.fmt inside {3'b010, 3'b011}) && (t.typ inside {5'b01100, 5'b01101, 5'b01110});
    mem = mrd || mrdlk || mwr;
    valid_type = mem || io || cfg || msg || cpl || atomic;
    t.fc = cpl ? 2 : (mrd || mrdlk || io || cfg || atomic) ? 1 : 0;

    // Malformed
    be_bad = 1'b0;
    if (mem) begin
      if (ldw == 1) be_bad = (t.lbe != 0);
      else begin
        be_bad = (t.fbe == 0) || (t.lbe == 0);
        if ((ldw > 2 || t.addr[2]) && (!(t.fbe inside {4'hF, 4'hE, 4'hC, 4'h8})
            || !(t.lbe inside {4'hF, 4'h7, 4'h3, 4'h1})))
          be_bad = 1'b1;
      end
    end
    msg_bad = 1'b0;
    msg_known = 1'b1;
    routing = t.typ[2:0];
    route = ROUTE_LOCAL_MSG;
    if (msg) begin
      if (routing inside {3'b110, 3'b111}) msg_bad = 1'b1;
      case (t.code)
        8'h20, 8'h21, 8'h22, 8'h23, 8'h24, 8'h25, 8'h26, 8'h27, 8'h14:
        msg_bad |= (routing != 3'b100) || has_data;
        8'h18: msg_bad |= (routing != 3'b000) || has_data;
        8'h1A: msg_bad |= (routing != 3'b101) || has_data;
        8'h19, 8'h00: msg_bad |= (routing != 3'b011) || has_data;
        8'h30, 8'h31, 8'h33: begin
          msg_bad |= (routing != 3'b000) || has_data;
          t.msg_sev = (t.code == 8'h30) ? SEV_COR : (t.code == 8'h31) ? SEV_NONFATAL : SEV_FATAL;
        end
        8'h50: msg_bad |= (routing != 3'b100) || !has_data || ldw != 1;
        8'h7E: route = ROUTE_UR;
        8'h7F: route = ROUTE_DROP;
        default: begin
          msg_known = 1'b0;
          route = ROUTE_DROP;
        end
      endcase
    end
    malformed = !valid_type || t.tc != 0 || (has_data && ldw * 4 > MPS_BYTES)
        || ((mrd || mrdlk) && ldw * 4 > MRRS_BYTES)
        || (mem && (int'(t.addr[11:0]) + ldw * 4 > 4096)) || be_bad
        || ((io || cfg) && (ldw != 1 || t.lbe != 0)) || msg_bad
        || t.len_adjust != 0 || t.stp_bad;

    // Route
    ur = mrdlk || io || cfg || atomic || (mem && t.at != 0);
    if (cpl) begin
      // By requester bus: below port 1 or port 2, otherwise the root port
      bus = t.rid[15:8];
      if (bus >= PEER_SEC_BUS && bus <= PEER_SUB_BUS) route = ROUTE_PEER1;
      else if (bus == PEER2_BUS) route = ROUTE_PEER2;
      else route = ROUTE_CPL;
    end else if (msg) begin
      // set above
    end else if (ur) route = ROUTE_UR;
    else if ((t.addr >> 20) == (MSI_BASE >> 20)) route = mwr ? ROUTE_MSI : ROUTE_UR;
    else if (t.addr[63:32] == 0 && t.addr[31:0] >= PEER_MEM_BASE && t.addr[31:0] <= PEER_MEM_LIMIT)
      route = ROUTE_PEER1;
    else if (t.addr[63:32] == 0 && t.addr[31:0] >= PEER2_MEM_BASE
             && t.addr[31:0] <= PEER2_MEM_LIMIT)
      route = ROUTE_PEER2;
    else if (t.addr[63:32] == 0 && t.addr[31:0] >= OWN_MEM_BASE && t.addr[31:0] <= OWN_MEM_LIMIT)
      route = ROUTE_UR;
    else if ((t.addr >> 36) == (HOST64_BASE >> 36) || (t.addr >> 31) == (HOST32_BASE >> 31))
      route = mwr ? ROUTE_HOST_WRITE : ROUTE_HOST_READ;
    else route = ROUTE_UR;

    // ACS violation
    // Every TLP but a completion is a request here, messages included.
    bus = t.rid[15:8];
    acs = port_ctl.acs_ctl[ACS_SOURCE] && valid_type && !cpl
        && (bus < OWN_SEC_BUS || bus > OWN_SUB_BUS);
    if (port_ctl.acs_ctl[ACS_BLOCKING] && mem && t.at != 0) acs = 1'b1;
    // Egress control applies to requests, never to completions routed by ID
    if (port_ctl.acs_ctl[ACS_EGRESS] && !cpl && route inside {ROUTE_PEER0, ROUTE_PEER1,
                                                              ROUTE_PEER2, ROUTE_PEER3}
        && port_ctl.acs_egress[int'(route) - int'(ROUTE_PEER0)])
      acs = 1'b1;

    // One error per TLP
    if (t.td && t.ecrc_bad) kind_bit = UNC_ECRC;
    else if (malformed) kind_bit = UNC_MALFORMED;
    else if (acs) kind_bit = UNC_ACS;
    else if (route == ROUTE_UR) kind_bit = UNC_UR;
    else if (t.ep) kind_bit = UNC_POISONED;
    else kind_bit = -1;
    t.err_bit = kind_bit;
    if (kind_bit != -1) t.msg_sev = SEV_NONE;

    t.poisoned = t.ep || (t.td && t.ecrc_bad);
    t.drop = 1'b0;
    if (kind_bit == UNC_MALFORMED || route == ROUTE_DROP) t.drop = 1'b1;
    else if (kind_bit != -1) begin
      if (t.fc == 0) t.drop = 1'b1;
      else if (t.fc == 1) route = ROUTE_UR;
    end
    t.route   = route;
    t.credits = has_data ? (ldw + 3) / 4 : 0;
  endfunction

  function automatic target_e target_of(Tlp t);
    case (t.fc)
      0:
      case (t.route)
        ROUTE_HOST_WRITE: return T_HOST_WR;
        ROUTE_MSI, ROUTE_LOCAL_MSG: return T_MSG;
        default: return T_PEER_P;
      endcase
      1:
      case (t.route)
        ROUTE_HOST_READ: return T_HOST_RD;
        ROUTE_UR: return T_UR;
        default: return T_PEER_NP;
      endcase
      default: return T_CPL;
    endcase
  endfunction

  // Sequential model of acceptance, errors, fence and credits
  function automatic void model_accept(Tlp t, input logic [1:0] dpc_en);
    bit sev_ok;
    t.commit  = 1'b0;
    t.trigger = 1'b0;
    if (!t.ok) return;
    model_classify(t);
    if (t.fc != 2 && !t.exp_ovf) begin
      exp_hdr_ret[t.fc]++;
      exp_data_ret[t.fc] += t.credits;
    end
    if (model_fence) return;
    if (t.err_bit != -1) begin
      exp_chk_err_bit.push_back(t.err_bit);
      exp_chk_err_hdr.push_back({t.hdr_dw[0], t.hdr_dw[1], t.hdr_dw[2], t.hdr_dw[3]});
      sev_ok = (dpc_en != 0) && (SEVERITY[t.err_bit] || dpc_en[1]);
      if (sev_ok) t.trigger = 1'b1;
    end
    if (t.msg_sev != SEV_NONE) begin
      exp_msg_sev.push_back(t.msg_sev);
      exp_msg_src.push_back(t.rid);
      if ((dpc_en != 0) && (t.msg_sev == SEV_FATAL || (t.msg_sev == SEV_NONFATAL && dpc_en[1])))
        t.trigger = 1'b1;
    end
    if (t.trigger) begin
      model_fence = 1'b1;
      exp_dpc_triggers++;
      if (sev_ok) exp_dpc_reason.push_back(DPC_UNC_ERROR);
      else exp_dpc_reason.push_back(t.msg_sev == SEV_FATAL ? DPC_ERR_FATAL : DPC_ERR_NONFATAL);
      return;
    end
    if (t.drop) return;
    if (t.exp_ovf) begin
      exp_ovf_hdr.push_back({t.hdr_dw[0], t.hdr_dw[1], t.hdr_dw[2], t.hdr_dw[3]});
      if (dpc_en != 0) begin
        model_fence = 1'b1;
        exp_dpc_triggers++;
        exp_dpc_reason.push_back(DPC_UNC_ERROR);
      end
      return;
    end
    t.commit  = 1'b1;
    t.arrival = arrival_count++;
    t.target  = target_of(t);
    expect_q[t.target].push_back(t);
    committed.push_back(t);
  endfunction

  // TLP BUILDERS
  function automatic Tlp new_tlp();
    Tlp t = new();
    t.id  = next_id++;
    t.rid = 16'h0100 | 16'($urandom_range(0, 7));
    t.tag = 8'($urandom());
    t.cid = 16'h0100;
    return t;
  endfunction

  function automatic void pick_be(Tlp t);
    int ldw = (t.len == 0) ? 1024 : int'(t.len);
    if (ldw == 1) begin
      t.fbe = 4'($urandom_range(0, 15));
      t.lbe = 4'h0;
    end else if (ldw == 2 && !t.addr[2] && $urandom_range(0, 1) == 0) begin
      // QW-aligned 2 DW: holes allowed
      t.fbe = 4'($urandom_range(1, 15));
      t.lbe = 4'($urandom_range(1, 15));
    end else begin
      t.fbe = 4'hF;
      t.lbe = 4'hF;
    end
  endfunction

  // Memory request inside one 4 KB page of the given base
  function automatic Tlp mem_req(input bit write, input logic [63:0] base, input int max_dws,
                                 input bit four);
    Tlp t = new_tlp();
    int ldw = (max_dws >= 2 && $urandom_range(0, 7) == 0) ? 2 : $urandom_range(1, max_dws);
    int offset = $urandom_range(0, (4096 - ldw * 4) / 4) * 4;
    t.fmt  = {1'b0, write, four};
    t.typ  = 5'b00000;
    t.len  = 10'(ldw);
    t.addr = base + 64'($urandom_range(0, 255)) * 4096 + 64'(offset);
    pick_be(t);
    return t;
  endfunction

  function automatic Tlp msg_tlp(input logic [7:0] code, input logic [2:0] routing);
    Tlp t = new_tlp();
    t.fmt  = 3'b001;
    t.typ  = {2'b10, routing};
    t.len  = 10'd0;
    t.code = code;
    return t;
  endfunction

  function automatic Tlp cpl_tlp(input int dws);
    Tlp t = new_tlp();
    t.fmt  = (dws == 0) ? 3'b000 : 3'b010;
    t.typ  = 5'b01010;
    t.len  = 10'(dws);
    // Mostly the root port's own ID, sometimes a requester below a peer port,
    // below the own port, another root port or an unassigned bus
    case ($urandom_range(0, 9))
      0, 1: t.rid = {8'($urandom_range(PEER_SEC_BUS, PEER_SUB_BUS)), 8'($urandom)};
      2: t.rid = {PEER2_BUS, 8'($urandom)};
      3: t.rid = {OWN_SEC_BUS, 8'($urandom)};
      4: t.rid = 16'h0008;
      5: t.rid = {8'd9, 8'($urandom)};
      default: t.rid = 16'h0000;
    endcase
    t.cid  = 16'h0100 | 16'($urandom_range(0, 7));
    // Byte counts whose low byte is an ERR message code must not look like one
    case ($urandom_range(0, 5))
      0: t.byte_count = 12'h030;
      1: t.byte_count = 12'h131;
      2: t.byte_count = 12'h033;
      3: t.byte_count = 12'($urandom);
      default: t.byte_count = 12'd4;
    endcase
    t.ro   = ($urandom_range(0, 3) == 0);
    t.ido  = ($urandom_range(0, 3) == 0);
    t.addr = 64'($urandom_range(0, 31) * 4);
    return t;
  endfunction

  function automatic Tlp good_tlp();
    Tlp t;
    case ($urandom_range(
        0, 11
    ))
      0, 1: t = mem_req(1'b1, HOST64_BASE, 64, 1'b1);
      2: t = mem_req(1'b1, HOST32_BASE, 64, 1'b0);
      3: begin
        // reads above MPS are legal, up to MRRS
        t = mem_req(1'b0, HOST64_BASE, 256, 1'b1);
        if ($urandom_range(0, 7) == 0) begin
          t.len = 10'(MRRS_BYTES / 4);
          t.addr[11:0] = 12'h000;
          pick_be(t);
        end
      end
      4: t = mem_req(1'b0, HOST32_BASE, 128, 1'b0);
      5: begin
        t = mem_req(1'b1, MSI_BASE, 1, 1'b0);
        t.fbe = 4'hF;
      end
      6: t = msg_tlp(8'h20 + 8'($urandom_range(0, 7)), 3'b100);
      7: t = msg_tlp(8'h30, 3'b000);
      8: t = cpl_tlp($urandom_range(1, 32));
      9: t = cpl_tlp(0);
      10: t = mem_req($urandom_range(0, 1), 64'(PEER_MEM_BASE), 32, 1'b0);
      default: t = msg_tlp(8'h7F, 3'b010);
    endcase
    t.ro = t.ro || ($urandom_range(0, 7) == 0);
    t.td = ($urandom_range(0, 5) == 0);
    return t;
  endfunction

  // One of the error cases of the specification
  function automatic Tlp bad_tlp(input int kind);
    Tlp t;
    case (kind)
      0: begin
        t = mem_req(1'b1, HOST64_BASE, 16, 1'b1);
        t.len_adjust = 1;
      end
      1: begin
        t = mem_req(1'b1, HOST64_BASE, 16, 1'b1);
        t.tc = 3'd2;
      end
      2: begin
        t = mem_req(1'b1, HOST64_BASE, 64, 1'b1);
        t.len = 10'd65;
        t.addr = HOST64_BASE;
      end
      3: begin
        t = mem_req(1'b0, HOST64_BASE, 4, 1'b1);
        t.len = 10'd8;
        t.addr = HOST64_BASE + 64'h0FF0;
      end
      4: begin
        t = mem_req(1'b1, HOST64_BASE, 4, 1'b1);
        t.len = 10'd3;
        t.fbe = 4'b0101;
      end
      5: begin
        t = mem_req(1'b1, HOST64_BASE, 4, 1'b1);
        t.fmt = 3'b111;
      end
      6:  t = msg_tlp(8'h20, 3'b000);
      7:  t = mem_req(1'b1, 64'h0000_0020_0000_0000, 8, 1'b1);  // no window
      8:  t = mem_req(1'b0, 64'(OWN_MEM_BASE), 8, 1'b0);  // own secondary side
      9: begin
        t = mem_req(1'b0, HOST64_BASE, 8, 1'b1);
        t.at = 2'b10;
      end
      10: begin
        t = new_tlp();
        t.fmt = 3'b000;
        t.typ = 5'b00010;  // IORd
        t.len = 10'd1;
        t.fbe = 4'hF;
        t.addr = 64'h1000;
      end
      11: begin
        t = mem_req(1'b0, MSI_BASE, 1, 1'b0);
      end
      12: t = msg_tlp(8'h7E, 3'b010);
      13: begin
        t = mem_req(1'b1, HOST64_BASE, 16, 1'b1);
        t.ep = 1'b1;
      end
      14: begin
        t = mem_req(1'b0, HOST64_BASE, 16, 1'b1);
        t.ep = 1'b1;
      end
      15: begin
        t = cpl_tlp(8);
        t.ep = 1'b1;
      end
      16: begin
        t = mem_req(1'b1, HOST64_BASE, 16, 1'b1);
        t.td = 1'b1;
        t.ecrc_bad = 1'b1;
      end
      17: begin
        t = cpl_tlp(4);
        t.td = 1'b1;
        t.ecrc_bad = 1'b1;
      end
      18: begin
        t = mem_req(1'b1, HOST64_BASE, 16, 1'b1);
        t.stp_bad = 1'b1;
      end
      20: begin
        t = mem_req(1'b1, HOST64_BASE, 4, 1'b1);
        t.len = 10'd16;
        t.addr = HOST64_BASE + 64'h0FF8;
        pick_be(t);
      end
      21: t = cpl_tlp(65);
      23: begin
        t = mem_req(1'b0, HOST64_BASE, 4, 1'b1);
        t.len = 10'(MRRS_BYTES / 4 + 1);
        t.addr[11:0] = 12'h000;
        pick_be(t);
      end
      22: begin
        t = mem_req(1'b0, HOST64_BASE, 4, 1'b1);
        t.len = 10'd0;
        t.addr = HOST64_BASE + 64'h4;
        pick_be(t);
      end
      default: begin
        t = mem_req(1'b1, HOST64_BASE, 16, 1'b1);
        t.len_adjust = -1;
      end
    endcase
    return t;
  endfunction

  // DRIVER
  bit abort_drive;

  task automatic drive_beats(Tlp t, input bit drop_link_mid);
    int beats;
    int last;
    logic [MAC_W-1:0] data;
    beats = (t.bytes.size() + 31) / 32;
    for (int b = 0; b < beats; b++) begin
      if (abort_drive) return;
      for (int k = 0; k < MAC_W / 8; k++) begin
        data[8*k+:8] = (32 * b + k < t.bytes.size()) ? t.bytes[32*b+k] : 8'($urandom());
      end
      for (int k = 0; k < MAC_W / 8; k++) t.padded.push_back(data[8*k+:8]);
      @(negedge clk);
      if (abort_drive) return;
      rx_valid = 1'b1;
      rx.sop = (b == 0);
      rx.eop = (b == beats - 1);
      rx.ok = (b == beats - 1) ? t.ok : 1'b0;
      last = (t.bytes.size() / 4 - 1) % 8;
      rx.end_dw = (b == beats - 1) ? 3'(last) : 3'd7;
      rx.data = data;
      if (drop_link_mid && b == 1) begin
        dl_up = 1'b0;
        rx_valid = 1'b0;
        return;
      end
      if (b != beats - 1 && $urandom_range(0, 3) == 0) begin
        @(negedge clk);
        rx_valid = 1'b0;
      end
    end
  endtask

  task automatic idle(input int cycles);
    for (int k = 0; k < cycles; k++) begin
      @(negedge clk);
      rx_valid = 1'b0;
    end
  endtask

  task automatic send(Tlp t, input int gap);
    if (gap > 0) idle(gap);
    build_wire(t);
    model_accept(t, port_ctl.dpc_trigger_en);
    drive_beats(t, 1'b0);
  endtask

  // Credit-limited sender: the link partner's view of P and NP credits
  longint consumed_hdr [3];
  longint consumed_data[3];

  function automatic bit has_credit(Tlp t);
    int fc;
    longint hdr_limit;
    longint data_limit;
    fc = (t.typ inside {5'b01010, 5'b01011}) ? 2
       : ((t.fmt[1] == 1'b0 && t.typ[4:3] != 2'b10) ? 1 : 0);
    if (fc == 2) return 1'b1;
    hdr_limit  = (fc == 0 ? P_HDR_CREDITS : NP_HDR_CREDITS) + got_hdr_ret[fc];
    data_limit = (fc == 0 ? P_DATA_CREDITS : NP_DATA_CREDITS) + got_data_ret[fc];
    return (consumed_hdr[fc] + 1 <= hdr_limit)
        && (consumed_data[fc] + (t.fmt[1] ? (int'(t.len) + 3) / 4 : 0) <= data_limit);
  endfunction

  function automatic void consume(Tlp t);
    int fc;
    fc = (t.typ inside {5'b01010, 5'b01011}) ? 2
       : ((t.fmt[1] == 1'b0 && t.typ[4:3] != 2'b10) ? 1 : 0);
    consumed_hdr[fc]++;
    consumed_data[fc] += t.fmt[1] ? (int'(t.len) + 3) / 4 : 0;
  endfunction

  // MONITORS
  bit out_pending[NUM_TARGETS];
  tdy_rx_line_t got_lines[NUM_TARGETS][$];

  // TLPs of a lost link that were erased never come
  function automatic void drop_erased(input int target, input tdy_tlp_hdr_t hdr);
    while (expect_q[target].size() != 0 && expect_q[target][0].optional
           && hdr != {expect_q[target][0].hdr_dw[0], expect_q[target][0].hdr_dw[1],
                      expect_q[target][0].hdr_dw[2], expect_q[target][0].hdr_dw[3]}) begin
      void'(expect_q[target].pop_front());
    end
  endfunction

  int unsigned cpl_peer_seen = 0;
  bit old_link_gone = 1'b0;  // TLPs committed before the last link loss must not appear
  int peer_len[3] = '{4, 64, 124};  // bytes of the peer writes of test_peer_cut

  function automatic void check_tlp(input int target);
    Tlp t;
    int beats;
    logic [LINE_W-1:0] line;
    drop_erased(target, got_lines[target][0].desc.hdr);
    if (expect_q[target].size() == 0) begin
      check(1'b0, $sformatf("target %0d: unexpected TLP", target));
      got_lines[target].delete();
      return;
    end
    t = expect_q[target].pop_front();
    check(!(old_link_gone && t.optional), $sformatf(
          "tlp %0d of the lost link delivered after the loss", t.id));
    if (t.fc == 2 && t.route != ROUTE_CPL) cpl_peer_seen++;
    beats = (t.bytes.size() + 31) / 32;
    check(got_lines[target].size() == (beats + 1) / 2, $sformatf(
          "tlp %0d: %0d lines, expected %0d", t.id, got_lines[target].size(), (beats + 1) / 2));
    for (int n = 0; n < got_lines[target].size() && n < (beats + 1) / 2; n++) begin
      tdy_rx_line_t g = got_lines[target][n];
      // An odd last beat leaves the upper half of its line zero.
      line = '0;
      for (int k = 0; k < LINE_W / 8; k++) begin
        if (64 * n + k < t.padded.size()) line[8*k+:8] = t.padded[64*n+k];
      end
      check(g.data == line, $sformatf("tlp %0d line %0d data", t.id, n));
      check(g.sop == (n == 0) && g.eop == (n == (beats + 1) / 2 - 1), $sformatf(
            "tlp %0d line %0d sop/eop", t.id, n));
      check(g.desc.fc_type == tdy_fc_type_e'(t.fc), $sformatf("tlp %0d fc_type", t.id));
      check(g.desc.route == t.route, $sformatf(
            "tlp %0d route %0d expected %0d", t.id, g.desc.route, t.route));
      check(g.desc.poisoned == t.poisoned, $sformatf("tlp %0d poisoned", t.id));
      check(32'(g.desc.lines) == t.lines, $sformatf("tlp %0d lines", t.id));
      check(g.desc.hdr == {t.hdr_dw[0], t.hdr_dw[1], t.hdr_dw[2], t.hdr_dw[3]}, $sformatf(
            "tlp %0d header", t.id));
    end
    got_lines[target].delete();
  endfunction

  always @(posedge clk) begin
    if (rst_n && monitor_on) begin
      for (int t = 0; t < NUM_TARGETS; t++) begin
        if (out_valid[t] && !out_pending[t] && out_line[t].sop)
          drop_erased(t, out_line[t].desc.hdr);
        if (out_valid[t] && !out_pending[t] && expect_q[t].size() != 0) begin
          if (out_line[t].sop) expect_q[t][0].sop_cycle = cycle;
          if (out_line[t].eop) expect_q[t][0].eop_cycle = cycle;
        end
        if (out_valid[t] && out_ready[t]) begin
          got_lines[t].push_back(out_line[t]);
          if (out_line[t].eop) check_tlp(t);
        end
        out_pending[t] = out_valid[t] && !out_ready[t];
      end

      if (chk_err.unc != '0) begin
        if (exp_chk_err_bit.size() == 0) begin
          check(1'b0, $sformatf("unexpected check-stage error %h", chk_err.unc));
        end else begin
          check(chk_err.unc == (32'd1 << exp_chk_err_bit[0]), $sformatf(
                "error %h, expected bit %0d", chk_err.unc, exp_chk_err_bit[0]));
          check(chk_err.hdr_valid && chk_err.hdr == exp_chk_err_hdr[0], "error header");
          void'(exp_chk_err_bit.pop_front());
          void'(exp_chk_err_hdr.pop_front());
        end
      end
      if (rxq_err.unc != '0) begin
        if (exp_ovf_hdr.size() == 0) begin
          check(1'b0, "unexpected receiver overflow");
        end else begin
          check(rxq_err.unc == (32'd1 << UNC_RX_OVERFLOW), "overflow bit");
          check(rxq_err.hdr_valid && rxq_err.hdr == exp_ovf_hdr[0], "overflow header");
          void'(exp_ovf_hdr.pop_front());
        end
      end
      if (err_msg_valid) begin
        if (exp_msg_sev.size() == 0) begin
          check(1'b0, "unexpected error message");
        end else begin
          check(err_msg.severity == exp_msg_sev[0] && err_msg.source_id == exp_msg_src[0],
                "error message severity or source");
          void'(exp_msg_sev.pop_front());
          void'(exp_msg_src.pop_front());
        end
      end
      if (fc_return.valid) begin
        got_hdr_ret[fc_return.fc_type]++;
        got_data_ret[fc_return.fc_type] += fc_return.data_credits;
      end
      if (dpc_trigger) begin
        dpc_triggers_seen++;
        if (exp_dpc_reason.size() != 0) begin
          check(dpc_reason == exp_dpc_reason[0], $sformatf("containment reason %s, expected %s",
                                                           dpc_reason.name(),
                                                           exp_dpc_reason[0].name()));
          void'(exp_dpc_reason.pop_front());
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int t = 0; t < NUM_TARGETS; t++) begin
      out_ready[t] = ($urandom_range(0, 99) < ready_pct[t]);
    end
  end

  // TEST CONTROL
  task automatic set_ready(input int pct);
    for (int t = 0; t < NUM_TARGETS; t++) ready_pct[t] = pct;
  endtask

  task automatic reset_dut(input logic [1:0] dpc_en);
    @(negedge clk);
    rst_n = 1'b0;
    rx_valid = 1'b0;
    dl_up = 1'b0;
    monitor_on = 1'b0;
    port_ctl.dpc_trigger_en = dpc_en;
    repeat (4) @(negedge clk);
    model_clear();
    for (int t = 0; t < NUM_TARGETS; t++) begin
      got_lines[t].delete();
      out_pending[t] = 1'b0;
    end
    for (int k = 0; k < 3; k++) begin
      consumed_hdr[k]  = 0;
      consumed_data[k] = 0;
    end
    rst_n = 1'b1;
    dl_up = 1'b1;
    monitor_on = 1'b1;
    abort_drive = 1'b0;
    old_link_gone = 1'b0;
  endtask

  function automatic bit all_out();
    for (int t = 0; t < NUM_TARGETS; t++) if (expect_q[t].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic finish_test(input string name, input bit exp_fence);
    int waited = 0;
    idle(40);
    while (!all_out() && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    idle(60);
    for (int t = 0; t < NUM_TARGETS; t++) begin
      while (expect_q[t].size() != 0 && expect_q[t][0].optional) void'(expect_q[t].pop_front());
      check(expect_q[t].size() == 0, $sformatf(
            "%s: %0d TLPs missing at target %0d", name, expect_q[t].size(), t));
    end
    check(exp_chk_err_bit.size() == 0, $sformatf(
          "%s: %0d errors not logged", name, exp_chk_err_bit.size()));
    check(exp_ovf_hdr.size() == 0, $sformatf("%s: overflow not logged", name));
    check(exp_msg_sev.size() == 0, $sformatf("%s: error message missing", name));
    for (int k = 0; k < 2; k++) begin
      check(got_hdr_ret[k] == exp_hdr_ret[k] && got_data_ret[k] == exp_data_ret[k], $sformatf(
            "%s: type %0d credits %0d/%0d returned, expected %0d/%0d",
            name,
            k,
            got_hdr_ret[k],
            got_data_ret[k],
            exp_hdr_ret[k],
            exp_data_ret[k]
            ));
    end
    check(got_hdr_ret[2] == 0, $sformatf("%s: infinite CPL credits returned", name));
    check(fence == exp_fence, $sformatf("%s: fence %0d, expected %0d", name, fence, exp_fence));
    check(dpc_triggers_seen == exp_dpc_triggers, $sformatf(
          "%s: %0d containment triggers, expected %0d", name, dpc_triggers_seen, exp_dpc_triggers));
    check_order(name);
    if (test_errors == 0) begin
      passed++;
      $display("PASS %s (%0d TLPs committed)", name, committed.size());
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, test_errors);
    end
    test_errors = 0;
  endtask

  // Reads and non-RO completions appear after every earlier posted TLP, and
  // posted TLPs appear in arrival order.
  function automatic void check_order(input string name);
    longint last_p = -1;
    Tlp shown[$];
    // erased TLPs of a lost link take no part
    foreach (committed[i])
    if (!committed[i].optional || committed[i].sop_cycle >= 0) shown.push_back(committed[i]);
    committed = shown;
    for (int n = 0; n < committed.size(); n++) begin
      Tlp t = committed[n];
      if (t.fc == 0) begin
        check(t.sop_cycle >= last_p, $sformatf("%s: posted tlp %0d out of order", name, t.id));
        last_p = t.sop_cycle;
      end
      if ((t.fc == 1 && t.route != ROUTE_UR) || (t.fc == 2 && !t.ro && !t.ido)) begin
        for (int m = 0; m < n; m++) begin
          if (committed[m].fc == 0) begin
            check(committed[m].eop_cycle <= t.sop_cycle, $sformatf(
                  "%s: tlp %0d passed posted tlp %0d", name, t.id, committed[m].id));
          end
        end
      end
    end
  endfunction

  // TESTS
  task automatic test_mixed(input int count, input int gap_max);
    reset_dut(2'd0);
    set_ready(70);
    for (int n = 0; n < count; n++) begin
      Tlp t = good_tlp();
      while (!has_credit(t)) idle(1);
      consume(t);
      send(t, $urandom_range(0, gap_max));
    end
    finish_test("mixed", 1'b0);
  endtask

  task automatic test_errors_all();
    reset_dut(2'd0);
    set_ready(80);
    for (int kind = 0; kind < 24; kind++) begin
      send(bad_tlp(kind), $urandom_range(0, 2));
      send(good_tlp(), $urandom_range(0, 2));
    end
    finish_test("errors", 1'b0);
  endtask

  // Rejected TLPs are replayed by the partner, so they consume no credit here.
  task automatic test_lcrc_bad(input int count);
    reset_dut(2'd0);
    set_ready(60);
    for (int n = 0; n < count; n++) begin
      Tlp t = ($urandom_range(0, 3) == 0) ? bad_tlp($urandom_range(0, 23)) : good_tlp();
      t.ok = ($urandom_range(0, 2) != 0);
      while (t.ok && !has_credit(t)) idle(1);
      if (t.ok) consume(t);
      send(t, $urandom_range(0, 3));
    end
    finish_test("lcrc_bad", 1'b0);
  endtask

  task automatic test_link_drop();
    Tlp t;
    reset_dut(2'd0);
    set_ready(100);
    for (int n = 0; n < 10; n++) send(good_tlp(), 1);
    idle(200);
    // A long write cut after its second beat
    t = mem_req(1'b1, HOST64_BASE, 64, 1'b1);
    t.len = 10'd64;
    t.addr = HOST64_BASE;
    pick_be(t);
    build_wire(t);
    drive_beats(t, 1'b1);
    idle(30);
    @(negedge clk);
    dl_up = 1'b1;
    for (int n = 0; n < 10; n++) send(good_tlp(), 1);
    finish_test("link_drop", 1'b0);
  endtask

  // Stalled targets hold committed TLPs when the link drops for a few cycles.
  // The new link's partner may send its whole initial credit at once, so the
  // old TLPs must be gone, and none of their credits may be returned.
  task automatic test_retrain(input int down_cycles);
    Tlp t;
    reset_dut(2'd0);
    set_ready(0);
    for (int n = 0; n < 60; n++) begin
      t = good_tlp();
      if (!has_credit(t)) continue;
      consume(t);
      build_wire(t);
      model_accept(t, port_ctl.dpc_trigger_en);
      drive_beats(t, 1'b0);
    end
    idle(30);
    @(negedge clk);
    dl_up = 1'b0;
    for (int tg = 0; tg < NUM_TARGETS; tg++) begin
      foreach (expect_q[tg][i]) expect_q[tg][i].optional = 1'b1;
    end
    idle(2);
    for (int k = 0; k < 3; k++) begin
      exp_hdr_ret[k]   = 0;
      exp_data_ret[k]  = 0;
      got_hdr_ret[k]   = 0;
      got_data_ret[k]  = 0;
      consumed_hdr[k]  = 0;
      consumed_data[k] = 0;
    end
    idle(down_cycles);
    @(negedge clk);
    dl_up = 1'b1;
    // the whole posted and non-posted credit of the new link, targets stalled
    for (int n = 0; n < P_HDR_CREDITS; n++) begin
      t = mem_req(1'b1, HOST64_BASE, 64, 1'b1);
      t.len = 10'd64;
      t.addr[11:0] = 12'h100;
      pick_be(t);
      if (!has_credit(t)) break;
      consume(t);
      build_wire(t);
      model_accept(t, port_ctl.dpc_trigger_en);
      drive_beats(t, 1'b0);
    end
    for (int n = 0; n < NP_HDR_CREDITS; n++) begin
      t = mem_req(1'b0, HOST64_BASE, 128, 1'b1);
      if (!has_credit(t)) break;
      consume(t);
      build_wire(t);
      model_accept(t, port_ctl.dpc_trigger_en);
      drive_beats(t, 1'b0);
    end
    idle(40);
    set_ready(100);
    finish_test($sformatf("retrain_%0d", down_cycles), 1'b0);
  endtask

  task automatic test_small_stream(input int count);
    Tlp t;
    reset_dut(2'd0);
    set_ready(100);
    for (int n = 0; n < count; n++) begin
      case ($urandom_range(
          0, 2
      ))
        0: t = mem_req(1'b1, HOST32_BASE, 1, 1'b0);
        1: begin
          t = mem_req(1'b1, MSI_BASE, 1, 1'b0);
          t.fbe = 4'hF;
        end
        default: t = cpl_tlp($urandom_range(0, 2));
      endcase
      t.ro  = 1'b0;
      t.ido = 1'b0;
      while (!has_credit(t)) idle(1);
      consume(t);
      build_wire(t);
      model_accept(t, port_ctl.dpc_trigger_en);
      drive_beats(t, 1'b0);
    end
    finish_test("small_stream", 1'b0);
  endtask

  // A full P region with stalled targets, then one TLP that finds no room.
  // Lines are free again only when their whole TLP has been read, and the
  // stalled head holds four lines, less than one five-line TLP.
  task automatic test_overflow(input logic [1:0] dpc_en);
    Tlp t;
    int held;
    reset_dut(dpc_en);
    set_ready(0);
    held = 0;
    for (int n = 0; n < 32; n++) begin
      t = mem_req(1'b1, HOST64_BASE, 64, 1'b1);
      t.len = 10'd64;
      t.addr = HOST64_BASE + 64'(n) * 4096;
      pick_be(t);
      build_wire(t);
      t.exp_ovf = (held + 5 > P_REGION_LINES);
      if (!t.exp_ovf) held += 5;
      model_accept(t, dpc_en);
      drive_beats(t, 1'b0);
      if (t.exp_ovf) break;
      idle(12);
    end
    // A one-beat write right behind the overflowed TLP
    t = mem_req(1'b1, HOST32_BASE, 1, 1'b0);
    build_wire(t);
    model_accept(t, dpc_en);
    drive_beats(t, 1'b0);
    idle(20);
    set_ready(100);
    finish_test(dpc_en != 0 ? "overflow_fence" : "overflow", dpc_en != 0);
  endtask

  // ERR_FATAL, malformed or poisoned trigger followed at once by a one-beat write
  task automatic test_fence(input int kind, input logic [1:0] dpc_en);
    Tlp t;
    reset_dut(dpc_en);
    set_ready(100);
    for (int n = 0; n < 6; n++) send(good_tlp(), 0);
    case (kind)
      0: t = msg_tlp(8'h33, 3'b000);
      1: t = bad_tlp(0);
      default: t = bad_tlp(13);
    endcase
    send(t, 0);
    t = mem_req(1'b1, HOST32_BASE, 1, 1'b0);
    send(t, 0);
    for (int n = 0; n < 6; n++) send(good_tlp(), 0);
    finish_test($sformatf("fence_%0d", kind), 1'b1);
    // Release opens the fence for the next TLPs
    @(negedge clk);
    fence_release = 1'b1;
    @(negedge clk);
    fence_release = 1'b0;
    model_fence   = 1'b0;
    for (int n = 0; n < 6; n++) send(good_tlp(), 0);
    finish_test($sformatf("fence_%0d_release", kind), 1'b0);
  endtask

  // Reset in the middle of traffic, then a TLP in the first cycle after reset
  task automatic test_reset_mid();
    Tlp t;
    reset_dut(2'd0);
    set_ready(50);
    for (int n = 0; n < 8; n++) send(good_tlp(), 0);
    t = mem_req(1'b1, HOST64_BASE, 64, 1'b1);
    build_wire(t);
    fork
      drive_beats(t, 1'b0);
    join_none
    repeat (2) @(posedge clk);
    abort_drive = 1'b1;
    reset_dut(2'd0);
    set_ready(100);
    t = mem_req(1'b1, HOST64_BASE, 16, 1'b1);
    build_wire(t);
    model_accept(t, 2'd0);
    drive_beats(t, 1'b0);
    for (int n = 0; n < 8; n++) send(good_tlp(), 0);
    finish_test("reset_mid", 1'b0);
  endtask

  // ACS: a violation case or a request that must pass, under each ACS_CTL
  typedef enum int {
    ACS_WRITE_BUS_BELOW,
    ACS_READ_BUS_ABOVE,
    ACS_IO_BUS_OUTSIDE,
    ACS_WRITE_TRANSLATED,
    ACS_READ_TRANSLATED,
    ACS_PEER_WRITE,
    ACS_PEER_READ,
    ACS_POISONED_BUS_OUTSIDE,
    ACS_NO_WINDOW_BUS_OUTSIDE,
    ACS_MALFORMED_BUS_OUTSIDE,
    ACS_ECRC_BUS_OUTSIDE,
    ACS_OPEN_PEER,
    ACS_COMPLETION_BUS_OUTSIDE
  } acs_case_e;
  localparam int ACS_CASES = 13;

  function automatic Tlp acs_tlp(input acs_case_e kind);
    Tlp t;
    case (kind)
      ACS_WRITE_BUS_BELOW: begin
        t = mem_req(1'b1, HOST64_BASE, 16, 1'b1);
        t.rid[15:8] = OWN_SEC_BUS - 8'd1;
      end
      ACS_READ_BUS_ABOVE: begin
        t = mem_req(1'b0, HOST32_BASE, 16, 1'b0);
        t.rid[15:8] = 8'($urandom_range(int'(OWN_SUB_BUS) + 1, 255));
      end
      ACS_IO_BUS_OUTSIDE: begin
        t = bad_tlp(10);
        t.rid[15:8] = OWN_SUB_BUS + 8'd1;
      end
      ACS_WRITE_TRANSLATED: begin
        t = mem_req(1'b1, HOST64_BASE, 16, 1'b1);
        t.at = 2'($urandom_range(1, 3));
      end
      ACS_READ_TRANSLATED: begin
        t = mem_req(1'b0, HOST32_BASE, 16, 1'b0);
        t.at = 2'($urandom_range(1, 3));
      end
      ACS_PEER_WRITE: t = mem_req(1'b1, 64'(PEER2_MEM_BASE), 16, 1'b0);
      ACS_PEER_READ:  t = mem_req(1'b0, 64'(PEER2_MEM_BASE), 16, 1'b0);
      ACS_POISONED_BUS_OUTSIDE: begin
        t = mem_req(1'b1, HOST64_BASE, 16, 1'b1);
        t.rid[15:8] = 8'h40;
        t.ep = 1'b1;
      end
      ACS_NO_WINDOW_BUS_OUTSIDE: begin
        t = mem_req(1'b0, 64'h0000_0020_0000_0000, 8, 1'b1);
        t.rid[15:8] = 8'h00;
      end
      ACS_MALFORMED_BUS_OUTSIDE: begin
        t = mem_req(1'b1, HOST64_BASE, 16, 1'b1);
        t.rid[15:8] = 8'h00;
        t.tc = 3'd2;
      end
      ACS_ECRC_BUS_OUTSIDE: begin
        t = mem_req(1'b0, HOST64_BASE, 16, 1'b1);
        t.rid[15:8] = 8'hFF;
        t.td = 1'b1;
        t.ecrc_bad = 1'b1;
      end
      ACS_OPEN_PEER:  t = mem_req($urandom_range(0, 1), 64'(PEER_MEM_BASE), 16, 1'b0);
      default: begin
        // Requester ID of a completion is bus 0, outside the port's range
        t = cpl_tlp(4);
      end
    endcase
    return t;
  endfunction

  // Each case twice in random order with good TLPs between them. The
  // count of predicted violations guards the model against silence.
  task automatic acs_phase(input string name, input logic [6:0] acs_ctl,
                           input logic [MAX_PORTS-1:0] acs_egress, input int exp_violations);
    acs_case_e order[$];
    int violations = 0;
    Tlp t;
    reset_dut(2'd0);
    set_ready(80);
    port_ctl.acs_ctl = acs_ctl;
    port_ctl.acs_egress = acs_egress;
    for (int round = 0; round < 2; round++) begin
      order.delete();
      for (int k = 0; k < ACS_CASES; k++) order.push_back(acs_case_e'(k));
      order.shuffle();
      foreach (order[n]) begin
        t = acs_tlp(order[n]);
        while (!has_credit(t)) idle(1);
        consume(t);
        send(t, $urandom_range(0, 2));
        if (t.err_bit == UNC_ACS) violations++;
        t = good_tlp();
        while (!has_credit(t)) idle(1);
        consume(t);
        send(t, $urandom_range(0, 2));
        check(t.err_bit != UNC_ACS, $sformatf(
              "%s: good tlp %0d predicted as ACS violation", name, t.id));
      end
    end
    check(
        violations == 2 * exp_violations, $sformatf(
        "%s: model predicts %0d ACS violations, expected %0d", name, violations, 2 * exp_violations
        ));
    finish_test(name, 1'b0);
    port_ctl.acs_ctl = '0;
    port_ctl.acs_egress = '0;
  endtask

  // The egress bit of port 2 is set in every phase, so only the control bit
  // separates blocked from open.
  task automatic test_acs();
    acs_phase("acs_off", 7'h00, 4'b0100, 0);
    acs_phase("acs_source", 7'(1 << ACS_SOURCE), 4'b0100, 5);
    acs_phase("acs_blocking", 7'(1 << ACS_BLOCKING), 4'b0100, 2);
    acs_phase("acs_egress", 7'(1 << ACS_EGRESS), 4'b0100, 2);
    acs_phase("acs_all", 7'((1 << ACS_SOURCE) | (1 << ACS_BLOCKING) | (1 << ACS_EGRESS)), 4'b0100,
              9);
  endtask

  // Reads and completions wait at targets without credits while more posted
  // writes pass than the stamps can count, then go as soon as the targets take
  // them. The count leaves the aged stamps of the queued ones reading as ahead
  // of the retirement pointer.
  task automatic test_held_many_posted(input int writes);
    Tlp t;
    int waited;
    reset_dut(2'd0);
    set_ready(100);
    ready_pct[T_HOST_RD] = 0;
    ready_pct[T_CPL] = 0;
    for (int n = 0; n < 3; n++) begin
      t = mem_req(1'b0, HOST64_BASE, 8, 1'b1);
      t.ro = 1'b0;
      consume(t);
      send(t, 0);
      t = cpl_tlp(1);
      t.rid = 16'h0000;
      t.ro = 1'b0;
      t.ido = 1'b0;
      send(t, 0);
    end
    for (int n = 0; n < writes; n++) begin
      t = mem_req(1'b1, HOST64_BASE, 1, 1'b1);
      t.ro = 1'b0;
      while (!has_credit(t)) idle(1);
      consume(t);
      send(t, 0);
    end
    waited = 0;
    while (expect_q[T_HOST_WR].size() != 0 && waited < DRAIN_LIMIT) begin
      idle(1);
      waited++;
    end
    idle(20);
    check(expect_q[T_HOST_WR].size() == 0, "held_many_posted: writes not drained");
    check(expect_q[T_HOST_RD].size() == 3 && expect_q[T_CPL].size() == 3,
          "held_many_posted: reads or completions left while held");
    ready_pct[T_HOST_RD] = 100;
    ready_pct[T_CPL] = 100;
    idle(40);
    check(expect_q[T_HOST_RD].size() == 0, $sformatf(
          "held_many_posted: %0d reads still wait 40 cycles after release",
          expect_q[T_HOST_RD].size()));
    check(expect_q[T_CPL].size() == 0, $sformatf(
          "held_many_posted: %0d completions still wait 40 cycles after release",
          expect_q[T_CPL].size()));
    finish_test("held_many_posted", 1'b0);
  endtask

  // A peer write whose target takes nothing is at the P head with host writes
  // behind it when the link drops. Nothing of the old link may appear after
  // the loss, and the new link's host writes go at once while the peer target
  // still takes nothing.
  task automatic test_peer_cut(input int down_cycles, input bit longest_first);
    Tlp t;
    int waited;
    reset_dut(2'd0);
    set_ready(100);
    ready_pct[T_PEER_P] = 0;
    foreach (peer_len[n]) begin
      t = mem_req(1'b1, 64'(PEER_MEM_BASE), 1, 1'b0);
      t.len = 10'(peer_len[longest_first ? 2 - n : n] / 4);
      t.addr[11:0] = 12'h000;
      t.ro = 1'b0;
      pick_be(t);
      consume(t);
      send(t, 0);
    end
    for (int n = 0; n < 6; n++) begin
      t = mem_req(1'b1, HOST64_BASE, 1, 1'b1);
      t.len = 10'd32;
      t.addr[11:0] = 12'h000;
      pick_be(t);
      consume(t);
      send(t, 0);
    end
    idle(100);
    check(expect_q[T_HOST_WR].size() == 6, "peer_cut: host writes passed the held peer write");
    @(negedge clk);
    dl_up = 1'b0;
    old_link_gone = 1'b1;
    for (int tg = 0; tg < NUM_TARGETS; tg++) begin
      foreach (expect_q[tg][i]) expect_q[tg][i].optional = 1'b1;
    end
    for (int k = 0; k < 3; k++) begin
      exp_hdr_ret[k]   = 0;
      exp_data_ret[k]  = 0;
      got_hdr_ret[k]   = 0;
      got_data_ret[k]  = 0;
      consumed_hdr[k]  = 0;
      consumed_data[k] = 0;
    end
    idle(down_cycles);
    @(negedge clk);
    dl_up = 1'b1;
    for (int n = 0; n < 4; n++) begin
      t = mem_req(1'b1, HOST64_BASE, 16, 1'b1);
      consume(t);
      send(t, 1);
    end
    waited = 0;
    while (expect_q[T_HOST_WR].size() != 0 && !expect_q[T_HOST_WR][$].optional && waited < 200) begin
      idle(1);
      waited++;
    end
    check(expect_q[T_HOST_WR].size() == 0 || expect_q[T_HOST_WR][$].optional, $sformatf(
          "peer_cut: new host writes still held %0d cycles after the link came back", waited));
    ready_pct[T_PEER_P] = 100;
    finish_test($sformatf("peer_cut_%0d_%0d", down_cycles, longest_first), 1'b0);
  endtask

  // CONFIGURATION
  initial begin
    glb_ctl = '0;
    glb_ctl.msi_enable = 1'b1;
    glb_ctl.msi_base = MSI_BASE;
    glb_ctl.msi_size_log2 = 6'd20;
    glb_ctl.in_win[0].enable = 1'b1;
    glb_ctl.in_win[0].base = HOST64_BASE;
    glb_ctl.in_win[0].size_log2 = 6'd36;
    glb_ctl.in_win[1].enable = 1'b1;
    glb_ctl.in_win[1].base = HOST32_BASE;
    glb_ctl.in_win[1].size_log2 = 6'd31;
    port_ctl = '0;
    port_ctl.unc_severity = SEVERITY;
    for (int p = 0; p < MAX_PORTS; p++) begin
      bridge[p] = '0;
      bridge[p].mem_base = 32'hFFF0_0000;
      bridge[p].mem_limit = 32'h0000_0000;
      bridge[p].pref_base = 64'hFFFF_FFFF_FFF0_0000;
      bridge[p].pref_limit = 64'h0;
      bridge[p].mps = 3'd1;
      bridge[p].mrrs = 3'd3;
      bridge[p].mem_en = 1'b1;
      bridge[p].bus_master_en = 1'b1;
    end
    bridge[0].mem_base  = OWN_MEM_BASE;
    bridge[0].mem_limit = OWN_MEM_LIMIT;
    bridge[0].sec_bus   = OWN_SEC_BUS;
    bridge[0].sub_bus   = OWN_SUB_BUS;
    bridge[1].sec_bus   = PEER_SEC_BUS;
    bridge[1].sub_bus   = PEER_SUB_BUS;
    bridge[2].sec_bus   = PEER2_BUS;
    bridge[2].sub_bus   = PEER2_BUS;
    bridge[1].mem_base  = PEER_MEM_BASE;
    bridge[1].mem_limit = PEER_MEM_LIMIT;
    bridge[2].mem_base  = PEER2_MEM_BASE;
    bridge[2].mem_limit = PEER2_MEM_LIMIT;
  end

  initial begin
    void'($urandom(32'd20261));
    next_id = 0;
    set_ready(100);
    test_mixed(400, 3);
    test_mixed(300, 0);
    test_errors_all();
    test_lcrc_bad(200);
    test_link_drop();
    test_retrain(1);
    test_retrain(40);
    test_small_stream(300);
    test_overflow(2'd0);
    test_overflow(2'd1);
    test_fence(0, 2'd1);
    test_fence(1, 2'd1);
    test_fence(2, 2'd2);
    test_reset_mid();
    test_acs();
    test_held_many_posted(70016);
    test_peer_cut(40, 1'b0);
    test_peer_cut(300, 1'b1);
    $display("completions routed to a peer port: %0d", cpl_peer_seen);
    check(cpl_peer_seen > 20, "too few completions routed by requester bus");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "receive path tests failed");
    $finish;
  end

  // CYCLE WATCHDOG
  tb_watchdog u_watchdog (.clk(clk));

endmodule
