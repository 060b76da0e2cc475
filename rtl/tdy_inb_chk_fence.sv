// Outcome of a checked TLP: drop or refusal by error, containment trigger, fence and error log.
module tdy_inb_chk_fence
  import tdy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,

    // CONTROL
    input logic [31:0] i_unc_mask,
    input logic [31:0] i_unc_severity,
    input logic [ 1:0] i_dpc_trigger_en,

    // CHECKED TLP, WITH ITS END BEAT
    input logic          i_accepted,   // end beat of a TLP the link layer accepted
    input logic   [31:0] i_err_bit,    // the one error found, if any
    input tdy_fc_type_e  i_fc_type,
    input tdy_route_e    i_route,      // route before errors
    input tdy_severity_e i_err_msg_sev,
    input tdy_tlp_hdr_t  i_hdr,

    output tdy_route_e o_route,
    output logic       o_trigger,   // this TLP closes the fence
    output logic       o_commit,    // registered, with the end beat of tdy_inb_chk
    output logic       o_ovf_trigger_en,

    // CONTAINMENT
    input  logic            i_fence_close,
    input  logic            i_ovf_fence,
    input  logic            i_fence_release,
    output logic            o_fence,
    output logic            o_dpc_trigger,
    output tdy_dpc_reason_e o_dpc_reason,

    // ERROR LOG
    output tdy_err_evt_t o_err_evt,
    output logic         o_err_msg_valid,
    output tdy_err_msg_t o_err_msg
);

  logic [31:0] mask_r;  // local copies for the trigger
  logic [31:0] severity_r;
  logic [ 1:0] dpc_en_r;
  logic        fence_r;
  logic        err_any;
  logic        drop;
  logic        fence_open;
  logic        err_trigger;
  logic        msg_trigger;
  logic        trigger;
  logic        commit;

  assign err_any = (i_err_bit != '0);
  assign fence_open = !fence_r && !i_fence_close && !i_ovf_fence;

  // OUTCOME BY ERROR AND FLOW-CONTROL TYPE
  always_comb begin
    drop = 1'b0;
    o_route = i_route;
    if (i_err_bit[UNC_MALFORMED] || i_route == ROUTE_DROP) begin
      drop = 1'b1;
    end else if (err_any) begin
      case (i_fc_type)
        FC_P: drop = 1'b1;
        FC_NP: o_route = ROUTE_UR;
        default: o_route = i_route;
      endcase
    end
  end

  // CONTAINMENT TRIGGER
  assign err_trigger = (dpc_en_r != 2'd0)
      && |(i_err_bit & ~mask_r & (severity_r | {32{dpc_en_r[1]}}));
  assign msg_trigger = (dpc_en_r != 2'd0) && !err_any
      && ((i_err_msg_sev == SEV_FATAL) || (i_err_msg_sev == SEV_NONFATAL && dpc_en_r[1]));
  assign trigger = i_accepted && fence_open && (err_trigger || msg_trigger);
  assign commit = i_accepted && fence_open && !trigger && !drop;
  assign o_trigger = trigger;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '0;
      severity_r <= '0;
      dpc_en_r <= '0;
      o_ovf_trigger_en <= 1'b0;
    end else begin
      mask_r <= i_unc_mask;
      severity_r <= i_unc_severity;
      dpc_en_r <= i_dpc_trigger_en;
      o_ovf_trigger_en <= (dpc_en_r != 2'd0) && !mask_r[UNC_RX_OVERFLOW]
          && (severity_r[UNC_RX_OVERFLOW] || dpc_en_r[1]);
    end
  end

  // FENCE
  tdy_dpc_reason_e trigger_reason;

  always_comb begin
    if (trigger && msg_trigger) begin
      trigger_reason = (i_err_msg_sev == SEV_FATAL) ? DPC_ERR_FATAL : DPC_ERR_NONFATAL;
    end else begin
      trigger_reason = DPC_UNC_ERROR;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_r <= 1'b0;
      o_dpc_trigger <= 1'b0;
      o_dpc_reason <= DPC_UNC_ERROR;
    end else begin
      if (trigger || i_fence_close || i_ovf_fence) begin
        fence_r <= 1'b1;
      end else if (i_fence_release) begin
        fence_r <= 1'b0;
      end
      o_dpc_trigger <= trigger || i_ovf_fence;
      o_dpc_reason  <= trigger_reason;
    end
  end

  assign o_fence = fence_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      o_commit <= 1'b0;
    end else begin
      o_commit <= commit;
    end
  end

  // ERROR LOG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_evt <= '0;
      o_err_msg_valid <= 1'b0;
      o_err_msg <= '0;
    end else begin
      o_err_evt.cor <= '0;
      o_err_evt.advisory <= 1'b0;
      o_err_evt.unc <= (i_accepted && fence_open) ? i_err_bit : '0;
      o_err_evt.hdr_valid <= i_accepted && fence_open && err_any;
      if (i_accepted && fence_open && err_any) begin
        o_err_evt.hdr <= i_hdr;
      end
      o_err_msg_valid <= i_accepted && fence_open && (i_err_msg_sev != SEV_NONE) && !err_any;
      o_err_msg.severity <= i_err_msg_sev;
      o_err_msg.source_id <= i_hdr.dw1[31:16];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_error_in :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_err_bit));

  a_no_commit_fenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_r |-> !commit);

  a_fence_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_r && !i_fence_release |=> fence_r);

  a_trigger_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trigger |=> fence_r && o_dpc_trigger);

  // Fence invariant: no TLP is committed into the receive buffer in the cycle
  // after the fence was closed, the triggering TLP included. The one-expression
  // form (a_fence_invariant) is below, for the proof in formal/fence.
  a_fence_blocks_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fence_r || trigger |=> !o_commit);

  a_release_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fence_release && !(trigger || i_fence_close || i_ovf_fence) |=> !fence_r);

  a_one_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_err_evt.unc));

  a_no_error_unless_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_accepted |=> o_err_evt.unc == '0 && !o_err_msg_valid);
`endif

  // Fence properties of the proof in formal/fence, one expression each, also
  // run in simulation
`ifdef FORMAL
  `define TDY_INB_CHK_PROOF
`elsif SYNTHESIS
`else
  `define TDY_INB_CHK_PROOF
`endif
`ifdef TDY_INB_CHK_PROOF
  logic fence_past_r;  // fence closed or a TLP triggered one cycle ago
  logic close_past_r;  // any close request one cycle ago
  logic release_past_r;
  logic fence_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_past_r   <= 1'b0;
      close_past_r   <= 1'b0;
      release_past_r <= 1'b0;
      fence_prev_r   <= 1'b0;
    end else begin
      fence_past_r   <= fence_r || trigger;
      close_past_r   <= trigger || i_fence_close || i_ovf_fence;
      release_past_r <= i_fence_release;
      fence_prev_r   <= fence_r;
    end
  end

  a_fence_invariant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_commit && fence_past_r));

  a_trigger_not_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(trigger && commit));

  a_fence_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !close_past_r || fence_r);

  a_fence_opens_on_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(fence_prev_r && !fence_r) || release_past_r);
  `undef TDY_INB_CHK_PROOF
`endif

endmodule
