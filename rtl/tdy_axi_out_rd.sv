// Read splitter, tracker entries in per-ID order, and refused reads queued behind them.
module tdy_axi_out_rd
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ID_W = 8,
    parameter int unsigned TRACK_ENTRIES = 256,
    localparam int unsigned READ_ENTRIES = TRACK_ENTRIES - NPW_SLOTS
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

    // POSTED WRITES STILL TO BE QUEUED, PER PORT
    input logic [NUM_PORTS-1:0][B_SLOTS-1:0] i_wpend,

    input tdy_glb_ctl_t                    i_glb_ctl,
    input tdy_bridge_cfg_t [NUM_PORTS-1:0] i_bridge,

    // REQUESTS TO tdy_tag
    output logic        [NUM_PORTS-1:0] o_np_valid,
    output tdy_np_req_t [NUM_PORTS-1:0] o_np,
    input  logic        [NUM_PORTS-1:0] i_np_ready,
    input  logic        [NUM_PORTS-1:0] i_tag_free,
    input  logic        [NUM_PORTS-1:0] i_wnp_valid,  // non-posted writes
    input  tdy_np_req_t [NUM_PORTS-1:0] i_wnp,
    output logic        [NUM_PORTS-1:0] o_wnp_take,
    input  logic        [NUM_PORTS-1:0] i_rsp_valid,
    input  tdy_np_rsp_t [NUM_PORTS-1:0] i_rsp,

    // LOCAL READS
    output logic                        o_lrd_valid,
    output logic          [TRACK_W-1:0] o_lrd_entry,
    output tdy_lcfg_req_t               o_lrd,
    output logic          [ PORT_W-1:0] o_lrd_port,
    input  logic                        i_lrd_ready,
    input  logic                        i_lrd_done,
    input  logic          [TRACK_W-1:0] i_lrd_done_entry,

    // R ENGINE
    output logic                               o_rinfo_we,
    output logic            [     TRACK_W-1:0] o_rinfo_entry,
    output tdy_out_rinfo_t                     o_rinfo,
    output logic            [READ_ENTRIES-1:0] o_sendable,
    input  logic            [     TRACK_W-1:0] i_pick,
    output logic            [        ID_W-1:0] o_pick_id,
    output tdy_rsp_status_e                    o_pick_status,
    output logic            [             5:0] o_pick_line_base,
    output logic            [             3:0] o_pick_lines,
    input  logic                               i_release,
    input  logic            [     TRACK_W-1:0] i_release_entry,
    input  logic            [      PORT_W-1:0] i_release_port,
    input  logic                               i_release_tlp,

    // READ WAIT LIMIT
    input logic                                 i_tick_1us,
    input logic [NUM_PORTS-1:0][TIMER_US_W-1:0] i_tx_stall_us
);

  localparam int unsigned CMD_DEPTH = 8;
  localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 1);
  localparam int unsigned LRD_DEPTH = 2;
  localparam int unsigned FREE_COUNT_W = $clog2(READ_ENTRIES + 1);

  // One entry class per port and one for reads without a TLP
  localparam int unsigned MAX_SPLITS = (1 << PAGE_W) >> 7;  // a 4 KB burst at 128-byte splits
  localparam int unsigned CLASS_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned SPLITS_W = $clog2(MAX_SPLITS + 1);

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
      .WIDTH($bits(tdy_out_cmd_t) + ID_W + B_SLOTS),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_cmd_valid),
      .i_push_data ({i_cmd_wait, i_cmd_id, i_cmd}),
      .o_push_ready(cmd_push_ready),
      .o_pop_valid (cmd_valid),
      .o_pop_data  ({cmd_wait, cmd_id, cmd}),
      .i_pop_ready (cmd_pop),
      .o_count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // FREE ENTRIES
  // Entries never used since reset are handed out by a counter, returned
  // entries come back through a FIFO, so reset needs no fill loop.
  logic [FREE_COUNT_W-1:0] never_used_r;
  logic                    free_fifo_valid;
  logic [     TRACK_W-1:0] free_fifo_entry;
  logic                    entry_avail;
  logic [     TRACK_W-1:0] entry_next;
  logic                    entry_take;
  logic                    fresh_avail;
  logic                    release_free;  // entry leaves the tracker

  assign fresh_avail = (32'(never_used_r) < READ_ENTRIES);
  assign entry_avail = fresh_avail || free_fifo_valid;
  assign entry_next  = fresh_avail ? TRACK_W'(never_used_r) : free_fifo_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      never_used_r <= '0;
    end else if (entry_take && fresh_avail) begin
      never_used_r <= never_used_r + 1'b1;
    end
  end

  // Unused FIFO outputs are left open
  // verilator lint_off PINCONNECTEMPTY
  tdy_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(READ_ENTRIES)
  ) u_free_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(release_free),
      .i_push_data (i_release_entry),
      .o_push_ready(),
      .o_pop_valid (free_fifo_valid),
      .o_pop_data  (free_fifo_entry),
      .i_pop_ready (entry_take && !fresh_avail),
      .o_count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // SPLITTER
  logic                         split_busy_r;
  logic         [     PAGE_W:0] cur_r;
  logic         [     PAGE_W:0] end_r;
  logic         [     PAGE_W:0] split_end;
  logic         [     PAGE_W:0] load_end;
  logic         [     PAGE_W:0] load_last;
  logic         [          6:0] size_bytes;
  logic         [         14:0] burst_bytes;
  logic         [         14:0] aligned_start;
  logic         [         14:0] burst_end;
  logic         [          3:0] load_log2;
  logic         [          3:0] split_log2_r;
  logic         [ SPLITS_W-1:0] load_splits;
  logic         [ SPLITS_W-1:0] splits_left_r;
  logic         [     PAGE_W:0] boundary;
  logic                         lrd_count_ok;
  logic                         p1_valid_r;
  logic                         p1_local_r;
  logic         [          1:0] lrd_count;
  logic                         split_go;
  logic                         split_last;
  logic                         split_started;
  logic                         refuse;
  logic                         split_record;
  logic                         anchor_valid;
  logic         [  TRACK_W-1:0] anchor_entry;
  logic                         rec_avail;
  logic         [REFUSAL_W-1:0] rec_next;
  logic                         refusal_hold;
  tdy_out_cmd_t                 cmd_eff;
  logic                         split_tlp;
  logic         [  CLASS_W-1:0] split_class;
  logic                         room_ok;
  logic         [  B_SLOTS-1:0] write_wait_r;
  logic                         write_first;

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
    if (refuse) begin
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

  assign split_tlp   = cmd_eff.kind inside {KIND_MEM, KIND_IO, KIND_CFG0, KIND_CFG1};
  assign split_class = split_tlp ? CLASS_W'(cmd_eff.port) : CLASS_W'(NUM_PORTS);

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
  assign split_record = refuse && anchor_valid && rec_avail;
  assign lrd_count_ok = (32'(lrd_count) + 32'(p1_valid_r && p1_local_r)) < LRD_DEPTH;
  assign split_go = split_busy_r && !write_first && !refusal_hold &&
      (split_record || (entry_avail && room_ok)) &&
      ((cmd_eff.kind != KIND_LOCAL) || lrd_count_ok);
  assign split_last = (split_end == end_r);
  assign entry_take = split_go && !split_record;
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
    end else if (refuse) begin
      splits_left_r <= SPLITS_W'(1);
    end
  end

  // ENTRY SHARES AND REFUSALS
  logic [CLASS_W-1:0] release_class;

  assign release_class = i_release_tlp ? CLASS_W'(i_release_port) : CLASS_W'(NUM_PORTS);

  tdy_axi_out_share #(
      .NUM_PORTS   (NUM_PORTS),
      .READ_ENTRIES(READ_ENTRIES)
  ) u_share (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_busy         (split_busy_r),
      .i_go           (split_go),
      .i_tlp          (split_tlp),
      .i_class        (split_class),
      .i_port         (cmd.port),
      .i_splits       (splits_left_r),
      .o_room_ok      (room_ok),
      .o_refuse       (refuse),
      .o_started      (split_started),
      .i_take         (entry_take),
      .i_release      (release_free),
      .i_release_class(release_class),
      .i_tick_1us     (i_tick_1us),
      .i_tx_stall_us  (i_tx_stall_us)
  );

  // SPLIT STAGE 1
  logic         [  TRACK_W-1:0] p1_entry_r;
  logic         [     ID_W-1:0] p1_id_r;
  tdy_out_cmd_t                 p1_cmd_r;
  logic         [     PAGE_W:0] p1_start_r;
  logic         [     PAGE_W:0] p1_end_r;
  logic                         p1_last_r;
  logic                         p1_record_r;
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
      p1_entry_r <= entry_next;
      p1_id_r    <= cmd_id;
      p1_cmd_r   <= cmd_eff;
      p1_start_r <= cur_r;
      p1_end_r   <= split_end;
      p1_last_r  <= split_last;
      p1_local_r <= (cmd_eff.kind == KIND_LOCAL);
      p1_rec_r    <= rec_next;
      p1_anchor_r <= anchor_entry;
    end
  end

  // SPLIT STAGE 2: HEADER AND ENTRY
  logic           [    PAGE_W-1:0] first_byte;
  logic           [    PAGE_W-1:0] last_byte;
  logic           [    PAGE_W-1:0] first_aligned;
  logic           [     LEN_W-1:0] length;
  logic           [           3:0] first_be;
  logic           [           3:0] last_be;
  logic           [           3:0] lines;
  logic           [   BEATS_W-1:0] beats;
  logic           [AXI_ADDR_W-1:0] req_addr;
  logic                            sends_tlp;
  logic                            is_cfg;
  tdy_np_req_t                     req;
  tdy_out_rinfo_t                  rinfo;
  logic           [          15:0] requester_id;

  always_comb begin
    first_byte = p1_start_r[PAGE_W-1:0];
    last_byte = PAGE_W'(p1_end_r - 1'b1);
    first_aligned = first_byte & ~(PAGE_W'(7'd1 << p1_cmd_r.size) - 1'b1);
    length = LEN_W'(last_byte[PAGE_W-1:2] - first_byte[PAGE_W-1:2]) + 1'b1;
    first_be = 4'b1111 << first_byte[1:0];
    last_be = 4'b1111 >> (2'd3 - last_byte[1:0]);
    if (first_byte[PAGE_W-1:2] == last_byte[PAGE_W-1:2]) begin
      first_be = first_be & last_be;
      last_be  = 4'b0000;
    end
    lines = 4'(last_byte[PAGE_W-1:6] - first_byte[PAGE_W-1:6]) + 1'b1;
    beats = BEATS_W'((last_byte - first_aligned) >> p1_cmd_r.size) + 1'b1;
    req_addr = {p1_cmd_r.addr[AXI_ADDR_W-1:PAGE_W], first_byte};
    sends_tlp = p1_cmd_r.kind inside {KIND_MEM, KIND_IO, KIND_CFG0, KIND_CFG1};
    is_cfg = p1_cmd_r.kind inside {KIND_CFG0, KIND_CFG1};
    requester_id = tdy_out_rid(i_glb_ctl.root_bus, p1_cmd_r.port);

    req = '0;
    req.track = p1_entry_r;
    req.is_cfg = is_cfg;
    req.vid_read = is_cfg && (first_byte[PAGE_W-1:2] == '0) && (first_be[1:0] == 2'b11);
    req.lines[3:0] = lines;
    req.lane = first_byte[5:0];
    req.hdr =
        tdy_out_req_hdr(p1_cmd_r.kind, req_addr, length, first_be, last_be, requester_id, 1'b0);

    rinfo = '0;
    rinfo.port = p1_cmd_r.port;
    rinfo.kind = p1_cmd_r.kind;
    rinfo.cfg_class = p1_cmd_r.cfg_class;
    rinfo.resp = p1_cmd_r.resp;
    rinfo.ones = p1_cmd_r.ones;
    rinfo.addr = first_byte;
    rinfo.size = p1_cmd_r.size;
    rinfo.beats = beats;
    rinfo.last = p1_last_r;
    rinfo.tlp = sends_tlp;
  end

  // Local reads
  tdy_lcfg_req_t lrd_req;

  always_comb begin
    lrd_req = '0;
    lrd_req.dw_addr = first_byte[PAGE_W-1:2];
    lrd_req.be = first_be;
  end

  // Unused FIFO outputs are left open
  // verilator lint_off PINCONNECTEMPTY
  tdy_fifo #(
      .WIDTH(TRACK_W + PORT_W + $bits(tdy_lcfg_req_t)),
      .DEPTH(LRD_DEPTH)
  ) u_lrd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(p1_valid_r && p1_local_r),
      .i_push_data ({p1_entry_r, p1_cmd_r.port, lrd_req}),
      .o_push_ready(),
      .o_pop_valid (o_lrd_valid),
      .o_pop_data  ({o_lrd_entry, o_lrd_port, o_lrd}),
      .i_pop_ready (i_lrd_ready),
      .o_count     (lrd_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ENTRY STATE
  logic [READ_ENTRIES-1:0] used_r;
  logic [READ_ENTRIES-1:0] done_r;
  logic [READ_ENTRIES-1:0] head;
  logic [ID_W-1:0] entry_id_r[READ_ENTRIES];
  tdy_rsp_status_e status_r[READ_ENTRIES];
  logic [5:0] line_base_r[READ_ENTRIES];
  logic [3:0] lines_r[READ_ENTRIES];

  logic append;
  logic [TRACK_W-1:0] append_entry;
  logic [ID_W-1:0] append_id;
  logic [ID_W-1:0] release_id;
  logic redo_valid;  // refusal described in place of its entry
  logic [TRACK_W-1:0] redo_entry;
  tdy_out_rinfo_t redo_rinfo;

  assign append = p1_valid_r;
  assign append_entry = p1_entry_r;
  assign append_id = p1_id_r;
  assign release_id = entry_id_r[i_release_entry];

  // Return order per ID
  tdy_id_list #(
      .ENTRIES(READ_ENTRIES),
      .ENTRY_W(TRACK_W),
      .ID_W   (ID_W)
  ) u_list (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_append       (append),
      .i_append_entry (append_entry),
      .i_append_id    (append_id),
      .i_release      (release_free),
      .i_release_entry(i_release_entry),
      .i_release_id   (release_id),
      .o_head         (head)
  );

  logic [NUM_PORTS-1:0] rsp_read;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rsp_read[p] = i_rsp_valid[p] && (32'(i_rsp[p].track) < READ_ENTRIES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      done_r <= '0;
    end else begin
      // Answers
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (rsp_read[p]) begin
          done_r[i_rsp[p].track] <= 1'b1;
        end
      end
      if (i_lrd_done) begin
        done_r[i_lrd_done_entry] <= 1'b1;
      end

      // Release after the last R beat, or wait for the next refusal behind it
      if (i_release) begin
        used_r[i_release_entry] <= !release_free;
        done_r[i_release_entry] <= 1'b0;
      end
      if (redo_valid) begin
        done_r[redo_entry] <= 1'b1;
      end

      // New split
      if (append) begin
        used_r[append_entry] <= 1'b1;
        done_r[append_entry] <= (p1_cmd_r.kind == KIND_ANSWER);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (rsp_read[p]) begin
        status_r[i_rsp[p].track]    <= i_rsp[p].status;
        line_base_r[i_rsp[p].track] <= i_rsp[p].line_base;
        lines_r[i_rsp[p].track]     <= 4'(i_rsp[p].lines);
      end
    end
    if (i_lrd_done) begin
      status_r[i_lrd_done_entry] <= RSP_OK;
      lines_r[i_lrd_done_entry]  <= '0;
    end
    if (redo_valid) begin
      lines_r[redo_entry] <= '0;
    end
    if (append) begin
      entry_id_r[append_entry] <= append_id;
      if (p1_cmd_r.kind == KIND_ANSWER) begin
        lines_r[append_entry] <= '0;
      end
    end
  end

  assign o_sendable       = used_r & done_r & head;
  assign o_pick_id        = entry_id_r[i_pick];
  assign o_pick_status    = status_r[i_pick];
  assign o_pick_line_base = line_base_r[i_pick];
  assign o_pick_lines     = lines_r[i_pick];

  // REFUSED READS
  tdy_axi_out_refq #(
      .ID_W        (ID_W),
      .READ_ENTRIES(READ_ENTRIES)
  ) u_refq (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_entry_append      (append),
      .i_entry_append_entry(append_entry),
      .i_entry_append_id   (append_id),
      .i_release           (i_release),
      .i_release_entry     (i_release_entry),
      .i_release_id        (release_id),
      .i_release_port      (i_release_port),
      .i_release_tlp       (i_release_tlp),
      .o_release_free      (release_free),
      .i_query_id          (cmd_id),
      .o_anchor_valid      (anchor_valid),
      .o_anchor_entry      (anchor_entry),
      .o_rec_avail         (rec_avail),
      .o_rec_next          (rec_next),
      .i_rec_take          (split_go && split_record),
      .i_push              (p1_record_r),
      .i_push_rec          (p1_rec_r),
      .i_push_id           (p1_id_r),
      .i_push_anchor       (p1_anchor_r),
      .i_push_beats        (beats),
      .o_hold              (refusal_hold),
      .o_redo_valid        (redo_valid),
      .o_redo_entry        (redo_entry),
      .o_redo_rinfo        (redo_rinfo)
  );

  // The splitter stops while a refusal is read out, so the split stage is
  // idle when the refusal's description is written
  assign o_rinfo_we    = p1_valid_r || redo_valid;
  assign o_rinfo_entry = redo_valid ? redo_entry : p1_entry_r;
  assign o_rinfo       = redo_valid ? redo_rinfo : rinfo;

  // ISSUE
  tdy_axi_out_issue #(
      .NUM_PORTS    (NUM_PORTS),
      .TRACK_ENTRIES(TRACK_ENTRIES)
  ) u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_append      (p1_valid_r && sends_tlp),
      .i_append_entry(p1_entry_r),
      .i_append_port (p1_cmd_r.port),
      .i_append_req  ({req.is_cfg, req.vid_read, lines, req.lane, req.hdr}),
      .o_np_valid    (o_np_valid),
      .o_np          (o_np),
      .i_np_ready    (i_np_ready),
      .i_tag_free    (i_tag_free),
      .i_wnp_valid   (i_wnp_valid),
      .i_wnp         (i_wnp),
      .o_wnp_take    (o_wnp_take)
  );

  // Fields of the shared structs that the read side does not need
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{i_glb_ctl, p1_cmd_r.len, p1_start_r[PAGE_W], req.track, req.lines, req.data};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // ASSERTIONS
  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> cmd_push_ready);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    append |-> !used_r[append_entry] || (release_free && (i_release_entry == append_entry)));

  a_release_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> used_r[i_release_entry] && done_r[i_release_entry] && head[i_release_entry]);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_rsp_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_read[p] |-> used_r[i_rsp[p].track] && !done_r[i_rsp[p].track]);
  end

  a_lrd_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lrd_done |-> used_r[i_lrd_done_entry] && !done_r[i_lrd_done_entry]);

  a_free_entry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    entry_take |-> 32'(entry_next) < READ_ENTRIES);

  a_refuse_before_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    split_go && refuse |-> !split_started && split_last);

  a_record_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    split_go && split_record |-> refuse && (cmd_eff.kind == KIND_ANSWER));

  // A record waits behind a live entry of its own ID
  a_record_anchor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_record_r |-> (used_r[p1_anchor_r] || (append && (append_entry == p1_anchor_r))) &&
      ((entry_id_r[p1_anchor_r] == p1_id_r) || (append && (append_entry == p1_anchor_r))));

  a_record_not_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p1_record_r && p1_valid_r));

  // The description RAM has one write port
  a_redo_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) redo_valid |-> !p1_valid_r);

  a_redo_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    redo_valid |-> used_r[redo_entry] && !done_r[redo_entry] && head[redo_entry]);
`endif

endmodule
