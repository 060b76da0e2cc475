// Receive check stage: header decode, TLP checks, route class and containment fence.
module tdy_inb_chk
  import tdy_pkg::*;
#(
    parameter int unsigned BEAT_W = MAC_W,
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned PORT = 0,
    parameter bit P2P_EN = 1'b1,
    parameter bit ECRC_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,

    input logic i_rx_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Data above BEAT_W and end values past the beat are not read.
    input tdy_rx_beat_t i_rx,
    // verilator lint_on UNUSEDSIGNAL

    // TO tdy_rxq
    output logic o_beat_valid,
    output tdy_rx_beat_t o_beat,
    output tdy_rx_desc_t o_desc,  // route and poisoned final at eop
    output logic o_commit,  // with eop
    output logic o_ovf_trigger_en,  // a receiver overflow now triggers containment
    input logic i_ovf_fence,  // overflow at trigger severity, pulse

    // verilator lint_off UNUSEDSIGNAL
    // The stage reads only the window, ACS and containment fields.
    input tdy_glb_ctl_t                    i_glb_ctl,
    input tdy_port_ctl_t                   i_port_ctl,
    // verilator lint_on UNUSEDSIGNAL
    input tdy_bridge_cfg_t [NUM_PORTS-1:0] i_bridge,    // every port's bridge, own port at PORT
    input logic            [NUM_PORTS-1:0] i_port_up,

    // CONTAINMENT
    input logic i_fence_close,  // error found after the check stage
    input logic i_fence_release,
    output logic o_fence,
    output logic o_dpc_trigger,  // pulse, trigger seen by the stage
    output tdy_dpc_reason_e o_dpc_reason,

    output tdy_err_evt_t o_err_evt,
    output logic         o_err_msg_valid,
    output tdy_err_msg_t o_err_msg
);

  localparam int unsigned BEAT_DWORDS = BEAT_W / 32;
  localparam int unsigned END_W = $clog2(BEAT_DWORDS);
  localparam int unsigned DW_CNT_W = 12;
  localparam int unsigned STP_LEN_W = 11;
  localparam int unsigned LINES_W = $bits(o_desc.lines);
  localparam logic [DW_CNT_W-1:0] DW_CNT_MAX = DW_CNT_W'(4096 - BEAT_DWORDS);

  if (BEAT_W != MAC_W && BEAT_W != LINK_W) begin : g_beat_w_check
    $fatal(1, "tdy_inb_chk: BEAT_W %0d is neither %0d nor %0d", BEAT_W, MAC_W, LINK_W);
  end

  // Receive beat at the width of this instance
  typedef struct packed {
    logic              sop;
    logic              eop;
    logic              ok;
    logic [END_W-1:0]  end_dw;
    logic [BEAT_W-1:0] data;
  } beat_t;

  typedef enum logic [2:0] {
    ERR_NONE,
    ERR_ECRC,
    ERR_MALFORMED,
    ERR_ACS,
    ERR_UR,
    ERR_POISONED
  } err_kind_e;

  // INPUT FILTER
  // Beats outside a TLP, and every beat while the link is down, are dropped.
  logic  in_pkt_r;
  logic  beat_in;
  beat_t rx;

  assign beat_in = i_rx_valid && i_dl_up && (i_rx.sop || in_pkt_r);
  assign rx = '{
          sop: i_rx.sop,
          eop: i_rx.eop,
          ok: i_rx.ok,
          end_dw: i_rx.end_dw[END_W-1:0],
          data: i_rx.data[BEAT_W-1:0]
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      in_pkt_r <= 1'b0;
    end else if (beat_in) begin
      in_pkt_r <= !i_rx.eop;
    end
  end

  // STAGE 0: CAPTURE
  logic [DW_CNT_W-1:0] dws_r;  // DWs of earlier beats of this TLP
  logic [DW_CNT_W-1:0] dws_base;
  logic [DW_CNT_W-1:0] rcv_dws;

  assign dws_base = i_rx.sop ? '0 : dws_r;
  assign rcv_dws  = dws_base + DW_CNT_W'(rx.end_dw) + DW_CNT_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dws_r <= '0;
    end else if (beat_in) begin
      dws_r <= (dws_base >= DW_CNT_MAX) ? DW_CNT_MAX : dws_base + DW_CNT_W'(BEAT_DWORDS);
    end
  end

  logic                         b1_valid_r;
  beat_t                        b1_r;
  logic         [ DW_CNT_W-1:0] b1_rcv_dws_r;
  tdy_tlp_hdr_t                 h1_hdr_r;
  logic         [STP_LEN_W-1:0] h1_stp_len_r;
  logic         [STP_LEN_W-1:0] stp_len_in;
  tdy_tlp_hdr_t                 hdr_in;

  assign stp_len_in = {i_rx.data[14:8], i_rx.data[7:4]};
  assign hdr_in = {
    tdy_dw_swap(i_rx.data[63:32]),
    tdy_dw_swap(i_rx.data[95:64]),
    tdy_dw_swap(i_rx.data[127:96]),
    tdy_dw_swap(i_rx.data[159:128])
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      b1_valid_r <= 1'b0;
    end else begin
      b1_valid_r <= beat_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_in) begin
      b1_r <= rx;
      b1_rcv_dws_r <= rcv_dws;
    end
    if (beat_in && i_rx.sop) begin
      h1_hdr_r <= hdr_in;
      h1_stp_len_r <= stp_len_in;
    end
  end

  // ECRC
  logic ecrc_bad;  // valid with the end beat in stage 2

  if (ECRC_EN) begin : g_ecrc
    tdy_inb_chk_ecrc #(
        .BEAT_W   (BEAT_W),
        .DW_CNT_W (DW_CNT_W),
        .STP_LEN_W(STP_LEN_W)
    ) u_ecrc (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (beat_in),
        .i_sop    (i_rx.sop),
        .i_data   (rx.data),
        .i_stp_len(stp_len_in),
        .i_end    (b1_valid_r && b1_r.eop),
        .o_bad    (ecrc_bad)
    );
  end else begin : g_no_ecrc
    assign ecrc_bad = 1'b0;
  end

  // STAGE 1: DECODE AND HEADER CHECKS
  logic [63:0] addr1;
  logic [DW_CNT_W-1:0] exp_dws;
  logic [LINES_W-1:0] stp_lines;
  tdy_fc_type_e fc_type1;
  logic malformed1;
  logic type_ur1;
  logic at_bad1;
  logic bme_ur1;
  logic src_bad1;
  logic is_mem_wr;
  logic is_msg;
  logic is_cpl;
  tdy_route_e msg_route1;
  tdy_severity_e err_msg_sev1;

  tdy_inb_chk_dec #(
      .DW_CNT_W (DW_CNT_W),
      .STP_LEN_W(STP_LEN_W),
      .LINES_W  (LINES_W)
  ) u_dec (
      .i_hdr            (h1_hdr_r),
      .i_stp_len        (h1_stp_len_r),
      .i_mps            (i_bridge[PORT].mps),
      .i_mrrs           (i_bridge[PORT].mrrs),
      .i_bus_master_en  (i_bridge[PORT].bus_master_en),
      .i_sec_bus        (i_bridge[PORT].sec_bus),
      .i_sub_bus        (i_bridge[PORT].sub_bus),
      .i_source_valid_en(P2P_EN && i_port_ctl.acs_ctl[0]),
      .o_addr           (addr1),
      .o_exp_dws        (exp_dws),
      .o_lines          (stp_lines),
      .o_fc_type        (fc_type1),
      .o_malformed      (malformed1),
      .o_type_ur        (type_ur1),
      .o_at_bad         (at_bad1),
      .o_bme_ur         (bme_ur1),
      .o_src_bad        (src_bad1),
      .o_is_wr          (is_mem_wr),
      .o_is_msg         (is_msg),
      .o_is_cpl         (is_cpl),
      .o_msg_route      (msg_route1),
      .o_err_msg_sev    (err_msg_sev1)
  );

  // STAGE 1 REGISTERS
  logic                          b2_valid_r;
  beat_t                         b2_r;
  logic          [ DW_CNT_W-1:0] b2_rcv_dws_r;
  tdy_tlp_hdr_t                  h2_hdr_r;
  logic          [         63:0] h2_addr_r;
  logic          [ DW_CNT_W-1:0] h2_exp_dws_r;
  logic          [STP_LEN_W-1:0] h2_stp_len_r;
  logic          [  LINES_W-1:0] h2_lines_r;
  tdy_fc_type_e                  h2_fc_type_r;
  logic                          h2_malformed_r;
  logic                          h2_type_ur_r;
  logic                          h2_at_bad_r;
  logic                          h2_bme_ur_r;
  logic                          h2_src_bad_r;
  logic                          h2_is_wr_r;
  logic                          h2_is_msg_r;
  logic                          h2_is_cpl_r;
  tdy_route_e                    h2_msg_route_r;
  tdy_severity_e                 h2_err_msg_sev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      b2_valid_r <= 1'b0;
    end else begin
      b2_valid_r <= b1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b1_valid_r) begin
      b2_r <= b1_r;
      b2_rcv_dws_r <= b1_rcv_dws_r;
    end
    if (b1_valid_r && b1_r.sop) begin
      h2_hdr_r <= h1_hdr_r;
      h2_addr_r <= addr1;
      h2_exp_dws_r <= exp_dws;
      h2_stp_len_r <= h1_stp_len_r;
      h2_lines_r <= stp_lines;
      h2_fc_type_r <= fc_type1;
      h2_malformed_r <= malformed1;
      h2_type_ur_r <= type_ur1;
      h2_at_bad_r <= at_bad1;
      h2_bme_ur_r <= bme_ur1;
      h2_src_bad_r <= src_bad1;
      h2_is_wr_r <= is_mem_wr;
      h2_is_msg_r <= is_msg;
      h2_is_cpl_r <= is_cpl;
      h2_msg_route_r <= msg_route1;
      h2_err_msg_sev_r <= err_msg_sev1;
    end
  end

  // STAGE 2: WINDOW COMPARES
  // verilator lint_off UNUSEDSIGNAL
  // The check stage takes only the hit; tdy_inb_wr and tdy_inb_rd translate.
  tdy_win_match_t msi_match;
  // verilator lint_on UNUSEDSIGNAL
  logic msi_hit2;
  logic [NUM_IN_WINDOWS-1:0] in_hit2;
  logic [NUM_PORTS-1:0] bridge_hit2;
  logic [NUM_PORTS-1:0] cpl_hit2;
  logic [7:0] cpl_bus2;
  logic len_bad2;

  assign msi_match = tdy_win_match(h2_addr_r, i_glb_ctl.msi_base, i_glb_ctl.msi_size_log2);
  assign msi_hit2  = i_glb_ctl.msi_enable && msi_match.hit;

  for (genvar w = 0; w < NUM_IN_WINDOWS; w++) begin : g_in_win
    // verilator lint_off UNUSEDSIGNAL
    // Only the hit is used here, as for the MSI window.
    tdy_win_match_t match;
    // verilator lint_on UNUSEDSIGNAL
    assign match = tdy_win_match(
        h2_addr_r, i_glb_ctl.in_win[w].base, i_glb_ctl.in_win[w].size_log2
    );
    assign in_hit2[w] = i_glb_ctl.in_win[w].enable && match.hit;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bridge
    logic mem_hit;
    logic pref_hit;
    assign mem_hit = (h2_addr_r[63:32] == 32'h0)
        && (h2_addr_r[31:0] >= i_bridge[p].mem_base)
        && (h2_addr_r[31:0] <= i_bridge[p].mem_limit);
    assign pref_hit = (h2_addr_r >= i_bridge[p].pref_base) && (h2_addr_r <= i_bridge[p].pref_limit);
    assign bridge_hit2[p] = i_bridge[p].mem_en && (mem_hit || pref_hit);
  end

  // Completions by requester bus
  assign cpl_bus2 = h2_hdr_r.dw2[31:24];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_cpl_bus
    assign cpl_hit2[p] = (p != PORT) && tdy_bus_below(
        cpl_bus2, i_glb_ctl.root_bus, i_bridge[p].sec_bus, i_bridge[p].sub_bus
    );
  end

  assign len_bad2 = (b2_rcv_dws_r != h2_exp_dws_r) || (b2_rcv_dws_r != DW_CNT_W'(h2_stp_len_r));

  // STAGE 2 REGISTERS
  logic                               b3_valid_r;
  beat_t                              b3_r;
  logic                               b3_len_bad_r;
  logic                               b3_ecrc_bad_r;
  tdy_tlp_hdr_t                       h3_hdr_r;
  logic          [       LINES_W-1:0] h3_lines_r;
  tdy_fc_type_e                       h3_fc_type_r;
  logic                               h3_malformed_r;
  logic                               h3_type_ur_r;
  logic                               h3_at_bad_r;
  logic                               h3_bme_ur_r;
  logic                               h3_src_bad_r;
  logic                               h3_is_wr_r;
  logic                               h3_is_msg_r;
  logic                               h3_is_cpl_r;
  tdy_route_e                         h3_msg_route_r;
  tdy_severity_e                      h3_err_msg_sev_r;
  logic                               h3_msi_hit_r;
  logic          [NUM_IN_WINDOWS-1:0] h3_in_hit_r;
  logic          [     NUM_PORTS-1:0] h3_bridge_hit_r;
  logic          [     NUM_PORTS-1:0] h3_cpl_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      b3_valid_r <= 1'b0;
    end else begin
      b3_valid_r <= b2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b2_valid_r) begin
      b3_r <= b2_r;
      b3_len_bad_r <= len_bad2;
      // A prefix has no TD bit, so a prefixed TLP is left to the malformed check
      b3_ecrc_bad_r <= ECRC_EN && h2_hdr_r.dw0.td && (h2_hdr_r.dw0.fmt != FMT_PREFIX) && ecrc_bad;
    end
    if (b2_valid_r && b2_r.sop) begin
      h3_hdr_r <= h2_hdr_r;
      h3_lines_r <= h2_lines_r;
      h3_fc_type_r <= h2_fc_type_r;
      h3_malformed_r <= h2_malformed_r;
      h3_type_ur_r <= h2_type_ur_r;
      h3_at_bad_r <= h2_at_bad_r;
      h3_bme_ur_r <= h2_bme_ur_r;
      h3_src_bad_r <= h2_src_bad_r;
      h3_is_wr_r <= h2_is_wr_r;
      h3_is_msg_r <= h2_is_msg_r;
      h3_is_cpl_r <= h2_is_cpl_r;
      h3_msg_route_r <= h2_msg_route_r;
      h3_err_msg_sev_r <= h2_err_msg_sev_r;
      h3_msi_hit_r <= msi_hit2;
      h3_in_hit_r <= in_hit2;
      h3_bridge_hit_r <= bridge_hit2;
      h3_cpl_hit_r <= cpl_hit2;
    end
  end

  // STAGE 3: ROUTE
  logic acs_redirect;
  logic acs_egress_on;
  logic translation_block;
  logic [NUM_PORTS-1:0] peer_hit;
  logic [PORT_W-1:0] peer_port;
  logic peer_any;
  logic [PORT_W-1:0] cpl_port;
  tdy_route_e cpl_route;
  logic route_acs;
  tdy_route_e mem_route;
  tdy_route_e route_base;

  assign acs_redirect = P2P_EN && i_port_ctl.acs_ctl[2];
  assign acs_egress_on = P2P_EN && i_port_ctl.acs_ctl[6];
  assign translation_block = P2P_EN && i_port_ctl.acs_ctl[1];

  always_comb begin
    peer_hit = '0;
    if (P2P_EN) begin
      peer_hit = h3_bridge_hit_r;
      peer_hit[PORT] = 1'b0;
    end
  end

  assign peer_any = |peer_hit;

  always_comb begin
    peer_port = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (peer_hit[p]) begin
        peer_port = PORT_W'(p);
      end
    end
  end

  always_comb begin
    cpl_port = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (h3_cpl_hit_r[p]) begin
        cpl_port = PORT_W'(p);
      end
    end
  end

  assign cpl_route = (P2P_EN && |h3_cpl_hit_r) ? tdy_route_e'(4'(ROUTE_PEER0) + 4'(cpl_port))
      : ROUTE_CPL;

  always_comb begin
    route_acs = 1'b0;
    if (h3_msi_hit_r) begin
      mem_route = h3_is_wr_r ? ROUTE_MSI : ROUTE_UR;
    end else if (peer_any && !acs_redirect) begin
      if (acs_egress_on && i_port_ctl.acs_egress[peer_port]) begin
        mem_route = ROUTE_UR;
        route_acs = 1'b1;
      end else if (!i_port_up[peer_port]) begin
        mem_route = ROUTE_UR;
      end else begin
        mem_route = tdy_route_e'(4'(ROUTE_PEER0) + 4'(peer_port));
      end
    end else if (h3_bridge_hit_r[PORT] && !peer_any) begin
      mem_route = ROUTE_UR;
    end else if (|h3_in_hit_r) begin
      mem_route = h3_is_wr_r ? ROUTE_HOST_WRITE : ROUTE_HOST_READ;
    end else begin
      mem_route = ROUTE_UR;
    end
  end

  always_comb begin
    if (h3_is_cpl_r) begin
      route_base = cpl_route;
    end else if (h3_is_msg_r) begin
      route_base = h3_msg_route_r;
    end else if (h3_type_ur_r || h3_bme_ur_r || h3_at_bad_r) begin
      route_base = ROUTE_UR;
    end else begin
      route_base = mem_route;
    end
  end

  // STAGE 3: ERROR CLASS
  err_kind_e err_kind;
  logic [31:0] err_bit;
  logic acs_violation;
  logic ur_error;
  logic poisoned;
  tdy_route_e route_final;
  logic is_end;
  logic accepted;
  logic trigger;  // also read by the fence proof harness

  assign is_end = b3_valid_r && b3_r.eop;
  assign accepted = is_end && b3_r.ok;

  assign acs_violation = h3_src_bad_r || (h3_at_bad_r && translation_block) || route_acs;
  assign ur_error = (route_base == ROUTE_UR) && !acs_violation;
  assign poisoned = h3_hdr_r.dw0.ep || b3_ecrc_bad_r;

  always_comb begin
    if (b3_ecrc_bad_r) begin
      err_kind = ERR_ECRC;
    end else if (h3_malformed_r || b3_len_bad_r) begin
      err_kind = ERR_MALFORMED;
    end else if (acs_violation) begin
      err_kind = ERR_ACS;
    end else if (ur_error) begin
      err_kind = ERR_UR;
    end else if (h3_hdr_r.dw0.ep) begin
      err_kind = ERR_POISONED;
    end else begin
      err_kind = ERR_NONE;
    end
  end

  always_comb begin
    err_bit = '0;
    case (err_kind)
      ERR_ECRC: err_bit[UNC_ECRC] = 1'b1;
      ERR_MALFORMED: err_bit[UNC_MALFORMED] = 1'b1;
      ERR_ACS: err_bit[UNC_ACS] = 1'b1;
      ERR_UR: err_bit[UNC_UR] = 1'b1;
      ERR_POISONED: err_bit[UNC_POISONED] = 1'b1;
      default: err_bit = '0;
    endcase
  end

  // STAGE 3: OUTCOME AND FENCE
  tdy_inb_chk_fence u_fence (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dl_up         (i_dl_up),
      .i_unc_mask      (i_port_ctl.unc_mask),
      .i_unc_severity  (i_port_ctl.unc_severity),
      .i_dpc_trigger_en(i_port_ctl.dpc_trigger_en),
      .i_accepted      (accepted),
      .i_err_bit       (err_bit),
      .i_fc_type       (h3_fc_type_r),
      .i_route         (route_base),
      .i_err_msg_sev   (h3_err_msg_sev_r),
      .i_hdr           (h3_hdr_r),
      .o_route         (route_final),
      .o_trigger       (trigger),
      .o_commit        (o_commit),
      .o_ovf_trigger_en(o_ovf_trigger_en),
      .i_fence_close   (i_fence_close),
      .i_ovf_fence     (i_ovf_fence),
      .i_fence_release (i_fence_release),
      .o_fence         (o_fence),
      .o_dpc_trigger   (o_dpc_trigger),
      .o_dpc_reason    (o_dpc_reason),
      .o_err_evt       (o_err_evt),
      .o_err_msg_valid (o_err_msg_valid),
      .o_err_msg       (o_err_msg)
  );

  // OUTPUTS
  beat_t out_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      o_beat_valid <= 1'b0;
    end else begin
      o_beat_valid <= b3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b3_valid_r) begin
      out_beat_r <= b3_r;
      o_desc.fc_type <= h3_fc_type_r;
      o_desc.route <= route_final;
      o_desc.poisoned <= poisoned;
      o_desc.lines <= h3_lines_r;
      o_desc.hdr <= h3_hdr_r;
    end
  end

  // Bits above the beat width stay zero.
  assign o_beat = '{
          sop: out_beat_r.sop,
          eop: out_beat_r.eop,
          ok: out_beat_r.ok,
          end_dw: LINK_END_W'(out_beat_r.end_dw),
          data: LINK_W'(out_beat_r.data)
      };

  // ASSERTIONS
`ifndef SYNTHESIS
  if (BEAT_W < LINK_W) begin : g_end_check
    a_end_in_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      i_rx_valid && i_rx.eop |-> int'(i_rx.end_dw) < BEAT_DWORDS);
  end

  a_sop_outside_tlp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
    i_rx_valid && i_rx.sop |-> !in_pkt_r);

  a_commit_on_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_commit |-> o_beat_valid && o_beat.eop && o_beat.ok);

  a_trigger_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trigger |=> o_fence && o_dpc_trigger);

  a_cpl_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b3_valid_r && h3_is_cpl_r |-> route_base == ROUTE_CPL
        || route_base != tdy_route_e'(4'(ROUTE_PEER0) + 4'(PORT)) && P2P_EN != 1'b0);
`endif

endmodule
