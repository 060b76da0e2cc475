// Proof harness of tdy_tag at a small table: tag exclusivity with quarantine, one answer per request, flush.
module tdy_tag_fv
  import tdy_pkg::*;
#(
    parameter int unsigned ENTRIES = 4
) (

    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_tick_1us,
    input logic                              i_flush,
    input tdy_rsp_status_e                   i_flush_status,
    input logic                              i_flush_quarantine,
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

  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned CTO_US = 2;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned QUAR_W = 2;  // saturates above CTO_US
  localparam int unsigned STAMP_W = 4;
  localparam int unsigned FLUSH_BOUND = 2 * ENTRIES + 4;
  localparam int unsigned ID_W = 3;  // request numbers, modulo 8

  logic                                          flush_active;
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
      .i_flush_quarantine(i_flush_quarantine),
      .o_flush_active    (flush_active),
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
  // Requests carry consecutive tracker numbers modulo 8 and reserve no
  // lines, so no line is ever freed. As in tdy_axi_out, a number is not
  // handed out again while a request holding it is open. The TLP itself does
  // not matter to the properties.
  logic            init_r = 1'b1;
  logic [ID_W-1:0] next_track_r;
  logic [ID_W-1:0] alloc_track_r;

  always_comb begin
    np = i_np;
    np.track = TRACK_W'(next_track_r);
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
      if (i_np_valid && np_ready) next_track_r <= next_track_r + ID_W'(1);
      if (alloc_valid || answer_refused) alloc_track_r <= alloc_track_r + ID_W'(1);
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

  // WALK KIND
  // A walk takes i_flush_quarantine of the cycle before it shows on
  // o_flush_active, and two walks are at least one cycle apart. An answer
  // decided in a walk cycle without a completion event is the walk's.
  logic walk_prev_r;
  logic walk_quar_prev_r;  // i_flush_quarantine one cycle ago
  logic walk_quar_r;
  logic walk_quar;  // the running walk quarantines what it answers
  logic walk_answer_quar_r;  // o_rsp_valid now comes from such a walk

  assign walk_quar = (flush_active && !walk_prev_r) ? walk_quar_prev_r : walk_quar_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_prev_r <= 1'b0;
      walk_quar_r <= 1'b0;
      walk_answer_quar_r <= 1'b0;
    end else begin
      walk_prev_r <= flush_active;
      walk_quar_r <= walk_quar;
      walk_answer_quar_r <= flush_active && walk_quar && !i_upd_valid;
    end
    walk_quar_prev_r <= i_flush_quarantine;
  end

  // REFERENCE STATE
  // An entry is open from allocation to its answer. After a timeout, a bad
  // completion or a quarantining walk it stays on the link until CTO_US
  // ticks have passed, counted from the cycle the answer was decided (one
  // before o_rsp_valid).
  logic [ENTRIES-1:0]             open_r;
  logic [ENTRIES-1:0][  ID_W-1:0] open_track_r;
  logic [ENTRIES-1:0]             quar_r;
  logic [ENTRIES-1:0][QUAR_W-1:0] quar_ticks_r;
  logic                           tick_prev_r;
  logic [ENTRIES-1:0]             answer_hit;
  logic                           answer_quarantines;
  logic [COUNT_W-1:0]             flush_run_r;
  logic                           tag10_prev_r;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      answer_hit[e] = rsp_valid && open_r[e] && (TRACK_W'(open_track_r[e]) == rsp.track);
    end
  end

  assign answer_refused = rsp_valid && (answer_hit == '0) && (rsp.track == TRACK_W'(alloc_track_r));

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      assume (!(i_np_valid && open_r[e] && open_track_r[e] == next_track_r));
    end
  end

  assign answer_quarantines = (rsp.status == RSP_TIMEOUT) || (rsp.status == RSP_POISONED) ||
      (rsp.status == RSP_MALFORMED) || walk_answer_quar_r;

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
          quar_ticks_r[e] <= quar_ticks_r[e] + QUAR_W'(1);
        end
        if (answer_hit[e]) begin
          open_r[e] <= 1'b0;
          quar_r[e] <= answer_quarantines;
          quar_ticks_r[e] <= QUAR_W'(tick_prev_r) + QUAR_W'(i_tick_1us);
        end
        // Only a walk for a lost or disabled link ends a quarantine
        if (flush_active && !walk_quar) begin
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
      assert (!alloc_valid || !open_r[alloc_entry[IDX_W-1:0]]);
      assert (!alloc_valid || !quar_r[alloc_entry[IDX_W-1:0]] ||
              quar_ticks_r[alloc_entry[IDX_W-1:0]] >= QUAR_W'(CTO_US));
      assert (!alloc_valid || !tag10_prev_r || live_gen[alloc_entry] >= TAG_GEN_W'(4));

      // Every answer closes exactly one open request, or refuses the oldest
      // request not yet allocated while a flush runs
      assert (!rsp_valid || (answer_hit != '0) || answer_refused);
      assert ((answer_hit & (answer_hit - ENTRIES'(1))) == '0);
      assert (!answer_refused || flush_seen_r);

      // A flush held long enough leaves nothing open
      assert (flush_run_r < COUNT_W'(FLUSH_BOUND) || open_r == '0);
    end
  end

  // INDUCTION INVARIANTS
  // The reference state follows the table two cycles late: an allocation
  // shows on o_alloc_valid one cycle after the table took it, and an answer
  // on o_rsp_valid one cycle after the entry left.
  logic                         answer_r;
  logic [  IDX_W-1:0]           answer_idx_r;
  logic                         refuse_r;
  logic [        1:0]           up_r;  // cycles since reset, saturating
  logic [   ID_W-1:0]           pending_ids;
  logic [ENTRIES-1:0]           entry_open;
  logic [ENTRIES-1:0]           entry_quar;
  logic [ENTRIES-1:0][ID_W-1:0] entry_id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_r <= 1'b0;
      refuse_r <= 1'b0;
      up_r <= '0;
    end else begin
      answer_r <= u_dut.answer;
      refuse_r <= u_dut.refuse;
      up_r <= (up_r == '1) ? up_r : up_r + 2'd1;
    end
    answer_idx_r <= u_dut.upd_idx[IDX_W-1:0];
  end

  assign pending_ids = ID_W'(alloc_valid) + ID_W'(refuse_r);

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_open[e] = (u_dut.state_r[e] == tdy_tag_pkg::ST_PEND) ||
          (u_dut.state_r[e] == tdy_tag_pkg::ST_CRS_WAIT);
      entry_quar[e] = u_dut.state_r[e] == tdy_tag_pkg::ST_QUAR;
      entry_id[e] = open_track_r[e] - alloc_track_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      // Timer settings are registered once after reset
      assert (up_r == '0 || (u_dut.u_scan.cto_limit_r == STAMP_W'(CTO_US) &&
              u_dut.u_scan.crs_interval_r == STAMP_W'(1) &&
              u_dut.u_scan.crs_limit_r == STAMP_W'(3)));

      // Answers in flight
      assert (u_dut.flush_status_r == RSP_UR || u_dut.flush_status_r == RSP_CONTAINED);
      assert (rsp_valid == (answer_r || refuse_r));
      assert (!(answer_r && refuse_r));
      assert (!answer_r || rsp.track == u_dut.track_r[answer_idx_r]);
      assert (!refuse_r || (rsp.track == TRACK_W'(alloc_track_r) && flush_seen_r));

      // Requests not yet allocated carry the next numbers in order
      assert (!u_dut.u_req.head_valid_r ||
              u_dut.u_req.head_r.track == TRACK_W'(ID_W'(alloc_track_r + pending_ids)));
      assert (!u_dut.u_req.skid_valid_r ||
              u_dut.u_req.skid_r.track == TRACK_W'(ID_W'(alloc_track_r + pending_ids + ID_W'(1))));
      assert (next_track_r == alloc_track_r + pending_ids + ID_W'(u_dut.u_req.head_valid_r) +
              ID_W'(u_dut.u_req.skid_valid_r));

      // A held flush request has a walk running or nothing left open
      assert (flush_run_r == '0 || u_dut.flush_active_r || entry_open == '0);
      assert (!flush_active || walk_quar == u_dut.flush_quar_r);
      assert (!(answer_r && walk_answer_quar_r) || entry_quar[answer_idx_r]);

      for (int e = 0; e < ENTRIES; e++) begin
        // Open in the reference exactly while open in the table
        assert (open_r[e] == ((entry_open[e] && !(alloc_valid && alloc_entry[IDX_W-1:0] == IDX_W'(e)))
                || (answer_r && answer_idx_r == IDX_W'(e))));
        assert (!open_r[e] || u_dut.track_r[e] == TRACK_W'(open_track_r[e]));

        // Open numbers are behind every request not yet allocated
        assert (!open_r[e] || entry_id[e] >= next_track_r - alloc_track_r);
        for (int f = e + 1; f < ENTRIES; f++) begin
          assert (!(open_r[e] && open_r[f] && open_track_r[e] == open_track_r[f]));
        end

        // Quarantine in the reference against the table's timer
        assert (!quar_r[e] || !open_r[e]);
        assert (!(quar_r[e] && entry_quar[e] && quar_ticks_r[e] != '1) ||
                u_dut.u_scan.now_r - u_dut.stamp_r[e] == STAMP_W'(quar_ticks_r[e]));
        assert (!(quar_r[e] && !entry_quar[e]) || quar_ticks_r[e] >= QUAR_W'(CTO_US));
      end
    end
  end

  // CRS RETRY AFTER THE ANSWER
  // A retry may only leave for a request that is still open, also when the
  // entry times out while its retry waits for the transmit register. The
  // check is bounded and runs in its own task.
`ifdef TAG_RETRY_CHECK
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      assert (!u_dut.rs_send || entry_open[u_dut.rs2_idx[IDX_W-1:0]]);
    end
  end
`endif

  // REACHABILITY
  logic [ENTRIES-1:0] timed_out_r;
  logic [ENTRIES-1:0] walk_quarantined_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timed_out_r <= '0;
      walk_quarantined_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (answer_hit[e] && rsp.status == RSP_TIMEOUT) timed_out_r[e] <= 1'b1;
        if (answer_hit[e] && walk_answer_quar_r) walk_quarantined_r[e] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      cover (rsp_valid && rsp.status == RSP_TIMEOUT);
      cover (rsp_valid && rsp.status == RSP_CONTAINED);
      cover (rsp_valid && rsp.status == RSP_CRS_VISIBLE);
      cover (answer_refused);
      cover (alloc_valid && timed_out_r[alloc_entry[IDX_W-1:0]] && !i_flush);
      cover (alloc_valid && walk_quarantined_r[alloc_entry[IDX_W-1:0]] && !i_flush);
      cover (txn_valid && i_txn_ready && txn.hdr.dw0.typ == TYPE_CFG0 && live == '0);
    end
  end

endmodule
