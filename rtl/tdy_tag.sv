// Outstanding non-posted requests of one port: tags, completion-buffer lines, timeouts and CRS retry.
module tdy_tag
  import tdy_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = TAG_ENTRIES,
    parameter int unsigned STAMP_W = TIMER_US_W  // timer width, limits must stay below 2**STAMP_W
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_tick_1us,
    input  logic            i_flush,         // answer every outstanding request
    input  tdy_rsp_status_e i_flush_status,  // RSP_UR on link down, RSP_CONTAINED under DPC
    output logic            o_flush_active,  // a flush walk is running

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
  localparam int unsigned LINES = 64;  // completion buffer
  localparam int unsigned LINE_IDX_W = 6;
  localparam int unsigned LINE_CNT_W = 7;
  localparam int unsigned CTO_DEFAULT_US = 50_000;
  localparam int unsigned TAIL_STEP_MAX = 4;  // freed lines reclaimed per cycle
  localparam int unsigned SHORT_TAG_ENTRIES = 32;
  localparam int unsigned RETRY_W = 128;  // header DW0 to DW2 and one data DW

  typedef enum logic [1:0] {
    ST_FREE = 2'd0,
    ST_PEND = 2'd1,
    ST_CRS_WAIT = 2'd2,
    ST_QUAR = 2'd3
  } entry_state_e;

  typedef enum logic [2:0] {
    EV_END = 3'd0,
    EV_CRS = 3'd1,
    EV_FLUSH = 3'd2,
    EV_TIMEOUT = 3'd3,
    EV_QUAR_EXPIRE = 3'd4,
    EV_RESEND = 3'd5,
    EV_CRS_LIMIT = 3'd6
  } event_e;

  // INPUT REGISTERS
  logic        ready_r;
  logic        head_valid_r;
  tdy_np_req_t head_r;
  logic        skid_valid_r;
  tdy_np_req_t skid_r;
  logic        head_valid_nxt;
  tdy_np_req_t head_nxt;
  logic        skid_valid_nxt;
  tdy_np_req_t skid_nxt;
  logic        np_take;
  logic        alloc;
  logic        refuse;  // head answered during a flush without a tag

  assign np_take = i_np_valid && ready_r;

  always_comb begin
    head_valid_nxt = head_valid_r;
    head_nxt = head_r;
    skid_valid_nxt = skid_valid_r;
    skid_nxt = skid_r;
    if (!head_valid_r || alloc || refuse) begin
      if (skid_valid_r) begin
        head_valid_nxt = 1'b1;
        head_nxt = skid_r;
        skid_valid_nxt = np_take;
        skid_nxt = i_np;
      end else begin
        head_valid_nxt = np_take;
        head_nxt = i_np;
      end
    end else if (np_take) begin
      skid_valid_nxt = 1'b1;
      skid_nxt = i_np;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      head_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      ready_r <= !skid_valid_nxt;
      head_valid_r <= head_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    skid_r <= skid_nxt;
  end

  assign o_np_ready = ready_r;

  // REQUEST DECODE
  tdy_tlp_hdr_t            req_hdr;
  logic         [     3:0] first_be;
  logic         [     3:1] last_be;  // bit 0 is implied when Length is above 1
  logic                    req_read;
  logic                    req_mem;
  logic         [ LEN_W:0] req_dwords;
  logic         [     1:0] first_skip;
  logic         [     1:0] last_skip;
  logic         [     1:0] first_last;
  logic         [     6:2] req_addr_low;
  logic         [BCNT_W:0] req_bytes;
  logic         [     6:0] req_lower_addr;

  assign req_hdr = head_r.tlp.hdr;
  assign first_be = req_hdr.dw1[3:0];
  assign last_be = req_hdr.dw1[7:5];
  assign req_read = head_r.lines != '0;
  assign req_mem = req_hdr.dw0.typ == TYPE_MEM;
  assign req_dwords = (req_hdr.dw0.length == '0) ? (LEN_W + 1)'(1 << LEN_W) :
      {1'b0, req_hdr.dw0.length};
  assign req_addr_low = tdy_fmt_is_4dw(req_hdr.dw0.fmt) ? req_hdr.dw3[6:2] : req_hdr.dw2[6:2];

  always_comb begin
    first_skip = 2'd0;
    if (!first_be[0]) begin
      first_skip = first_be[1] ? 2'd1 : first_be[2] ? 2'd2 : first_be[3] ? 2'd3 : 2'd0;
    end
    last_skip  = last_be[3] ? 2'd0 : last_be[2] ? 2'd1 : last_be[1] ? 2'd2 : 2'd3;
    first_last = first_be[3] ? 2'd3 : first_be[2] ? 2'd2 : first_be[1] ? 2'd1 : 2'd0;
  end

  // Byte Count and Lower Address the first completion must carry
  always_comb begin
    if (!(req_mem && req_read)) begin
      req_bytes = (BCNT_W + 1)'(4);
      req_lower_addr = '0;
    end else begin
      req_lower_addr = {req_addr_low[6:2], first_skip};
      if (req_dwords == (LEN_W + 1)'(1)) begin
        if (first_be == 4'b0000) begin
          req_bytes = (BCNT_W + 1)'(1);
        end else begin
          req_bytes = (BCNT_W + 1)'(first_last - first_skip) + (BCNT_W + 1)'(1);
        end
      end else begin
        req_bytes = (BCNT_W + 1)'({req_dwords, 2'b00}) - (BCNT_W + 1)'(first_skip) -
            (BCNT_W + 1)'(last_skip);
      end
    end
  end

  // ENTRY TABLE
  entry_state_e                   state_r                                 [NUM_ENTRIES];
  logic         [      GEN_W-1:0] gen_r                                   [NUM_ENTRIES];
  logic         [    TRACK_W-1:0] track_r                                 [NUM_ENTRIES];
  logic         [ LINE_IDX_W-1:0] base_r                                  [NUM_ENTRIES];
  logic         [ LINE_CNT_W-1:0] lines_r                                 [NUM_ENTRIES];
  logic         [    STAMP_W-1:0] stamp_r                                 [NUM_ENTRIES];
  logic         [    STAMP_W-1:0] crs_stamp_r                             [NUM_ENTRIES];
  logic         [NUM_ENTRIES-1:0] vid_read_r;
  logic         [NUM_ENTRIES-1:0] single_r;  // answered by one completion
  logic         [NUM_ENTRIES-1:0] crs_seen_r;
  logic         [NUM_ENTRIES-1:0] resend_r;
  entry_state_e                   state_nxt                               [NUM_ENTRIES];
  logic         [      GEN_W-1:0] gen_nxt                                 [NUM_ENTRIES];
  logic         [    STAMP_W-1:0] stamp_nxt                               [NUM_ENTRIES];
  logic         [    STAMP_W-1:0] crs_stamp_nxt                           [NUM_ENTRIES];
  logic         [NUM_ENTRIES-1:0] crs_seen_nxt;
  logic         [NUM_ENTRIES-1:0] resend_nxt;

  // TIMER BASE
  logic         [    STAMP_W-1:0] now_r;
  logic         [    STAMP_W-1:0] cto_limit_r;
  logic                           cto_en_r;
  logic         [    STAMP_W-1:0] crs_interval_r;
  logic         [    STAMP_W-1:0] crs_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
      cto_limit_r <= STAMP_W'(CTO_DEFAULT_US);
      cto_en_r <= 1'b0;
      crs_interval_r <= '0;
      crs_limit_r <= '0;
    end else begin
      if (i_tick_1us) begin
        now_r <= now_r + STAMP_W'(1);
      end
      cto_limit_r <= (i_cto_us == '0) ? STAMP_W'(CTO_DEFAULT_US) : STAMP_W'(i_cto_us);
      cto_en_r <= !i_cto_disable;
      crs_interval_r <= STAMP_W'(i_crs_interval_us);
      crs_limit_r <= STAMP_W'(i_crs_limit_us);
    end
  end

  // FREE ENTRY PICK
  logic [NUM_ENTRIES-1:0] free_vec;
  logic [NUM_ENTRIES-1:0] free_cand;
  logic [    ENTRY_W-1:0] free_idx_r;
  logic                   free_any_r;
  logic [    ENTRY_W-1:0] free_idx_nxt;
  logic                   free_any_nxt;
  logic                   short_tags;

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
  // for a tag outside the wait limit of tdy_axi_out.
  logic tag_free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_free_r <= 1'b0;
    end else begin
      tag_free_r <= free_any_nxt && !head_valid_nxt && !skid_valid_nxt;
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
    tagged_hdr = req_hdr;
    tagged_hdr.dw0.tag9 = alloc_gen[3];
    tagged_hdr.dw0.tag8 = alloc_gen[2];
    tagged_hdr.dw1[15:8] = {alloc_gen[1:0], free_idx_r};
  end

  // COMPLETION-BUFFER LINES
  logic [     LINES-1:0] busy_r;
  logic [LINE_IDX_W-1:0] line_head_r;
  logic [LINE_IDX_W-1:0] line_tail_r;
  logic [LINE_CNT_W-1:0] span_r;  // lines from tail to head
  logic [     LINES-1:0] alloc_mask;
  logic [     LINES-1:0] free_mask;
  logic [LINE_CNT_W-1:0] tail_step;
  logic                  lines_ok;

  function automatic logic [LINES-1:0] range_mask(input logic [LINE_IDX_W-1:0] base,
                                                  input logic [LINE_CNT_W-1:0] count);
    logic [LINES-1:0] ones;
    ones = (count >= LINE_CNT_W'(LINES)) ? '1 : ((LINES'(1) << count) - LINES'(1));
    return (ones << base) | (ones >> (LINES - 32'(base)));
  endfunction

  assign alloc_mask = range_mask(line_head_r, head_r.lines);
  assign free_mask  = range_mask(i_line_free_base, LINE_CNT_W'(i_line_free_count));
  assign lines_ok   = ({1'b0, span_r} + {1'b0, head_r.lines}) <= (LINE_CNT_W + 1)'(LINES);

  always_comb begin
    logic stop;
    stop = 1'b0;
    tail_step = '0;
    for (int k = 0; k < TAIL_STEP_MAX; k++) begin
      logic [LINE_IDX_W-1:0] line;
      line = line_tail_r + LINE_IDX_W'(k);
      if (!stop && (span_r > LINE_CNT_W'(k)) && !busy_r[line]) begin
        tail_step = LINE_CNT_W'(k + 1);
      end else begin
        stop = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      line_head_r <= '0;
      line_tail_r <= '0;
      span_r <= '0;
    end else begin
      busy_r <= (busy_r & ~(i_line_free_valid ? free_mask : '0)) | (alloc ? alloc_mask : '0);
      if (alloc) begin
        line_head_r <= line_head_r + LINE_IDX_W'(head_r.lines);
      end
      line_tail_r <= line_tail_r + LINE_IDX_W'(tail_step);
      span_r <= span_r + (alloc ? head_r.lines : '0) - tail_step;
    end
  end

  // FLUSH WALK
  logic                          flush_active_r;
  logic            [ENTRY_W-1:0] flush_ptr_r;
  tdy_rsp_status_e               flush_status_r;
  logic                          flush_busy;
  logic                          flush_step;

  assign flush_busy = flush_active_r || i_flush;
  assign o_flush_active = flush_active_r;
  assign flush_step = flush_active_r && !i_upd_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_active_r <= 1'b0;
      flush_ptr_r <= '0;
      flush_status_r <= RSP_UR;
    end else if (!flush_active_r) begin
      if (i_flush) begin
        flush_active_r <= 1'b1;
        flush_ptr_r <= '0;
        flush_status_r <= i_flush_status;
      end
    end else if (flush_step) begin
      flush_ptr_r <= flush_ptr_r + ENTRY_W'(1);
      if (flush_ptr_r == ENTRY_W'(NUM_ENTRIES - 1)) begin
        flush_active_r <= 1'b0;
      end
    end
  end

  // TIMER SCAN
  // One entry per cycle over three stages: read, subtract, compare. The
  // event names the state and generation it saw, so a stale one is dropped.
  logic         [ENTRY_W-1:0] scan_ptr_r;
  logic                       s1_valid_r;
  logic         [ENTRY_W-1:0] s1_idx_r;
  entry_state_e               s1_state_r;
  logic         [  GEN_W-1:0] s1_gen_r;
  logic         [STAMP_W-1:0] s1_stamp_r;
  logic         [STAMP_W-1:0] s1_crs_stamp_r;
  logic                       s2_valid_r;
  logic         [ENTRY_W-1:0] s2_idx_r;
  entry_state_e               s2_state_r;
  logic         [  GEN_W-1:0] s2_gen_r;
  logic         [STAMP_W-1:0] s2_elapsed_r;
  logic         [STAMP_W-1:0] s2_crs_elapsed_r;
  logic                       scan_ev_valid_r;
  logic         [ENTRY_W-1:0] scan_ev_idx_r;
  logic         [  GEN_W-1:0] scan_ev_gen_r;
  event_e                     scan_ev_kind_r;
  logic                       scan_ev_valid_nxt;
  event_e                     scan_ev_kind_nxt;

  always_comb begin
    scan_ev_valid_nxt = 1'b0;
    scan_ev_kind_nxt  = EV_TIMEOUT;
    if (s2_valid_r) begin
      unique case (s2_state_r)
        ST_PEND: begin
          scan_ev_valid_nxt = cto_en_r && (s2_elapsed_r >= cto_limit_r);
          scan_ev_kind_nxt  = EV_TIMEOUT;
        end
        ST_QUAR: begin
          scan_ev_valid_nxt = s2_elapsed_r >= cto_limit_r;
          scan_ev_kind_nxt  = EV_QUAR_EXPIRE;
        end
        ST_CRS_WAIT: begin
          if (s2_crs_elapsed_r >= crs_limit_r) begin
            scan_ev_valid_nxt = 1'b1;
            scan_ev_kind_nxt  = EV_CRS_LIMIT;
          end else begin
            scan_ev_valid_nxt = s2_elapsed_r >= crs_interval_r;
            scan_ev_kind_nxt  = EV_RESEND;
          end
        end
        default: scan_ev_valid_nxt = 1'b0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_ptr_r <= '0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      scan_ev_valid_r <= 1'b0;
    end else begin
      scan_ptr_r <= (scan_ptr_r == ENTRY_W'(NUM_ENTRIES - 1)) ? '0 : scan_ptr_r + ENTRY_W'(1);
      s1_valid_r <= 1'b1;
      s2_valid_r <= s1_valid_r;
      scan_ev_valid_r <= scan_ev_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_idx_r <= scan_ptr_r;
    s1_state_r <= state_r[scan_ptr_r];
    s1_gen_r <= gen_r[scan_ptr_r];
    s1_stamp_r <= stamp_r[scan_ptr_r];
    s1_crs_stamp_r <= crs_stamp_r[scan_ptr_r];
    s2_idx_r <= s1_idx_r;
    s2_state_r <= s1_state_r;
    s2_gen_r <= s1_gen_r;
    s2_elapsed_r <= now_r - s1_stamp_r;
    s2_crs_elapsed_r <= now_r - s1_crs_stamp_r;
    scan_ev_idx_r <= s2_idx_r;
    scan_ev_gen_r <= s2_gen_r;
    scan_ev_kind_r <= scan_ev_kind_nxt;
  end

  // UPDATE PORT
  // Completion events win, then the flush walk, then the timer scan. A scan
  // event that loses is dropped and comes back on the next round.
  logic                          upd_valid;
  logic            [ENTRY_W-1:0] upd_idx;
  logic            [  GEN_W-1:0] upd_gen;
  event_e                        upd_kind;
  tdy_rsp_status_e               upd_status;
  entry_state_e                  upd_state;
  logic                          upd_match;
  logic                          upd_apply;
  logic                          answer;
  tdy_rsp_status_e               answer_status;
  logic                          to_quarantine;
  logic                          timeout_hit;

  always_comb begin
    upd_valid = 1'b1;
    upd_idx = scan_ev_idx_r;
    upd_gen = scan_ev_gen_r;
    upd_kind = scan_ev_kind_r;
    upd_status = RSP_OK;
    if (i_upd_valid) begin
      upd_idx = i_upd_entry;
      upd_gen = i_upd_gen;
      upd_kind = i_upd_crs ? EV_CRS : EV_END;
      upd_status = i_upd_status;
    end else if (flush_active_r) begin
      upd_idx = flush_ptr_r;
      upd_gen = gen_r[flush_ptr_r];
      upd_kind = EV_FLUSH;
      upd_status = flush_status_r;
    end else begin
      upd_valid = scan_ev_valid_r;
    end
  end

  assign upd_state = state_r[upd_idx];
  assign upd_match = (32'(upd_idx) < NUM_ENTRIES) && (gen_r[upd_idx] == upd_gen);

  always_comb begin
    upd_apply = 1'b0;
    answer = 1'b0;
    answer_status = upd_status;
    to_quarantine = 1'b0;
    timeout_hit = 1'b0;
    if (upd_valid && upd_match) begin
      unique case (upd_kind)
        EV_END: begin
          upd_apply = (upd_state == ST_PEND) && !resend_r[upd_idx];
          answer = upd_apply;
          to_quarantine = !((upd_status == RSP_OK) || (upd_status == RSP_CRS_VISIBLE) ||
              (single_r[upd_idx] && ((upd_status == RSP_UR) || (upd_status == RSP_CA))));
        end
        EV_CRS: begin
          upd_apply = (upd_state == ST_PEND) && !resend_r[upd_idx];
          answer = upd_apply && i_bridge.crs_sv_en && vid_read_r[upd_idx];
          answer_status = RSP_CRS_VISIBLE;
        end
        EV_FLUSH: begin
          upd_apply = 1'b1;
          answer = (upd_state == ST_PEND) || (upd_state == ST_CRS_WAIT);
        end
        EV_TIMEOUT: begin
          upd_apply = upd_state == ST_PEND;
          answer = upd_apply;
          answer_status = RSP_TIMEOUT;
          to_quarantine = 1'b1;
          timeout_hit = upd_apply;
        end
        EV_QUAR_EXPIRE: begin
          upd_apply = upd_state == ST_QUAR;
        end
        EV_RESEND: begin
          upd_apply = upd_state == ST_CRS_WAIT;
        end
        EV_CRS_LIMIT: begin
          upd_apply = upd_state == ST_CRS_WAIT;
          answer = upd_apply;
          answer_status = RSP_UR;
        end
        default: upd_apply = 1'b0;
      endcase
    end
  end

  // RETRY SENDER
  logic                       rs2_valid_r;
  logic         [ENTRY_W-1:0] rs2_idx_r;
  logic                       rs_start;
  logic         [ENTRY_W-1:0] rs_pick;
  logic                       rs_send;
  logic                       out_free;
  logic         [RETRY_W-1:0] retry_rdata;
  logic         [RETRY_W-1:0] retry_wdata;
  logic                       txn_valid_r;
  tdy_tx_line_t               txn_r;

  assign out_free = !txn_valid_r || i_txn_ready;

  always_comb begin
    rs_pick = '0;
    for (int e = NUM_ENTRIES - 1; e >= 0; e--) begin
      if (resend_r[e]) begin
        rs_pick = ENTRY_W'(e);
      end
    end
  end

  assign rs_start = !rs2_valid_r && (|resend_r) && !flush_busy;
  assign rs_send = rs2_valid_r && resend_r[rs2_idx_r] && out_free && !flush_busy &&
      !(upd_valid && upd_idx == rs2_idx_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs2_valid_r <= 1'b0;
      rs2_idx_r   <= '0;
    end else if (rs_start) begin
      rs2_valid_r <= 1'b1;
      rs2_idx_r   <= rs_pick;
    end else if (rs_send || (rs2_valid_r && !resend_r[rs2_idx_r])) begin
      rs2_valid_r <= 1'b0;
    end
  end

  assign retry_wdata = {tagged_hdr.dw0, tagged_hdr.dw1, tagged_hdr.dw2, head_r.tlp.data[31:0]};

  tdy_ram_1r1w #(
      .WIDTH(RETRY_W),
      .DEPTH(TAG_ENTRIES)
  ) u_retry_ram (
      .i_clk  (i_clk),
      .i_we   (alloc && head_r.is_cfg),
      .i_waddr(free_idx_r),
      .i_wdata(retry_wdata),
      .i_re   (rs_start),
      .i_raddr(rs_pick),
      .o_rdata(retry_rdata)
  );

  // ALLOCATION
  logic entry_ok;

  assign entry_ok = !(short_tags && free_idx_r >= ENTRY_W'(SHORT_TAG_ENTRIES));
  assign alloc = head_valid_r && free_any_r && entry_ok && lines_ok && out_free && !rs_send &&
      !flush_busy;

  // A request that meets a flush is answered at once, in a cycle without
  // another answer, because the link it waits for may never come back.
  assign refuse = head_valid_r && flush_busy && !answer;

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
      resend_nxt[rs2_idx_r] = 1'b0;
    end

    if (alloc) begin
      state_nxt[free_idx_r] = ST_PEND;
      gen_nxt[free_idx_r] = alloc_gen;
      stamp_nxt[free_idx_r] = now_r;
      crs_seen_nxt[free_idx_r] = 1'b0;
      resend_nxt[free_idx_r] = 1'b0;
    end

    if (upd_apply) begin
      unique case (upd_kind)
        EV_END, EV_TIMEOUT: begin
          state_nxt[upd_idx] = to_quarantine ? ST_QUAR : ST_FREE;
          stamp_nxt[upd_idx] = now_r;
        end
        EV_CRS: begin
          if (answer) begin
            state_nxt[upd_idx] = ST_FREE;
          end else begin
            state_nxt[upd_idx] = ST_CRS_WAIT;
            stamp_nxt[upd_idx] = now_r;
            if (!crs_seen_r[upd_idx]) begin
              crs_stamp_nxt[upd_idx] = now_r;
              crs_seen_nxt[upd_idx]  = 1'b1;
            end
          end
        end
        EV_RESEND: begin
          state_nxt[upd_idx]  = ST_PEND;
          stamp_nxt[upd_idx]  = now_r;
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
      base_r[free_idx_r] <= line_head_r;
      lines_r[free_idx_r] <= head_r.lines;
      vid_read_r[free_idx_r] <= head_r.vid_read;
      single_r[free_idx_r] <= !(req_mem && req_read);
    end
  end

  // TRANSMIT REGISTER
  tdy_tx_line_t txn_nxt;

  always_comb begin
    txn_nxt = txn_r;
    if (rs_send) begin
      txn_nxt.sop = 1'b1;
      txn_nxt.eop = 1'b1;
      txn_nxt.peer = 1'b0;
      txn_nxt.hdr.dw0 = tdy_hdr_dw0_t'(retry_rdata[127:96]);
      txn_nxt.hdr.dw1 = retry_rdata[95:64];
      txn_nxt.hdr.dw2 = retry_rdata[63:32];
      txn_nxt.hdr.dw3 = '0;
      txn_nxt.data = LINE_W'(retry_rdata[31:0]);
    end else begin
      txn_nxt = head_r.tlp;
      txn_nxt.hdr = tagged_hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txn_valid_r <= 1'b0;
    end else if (out_free) begin
      txn_valid_r <= rs_send || alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free && (rs_send || alloc)) begin
      txn_r <= txn_nxt;
    end
  end

  assign o_txn_valid = txn_valid_r;
  assign o_txn = txn_r;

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
      o_alloc_line_base <= line_head_r;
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
  logic [LINES-1:0] busy_in_span;
  logic [NUM_ENTRIES-1:0] open_vec;
  logic [NUM_ENTRIES-1:0] free_all;

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      logic [LINE_IDX_W-1:0] distance;
      distance = LINE_IDX_W'(l) - line_tail_r;
      busy_in_span[l] = {1'b0, distance} < span_r;
    end
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      open_vec[e] = (state_r[e] == ST_PEND) || (state_r[e] == ST_CRS_WAIT);
      free_all[e] = state_r[e] == ST_FREE;
    end
  end

  a_np_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_np_valid && !o_np_ready |=> i_np_valid && $stable(
      i_np
  ));

  a_np_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_np_valid |-> i_np.lines <= LINE_CNT_W'(LINES));

  a_txn_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_txn_valid && !i_txn_ready |=> o_txn_valid && $stable(
      o_txn
  ));

  // No tag is handed out while its entry may still see completions
  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc |-> state_r[free_idx_r] == ST_FREE);

  a_alloc_free_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> (busy_r & alloc_mask) == '0);

  a_free_busy_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_line_free_valid |-> (busy_r & free_mask) == free_mask);

  a_busy_inside_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (busy_r & ~busy_in_span) == '0);

  a_span_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) span_r <= LINE_CNT_W'(LINES));

  // Exactly one answer: only an open entry can be answered, and it closes
  a_answer_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer |-> open_vec[upd_idx]);

  a_answer_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer |=> !open_vec[$past(upd_idx)]);

  a_tag10_generation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    alloc && i_bridge.tag10_req_en |-> alloc_gen >= GEN_W'(4));

  a_flush_holds_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_busy |-> !alloc);

  a_one_answer_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(answer && refuse) && !(alloc && refuse));

  // A finished walk leaves every entry free, quarantined ones included
  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(flush_active_r) |-> &free_all);

  a_mem_read_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r && req_mem && req_read |-> head_r.lane == req_lower_addr[5:0]);
  a_tag_free_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag_free |-> o_np_ready);

`endif

endmodule
