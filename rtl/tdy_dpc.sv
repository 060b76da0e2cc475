// Downstream port containment of one root port: trigger, link disable, flush status and release.
module tdy_dpc
  import tdy_pkg::*;
  import tdy_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // TRIGGERS
    input logic            i_chk_trigger,  // pulse, fence already closed by the check stage
    input tdy_dpc_reason_e i_chk_reason,
    input logic            i_err_trigger,  // pulse of tdy_err
    input tdy_dpc_reason_e i_err_reason,
    input logic            i_stall,        // pulse, transmit stall in tdy_ord_tx

    // verilator lint_off UNUSEDSIGNAL
    // Only TRIGGER_EN and INT_EN are used here; CPL_CA goes to the peer router.
    input tdy_port_ctl_t i_port_ctl,
    // verilator lint_on UNUSEDSIGNAL
    input tdy_reg_wr_t   i_reg_wr,

    // FLUSH PROGRESS
    input logic i_link_up,    // from the MAC
    input logic i_walk_busy,  // tdy_tag flush walk running
    input logic i_inb_idle,   // no AXI burst of the port outstanding
    input logic i_p2p_busy,   // synthesized peer completions still held

    output logic            o_contained,
    output logic            o_flush,          // tdy_tag flush request
    output tdy_rsp_status_e o_flush_status,
    output logic            o_link_disable,
    output logic            o_fence_close,    // pulse
    output logic            o_fence_release,  // pulse
    output tdy_dpc_sts_t    o_status,
    output logic            o_irq
);

  // The stall flush waits for the two stages of tdy_err, so a stall that
  // triggers containment starts its walk with the containment status.
  localparam int unsigned STALL_DELAY = 2;

  // Earlier in this list wins when triggers meet in one cycle
  function automatic logic [2:0] reason_rank(input tdy_dpc_reason_e reason);
    unique case (reason)
      DPC_ERR_FATAL:     return 3'd0;
      DPC_ERR_NONFATAL:  return 3'd1;
      DPC_SURPRISE_DOWN: return 3'd2;
      DPC_TX_STALL:      return 3'd3;
      DPC_UNC_ERROR:     return 3'd4;
      default:           return 3'd5;
    endcase
  endfunction

  // SOFTWARE WRITES
  logic sw_trigger;
  logic release_write;

  assign sw_trigger = i_reg_wr.valid && (i_reg_wr.offset == PORT_DPC_CTL) && i_reg_wr.data[8]
      && (i_port_ctl.dpc_trigger_en != 2'd0);
  assign release_write = i_reg_wr.valid && (i_reg_wr.offset == PORT_DPC_STATUS) && i_reg_wr.data[0];

  // TRIGGER MERGE
  logic            any_trigger;
  tdy_dpc_reason_e trigger_reason;

  assign any_trigger = i_chk_trigger || i_err_trigger || sw_trigger;

  always_comb begin
    trigger_reason = DPC_SOFTWARE;
    if (i_err_trigger) begin
      trigger_reason = i_err_reason;
    end
    if (i_chk_trigger && (!i_err_trigger || reason_rank(
            i_chk_reason
        ) < reason_rank(
            i_err_reason
        ))) begin
      trigger_reason = i_chk_reason;
    end
  end

  // STATUS
  logic            status_r;
  logic            status_nxt;
  tdy_dpc_reason_e reason_r;
  logic            busy_r;
  logic            accept;
  logic            release_accept;

  assign accept = any_trigger && !status_r;
  assign release_accept = release_write && status_r && !busy_r;
  assign status_nxt = accept || (status_r && !release_accept);

  // BUSY
  // The tag table sees the flush request from T + 1, so from T + 2 on a cycle
  // without a walk means every request outstanding at the trigger has been
  // answered. A walk already running at the trigger counts, because no
  // request is allocated while it runs.
  logic walk_armed_r;
  logic walk_done_r;
  logic settled;

  assign settled = (walk_done_r || (walk_armed_r && !i_walk_busy)) && i_inb_idle && !i_p2p_busy
      && !i_link_up;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r     <= 1'b0;
      reason_r     <= DPC_UNC_ERROR;
      busy_r       <= 1'b0;
      walk_armed_r <= 1'b0;
      walk_done_r  <= 1'b0;
    end else begin
      status_r <= status_nxt;

      if (accept) begin
        reason_r     <= trigger_reason;
        busy_r       <= 1'b1;
        walk_armed_r <= 1'b0;
        walk_done_r  <= 1'b0;
      end else begin
        if (release_accept) begin
          reason_r <= DPC_UNC_ERROR;
        end
        if (busy_r && settled) begin
          busy_r <= 1'b0;
        end
        if (status_r) begin
          walk_armed_r <= 1'b1;
        end
        if (walk_armed_r && !i_walk_busy) begin
          walk_done_r <= 1'b1;
        end
      end
    end
  end

  // FLUSH AND FENCE
  logic [STALL_DELAY-1:0] stall_pipe_r;
  logic                   flush_r;
  logic                   fence_close_r;
  logic                   fence_release_r;
  logic                   irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_pipe_r    <= '0;
      flush_r         <= 1'b0;
      fence_close_r   <= 1'b0;
      fence_release_r <= 1'b0;
      irq_r           <= 1'b0;
    end else begin
      stall_pipe_r    <= {stall_pipe_r[STALL_DELAY-2:0], i_stall};
      flush_r         <= stall_pipe_r[STALL_DELAY-1] || status_nxt;
      fence_close_r   <= accept;
      fence_release_r <= release_accept;
      irq_r           <= status_nxt && i_port_ctl.dpc_int_en;
    end
  end

  // OUTPUTS
  assign o_contained     = status_r;
  assign o_flush         = flush_r;
  assign o_flush_status  = status_r ? RSP_CONTAINED : RSP_UR;
  assign o_link_disable  = status_r;
  assign o_fence_close   = fence_close_r;
  assign o_fence_release = fence_release_r;
  assign o_irq           = irq_r;

  always_comb begin
    o_status                = '0;
    o_status.trigger_status = status_r;
    o_status.reason         = reason_r;
    o_status.busy           = busy_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_disable_while_contained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) status_r |-> o_link_disable);

  a_release_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fence_release |-> !busy_r);

  a_reason_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    status_r && !release_accept |=> status_r && $stable(
      reason_r
  ));

  // A trigger while contained changes nothing
  a_trigger_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    status_r && any_trigger && !release_accept
    |=> status_r && $stable(
      reason_r
  ) && !$rose(
      busy_r
  ) && !o_fence_close);

  a_busy_only_contained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> status_r);

  a_fence_close_on_trigger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fence_close |-> status_r && busy_r);

  a_status_falls_on_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    status_r && !status_nxt |=> o_fence_release);

  a_flush_while_contained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    status_r |-> o_flush && (o_flush_status == RSP_CONTAINED));

  a_reason_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(reason_r) <= 32'(DPC_SOFTWARE));
`endif

  // Fence properties of the proof in formal/fence, one expression each, also
  // run in simulation
`ifdef FORMAL
  `define TDY_DPC_PROOF
`elsif SYNTHESIS
`else
  `define TDY_DPC_PROOF
`endif
`ifdef TDY_DPC_PROOF
  logic accept_past_r;
  logic release_past_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_past_r  <= 1'b0;
      release_past_r <= 1'b0;
    end else begin
      accept_past_r  <= accept;
      release_past_r <= release_accept;
    end
  end

  // The fence opens only on a release write accepted while BUSY was clear
  a_release_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_fence_release || release_past_r);

  a_close_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_fence_close || accept_past_r);
  `undef TDY_DPC_PROOF
`endif

endmodule
