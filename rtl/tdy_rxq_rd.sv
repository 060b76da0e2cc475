// Read side of the receive buffer: region arbiter, read pointers and the lines each TLP gives back.
module tdy_rxq_rd
  import tdy_pkg::*;
  import tdy_rxq_pkg::*;
#(
    parameter int unsigned LINES = 256,
    parameter int unsigned P_LINES = 111,
    parameter int unsigned NP_LINES = 12,
    parameter int unsigned STAMP_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,

    // DESCRIPTOR QUEUES
    input  logic           [RXQ_REGIONS-1:0]              i_dq_valid,
    input  tdy_rxq_entry_t [RXQ_REGIONS-1:0]              i_dq_entry,
    input  logic           [RXQ_REGIONS-1:0][STAMP_W-1:0] i_dq_stamp,
    output logic           [RXQ_REGIONS-1:0]              o_dq_pop,    // read of a TLP starts

    // HEAD QUEUE FILL
    input logic [RXQ_REGIONS-1:0][RXQ_HEAD_COUNT_W-1:0] i_head_count,

    // RAM READ PORT
    output logic                     o_ram_re,
    output logic [$clog2(LINES)-1:0] o_ram_raddr,

    // LINE IN FLIGHT, with the read data one cycle after the read
    output logic                         o_rd_valid,
    output logic           [        1:0] o_rd_region,
    output logic                         o_rd_sop,
    output logic                         o_rd_eop,
    output logic                         o_rd_old,     // TLP of a lost link
    output tdy_rxq_entry_t               o_rd_entry,
    output logic           [STAMP_W-1:0] o_rd_stamp,

    // LINES AND CREDITS GIVEN BACK
    output logic [RXQ_REGIONS-1:0] o_freed,  // a TLP left last cycle
    output logic [RXQ_LINES_W-1:0] o_freed_lines,
    output logic [RXQ_REGIONS-1:0] o_leave,  // and returns its credits
    output logic [RXQ_CREDIT_W-1:0] o_leave_credits,
    output logic [RXQ_REGIONS-1:0][RXQ_LINES_W-1:0] o_held_lines,  // lines of the TLP being read
    output logic [RXQ_REGIONS-1:0][$clog2(LINES)-1:0] o_read_end,  // line after the TLP being read
    output logic [STAMP_W-1:0] o_p_started,  // posted TLPs started
    output logic o_cpl_old  // old completion being read
);

  localparam int unsigned ADDR_W = $clog2(LINES);

  localparam logic [ADDR_W-1:0] REGION_BASE[RXQ_REGIONS] = '{
      ADDR_W'(tdy_rxq_base(0, P_LINES, NP_LINES)),
      ADDR_W'(tdy_rxq_base(1, P_LINES, NP_LINES)),
      ADDR_W'(tdy_rxq_base(2, P_LINES, NP_LINES))
  };
  localparam logic [ADDR_W-1:0] REGION_LAST[RXQ_REGIONS] = '{
      ADDR_W'(P_LINES - 1),
      ADDR_W'(P_LINES + NP_LINES - 1),
      ADDR_W'(LINES - 1)
  };
  localparam int unsigned REGION_SIZE[RXQ_REGIONS] = '{
      tdy_rxq_size(0, LINES, P_LINES, NP_LINES),
      tdy_rxq_size(1, LINES, P_LINES, NP_LINES),
      tdy_rxq_size(2, LINES, P_LINES, NP_LINES)
  };

  function automatic logic [ADDR_W-1:0] next_addr(input logic [ADDR_W-1:0] addr,
                                                  input logic [1:0] region);
    return (addr == REGION_LAST[region]) ? REGION_BASE[region] : addr + ADDR_W'(1);
  endfunction

  // READ STATE
  logic [ADDR_W-1:0] rd_addr_r[RXQ_REGIONS];
  logic [ADDR_W-1:0] rd_end_r[RXQ_REGIONS];
  logic [RXQ_LINES_W-1:0] rd_left_r[RXQ_REGIONS];
  tdy_rxq_entry_t rd_meta_r[RXQ_REGIONS];
  logic [STAMP_W-1:0] rd_stamp_r[RXQ_REGIONS];
  logic [RXQ_REGIONS-1:0] rd_old_r;  // TLP being read when the link went down
  logic [1:0] rr_r;
  logic rd_valid_r;

  // ARBITER
  logic [RXQ_REGIONS-1:0] eligible;
  logic pick_valid;
  logic [1:0] pick;
  logic pick_start;
  tdy_rxq_entry_t pick_meta;
  logic [STAMP_W-1:0] pick_stamp;
  logic [RXQ_LINES_W-1:0] pick_left;
  logic pick_last;
  logic rd_go;
  logic [RXQ_REGIONS-1:0] leave;
  logic [ADDR_W-1:0] start_end[RXQ_REGIONS];

  // A line in flight counts against the head queue it goes to
  for (genvar r = 0; r < RXQ_REGIONS; r++) begin : g_eligible
    logic inflight;
    assign inflight = rd_valid_r && (o_rd_region == 2'(r));
    assign eligible[r] = ((rd_left_r[r] != '0) || (i_dq_valid[r] && i_dl_up))
        && (32'(i_head_count[r]) + 32'(inflight) < RXQ_HEAD_DEPTH);
  end

  // Round robin from the region after the last pick
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int k = RXQ_REGIONS - 1; k >= 0; k--) begin
      int unsigned r;
      r = 32'(rr_r) + 32'(k);
      if (r >= RXQ_REGIONS) begin
        r = r - RXQ_REGIONS;
      end
      if (eligible[r]) begin
        pick_valid = 1'b1;
        pick = 2'(r);
      end
    end
  end

  assign pick_start = (rd_left_r[pick] == '0);
  assign pick_meta = pick_start ? i_dq_entry[pick] : rd_meta_r[pick];
  assign pick_stamp = pick_start ? i_dq_stamp[pick] : rd_stamp_r[pick];
  assign pick_left = pick_start ? i_dq_entry[pick].lines : rd_left_r[pick];
  assign pick_last = (pick_left == RXQ_LINES_W'(1));

  // The write side has its own port, so a line is read every cycle
  assign rd_go = pick_valid;

  always_comb begin
    o_dq_pop = '0;
    o_dq_pop[pick] = rd_go && pick_start;
  end

  assign o_ram_re = rd_go;
  assign o_ram_raddr = rd_addr_r[pick];

  // End of each region's next TLP, ready before the pick
  for (genvar r = 0; r < RXQ_REGIONS; r++) begin : g_end
    logic [ADDR_W:0] sum;
    assign sum = {1'b0, rd_addr_r[r]} + (ADDR_W + 1)'(i_dq_entry[r].lines);
    assign start_end[r] = (sum > {1'b0, REGION_LAST[r]}) ? ADDR_W'(sum - (ADDR_W + 1)'(REGION_SIZE[r]))
                                                         : ADDR_W'(sum);
    assign leave[r] = rd_go && pick_last && (pick == 2'(r));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
      rd_valid_r <= 1'b0;
      for (int r = 0; r < RXQ_REGIONS; r++) begin
        rd_addr_r[r] <= REGION_BASE[r];
        rd_end_r[r]  <= REGION_BASE[r];
        rd_left_r[r] <= '0;
      end
    end else begin
      rd_valid_r <= rd_go;
      if (rd_go) begin
        rr_r <= (pick == 2'(RXQ_REGIONS - 1)) ? 2'd0 : pick + 2'd1;
        rd_addr_r[pick] <= next_addr(rd_addr_r[pick], pick);
        rd_left_r[pick] <= pick_left - RXQ_LINES_W'(1);
        if (pick_start) begin
          rd_end_r[pick] <= start_end[pick];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_go && pick_start) begin
      rd_meta_r[pick]  <= pick_meta;
      rd_stamp_r[pick] <= pick_stamp;
    end
  end

  // LINK LOSS
  // A TLP that was being read when the link went down returns no credit. A
  // completion of the old link gives back no room either, because its read's
  // room went with the link, and every TLP read while the link is down is
  // one of them, as no TLP starts then.
  for (genvar r = 0; r < RXQ_REGIONS; r++) begin : g_old
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_old_r[r] <= 1'b0;
      end else if (!i_dl_up) begin
        rd_old_r[r] <= (rd_left_r[r] != '0) && !leave[r];
      end else if (leave[r]) begin
        rd_old_r[r] <= 1'b0;
      end
    end
  end

  assign o_cpl_old = rd_old_r[FC_CPL];

  // LINE IN FLIGHT
  always_ff @(posedge i_clk) begin
    if (rd_go) begin
      o_rd_region <= pick;
      o_rd_sop <= pick_start;
      o_rd_eop <= pick_last;
      o_rd_old <= rd_old_r[pick] || !i_dl_up;
      o_rd_entry <= pick_meta;
      o_rd_stamp <= pick_stamp;
    end
  end

  assign o_rd_valid = rd_valid_r;

  // LINES AND CREDITS GIVEN BACK
  logic [STAMP_W-1:0] p_started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_freed <= '0;
      o_leave <= '0;
      p_started_r <= '0;
      for (int r = 0; r < RXQ_REGIONS; r++) begin
        o_held_lines[r] <= '0;
      end
    end else begin
      o_freed <= leave;
      o_leave <= leave & ~rd_old_r;
      if (o_dq_pop[FC_P]) begin
        p_started_r <= p_started_r + STAMP_W'(1);
      end
      if (rd_go) begin
        o_held_lines[pick] <= pick_last ? '0 : pick_meta.lines;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_go && pick_last) begin
      o_freed_lines   <= pick_meta.lines;
      o_leave_credits <= pick_meta.credits;
    end
  end

  for (genvar r = 0; r < RXQ_REGIONS; r++) begin : g_read_end
    assign o_read_end[r] = rd_end_r[r];
  end

  assign o_p_started = p_started_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_pointer_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_left_r[0] == '0 |-> rd_end_r[0] == rd_addr_r[0]);

  a_held_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_held_lines[pick] == ((rd_left_r[pick] != '0) ? rd_meta_r[pick].lines : '0));

  a_start_has_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_go && pick_start |-> i_dq_entry[pick].lines != '0);
`endif

endmodule
