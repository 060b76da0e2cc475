// Read command queue and splitter, which cuts each AR burst into tracker entries.
module tdy_axi_out_rd_split
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ID_W = 8,
    parameter int unsigned LRD_DEPTH = 2,
    localparam int unsigned LRD_COUNT_W = $clog2(LRD_DEPTH + 1),
    localparam int unsigned MAX_SPLITS = (1 << PAGE_W) >> 7,  // a 4 KB burst at 128-byte splits
    localparam int unsigned CLASS_W = $clog2(NUM_PORTS + 1),
    localparam int unsigned SPLITS_W = $clog2(MAX_SPLITS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // DECODED AR
    output logic                       o_ar_ready,
    input  logic                       i_ar_accept,
    input  logic                       i_cmd_valid,
    input  logic         [   ID_W-1:0] i_cmd_id,
    input  tdy_out_cmd_t               i_cmd,
    input  logic         [B_SLOTS-1:0] i_cmd_wait,   // posted writes whose AW came first

    // POSTED WRITES STILL TO BE QUEUED
    input logic [NUM_PORTS-1:0][B_SLOTS-1:0] i_wpend,     // per port
    input logic [  B_SLOTS-1:0]              i_wpend_all, // any port

    input tdy_bridge_cfg_t [NUM_PORTS-1:0] i_bridge,

    // FREE ENTRIES
    input  logic               i_entry_avail,
    input  logic [TRACK_W-1:0] i_entry_next,
    output logic               o_entry_take,

    // ENTRY SHARES
    output logic                o_busy,
    output logic                o_go,
    output logic                o_tlp,
    output logic [ CLASS_W-1:0] o_class,
    output logic [  PORT_W-1:0] o_port,
    output logic [SPLITS_W-1:0] o_splits,
    input  logic                i_room_ok,
    input  logic                i_refuse,
    input  logic                i_started,

    // REFUSAL RECORDS
    output logic [     ID_W-1:0] o_query_id,
    input  logic                 i_anchor_valid,
    input  logic [  TRACK_W-1:0] i_anchor_entry,
    input  logic                 i_rec_avail,
    input  logic [REFUSAL_W-1:0] i_rec_next,
    input  logic                 i_hold,
    output logic                 o_rec_take,

    // LOCAL READS QUEUED
    input logic [LRD_COUNT_W-1:0] i_lrd_count,

    // SPLIT STAGE 1
    output logic                         o_p1_valid,
    output logic                         o_p1_record,
    output logic         [  TRACK_W-1:0] o_p1_entry,
    output logic         [     ID_W-1:0] o_p1_id,
    output tdy_out_cmd_t                 o_p1_cmd,
    output logic         [   PAGE_W-1:0] o_p1_start,
    output logic         [     PAGE_W:0] o_p1_end,
    output logic                         o_p1_last,
    output logic                         o_p1_local,
    output logic         [REFUSAL_W-1:0] o_p1_rec,
    output logic         [  TRACK_W-1:0] o_p1_anchor
);

  localparam int unsigned CMD_DEPTH = 8;
  localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 1);

  // AR CREDIT
  // The decode pipeline cannot stall, so AR is only taken when the command
  // queue has room for everything already in the pipeline.
  logic [CMD_COUNT_W-1:0] credit_used_r;
  logic                   ar_ready_r;
  logic                   cmd_pop;
  logic [CMD_COUNT_W-1:0] credit_used_nxt;

  always_comb begin
    credit_used_nxt = credit_used_r;
    if (i_ar_accept) credit_used_nxt = credit_used_nxt + 1'b1;
    if (cmd_pop) credit_used_nxt = credit_used_nxt - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_used_r <= '0;
      ar_ready_r    <= 1'b0;
    end else begin
      credit_used_r <= credit_used_nxt;
      ar_ready_r    <= (32'(credit_used_nxt) < CMD_DEPTH);
    end
  end

  assign o_ar_ready = ar_ready_r;

  // COMMAND QUEUE
  logic                       cmd_valid;
  logic         [   ID_W-1:0] cmd_id;
  tdy_out_cmd_t               cmd;
  logic         [B_SLOTS-1:0] cmd_wait;
  logic                       cmd_push_ready;

  // Unused FIFO outputs are left open
  // verilator lint_off PINCONNECTEMPTY
  tdy_fifo #(
      .WIDTH($bits(tdy_out_cmd_t) + ID_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_cmd_valid),
      .i_push_data ({i_cmd_id, i_cmd}),
      .o_push_ready(cmd_push_ready),
      .o_pop_valid (cmd_valid),
      .o_pop_data  ({cmd_id, cmd}),
      .i_pop_ready (cmd_pop),
      .o_count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_query_id = cmd_id;

  // WRITE WAITS OF QUEUED COMMANDS
  // Every queued wait drops the slots whose pending mark has cleared, in
  // every cycle, so a slot freed and taken by a later AW is never waited for.
  // The waits sit in flops beside the FIFO for that reason.
  localparam int unsigned CMD_PTR_W = $clog2(CMD_DEPTH);
  localparam logic [CMD_PTR_W-1:0] CMD_LAST = CMD_PTR_W'(CMD_DEPTH - 1);

  logic [  B_SLOTS-1:0] wait_r      [CMD_DEPTH];
  logic [CMD_PTR_W-1:0] wait_wptr_r;
  logic [CMD_PTR_W-1:0] wait_rptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_wptr_r <= '0;
      wait_rptr_r <= '0;
    end else begin
      if (i_cmd_valid) begin
        wait_wptr_r <= (wait_wptr_r == CMD_LAST) ? '0 : wait_wptr_r + 1'b1;
      end
      if (cmd_pop) begin
        wait_rptr_r <= (wait_rptr_r == CMD_LAST) ? '0 : wait_rptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < CMD_DEPTH; e++) begin
      if (i_cmd_valid && (wait_wptr_r == CMD_PTR_W'(e))) begin
        wait_r[e] <= i_cmd_wait & i_wpend_all;
      end else begin
        wait_r[e] <= wait_r[e] & i_wpend_all;
      end
    end
  end

  assign cmd_wait = wait_r[wait_rptr_r];

  // SPLITTER
  logic                        split_busy_r;
  logic         [    PAGE_W:0] cur_r;
  logic         [    PAGE_W:0] end_r;
  logic         [    PAGE_W:0] split_end;
  logic         [    PAGE_W:0] load_end;
  logic         [    PAGE_W:0] load_last;
  logic         [         6:0] size_bytes;
  logic         [        14:0] burst_bytes;
  logic         [        14:0] aligned_start;
  logic         [        14:0] burst_end;
  logic         [         3:0] load_log2;
  logic         [         3:0] split_log2_r;
  logic         [SPLITS_W-1:0] load_splits;
  logic         [SPLITS_W-1:0] splits_left_r;
  logic         [    PAGE_W:0] boundary;
  logic                        lrd_count_ok;
  logic                        split_go;
  logic                        split_last;
  logic                        split_record;
  tdy_out_cmd_t                cmd_eff;
  logic                        split_tlp;
  logic         [ B_SLOTS-1:0] write_wait_r;
  logic                        write_first;
  logic                        p1_valid_r;
  logic                        p1_local_r;

  // Burst end, clamped to the 4 KB page
  always_comb begin
    size_bytes = 7'd1 << cmd.size;
    burst_bytes = (15'(cmd.len) + 15'd1) << cmd.size;
    aligned_start = 15'(cmd.addr[PAGE_W-1:0]) & ~15'(size_bytes - 7'd1);
    if (cmd.kind inside {KIND_IO, KIND_CFG0, KIND_CFG1, KIND_LOCAL}) begin
      burst_end = aligned_start + 15'(size_bytes);
    end else begin
      burst_end = aligned_start + burst_bytes;
    end
    load_end = (burst_end > 15'd4096) ? 13'd4096 : burst_end[PAGE_W:0];
  end

  // Split size min(MRRS, 512 bytes) and split count, taken when the burst loads
  always_comb begin
    load_log2 = (i_bridge[cmd.port].mrrs >= 3'd2) ? 4'd9 : 4'd7 + 4'(i_bridge[cmd.port].mrrs);
    load_last = load_end - 1'b1;
    if (cmd.kind == KIND_MEM) begin
      load_splits = SPLITS_W'((load_last >> load_log2) -
                              ({1'b0, cmd.addr[PAGE_W-1:0]} >> load_log2)) + 1'b1;
    end else begin
      load_splits = SPLITS_W'(1);
    end
  end

  // A burst refused at its wait limit is answered as one SLVERR split
  always_comb begin
    cmd_eff = cmd;
    if (i_refuse) begin
      cmd_eff.kind = KIND_ANSWER;
      cmd_eff.resp = AXI_SLVERR;
      cmd_eff.ones = 1'b0;
    end
  end

  always_comb begin
    boundary = ((cur_r >> split_log2_r) + 1'b1) << split_log2_r;
    if ((cmd_eff.kind == KIND_MEM) && (boundary < end_r)) begin
      split_end = boundary;
    end else begin
      split_end = end_r;
    end
  end

  assign split_tlp = cmd_eff.kind inside {KIND_MEM, KIND_IO, KIND_CFG0, KIND_CFG1};

  // A read for a port follows the posted writes to that port whose AW came
  // first, so they reach the link ahead of it. A slot drops out of the wait
  // once its write is queued, before the slot can be taken by a later AW.
  always_ff @(posedge i_clk) begin
    if (!split_busy_r) begin
      write_wait_r <= cmd_wait & i_wpend[cmd.port];
    end else begin
      write_wait_r <= write_wait_r & i_wpend[cmd.port];
    end
  end

  assign write_first = split_tlp && (write_wait_r != '0);

  // A refusal whose ID has an entry in the tracker becomes a record queued
  // behind that entry and takes no entry of its own.
  assign split_record = i_refuse && i_anchor_valid && i_rec_avail;
  assign lrd_count_ok = (32'(i_lrd_count) + 32'(p1_valid_r && p1_local_r)) < LRD_DEPTH;
  assign split_go = split_busy_r && !write_first && !i_hold &&
      (split_record || (i_entry_avail && i_room_ok)) &&
      ((cmd_eff.kind != KIND_LOCAL) || lrd_count_ok);
  assign split_last = (split_end == end_r);
  assign o_entry_take = split_go && !split_record;
  assign o_rec_take = split_go && split_record;
  assign cmd_pop = split_go && split_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_busy_r <= 1'b0;
    end else if (!split_busy_r || cmd_pop) begin
      split_busy_r <= 1'b0;
      if (cmd_valid && !(split_busy_r && cmd_pop)) begin
        split_busy_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!split_busy_r) begin
      cur_r         <= {1'b0, cmd.addr[PAGE_W-1:0]};
      end_r         <= load_end;
      split_log2_r  <= load_log2;
      splits_left_r <= load_splits;
    end else if (split_go) begin
      cur_r         <= split_end;
      splits_left_r <= splits_left_r - 1'b1;
    end else if (i_refuse) begin
      splits_left_r <= SPLITS_W'(1);
    end
  end

  // Share check of the burst
  assign o_busy   = split_busy_r;
  assign o_go     = split_go;
  assign o_tlp    = split_tlp;
  assign o_class  = split_tlp ? CLASS_W'(cmd_eff.port) : CLASS_W'(NUM_PORTS);
  assign o_port   = cmd.port;
  assign o_splits = splits_left_r;

  // SPLIT STAGE 1
  logic                         p1_record_r;
  logic         [  TRACK_W-1:0] p1_entry_r;
  logic         [     ID_W-1:0] p1_id_r;
  tdy_out_cmd_t                 p1_cmd_r;
  logic         [   PAGE_W-1:0] p1_start_r;
  logic         [     PAGE_W:0] p1_end_r;
  logic                         p1_last_r;
  logic         [REFUSAL_W-1:0] p1_rec_r;
  logic         [  TRACK_W-1:0] p1_anchor_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r  <= 1'b0;
      p1_record_r <= 1'b0;
    end else begin
      p1_valid_r  <= split_go && !split_record;
      p1_record_r <= split_go && split_record;
    end
  end

  always_ff @(posedge i_clk) begin
    if (split_go) begin
      p1_entry_r  <= i_entry_next;
      p1_id_r     <= cmd_id;
      p1_cmd_r    <= cmd_eff;
      p1_start_r  <= cur_r[PAGE_W-1:0];
      p1_end_r    <= split_end;
      p1_last_r   <= split_last;
      p1_local_r  <= (cmd_eff.kind == KIND_LOCAL);
      p1_rec_r    <= i_rec_next;
      p1_anchor_r <= i_anchor_entry;
    end
  end

  assign o_p1_valid  = p1_valid_r;
  assign o_p1_record = p1_record_r;
  assign o_p1_entry  = p1_entry_r;
  assign o_p1_id     = p1_id_r;
  assign o_p1_cmd    = p1_cmd_r;
  assign o_p1_start  = p1_start_r;
  assign o_p1_end    = p1_end_r;
  assign o_p1_last   = p1_last_r;
  assign o_p1_local  = p1_local_r;
  assign o_p1_rec    = p1_rec_r;
  assign o_p1_anchor = p1_anchor_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> cmd_push_ready);

  a_wait_ptrs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cmd_valid == !((wait_wptr_r == wait_rptr_r) && cmd_push_ready));

  a_wait_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_valid |-> ((cmd_wait & ~$past(
      i_wpend_all
  )) == '0));

  a_refuse_before_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    split_go && i_refuse |-> !i_started && split_last);

  a_record_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    split_go && split_record |-> i_refuse && (cmd_eff.kind == KIND_ANSWER));

  a_record_not_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p1_record_r && p1_valid_r));
`endif

endmodule
