// Outstanding non-posted requests of one port: tags, completion-buffer lines, timeouts and CRS retry.
module tdy_tag
  import tdy_pkg::*;
  import tdy_tag_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = TAG_ENTRIES,
    parameter int unsigned STAMP_W = TIMER_US_W  // timer width, limits must stay below 2**STAMP_W
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_tick_1us,
    input  logic            i_flush,             // answer every outstanding request
    input  tdy_rsp_status_e i_flush_status,      // RSP_UR on link down, RSP_CONTAINED under DPC
    input  logic            i_flush_quarantine,  // link stays up, answered entries are quarantined
    output logic            o_flush_active,      // a flush walk is running

    input  logic         i_np_valid,   // from tdy_axi_out
    input  tdy_np_req_t  i_np,
    output logic         o_np_ready,
    output logic         o_tag_free,   // an entry is free and no request waits
    output logic         o_txn_valid,  // to tdy_ord_tx
    output tdy_tx_line_t o_txn,
    input  logic         i_txn_ready,

    output logic              o_rsp_valid,        // to tdy_axi_out
    output tdy_np_rsp_t       o_rsp,
    input  logic              i_line_free_valid,  // lines read out by tdy_axi_out
    input  logic        [5:0] i_line_free_base,
    input  logic        [3:0] i_line_free_count,

    // to tdy_cpl
    output logic [TAG_ENTRIES-1:0]                o_live,              // pending, no retry waiting
    output logic [TAG_ENTRIES-1:0][TAG_GEN_W-1:0] o_live_gen,
    output logic                                  o_alloc_valid,
    output logic [TAG_ENTRY_W-1:0]                o_alloc_entry,
    output logic [       BCNT_W:0]                o_alloc_bytes,       // 1 to 4096
    output logic [            6:0]                o_alloc_lower_addr,
    output logic [            5:0]                o_alloc_lane,
    output logic [            5:0]                o_alloc_line_base,
    output logic                                  o_alloc_read,        // completions carry data
    output logic                                  o_alloc_cfg,         // CRS allowed

    // from tdy_cpl
    input logic                              i_upd_valid,
    input logic            [TAG_ENTRY_W-1:0] i_upd_entry,
    input logic            [  TAG_GEN_W-1:0] i_upd_gen,
    input logic                              i_upd_crs,
    input tdy_rsp_status_e                   i_upd_status,

    // verilator lint_off UNUSEDSIGNAL
    // Only the tag enables and CRS Software Visibility are read here.
    input  tdy_bridge_cfg_t                  i_bridge,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                             i_cto_disable,
    input  logic            [TIMER_US_W-1:0] i_cto_us,
    input  logic            [          15:0] i_crs_interval_us,
    input  logic            [TIMER_US_W-1:0] i_crs_limit_us,
    output tdy_err_evt_t                     o_err_evt
);

  localparam int unsigned ENTRY_W = TAG_ENTRY_W;
  localparam int unsigned GEN_W = TAG_GEN_W;
  localparam int unsigned LINE_IDX_W = 6;
  localparam int unsigned LINE_CNT_W = 7;
  localparam int unsigned SHORT_TAG_ENTRIES = 32;

  // REQUEST INPUT
  logic                   head_valid_r;
  tdy_np_req_t            head_r;
  logic                   head_held_nxt;
  logic        [     6:0] next_lines;
  logic                   req_read;
  logic                   req_mem;
  logic        [BCNT_W:0] req_bytes;
  logic        [     6:0] req_lower_addr;
  logic                   alloc;
  logic                   refuse;  // head answered during a flush without a tag

  tdy_tag_req u_req (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_np_valid      (i_np_valid),
      .i_np            (i_np),
      .o_np_ready      (o_np_ready),
      .i_take          (alloc || refuse),
      .o_head_valid    (head_valid_r),
      .o_head          (head_r),
      .o_held_nxt      (head_held_nxt),
      .o_next_lines    (next_lines),
      .o_req_read      (req_read),
      .o_req_mem       (req_mem),
      .o_req_bytes     (req_bytes),
      .o_req_lower_addr(req_lower_addr)
  );

  // ENTRY TABLE
  tdy_tag_state_e                   state_r                                 [NUM_ENTRIES];
  logic           [      GEN_W-1:0] gen_r                                   [NUM_ENTRIES];
  logic           [    TRACK_W-1:0] track_r                                 [NUM_ENTRIES];
  logic           [ LINE_IDX_W-1:0] base_r                                  [NUM_ENTRIES];
  logic           [ LINE_CNT_W-1:0] lines_r                                 [NUM_ENTRIES];
  logic           [    STAMP_W-1:0] stamp_r                                 [NUM_ENTRIES];
  logic           [    STAMP_W-1:0] crs_stamp_r                             [NUM_ENTRIES];
  logic           [NUM_ENTRIES-1:0] vid_read_r;
  logic           [NUM_ENTRIES-1:0] single_r;  // answered by one completion
  logic           [NUM_ENTRIES-1:0] crs_seen_r;
  logic           [NUM_ENTRIES-1:0] resend_r;
  tdy_tag_state_e                   state_nxt                               [NUM_ENTRIES];
  logic           [      GEN_W-1:0] gen_nxt                                 [NUM_ENTRIES];
  logic           [    STAMP_W-1:0] stamp_nxt                               [NUM_ENTRIES];
  logic           [    STAMP_W-1:0] crs_stamp_nxt                           [NUM_ENTRIES];
  logic           [NUM_ENTRIES-1:0] crs_seen_nxt;
  logic           [NUM_ENTRIES-1:0] resend_nxt;

  // FREE ENTRY PICK
  logic           [NUM_ENTRIES-1:0] free_vec;
  logic           [NUM_ENTRIES-1:0] free_cand;
  logic           [    ENTRY_W-1:0] free_idx_r;
  logic                             free_any_r;
  logic           [    ENTRY_W-1:0] free_idx_nxt;
  logic                             free_any_nxt;
  logic                             short_tags;

  assign short_tags = !i_bridge.ext_tag_en && !i_bridge.tag10_req_en;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      free_vec[e] = (state_r[e] == ST_FREE) && !(short_tags && e >= SHORT_TAG_ENTRIES);
    end
    free_cand = free_vec;
    if (alloc) begin
      free_cand[free_idx_r] = 1'b0;
    end
    free_any_nxt = 1'b0;
    free_idx_nxt = '0;
    for (int e = NUM_ENTRIES - 1; e >= 0; e--) begin
      if (free_cand[e]) begin
        free_any_nxt = 1'b1;
        free_idx_nxt = ENTRY_W'(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_idx_r <= '0;
      free_any_r <= 1'b0;
    end else begin
      free_idx_r <= free_idx_nxt;
      free_any_r <= free_any_nxt;
    end
  end

  // A non-posted write is handed over only on this, so it never waits here
  // for a tag outside the wait limit of tdy_axi_out. No tag is free while a
  // flush walk runs.
  logic tag_free_r;
  logic flush_active_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_free_r <= 1'b0;
    end else begin
      tag_free_r <= free_any_nxt && !head_held_nxt && !flush_active_nxt;
    end
  end

  assign o_tag_free = tag_free_r;

  // GENERATION
  logic [GEN_W-1:0] alloc_gen;
  logic [GEN_W-1:0] cur_gen;

  assign cur_gen = gen_r[free_idx_r];

  always_comb begin
    if (i_bridge.tag10_req_en) begin
      alloc_gen = (cur_gen < GEN_W'(4) || cur_gen == GEN_W'(15)) ? GEN_W'(4) : cur_gen + GEN_W'(1);
    end else if (i_bridge.ext_tag_en) begin
      alloc_gen = (cur_gen >= GEN_W'(3)) ? GEN_W'(0) : cur_gen + GEN_W'(1);
    end else begin
      alloc_gen = '0;
    end
  end

  // Tag goes in T9, T8 and DW1 bits 15:8
  tdy_tlp_hdr_t tagged_hdr;

  always_comb begin
    tagged_hdr = head_r.hdr;
    tagged_hdr.dw0.tag9 = alloc_gen[3];
    tagged_hdr.dw0.tag8 = alloc_gen[2];
    tagged_hdr.dw1[15:8] = {alloc_gen[1:0], free_idx_r};
  end

  // COMPLETION-BUFFER LINES
  logic                  lines_ok;
  logic [LINE_IDX_W-1:0] line_base;

  tdy_tag_lines u_lines (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_head_valid(head_valid_r),
      .i_head_lines(head_r.lines),
      .i_next_lines(next_lines),
      .i_take      (alloc || refuse),
      .i_alloc     (alloc),
      .o_lines_ok  (lines_ok),
      .o_line_base (line_base),
      .i_free_valid(i_line_free_valid),
      .i_free_base (i_line_free_base),
      .i_free_count(i_line_free_count)
  );

  // FLUSH WALK
  // A flush request gets one walk, and further walks only while some entry
  // is left for a walk of that kind, so a flush held through a long link-down
  // leaves no walk to run into the returned link.
  logic                              flush_active_r;
  logic            [    ENTRY_W-1:0] flush_ptr_r;
  tdy_rsp_status_e                   flush_status_r;
  logic                              flush_quar_r;  // walk quarantines what it answers
  logic                              flush_busy;
  logic                              flush_step;
  logic                              flush_start;
  logic                              flush_req_r;  // i_flush one cycle ago
  logic                              flush_new;  // request without its walk yet
  logic                              flush_new_r;
  logic                              flush_end;
  logic                              flush_left;  // some entry for a walk of this kind
  logic            [NUM_ENTRIES-1:0] entry_taken;
  logic            [NUM_ENTRIES-1:0] entry_open;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      entry_taken[e] = (state_r[e] != ST_FREE);
      entry_open[e]  = (state_r[e] == ST_PEND) || (state_r[e] == ST_CRS_WAIT);
    end
  end

  assign flush_busy = flush_active_r || i_flush;
  assign o_flush_active = flush_active_r;
  assign flush_new = (i_flush && !flush_req_r) || flush_new_r;
  assign flush_left = i_flush_quarantine ? (entry_open != '0) : (entry_taken != '0);
  assign flush_start = !flush_active_r && i_flush && (flush_new || flush_left);
  assign flush_step = flush_active_r && !i_upd_valid;
  assign flush_end = flush_step && (flush_ptr_r == ENTRY_W'(NUM_ENTRIES - 1));
  assign flush_active_nxt = flush_start || (flush_active_r && !flush_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_active_r <= 1'b0;
      flush_ptr_r <= '0;
      flush_status_r <= RSP_UR;
      flush_quar_r <= 1'b0;
      flush_req_r <= 1'b0;
      flush_new_r <= 1'b0;
    end else begin
      flush_active_r <= flush_active_nxt;
      flush_req_r <= i_flush;
      flush_new_r <= i_flush && flush_new && !flush_start;
      if (flush_start) begin
        flush_ptr_r <= '0;
        flush_status_r <= i_flush_status;
        flush_quar_r <= i_flush_quarantine;
      end else if (flush_step) begin
        flush_ptr_r <= flush_ptr_r + ENTRY_W'(1);
      end
    end
  end

  // TIMER SCAN
  logic           [STAMP_W-1:0] now;
  logic           [ENTRY_W-1:0] scan_idx;
  logic                         scan_ev_valid;
  logic           [ENTRY_W-1:0] scan_ev_idx;
  logic           [  GEN_W-1:0] scan_ev_gen;
  tdy_tag_event_e               scan_ev_kind;

  tdy_tag_scan #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .STAMP_W    (STAMP_W)
  ) u_scan (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_tick_1us       (i_tick_1us),
      .i_cto_disable    (i_cto_disable),
      .i_cto_us         (i_cto_us),
      .i_crs_interval_us(i_crs_interval_us),
      .i_crs_limit_us   (i_crs_limit_us),
      .o_now            (now),
      .o_scan_idx       (scan_idx),
      .i_scan_state     (state_r[scan_idx]),
      .i_scan_gen       (gen_r[scan_idx]),
      .i_scan_stamp     (stamp_r[scan_idx]),
      .i_scan_crs_stamp (crs_stamp_r[scan_idx]),
      .o_ev_valid       (scan_ev_valid),
      .o_ev_idx         (scan_ev_idx),
      .o_ev_gen         (scan_ev_gen),
      .o_ev_kind        (scan_ev_kind)
  );

  // UPDATE PORT
  logic                          upd_valid;
  logic            [ENTRY_W-1:0] upd_idx;
  tdy_tag_event_e                upd_kind;
  logic                          upd_apply;
  logic                          answer;
  tdy_rsp_status_e               answer_status;
  logic                          to_quarantine;
  logic                          timeout_hit;

  tdy_tag_upd #(
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_upd (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_upd_valid       (i_upd_valid),
      .i_upd_entry       (i_upd_entry),
      .i_upd_gen         (i_upd_gen),
      .i_upd_crs         (i_upd_crs),
      .i_upd_status      (i_upd_status),
      .i_flush_active    (flush_active_r),
      .i_flush_ptr       (flush_ptr_r),
      .i_flush_status    (flush_status_r),
      .i_flush_quarantine(flush_quar_r),
      .i_scan_valid      (scan_ev_valid),
      .i_scan_idx        (scan_ev_idx),
      .i_scan_gen        (scan_ev_gen),
      .i_scan_kind       (scan_ev_kind),
      .i_state           (state_r),
      .i_gen             (gen_r),
      .i_resend          (resend_r),
      .i_single          (single_r),
      .i_vid_read        (vid_read_r),
      .i_crs_sv_en       (i_bridge.crs_sv_en),
      .o_valid           (upd_valid),
      .o_idx             (upd_idx),
      .o_kind            (upd_kind),
      .o_apply           (upd_apply),
      .o_answer          (answer),
      .o_answer_status   (answer_status),
      .o_to_quarantine   (to_quarantine),
      .o_timeout         (timeout_hit)
  );

  // FORWARDING
  logic               rs_send;
  logic [ENTRY_W-1:0] rs2_idx;
  logic               out_free;

  tdy_tag_fwd #(
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_fwd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc      (alloc),
      .i_alloc_idx  (free_idx_r),
      .i_alloc_cfg  (head_r.is_cfg),
      .i_alloc_hdr  (tagged_hdr),
      .i_alloc_data (head_r.data),
      .i_resend     (resend_r),
      .i_flush_busy (flush_busy),
      .i_upd_valid  (upd_valid),
      .i_upd_idx    (upd_idx),
      .o_resend_send(rs_send),
      .o_resend_idx (rs2_idx),
      .o_out_free   (out_free),
      .o_txn_valid  (o_txn_valid),
      .o_txn        (o_txn),
      .i_txn_ready  (i_txn_ready)
  );

  // ALLOCATION
  logic entry_ok;

  assign entry_ok = !(short_tags && free_idx_r >= ENTRY_W'(SHORT_TAG_ENTRIES));
  assign alloc = head_valid_r && free_any_r && entry_ok && lines_ok && out_free && !rs_send &&
      !flush_busy;

  // A request that meets a flush request is answered at once, in a cycle
  // without another answer, because the link it waits for may never come
  // back. A walk that outlasts its request only holds the head.
  assign refuse = head_valid_r && i_flush && !answer;

  // ENTRY UPDATE
  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      state_nxt[e] = state_r[e];
      gen_nxt[e] = gen_r[e];
      stamp_nxt[e] = stamp_r[e];
      crs_stamp_nxt[e] = crs_stamp_r[e];
      crs_seen_nxt[e] = crs_seen_r[e];
      resend_nxt[e] = resend_r[e];
    end

    if (rs_send) begin
      resend_nxt[rs2_idx] = 1'b0;
    end

    if (alloc) begin
      state_nxt[free_idx_r] = ST_PEND;
      gen_nxt[free_idx_r] = alloc_gen;
      stamp_nxt[free_idx_r] = now;
      crs_seen_nxt[free_idx_r] = 1'b0;
      resend_nxt[free_idx_r] = 1'b0;
    end

    if (upd_apply) begin
      unique case (upd_kind)
        // A retry not yet sent is dropped with the request it belongs to
        EV_END, EV_TIMEOUT, EV_FLUSH: begin
          state_nxt[upd_idx]  = to_quarantine ? ST_QUAR : ST_FREE;
          stamp_nxt[upd_idx]  = now;
          resend_nxt[upd_idx] = 1'b0;
        end
        EV_CRS: begin
          resend_nxt[upd_idx] = 1'b0;
          if (answer) begin
            state_nxt[upd_idx] = ST_FREE;
          end else begin
            state_nxt[upd_idx] = ST_CRS_WAIT;
            stamp_nxt[upd_idx] = now;
            if (!crs_seen_r[upd_idx]) begin
              crs_stamp_nxt[upd_idx] = now;
              crs_seen_nxt[upd_idx]  = 1'b1;
            end
          end
        end
        EV_RESEND: begin
          state_nxt[upd_idx]  = ST_PEND;
          stamp_nxt[upd_idx]  = now;
          resend_nxt[upd_idx] = 1'b1;
        end
        default: begin
          state_nxt[upd_idx]  = ST_FREE;
          resend_nxt[upd_idx] = 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        state_r[e] <= ST_FREE;
        gen_r[e]   <= '0;
      end
      crs_seen_r <= '0;
      resend_r   <= '0;
    end else begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        state_r[e] <= state_nxt[e];
        gen_r[e] <= gen_nxt[e];
        crs_seen_r[e] <= crs_seen_nxt[e];
        resend_r[e] <= resend_nxt[e];
      end
    end
  end

  // Timer values matter only in the states that read them.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      stamp_r[e] <= stamp_nxt[e];
      crs_stamp_r[e] <= crs_stamp_nxt[e];
    end
    if (alloc) begin
      track_r[free_idx_r] <= head_r.track;
      base_r[free_idx_r] <= line_base;
      lines_r[free_idx_r] <= head_r.lines;
      vid_read_r[free_idx_r] <= head_r.vid_read;
      single_r[free_idx_r] <= !(req_mem && req_read);
    end
  end

  // ANSWERS AND NOTICES
  logic                           rsp_valid_r;
  tdy_np_rsp_t                    rsp_r;
  tdy_err_evt_t                   err_r;
  logic         [TAG_ENTRIES-1:0] live_r;
  logic         [TAG_ENTRIES-1:0] live_nxt;
  logic                           alloc_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      alloc_valid_r <= 1'b0;
      live_r <= '0;
      err_r <= '0;
    end else begin
      rsp_valid_r <= answer || refuse;
      alloc_valid_r <= alloc;
      live_r <= live_nxt;
      err_r <= '0;
      err_r.unc[UNC_CPL_TIMEOUT] <= timeout_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (answer) begin
      rsp_r.track <= track_r[upd_idx];
      rsp_r.status <= answer_status;
      rsp_r.line_base <= base_r[upd_idx];
      rsp_r.lines <= lines_r[upd_idx];
    end else if (refuse) begin
      rsp_r.track <= head_r.track;
      rsp_r.status <= flush_active_r ? flush_status_r : i_flush_status;
      rsp_r.line_base <= '0;
      rsp_r.lines <= '0;
    end
    if (alloc) begin
      o_alloc_entry <= free_idx_r;
      o_alloc_bytes <= req_bytes;
      o_alloc_lower_addr <= req_lower_addr;
      o_alloc_lane <= head_r.lane;
      o_alloc_line_base <= line_base;
      o_alloc_read <= req_read;
      o_alloc_cfg <= head_r.is_cfg;
    end
  end

  for (genvar e = 0; e < TAG_ENTRIES; e++) begin : g_live
    if (e < NUM_ENTRIES) begin : g_used
      assign live_nxt[e]   = (state_nxt[e] == ST_PEND) && !resend_nxt[e];
      assign o_live_gen[e] = gen_r[e];
    end else begin : g_unused
      assign live_nxt[e]   = 1'b0;
      assign o_live_gen[e] = '0;
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp = rsp_r;
  assign o_live = live_r;
  assign o_alloc_valid = alloc_valid_r;
  assign o_err_evt = err_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [NUM_ENTRIES-1:0] free_all;
  logic [NUM_ENTRIES-1:0] pend_vec;

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      free_all[e] = state_r[e] == ST_FREE;
      pend_vec[e] = state_r[e] == ST_PEND;
    end
  end

  // No tag is handed out while its entry may still see completions
  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc |-> state_r[free_idx_r] == ST_FREE);

  // Exactly one answer: only an open entry can be answered, and it closes
  a_answer_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer |-> entry_open[upd_idx]);

  a_answer_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer |=> !entry_open[$past(upd_idx)]);

  a_tag10_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc && i_bridge.tag10_req_en |-> alloc_gen >= GEN_W'(4));

  a_flush_holds_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_busy |-> !alloc);

  // A held flush request with every entry free starts no further walk
  a_walk_needs_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !flush_active_r && !flush_new && (entry_taken == '0) |=> !flush_active_r);

  a_no_tag_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_active_r |-> !o_tag_free);

  a_one_answer_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(answer && refuse) && !(alloc && refuse));

  // A finished walk leaves no entry open, and every entry free unless it
  // quarantined what it answered
  logic walk_clean;
  logic walk_visit_taken;

  assign walk_clean = (entry_open == '0) && (flush_quar_r || &free_all);
  assign walk_visit_taken = flush_step && flush_quar_r && entry_taken[flush_ptr_r];

  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(flush_active_r) |-> walk_clean);

  // The device may still answer what a quarantining walk ended
  a_walk_keeps_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_visit_taken |-> state_nxt[flush_ptr_r] != ST_FREE);

  a_tag_free_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag_free |-> o_np_ready);

  // A CRS retry is only scheduled for, and sent by, a request still waiting
  a_retry_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (resend_r & ~pend_vec) == '0);

  a_retry_send_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rs_send |-> pend_vec[rs2_idx]);

`endif

  // Invariants of the tag proof, one expression each, also run in simulation
`ifdef FORMAL
  `define TDY_TAG_PROOF
`elsif SYNTHESIS
`else
  `define TDY_TAG_PROOF
`endif
`ifdef TDY_TAG_PROOF
  logic [NUM_ENTRIES-1:0] walked_done;  // entries behind the walk are closed

  always_comb begin
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      walked_done[e] = (32'(flush_ptr_r) <= e) ||
          (flush_quar_r ? !entry_open[e] : (state_r[e] == ST_FREE));
    end
  end

  a_free_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !free_any_r || (32'(free_idx_r) < NUM_ENTRIES && state_r[free_idx_r] == ST_FREE));

  a_alloc_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !alloc_valid_r || (32'(o_alloc_entry) < NUM_ENTRIES && state_r[o_alloc_entry] == ST_PEND));

  a_walk_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !flush_active_r || (32'(flush_ptr_r) < NUM_ENTRIES && walked_done == '1));
  `undef TDY_TAG_PROOF
`endif

endmodule
