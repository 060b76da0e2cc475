// Proof harness of the containment fence: check stage, receive buffer and containment unit of one port at small sizes.
module tdy_fence_fv
  import tdy_pkg::*;
#(
    parameter int unsigned NUM_PORTS_FV = 2,
    parameter int unsigned BEAT_W = MAC_W  // check stage and receive buffer
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_dl_up,
    input logic                               i_rx_valid,
    input tdy_rx_beat_t                       i_rx,
    input tdy_glb_ctl_t                       i_glb_ctl,
    input tdy_port_ctl_t                      i_port_ctl,
    input tdy_bridge_cfg_t [NUM_PORTS_FV-1:0] i_bridge,
    input logic            [NUM_PORTS_FV-1:0] i_port_up,
    input logic                               i_cpl_fence_close,
    input logic                               i_err_trigger,
    input tdy_dpc_reason_e                    i_err_reason,
    input logic                               i_stall,
    input tdy_reg_wr_t                        i_reg_wr,
    input logic                               i_link_up,
    input logic                               i_walk_busy,
    input logic                               i_inb_idle,
    input logic                               i_p2p_busy,
    input logic                               i_p_ready,
    input logic                               i_np_ready,
    input logic                               i_cpl_ready
);

  // CHECK STAGE
  logic            chk_valid;
  tdy_rx_beat_t    chk_beat;
  tdy_rx_desc_t    chk_desc;
  logic            chk_commit;
  logic            ovf_trigger_en;
  logic            ovf_fence;
  logic            fence;
  logic            chk_dpc_trigger;
  tdy_dpc_reason_e chk_dpc_reason;
  logic            dpc_fence_close;
  logic            dpc_fence_release;

  tdy_inb_chk #(
      .BEAT_W   (BEAT_W),
      .NUM_PORTS(NUM_PORTS_FV),
      .PORT     (0),
      .P2P_EN   (1'b1),
      .ECRC_EN  (1'b0)
  ) u_chk (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dl_up         (i_dl_up),
      .i_rx_valid      (i_rx_valid),
      .i_rx            (i_rx),
      .o_beat_valid    (chk_valid),
      .o_beat          (chk_beat),
      .o_desc          (chk_desc),
      .o_commit        (chk_commit),
      .o_ovf_trigger_en(ovf_trigger_en),
      .i_ovf_fence     (ovf_fence),
      .i_glb_ctl       (i_glb_ctl),
      .i_port_ctl      (i_port_ctl),
      .i_bridge        (i_bridge),
      .i_port_up       (i_port_up),
      .i_fence_close   (i_cpl_fence_close | dpc_fence_close),
      .i_fence_release (dpc_fence_release),
      .o_fence         (fence),
      .o_dpc_trigger   (chk_dpc_trigger),
      .o_dpc_reason    (chk_dpc_reason),
      .o_err_evt       (),
      .o_err_msg_valid (),
      .o_err_msg       ()
  );

  // RECEIVE BUFFER
  // Eight lines: three posted, two non-posted and three completion lines
  logic         p_valid;
  tdy_rx_line_t p_line;
  logic         np_valid;
  tdy_rx_line_t np_line;
  logic         cpl_valid;
  tdy_rx_line_t cpl_line;

  tdy_rxq #(
      .BEAT_W             (BEAT_W),
      .LINES              (8),
      .ADV_P_HDR          (2),
      .ADV_P_DATA         (4),
      .ADV_NP_HDR         (2),
      .ADV_NP_DATA        (2),
      .ADV_CPL_HDR        (2),
      .ADV_CPL_DATA       (4),
      .MAX_PAYLOAD_CREDITS(4),
      .STAMP_W            (8)
  ) u_rxq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dl_up         (i_dl_up),
      .i_beat_valid    (chk_valid),
      .i_beat          (chk_beat),
      .i_desc          (chk_desc),
      .i_commit        (chk_commit),
      .i_ovf_trigger_en(ovf_trigger_en),
      .o_ovf_fence     (ovf_fence),
      .o_fc_return     (),
      .o_p_valid       (p_valid),
      .o_p             (p_line),
      .i_p_ready       (i_p_ready),
      .o_np_valid      (np_valid),
      .o_np            (np_line),
      .o_np_stamp      (),
      .o_np_retired    (),
      .o_np_issued     (),
      .i_np_ready      (i_np_ready),
      .o_cpl_valid     (cpl_valid),
      .o_cpl           (cpl_line),
      .o_cpl_stamp     (),
      .o_cpl_retired   (),
      .o_cpl_issued    (),
      .i_cpl_ready     (i_cpl_ready),
      .i_retire_seq    ('0),
      .i_issue_seq     ('0),
      .o_err_evt       ()
  );

  // CONTAINMENT
  // Wired as in tdy_port: an error found by tdy_cpl closes the fence and is
  // a trigger of its own.
  logic dpc_trigger;

  assign dpc_trigger = chk_dpc_trigger | i_cpl_fence_close;

  tdy_dpc u_dpc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chk_trigger  (dpc_trigger),
      .i_chk_reason   (chk_dpc_trigger ? chk_dpc_reason : DPC_UNC_ERROR),
      .i_err_trigger  (i_err_trigger),
      .i_err_reason   (i_err_reason),
      .i_stall        (i_stall),
      .i_port_ctl     (i_port_ctl),
      .i_reg_wr       (i_reg_wr),
      .i_link_up      (i_link_up),
      .i_walk_busy    (i_walk_busy),
      .i_inb_idle     (i_inb_idle),
      .i_p2p_busy     (i_p2p_busy),
      .o_contained    (),
      .o_flush        (),
      .o_flush_status (),
      .o_link_disable (),
      .o_fence_close  (dpc_fence_close),
      .o_fence_release(dpc_fence_release),
      .o_status       (),
      .o_irq          ()
  );

  // ENVIRONMENT
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    assume (i_rst_n == !init_r);
  end

  // CONTAINMENT WINDOW
  // A containment starts with the TLP that the check stage finds at the
  // trigger severity, with a receiver overflow at that severity, or with any
  // other trigger that tdy_dpc accepts. It ends when tdy_dpc accepts the
  // release write. Nothing is committed from the cycle after a triggering
  // TLP or overflow, and from two cycles after any other trigger, since
  // TLPs already in cycle 3 at the trigger may still commit.
  logic chk_trigger;
  logic ovf_trigger;
  logic dpc_accept;
  logic release_accept;
  logic accept_r;
  logic ovf_r;
  logic release_r;
  logic release2_r;
  logic fence_prev_r;
  logic commit_window_r;
  logic fence_window_r;

  assign chk_trigger = u_chk.trigger;
  assign ovf_trigger = u_rxq.u_wr.overflow && ovf_trigger_en;
  assign dpc_accept = u_dpc.accept;
  assign release_accept = u_dpc.release_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_r <= 1'b0;
      ovf_r <= 1'b0;
      release_r <= 1'b0;
      release2_r <= 1'b0;
      fence_prev_r <= 1'b0;
      commit_window_r <= 1'b0;
      fence_window_r <= 1'b0;
    end else begin
      accept_r <= dpc_accept;
      ovf_r <= ovf_trigger;
      release_r <= release_accept;
      release2_r <= release_r;
      fence_prev_r <= fence;
      commit_window_r <= chk_trigger || ovf_trigger || accept_r ||
          (commit_window_r && !release_accept);
      fence_window_r <= chk_trigger || ovf_r || accept_r || (fence_window_r && !release_accept);
    end
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      // No TLP is committed into the receive buffer during a containment
      assert (!(commit_window_r && (u_rxq.u_wr.o_dq_push != '0)));

      // The fence is closed during a containment and opens only in the
      // second cycle after tdy_dpc accepted a release
      assert (!fence_window_r || fence);
      assert (!(fence_prev_r && !fence) || release2_r);

      // The read side of tdy_rxq starts only committed TLPs, and its heads
      // pass on only TLPs the read side started (a_read_committed and
      // a_head_started in tdy_rxq), so no TLP from behind the fence reaches
      // tdy_ord_rx and the host or peer targets behind it.
    end
  end

  // INDUCTION INVARIANTS
  // Queue pointers agree with the counts, as tdy_fifo checks in simulation.
  // Head queues hold three entries.
  localparam int unsigned HEAD_DEPTH = 3;

  function automatic logic ptrs_ok(input logic [1:0] wptr, input logic [1:0] rptr,
                                   input logic [1:0] count);
    logic [1:0] used;
    used = (wptr >= rptr) ? wptr - rptr : wptr + 2'(HEAD_DEPTH) - rptr;
    return (wptr < 2'(HEAD_DEPTH)) && (rptr < 2'(HEAD_DEPTH)) &&
        ((count == 2'(HEAD_DEPTH)) ? (wptr == rptr) : (count == used));
  endfunction

  // The same for the descriptor queues, two entries each at this size
  function automatic logic dq_ok(input logic wptr, input logic rptr, input logic [1:0] count);
    return (count == 2'd2) ? (wptr == rptr) : (count == 2'(wptr ^ rptr));
  endfunction

  // A containment always has the fence closed or closing, and the ghost
  // release delay follows the pulse of tdy_dpc.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (u_dpc.status_r == 1'b0 || fence || dpc_fence_close);
      assert (release_r == dpc_fence_release);
      assert (!commit_window_r || fence || ovf_fence);
      assert (dq_ok(
          u_rxq.u_desc.g_dq[0].u_dq.wptr_r,
          u_rxq.u_desc.g_dq[0].u_dq.rptr_r,
          u_rxq.u_desc.g_dq[0].u_dq.count_r
      ));
      assert (dq_ok(
          u_rxq.u_desc.g_dq[1].u_dq.wptr_r,
          u_rxq.u_desc.g_dq[1].u_dq.rptr_r,
          u_rxq.u_desc.g_dq[1].u_dq.count_r
      ));
      assert (dq_ok(
          u_rxq.u_desc.g_dq[2].u_dq.wptr_r,
          u_rxq.u_desc.g_dq[2].u_dq.rptr_r,
          u_rxq.u_desc.g_dq[2].u_dq.count_r
      ));
      assert (ptrs_ok(
          u_rxq.u_head.g_head[0].u_head.wptr_r,
          u_rxq.u_head.g_head[0].u_head.rptr_r,
          u_rxq.u_head.g_head[0].u_head.count_r
      ));
      assert (ptrs_ok(
          u_rxq.u_head.g_head[1].u_head.wptr_r,
          u_rxq.u_head.g_head[1].u_head.rptr_r,
          u_rxq.u_head.g_head[1].u_head.count_r
      ));
      assert (ptrs_ok(
          u_rxq.u_head.g_head[2].u_head.wptr_r,
          u_rxq.u_head.g_head[2].u_head.rptr_r,
          u_rxq.u_head.g_head[2].u_head.count_r
      ));
    end
  end

  // REACHABILITY
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      cover (u_rxq.u_wr.store);
      cover (chk_trigger);
      cover (commit_window_r && release_accept);
      cover (fence_window_r && u_rxq.head_first_pop != '0);
      cover (ovf_trigger);
      cover (fence_prev_r && !fence);
    end
  end

endmodule
