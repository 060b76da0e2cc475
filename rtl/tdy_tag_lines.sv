// Completion-buffer line allocator of the tag table: busy lines and the registered range pick.
module tdy_tag_lines
  import tdy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_head_valid,
    input logic [6:0] i_head_lines,
    input logic [6:0] i_next_lines,  // request that becomes the head when the head leaves
    input logic       i_take,        // the head leaves this cycle
    input logic       i_alloc,       // the head takes its lines this cycle

    output logic       o_lines_ok,  // the head's lines are free at o_line_base
    output logic [5:0] o_line_base,

    input logic       i_free_valid,
    input logic [5:0] i_free_base,
    input logic [3:0] i_free_count
);

  localparam int unsigned LINES = 64;  // completion buffer
  localparam int unsigned LINE_IDX_W = 6;
  localparam int unsigned LINE_CNT_W = 7;
  localparam int unsigned RUN_LEVELS = LINE_IDX_W + 1;  // free runs of 1 to 64 lines
  localparam int unsigned NEXT_LINES_MAX = 8;  // largest request picked ahead for the next head
  localparam int unsigned NEXT_LEVELS = 4;  // free runs of 1 to 8 lines
  localparam int unsigned GROUP_LINES = 8;  // lowest-bit search groups
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned GROUPS = LINES / GROUP_LINES;

  function automatic logic [LINES-1:0] range_mask(input logic [LINE_IDX_W-1:0] base,
                                                  input logic [LINE_CNT_W-1:0] count);
    logic [LINES-1:0] ones;
    for (int i = 0; i < LINES; i++) begin
      ones[i] = LINE_CNT_W'(i) < count;
    end
    return (ones << base) | (ones >> (LINES - 32'(base)));
  endfunction

  // Bit i of the result is line (start + i) modulo 64
  function automatic logic [LINES-1:0] rotate_down(input logic [LINES-1:0] lines,
                                                   input logic [LINE_IDX_W-1:0] start);
    return (lines >> start) | (lines << (LINES - 32'(start)));
  endfunction

  function automatic logic [LINES-1:0] run_step(input logic [LINES-1:0] run,
                                                input logic [LINE_IDX_W-1:0] length);
    return run & rotate_down(run, length);
  endfunction

  // Lowest set bit, in groups of eight so that the priority chains stay short
  function automatic logic [LINE_IDX_W:0] first_set(input logic [LINES-1:0] vec);
    logic [GROUPS-1:0] group_any;
    logic [GROUP_W-1:0] group_low   [GROUPS];
    logic [GROUP_W-1:0] group_first;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |vec[g*GROUP_LINES+:GROUP_LINES];
      group_low[g] = '0;
      for (int i = GROUP_LINES - 1; i >= 0; i--) begin
        if (vec[g*GROUP_LINES+i]) begin
          group_low[g] = GROUP_W'(i);
        end
      end
    end
    group_first = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group_first = GROUP_W'(g);
      end
    end
    return {|group_any, group_first, group_low[group_first]};
  endfunction

  // BUSY LINES
  logic [     LINES-1:0] busy_r;
  logic [LINE_IDX_W-1:0] start_r;  // search start, just past the last range taken
  logic                  pick_ok_r;
  logic [LINE_IDX_W-1:0] pick_base_r;
  logic [     LINES-1:0] alloc_mask;
  logic [     LINES-1:0] free_mask;

  assign alloc_mask = range_mask(pick_base_r, i_head_lines);
  assign free_mask  = range_mask(i_free_base, LINE_CNT_W'(i_free_count));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      start_r <= '0;
    end else begin
      busy_r <= (busy_r & ~(i_free_valid ? free_mask : '0)) | (i_alloc ? alloc_mask : '0);
      if (i_alloc) begin
        start_r <= pick_base_r + LINE_IDX_W'(i_head_lines);
      end
    end
  end

  // PICK FOR A HEAD THAT STAYS
  // Any count from 0 to 64. Two runs of the largest power of two not above
  // the count, one at the start and one ending at the last line, cover
  // exactly the range.
  logic [     LINES-1:0] stay_free;
  logic [     LINES-1:0] stay_run                                          [RUN_LEVELS];
  logic [           2:0] stay_level;
  logic [LINE_IDX_W-1:0] stay_rest;  // count past the largest power of two
  logic [     LINES-1:0] stay_fit;
  logic [  LINE_IDX_W:0] stay_first;
  logic                  stay_ok;
  logic [LINE_IDX_W-1:0] stay_base;

  always_comb begin
    stay_free   = rotate_down(~busy_r, start_r);
    stay_run[0] = stay_free;
    for (int k = 1; k < RUN_LEVELS; k++) begin
      stay_run[k] = run_step(stay_run[k-1], LINE_IDX_W'(1 << (k - 1)));
    end

    stay_level = '0;
    for (int k = 1; k < RUN_LEVELS; k++) begin
      if (i_head_lines[k]) begin
        stay_level = 3'(k);
      end
    end
    stay_rest = LINE_IDX_W'(i_head_lines) & ~(LINE_IDX_W'(1) << stay_level);
    stay_fit  = stay_run[stay_level] & rotate_down(stay_run[stay_level], stay_rest);
  end

  assign stay_first = first_set(stay_fit);
  assign stay_ok    = (i_head_lines == '0) || stay_first[LINE_IDX_W];
  assign stay_base  = start_r + stay_first[LINE_IDX_W-1:0];

  // PICK FOR THE NEXT HEAD
  // Made from the lines the head would take in this cycle, for every count up
  // to NEXT_LINES_MAX, so that the late count of a request arriving on i_np
  // only selects a result. A larger request waits one cycle for the pick above.
  logic                  head_can_take;
  logic [LINE_IDX_W-1:0] next_start;
  logic [     LINES-1:0] next_free;
  logic [     LINES-1:0] next_run       [     NEXT_LEVELS];
  logic [     LINES-1:0] next_fit       [NEXT_LINES_MAX+1];
  logic                  next_ok        [NEXT_LINES_MAX+1];
  logic [LINE_IDX_W-1:0] next_base      [NEXT_LINES_MAX+1];
  logic                  next_pick_ok;
  logic [LINE_IDX_W-1:0] next_pick_base;

  assign head_can_take = i_head_valid && pick_ok_r;
  assign next_start = head_can_take ? pick_base_r + LINE_IDX_W'(i_head_lines) : start_r;

  always_comb begin
    next_free   = rotate_down(~(busy_r | (head_can_take ? alloc_mask : '0)), next_start);
    next_run[0] = next_free;
    for (int k = 1; k < NEXT_LEVELS; k++) begin
      next_run[k] = run_step(next_run[k-1], LINE_IDX_W'(1 << (k - 1)));
    end

    next_fit[0] = '1;
    for (int n = 1; n <= NEXT_LINES_MAX; n++) begin
      int level;
      level = (n >= 8) ? 3 : (n >= 4) ? 2 : (n >= 2) ? 1 : 0;
      next_fit[n] = run_step(next_run[level], LINE_IDX_W'(n - (1 << level)));
    end

    for (int n = 0; n <= NEXT_LINES_MAX; n++) begin
      logic [LINE_IDX_W:0] first;
      first = first_set(next_fit[n]);
      next_ok[n] = first[LINE_IDX_W];
      next_base[n] = next_start + first[LINE_IDX_W-1:0];
    end

    next_pick_ok   = 1'b0;
    next_pick_base = next_start;
    for (int n = 0; n <= NEXT_LINES_MAX; n++) begin
      if (i_next_lines == LINE_CNT_W'(n)) begin
        next_pick_ok   = next_ok[n];
        next_pick_base = next_base[n];
      end
    end
  end

  // PICK REGISTER
  logic head_moves;

  assign head_moves = !i_head_valid || i_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_ok_r <= 1'b0;
    end else begin
      pick_ok_r <= head_moves ? next_pick_ok : stay_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_base_r <= head_moves ? next_pick_base : stay_base;
  end

  assign o_lines_ok  = pick_ok_r;
  assign o_line_base = pick_base_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  // A free range of the head's count anywhere in the buffer, found by a plain
  // search for the check below
  logic room;
  logic room_r;

  always_ff @(posedge i_clk) begin
    room_r <= room;
  end

  always_comb begin
    room = 1'b0;
    for (int b = 0; b < LINES; b++) begin
      if ((busy_r & range_mask(LINE_IDX_W'(b), i_head_lines)) == '0) begin
        room = 1'b1;
      end
    end
  end

  a_head_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_head_valid |-> i_head_lines <= LINE_CNT_W'(LINES));

  a_alloc_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> i_head_valid && pick_ok_r);

  // The pick held for the head is always of free lines, frees only add to it
  a_pick_free_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_head_valid && pick_ok_r |-> (busy_r & alloc_mask) == '0);

  a_free_busy_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> (busy_r & free_mask) == free_mask);

  // A head that waits gets lines one cycle after a free range of its count
  // exists, wherever the busy lines are
  a_pick_when_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_head_valid && !i_take |=> pick_ok_r == room_r);
`endif

endmodule
