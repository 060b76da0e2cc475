// Passed marks of the NP and CPL heads of the receive buffer.
module tdy_rxq_mark
  import tdy_pkg::*;
#(
    parameter int unsigned NP_DEPTH  = 15,   // NP TLPs from commit to first line out
    parameter int unsigned CPL_DEPTH = 136,
    parameter int unsigned STAMP_W   = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,

    // EVENTS OF THE NP (1) AND CPL (2) REGIONS
    input logic [NUM_FC_TYPES-1:1] i_push,         // TLP committed
    input logic [NUM_FC_TYPES-1:1] i_read_start,   // TLP starts to be read
    input logic [NUM_FC_TYPES-1:1] i_first_leave,  // first line leaves the head queue
    input logic [     STAMP_W-1:0] i_stamp,        // posted TLPs committed

    // POINTERS FROM tdy_ord_rx
    input logic [STAMP_W-1:0] i_retire_seq,
    input logic [STAMP_W-1:0] i_issue_seq,

    output logic [NUM_FC_TYPES-1:1] o_retired,  // every earlier posted TLP retired
    output logic [NUM_FC_TYPES-1:1] o_issued,   // every earlier posted TLP issued

    // verilator lint_off UNUSEDSIGNAL
    // For the assertions only
    input logic                                 i_p_store,     // posted TLP committed
    input logic                                 i_p_start,     // posted TLP starts to be read
    input logic [NUM_FC_TYPES-1:1]              i_head_first,  // first line at a head
    input logic [NUM_FC_TYPES-1:1][STAMP_W-1:0] i_head_stamp
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned NUM_REGIONS = NUM_FC_TYPES;
  localparam int unsigned RING_DEPTH[NUM_REGIONS] = '{1, NP_DEPTH, CPL_DEPTH};

  // Every NP and CPL TLP keeps its stamp in a ring from its commit until its
  // first line leaves the head queue. Stamps in a ring never decrease, so the
  // TLPs that the retirement or the issue pointer has passed form a prefix,
  // counted from the ring head. Only the first stamp after the prefix is
  // compared, one step a cycle, and it is never more than the posted TLPs in
  // flight away from the pointer, so the count stays exact however many
  // posted TLPs pass a waiting head.
  function automatic logic reached(input logic [STAMP_W-1:0] a, input logic [STAMP_W-1:0] b);
    logic [STAMP_W-1:0] diff;
    diff = a - b;
    return !diff[STAMP_W-1];
  endfunction

  for (genvar r = 1; r < NUM_REGIONS; r++) begin : g_ring
    localparam int unsigned DEPTH = RING_DEPTH[r];
    localparam int unsigned PTR_W = $clog2(DEPTH);
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic [STAMP_W-1:0] stamp_r[DEPTH];
    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] start_ptr_r;  // next TLP the read side starts
    logic [PTR_W-1:0] head_ptr_r;
    logic [COUNT_W-1:0] count_r;
    logic [COUNT_W-1:0] started_r;  // started, first line not yet left
    logic [COUNT_W-1:0] retired_r;  // passed by the retirement pointer
    logic [COUNT_W-1:0] issued_r;  // passed by the issue pointer
    logic push;
    logic read_start;
    logic leave_now;
    logic [PTR_W-1:0] retired_idx;
    logic [PTR_W-1:0] issued_idx;
    logic retired_step;
    logic issued_step;
    logic [COUNT_W-1:0] count_nxt;
    logic [COUNT_W-1:0] started_nxt;
    logic [COUNT_W-1:0] retired_nxt;
    logic [COUNT_W-1:0] issued_nxt;

    function automatic logic [PTR_W-1:0] ring_next(input logic [PTR_W-1:0] ptr);
      return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
    endfunction

    function automatic logic [PTR_W-1:0] ring_index(input logic [PTR_W-1:0] head,
                                                    input logic [COUNT_W-1:0] offset);
      logic [COUNT_W:0] sum;
      sum = (COUNT_W + 1)'(head) + (COUNT_W + 1)'(offset);
      return (sum >= (COUNT_W + 1)'(DEPTH)) ? PTR_W'(sum - (COUNT_W + 1)'(DEPTH)) : PTR_W'(sum);
    endfunction

    // Count after the head leaves, never below zero
    function automatic logic [COUNT_W-1:0] after_leave(input logic [COUNT_W-1:0] passed,
                                                       input logic step, input logic head_go);
      logic [COUNT_W-1:0] sum;
      sum = passed + COUNT_W'(step);
      return (head_go && sum != '0) ? sum - COUNT_W'(1) : sum;
    endfunction

    assign push = i_push[r];
    assign read_start = i_read_start[r];
    assign leave_now = i_first_leave[r];

    assign retired_idx = ring_index(head_ptr_r, retired_r);
    assign issued_idx = ring_index(head_ptr_r, issued_r);
    assign retired_step = (retired_r != count_r) && reached(i_retire_seq, stamp_r[retired_idx]);
    assign issued_step = (issued_r != count_r) && reached(i_issue_seq, stamp_r[issued_idx]);

    assign count_nxt = count_r + COUNT_W'(push) - COUNT_W'(leave_now);
    assign started_nxt = started_r + COUNT_W'(read_start) - COUNT_W'(leave_now);
    assign retired_nxt = after_leave(retired_r, retired_step, leave_now);
    assign issued_nxt = after_leave(issued_r, issued_step, leave_now);

    // Stamps of TLPs erased at link loss go with them
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        start_ptr_r <= '0;
        head_ptr_r <= '0;
        count_r <= '0;
        started_r <= '0;
        retired_r <= '0;
        issued_r <= '0;
      end else begin
        if (leave_now) begin
          head_ptr_r <= ring_next(head_ptr_r);
        end
        if (read_start) begin
          start_ptr_r <= ring_next(start_ptr_r);
        end
        started_r <= started_nxt;
        if (!i_dl_up) begin
          wr_ptr_r  <= read_start ? ring_next(start_ptr_r) : start_ptr_r;
          count_r   <= started_nxt;
          retired_r <= (retired_nxt > started_nxt) ? started_nxt : retired_nxt;
          issued_r  <= (issued_nxt > started_nxt) ? started_nxt : issued_nxt;
        end else begin
          if (push) begin
            wr_ptr_r <= ring_next(wr_ptr_r);
          end
          count_r   <= count_nxt;
          retired_r <= retired_nxt;
          issued_r  <= issued_nxt;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (push) begin
        stamp_r[wr_ptr_r] <= i_stamp;
      end
    end

    assign o_retired[r] = (retired_r != '0);
    assign o_issued[r]  = (issued_r != '0);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Posted counts that never wrap
  longint p_total_r;
  longint p_popped_total_r;
  longint retire_total_r;
  longint issue_total_r;
  logic [STAMP_W-1:0] retire_prev_r;
  logic [STAMP_W-1:0] issue_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_total_r <= 0;
      p_popped_total_r <= 0;
      retire_total_r <= 0;
      issue_total_r <= 0;
      retire_prev_r <= '0;
      issue_prev_r <= '0;
    end else begin
      if (!i_dl_up) begin
        p_total_r <= p_popped_total_r;
      end else if (i_p_store) begin
        p_total_r <= p_total_r + 1;
      end
      p_popped_total_r <= p_popped_total_r + longint'(i_p_start);
      retire_total_r <= retire_total_r + longint'(STAMP_W'(i_retire_seq - retire_prev_r));
      issue_total_r <= issue_total_r + longint'(STAMP_W'(i_issue_seq - issue_prev_r));
      retire_prev_r <= i_retire_seq;
      issue_prev_r <= i_issue_seq;
    end
  end

  a_p_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) STAMP_W'(p_total_r) == i_stamp);

  a_pointer_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    STAMP_W'(i_retire_seq - retire_prev_r) <= STAMP_W'(1)
    && STAMP_W'(i_issue_seq - issue_prev_r) <= STAMP_W'(1));

  a_retire_behind_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_total_r <= issue_total_r);

  for (genvar r = 1; r < NUM_REGIONS; r++) begin : g_ring_check
    localparam int unsigned DEPTH = RING_DEPTH[r];
    localparam longint HALF = longint'(1) << (STAMP_W - 1);
    longint total_r[DEPTH];
    longint head_total;
    longint retired_total;
    longint issued_total;

    always_ff @(posedge i_clk) begin
      if (g_ring[r].push) begin
        total_r[g_ring[r].wr_ptr_r] <= p_total_r;
      end
    end

    assign head_total = total_r[g_ring[r].head_ptr_r];
    assign retired_total = total_r[g_ring[r].retired_idx];
    assign issued_total = total_r[g_ring[r].issued_idx];

    a_ring_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_ring[r].started_r <= g_ring[r].count_r && g_ring[r].retired_r <= g_ring[r].count_r && g_ring[r].issued_r <= g_ring[r].count_r);

    a_ring_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_ring[r].push |-> 32'(g_ring[r].count_r) < DEPTH);

    a_ring_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_head_first[r] |-> g_ring[r].count_r != '0
                          && g_ring[r].stamp_r[g_ring[r].head_ptr_r] == i_head_stamp[r]);

    // The compared stamp is within half the stamp range of the pointer
    a_retired_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_ring[r].retired_r != g_ring[r].count_r
      |-> retired_total > retire_total_r - HALF && retired_total <= retire_total_r + HALF);

    a_issued_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_ring[r].issued_r != g_ring[r].count_r
      |-> issued_total > issue_total_r - HALF && issued_total <= issue_total_r + HALF);

    // A mark is set only for a TLP the pointer has passed
    a_retired_sound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_ring[r].retired_r != '0 |-> head_total <= retire_total_r);

    a_issued_sound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_ring[r].issued_r != '0 |-> head_total <= issue_total_r);

    // and at most a ring depth of posted TLPs after it passed
    a_retired_prompt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_ring[r].count_r != '0 && retire_total_r > head_total + longint'(DEPTH)
      |-> g_ring[r].retired_r != '0);

    a_issued_prompt :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      g_ring[r].count_r != '0 && issue_total_r > head_total + longint'(DEPTH)
      |-> g_ring[r].issued_r != '0);
  end
`endif

endmodule
