// Self-checking testbench of tdy_tag and tdy_cpl with a completer model and a memory model.
module tb_tag_cpl;
  import tdy_pkg::*;

  localparam int TICK_CYCLES = 8;
  localparam logic [15:0] REQUESTER_ID = 16'h0010;
  localparam int CTO_LONG_US = 4000;
  localparam int CRS_INTERVAL_US = 3;
  // A scan event that meets a completion event comes back one scan round
  // (8 us here) later, so the limit leaves a P_CRS_OK request room for
  // several lost rounds on top of its two retries.
  localparam int CRS_LIMIT_US = 80;
  localparam int FOREVER_CYCLE = 32'h7fff_ffff;

  // PLANS OF THE COMPLETER
  typedef enum int {
    P_GOOD,
    P_BAD_BC,
    P_BAD_LA,
    P_BAD_GEN,
    P_UNKNOWN,
    P_BAD_RID,
    P_POISON,
    P_UR,
    P_CA,
    P_CRS_OK,
    P_CRS_FOREVER,
    P_CRS_SV,
    P_NONE,
    P_LATE,
    P_POISON_LATE
  } plan_e;

  typedef enum int {
    K_MEM_RD,
    K_CFG_RD,
    K_CFG_WR
  } kind_e;

  class Req;
    int track;
    kind_e kind;
    plan_e plan;
    longint unsigned addr;
    int size;
    int lane;
    int lines;
    bit vid_read;
    int crs_left;
    logic [31:0] cfg_data;
    tdy_tlp_hdr_t hdr;
    logic [31:0] wdata;
    // progress
    bit sent;
    logic [9:0] tag;
    longint unsigned cur;
    int accept_cycle;
    bit answered;
    bit wait_retry;
    bit hold;  // completions held until released by the test
    bit finished;  // nothing more to send
    bit bad_sent;
    int ready_cycle;
    tdy_rsp_status_e expect_status;
    bit flush_ok;  // the flush status is also a correct answer
    bit duplicate;  // repeat the completion that ends the request, back to back
    bit refused;  // answered by a flush before it got a tag
    bit allocated;  // given a tag and its lines
    int line_base;
    tdy_tlp_hdr_t last_hdr;
  endclass

  // CLOCK, RESET, TICK
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  logic tick = 1'b0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) tick <= ((cycle % TICK_CYCLES) == 0);

  // DUT PORTS
  logic                                             flush;
  tdy_rsp_status_e                                  flush_status;
  logic                                             flush_quarantine;
  logic                                             np_valid;
  tdy_np_req_t                                      np;
  logic                                             np_ready;
  logic                                             txn_valid;
  tdy_tx_line_t                                     txn;
  logic                                             txn_ready;
  logic                                             rsp_valid;
  tdy_np_rsp_t                                      rsp;
  logic                                             line_free_valid;
  logic            [            5:0]                line_free_base;
  logic            [            3:0]                line_free_count;
  logic            [TAG_ENTRIES-1:0]                live;
  logic            [TAG_ENTRIES-1:0][TAG_GEN_W-1:0] live_gen;
  logic                                             alloc_valid;
  logic            [TAG_ENTRY_W-1:0]                alloc_entry;
  logic            [       BCNT_W:0]                alloc_bytes;
  logic            [            6:0]                alloc_lower_addr;
  logic            [            5:0]                alloc_lane;
  logic            [            5:0]                alloc_line_base;
  logic                                             alloc_read;
  logic                                             alloc_cfg;
  logic                                             upd_valid;
  logic            [TAG_ENTRY_W-1:0]                upd_entry;
  logic            [  TAG_GEN_W-1:0]                upd_gen;
  logic                                             upd_crs;
  tdy_rsp_status_e                                  upd_status;
  tdy_bridge_cfg_t                                  bridge;
  tdy_port_ctl_t                                    port_ctl;
  logic                                             cto_disable;
  logic            [ TIMER_US_W-1:0]                cto_us;
  tdy_err_evt_t                                     tag_err;
  logic                                             cpl_valid;
  tdy_rx_line_t                                     cpl;
  logic                                             cpl_ready;
  logic                                             cbuf_rd;
  logic            [            5:0]                cbuf_addr;
  logic            [     LINE_W-1:0]                cbuf_data;
  logic                                             fence_close;
  tdy_err_evt_t                                     cpl_err;

  tdy_tag u_tag (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_tick_1us        (tick),
      .i_flush           (flush),
      .i_flush_status    (flush_status),
      .i_flush_quarantine(flush_quarantine),
      .o_flush_active    (),
      .i_np_valid        (np_valid),
      .i_np              (np),
      .o_np_ready        (np_ready),
      .o_tag_free        (),
      .o_txn_valid       (txn_valid),
      .o_txn             (txn),
      .i_txn_ready       (txn_ready),
      .o_rsp_valid       (rsp_valid),
      .o_rsp             (rsp),
      .i_line_free_valid (line_free_valid),
      .i_line_free_base  (line_free_base),
      .i_line_free_count (line_free_count),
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
      .i_upd_valid       (upd_valid),
      .i_upd_entry       (upd_entry),
      .i_upd_gen         (upd_gen),
      .i_upd_crs         (upd_crs),
      .i_upd_status      (upd_status),
      .i_bridge          (bridge),
      .i_cto_disable     (cto_disable),
      .i_cto_us          (cto_us),
      .i_crs_interval_us (16'(CRS_INTERVAL_US)),
      .i_crs_limit_us    (TIMER_US_W'(CRS_LIMIT_US)),
      .o_err_evt         (tag_err)
  );

  tdy_cpl u_cpl (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cpl_valid       (cpl_valid),
      .i_cpl             (cpl),
      .o_cpl_ready       (cpl_ready),
      .i_cbuf_rd         (cbuf_rd),
      .i_cbuf_addr       (cbuf_addr),
      .o_cbuf_data       (cbuf_data),
      .i_live            (live),
      .i_live_gen        (live_gen),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_entry     (alloc_entry),
      .i_alloc_bytes     (alloc_bytes),
      .i_alloc_lower_addr(alloc_lower_addr),
      .i_alloc_lane      (alloc_lane),
      .i_alloc_line_base (alloc_line_base),
      .i_alloc_read      (alloc_read),
      .i_alloc_cfg       (alloc_cfg),
      .o_upd_valid       (upd_valid),
      .o_upd_entry       (upd_entry),
      .o_upd_gen         (upd_gen),
      .o_upd_crs         (upd_crs),
      .o_upd_status      (upd_status),
      .i_requester_id    (REQUESTER_ID),
      .i_bridge          (bridge),
      .i_port_ctl        (port_ctl),
      .o_fence_close     (fence_close),
      .o_err_evt         (cpl_err)
  );

  // CHECKING
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic logic [7:0] mem_byte(input longint unsigned address);
    longint unsigned h;
    h = (address + 64'h1234_5678) * 64'h9E37_79B9_7F4A_7C15;
    return h[63:56] ^ h[31:24];
  endfunction

  // TEST STATE
  Req reqs[int];  // open requests by track
  Req pending_q[$];  // accepted, not yet seen on o_txn
  Req active_q[$];  // seen on o_txn, completer works on them
  Req alloc_q[$];  // accepted, neither allocated nor refused
  int free_tracks[$];
  int entry_quarantine_start[TAG_ENTRIES];
  bit entry_quarantined[TAG_ENTRIES];
  bit entry_open[TAG_ENTRIES];
  int txn_ready_pct = 80;
  int cpl_gap_pct = 10;
  int max_open = 80;
  int cur_cto_us = CTO_LONG_US;
  bit in_flush_phase = 1'b0;
  bit flush_keeps_tags = 1'b0;  // flush answers of sent requests quarantine
  int n_unexpected = 0;
  int n_malformed = 0;
  int n_poisoned = 0;
  int n_timeout = 0;
  int n_fence = 0;
  int exp_unexpected = 0;
  int exp_malformed = 0;
  int exp_poisoned = 0;
  int exp_timeout = 0;
  int n_answers = 0;
  int n_retries = 0;
  int n_refused = 0;
  int n_sent_after_flush_answer = 0;
  int bytes_checked = 0;
  int cbuf_writes = 0;

  typedef struct {
    int base;
    int count;
  } free_item_t;
  free_item_t free_pool[$];
  free_item_t free_sampled[$];  // frees the DUT took at the last clock edge
  bit line_busy[64];  // reserved and not yet freed
  tdy_np_rsp_t rsp_q[$];
  bit responder_busy = 1'b0;
  int epoch = 0;  // counts resets, so that running tasks can give up
  int reset_end_cycle = 0;

  // TAG AND ERROR MONITORS
  function automatic bit tag_mode_ok(input logic [9:0] tag);
    if (bridge.tag10_req_en) return tag[9:8] != 2'b00;
    if (bridge.ext_tag_en) return tag[9:8] == 2'b00;
    return tag[9:5] == '0;
  endfunction

  function automatic tdy_tlp_hdr_t untag(input tdy_tlp_hdr_t h);
    tdy_tlp_hdr_t u;
    u = h;
    u.dw0.tag9 = 1'b0;
    u.dw0.tag8 = 1'b0;
    u.dw1[15:8] = '0;
    return u;
  endfunction

  function automatic logic [9:0] tag_of(input tdy_tlp_hdr_t h);
    return {h.dw0.tag9, h.dw0.tag8, h.dw1[15:8]};
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      // Transmit side: new requests in order, CRS retries with their old tag
      if (txn_valid && txn_ready) begin
        logic [9:0] tag;
        bit is_retry;
        tag = tag_of(txn.hdr);
        is_retry = 1'b0;
        foreach (active_q[i]) begin
          if (active_q[i].wait_retry && active_q[i].tag == tag && !active_q[i].answered) begin
            check(untag(txn.hdr) == untag(active_q[i].hdr) && txn.data[31:0] == active_q[i].wdata,
                  "retry repeats the request");
            active_q[i].wait_retry = 1'b0;
            n_retries++;
            active_q[i].ready_cycle = cycle + $urandom_range(20, 2);
            is_retry = 1'b1;
          end
        end
        if (!is_retry) begin
          Req r;
          // Requests refused by a flush never reach o_txn
          while (pending_q.size() != 0 && pending_q[0].answered && pending_q[0].refused && untag(
              txn.hdr
          ) != pending_q[0].hdr) begin
            void'(pending_q.pop_front());
            n_refused++;
          end
          check(pending_q.size() != 0, "o_txn without a request");
          if (pending_q.size() != 0) begin
            r = pending_q.pop_front();
            check(untag(txn.hdr) == r.hdr, $sformatf(
                  "header of track %0d kept: %h %h", r.track, untag(txn.hdr), r.hdr));
            check(txn.sop && txn.eop, "request is one line");
            if (r.kind == K_CFG_WR) check(txn.data[31:0] == r.wdata, "write data kept");
            check(tag_mode_ok(tag), $sformatf("tag %03x fits the tag mode", tag));
            check(!entry_open[tag[5:0]], $sformatf("entry %0d not open twice", tag[5:0]));
            check(
                !entry_quarantined[tag[5:0]] ||
                  cycle - entry_quarantine_start[tag[5:0]] >= (cur_cto_us - 1) * TICK_CYCLES,
                $sformatf("entry %0d reused during quarantine", tag[5:0]));
            entry_quarantined[tag[5:0]] = 1'b0;
            entry_open[tag[5:0]] = 1'b1;
            r.tag = tag;
            r.sent = 1'b1;
            r.hdr = txn.hdr;
            r.ready_cycle = cycle + $urandom_range(60, 4);
            active_q.push_back(r);
          end
        end
      end

      // Reservations against the model of busy lines. A free the DUT took at
      // the last edge counts only after the allocation made at that edge.
      if (alloc_valid) begin
        check(alloc_q.size() != 0, "allocation without a waiting request");
        if (alloc_q.size() != 0) begin
          Req r;
          r = alloc_q.pop_front();
          r.allocated = 1'b1;
          r.line_base = int'(alloc_line_base);
          for (int l = 0; l < r.lines; l++) begin
            int line;
            line = (r.line_base + l) % 64;
            check(!line_busy[line], $sformatf("track %0d reserves free line %0d", r.track, line));
            line_busy[line] = 1'b1;
          end
        end
      end
      foreach (free_sampled[i]) begin
        for (int l = 0; l < free_sampled[i].count; l++) begin
          line_busy[(free_sampled[i].base+l)%64] = 1'b0;
        end
      end
      free_sampled.delete();

      if (rsp_valid && reqs.exists(int'(rsp.track)) && !reqs[int'(rsp.track)].allocated) begin
        check(alloc_q.size() != 0 && alloc_q[0] == reqs[int'(rsp.track)],
              $sformatf("track %0d refused in request order", rsp.track));
        check(rsp.lines == '0, $sformatf("refused track %0d holds no lines", rsp.track));
        if (alloc_q.size() != 0 && alloc_q[0] == reqs[int'(rsp.track)]) begin
          void'(alloc_q.pop_front());
        end
      end

      if (rsp_valid) begin
        note_answer(rsp);
      end

      // Quarantine ends one interval of the timeout value in force
      foreach (entry_quarantined[e]) begin
        if (entry_quarantined[e] &&
            cycle - entry_quarantine_start[e] >= (cur_cto_us - 1) * TICK_CYCLES) begin
          entry_quarantined[e] = 1'b0;
        end
      end

      if (cpl_err.unc[UNC_UNEXPECTED_CPL]) begin
        n_unexpected++;
        check(cpl_err.hdr_valid && cpl_err.advisory == !port_ctl.unc_severity[UNC_UNEXPECTED_CPL],
              "unexpected completion with header, advisory unless fatal");
      end
      if (cpl_err.unc[UNC_MALFORMED]) begin
        n_malformed++;
        check(cpl_err.hdr_valid, "malformed with header");
      end
      if (cpl_err.unc[UNC_POISONED]) begin
        n_poisoned++;
        check(cpl_err.hdr_valid, "poisoned with header");
      end
      if (tag_err.unc[UNC_CPL_TIMEOUT]) n_timeout++;
      if (fence_close) n_fence++;
      if (u_cpl.wr_even_r) cbuf_writes++;
      if (u_cpl.wr_odd_r) cbuf_writes++;
    end
  end

  // REQUEST BUILDING
  function automatic Req new_mem_read(input plan_e plan, input int size_min, input int size_max);
    Req r;
    longint unsigned last;
    int first_dw;
    int last_dw;
    int dwords;
    logic [3:0] fbe;
    logic [3:0] lbe;
    r = new();
    r.kind = K_MEM_RD;
    r.plan = plan;
    r.size = $urandom_range(size_max, size_min);
    r.addr = {$urandom(), $urandom()};
    if ($urandom_range(1, 0) == 1) r.addr[63:32] = '0;
    r.addr[11:0] = 12'($urandom_range(4096 - r.size, 0));
    last = r.addr + longint'(r.size) - 1;
    first_dw = int'(r.addr[11:2]);
    last_dw = int'(last[11:2]);
    dwords = last_dw - first_dw + 1;
    fbe = 4'hF << r.addr[1:0];
    lbe = 4'hF >> (2'd3 - last[1:0]);
    if (dwords == 1) begin
      fbe = fbe & lbe;
      lbe = 4'h0;
    end
    r.lane = int'(r.addr[5:0]);
    r.lines = (r.lane + r.size + 63) / 64;
    r.hdr = '0;
    r.hdr.dw0.fmt = (r.addr[63:32] != 0) ? FMT_4DW : FMT_3DW;
    r.hdr.dw0.typ = TYPE_MEM;
    r.hdr.dw0.length = LEN_W'(dwords);
    r.hdr.dw1 = {REQUESTER_ID, 8'h00, lbe, fbe};
    if (r.addr[63:32] != 0) begin
      r.hdr.dw2 = r.addr[63:32];
      r.hdr.dw3 = {r.addr[31:2], 2'b00};
    end else begin
      r.hdr.dw2 = {r.addr[31:2], 2'b00};
    end
    r.wdata = '0;
    r.cur   = r.addr;
    return r;
  endfunction

  function automatic Req new_cfg(input kind_e kind, input plan_e plan, input bit vid);
    Req r;
    int reg_num;
    int first;
    r = new();
    r.kind = kind;
    r.plan = plan;
    reg_num = vid ? 0 : $urandom_range(63, 0);
    first = vid ? 0 : $urandom_range(3, 0);
    r.vid_read = vid && (kind == K_CFG_RD);
    r.size = 1;
    r.lane = ((reg_num * 4) % 64) + first;
    r.lines = (kind == K_CFG_RD) ? 1 : 0;
    r.cfg_data = $urandom();
    r.wdata = (kind == K_CFG_WR) ? $urandom() : '0;
    r.hdr = '0;
    r.hdr.dw0.fmt = (kind == K_CFG_WR) ? FMT_3DW_DATA : FMT_3DW;
    r.hdr.dw0.typ = TYPE_CFG0;
    r.hdr.dw0.length = LEN_W'(1);
    r.hdr.dw1 = {REQUESTER_ID, 8'h00, 4'h0, vid ? 4'b0011 : 4'(4'b0001 << first)};
    r.hdr.dw2 = {8'h01, 5'd0, 3'd0, 4'd0, 4'd0, 6'(reg_num), 2'b00};
    return r;
  endfunction

  function automatic tdy_rsp_status_e plan_status(input Req r);
    case (r.plan)
      P_BAD_BC, P_BAD_LA: return RSP_MALFORMED;
      P_POISON, P_POISON_LATE: return RSP_POISONED;
      P_UR, P_CRS_FOREVER: return RSP_UR;
      P_CA: return RSP_CA;
      P_CRS_SV: return RSP_CRS_VISIBLE;
      P_NONE, P_LATE: return RSP_TIMEOUT;
      default: return RSP_OK;
    endcase
  endfunction

  task automatic issue(input Req r);
    tdy_np_req_t req;
    bit fire;
    int start_epoch;
    start_epoch = epoch;
    while (!(free_tracks.size() != 0 && reqs.size() < max_open)) @(negedge clk);
    @(negedge clk);
    r.track = free_tracks.pop_front();
    r.expect_status = plan_status(r);
    r.crs_left = (r.plan == P_CRS_OK) ? 2 : 0;
    r.finished = (r.plan == P_NONE);
    reqs[r.track] = r;
    req = '0;
    req.track = TRACK_W'(r.track);
    req.is_cfg = r.kind != K_MEM_RD;
    req.vid_read = r.vid_read;
    req.lines = 7'(r.lines);
    req.lane = 6'(r.lane);
    req.hdr = r.hdr;
    req.data = 32'(r.wdata);
    np_valid = 1'b1;
    np = req;
    forever begin
      fire = np_ready;
      @(negedge clk);
      if (epoch != start_epoch) begin
        np_valid = 1'b0;
        return;
      end
      if (fire) break;
    end
    r.accept_cycle = cycle - 1;
    pending_q.push_back(r);
    alloc_q.push_back(r);
    np_valid = 1'b0;
  endtask

  // COMPLETER
  logic [7:0] tlp_bytes[$];

  function automatic void put_dw(input logic [31:0] v);
    tlp_bytes.push_back(v[31:24]);
    tlp_bytes.push_back(v[23:16]);
    tlp_bytes.push_back(v[15:8]);
    tlp_bytes.push_back(v[7:0]);
  endfunction

  // Builds one completion into tlp_bytes and returns its header
  function automatic tdy_tlp_hdr_t build_cpl(
      input logic [9:0] tag, input logic [2:0] status, input bit with_data, input int dwords,
      input int byte_count, input logic [6:0] lower_addr, input bit ep, input logic [15:0] rid,
      input longint unsigned data_addr, input Req r);
    tdy_tlp_hdr_t h;
    tlp_bytes.delete();
    h = '0;
    h.dw0.fmt = with_data ? FMT_3DW_DATA : FMT_3DW;
    h.dw0.typ = TYPE_CPL;
    h.dw0.tag9 = tag[9];
    h.dw0.tag8 = tag[8];
    h.dw0.ep = ep;
    h.dw0.length = with_data ? LEN_W'(dwords) : '0;
    h.dw1 = {16'h0100, status, 1'b0, BCNT_W'(byte_count)};
    h.dw2 = {rid, tag[7:0], 1'b0, lower_addr};
    for (int i = 0; i < 4; i++) tlp_bytes.push_back(8'($urandom()));
    put_dw(h.dw0);
    put_dw(h.dw1);
    put_dw(h.dw2);
    if (with_data) begin
      for (int i = 0; i < dwords * 4; i++) begin
        if (r.kind == K_MEM_RD) begin
          tlp_bytes.push_back(mem_byte(data_addr + longint'(i)));
        end else begin
          tlp_bytes.push_back(r.cfg_data[i*8+:8]);
        end
      end
    end
    for (int i = 0; i < 4; i++) tlp_bytes.push_back(8'($urandom()));
    return h;
  endfunction

  tdy_tlp_hdr_t last_sent_hdr;
  bit sent_last = 1'b0;

  task automatic send_tlp(input tdy_tlp_hdr_t h);
    int nlines;
    bit fire;
    int start_epoch;
    start_epoch = epoch;
    nlines = (tlp_bytes.size() + 63) / 64;
    last_sent_hdr = h;
    for (int l = 0; l < nlines; l++) begin
      tdy_rx_line_t line;
      while ($urandom_range(
          99, 0
      ) < cpl_gap_pct) begin
        cpl_valid = 1'b0;
        @(negedge clk);
      end
      line = '0;
      line.sop = (l == 0);
      line.eop = (l == nlines - 1);
      line.desc.fc_type = FC_CPL;
      line.desc.route = ROUTE_CPL;
      line.desc.poisoned = h.dw0.ep;
      line.desc.lines = 8'(nlines);
      line.desc.hdr = h;
      for (int b = 0; b < 64; b++) begin
        if (l * 64 + b < tlp_bytes.size()) line.data[b*8+:8] = tlp_bytes[l*64+b];
        else line.data[b*8+:8] = 8'($urandom());
      end
      cpl_valid = 1'b1;
      cpl = line;
      forever begin
        fire = cpl_ready;
        @(negedge clk);
        if (epoch != start_epoch) begin
          cpl_valid = 1'b0;
          return;
        end
        if (fire) break;
      end
    end
    cpl_valid = 1'b0;
  endtask

  function automatic logic [9:0] other_generation(input logic [9:0] tag);
    logic [3:0] g;
    g = tag[9:6];
    if (bridge.tag10_req_en) g = (g == 4'd15) ? 4'd4 : g + 4'd1;
    else g = (g == 4'd3) ? 4'd0 : g + 4'd1;
    return {g, tag[5:0]};
  endfunction

  // Sends the next completion of r, or a bad one when the plan asks for it
  task automatic complete_step(input Req r);
    tdy_tlp_hdr_t h;
    longint unsigned end_addr;
    longint unsigned split_end;
    longint unsigned dw_start;
    int dwords;
    int byte_count;
    bit with_data;
    logic [9:0] tag;
    logic [15:0] rid;
    bit ep;
    tag = r.tag;
    rid = REQUESTER_ID;
    ep  = 1'b0;

    // Status-only plans
    if (r.plan == P_UR || r.plan == P_CA) begin
      h = build_cpl(tag, (r.plan == P_UR) ? CPL_UR : CPL_CA, 1'b0, 0, 4, '0, 1'b0, rid, 0, r);
      send_tlp(h);
      r.finished = 1'b1;
      return;
    end
    if (r.plan == P_CRS_SV || r.plan == P_CRS_FOREVER || (r.plan == P_CRS_OK && r.crs_left > 0))
        begin
      h = build_cpl(tag, CPL_CRS, 1'b0, 0, 4, '0, 1'b0, rid, 0, r);
      send_tlp(h);
      if (r.plan == P_CRS_OK) r.crs_left--;
      if (r.plan == P_CRS_SV) r.finished = 1'b1;
      else r.wait_retry = 1'b1;
      return;
    end

    // Stray completions before the real ones
    if (!r.bad_sent && (r.plan == P_BAD_GEN || r.plan == P_UNKNOWN || r.plan == P_BAD_RID)) begin
      r.bad_sent = 1'b1;
      if (r.plan == P_BAD_GEN) tag = other_generation(tag);
      // A generation the tag mode never hands out
      if (r.plan == P_UNKNOWN) begin
        tag = {bridge.tag10_req_en ? 2'b00 : 2'b01, tag[7:6], tag[5:0] ^ 6'd1};
      end
      if (r.plan == P_BAD_RID) rid = rid ^ 16'h0100;
      exp_unexpected++;
    end

    // Configuration completions
    if (r.kind != K_MEM_RD) begin
      with_data  = r.kind == K_CFG_RD;
      byte_count = 4;
      if (r.plan == P_BAD_BC && tag == r.tag) byte_count = 8;
      if (r.plan == P_POISON && tag == r.tag) ep = 1'b1;
      h = build_cpl(
          tag,
          CPL_SC,
          with_data,
          1,
          byte_count,
          (r.plan == P_BAD_LA && tag == r.tag && rid == REQUESTER_ID) ? 7'h04 : 7'h00,
          ep,
          rid,
          0,
          r
      );
      if (r.plan == P_BAD_BC || r.plan == P_BAD_LA) exp_malformed++;
      if (ep) exp_poisoned++;
      send_tlp(h);
      if (tag == r.tag && rid == REQUESTER_ID) r.finished = 1'b1;
      return;
    end

    // Memory read split at 64-byte boundaries in address order
    end_addr  = r.addr + longint'(r.size);
    split_end = ((r.cur >> 6) + 1 + longint'($urandom_range(3, 0))) << 6;
    if ($urandom_range(9, 0) == 0) split_end = end_addr;
    if (r.plan == P_POISON_LATE && r.cur == r.addr) split_end = ((r.cur >> 6) + 1) << 6;
    if (split_end > end_addr) split_end = end_addr;
    dw_start = r.cur & ~64'd3;
    dwords = int'(((split_end + 3) & ~64'd3) - dw_start) / 4;
    byte_count = int'(end_addr - r.cur);
    if (tag == r.tag && rid == REQUESTER_ID) begin
      if (r.plan == P_BAD_BC) begin
        byte_count = byte_count + 4;
        exp_malformed++;
      end
      if ((r.plan == P_POISON || r.plan == P_POISON_LATE) && r.cur == r.addr) begin
        ep = 1'b1;
        exp_poisoned++;
      end else if (r.plan == P_POISON_LATE || r.plan == P_LATE) begin
        exp_unexpected++;
      end
    end
    h = build_cpl(
        tag,
        CPL_SC,
        1'b1,
        dwords,
        byte_count & 32'hFFF,
        (r.plan == P_BAD_LA && tag == r.tag && rid == REQUESTER_ID) ? 7'(r.cur + 4) : 7'(r.cur),
        ep,
        rid,
        dw_start,
        r
    );
    if (r.plan == P_BAD_LA && tag == r.tag && rid == REQUESTER_ID) exp_malformed++;
    send_tlp(h);
    if (tag != r.tag || rid != REQUESTER_ID) return;
    if (r.plan == P_BAD_BC || r.plan == P_BAD_LA || r.plan == P_POISON) begin
      r.finished = 1'b1;
      return;
    end
    if (r.plan == P_POISON_LATE && ep) r.hold = 1'b1;
    r.cur = split_end;
    if (r.cur == end_addr) r.finished = 1'b1;
  endtask

  // A completion may follow the previous one in the next cycle, so the loop
  // waits for a clock edge only when it has nothing to send.
  task automatic completer();
    forever begin
      int cand[$];
      if (!sent_last) @(negedge clk);
      sent_last = 1'b0;
      cand.delete();
      foreach (active_q[i]) begin
        Req r;
        r = active_q[i];
        if (!r.finished && !r.hold && !r.wait_retry && cycle >= r.ready_cycle &&
            (!r.answered || r.plan == P_LATE || r.plan == P_POISON_LATE)) begin
          cand.push_back(i);
        end
      end
      if (cand.size() != 0) begin
        Req r;
        r = active_q[cand[$urandom_range(cand.size()-1, 0)]];
        if (r.answered && !(r.plan == P_LATE || r.plan == P_POISON_LATE)) begin
          n_sent_after_flush_answer++;
        end
        complete_step(r);
        sent_last = 1'b1;
        if (r.finished && r.duplicate && !(r.plan inside {P_CRS_SV, P_CRS_FOREVER, P_CRS_OK,
                                                          P_NONE, P_LATE, P_POISON_LATE})) begin
          r.duplicate = 1'b0;
          exp_unexpected++;
          send_tlp(last_sent_hdr);
        end
      end
      // Drop finished requests that have been answered
      for (int i = active_q.size() - 1; i >= 0; i--) begin
        if (active_q[i].answered && (active_q[i].finished || !(active_q[i].plan == P_LATE ||
            active_q[i].plan == P_POISON_LATE))) begin
          active_q.delete(i);
        end
      end
    end
  endtask

  // RESPONDER: checks answers and data, then frees the lines
  function automatic bit quarantines(input Req r, input tdy_rsp_status_e s);
    if (s == RSP_OK || s == RSP_CRS_VISIBLE) return 1'b0;
    if (in_flush_phase && s == flush_status) return flush_keeps_tags && r.sent;
    if (r.kind != K_MEM_RD && (s == RSP_UR || s == RSP_CA)) return 1'b0;
    if (r.plan == P_CRS_FOREVER) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void note_answer(input tdy_np_rsp_t a);
    Req r;
    n_answers++;
    check(reqs.exists(int'(a.track)), $sformatf("answer for open track %0d", a.track));
    if (!reqs.exists(int'(a.track))) return;
    r = reqs[int'(a.track)];
    check(!r.answered, $sformatf("track %0d answered once", r.track));
    check(a.status == r.expect_status || (r.flush_ok && a.status == flush_status), $sformatf(
          "track %0d status %0d expected %0d (plan %0d)", r.track, a.status, r.expect_status, r.plan
          ));
    r.refused = r.lines != 0 && a.lines == 0;
    if (in_flush_phase && a.status == flush_status && a.lines == 0) begin
      r.refused = 1'b1;
      foreach (active_q[i]) if (active_q[i] == r) r.refused = 1'b0;
    end
    check(32'(a.lines) == r.lines || (r.refused && r.flush_ok && a.status == flush_status),
          $sformatf("track %0d lines", r.track));
    check(!r.allocated || a.lines == '0 || int'(a.line_base) == r.line_base, $sformatf(
          "track %0d answer at line %0d, reserved at %0d", r.track, a.line_base, r.line_base));
    r.answered = 1'b1;
    entry_open[r.tag[5:0]] = 1'b0;
    if (quarantines(r, a.status)) begin
      entry_quarantined[r.tag[5:0]] = 1'b1;
      entry_quarantine_start[r.tag[5:0]] = cycle;
    end
    if (a.status == RSP_TIMEOUT) begin
      exp_timeout++;
      check(
          cycle - r.accept_cycle >= (cur_cto_us - 1) * TICK_CYCLES &&
            cycle - r.accept_cycle <= (cur_cto_us + 1) * TICK_CYCLES + 80,
          $sformatf("track %0d timeout after %0d cycles", r.track, cycle - r.accept_cycle));
    end
    rsp_q.push_back(a);
  endfunction

  task automatic responder();
    forever begin
      tdy_np_rsp_t a;
      Req r;
      @(negedge clk);
      responder_busy = 1'b0;
      if (rsp_q.size() == 0) continue;
      responder_busy = 1'b1;
      a = rsp_q.pop_front();
      if (!reqs.exists(int'(a.track))) continue;
      r = reqs[int'(a.track)];

      // Data check against the memory model
      if (a.status == RSP_OK && r.lines != 0) begin
        logic [7:0] got[$];
        for (int l = 0; l <= r.lines; l++) begin
          if (l < r.lines) begin
            cbuf_rd   = 1'b1;
            cbuf_addr = 6'(int'(a.line_base) + l);
          end else begin
            cbuf_rd = 1'b0;
          end
          @(negedge clk);
          if (l < r.lines) begin
            for (int b = 0; b < 64; b++) got.push_back(cbuf_data[b*8+:8]);
          end
        end
        cbuf_rd = 1'b0;
        if (r.kind == K_MEM_RD) begin
          int bad;
          bad = 0;
          for (int n = 0; n < r.size; n++) begin
            if (got[r.lane+n] != mem_byte(r.addr + longint'(n))) bad++;
          end
          check(bad == 0, $sformatf(
                "track %0d: %0d of %0d bytes wrong (addr %h)", r.track, bad, r.size, r.addr));
          bytes_checked += r.size;
        end else begin
          logic [31:0] dw;
          for (int b = 0; b < 4; b++) dw[b*8+:8] = got[(r.lane&~3)+b];
          check(dw == r.cfg_data, $sformatf("track %0d configuration data", r.track));
          bytes_checked += 4;
        end
      end

      if (!reqs.exists(int'(a.track)) || reqs[int'(a.track)] != r) continue;

      // Free in random chunks
      begin
        int left;
        int base;
        left = int'(a.lines);
        base = int'(a.line_base);
        while (left > 0) begin
          free_item_t item;
          item.base  = base % 64;
          item.count = $urandom_range((left > 15) ? 15 : left, 1);
          free_pool.push_back(item);
          base += item.count;
          left -= item.count;
        end
      end
      if (!(r.plan == P_LATE || r.plan == P_POISON_LATE)) begin
        reqs.delete(r.track);
        free_tracks.push_back(r.track);
      end
    end
  endtask

  task automatic freer();
    forever begin
      @(negedge clk);
      line_free_valid = 1'b0;
      if (free_pool.size() != 0 && $urandom_range(99, 0) < 60) begin
        int i;
        i = $urandom_range(free_pool.size() - 1, 0);
        line_free_valid = 1'b1;
        line_free_base = 6'(free_pool[i].base);
        line_free_count = 4'(free_pool[i].count);
        free_pool.delete(i);
      end
    end
  endtask

  always @(posedge clk) txn_ready <= rst_n && ($urandom_range(99, 0) < txn_ready_pct);

  always @(posedge clk) begin
    if (rst_n && line_free_valid) begin
      free_item_t item;
      item.base  = int'(line_free_base);
      item.count = int'(line_free_count);
      for (int l = 0; l < item.count; l++) begin
        check(line_busy[(item.base+l)%64], "testbench frees only reserved lines");
      end
      free_sampled.push_back(item);
    end
  end

  // PHASE CONTROL
  function automatic int open_count();
    int n;
    n = 0;
    foreach (reqs[t]) if (!reqs[t].answered) n++;
    return n;
  endfunction

  task automatic drain(input string name, input int limit);
    int start;
    start = cycle;
    while (!(open_count() == 0 && rsp_q.size() == 0 && free_pool.size() == 0 &&
             pending_q.size() == 0 && !responder_busy) && cycle - start <= limit) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    check(open_count() == 0, $sformatf("%s: every request answered (%0d open)", name, open_count()
          ));
    check(alloc_q.size() == 0, $sformatf("%s: every request allocated or refused", name));
    begin
      int held_lines;
      held_lines = 0;
      foreach (line_busy[l]) if (line_busy[l]) held_lines++;
      check(held_lines == 0, $sformatf("%s: every reserved line freed (%0d held)", name, held_lines));
    end
    check(u_tag.u_lines.busy_r == '0, $sformatf(
          "%s: no line left busy in the DUT (%h)", name, u_tag.u_lines.busy_r));
  endtask

  task automatic check_errors(input string name);
    check(n_unexpected == exp_unexpected, $sformatf(
          "%s: unexpected %0d expected %0d", name, n_unexpected, exp_unexpected));
    check(n_malformed == exp_malformed, $sformatf(
          "%s: malformed %0d expected %0d", name, n_malformed, exp_malformed));
    check(n_poisoned == exp_poisoned, $sformatf(
          "%s: poisoned %0d expected %0d", name, n_poisoned, exp_poisoned));
    check(n_timeout == exp_timeout, $sformatf(
          "%s: timeouts %0d expected %0d", name, n_timeout, exp_timeout));
    check(n_fence == n_malformed + n_poisoned, $sformatf("%s: fence pulses %0d", name, n_fence));
  endtask

  task automatic set_mode(input int mode);
    bridge.tag10_req_en = (mode == 10);
    bridge.ext_tag_en   = (mode >= 8);
  endtask

  task automatic random_traffic(input int count, input int big_pct);
    for (int i = 0; i < count; i++) begin
      int pick;
      pick = $urandom_range(99, 0);
      if (pick < 70) begin
        if ($urandom_range(99, 0) < big_pct) issue(new_mem_read(P_GOOD, 1024, 4096));
        else issue(new_mem_read(P_GOOD, 1, 600));
      end else if (pick < 85) begin
        issue(new_cfg(K_CFG_RD, P_GOOD, 1'b0));
      end else begin
        issue(new_cfg(K_CFG_WR, P_GOOD, 1'b0));
      end
    end
  endtask

  Req held[$];

  task automatic release_held();
    foreach (held[i]) begin
      held[i].hold = 1'b0;
      held[i].ready_cycle = cycle;
    end
    foreach (held[i]) begin
      while (!held[i].finished) @(negedge clk);
    end
    repeat (30) @(negedge clk);
    foreach (held[i]) begin
      reqs.delete(held[i].track);
      free_tracks.push_back(held[i].track);
    end
    held.delete();
  endtask

  // Completion after its timeout, with new requests right behind it
  task automatic late_after_timeout(input int mode);
    Req x;
    int writes_before;
    set_mode(mode);
    cur_cto_us = 20;
    cto_us = TIMER_US_W'(cur_cto_us);
    x = new_mem_read(P_LATE, 4, 4);
    x.hold = 1'b1;
    issue(x);
    held.push_back(x);
    while (!x.answered) @(negedge clk);
    for (int i = 0; i < 4; i++) begin
      Req y;
      y = new_mem_read(P_GOOD, 4, 4);
      y.addr[11:0] = {5'd0, x.addr[6:0]};
      y = remake(y);
      issue(y);
      while (!y.answered) @(negedge clk);
    end
    writes_before = cbuf_writes;
    release_held();
    check(cbuf_writes == writes_before, "late completion writes no buffer line");
    drain("late after timeout", 20000);
    cur_cto_us = CTO_LONG_US;
    cto_us = TIMER_US_W'(cur_cto_us);
  endtask

  function automatic Req remake(input Req z);
    longint unsigned last;
    int dwords;
    logic [3:0] fbe;
    logic [3:0] lbe;
    last = z.addr + longint'(z.size) - 1;
    dwords = int'(last[63:2] - z.addr[63:2]) + 1;
    fbe = 4'hF << z.addr[1:0];
    lbe = 4'hF >> (2'd3 - last[1:0]);
    if (dwords == 1) begin
      fbe = fbe & lbe;
      lbe = 4'h0;
    end
    z.lane = int'(z.addr[5:0]);
    z.lines = (z.lane + z.size + 63) / 64;
    z.hdr.dw0.fmt = (z.addr[63:32] != 0) ? FMT_4DW : FMT_3DW;
    z.hdr.dw0.length = LEN_W'(dwords);
    z.hdr.dw1 = {REQUESTER_ID, 8'h00, lbe, fbe};
    if (z.addr[63:32] != 0) begin
      z.hdr.dw2 = z.addr[63:32];
      z.hdr.dw3 = {z.addr[31:2], 2'b00};
    end else begin
      z.hdr.dw2 = {z.addr[31:2], 2'b00};
      z.hdr.dw3 = '0;
    end
    z.cur = z.addr;
    return z;
  endfunction

  // Poisoned first split, the rest arriving after four more requests
  task automatic late_after_poison(input int mode);
    Req x;
    int writes_before;
    set_mode(mode);
    x = new_mem_read(P_POISON_LATE, 256, 256);
    x.addr[11:0] = 12'h140;
    x = remake(x);
    issue(x);
    held.push_back(x);
    while (!x.answered) @(negedge clk);
    for (int i = 0; i < 4; i++) begin
      Req y;
      y = new_mem_read(P_GOOD, 256, 256);
      y.addr[11:0] = 12'h140;
      y = remake(y);
      issue(y);
      while (!y.answered) @(negedge clk);
    end
    writes_before = cbuf_writes;
    release_held();
    check(cbuf_writes == writes_before, "late splits write no buffer line");
    drain("late after poison", 20000);
  endtask

  // Reads that keep their lines while more reads than the buffer holds pass
  // them. Completions of the held reads are sent only at the end.
  task automatic lines_behind_held();
    Req kept[$];
    int start;
    set_mode(10);
    for (int i = 0; i < 3; i++) begin
      Req x;
      x = new_mem_read(P_GOOD, 200, 448);
      x.hold = 1'b1;
      issue(x);
      kept.push_back(x);
    end
    for (int i = 0; i < 200; i++) issue(new_mem_read(P_GOOD, 1, 448));
    start = cycle;
    while (open_count() > kept.size() && cycle - start <= 20000) @(negedge clk);
    check(open_count() == kept.size(), $sformatf(
          "reads behind held lines: %0d open, %0d held", open_count(), kept.size()));
    foreach (kept[i]) begin
      check(!kept[i].answered, "held read still open");
      kept[i].hold = 1'b0;
      kept[i].ready_cycle = cycle;
    end
    drain("lines behind held reads", 20000);
  endtask

  function automatic Req with_duplicate(input Req r, input int rep);
    r.duplicate = rep != 0;
    return r;
  endfunction

  task automatic error_plans(input int mode);
    plan_e mem_plans[$] = '{
        P_BAD_BC,
        P_BAD_LA,
        P_BAD_GEN,
        P_UNKNOWN,
        P_BAD_RID,
        P_POISON,
        P_UR,
        P_CA,
        P_GOOD
    };
    plan_e cfg_plans[$] = '{
        P_BAD_BC,
        P_BAD_LA,
        P_BAD_GEN,
        P_UNKNOWN,
        P_BAD_RID,
        P_POISON,
        P_UR,
        P_CA,
        P_CRS_OK,
        P_CRS_FOREVER
    };
    set_mode(mode);
    for (int rep = 0; rep < 3; rep++) begin
      foreach (mem_plans[i]) issue(with_duplicate(new_mem_read(mem_plans[i], 1, 700), rep));
      foreach (cfg_plans[i]) issue(with_duplicate(new_cfg(K_CFG_RD, cfg_plans[i], 1'b0), rep));
      foreach (cfg_plans[i]) issue(with_duplicate(new_cfg(K_CFG_WR, cfg_plans[i], 1'b0), rep));
    end
    // CRS Software Visibility on a Vendor ID read, and retries without it
    bridge.crs_sv_en = 1'b1;
    issue(new_cfg(K_CFG_RD, P_CRS_SV, 1'b1));
    issue(new_cfg(K_CFG_RD, P_CRS_OK, 1'b0));
    drain("error plans", 40000);
    bridge.crs_sv_en = 1'b0;
  endtask

  int fence_bits[2] = '{UNC_MALFORMED, UNC_POISONED};

  // Fence pulses of one phase of error plans under the given enables: an
  // unmasked error closes the fence when its severity is enabled by the
  // trigger enable, and an advisory one never does
  task automatic fence_rules_phase(input string name, input logic [1:0] trigger_en,
                                   input logic [31:0] mask, input logic [31:0] severity);
    int fence_before;
    int unexpected_before;
    int malformed_before;
    int poisoned_before;
    int expected;
    port_ctl.dpc_trigger_en = trigger_en;
    port_ctl.unc_mask = mask;
    port_ctl.unc_severity = severity;
    fence_before = n_fence;
    unexpected_before = n_unexpected;
    malformed_before = n_malformed;
    poisoned_before = n_poisoned;
    error_plans(10);
    check(n_unexpected == exp_unexpected && n_malformed == exp_malformed
          && n_poisoned == exp_poisoned, $sformatf("%s: error counts", name));
    expected = 0;
    if (!mask[UNC_UNEXPECTED_CPL] && severity[UNC_UNEXPECTED_CPL] && trigger_en != 2'd0) begin
      expected += n_unexpected - unexpected_before;
    end
    foreach (fence_bits[i]) begin
      int count;
      count = (fence_bits[i] == UNC_MALFORMED) ? n_malformed - malformed_before
          : n_poisoned - poisoned_before;
      if (!mask[fence_bits[i]] && (severity[fence_bits[i]] ? trigger_en != 2'd0 : trigger_en >= 2'd2)) begin
        expected += count;
      end
    end
    check(n_fence - fence_before == expected, $sformatf(
          "%s: fence pulses %0d expected %0d", name, n_fence - fence_before, expected));
  endtask

  task automatic fence_rules();
    logic [31:0] fatal_bits;
    fatal_bits = '0;
    fatal_bits[UNC_MALFORMED] = 1'b1;
    fatal_bits[UNC_UNEXPECTED_CPL] = 1'b1;
    fence_rules_phase("fatal-only trigger", 2'd1, '0, fatal_bits);
    fence_rules_phase("fatal-only trigger, all non-fatal", 2'd1, '0, '0);
    fence_rules_phase("masked errors", 2'd2, fatal_bits | (32'd1 << UNC_POISONED), fatal_bits);
    fence_rules_phase("trigger off", 2'd0, '0, fatal_bits);
    port_ctl.dpc_trigger_en = 2'd2;
    port_ctl.unc_mask = '0;
    port_ctl.unc_severity = '0;
  endtask

  // Short first splits followed at once by the next split of the same read,
  // so the second is checked while the first still updates the progress table
  task automatic short_splits();
    cpl_gap_pct = 0;
    for (int i = 0; i < 40; i++) begin
      Req r;
      r = new_mem_read(P_GOOD, 70, 300);
      r.addr[11:0] = {6'($urandom_range(40, 0)), 6'($urandom_range(63, 40))};
      r = remake(r);
      issue(r);
      while (!r.answered) @(negedge clk);
    end
    drain("short splits", 20000);
    cpl_gap_pct = 10;
  endtask

  task automatic timeouts();
    cur_cto_us = 6;
    cto_us = TIMER_US_W'(cur_cto_us);
    for (int i = 0; i < 5; i++) issue(new_mem_read(P_NONE, 4, 300));
    issue(new_cfg(K_CFG_RD, P_NONE, 1'b0));
    issue(new_cfg(K_CFG_WR, P_NONE, 1'b0));
    drain("timeouts", 20000);
    // Quarantine ends one interval later
    repeat ((cur_cto_us + 2) * TICK_CYCLES + 80) @(negedge clk);
    cur_cto_us = CTO_LONG_US;
    cto_us = TIMER_US_W'(cur_cto_us);
  endtask

  // Transmit stall flush with the link up: four reads sent and held, the
  // flush answers them, four reads to another address follow at once, and
  // the old completions arrive before the new ones. The old entries must stay
  // out of use for one timeout interval, also with the timeout disabled.
  task automatic stall_flush_late(input int mode, input bit timeout_off);
    Req old[$];
    Req fresh[$];
    Req probe;
    int writes_before;
    int start;
    set_mode(mode);
    cur_cto_us = 40;
    cto_us = TIMER_US_W'(cur_cto_us);
    cto_disable = timeout_off;
    repeat ((cur_cto_us + 2) * TICK_CYCLES + 80) @(negedge clk);
    in_flush_phase = 1'b1;
    flush_keeps_tags = 1'b1;
    flush_status = RSP_UR;

    for (int i = 0; i < 4; i++) begin
      Req x;
      x = new_mem_read(P_LATE, 64, 64);
      x.addr[11:0] = 12'(i * 64);
      x = remake(x);
      x.hold = 1'b1;
      issue(x);
      x.expect_status = RSP_UR;
      old.push_back(x);
      held.push_back(x);
    end
    foreach (old[i]) while (!old[i].sent) @(negedge clk);

    flush = 1'b1;
    flush_quarantine = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    flush_quarantine = 1'b0;
    start = cycle;
    foreach (old[i]) while (!old[i].answered && cycle - start < 400) @(negedge clk);
    foreach (old[i]) check(old[i].answered, $sformatf("stall flush answers track %0d", old[i].track));

    for (int i = 0; i < 4; i++) begin
      Req y;
      y = new_mem_read(P_GOOD, 64, 64);
      y.addr[11:0] = 12'(i * 64);
      y = remake(y);
      y.hold = 1'b1;
      issue(y);
      fresh.push_back(y);
    end
    foreach (fresh[i]) while (!fresh[i].sent) @(negedge clk);
    foreach (fresh[i]) begin
      foreach (old[j]) begin
        check(fresh[i].tag[5:0] != old[j].tag[5:0], $sformatf(
              "entry %0d of a flushed read not reused at once", old[j].tag[5:0]));
      end
    end

    writes_before = cbuf_writes;
    release_held();
    check(cbuf_writes == writes_before, "late completions of flushed reads write no buffer line");
    foreach (fresh[i]) begin
      fresh[i].hold = 1'b0;
      fresh[i].ready_cycle = cycle;
    end
    drain("stall flush", 20000);
    in_flush_phase = 1'b0;
    flush_keeps_tags = 1'b0;

    // The lowest entry comes back once its quarantine has run out
    repeat ((cur_cto_us + 2) * TICK_CYCLES + 80) @(negedge clk);
    probe = new_mem_read(P_GOOD, 4, 4);
    issue(probe);
    while (!probe.sent) @(negedge clk);
    check(probe.tag[5:0] == old[0].tag[5:0], $sformatf(
          "entry %0d free after the interval, got %0d", old[0].tag[5:0], probe.tag[5:0]));
    drain("after stall flush", 20000);
    cto_disable = 1'b0;
    cur_cto_us = CTO_LONG_US;
    cto_us = TIMER_US_W'(cur_cto_us);
  endtask

  task automatic flush_during_traffic();
    Req batch[$];
    int unexpected_before;
    in_flush_phase = 1'b1;
    flush_status = RSP_CONTAINED;
    unexpected_before = n_unexpected;
    n_sent_after_flush_answer = 0;
    fork
      begin
        for (int i = 0; i < 120; i++) begin
          Req r;
          r = ($urandom_range(3, 0) == 0) ? new_cfg(K_CFG_RD, P_GOOD, 1'b0) :
              new_mem_read(P_GOOD, 1, 1500);
          r.flush_ok = 1'b1;
          issue(r);
        end
      end
      begin
        repeat (600) @(negedge clk);
        flush = 1'b1;
        foreach (entry_open[e]) entry_quarantined[e] = 1'b0;
        repeat (3) @(negedge clk);
        flush = 1'b0;
        repeat (400) @(negedge clk);
        flush = 1'b1;
        repeat (1) @(negedge clk);
        flush = 1'b0;
      end
    join
    drain("flush", 40000);
    check(n_unexpected - unexpected_before <= n_sent_after_flush_answer + 64, $sformatf(
          "flush: %0d unexpected after %0d stray sends",
          n_unexpected - unexpected_before,
          n_sent_after_flush_answer
          ));
    exp_unexpected = n_unexpected;
    in_flush_phase = 1'b0;
  endtask

  // Reset of both units in mid-traffic, with a request and a stray completion
  // presented in the first cycle after reset
  task automatic reset_under_traffic();
    Req first;
    Req stray;
    stray = new_cfg(K_CFG_RD, P_GOOD, 1'b0);
    fork
      begin
        int start_epoch;
        start_epoch = epoch;
        for (int i = 0; i < 400 && epoch == start_epoch; i++) begin
          if ($urandom_range(3, 0) == 0) issue(new_cfg(K_CFG_RD, P_GOOD, 1'b0));
          else issue(new_mem_read(P_GOOD, 1, 2000));
        end
      end
      begin
        repeat (500) @(negedge clk);
        check(open_count() != 0, "reset hits open requests");
        rst_n = 1'b0;
        epoch++;
        reqs.delete();
        pending_q.delete();
        alloc_q.delete();
        free_sampled.delete();
        foreach (line_busy[l]) line_busy[l] = 1'b0;
        active_q.delete();
        rsp_q.delete();
        free_pool.delete();
        held.delete();
        free_tracks.delete();
        for (int t = 0; t < 256; t++) free_tracks.push_back(t);
        foreach (entry_open[e]) begin
          entry_open[e] = 1'b0;
          entry_quarantined[e] = 1'b0;
        end
        repeat (3) @(negedge clk);
        check(!np_ready && !cpl_ready && !rsp_valid && !txn_valid, "outputs idle in reset");
      end
    join
    rst_n = 1'b1;
    reset_end_cycle = cycle;
    fork
      begin
        first = new_cfg(K_CFG_RD, P_GOOD, 1'b0);
        issue(first);
      end
      begin
        tdy_tlp_hdr_t h;
        h = build_cpl(10'h105, CPL_SC, 1'b1, 1, 4, '0, 1'b0, REQUESTER_ID, 0, stray);
        exp_unexpected++;
        send_tlp(h);
      end
    join
    while (!first.answered) @(negedge clk);
    check(first.accept_cycle - reset_end_cycle <= 3, "request accepted right after reset");
    random_traffic(60, 10);
    drain("after reset", 100000);
  endtask

  // MAIN
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int t = 0; t < 256; t++) free_tracks.push_back(t);
    foreach (entry_quarantined[e]) entry_quarantined[e] = 1'b0;
    flush = 1'b0;
    flush_status = RSP_UR;
    flush_quarantine = 1'b0;
    np_valid = 1'b0;
    np = '0;
    line_free_valid = 1'b0;
    line_free_base = '0;
    line_free_count = '0;
    cpl_valid = 1'b0;
    cpl = '0;
    cbuf_rd = 1'b0;
    cbuf_addr = '0;
    bridge = '0;
    port_ctl = '0;
    port_ctl.dpc_trigger_en = 2'd2;
    cto_disable = 1'b0;
    cto_us = TIMER_US_W'(CTO_LONG_US);
    set_mode(10);
    repeat (5) @(negedge clk);
    check(!np_ready && !cpl_ready, "no ready while in reset");
    rst_n = 1'b1;
    @(negedge clk);

    fork
      completer();
      responder();
      freer();
    join_none

    random_traffic(300, 20);
    drain("random 10-bit tags", 200000);
    check_errors("random 10-bit tags");

    set_mode(8);
    random_traffic(150, 10);
    drain("random 8-bit tags", 200000);
    set_mode(5);
    random_traffic(150, 10);
    drain("random 5-bit tags", 200000);
    check_errors("random tag modes");

    short_splits();
    check_errors("short splits");

    error_plans(10);
    check_errors("error plans 10-bit");
    error_plans(8);
    check_errors("error plans 8-bit");

    timeouts();
    check_errors("timeouts");

    late_after_timeout(10);
    check_errors("late after timeout 10-bit");
    late_after_timeout(8);
    check_errors("late after timeout 8-bit");

    late_after_poison(8);
    check_errors("late after poison 8-bit");
    late_after_poison(10);
    check_errors("late after poison 10-bit");

    lines_behind_held();
    check_errors("lines behind held reads");

    stall_flush_late(5, 1'b0);
    check_errors("stall flush 5-bit");
    stall_flush_late(8, 1'b1);
    check_errors("stall flush 8-bit, timeout off");

    set_mode(10);
    flush_during_traffic();
    random_traffic(60, 10);
    drain("after flush", 100000);
    check_errors("after flush");

    reset_under_traffic();
    check_errors("reset under traffic");

    // The fence counts differ from the default enables from here on
    fence_rules();

    $display("%0d answers, %0d bytes checked, %0d buffer writes, %0d CRS retries, %0d refused",
             n_answers, bytes_checked, cbuf_writes, n_retries, n_refused);
    $display("%0d unexpected, %0d malformed, %0d poisoned, %0d timeouts, %0d fence pulses",
             n_unexpected, n_malformed, n_poisoned, n_timeout, n_fence);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_tag_cpl failed");
    $finish;
  end

  initial begin
    #50_000_000;
    $display("FAIL timeout of the testbench");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_tag_cpl hung");
  end

  // CYCLE WATCHDOG
  tb_watchdog u_watchdog (.clk(clk));

endmodule
