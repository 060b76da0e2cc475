// Completion builder of the inbound read path: read completions from the read-return buffer and UR completions.
module tdy_inb_cplgen
  import tdy_pkg::*;
  import tdy_inb_rd_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned RD_LINES = 1024,
    parameter int unsigned REQ_DEPTH = 128,
    localparam int unsigned LINE_IDX_W = $clog2(RD_LINES),
    localparam int unsigned LPTR_W = LINE_IDX_W + 1
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_down,
    input logic [7:0] i_root_bus,
    input logic [2:0] i_mps,

    // READ REQUESTS FROM THE SPLITTER
    input  logic            i_req_valid,
    input  tdy_rd_cpl_req_t i_req,
    output logic            o_req_ready,

    // REFUSED NON-POSTED REQUESTS
    input  logic         i_ur_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the header of the first line is needed.
    input  tdy_rx_line_t i_ur,
    // verilator lint_on UNUSEDSIGNAL
    output logic         o_ur_ready,

    // BUFFER STATE
    input  logic [LPTR_W-1:0] i_done_line,    // lines before it hold their data
    input  logic              i_err_pending,
    input  logic [LPTR_W-1:0] i_err_line,     // first line of the first failed burst
    output logic              o_err_clear,
    output logic [LPTR_W-1:0] o_line_tail,    // lines before it are free

    // BUFFER READ
    output logic                  o_rd_en,
    output logic [LINE_IDX_W-1:0] o_rd_addr,
    input  logic [    LINE_W-1:0] i_rd_data,

    output logic         o_txc_valid,
    output tdy_tx_line_t o_txc,
    input  logic         i_txc_ready,

    output logic         o_idle,
    output tdy_err_evt_t o_err_evt
);

  localparam int unsigned OUT_DEPTH = 4;  // a line per cycle over the read and data stages, and a cut line
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam int unsigned DW_W = 11;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned ROT_W = 4;  // DW offset inside a line

  logic [15:0] completer_id;
  assign completer_id = {i_root_bus, 5'(PORT), 3'd0};

  // verilator lint_off UNUSEDSIGNAL
  // The request header and the count widths are wider than the fields taken.
  // Completion header from the request header
  function automatic tdy_tlp_hdr_t cpl_hdr(
      input tdy_tlp_hdr_t req, input logic [15:0] cid, input tdy_cpl_status_e status,
      input logic with_data, input logic locked, input logic [DW_W-1:0] len_dw,
      input logic [END_W-1:0] byte_count, input logic [6:0] lower_addr);
    tdy_tlp_hdr_t hdr;
    tdy_req_dw1_t req_dw1;
    tdy_cpl_dw1_t dw1;
    tdy_cpl_dw2_t dw2;
    req_dw1 = tdy_req_dw1_t'(req.dw1);
    hdr = '0;
    hdr.dw0.fmt = with_data ? FMT_3DW_DATA : FMT_3DW;
    hdr.dw0.typ = locked ? TYPE_CPL_LOCKED : TYPE_CPL;
    hdr.dw0.tag9 = req.dw0.tag9;
    hdr.dw0.tag8 = req.dw0.tag8;
    hdr.dw0.ro = req.dw0.ro;
    hdr.dw0.ns = req.dw0.ns;
    hdr.dw0.length = with_data ? LEN_W'(len_dw) : '0;
    dw1.completer_id = cid;
    dw1.status = status;
    dw1.bcm = 1'b0;
    dw1.byte_count = byte_count[BCNT_W-1:0];
    dw2.requester_id = req_dw1.requester_id;
    dw2.tag = req_dw1.tag;
    dw2.rsvd = 1'b0;
    dw2.lower_addr = lower_addr;
    hdr.dw1 = dw1;
    hdr.dw2 = dw2;
    return hdr;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // REQUEST QUEUE
  // Above the flip-flop limit of the specification, so it is kept in a RAM.
  logic                              cq_valid;
  tdy_rd_cpl_req_t                   cq_head;
  logic                              cq_pop;
  logic            [REQ_COUNT_W-1:0] cq_count;
  logic            [REQ_COUNT_W-1:0] cq_dead_r;  // requests at the head of a lost link
  logic                              cq_head_dead;

  tdy_fifo_ram #(
      .WIDTH($bits(tdy_rd_cpl_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_req_valid),
      .i_push_data (i_req),
      .o_push_ready(o_req_ready),
      .o_pop_valid (cq_valid),
      .o_pop_data  (cq_head),
      .i_pop_ready (cq_pop),
      .o_count     (cq_count)
  );

  // LOST-LINK MARK
  // Every request queued when the link goes down is counted as dead at that
  // cycle. A count of the oldest entries cannot wrap, whatever the number of
  // link losses before they reach the head.
  assign cq_head_dead = cq_head.dead || (cq_dead_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cq_dead_r <= '0;
    end else if (i_down) begin
      cq_dead_r <= cq_count + REQ_COUNT_W'(i_req_valid && o_req_ready) - REQ_COUNT_W'(cq_pop);
    end else if (cq_pop && cq_dead_r != '0) begin
      cq_dead_r <= cq_dead_r - 1'b1;
    end
  end

  // UR COMPLETIONS
  // Built as the refused request arrives, kept in arrival order.
  tdy_tlp_hdr_t       ur_in_hdr;
  // verilator lint_off UNUSEDSIGNAL
  // A refused read needs no zero-length flag, its range gives the counts.
  tdy_rd_span_t       ur_span;
  // verilator lint_on UNUSEDSIGNAL
  logic               ur_is_read;
  logic               ur_locked;
  tdy_tlp_hdr_t       ur_cpl;
  logic               ur_push_ready;
  logic               ur_valid;
  tdy_tlp_hdr_t       ur_head;
  logic               ur_pop;
  logic         [2:0] ur_count;

  assign ur_in_hdr = i_ur.desc.hdr;
  assign ur_span = tdy_rd_span(ur_in_hdr);
  assign ur_locked = (ur_in_hdr.dw0.typ == TYPE_MEM_LOCKED);
  assign ur_is_read = !tdy_fmt_has_data(
      ur_in_hdr.dw0.fmt
  ) && ((ur_in_hdr.dw0.typ == TYPE_MEM) || ur_locked);
  assign ur_cpl = cpl_hdr(
      ur_in_hdr,
      completer_id,
      CPL_UR,
      1'b0,
      ur_locked,
      '0,
      ur_is_read ? (ur_span.stop - END_W'(ur_span.start)) : END_W'(4),
      ur_is_read ? ur_span.start[6:0] : 7'd0
  );
  assign o_ur_ready = ur_push_ready || i_down;

  tdy_fifo #(
      .WIDTH($bits(tdy_tlp_hdr_t)),
      .DEPTH(4)
  ) u_ur_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_down),
      .i_push_valid(i_ur_valid && i_ur.sop && !i_down),
      .i_push_data (ur_cpl),
      .o_push_ready(ur_push_ready),
      .o_pop_valid (ur_valid),
      .o_pop_data  (ur_head),
      .i_pop_ready (ur_pop),
      .o_count     (ur_count)
  );

  // PLAN, FIRST STAGE
  // Cut the head request at the next MPS boundary. MPS is sampled when a
  // request starts.
  logic                         req_open_r;
  logic            [ END_W-1:0] cur_r;
  logic            [       1:0] mps_r;
  logic            [LPTR_W-1:0] line0_r;
  logic            [LPTR_W-1:0] alloc_line_r;  // first line of the next request
  logic                         tog_r;

  logic                         pa_valid_r;
  logic                         pa_ready;
  logic            [ END_W-1:0] pa_start_r;
  logic            [ END_W-1:0] pa_end_r;
  logic            [ END_W-1:0] pa_bc_r;
  tdy_rd_cpl_req_t              pa_req_r;
  logic                         pa_dead_r;
  logic            [LPTR_W-1:0] pa_line0_r;
  logic                         pa_tog_r;

  logic            [ END_W-1:0] c_start;
  logic            [       1:0] c_mps;
  logic            [ END_W-1:0] c_mask;
  logic            [ END_W-1:0] c_next;
  logic                         c_last;
  logic            [ END_W-1:0] c_end;
  logic            [LPTR_W-1:0] c_line0;
  logic                         pa_load;

  assign c_start = req_open_r ? cur_r : {1'b0, cq_head.start};
  assign c_mps   = req_open_r ? mps_r : ((i_mps > 3'd2) ? 2'd2 : i_mps[1:0]);
  assign c_mask  = (END_W'(128) << c_mps) - END_W'(1);
  assign c_next  = (c_start | c_mask) + END_W'(1);
  assign c_last  = cq_head.zero || cq_head.ur || (c_next >= cq_head.stop);
  assign c_end   = c_last ? cq_head.stop : c_next;
  assign c_line0 = req_open_r ? line0_r : alloc_line_r;
  assign pa_load = cq_valid && pa_ready;
  assign cq_pop  = pa_load && c_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_open_r   <= 1'b0;
      cur_r        <= '0;
      mps_r        <= '0;
      line0_r      <= '0;
      alloc_line_r <= '0;
      tog_r        <= 1'b0;
      pa_valid_r   <= 1'b0;
      pa_dead_r    <= 1'b0;
    end else begin
      if (i_down) begin
        pa_dead_r <= 1'b1;
      end else if (pa_load) begin
        pa_dead_r <= cq_head_dead;
      end
      if (pa_load) begin
        pa_valid_r <= 1'b1;
      end else if (pa_ready) begin
        pa_valid_r <= 1'b0;
      end
      if (pa_load && c_last) begin
        req_open_r   <= 1'b0;
        alloc_line_r <= c_line0 + LPTR_W'(cq_head.lines);
        tog_r        <= !tog_r;
      end else if (pa_load) begin
        req_open_r <= 1'b1;
        cur_r      <= c_end;
        mps_r      <= c_mps;
        line0_r    <= c_line0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pa_load) begin
      pa_start_r <= c_start;
      pa_end_r   <= c_end;
      pa_bc_r    <= cq_head.stop - c_start;
      pa_req_r   <= cq_head;
      pa_line0_r <= c_line0;
      pa_tog_r   <= tog_r;
    end
  end

  // PLAN, SECOND STAGE
  // DW count, buffer lines and output lines of the completion.
  logic                         pb_valid_r;
  logic                         pb_ready;
  // verilator lint_off UNUSEDSIGNAL
  // The byte range and line count are spent by the plan stages.
  tdy_rd_cpl_req_t              pb_req_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                         pb_dead_r;
  logic                         pb_tog_r;
  logic            [LPTR_W-1:0] pb_first_r;  // first buffer line
  logic            [LPTR_W-1:0] pb_last_r;  // last buffer line
  logic            [STEP_W-1:0] pb_reads_r;
  logic            [STEP_W-1:0] pb_steps_r;
  logic                         pb_cut_r;  // last line cut from the last buffer line alone
  logic            [ ROT_W-1:0] pb_rot_r;
  tdy_tlp_hdr_t                 pb_hdr_r;  // CplD header
  logic            [ END_W-1:0] pb_bc_r;
  logic            [       6:0] pb_la_r;

  logic            [  DW_W-1:0] b_len_dw;
  logic            [       6:0] b_rel_first;
  logic            [       6:0] b_rel_last;
  logic            [       6:0] b_last_line;
  logic            [STEP_W-1:0] b_outs;
  logic            [ ROT_W-1:0] b_rot;

  assign pa_ready = !pa_valid_r || pb_ready;

  assign b_len_dw = DW_W'((pa_end_r + END_W'(3)) >> 2) - DW_W'(pa_start_r >> 2);
  assign b_last_line = 7'((pa_end_r - END_W'(1)) >> 6);
  assign b_rel_first = pa_start_r[END_W-1:6] - {1'b0, pa_req_r.start[OFF_W-1:6]};
  assign b_rel_last = b_last_line - {1'b0, pa_req_r.start[OFF_W-1:6]};
  assign b_outs = STEP_W'((b_len_dw + DW_W'(15)) >> 4);
  assign b_rot = pa_start_r[5:2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pb_valid_r <= 1'b0;
      pb_dead_r  <= 1'b0;
    end else begin
      if (pa_valid_r && pb_ready) begin
        pb_valid_r <= 1'b1;
      end else if (pb_ready) begin
        pb_valid_r <= 1'b0;
      end
      if (i_down) begin
        pb_dead_r <= 1'b1;
      end else if (pa_valid_r && pb_ready) begin
        pb_dead_r <= pa_dead_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pa_valid_r && pb_ready) begin
      pb_req_r <= pa_req_r;
      pb_tog_r <= pa_tog_r;
      pb_first_r <= pa_line0_r + LPTR_W'(b_rel_first);
      pb_last_r <= pa_line0_r + LPTR_W'(b_rel_last);
      pb_reads_r <= STEP_W'(b_rel_last - b_rel_first) + 1'b1;
      pb_steps_r <= STEP_W'(b_rel_last - b_rel_first) + 1'b1;
      pb_cut_r <= (b_rot != '0) && (STEP_W'(b_rel_last - b_rel_first) + 1'b1 == b_outs);
      pb_rot_r <= b_rot;
      pb_bc_r <= pa_bc_r;
      pb_la_r <= pa_start_r[6:0];
      pb_hdr_r <= cpl_hdr(
          pa_req_r.hdr, completer_id, CPL_SC, 1'b1, 1'b0, b_len_dw, pa_bc_r, pa_start_r[6:0]
      );
    end
  end

  // ISSUE
  // A completion goes once every line it covers is done, or becomes a CA
  // completion when the first failed burst lies in it. The rest of a failed
  // or discarded request frees its lines as their R data arrives.
  logic         [     LPTR_W-1:0] tail_r;
  logic         [     STEP_W-1:0] step_r;
  logic                           failed_r;
  logic                           failed_tog_r;
  logic                           ur_turn_r;

  logic         [     LPTR_W-1:0] last_dist;
  logic                           data_ready;
  logic                           err_hit;
  logic                           discard;
  logic                           has_lines;
  logic         [OUT_COUNT_W-1:0] out_count;
  logic                           d_valid_r;
  logic                           d_emit_r;
  logic                           d_cut_r;
  logic         [            2:0] d_lines;
  logic                           out_room;
  logic                           out_room_two;

  logic                           step_go;
  logic                           step_emit;
  logic                           step_cut;
  logic                           step_read;
  logic                           step_final;
  logic                           pb_done;
  logic                           ca_go;
  logic                           one_go;  // zero-length or UR read completion
  logic                           ur_go;
  logic                           release_go;
  tdy_tlp_hdr_t                   one_hdr;

  assign last_dist = pb_last_r - tail_r;
  assign data_ready = (i_done_line - tail_r) > last_dist;
  assign err_hit = i_err_pending && ((i_err_line - tail_r) <= last_dist);
  assign has_lines = !pb_req_r.zero && !pb_req_r.ur;
  // A completion that has started finishes, whatever the link does.
  assign discard = (step_r == '0) && (pb_dead_r || i_down
      || (failed_r && (failed_tog_r == pb_tog_r)));
  assign d_lines = 3'(d_valid_r && d_emit_r) + 3'(d_valid_r && d_cut_r);
  assign out_room = 3'(out_count) + d_lines < 3'(OUT_DEPTH);
  assign out_room_two = 3'(out_count) + d_lines + 3'd1 < 3'(OUT_DEPTH);

  assign one_hdr = pb_req_r.ur ? cpl_hdr(
      pb_req_r.hdr, completer_id, CPL_UR, 1'b0, 1'b0, '0, pb_bc_r, pb_la_r
  ) : pb_hdr_r;

  always_comb begin
    step_go    = 1'b0;
    ca_go      = 1'b0;
    one_go     = 1'b0;
    ur_go      = 1'b0;
    release_go = 1'b0;
    pb_done    = 1'b0;
    step_final = (step_r == pb_steps_r - 1'b1);
    step_read  = (step_r < pb_reads_r);
    step_emit  = (pb_rot_r == '0) || (step_r != '0);
    step_cut   = pb_cut_r && step_final;

    if (ur_valid && out_room && step_r == '0
        && (ur_turn_r || !pb_valid_r || discard || (has_lines && !data_ready && !err_hit))) begin
      ur_go = 1'b1;
    end else if (pb_valid_r && discard) begin
      if (!has_lines) begin
        pb_done = 1'b1;
      end else if (data_ready) begin
        release_go = 1'b1;
        pb_done = 1'b1;
      end
    end else if (pb_valid_r && !has_lines) begin
      one_go  = out_room;
      pb_done = out_room;
    end else if (pb_valid_r && step_r == '0 && err_hit) begin
      ca_go = out_room;
    end else if (pb_valid_r && (data_ready || step_r != '0)) begin
      step_go = (step_emit && step_cut) ? out_room_two : (out_room || !(step_emit || step_cut));
    end

    if (step_go && step_final) begin
      release_go = 1'b1;
      pb_done = 1'b1;
    end
  end

  // The failed burst is consumed by a CA completion, or by the discard of
  // the lines that hold it.
  assign o_err_clear = ca_go || (pb_valid_r && has_lines && discard && err_hit);

  assign pb_ready = !pb_valid_r || pb_done;
  assign ur_pop = ur_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r       <= '0;
      step_r       <= '0;
      failed_r     <= 1'b0;
      failed_tog_r <= 1'b0;
      ur_turn_r    <= 1'b0;
    end else begin
      if (release_go) begin
        tail_r <= pb_last_r + 1'b1;
      end
      if (step_go) begin
        step_r <= step_final ? '0 : step_r + 1'b1;
      end
      if (ca_go) begin
        failed_r     <= 1'b1;
        failed_tog_r <= pb_tog_r;
      end else if (pb_valid_r && pb_tog_r != failed_tog_r) begin
        failed_r <= 1'b0;
      end
      if (ur_go) begin
        ur_turn_r <= 1'b0;
      end else if (pb_valid_r && !discard && (one_go || ca_go || (step_go && step_final))) begin
        ur_turn_r <= 1'b1;
      end
    end
  end

  assign o_rd_en   = step_go && step_read;
  assign o_rd_addr = LINE_IDX_W'(pb_first_r + LPTR_W'(step_r));

  // DATA STAGE
  logic                      d_read_r;
  logic                      d_sop_r;
  logic                      d_eop_r;
  logic                      d_const_r;  // line without buffer data
  logic         [ ROT_W-1:0] d_rot_r;
  logic                      d_cut_sop_r;  // the cut line is the only line
  tdy_tlp_hdr_t              d_hdr_r;
  logic         [LINE_W-1:0] prev_r;
  logic         [LINE_W-1:0] d_data;
  tdy_tx_line_t              d_line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
      d_emit_r  <= 1'b0;
      d_cut_r   <= 1'b0;
    end else begin
      d_valid_r <= step_go || ca_go || one_go || ur_go;
      d_emit_r  <= (step_go && step_emit) || ca_go || one_go || ur_go;
      d_cut_r   <= step_go && step_cut;
    end
  end

  always_ff @(posedge i_clk) begin
    d_read_r <= step_go && step_read;
    d_sop_r <= ca_go || one_go || ur_go || (step_go && (step_r == STEP_W'(pb_rot_r != '0)));
    d_eop_r <= ca_go || one_go || ur_go || (step_go && step_final && !step_cut);
    d_cut_sop_r <= step_r == '0;
    d_const_r <= ca_go || one_go || ur_go;
    d_rot_r <= pb_rot_r;
    if (ur_go) begin
      d_hdr_r <= ur_head;
    end else if (ca_go) begin
      d_hdr_r <= cpl_hdr(pb_req_r.hdr, completer_id, CPL_CA, 1'b0, 1'b0, '0, pb_bc_r, pb_la_r);
    end else if (one_go) begin
      d_hdr_r <= one_hdr;
    end else begin
      d_hdr_r <= pb_hdr_r;
    end
    if (d_read_r) begin
      prev_r <= i_rd_data;
    end
  end

  // Output line k takes bytes from 4 x rot of buffer line k and the rest
  // from line k + 1.
  logic [LINE_W-1:0] d_rotated;
  assign d_rotated = LINE_W'({i_rd_data, prev_r} >> (32 * d_rot_r));
  assign d_data = d_const_r ? '0 : (d_rot_r == '0) ? i_rd_data : d_rotated;

  always_comb begin
    d_line      = '0;
    d_line.sop  = d_sop_r;
    d_line.eop  = d_eop_r;
    d_line.peer = 1'b0;
    d_line.hdr  = d_sop_r ? d_hdr_r : '0;
    d_line.data = d_data;
  end

  // A rotated completion whose last line starts in its last buffer line
  // takes that line in the same cycle as the line before it, so it costs no
  // read cycle of its own.
  tdy_tx_line_t d_cut_line;

  always_comb begin
    d_cut_line      = '0;
    d_cut_line.sop  = d_cut_sop_r;
    d_cut_line.eop  = 1'b1;
    d_cut_line.peer = 1'b0;
    d_cut_line.hdr  = d_cut_sop_r ? d_hdr_r : '0;
    d_cut_line.data = i_rd_data >> (32 * d_rot_r);
  end

  // OUTPUT QUEUE
  // Takes the cut line behind the line of the same cycle.
  tdy_fifo_pair #(
      .WIDTH($bits(tdy_tx_line_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_first (d_valid_r && d_emit_r),
      .i_first_data (d_line),
      .i_push_second(d_valid_r && d_cut_r),
      .i_second_data(d_cut_line),
      .o_pop_valid  (o_txc_valid),
      .o_pop_data   (o_txc),
      .i_pop_ready  (i_txc_ready),
      .o_count      (out_count)
  );

  // ERROR EVENTS
  tdy_err_evt_t err_evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_evt_r <= '0;
    end else begin
      err_evt_r <= '0;
      if (ca_go) begin
        err_evt_r.unc[UNC_CA] <= 1'b1;
        err_evt_r.hdr_valid <= 1'b1;
        err_evt_r.hdr <= pb_req_r.hdr;
      end else if (one_go && pb_req_r.ur) begin
        err_evt_r.unc[UNC_UR] <= 1'b1;
        err_evt_r.hdr_valid <= 1'b1;
        err_evt_r.hdr <= pb_req_r.hdr;
      end
    end
  end

  assign o_err_evt = err_evt_r;
  assign o_line_tail = tail_r;
  assign o_idle = (cq_count == '0) && !pa_valid_r && !pb_valid_r && (ur_count == '0)
      && !d_valid_r && (out_count == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> o_req_ready);

  a_cut_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_go && step_cut |-> step_read && (step_r == pb_reads_r - 1'b1));

  a_txc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_txc_valid && !i_txc_ready |=> o_txc_valid && $stable(
      o_txc
  ));

  a_done_line_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pb_valid_r && has_lines |-> (pb_first_r - tail_r) <= last_dist);

  a_steps_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pb_valid_r && has_lines |-> pb_steps_r >= pb_reads_r && pb_steps_r <= pb_reads_r + 1'b1);

  a_cpl_within_mps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pb_valid_r && has_lines |-> pb_hdr_r.dw0.length <= LEN_W'(128));

  // nothing of a lost link starts a completion
  a_dead_no_cpl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ca_go || one_go || (step_go && step_r == '0)) |-> !pb_dead_r && !i_down);

  a_dead_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cq_dead_r <= cq_count);

  a_one_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {step_go, ca_go, one_go, ur_go}
  ));

`endif

endmodule
