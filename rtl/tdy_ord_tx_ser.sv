// Serialiser of granted TLPs into 256-bit transmit beats, header first.
module tdy_ord_tx_ser
  import tdy_pkg::*;
  import tdy_ord_tx_pkg::*;
#(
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

  localparam int unsigned CHUNK_W = MAC_W;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_BEATS + 1);
  localparam logic [OUT_COUNT_W-1:0] OUT_LIMIT = OUT_COUNT_W'(OUT_BEATS);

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
      odd_r        <= !odd_r;
      if (read_line) begin
        lines_left_r <= lines_left_r - 1'b1;
        rd_ptr_r     <= rd_ptr_r + 1'b1;
      end
    end
  end

  assign o_p_rd_en = read_line && (job_r.source == Q_P);
  assign o_cpl_rd_en = read_line && (job_r.source == Q_CPL);
  assign o_rd_addr = rd_ptr_r;

  // Lines are handed back once the last read is issued, so a new line can
  // be written there from the next cycle, after the read has been taken.
  assign o_p_release = advance && last_beat && (job_r.source == Q_P);
  assign o_cpl_release = advance && last_beat && (job_r.source == Q_CPL);
  assign o_release_ptr = job_r.entry.stop;

  // BEAT STAGE
  logic s1_first_r;
  logic s1_last_r;
  logic s1_odd_r;
  logic s1_read_r;
  logic s1_cpl_r;
  logic s1_np_r;
  logic s1_4dw_r;
  logic s1_peer_r;
  logic [MAC_END_W-1:0] s1_end_dw_r;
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
      s1_odd_r      <= odd_r;
      s1_read_r     <= read_line;
      s1_cpl_r      <= (job_r.source == Q_CPL);
      s1_np_r       <= (job_r.source == Q_NP);
      s1_4dw_r      <= job_r.entry.hdr_4dw;
      s1_peer_r     <= job_r.entry.peer;
      s1_end_dw_r   <= MAC_END_W'(job_r.entry.total_dw - 1'b1);
      s1_total_dw_r <= job_r.entry.total_dw;
      s1_hdr_r      <= job_r.entry.hdr;
      s1_first_dw_r <= job_r.entry.first_dw;
    end
  end

  // Payload DWs follow the header, so every beat after the first joins the
  // top three or four DWs of one chunk to the bottom of the next.
  logic [LINE_W-1:128] line_r;  // the low four DWs are never carried over
  logic [LINE_W-1:0] rd_data;
  logic [159:0] cur_low;  // first five DWs of the newer chunk
  logic [127:0] prev_high;  // last four DWs of the older chunk
  logic [127:0] hdr_dws;
  logic [127:0] tail_4dw;
  logic [95:0] tail_3dw;
  logic [MAC_W-1:0] beat_data;
  logic [MAC_W-1:0] beat_mask;
  tdy_tx_beat_t beat;

  assign rd_data = s1_cpl_r ? i_cpl_rd_data : i_p_rd_data;

  always_ff @(posedge i_clk) begin
    if (s1_valid_r && s1_read_r) begin
      line_r <= rd_data[LINE_W-1:128];
    end
  end

  always_comb begin
    hdr_dws = {
      tdy_dw_swap(s1_hdr_r.dw3),
      tdy_dw_swap(s1_hdr_r.dw2),
      tdy_dw_swap(s1_hdr_r.dw1),
      tdy_dw_swap(s1_hdr_r.dw0)
    };

    if (s1_odd_r) begin
      cur_low   = line_r[CHUNK_W+:160];
      prev_high = line_r[CHUNK_W-128+:128];
    end else begin
      cur_low   = s1_np_r ? 160'(s1_first_dw_r) : rd_data[159:0];
      prev_high = line_r[LINE_W-128+:128];
    end

    tail_4dw = s1_first_r ? hdr_dws : prev_high;
    tail_3dw = s1_first_r ? hdr_dws[95:0] : prev_high[127:32];

    if (s1_4dw_r) begin
      beat_data = {cur_low[127:0], tail_4dw};
    end else begin
      beat_data = {cur_low, tail_3dw};
    end

    for (int dw = 0; dw < MAC_DWORDS; dw++) begin
      beat_mask[dw*32+:32] = (!s1_last_r || dw <= int'(s1_end_dw_r)) ? '1 : '0;
    end

    beat = '0;
    beat.sop = s1_first_r;
    beat.eop = s1_last_r;
    beat.end_dw = s1_last_r ? s1_end_dw_r : '1;
    beat.len_dw = s1_first_r ? s1_total_dw_r : '0;
    beat.data = beat_data & beat_mask;
  end

  // OUTPUT FIFO AND REGISTER
  logic out_fifo_valid;
  tdy_tx_beat_t out_fifo_beat;
  logic out_fifo_peer;
  logic out_fifo_ready;
  logic out_load;
  logic out_valid_r;
  tdy_tx_beat_t out_r;
  logic out_peer_r;

  assign out_load = !out_valid_r || i_tx_ready;

  tdy_fifo #(
      .WIDTH($bits(tdy_tx_beat_t) + 1),
      .DEPTH(OUT_BEATS)
  ) u_beats (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(s1_valid_r),
      .i_push_data ({s1_peer_r, beat}),
      .o_push_ready(out_fifo_ready),
      .o_pop_valid (out_fifo_valid),
      .o_pop_data  ({out_fifo_peer, out_fifo_beat}),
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
      out_r      <= out_fifo_beat;
      out_peer_r <= out_fifo_peer;
    end
  end

  assign o_tx_valid = out_valid_r;
  assign o_tx = out_r;
  assign o_tx_peer = out_peer_r;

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
