// Non-posted write slots and per-port queues with their wait limit.
module tdy_axi_out_wr_npq
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned TRACK_ENTRIES = 256
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_tick_1us,
    input logic [NUM_PORTS-1:0][TIMER_US_W-1:0] i_tx_stall_us,
    input logic [          7:0]                 i_root_bus,

    // HELD BEAT
    input  logic                         i_beat_valid,
    input  tdy_out_kind_e                i_beat_kind,
    input  logic          [  PORT_W-1:0] i_beat_port,
    input  logic                         i_beat_cfg_class,
    input  logic          [        31:0] i_beat_addr,
    input  logic          [         3:0] i_beat_be,
    input  logic          [        31:0] i_beat_data,
    input  logic          [B_SLOT_W-1:0] i_beat_slot,
    output logic                         o_refuse,

    // POSTED BURSTS
    input logic                 i_post_load,       // last beat of a burst enters the packer
    input logic [   PORT_W-1:0] i_post_load_port,
    input logic [NUM_PORTS-1:0] i_post_done,       // last TLP of a burst taken by the port

    // NON-POSTED WRITES
    output logic        [NUM_PORTS-1:0] o_wnp_valid,
    output tdy_np_req_t [NUM_PORTS-1:0] o_wnp,
    input  logic        [NUM_PORTS-1:0] i_wnp_take,
    input  logic        [NUM_PORTS-1:0] i_rsp_valid,
    input  tdy_np_rsp_t [NUM_PORTS-1:0] i_rsp,

    // SLOT ENDS
    output logic [NUM_PORTS-1:0]               o_rsp_write,
    output logic [NUM_PORTS-1:0][B_SLOT_W-1:0] o_rsp_bslot,
    output logic [NUM_PORTS-1:0]               o_rsp_cfg_class,
    output logic [NUM_PORTS-1:0]               o_expire,
    output logic [NUM_PORTS-1:0][B_SLOT_W-1:0] o_expire_bslot
);

  localparam int unsigned NPW_BASE = TRACK_ENTRIES - NPW_SLOTS;
  localparam int unsigned NPQ_W = NPW_SLOT_W + TIMER_US_W + 1 + HDR_W + 32;
  localparam int unsigned SLOT_COUNT_W = $clog2(NPW_PORT_SLOTS + 1);
  localparam int unsigned NPW_COUNT_W = $clog2(NPW_DEPTH + 1);
  localparam int unsigned AHEAD_W = $clog2(B_SLOTS + 1);
  localparam int unsigned ENTRY_W = (NPW_DEPTH > 1) ? $clog2(NPW_DEPTH) : 1;
  localparam logic [ENTRY_W-1:0] LAST_ENTRY = ENTRY_W'(NPW_DEPTH - 1);

  // REQUEST
  tdy_tlp_hdr_t np_hdr;

  assign np_hdr = tdy_out_req_hdr(
      i_beat_kind,
      {
        {(AXI_ADDR_W - 32) {1'b0}}, i_beat_addr
      },
      1,
      i_beat_be,
      4'b0000,
      tdy_out_rid(
          i_root_bus, i_beat_port
      ),
      1'b1
  );

  // SLOT PICK
  logic [   NPW_SLOTS-1:0] slot_free_r;
  logic [SLOT_COUNT_W-1:0] port_slots_r   [NUM_PORTS];
  logic [  NPW_SLOT_W-1:0] slot_pick;
  logic [    B_SLOT_W-1:0] slot_bslot_r   [NPW_SLOTS];
  logic [   NPW_SLOTS-1:0] slot_cfg_r;
  logic [   NUM_PORTS-1:0] npq_push_ready;
  logic [   NUM_PORTS-1:0] npq_valid;
  logic [       NPQ_W-1:0] npq_head       [NUM_PORTS];
  logic [ NPW_COUNT_W-1:0] npq_count      [NUM_PORTS];
  logic [   NUM_PORTS-1:0] npq_pop;
  logic [   NUM_PORTS-1:0] expire;
  logic [   NUM_PORTS-1:0] rsp_write;
  logic [  TIMER_US_W-1:0] now_us_r;
  logic                    np_push;
  logic                    is_np;

  always_comb begin
    slot_pick = '0;
    for (int s = NPW_SLOTS - 1; s >= 0; s--) begin
      if (slot_free_r[s]) slot_pick = NPW_SLOT_W'(s);
    end
  end

  assign is_np = i_beat_kind inside {KIND_IO, KIND_CFG0, KIND_CFG1};
  assign np_push = i_beat_valid && is_np && npq_push_ready[i_beat_port] && (slot_free_r != '0) &&
      (32'(port_slots_r[i_beat_port]) < NPW_PORT_SLOTS);
  assign o_refuse = i_beat_valid && is_np && !np_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_us_r <= '0;
    end else if (i_tick_1us) begin
      now_us_r <= now_us_r + 1'b1;
    end
  end

  // PORT QUEUES
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_npq
    logic         [NPW_SLOT_W-1:0] head_slot;
    logic         [TIMER_US_W-1:0] head_stamp;
    logic                          head_cfg;
    tdy_tlp_hdr_t                  head_hdr;
    logic         [          31:0] head_data;
    logic         [TIMER_US_W-1:0] waited;

    // Posted bursts ahead
    logic                          push_here;
    logic                          load_here;
    logic                          done_here;
    logic         [   AHEAD_W-1:0] in_packer_r;
    logic         [   AHEAD_W-1:0] push_ahead;
    logic         [   AHEAD_W-1:0] ahead_r     [NPW_DEPTH];
    logic         [ NPW_DEPTH-1:0] clear_r;
    logic         [   ENTRY_W-1:0] tail_r;
    logic         [   ENTRY_W-1:0] head_r;

    tdy_fifo #(
        .WIDTH(NPQ_W),
        .DEPTH(NPW_DEPTH)
    ) u_npq (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (1'b0),
        .i_push_valid(np_push && (i_beat_port == PORT_W'(p))),
        .i_push_data ({slot_pick, now_us_r, (i_beat_kind != KIND_IO), np_hdr, i_beat_data}),
        .o_push_ready(npq_push_ready[p]),
        .o_pop_valid (npq_valid[p]),
        .o_pop_data  (npq_head[p]),
        .i_pop_ready (npq_pop[p]),
        .o_count     (npq_count[p])
    );

    assign {head_slot, head_stamp, head_cfg, head_hdr, head_data} = npq_head[p];
    assign waited = now_us_r - head_stamp;

    // A limit of zero disables the wait limit
    assign expire[p] = npq_valid[p] && !i_wnp_take[p] && (i_tx_stall_us[p] != '0) &&
      (waited > i_tx_stall_us[p]);
    assign npq_pop[p] = npq_valid[p] && (i_wnp_take[p] || expire[p]);

    always_comb begin
      o_wnp[p] = '0;
      o_wnp[p].track = TRACK_W'(NPW_BASE + 32'(head_slot));
      o_wnp[p].is_cfg = head_cfg;
      o_wnp[p].hdr = head_hdr;
      o_wnp[p].data = head_data;
    end

    // POSTED WRITES AHEAD
    // The packer takes bursts in AW order and ends those of one port in the
    // same order, so the bursts of the port still in the packer when a write
    // is queued are exactly the posted writes whose AW came first. Each queue
    // entry counts them down, and the write is offered only at zero.
    assign push_here  = np_push && (i_beat_port == PORT_W'(p));
    assign load_here  = i_post_load && (i_post_load_port == PORT_W'(p));
    assign done_here  = i_post_done[p];

    // A burst loaded in the cycle of the push came after the write, and a
    // burst ending in that cycle no longer counts
    assign push_ahead = in_packer_r - AHEAD_W'(done_here);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        in_packer_r <= '0;
      end else begin
        in_packer_r <= in_packer_r + AHEAD_W'(load_here) - AHEAD_W'(done_here);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int unsigned e = 0; e < NPW_DEPTH; e++) begin
          ahead_r[e] <= '0;
        end
        clear_r <= '1;
      end else begin
        for (int unsigned e = 0; e < NPW_DEPTH; e++) begin
          if (push_here && (tail_r == ENTRY_W'(e))) begin
            ahead_r[e] <= push_ahead;
            clear_r[e] <= (push_ahead == '0);
          end else if (done_here && !clear_r[e]) begin
            ahead_r[e] <= ahead_r[e] - 1'b1;
            clear_r[e] <= (ahead_r[e] == AHEAD_W'(1));
          end
        end
      end
    end

    // Entry pointers step with the queue
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tail_r <= '0;
        head_r <= '0;
      end else begin
        if (push_here) begin
          tail_r <= (tail_r == LAST_ENTRY) ? '0 : tail_r + 1'b1;
        end
        if (npq_pop[p]) begin
          head_r <= (head_r == LAST_ENTRY) ? '0 : head_r + 1'b1;
        end
      end
    end

    assign o_wnp_valid[p] = npq_valid[p] && clear_r[head_r];
  end

  // SLOT RETURN
  logic [NPW_SLOT_W-1:0] rsp_slot[NUM_PORTS];
  logic [NPW_SLOT_W-1:0] expire_slot[NUM_PORTS];

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rsp_write[p] = i_rsp_valid[p] && (32'(i_rsp[p].track) >= NPW_BASE);
      rsp_slot[p] = NPW_SLOT_W'(32'(i_rsp[p].track) - NPW_BASE);
      expire_slot[p] = npq_head[p][NPQ_W-1-:NPW_SLOT_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_r <= '1;
    end else begin
      if (np_push) begin
        slot_free_r[slot_pick] <= 1'b0;
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (rsp_write[p]) slot_free_r[rsp_slot[p]] <= 1'b1;
        if (expire[p]) slot_free_r[expire_slot[p]] <= 1'b1;
      end
    end
  end

  // Slots held per port, so a port whose writes wait for completions cannot
  // take the slots of the others
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        port_slots_r[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        port_slots_r[p] <= port_slots_r[p] + SLOT_COUNT_W'(np_push && (i_beat_port == PORT_W'(p))) -
            SLOT_COUNT_W'(rsp_write[p]) - SLOT_COUNT_W'(expire[p]);
      end
    end
  end

  // SLOT TABLE
  // The response slot and UR class of each write, read back when the write
  // is answered or leaves its queue
  always_ff @(posedge i_clk) begin
    if (np_push) begin
      slot_bslot_r[slot_pick] <= i_beat_slot;
      slot_cfg_r[slot_pick]   <= i_beat_cfg_class;
    end
  end

  assign o_rsp_write = rsp_write;
  assign o_expire    = expire;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      o_rsp_bslot[p] = slot_bslot_r[rsp_slot[p]];
      o_rsp_cfg_class[p] = slot_cfg_r[rsp_slot[p]];
      o_expire_bslot[p] = slot_bslot_r[expire_slot[p]];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_port_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(port_slots_r[p]) <= NPW_PORT_SLOTS);

    a_rsp_slot_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_write[p] |-> !slot_free_r[rsp_slot[p]]);

    a_take_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wnp_take[p] |-> o_wnp_valid[p]);

    a_take_after_posted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wnp_take[p] |-> (g_npq[p].ahead_r[g_npq[p].head_r] == '0));

    a_done_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_post_done[p] |-> (g_npq[p].in_packer_r != '0));

    a_packer_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(g_npq[p].in_packer_r) <= B_SLOTS);

    a_entry_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (g_npq[p].tail_r == g_npq[p].head_r) ==
        ((npq_count[p] == '0) || (32'(npq_count[p]) == NPW_DEPTH)));

    for (genvar e = 0; e < NPW_DEPTH; e++) begin : g_entry_check
      a_ahead_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_npq[p].ahead_r[e] <= g_npq[p].in_packer_r);

      a_clear_zero :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_npq[p].clear_r[e] == (g_npq[p].ahead_r[e] == '0));
    end
  end

  a_slot_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) np_push |-> slot_free_r[slot_pick]);
`endif

endmodule
