// Posted write scan stage: TLP runs cut from the masked beats, beat buffer writes and fill.
module tdy_axi_out_wpack_scan
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    localparam int unsigned BANK_ADDR_W = $clog2(WPACK_BEATS / 2)
) (
    input logic i_clk,
    input logic i_rst_n,

    // MASKED BEATS
    input  logic                  i_beat_valid,
    output logic                  o_beat_ready,
    input  logic [LINE_BYTES-1:0] i_beat_strb,   // masked to the bytes of the beat
    input  logic [AXI_ADDR_W-1:6] i_beat_addr,   // line of the beat
    input  logic [    PORT_W-1:0] i_beat_port,
    input  logic [  B_SLOT_W-1:0] i_beat_slot,
    input  logic [           2:0] i_beat_mps,
    input  logic                  i_beat_wide,   // 64-byte beats, a TLP may run on
    input  logic                  i_beat_last,

    // BEAT BUFFER
    output logic [            1:0] o_bank_write,
    output logic [BANK_ADDR_W-1:0] o_write_row,
    input  logic [            1:0] i_free,        // beats freed this cycle

    // DESCRIPTORS
    output logic           o_desc_valid,
    output tdy_out_wdesc_t o_desc,
    input  logic           i_desc_pop
);

  localparam int unsigned DW_IDX_W = $clog2(LINE_DWORDS);
  localparam int unsigned PAGE_DW_W = PAGE_W - 2;
  localparam int unsigned PAGE_LINE_W = PAGE_W - 6;
  localparam int unsigned ADDR_HI_W = AXI_ADDR_W - PAGE_W;
  localparam logic [2:0] MAX_SPLIT = 3'd2;  // 512 bytes
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned BUF_DEPTH = WPACK_BEATS;
  localparam int unsigned BUF_PTR_W = $clog2(BUF_DEPTH);
  localparam int unsigned BUF_COUNT_W = $clog2(BUF_DEPTH + 1);

  // BEAT SCAN
  // Run rules per DW, as for a single beat, plus the link from DW 15 of the
  // previous beat into DW 0. A run that reaches DW 15 and may go on stays
  // open, and the next beat decides where it ends.
  logic                   open_valid_r;
  logic [  PAGE_DW_W-1:0] open_first_r;
  logic [            3:0] open_first_be_r;
  logic [            3:0] open_last_be_r;
  logic                   open_next;

  logic [            2:0] split_code;
  logic [            2:0] split_mask;  // beats of one split, minus one
  logic                   in_edge;
  logic                   in_next_edge;
  logic [LINE_DWORDS-1:0] in_used;
  logic [LINE_DWORDS-1:0] in_extend;
  logic [LINE_DWORDS-1:0] in_join;
  logic [LINE_DWORDS-1:0] in_link;
  logic [LINE_DWORDS-1:0] in_start;
  logic [LINE_DWORDS-1:0] in_end;
  logic                   in_chain_out;
  logic                   in_close_prev;
  logic                   in_open_out;
  logic [   DW_IDX_W-1:0] in_top_start;

  assign split_code   = (i_beat_mps > MAX_SPLIT) ? MAX_SPLIT : i_beat_mps;
  assign split_mask   = 3'((4'd2 << split_code) - 4'd1);
  assign in_edge      = (i_beat_addr[8:6] & split_mask) == 3'd0;
  assign in_next_edge = (i_beat_addr[8:6] & split_mask) == split_mask;

  always_comb begin
    for (int unsigned d = 0; d < LINE_DWORDS; d++) begin
      logic [3:0] be;
      be = i_beat_strb[4*d+:4];
      in_used[d] = (be != 4'b0000);
      in_extend[d] = be inside {4'b1111, 4'b1110, 4'b1100, 4'b1000};
      in_join[d] = be inside {4'b1111, 4'b0111, 4'b0011, 4'b0001};
    end

    in_link[0] = open_next && in_join[0] && !in_edge;
    for (int unsigned d = 1; d < LINE_DWORDS; d++) begin
      in_link[d] = in_extend[d-1] && in_join[d];
    end
    in_chain_out = in_extend[LINE_DWORDS-1] && i_beat_wide && !i_beat_last && !in_next_edge;

    for (int unsigned d = 0; d < LINE_DWORDS; d++) begin
      in_start[d] = in_used[d] && !in_link[d];
      if (d == LINE_DWORDS - 1) begin
        in_end[d] = in_used[d] && !in_chain_out;
      end else begin
        in_end[d] = in_used[d] && !in_link[d+1];
      end
    end

    in_close_prev = open_next && !in_link[0];
    in_open_out   = in_used[LINE_DWORDS-1] && !in_end[LINE_DWORDS-1];
    in_top_start  = '0;
    for (int unsigned d = 0; d < LINE_DWORDS; d++) begin
      if (in_start[d]) in_top_start = DW_IDX_W'(d);
    end
  end

  // SCAN REGISTER
  logic                   s_valid_r;
  logic [LINE_DWORDS-1:0] s_start_r;  // runs not yet cut
  logic [LINE_DWORDS-1:0] s_end_r;
  logic                   s_close_prev_r;  // the open run ended at DW 15 of the previous beat
  logic                   s_marker_r;  // last beat without a TLP
  logic                   s_open_out_r;
  logic                   s_open_new_r;
  logic [   DW_IDX_W-1:0] s_top_start_r;
  logic [ LINE_BYTES-1:0] s_strb_r;
  logic [PAGE_LINE_W-1:0] s_line_r;
  logic [  ADDR_HI_W-1:0] s_addr_hi_r;
  logic [     PORT_W-1:0] s_port_r;
  logic [   B_SLOT_W-1:0] s_slot_r;
  logic                   s_last_r;
  logic                   s_retire;
  logic                   s_load;
  logic                   buf_push;
  logic [BUF_COUNT_W-1:0] buf_count_r;

  assign open_next    = s_valid_r ? s_open_out_r : open_valid_r;
  assign o_beat_ready = (!s_valid_r || s_retire) && (32'(buf_count_r) < BUF_DEPTH);
  assign s_load       = i_beat_valid && o_beat_ready;
  assign buf_push     = s_load && (in_used != '0);

  // Cut events, one per cycle
  logic                   desc_push_ready;
  logic [   DW_IDX_W-1:0] end_pick;
  logic [   DW_IDX_W-1:0] start_pick;
  logic                   from_start;
  logic [LINE_DWORDS-1:0] ends_left;
  logic [LINE_DWORDS-1:0] starts_left;
  logic                   ev_tlp;
  logic                   ev_valid;
  logic                   ev_final;
  logic                   ev_go;

  always_comb begin
    end_pick = '0;
    for (int d = LINE_DWORDS - 1; d >= 0; d--) begin
      if (s_end_r[d]) end_pick = DW_IDX_W'(d);
    end
    start_pick = '0;
    for (int d = LINE_DWORDS - 1; d >= 0; d--) begin
      if (s_start_r[d]) start_pick = DW_IDX_W'(d);
    end
    from_start  = !s_close_prev_r && (s_start_r != '0) && (start_pick <= end_pick);

    ends_left   = s_end_r;
    starts_left = s_start_r;
    if (!s_close_prev_r) begin
      ends_left[end_pick] = 1'b0;
      if (from_start) starts_left[start_pick] = 1'b0;
    end

    ev_tlp   = s_valid_r && (s_close_prev_r || (s_end_r != '0));
    ev_valid = ev_tlp || (s_valid_r && s_marker_r);
    ev_final = s_close_prev_r ? (s_end_r == '0) : (ends_left == '0);
  end

  assign ev_go    = ev_valid && desc_push_ready;
  assign s_retire = s_valid_r && (!ev_valid || (ev_go && ev_final));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid_r    <= 1'b0;
      open_valid_r <= 1'b0;
    end else begin
      if (s_load) begin
        s_valid_r <= 1'b1;
      end else if (s_retire) begin
        s_valid_r <= 1'b0;
      end
      if (s_retire) begin
        open_valid_r <= s_open_out_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s_load) begin
      s_start_r      <= in_start;
      s_end_r        <= in_end;
      s_close_prev_r <= in_close_prev;
      s_marker_r     <= i_beat_last && !in_close_prev && (in_end == '0);
      s_open_out_r   <= in_open_out;
      s_open_new_r   <= in_open_out && (in_start != '0);
      s_top_start_r  <= in_top_start;
      s_strb_r       <= i_beat_strb;
      s_line_r       <= i_beat_addr[PAGE_W-1:6];
      s_addr_hi_r    <= i_beat_addr[AXI_ADDR_W-1:PAGE_W];
      s_port_r       <= i_beat_port;
      s_slot_r       <= i_beat_slot;
      s_last_r       <= i_beat_last;
    end else if (ev_go) begin
      s_close_prev_r <= 1'b0;
      if (!s_close_prev_r) begin
        s_end_r   <= ends_left;
        s_start_r <= starts_left;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s_retire) begin
      open_last_be_r <= s_strb_r[LINE_BYTES-4+:4];
      if (s_open_new_r) begin
        open_first_r    <= {s_line_r, s_top_start_r};
        open_first_be_r <= s_strb_r[4*s_top_start_r+:4];
      end
    end
  end

  // BEAT BUFFER WRITES
  // Even beats go to bank 0 and odd beats to bank 1, row wr_ptr / 2.
  logic [BUF_PTR_W-1:0] wr_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      buf_count_r <= '0;
    end else begin
      if (buf_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      buf_count_r <= buf_count_r + BUF_COUNT_W'(buf_push) - BUF_COUNT_W'(i_free);
    end
  end

  assign o_bank_write[0] = buf_push && !wr_ptr_r[0];
  assign o_bank_write[1] = buf_push && wr_ptr_r[0];
  assign o_write_row     = wr_ptr_r[BUF_PTR_W-1:1];

  // TLP DESCRIPTOR
  logic           [    PAGE_DW_W-1:0] cut_first;
  logic           [    PAGE_DW_W-1:0] cut_last;
  logic           [              3:0] cut_first_be;
  logic           [              3:0] cut_last_be;
  logic           [        LEN_W-1:0] cut_length;
  logic           [ WPACK_SPAN_W-1:0] cut_span;
  logic           [WPACK_LINES_W-1:0] cut_lines;
  logic                               cut_shared;  // the next TLP starts in the same beat
  tdy_out_wdesc_t                     cut_desc;

  always_comb begin
    if (s_close_prev_r) begin
      cut_first    = open_first_r;
      cut_first_be = open_first_be_r;
      cut_last     = {s_line_r - 1'b1, 4'hF};
      cut_last_be  = open_last_be_r;
      cut_shared   = 1'b0;
    end else begin
      cut_first    = from_start ? {s_line_r, start_pick} : open_first_r;
      cut_first_be = from_start ? s_strb_r[4*start_pick+:4] : open_first_be_r;
      cut_last     = {s_line_r, end_pick};
      cut_last_be  = s_strb_r[4*end_pick+:4];
      cut_shared   = (starts_left != '0);
    end
    if (cut_last == cut_first) begin
      cut_last_be = 4'b0000;
    end
    cut_length        = LEN_W'(cut_last - cut_first) + 1'b1;
    cut_span          = WPACK_SPAN_W'(cut_last[PAGE_DW_W-1:4] - cut_first[PAGE_DW_W-1:4]) + 1'b1;
    cut_lines         = WPACK_LINES_W'((cut_length + LEN_W'(15)) >> 4);

    cut_desc.marker   = !ev_tlp;
    cut_desc.bdone    = s_last_r && ev_final;
    cut_desc.port     = s_port_r;
    cut_desc.slot     = s_slot_r;
    cut_desc.addr_hi  = s_addr_hi_r;
    cut_desc.first    = cut_first;
    cut_desc.length   = cut_length;
    cut_desc.first_be = cut_first_be;
    cut_desc.last_be  = cut_last_be;
    cut_desc.span     = cut_span;
    cut_desc.shared   = cut_shared;
    cut_desc.lines    = cut_lines;
  end

  // Unused FIFO outputs are left open
  // verilator lint_off PINCONNECTEMPTY
  tdy_fifo #(
      .WIDTH($bits(tdy_out_wdesc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(ev_valid),
      .i_push_data (cut_desc),
      .o_push_ready(desc_push_ready),
      .o_pop_valid (o_desc_valid),
      .o_pop_data  (o_desc),
      .i_pop_ready (i_desc_pop),
      .o_count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

`ifndef SYNTHESIS
  // ASSERTIONS
  a_buf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buf_push |-> 32'(buf_count_r) < BUF_DEPTH);

  a_buf_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) BUF_COUNT_W'(i_free) <= buf_count_r);

  a_cut_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_go && ev_tlp |-> (32'(cut_length) <= 16 * WPACK_LINES) &&
      (32'(cut_first) + 32'(cut_length) <= 1024));

  a_cut_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_go && ev_tlp |-> (cut_span == WPACK_SPAN_W'(cut_lines)) ||
      (cut_span == WPACK_SPAN_W'(cut_lines) + 1'b1));

  a_cut_be :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_go && ev_tlp && (cut_length != LEN_W'(1)) |-> cut_first_be[3] && cut_last_be[0]);

  a_cut_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_go && ev_tlp && (cut_length == LEN_W'(1)) |-> (cut_last_be == 4'b0000) &&
      (cut_first_be != 4'b0000));

  a_start_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_retire |-> (((ev_go ? starts_left : s_start_r) &
      ~(LINE_DWORDS'(s_open_new_r) << s_top_start_r)) == '0));
`endif

endmodule
