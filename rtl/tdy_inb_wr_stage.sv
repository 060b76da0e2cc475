// Staging of inbound writes: lane rotation, strobes and a line ring of whole bursts for AW.
module tdy_inb_wr_stage
  import tdy_pkg::*;
#(
    parameter int unsigned STAGE_LINES = 16,
    localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_LINES),
    localparam int unsigned STAGE_W = LINE_W + AXI_STRB_W,
    localparam int unsigned BURST_LINE_W = 3,  // up to 8 lines of 64 bytes
    localparam int unsigned PAGE_LINE_W = 6,  // 64-byte lines in 4 KB
    localparam int unsigned LINES_W = PAGE_LINE_W + 1,
    localparam int unsigned FREE_W = BURST_LINE_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // INPUT LINES
    input  logic                   i_load,         // line taken from o_host_wr
    input  logic                   i_sop,
    input  logic                   i_eop,
    input  logic [     LINE_W-1:0] i_data,
    input  logic                   i_q_neg,        // first output line ends in the first input line
    input  logic [            5:0] i_shift,        // byte shift from input to output lanes
    input  logic [            3:0] i_first_dw,
    input  logic [            3:0] i_last_dw,
    input  logic [            3:0] i_fbe,
    input  logic [            3:0] i_lbe,
    input  logic [    LINES_W-1:0] i_lines,        // output lines of the TLP
    input  logic [PAGE_LINE_W-1:0] i_first_line,   // line of the first byte in its page
    input  logic [            3:0] i_first_burst,  // lines of the first burst
    input  logic [            3:0] i_lpb,          // lines per burst
    output logic                   o_ready,        // a line can be taken in this cycle

    // STAGING BUFFER WRITE
    output logic                    o_we,
    output logic [STAGE_ADDR_W-1:0] o_waddr,
    output logic [     STAGE_W-1:0] o_wdata,
    input  logic [      FREE_W-1:0] i_free_lines, // lines read towards W or dropped

    // STAGED BURSTS IN ORDER
    output logic                    o_burst_valid,
    output logic [STAGE_ADDR_W-1:0] o_burst_start,
    output logic [BURST_LINE_W-1:0] o_burst_len,    // lines minus one
    output logic [ PAGE_LINE_W-1:0] o_burst_line,   // page line of the first line
    output logic                    o_burst_first,  // first burst of its TLP
    output logic                    o_burst_last,   // last burst of its TLP
    input  logic                    i_burst_pop,

    output logic o_empty,  // nothing staged or on its way
    output logic o_idle    // and every line read or dropped
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned USED_W = STAGE_ADDR_W + 1;

  // Output line with the TLP figures the writer needs at its first line
  typedef struct packed {
    logic                   first;
    logic [LINES_W-1:0]     lines;
    logic [PAGE_LINE_W-1:0] first_line;
    logic [3:0]             first_burst;
    logic [3:0]             lpb;
    logic [AXI_STRB_W-1:0]  strb;
    logic [LINE_W-1:0]      data;
  } out_line_t;

  // ROTATE
  // Output line k takes bytes d to d + 63 of {input line, previous input
  // line}. An output line that starts in the last input line of its TLP is
  // cut from that line alone and leaves in the same cycle as the line before
  // it, so the stage takes one input line per cycle.
  logic                     s2_valid_r;
  logic [       LINE_W-1:0] cur_r;
  logic [       LINE_W-1:0] prev_r;
  logic                     s2_sop_r;
  logic                     s2_eop_r;
  logic                     q_neg_r;
  logic [              5:0] shift_r;
  logic [              3:0] first_dw_r;
  logic [              3:0] last_dw_r;
  logic [              3:0] fbe_r;
  logic [              3:0] lbe_r;
  logic                     first_out_r;
  logic [      LINES_W-1:0] lines_left_r;
  logic [      LINES_W-1:0] tlp_lines_r;
  logic [  PAGE_LINE_W-1:0] tlp_first_line_r;
  logic [              3:0] tlp_first_burst_r;
  logic [              3:0] tlp_lpb_r;

  logic                     emit_a;
  logic                     emit_b;
  logic [      LINES_W-1:0] after_a;
  logic [              1:0] emits;
  logic                     s2_go;
  logic [     2*LINE_W-1:0] pair;
  logic [       LINE_W-1:0] rotated_a;
  logic [       LINE_W-1:0] rotated_b;
  logic [   AXI_STRB_W-1:0] strobes_a;
  logic [   AXI_STRB_W-1:0] strobes_b;
  logic [QUEUE_COUNT_W-1:0] queue_count;

  assign emit_a = s2_valid_r && (q_neg_r || !s2_sop_r) && (lines_left_r != '0);
  assign after_a = lines_left_r - LINES_W'(emit_a);
  assign emit_b = s2_valid_r && s2_eop_r && (after_a != '0);
  assign emits = 2'(emit_a) + 2'(emit_b);
  assign s2_go = s2_valid_r && (QUEUE_COUNT_W'(queue_count) + QUEUE_COUNT_W'(emits)
      <= QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign o_ready = !s2_valid_r || s2_go;

  assign pair = {cur_r, prev_r};
  assign rotated_a = LINE_W'(pair >> {shift_r, 3'b000});
  assign rotated_b = cur_r >> {shift_r, 3'b000};

  function automatic logic [AXI_STRB_W-1:0] line_strobes(
      input logic first, input logic last, input logic [3:0] first_dw, input logic [3:0] last_dw,
      input logic [3:0] fbe, input logic [3:0] lbe);
    logic [AXI_STRB_W-1:0] strb;
    for (int dw = 0; dw < LINE_DWORDS; dw++) begin
      if (first && 4'(dw) < first_dw) begin
        strb[dw*4+:4] = 4'b0000;
      end else if (last && 4'(dw) > last_dw) begin
        strb[dw*4+:4] = 4'b0000;
      end else if (first && 4'(dw) == first_dw) begin
        strb[dw*4+:4] = fbe;
      end else if (last && 4'(dw) == last_dw) begin
        strb[dw*4+:4] = lbe;
      end else begin
        strb[dw*4+:4] = 4'b1111;
      end
    end
    return strb;
  endfunction

  assign strobes_a = line_strobes(
      first_out_r, lines_left_r == LINES_W'(1), first_dw_r, last_dw_r, fbe_r, lbe_r
  );
  assign strobes_b = line_strobes(
      first_out_r && !emit_a, 1'b1, first_dw_r, last_dw_r, fbe_r, lbe_r
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (o_ready) begin
      s2_valid_r <= i_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_ready && i_load) begin
      prev_r   <= cur_r;
      cur_r    <= i_data;
      s2_sop_r <= i_sop;
      s2_eop_r <= i_eop;
    end
    if (o_ready && i_load && i_sop) begin
      q_neg_r <= i_q_neg;
      shift_r <= i_shift;
      first_dw_r <= i_first_dw;
      last_dw_r <= i_last_dw;
      fbe_r <= i_fbe;
      lbe_r <= i_lbe;
      first_out_r <= 1'b1;
      lines_left_r <= i_lines;
      tlp_lines_r <= i_lines;
      tlp_first_line_r <= i_first_line;
      tlp_first_burst_r <= i_first_burst;
      tlp_lpb_r <= i_lpb;
    end else if (s2_go) begin
      first_out_r  <= first_out_r && (emits == '0);
      lines_left_r <= lines_left_r - LINES_W'(emits);
    end
  end

  // LINE QUEUE
  // Takes up to two lines a cycle from the rotate stage and gives one a
  // cycle to the ring.
  out_line_t line_a;
  out_line_t line_b;
  out_line_t head;
  logic      head_valid;
  logic      write_go;

  always_comb begin
    line_a = '{
        first: first_out_r,
        lines: tlp_lines_r,
        first_line: tlp_first_line_r,
        first_burst: tlp_first_burst_r,
        lpb: tlp_lpb_r,
        strb: strobes_a,
        data: rotated_a
    };
    line_b = line_a;
    line_b.first = first_out_r && !emit_a;
    line_b.strb = strobes_b;
    line_b.data = rotated_b;
  end

  tdy_fifo_pair #(
      .WIDTH($bits(out_line_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_first (s2_go && emit_a),
      .i_first_data (line_a),
      .i_push_second(s2_go && emit_b),
      .i_second_data(line_b),
      .o_pop_valid  (head_valid),
      .o_pop_data   (head),
      .i_pop_ready  (write_go),
      .o_count      (queue_count)
  );

  // RING WRITER
  // Lines are written in ring order and freed in the same order as they are
  // read towards W or dropped, so the free count alone gives the room.
  logic [STAGE_ADDR_W-1:0] wr_ptr_r;
  logic [      USED_W-1:0] used_r;
  logic [     LINES_W-1:0] lines_left_w_r;
  logic [             3:0] burst_left_r;
  logic [BURST_LINE_W-1:0] burst_line_r;
  logic [ PAGE_LINE_W-1:0] page_line_r;
  logic [ PAGE_LINE_W-1:0] burst_page_r;
  logic [STAGE_ADDR_W-1:0] burst_start_r;
  logic                    burst_first_r;
  logic [             3:0] lpb_r;

  logic [     LINES_W-1:0] w_lines_left;
  logic [             3:0] w_burst_left;
  logic [BURST_LINE_W-1:0] w_burst_line;
  logic [ PAGE_LINE_W-1:0] w_page_line;
  logic [ PAGE_LINE_W-1:0] w_burst_page;
  logic [STAGE_ADDR_W-1:0] w_burst_start;
  logic                    w_burst_first;
  logic [             3:0] w_lpb;
  logic [     LINES_W-1:0] w_lines_after;
  logic [             3:0] w_next_burst;
  logic                    w_burst_end;
  logic                    ring_room;
  logic                    burst_push_ready;

  // A TLP's figures come with its first line, the rest from the registers
  assign w_lines_left = head.first ? head.lines : lines_left_w_r;
  assign w_burst_left = head.first ? head.first_burst : burst_left_r;
  assign w_burst_line = head.first ? '0 : burst_line_r;
  assign w_page_line = head.first ? head.first_line : page_line_r;
  assign w_burst_page = head.first ? head.first_line : burst_page_r;
  assign w_burst_start = head.first ? wr_ptr_r : burst_start_r;
  assign w_burst_first = head.first || burst_first_r;
  assign w_lpb = head.first ? head.lpb : lpb_r;

  assign w_lines_after = w_lines_left - LINES_W'(1);
  assign w_next_burst = (w_lines_after < LINES_W'(w_lpb)) ? 4'(w_lines_after) : w_lpb;
  assign w_burst_end = (w_burst_left == 4'd1);
  assign ring_room = used_r != USED_W'(STAGE_LINES);
  assign write_go = head_valid && ring_room && (!w_burst_end || burst_push_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      used_r <= '0;
      lines_left_w_r <= '0;
      burst_left_r <= '0;
      burst_line_r <= '0;
      burst_first_r <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_r + STAGE_ADDR_W'(write_go);
      used_r   <= used_r + USED_W'(write_go) - USED_W'(i_free_lines);
      if (write_go) begin
        lines_left_w_r <= w_lines_after;
        if (w_burst_end) begin
          burst_left_r  <= w_next_burst;
          burst_line_r  <= '0;
          burst_first_r <= 1'b0;
        end else begin
          burst_left_r  <= w_burst_left - 4'd1;
          burst_line_r  <= w_burst_line + BURST_LINE_W'(1);
          burst_first_r <= w_burst_first;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_go) begin
      page_line_r <= w_page_line + PAGE_LINE_W'(1);
      lpb_r <= w_lpb;
      if (w_burst_end) begin
        burst_page_r  <= w_page_line + PAGE_LINE_W'(1);
        burst_start_r <= wr_ptr_r + STAGE_ADDR_W'(1);
      end else begin
        burst_page_r  <= w_burst_page;
        burst_start_r <= w_burst_start;
      end
    end
  end

  assign o_we = write_go;
  assign o_waddr = wr_ptr_r;
  assign o_wdata = {head.strb, head.data};

  // STAGED BURSTS
  typedef struct packed {
    logic [STAGE_ADDR_W-1:0] start;
    logic [BURST_LINE_W-1:0] len;
    logic [PAGE_LINE_W-1:0]  line;
    logic                    first;
    logic                    last;
  } burst_t;

  burst_t burst_push;
  burst_t burst_head;

  assign burst_push = '{
          start: w_burst_start,
          len: w_burst_line,
          line: w_burst_page,
          first: w_burst_first,
          last: (w_lines_left == LINES_W'(1))
      };

  // verilator lint_off PINCONNECTEMPTY
  tdy_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(4)
  ) u_bursts (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(write_go && w_burst_end),
      .i_push_data (burst_push),
      .o_push_ready(burst_push_ready),
      .o_pop_valid (o_burst_valid),
      .o_pop_data  (burst_head),
      .i_pop_ready (i_burst_pop),
      .o_count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_burst_start = burst_head.start;
  assign o_burst_len = burst_head.len;
  assign o_burst_line = burst_head.line;
  assign o_burst_first = burst_head.first;
  assign o_burst_last = burst_head.last;

  assign o_empty = !s2_valid_r && !head_valid && !o_burst_valid;
  assign o_idle = o_empty && (used_r == '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ring_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) <= STAGE_LINES);

  a_free_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) USED_W'(i_free_lines) <= used_r);

  // A TLP ends with its last output line, and the cut line is the last one
  a_tlp_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_go && s2_eop_r |-> (lines_left_r == LINES_W'(emits)));

  a_burst_in_tlp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_go && w_burst_end |-> ({1'b0, w_burst_line} + 4'd1) <= w_lpb);

  a_first_line_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_go && head.first |-> (lines_left_w_r == '0));

  a_load_sop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && i_load && o_ready |-> i_sop == s2_eop_r);
`endif

endmodule
