// Write side: MemWr TLPs from W beats, non-posted write queues with a wait limit, B completions.
module tdy_axi_out_wr
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned TRACK_ENTRIES = 256,
    localparam int unsigned NUM_DONE = 3 * NUM_PORTS + 1
) (
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input logic                                            i_tick_1us,
    input logic            [NUM_PORTS-1:0][TIMER_US_W-1:0] i_tx_stall_us,
    input tdy_glb_ctl_t                                    i_glb_ctl,
    input tdy_bridge_cfg_t [NUM_PORTS-1:0]                 i_bridge,

    // DECODED AW
    output logic                        o_aw_ready,
    input  logic                        i_aw_accept,
    input  logic                        i_cmd_valid,
    input  logic         [B_SLOT_W-1:0] i_cmd_slot,
    input  tdy_out_cmd_t                i_cmd,

    // W CHANNEL
    input  logic [AXI_DATA_W-1:0] i_s_wdata,
    input  logic [AXI_STRB_W-1:0] i_s_wstrb,
    input  logic                  i_s_wlast,
    input  logic                  i_s_wvalid,
    output logic                  o_s_wready,

    // POSTED QUEUES
    output logic         [NUM_PORTS-1:0] o_txp_valid,
    output tdy_tx_line_t [NUM_PORTS-1:0] o_txp,
    input  logic         [NUM_PORTS-1:0] i_txp_ready,

    // NON-POSTED WRITES
    output logic        [NUM_PORTS-1:0] o_wnp_valid,
    output tdy_np_req_t [NUM_PORTS-1:0] o_wnp,
    input  logic        [NUM_PORTS-1:0] i_wnp_take,
    input  logic        [NUM_PORTS-1:0] i_rsp_valid,
    input  tdy_np_rsp_t [NUM_PORTS-1:0] i_rsp,

    // LOCAL WRITES
    output logic                         o_lwr_valid,
    output tdy_lcfg_req_t                o_lwr,
    output logic          [  PORT_W-1:0] o_lwr_port,
    output logic          [B_SLOT_W-1:0] o_lwr_slot,
    input  logic                         i_lwr_ready,

    output tdy_out_bdone_t [NUM_DONE-1:0] o_bdone
);

  localparam int unsigned CMD_DEPTH = 4;
  localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 1);
  localparam int unsigned W_DEPTH = 4;
  localparam int unsigned NPW_BASE = TRACK_ENTRIES - NPW_SLOTS;
  localparam int unsigned NPQ_W = NPW_SLOT_W + TIMER_US_W + 1 + HDR_W + 32;
  localparam int unsigned DW_IDX_W = $clog2(LINE_DWORDS);
  localparam int unsigned SLOT_COUNT_W = $clog2(NPW_PORT_SLOTS + 1);

  // AW CREDIT
  logic [CMD_COUNT_W-1:0] credit_used_r;
  logic                   aw_ready_r;
  logic                   cmd_pop;
  logic [CMD_COUNT_W-1:0] credit_used_nxt;

  always_comb begin
    credit_used_nxt = credit_used_r;
    if (i_aw_accept) credit_used_nxt = credit_used_nxt + 1'b1;
    if (cmd_pop) credit_used_nxt = credit_used_nxt - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_used_r <= '0;
      aw_ready_r    <= 1'b0;
    end else begin
      credit_used_r <= credit_used_nxt;
      aw_ready_r    <= (32'(credit_used_nxt) < CMD_DEPTH);
    end
  end

  assign o_aw_ready = aw_ready_r;

  // QUEUES
  logic                          cmd_valid;
  logic         [  B_SLOT_W-1:0] cmd_slot;
  tdy_out_cmd_t                  cmd;
  logic                          cmd_push_ready;
  logic                          w_valid;
  logic         [AXI_DATA_W-1:0] w_data;
  logic         [AXI_STRB_W-1:0] w_strb;
  logic                          w_last;
  logic                          w_pop;

  // Unused FIFO outputs are left open
  // verilator lint_off PINCONNECTEMPTY
  tdy_fifo #(
      .WIDTH(B_SLOT_W + $bits(tdy_out_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_cmd_valid),
      .i_push_data ({i_cmd_slot, i_cmd}),
      .o_push_ready(cmd_push_ready),
      .o_pop_valid (cmd_valid),
      .o_pop_data  ({cmd_slot, cmd}),
      .i_pop_ready (cmd_pop),
      .o_count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Unused FIFO outputs are left open
  // verilator lint_off PINCONNECTEMPTY
  tdy_fifo #(
      .WIDTH(AXI_DATA_W + AXI_STRB_W + 1),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_s_wvalid),
      .i_push_data ({i_s_wdata, i_s_wstrb, i_s_wlast}),
      .o_push_ready(o_s_wready),
      .o_pop_valid (w_valid),
      .o_pop_data  ({w_data, w_strb, w_last}),
      .i_pop_ready (w_pop),
      .o_count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // BEAT LOAD
  // The burst at the head of the command queue takes W beats in order, and
  // each beat's strobes are masked to its own bytes. Memory beats go straight
  // to the packer, every other beat to the beat register.
  logic                  beat_valid_r;
  logic                  beat_done;
  logic                  beat_room;
  logic                  beat_load;
  logic [           7:0] beat_idx_r;
  logic [    PAGE_W-1:0] beat_addr_r;
  logic [           2:0] burst_mps_r;
  logic                  burst_active_r;
  logic [    PAGE_W-1:0] beat_addr;
  logic [           2:0] beat_mps;
  logic [           6:0] size_bytes;
  logic [           6:0] lane_hi;
  logic [AXI_STRB_W-1:0] strb_masked;
  logic                  beat_is_last;
  logic                  cmd_is_mem;
  logic                  pack_valid;
  logic                  pack_ready;

  assign beat_addr    = burst_active_r ? beat_addr_r : cmd.addr[PAGE_W-1:0];
  assign beat_mps     = burst_active_r ? burst_mps_r : i_bridge[cmd.port].mps;
  assign size_bytes   = 7'd1 << cmd.size;
  assign lane_hi      = 7'({1'b0, beat_addr[5:0]} & ~(size_bytes - 1'b1)) + size_bytes;
  assign strb_masked  = w_strb & tdy_out_lane_mask({1'b0, beat_addr[5:0]}, lane_hi);
  assign cmd_is_mem   = (cmd.kind == KIND_MEM);
  assign beat_room    = !beat_valid_r || beat_done;
  assign pack_valid   = cmd_valid && w_valid && beat_room && cmd_is_mem;
  assign beat_load    = cmd_valid && w_valid && beat_room && (!cmd_is_mem || pack_ready);
  assign beat_is_last = (beat_idx_r == cmd.len) || !burst_active_r && (cmd.len == '0);
  assign w_pop        = beat_load;
  assign cmd_pop      = beat_load && beat_is_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_active_r <= 1'b0;
      beat_idx_r     <= '0;
    end else if (beat_load) begin
      burst_active_r <= !beat_is_last;
      beat_idx_r     <= beat_is_last ? '0 : beat_idx_r + 1'b1;
    end
  end

  // MPS is taken once per burst, so a change in mid-burst cannot make the
  // packer see two split sizes in one TLP
  always_ff @(posedge i_clk) begin
    if (beat_load) begin
      beat_addr_r <= (beat_addr & ~PAGE_W'(size_bytes - 1'b1)) + PAGE_W'(size_bytes);
      burst_mps_r <= beat_mps;
    end
  end

  // BEAT REGISTER
  logic         [AXI_DATA_W-1:0] bt_data_r;
  logic         [AXI_STRB_W-1:0] bt_strb_r;
  logic         [    PAGE_W-1:0] bt_addr_r;
  logic                          bt_last_r;
  logic         [  B_SLOT_W-1:0] bt_slot_r;
  tdy_out_cmd_t                  bt_cmd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else if (beat_load && !cmd_is_mem) begin
      beat_valid_r <= 1'b1;
    end else if (beat_done) begin
      beat_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_load && !cmd_is_mem) begin
      bt_data_r <= w_data;
      bt_strb_r <= strb_masked;
      bt_addr_r <= beat_addr;
      bt_last_r <= beat_is_last;
      bt_slot_r <= cmd_slot;
      bt_cmd_r  <= cmd;
    end
  end

  // POSTED WRITES
  logic [   PORT_W-1:0]               port;
  logic [         15:0]               requester_id;
  logic [NUM_PORTS-1:0]               post_done_valid;
  logic [NUM_PORTS-1:0][B_SLOT_W-1:0] post_done_slot;

  assign port         = bt_cmd_r.port;
  assign requester_id = tdy_out_rid(i_glb_ctl.root_bus, port);

  tdy_axi_out_wpack #(
      .NUM_PORTS(NUM_PORTS)
  ) u_wpack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_root_bus  (i_glb_ctl.root_bus),
      .i_beat_valid(pack_valid),
      .o_beat_ready(pack_ready),
      .i_beat_data (w_data),
      .i_beat_strb (strb_masked),
      .i_beat_addr ({cmd.addr[AXI_ADDR_W-1:PAGE_W], beat_addr[PAGE_W-1:6]}),
      .i_beat_port (cmd.port),
      .i_beat_slot (cmd_slot),
      .i_beat_mps  (beat_mps),
      .i_beat_wide (cmd.size == 3'd6),
      .i_beat_last (beat_is_last),
      .o_txp_valid (o_txp_valid),
      .o_txp       (o_txp),
      .i_txp_ready (i_txp_ready),
      .o_done_valid(post_done_valid),
      .o_done_slot (post_done_slot)
  );

  // Non-posted write request
  logic         [DW_IDX_W-1:0] np_dw;
  logic         [         3:0] np_be;
  logic         [        31:0] np_data;
  tdy_tlp_hdr_t                np_hdr;

  always_comb begin
    np_dw = bt_addr_r[5:2];
    np_be = bt_strb_r[4*np_dw+:4];
    np_data = bt_data_r[32*np_dw+:32];
    np_hdr = tdy_out_req_hdr(
      bt_cmd_r.kind,
      {
        bt_cmd_r.addr[AXI_ADDR_W-1:PAGE_W], bt_addr_r
      },
      1,
      np_be,
      4'b0000,
      requester_id,
      1'b1
    );
  end

  // NON-POSTED SLOTS AND QUEUES
  logic [   NPW_SLOTS-1:0] slot_free_r;
  logic [SLOT_COUNT_W-1:0] port_slots_r   [NUM_PORTS];
  logic [  NPW_SLOT_W-1:0] slot_pick;
  logic [    B_SLOT_W-1:0] slot_bslot_r   [NPW_SLOTS];
  logic [   NPW_SLOTS-1:0] slot_cfg_r;
  logic [   NUM_PORTS-1:0] npq_push_ready;
  logic [   NUM_PORTS-1:0] npq_valid;
  logic [       NPQ_W-1:0] npq_head       [NUM_PORTS];
  logic [   NUM_PORTS-1:0] npq_pop;
  logic [   NUM_PORTS-1:0] expire;
  logic [  TIMER_US_W-1:0] now_us_r;
  logic                    np_push;
  logic                    np_refuse;
  logic                    is_np;

  always_comb begin
    slot_pick = '0;
    for (int s = NPW_SLOTS - 1; s >= 0; s--) begin
      if (slot_free_r[s]) slot_pick = NPW_SLOT_W'(s);
    end
  end

  assign is_np = bt_cmd_r.kind inside {KIND_IO, KIND_CFG0, KIND_CFG1};
  assign np_push = beat_valid_r && is_np && npq_push_ready[port] && (slot_free_r != '0) &&
      (32'(port_slots_r[port]) < NPW_PORT_SLOTS);
  assign np_refuse = beat_valid_r && is_np && !np_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_us_r <= '0;
    end else if (i_tick_1us) begin
      now_us_r <= now_us_r + 1'b1;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_npq
    logic         [NPW_SLOT_W-1:0] head_slot;
    logic         [TIMER_US_W-1:0] head_stamp;
    logic                          head_cfg;
    tdy_tlp_hdr_t                  head_hdr;
    logic         [          31:0] head_data;
    logic         [TIMER_US_W-1:0] waited;

    // Unused FIFO outputs are left open
    // verilator lint_off PINCONNECTEMPTY
    tdy_fifo #(
        .WIDTH(NPQ_W),
        .DEPTH(NPW_DEPTH)
    ) u_npq (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (1'b0),
        .i_push_valid(np_push && (port == PORT_W'(p))),
        .i_push_data ({slot_pick, now_us_r, (bt_cmd_r.kind != KIND_IO), np_hdr, np_data}),
        .o_push_ready(npq_push_ready[p]),
        .o_pop_valid (npq_valid[p]),
        .o_pop_data  (npq_head[p]),
        .i_pop_ready (npq_pop[p]),
        .o_count     ()
    );
    // verilator lint_on PINCONNECTEMPTY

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
    assign o_wnp_valid[p] = npq_valid[p];
  end

  // Slot answers
  logic [NUM_PORTS-1:0] rsp_write;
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
        port_slots_r[p] <= port_slots_r[p] + SLOT_COUNT_W'(np_push && (port == PORT_W'(p))) -
            SLOT_COUNT_W'(rsp_write[p]) - SLOT_COUNT_W'(expire[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (np_push) begin
      slot_bslot_r[slot_pick] <= bt_slot_r;
      slot_cfg_r[slot_pick]   <= bt_cmd_r.cfg_class;
    end
  end

  // BEAT DISPOSAL
  logic local_go;
  logic answer_go;

  assign local_go  = beat_valid_r && (bt_cmd_r.kind == KIND_LOCAL) && i_lwr_ready;
  assign answer_go = beat_valid_r && (bt_cmd_r.kind == KIND_ANSWER);

  always_comb begin
    beat_done = 1'b0;
    if (beat_valid_r) begin
      beat_done = (bt_cmd_r.kind == KIND_LOCAL) ? local_go : 1'b1;
    end
  end

  // Local write
  assign o_lwr_valid = beat_valid_r && (bt_cmd_r.kind == KIND_LOCAL);
  assign o_lwr_port  = port;
  assign o_lwr_slot  = bt_slot_r;
  always_comb begin
    o_lwr         = '0;
    o_lwr.write   = 1'b1;
    o_lwr.dw_addr = bt_addr_r[PAGE_W-1:2];
    o_lwr.be      = np_be;
    o_lwr.wdata   = np_data;
  end

  // WRITE COMPLETIONS
  // Done events: posted acceptance per port, non-posted answers per port,
  // expiries per port, and one immediate answer from the beat register.
  tdy_out_bdone_t imm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      imm_r <= '0;
    end else begin
      imm_r.valid <= (answer_go && bt_last_r) || np_refuse;
      imm_r.slot  <= bt_slot_r;
      imm_r.resp  <= np_refuse ? AXI_SLVERR : (answer_go ? bt_cmd_r.resp : AXI_OKAY);
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic ur_slverr;
      ur_slverr = slot_cfg_r[rsp_slot[p]] ? i_glb_ctl.ur_cfg_slverr : i_glb_ctl.ur_mem_slverr;
      o_bdone[p].valid = post_done_valid[p];
      o_bdone[p].slot = post_done_slot[p];
      o_bdone[p].resp = AXI_OKAY;
      o_bdone[NUM_PORTS+p].valid = rsp_write[p];
      o_bdone[NUM_PORTS+p].slot = slot_bslot_r[rsp_slot[p]];
      o_bdone[NUM_PORTS+p].resp = (i_rsp[p].status == RSP_CRS_VISIBLE) ? AXI_SLVERR :
        tdy_out_map_resp(i_rsp[p].status, ur_slverr);
      o_bdone[2*NUM_PORTS+p].valid = expire[p];
      o_bdone[2*NUM_PORTS+p].slot = slot_bslot_r[expire_slot[p]];
      o_bdone[2*NUM_PORTS+p].resp = AXI_SLVERR;
    end
    o_bdone[3*NUM_PORTS] = imm_r;
  end

  // Fields of the shared structs that the write side does not need
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{i_glb_ctl, i_bridge, bt_cmd_r.ones, bt_cmd_r.len, bt_cmd_r.size};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // ASSERTIONS
  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> cmd_push_ready);

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_load |-> (w_last == beat_is_last));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_slot_count
    a_port_slots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(port_slots_r[p]) <= NPW_PORT_SLOTS);
  end

  a_slot_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) np_push |-> slot_free_r[slot_pick]);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_rsp_slot_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_write[p] |-> !slot_free_r[rsp_slot[p]]);
  end

  a_mem_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r |-> (bt_cmd_r.kind != KIND_MEM));
`endif

endmodule
