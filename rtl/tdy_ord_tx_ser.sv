// Serialiser of granted TLPs into transmit beats of BEAT_W bits, header first.
module tdy_ord_tx_ser
  import tdy_pkg::*;
  import tdy_ord_tx_pkg::*;
#(
    parameter int unsigned BEAT_W = MAC_W,
    parameter int unsigned JOBS = 2,
    parameter int unsigned OUT_BEATS = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,  // abandon every job and beat

    input  logic        i_job_valid,
    input  tdy_tx_job_t i_job,
    output logic        o_job_ready,

    output logic                  o_p_rd_en,
    output logic                  o_cpl_rd_en,
    output logic [LINE_PTR_W-1:0] o_rd_addr,
    input  logic [    LINE_W-1:0] i_p_rd_data,
    input  logic [    LINE_W-1:0] i_cpl_rd_data,
    output logic                  o_p_release,
    output logic                  o_cpl_release,
    output logic [LINE_PTR_W-1:0] o_release_ptr,

    output logic         o_tx_valid,
    output tdy_tx_beat_t o_tx,
    output logic         o_tx_peer,   // with o_tx, a beat of a forwarded TLP
    input  logic         i_tx_ready
);

  localparam int unsigned BEAT_DWORDS = BEAT_W / 32;
  localparam int unsigned BEAT_END_W = $clog2(BEAT_DWORDS);
  localparam bit TWO_BEATS = (BEAT_W < LINE_W);  // a line spans two beats
  localparam int unsigned NEW_W = BEAT_W - 96;  // newer chunk behind a 3 DW header
  localparam int unsigned CARRY_LOW = TWO_BEATS ? 128 : LINE_W - 128;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_BEATS + 1);
  localparam logic [OUT_COUNT_W-1:0] OUT_LIMIT = OUT_COUNT_W'(OUT_BEATS);

  // One beat as it is held inside, BEAT_W bits of data
  typedef struct packed {
    logic                  sop;
    logic                  eop;
    logic                  peer;
    logic [BEAT_END_W-1:0] end_dw;
    logic [10:0]           len_dw;
    logic [BEAT_W-1:0]     data;
  } ser_beat_t;

  // WIDTH CHECK
  if (BEAT_W != MAC_W && BEAT_W != LINK_W) begin : g_width_check
    $fatal(1, "tdy_ord_tx_ser: BEAT_W %0d is neither %0d nor %0d", BEAT_W, MAC_W, LINK_W);
  end

  // JOB FIFO
  logic job_valid;
  tdy_tx_job_t job_next;
  logic job_pop;
  logic [$clog2(JOBS+1)-1:0] job_count;

  tdy_fifo #(
      .WIDTH($bits(tdy_tx_job_t)),
      .DEPTH(JOBS)
  ) u_jobs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_job_valid),
      .i_push_data (i_job),
      .o_push_ready(o_job_ready),
      .o_pop_valid (job_valid),
      .o_pop_data  (job_next),
      .i_pop_ready (job_pop),
      .o_count     (job_count)
  );

  // BEAT SEQUENCER
  // A 512-bit beat takes a new line every beat. A 256-bit beat takes one on
  // every other beat, and the beats between use the rest of that line.
  logic active_r;
  tdy_tx_job_t job_r;
  logic [BEATS_W-1:0] beats_left_r;
  logic [TLP_LINES_W-1:0] lines_left_r;
  logic [LINE_PTR_W-1:0] rd_ptr_r;
  logic first_r;
  logic odd_r;

  logic s1_valid_r;
  logic [OUT_COUNT_W-1:0] out_count;
  logic advance;
  logic last_beat;
  logic read_line;
  logic from_ram;

  assign from_ram  = (job_r.source != Q_NP);
  assign advance   = active_r && ((out_count + OUT_COUNT_W'(s1_valid_r)) < OUT_LIMIT);
  assign last_beat = (beats_left_r == BEATS_W'(1));
  assign read_line = advance && from_ram && !odd_r && (lines_left_r != '0);
  assign job_pop   = (!active_r || (advance && last_beat)) && !i_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r <= 1'b0;
    end else if (job_pop) begin
      active_r <= job_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_pop && job_valid) begin
      job_r        <= job_next;
      beats_left_r <= job_next.entry.beats;
      lines_left_r <= job_next.entry.lines;
      rd_ptr_r     <= job_next.entry.start;
      first_r      <= 1'b1;
      odd_r        <= 1'b0;
    end else if (advance) begin
      beats_left_r <= beats_left_r - 1'b1;
      first_r      <= 1'b0;
      odd_r        <= TWO_BEATS && !odd_r;
      if (read_line) begin
        lines_left_r <= lines_left_r - 1'b1;
        rd_ptr_r     <= rd_ptr_r + 1'b1;
      end
    end
  end

  assign o_p_rd_en = read_line && (job_r.source == Q_P);
  assign o_cpl_rd_en = read_line && (job_r.source == Q_CPL);
  assign o_rd_addr = rd_ptr_r;

  // Each line is handed back as its read is issued, so a new line can be
  // written there from the next cycle, after the read has been taken. Lines
  // are read in queue order, because jobs of one queue are granted in order.
  assign o_p_release = o_p_rd_en;
  assign o_cpl_release = o_cpl_rd_en;
  assign o_release_ptr = rd_ptr_r + 1'b1;

  // BEAT STAGE
  logic s1_first_r;
  logic s1_last_r;
  logic s1_read_r;
  logic s1_cpl_r;
  logic s1_np_r;
  logic s1_4dw_r;
  logic s1_peer_r;
  logic [BEAT_END_W-1:0] s1_end_dw_r;
  logic [TLP_DW_W-1:0] s1_total_dw_r;
  tdy_tlp_hdr_t s1_hdr_r;
  logic [31:0] s1_first_dw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= advance;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s1_first_r    <= first_r;
      s1_last_r     <= last_beat;
      s1_read_r     <= read_line;
      s1_cpl_r      <= (job_r.source == Q_CPL);
      s1_np_r       <= (job_r.source == Q_NP);
      s1_4dw_r      <= job_r.entry.hdr_4dw;
      s1_peer_r     <= job_r.entry.peer;
      s1_end_dw_r   <= BEAT_END_W'(job_r.entry.total_dw - 1'b1);
      s1_total_dw_r <= job_r.entry.total_dw;
      s1_hdr_r      <= job_r.entry.hdr;
      s1_first_dw_r <= job_r.entry.first_dw;
    end
  end

  // Payload DWs follow the header, so every beat after the first joins the
  // top three or four DWs of one chunk to the bottom of the next.
  logic [LINE_W-1:CARRY_LOW] line_r;  // only these DWs are carried into a later beat
  logic [LINE_W-1:0] rd_data;
  logic [NEW_W-1:0] cur_low;  // low DWs of the newer chunk
  logic [127:0] prev_high;  // last four DWs of the older chunk
  logic [NEW_W-1:0] new_low;  // cur_low at a beat that reads a line
  logic [127:0] hdr_dws;
  logic [127:0] tail_4dw;
  logic [95:0] tail_3dw;
  logic [BEAT_W-1:0] beat_data;
  logic [BEAT_W-1:0] beat_mask;
  ser_beat_t beat;

  assign rd_data = s1_cpl_r ? i_cpl_rd_data : i_p_rd_data;
  assign new_low = s1_np_r ? NEW_W'(s1_first_dw_r) : rd_data[NEW_W-1:0];

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s1_read_r) begin
      line_r <= rd_data[LINE_W-1:CARRY_LOW];
    end
  end

  if (TWO_BEATS) begin : g_two_beats
    logic s1_odd_r;

    always_ff @(posedge i_clk) begin
      if (advance) begin
        s1_odd_r <= odd_r;
      end
    end

    // DWs 8 to 12 of the held line, behind DWs 4 to 7
    always_comb begin
      if (s1_odd_r) begin
        cur_low   = line_r[BEAT_W+:NEW_W];
        prev_high = line_r[BEAT_W-128+:128];
      end else begin
        cur_low   = new_low;
        prev_high = line_r[LINE_W-128+:128];
      end
    end
  end else begin : g_one_beat
    assign cur_low   = new_low;
    assign prev_high = line_r;
  end

  always_comb begin
    hdr_dws = {
      tdy_dw_swap(s1_hdr_r.dw3),
      tdy_dw_swap(s1_hdr_r.dw2),
      tdy_dw_swap(s1_hdr_r.dw1),
      tdy_dw_swap(s1_hdr_r.dw0)
    };

    tail_4dw = s1_first_r ? hdr_dws : prev_high;
    tail_3dw = s1_first_r ? hdr_dws[95:0] : prev_high[127:32];

    if (s1_4dw_r) begin
      beat_data = {cur_low[NEW_W-33:0], tail_4dw};
    end else begin
      beat_data = {cur_low, tail_3dw};
    end

    for (int dw = 0; dw < BEAT_DWORDS; dw++) begin
      beat_mask[dw*32+:32] = (!s1_last_r || dw <= int'(s1_end_dw_r)) ? '1 : '0;
    end

    beat = '0;
    beat.sop = s1_first_r;
    beat.eop = s1_last_r;
    beat.peer = s1_peer_r;
    beat.end_dw = s1_last_r ? s1_end_dw_r : '1;
    beat.len_dw = s1_first_r ? s1_total_dw_r : '0;
    beat.data = beat_data & beat_mask;
  end

  // OUTPUT FIFO AND REGISTER
  logic out_fifo_valid;
  ser_beat_t out_fifo_beat;
  logic out_fifo_ready;
  logic out_load;
  logic out_valid_r;
  ser_beat_t out_r;

  assign out_load = !out_valid_r || i_tx_ready;

  tdy_fifo #(
      .WIDTH($bits(ser_beat_t)),
      .DEPTH(OUT_BEATS)
  ) u_beats (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(s1_valid_r),
      .i_push_data (beat),
      .o_push_ready(out_fifo_ready),
      .o_pop_valid (out_fifo_valid),
      .o_pop_data  (out_fifo_beat),
      .i_pop_ready (out_load),
      .o_count     (out_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= out_fifo_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load && out_fifo_valid) begin
      out_r <= out_fifo_beat;
    end
  end

  // Bits above BEAT_W and the end_dw values above the last DW stay zero.
  always_comb begin
    o_tx        = '0;
    o_tx.sop    = out_r.sop;
    o_tx.eop    = out_r.eop;
    o_tx.end_dw = LINK_END_W'(out_r.end_dw);
    o_tx.len_dw = out_r.len_dw;
    o_tx.data   = LINK_W'(out_r.data);
  end

  assign o_tx_valid = out_valid_r;
  assign o_tx_peer  = out_r.peer;

`ifndef SYNTHESIS
  // ASSERTIONS
  logic tx_in_tlp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tx_in_tlp_r <= 1'b0;
    end else if (o_tx_valid && i_tx_ready) begin
      tx_in_tlp_r <= !o_tx.eop;
    end
  end

  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> out_fifo_ready);

  a_tx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid && !i_tx_ready && !i_flush |=> o_tx_valid && $stable(
      o_tx
  ));

  a_tx_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_in_tlp_r && !i_flush |-> o_tx_valid);

  a_tx_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid |-> (o_tx.sop != tx_in_tlp_r));

  a_job_lines_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    advance && last_beat |-> lines_left_r == '0 || read_line && lines_left_r == 1);

  a_job_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(job_count) <= JOBS);
`endif

endmodule
