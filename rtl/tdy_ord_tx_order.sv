// Ordering barriers that hold NP and CPL TLPs behind the P TLPs queued before them.
module tdy_ord_tx_order
  import tdy_pkg::*;
  import tdy_ord_tx_pkg::*;
#(
    parameter int unsigned P_HDRS   = 16,
    parameter int unsigned NP_HDRS  = 8,
    parameter int unsigned CPL_HDRS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,  // flush or stall drop of the queues

    input logic [NUM_FC_TYPES-1:0] i_enq,     // first line kept by each queue
    input logic                    i_enq_ro,  // with a CPL enqueue, relaxed ordering
    input logic [NUM_FC_TYPES-1:0] i_grant,

    output logic [ $clog2(NP_HDRS+1)-1:0] o_np_free,  // NP heads no P TLP holds back
    output logic [$clog2(CPL_HDRS+1)-1:0] o_cpl_free
);

  localparam int unsigned SLOT_IDX_W = $clog2(P_HDRS);
  localparam int unsigned SLOTS = 1 << SLOT_IDX_W;
  localparam int unsigned SLOT_W = SLOT_IDX_W + 1;
  localparam int unsigned NP_CNT_W = $clog2(NP_HDRS + 1);
  localparam int unsigned CPL_CNT_W = $clog2(CPL_HDRS + 1);

  // SLOTS
  // Every P TLP owns a slot from its first line until it is granted. A NP or
  // CPL TLP that arrives behind queued P TLPs is counted on the newest slot
  // and becomes free when that slot is granted. Free TLPs always form the
  // front of their queue, because slots are granted in order.
  logic [SLOT_W-1:0] p_tail_r;
  logic [SLOT_W-1:0] p_head_r;
  logic [SLOTS-1:0][NP_CNT_W-1:0] np_attach_r;
  logic [SLOTS-1:0][CPL_CNT_W-1:0] cpl_attach_r;
  logic [NP_CNT_W-1:0] np_free_r;
  logic [CPL_CNT_W-1:0] cpl_free_r;
  logic [CPL_CNT_W-1:0] cpl_wait_r;
  logic [SLOT_IDX_W-1:0] cpl_last_slot_r;

  logic [SLOT_W-1:0] p_ahead;
  logic [SLOT_IDX_W-1:0] tail_slot;
  logic [SLOT_IDX_W-1:0] head_slot;
  logic [NP_CNT_W-1:0] np_freed;
  logic [CPL_CNT_W-1:0] cpl_freed;
  logic [CPL_CNT_W-1:0] cpl_wait_left;
  logic np_attach;
  logic np_enq_free;
  logic cpl_attach;
  logic cpl_enq_free;
  logic [SLOT_IDX_W-1:0] cpl_slot;

  always_comb begin
    p_ahead = p_tail_r - p_head_r - SLOT_W'(i_grant[Q_P]);
    tail_slot = SLOT_IDX_W'(p_tail_r - 1'b1);
    head_slot = SLOT_IDX_W'(p_head_r);
    np_freed = i_grant[Q_P] ? np_attach_r[head_slot] : '0;
    cpl_freed = i_grant[Q_P] ? cpl_attach_r[head_slot] : '0;
    cpl_wait_left = cpl_wait_r - cpl_freed;

    np_attach = i_enq[Q_NP] && (p_ahead != '0);
    np_enq_free = i_enq[Q_NP] && (p_ahead == '0);

    // An RO completion may pass P TLPs but not the completions ahead of it,
    // so it waits on the slot of the newest waiting completion, if any.
    if (i_enq_ro) begin
      cpl_attach = i_enq[Q_CPL] && (cpl_wait_left != '0);
      cpl_slot   = cpl_last_slot_r;
    end else begin
      cpl_attach = i_enq[Q_CPL] && (p_ahead != '0);
      cpl_slot   = tail_slot;
    end
    cpl_enq_free = i_enq[Q_CPL] && !cpl_attach;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      p_tail_r        <= '0;
      p_head_r        <= '0;
      np_attach_r     <= '0;
      cpl_attach_r    <= '0;
      np_free_r       <= '0;
      cpl_free_r      <= '0;
      cpl_wait_r      <= '0;
      cpl_last_slot_r <= '0;
    end else begin
      p_tail_r   <= p_tail_r + SLOT_W'(i_enq[Q_P]);
      p_head_r   <= p_head_r + SLOT_W'(i_grant[Q_P]);
      np_free_r  <= np_free_r + np_freed + NP_CNT_W'(np_enq_free) - NP_CNT_W'(i_grant[Q_NP]);
      cpl_free_r <= cpl_free_r + cpl_freed + CPL_CNT_W'(cpl_enq_free) - CPL_CNT_W'(i_grant[Q_CPL]);
      cpl_wait_r <= cpl_wait_left + CPL_CNT_W'(cpl_attach);
      if (i_grant[Q_P]) begin
        np_attach_r[head_slot]  <= '0;
        cpl_attach_r[head_slot] <= '0;
      end
      if (np_attach) begin
        np_attach_r[tail_slot] <= np_attach_r[tail_slot] + 1'b1;
      end
      if (cpl_attach) begin
        cpl_attach_r[cpl_slot] <= cpl_attach_r[cpl_slot] + 1'b1;
        cpl_last_slot_r        <= cpl_slot;
      end
    end
  end

  assign o_np_free  = np_free_r;
  assign o_cpl_free = cpl_free_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_free_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(np_free_r) <= NP_HDRS && 32'(cpl_free_r) + 32'(cpl_wait_r) <= CPL_HDRS);

  a_slots_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(SLOT_W'(p_tail_r - p_head_r)) <= P_HDRS);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_grant));
`endif

endmodule
