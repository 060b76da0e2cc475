// Proof harness of tdy_tag at four entries: tag exclusivity with quarantine, one answer per request, flush.
module tdy_tag_fv
  import tdy_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_tick_1us,
    input logic                              i_flush,
    input tdy_rsp_status_e                   i_flush_status,
    input logic                              i_np_valid,
    input tdy_np_req_t                       i_np,
    input logic                              i_txn_ready,
    input logic            [            5:0] i_line_free_base,
    input logic            [            3:0] i_line_free_count,
    input logic                              i_upd_valid,
    input logic            [TAG_ENTRY_W-1:0] i_upd_entry,
    input logic            [  TAG_GEN_W-1:0] i_upd_gen,
    input logic                              i_upd_crs,
    input tdy_rsp_status_e                   i_upd_status,
    input tdy_bridge_cfg_t                   i_bridge,
    input logic                              i_cto_disable
);

  localparam int unsigned ENTRIES = 4;
  localparam int unsigned CTO_US = 2;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned STAMP_W = 4;
  localparam int unsigned FLUSH_BOUND = 2 * ENTRIES + 4;

  logic                                          np_ready;
  logic                                          txn_valid;
  tdy_tx_line_t                                  txn;
  logic                                          rsp_valid;
  tdy_np_rsp_t                                   rsp;
  logic         [TAG_ENTRIES-1:0]                live;
  logic         [TAG_ENTRIES-1:0][TAG_GEN_W-1:0] live_gen;
  logic                                          alloc_valid;
  logic         [TAG_ENTRY_W-1:0]                alloc_entry;
  logic         [       BCNT_W:0]                alloc_bytes;
  logic         [            6:0]                alloc_lower_addr;
  logic         [            5:0]                alloc_lane;
  logic         [            5:0]                alloc_line_base;
  logic                                          alloc_read;
  logic                                          alloc_cfg;
  tdy_err_evt_t                                  err_evt;
  tdy_np_req_t                                   np;
  logic                                          answer_refused;  // flush answer before allocation
  logic                                          flush_seen_r;  // flush now or one cycle ago

  tdy_tag #(
      .NUM_ENTRIES(ENTRIES),
      .STAMP_W    (STAMP_W)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_tick_1us        (i_tick_1us),
      .i_flush           (i_flush),
      .i_flush_status    (i_flush_status),
      .o_flush_active    (),
      .i_np_valid        (i_np_valid),
      .i_np              (np),
      .o_np_ready        (np_ready),
      .o_tag_free        (),
      .o_txn_valid       (txn_valid),
      .o_txn             (txn),
      .i_txn_ready       (i_txn_ready),
      .o_rsp_valid       (rsp_valid),
      .o_rsp             (rsp),
      .i_line_free_valid (1'b0),
      .i_line_free_base  (i_line_free_base),
      .i_line_free_count (i_line_free_count),
      .o_live            (live),
      .o_live_gen        (live_gen),
      .o_alloc_valid     (alloc_valid),
      .o_alloc_entry     (alloc_entry),
      .o_alloc_bytes     (alloc_bytes),
      .o_alloc_lower_addr(alloc_lower_addr),
      .o_alloc_lane      (alloc_lane),
      .o_alloc_line_base (alloc_line_base),
      .o_alloc_read      (alloc_read),
      .o_alloc_cfg       (alloc_cfg),
      .i_upd_valid       (i_upd_valid),
      .i_upd_entry       (i_upd_entry),
      .i_upd_gen         (i_upd_gen),
      .i_upd_crs         (i_upd_crs),
      .i_upd_status      (i_upd_status),
      .i_bridge          (i_bridge),
      .i_cto_disable     (i_cto_disable),
      .i_cto_us          (TIMER_US_W'(CTO_US)),
      .i_crs_interval_us (16'd1),
      .i_crs_limit_us    (TIMER_US_W'(3)),
      .o_err_evt         (err_evt)
  );

  // ENVIRONMENT
  // Requests carry consecutive tracker numbers and reserve no lines, so no
  // line is ever freed. The TLP itself does not matter to the properties.
  logic               init_r = 1'b1;
  logic [TRACK_W-1:0] next_track_r;
  logic [TRACK_W-1:0] alloc_track_r;

  always_comb begin
    np = i_np;
    np.track = next_track_r;
    np.lines = '0;
    np.lane = '0;
    np.hdr = '0;
    np.data = '0;
  end

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      next_track_r  <= '0;
      alloc_track_r <= '0;
    end else begin
      if (i_np_valid && np_ready) next_track_r <= next_track_r + TRACK_W'(1);
      if (alloc_valid || answer_refused) alloc_track_r <= alloc_track_r + TRACK_W'(1);
    end
  end

  // A flush answers with UR or the containment status, and completion
  // events name a real entry with one of the statuses tdy_cpl produces.
  always_comb begin
    assume (i_rst_n == !init_r);
    assume (i_flush_status == RSP_UR || i_flush_status == RSP_CONTAINED);
    assume (!i_upd_valid || 32'(i_upd_entry) < ENTRIES);
    assume (!i_upd_valid || i_upd_crs || i_upd_status == RSP_OK || i_upd_status == RSP_UR ||
            i_upd_status == RSP_CA || i_upd_status == RSP_POISONED ||
            i_upd_status == RSP_MALFORMED);
  end

  logic        np_hold_r;
  tdy_np_req_t np_held_r;

  always_ff @(posedge i_clk) begin
    np_hold_r <= i_rst_n && i_np_valid && !np_ready;
    np_held_r <= np;
  end

  always_comb begin
    if (np_hold_r) begin
      assume (i_np_valid && np == np_held_r);
    end
  end

  // REFERENCE STATE
  // An entry is open from allocation to its answer. After a timeout or a
  // bad completion it stays on the link until CTO_US ticks have passed,
  // counted from the cycle the answer was decided (one before o_rsp_valid).
  logic [ENTRIES-1:0]              open_r;
  logic [ENTRIES-1:0][TRACK_W-1:0] open_track_r;
  logic [ENTRIES-1:0]              quar_r;
  logic [ENTRIES-1:0][COUNT_W-1:0] quar_ticks_r;
  logic                            tick_prev_r;
  logic [ENTRIES-1:0]              answer_hit;
  logic                            answer_quarantines;
  logic [COUNT_W-1:0]              flush_run_r;
  logic                            tag10_prev_r;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      answer_hit[e] = rsp_valid && open_r[e] && (open_track_r[e] == rsp.track);
    end
  end

  assign answer_refused = rsp_valid && (answer_hit == '0) && (rsp.track == alloc_track_r);

  assign answer_quarantines = (rsp.status == RSP_TIMEOUT) || (rsp.status == RSP_POISONED) ||
      (rsp.status == RSP_MALFORMED);

  always_ff @(posedge i_clk) begin
    tick_prev_r  <= i_tick_1us;
    tag10_prev_r <= i_bridge.tag10_req_en;
    flush_seen_r <= i_flush || u_dut.flush_active_r;
    if (!i_rst_n) begin
      open_r <= '0;
      quar_r <= '0;
      flush_run_r <= '0;
    end else begin
      flush_run_r <= (i_flush && !i_upd_valid) ?
          ((flush_run_r == '1) ? flush_run_r : flush_run_r + COUNT_W'(1)) : '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (quar_r[e] && i_tick_1us && quar_ticks_r[e] != '1) begin
          quar_ticks_r[e] <= quar_ticks_r[e] + COUNT_W'(1);
        end
        if (answer_hit[e]) begin
          open_r[e] <= 1'b0;
          quar_r[e] <= answer_quarantines;
          quar_ticks_r[e] <= COUNT_W'(tick_prev_r) + COUNT_W'(i_tick_1us);
        end
        // A flush ends every quarantine it walks over
        if (i_flush || u_dut.flush_active_r) begin
          quar_r[e] <= 1'b0;
        end
        if (alloc_valid && 32'(alloc_entry) == e) begin
          open_r[e] <= 1'b1;
          open_track_r[e] <= alloc_track_r;
          quar_r[e] <= 1'b0;
        end
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      // A tag is never handed out while a request with it may be on the link
      assert (!alloc_valid || 32'(alloc_entry) < ENTRIES);
      assert (!alloc_valid || !open_r[alloc_entry[1:0]]);
      assert (!alloc_valid || !quar_r[alloc_entry[1:0]] ||
              quar_ticks_r[alloc_entry[1:0]] >= COUNT_W'(CTO_US));
      assert (!alloc_valid || !tag10_prev_r || live_gen[alloc_entry] >= TAG_GEN_W'(4));

      // Every answer closes exactly one open request, or refuses the oldest
      // request not yet allocated while a flush runs
      assert (!rsp_valid || (answer_hit != '0) || answer_refused);
      assert (!answer_refused || flush_seen_r);

      // A flush held long enough leaves nothing open
      assert (flush_run_r < COUNT_W'(FLUSH_BOUND) || open_r == '0);
    end
  end

  // REACHABILITY
  logic [ENTRIES-1:0] timed_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timed_out_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (answer_hit[e] && rsp.status == RSP_TIMEOUT) timed_out_r[e] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      cover (rsp_valid && rsp.status == RSP_TIMEOUT);
      cover (rsp_valid && rsp.status == RSP_CONTAINED);
      cover (rsp_valid && rsp.status == RSP_CRS_VISIBLE);
      cover (answer_refused);
      cover (alloc_valid && timed_out_r[alloc_entry[1:0]] && !i_flush);
      cover (txn_valid && i_txn_ready && txn.hdr.dw0.typ == TYPE_CFG0 && live == '0);
    end
  end

endmodule
