// Receive buffer of one port with P, NP and CPL regions and credit return.
module tdy_rxq
  import tdy_pkg::*;
#(
    parameter int unsigned LINES = 256,  // 512-bit lines, 16 KB
    parameter int unsigned ADV_P_HDR = 22,
    parameter int unsigned ADV_P_DATA = 336,
    parameter int unsigned ADV_NP_HDR = 12,
    parameter int unsigned ADV_NP_DATA = 12,
    parameter int unsigned ADV_CPL_HDR = 0,  // 0 is infinite, sized by outstanding reads
    parameter int unsigned ADV_CPL_DATA = 0,
    parameter int unsigned CPL_BUF_LINES = 64,  // completion buffer lines that reads reserve
    parameter int unsigned NP_WRITE_SLOTS = 4,  // outbound non-posted writes a port may hold
    parameter int unsigned MAX_PAYLOAD_CREDITS = 256,  // largest posted or completion payload
    parameter int unsigned STAMP_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,

    // FROM tdy_inb_chk
    input  logic         i_beat_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Lines hold whole beats, so the end index is not needed here.
    input  tdy_rx_beat_t i_beat,
    // verilator lint_on UNUSEDSIGNAL
    input  tdy_rx_desc_t i_desc,
    input  logic         i_commit,
    input  logic         i_ovf_trigger_en,
    output logic         o_ovf_fence,       // pulse

    output tdy_fc_return_t o_fc_return,  // to tdy_dll

    // HEADS TO tdy_ord_rx
    output logic                       o_p_valid,
    output tdy_rx_line_t               o_p,
    input  logic                       i_p_ready,
    output logic                       o_np_valid,
    output tdy_rx_line_t               o_np,
    output logic         [STAMP_W-1:0] o_np_stamp,     // posted TLPs committed before it
    output logic                       o_np_retired,   // every earlier posted TLP retired
    output logic                       o_np_issued,    // every earlier posted TLP issued
    input  logic                       i_np_ready,
    output logic                       o_cpl_valid,
    output tdy_rx_line_t               o_cpl,
    output logic         [STAMP_W-1:0] o_cpl_stamp,
    output logic                       o_cpl_retired,
    output logic                       o_cpl_issued,
    input  logic                       i_cpl_ready,

    // POINTERS FROM tdy_ord_rx
    input logic [STAMP_W-1:0] i_retire_seq,
    input logic [STAMP_W-1:0] i_issue_seq,

    // COMPLETIONS IN AND OUT, TO tdy_rxq_room
    output logic         o_cpl_in_valid,    // completion committed
    output tdy_route_e   o_cpl_in_route,
    output logic         o_cpl_left_valid,  // last line of a completion read
    output tdy_rx_desc_t o_cpl_left,
    output logic         o_cpl_old,         // completion from before a link loss still read

    output tdy_err_evt_t o_err_evt
);

  // REGION SIZES
  localparam int unsigned NP_MAX_CREDITS = 2;  // AtomicOp CAS, 32 bytes
  localparam int unsigned NUM_REGIONS = NUM_FC_TYPES;
  localparam int unsigned ADDR_W = $clog2(LINES);
  localparam int unsigned LINES_W = $bits(i_desc.lines);
  localparam int unsigned FREE_W = $clog2(LINES + 1);
  localparam int unsigned CREDIT_W = 9;  // up to 256 data credits per TLP
  localparam int unsigned HALF_W = MAC_W;

  localparam int unsigned P_NEED = tdy_rx_worst_lines(ADV_P_HDR, ADV_P_DATA, MAX_PAYLOAD_CREDITS);
  localparam int unsigned NP_NEED = tdy_rx_worst_lines(ADV_NP_HDR, ADV_NP_DATA, NP_MAX_CREDITS);
  localparam bit CPL_INF = (ADV_CPL_HDR == 0) || (ADV_CPL_DATA == 0);
  localparam int unsigned CPL_NEED = CPL_INF ? 2 * CPL_BUF_LINES + NP_WRITE_SLOTS : tdy_rx_worst_lines(
      ADV_CPL_HDR, ADV_CPL_DATA, MAX_PAYLOAD_CREDITS
  );
  localparam int unsigned P_LINES = P_NEED;
  localparam int unsigned NP_LINES = NP_NEED;
  // Spare lines go to CPL
  localparam int unsigned CPL_LINES = (P_NEED + NP_NEED < LINES) ? LINES - P_NEED - NP_NEED : 1;

  localparam int unsigned P_DEPTH = ADV_P_HDR;
  localparam int unsigned NP_DEPTH = ADV_NP_HDR;
  localparam int unsigned CPL_DEPTH = CPL_INF ? CPL_LINES : ADV_CPL_HDR;

  localparam logic [ADDR_W-1:0] REGION_BASE[NUM_REGIONS] = '{
      ADDR_W'(0),
      ADDR_W'(P_LINES),
      ADDR_W'(P_LINES + NP_LINES)
  };
  localparam logic [ADDR_W-1:0] REGION_LAST[NUM_REGIONS] = '{
      ADDR_W'(P_LINES - 1),
      ADDR_W'(P_LINES + NP_LINES - 1),
      ADDR_W'(LINES - 1)
  };
  localparam logic [FREE_W-1:0] REGION_SIZE[NUM_REGIONS] = '{
      FREE_W'(P_LINES),
      FREE_W'(NP_LINES),
      FREE_W'(CPL_LINES)
  };
  localparam bit [NUM_REGIONS-1:0] HDR_FINITE = {ADV_CPL_HDR != 0, ADV_NP_HDR != 0, ADV_P_HDR != 0};
  localparam bit [NUM_REGIONS-1:0] DATA_FINITE = {
    ADV_CPL_DATA != 0, ADV_NP_DATA != 0, ADV_P_DATA != 0
  };

  if (ADV_P_HDR == 0 || ADV_P_DATA == 0 || ADV_NP_HDR == 0 || ADV_NP_DATA == 0) begin : g_inf_err
    $fatal(1, "tdy_rxq: P and NP credits must be finite");
  end
  if (P_NEED + NP_NEED + CPL_NEED > LINES) begin : g_size_err
    $fatal(
        1,
        "tdy_rxq: regions need %0d + %0d + %0d lines, buffer has %0d",
        P_NEED,
        NP_NEED,
        CPL_NEED,
        LINES
    );
  end
  if (ADV_P_HDR + TAG_ENTRIES + 8 >= (1 << (STAMP_W - 1))) begin : g_stamp_err
    $fatal(1, "tdy_rxq: STAMP_W too narrow for the posted TLPs in flight");
  end

  // Descriptor queue entry
  typedef struct packed {
    tdy_route_e          route;
    logic                poisoned;
    logic [LINES_W-1:0]  lines;
    logic [CREDIT_W-1:0] credits;
    logic [STAMP_W-1:0]  stamp;
  } rxq_entry_t;

  localparam int unsigned ENTRY_W = $bits(rxq_entry_t);

  // Head queue entry
  typedef struct packed {
    tdy_rx_line_t       line;
    logic [STAMP_W-1:0] stamp;
  } rxq_head_t;

  localparam int unsigned HEAD_DEPTH = 3;
  localparam int unsigned HEAD_CNT_W = $clog2(HEAD_DEPTH + 1);

  // RAM PORT
  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [LINE_W-1:0] ram_wdata;
  logic [LINE_W-1:0] ram_rdata;

  tdy_ram_1p #(
      .WIDTH(LINE_W),
      .DEPTH(LINES)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  function automatic logic [ADDR_W-1:0] next_addr(input logic [ADDR_W-1:0] addr,
                                                  input logic [1:0] region);
    return (addr == REGION_LAST[region]) ? REGION_BASE[region] : addr + ADDR_W'(1);
  endfunction

  // WRITE SIDE STATE
  logic [ADDR_W-1:0] commit_addr_r[NUM_REGIONS];
  logic [FREE_W-1:0] free_r[NUM_REGIONS];
  logic [STAMP_W-1:0] p_count_r;  // posted TLPs committed
  logic wr_active_r;  // TLP being written
  logic wr_skip_r;  // TLP that found no room
  logic wr_overrun_r;
  logic [1:0] wr_region_r;
  logic [ADDR_W-1:0] wr_addr_r;
  logic [LINES_W-1:0] wr_count_r;
  logic [LINES_W-1:0] wr_lines_r;
  logic half_valid_r;
  logic [HALF_W-1:0] half_r;
  logic ovf_block_r;

  // Descriptor queues
  logic [NUM_REGIONS-1:0] dq_push;
  rxq_entry_t dq_push_entry;
  logic [NUM_REGIONS-1:0] dq_push_ready;
  logic [NUM_REGIONS-1:0] dq_pop_valid;
  rxq_entry_t dq_pop_entry[NUM_REGIONS];
  logic [NUM_REGIONS-1:0] dq_pop;

  // WRITE SIDE
  logic beat;
  logic start;
  logic [1:0] cur_region;
  logic cur_active;
  logic cur_skip;
  logic cur_overrun;
  logic [ADDR_W-1:0] cur_addr;
  logic [LINES_W-1:0] cur_count;
  logic cur_half_valid;
  logic fits;
  logic line_write;
  logic line_overrun;
  logic [ADDR_W-1:0] addr_after;
  logic [LINES_W-1:0] count_after;
  logic at_end;
  logic commit_eff;
  logic store;
  logic overflow;
  logic drop_return;
  logic [LEN_W:0] len_dws;
  logic [CREDIT_W-1:0] tlp_credits;

  assign beat = i_beat_valid && i_dl_up;
  assign start = beat && i_beat.sop;
  assign at_end = beat && i_beat.eop;

  assign fits = (i_desc.lines != '0)
      && (FREE_W'(i_desc.lines) <= free_r[i_desc.fc_type])
      && dq_push_ready[i_desc.fc_type];

  assign cur_region = start ? i_desc.fc_type : wr_region_r;
  assign cur_active = start ? fits : wr_active_r;
  assign cur_skip = start ? !fits : wr_skip_r;
  assign cur_overrun = start ? 1'b0 : wr_overrun_r;
  assign cur_addr = start ? commit_addr_r[i_desc.fc_type] : wr_addr_r;
  assign cur_count = start ? '0 : wr_count_r;
  assign cur_half_valid = start ? 1'b0 : half_valid_r;

  // A line goes to the RAM on the second beat of a pair or on the end beat.
  assign line_overrun = cur_count >= (start ? i_desc.lines : wr_lines_r);
  assign line_write = beat && cur_active && (cur_half_valid || i_beat.eop) && !line_overrun;
  assign addr_after = line_write ? next_addr(cur_addr, cur_region) : cur_addr;
  assign count_after = line_write ? cur_count + LINES_W'(1) : cur_count;

  assign commit_eff = i_commit && !ovf_block_r;
  assign store = at_end && cur_active && commit_eff && !cur_overrun
      && !(beat && (cur_half_valid || i_beat.eop) && line_overrun);
  assign overflow = at_end && cur_skip && commit_eff;
  assign drop_return = at_end && i_beat.ok && !store && !overflow;

  assign len_dws = (i_desc.hdr.dw0.length == '0) ? (LEN_W + 1)'(1024)
                                                 : {1'b0, i_desc.hdr.dw0.length};
  assign tlp_credits = tdy_fmt_has_data(
      i_desc.hdr.dw0.fmt
  ) ? CREDIT_W'(({1'b0, len_dws} + (LEN_W + 2)'(3)) >> 2) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      wr_active_r <= 1'b0;
      wr_skip_r <= 1'b0;
      wr_overrun_r <= 1'b0;
      half_valid_r <= 1'b0;
      ovf_block_r <= 1'b0;
    end else begin
      ovf_block_r <= overflow && i_ovf_trigger_en;
      if (beat) begin
        wr_active_r <= cur_active && !i_beat.eop;
        wr_skip_r <= cur_skip && !i_beat.eop;
        wr_overrun_r <= cur_overrun || (cur_active && (cur_half_valid || i_beat.eop)
                                        && line_overrun);
        half_valid_r <= cur_active && !cur_half_valid && !i_beat.eop;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      wr_region_r <= cur_region;
      wr_addr_r   <= addr_after;
      wr_count_r  <= count_after;
      if (start) begin
        wr_lines_r <= i_desc.lines;
      end
      if (!cur_half_valid) begin
        half_r <= i_beat.data;
      end
    end
  end

  assign o_ovf_fence = ovf_block_r;
  assign o_cpl_in_valid = store && (cur_region == 2'(FC_CPL));
  assign o_cpl_in_route = i_desc.route;

  // Commit
  always_comb begin
    dq_push = '0;
    dq_push[cur_region] = store;
    dq_push_entry.route = i_desc.route;
    dq_push_entry.poisoned = i_desc.poisoned;
    dq_push_entry.lines = count_after;
    dq_push_entry.credits = tlp_credits;
    dq_push_entry.stamp = p_count_r;
  end

  // While the link is down, every committed TLP that has not started to be
  // read is erased: the write pointer goes back to the end of the TLP being
  // read, and the posted count to the posted TLPs handed to the heads.
  logic [ADDR_W-1:0] read_end[NUM_REGIONS];
  logic [STAMP_W-1:0] p_popped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_count_r <= '0;
      for (int r = 0; r < NUM_REGIONS; r++) begin
        commit_addr_r[r] <= REGION_BASE[r];
      end
    end else if (!i_dl_up) begin
      p_count_r <= p_popped_r;
      for (int r = 0; r < NUM_REGIONS; r++) begin
        commit_addr_r[r] <= read_end[r];
      end
    end else if (store) begin
      commit_addr_r[cur_region] <= addr_after;
      if (cur_region == 2'(FC_P)) begin
        p_count_r <= p_count_r + STAMP_W'(1);
      end
    end
  end

  // READ SIDE
  logic [ADDR_W-1:0] rd_addr_r[NUM_REGIONS];
  logic [LINES_W-1:0] rd_left_r[NUM_REGIONS];
  rxq_entry_t rd_meta_r[NUM_REGIONS];
  logic [1:0] rr_r;
  logic [NUM_REGIONS-1:0] eligible;
  logic [HEAD_CNT_W-1:0] head_count[NUM_REGIONS];
  logic [NUM_REGIONS-1:0] head_push_ready;
  logic pick_valid;
  logic [1:0] pick;
  logic pick_start;
  rxq_entry_t pick_meta;
  logic [LINES_W-1:0] pick_left;
  logic pick_last;
  logic rd_valid_r;
  logic [NUM_REGIONS-1:0] leave;
  logic [1:0] rd_region_r;
  logic rd_sop_r;
  logic rd_eop_r;
  // verilator lint_off UNUSEDSIGNAL
  // Credits are returned when the read is issued, not with the line.
  rxq_entry_t rd_entry_r;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_eligible
    logic inflight;
    assign inflight = rd_valid_r && (rd_region_r == 2'(r));
    assign eligible[r] = ((rd_left_r[r] != '0) || (dq_pop_valid[r] && i_dl_up))
        && (32'(head_count[r]) + 32'(inflight) < HEAD_DEPTH);
  end

  // Round robin from the region after the last pick
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int k = NUM_REGIONS - 1; k >= 0; k--) begin
      int unsigned r;
      r = 32'(rr_r) + 32'(k);
      if (r >= NUM_REGIONS) begin
        r = r - NUM_REGIONS;
      end
      if (eligible[r]) begin
        pick_valid = 1'b1;
        pick = 2'(r);
      end
    end
  end

  assign pick_start = (rd_left_r[pick] == '0);
  assign pick_meta  = pick_start ? dq_pop_entry[pick] : rd_meta_r[pick];
  assign pick_left  = pick_start ? dq_pop_entry[pick].lines : rd_left_r[pick];
  assign pick_last  = (pick_left == LINES_W'(1));

  logic rd_go;
  assign rd_go = pick_valid && !line_write;

  // End of the TLP being read, the same whether or not a line is read now
  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_read_end
    logic [ADDR_W:0] sum;
    assign sum = {1'b0, rd_addr_r[r]} + (ADDR_W + 1)'(rd_left_r[r]);
    assign read_end[r] = (sum > {1'b0, REGION_LAST[r]}) ? ADDR_W'(sum - (ADDR_W + 1)'(REGION_SIZE[r]))
                                                       : ADDR_W'(sum);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_popped_r <= '0;
    end else if (dq_pop[FC_P]) begin
      p_popped_r <= p_popped_r + STAMP_W'(1);
    end
  end

  // A TLP that was being read when the link went down returns no credit
  logic [NUM_REGIONS-1:0] rd_old_r;

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_old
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

  always_comb begin
    dq_pop = '0;
    dq_pop[pick] = rd_go && pick_start;
  end

  // A completion of the old link that leaves gives back no room, because its
  // read's room went with the link. A TLP read while the link is down is one
  // of them, as no TLP starts then.
  logic rd_old_line_r;

  always_ff @(posedge i_clk) begin
    if (rd_go) begin
      rd_old_line_r <= rd_old_r[pick] || !i_dl_up;
    end
  end

  assign o_cpl_old = rd_old_r[FC_CPL];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= '0;
      rd_valid_r <= 1'b0;
      for (int r = 0; r < NUM_REGIONS; r++) begin
        rd_addr_r[r] <= REGION_BASE[r];
        rd_left_r[r] <= '0;
      end
    end else begin
      rd_valid_r <= rd_go;
      if (rd_go) begin
        rr_r <= (pick == 2'(NUM_REGIONS - 1)) ? 2'd0 : pick + 2'd1;
        rd_addr_r[pick] <= next_addr(rd_addr_r[pick], pick);
        rd_left_r[pick] <= pick_left - LINES_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_go) begin
      rd_region_r <= pick;
      rd_sop_r <= pick_start;
      rd_eop_r <= pick_last;
      rd_entry_r <= pick_meta;
      if (pick_start) begin
        rd_meta_r[pick] <= pick_meta;
      end
    end
  end

  // RAM access, writes first
  always_comb begin
    ram_en = line_write || rd_go;
    ram_we = line_write;
    ram_addr = line_write ? cur_addr : rd_addr_r[pick];
    ram_wdata = cur_half_valid ? {i_beat.data, half_r} : {{HALF_W{1'b0}}, i_beat.data};
  end

  // FREE LINES

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_free
    assign leave[r] = rd_go && pick_last && (pick == 2'(r));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        free_r[r] <= REGION_SIZE[r];
      end else if (!i_dl_up) begin
        free_r[r] <= REGION_SIZE[r]
            - ((rd_left_r[r] != '0 && !leave[r]) ? FREE_W'(rd_meta_r[r].lines) : '0);
      end else begin
        free_r[r] <= free_r[r]
            - ((store && cur_region == 2'(r)) ? FREE_W'(count_after) : '0)
            + (leave[r] ? FREE_W'(pick_meta.lines) : '0);
      end
    end
  end

  // DESCRIPTOR QUEUES
  localparam int unsigned DQ_DEPTH[NUM_REGIONS] = '{P_DEPTH, NP_DEPTH, CPL_DEPTH};

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_dq
    localparam int unsigned DEPTH = DQ_DEPTH[r];
    localparam int unsigned STORE_W = DATA_FINITE[r] ? ENTRY_W : ENTRY_W - CREDIT_W;
    logic [$clog2(DEPTH+1)-1:0] count;
    logic [STORE_W-1:0] push_word;
    logic [STORE_W-1:0] pop_word;

    // The data credits of an infinite type are never returned, so they are
    // not stored. This keeps the queue of the completion region, one entry
    // per line, inside the flip-flop limit.
    if (DATA_FINITE[r]) begin : g_credits
      assign push_word = dq_push_entry;
      assign dq_pop_entry[r] = pop_word;
    end else begin : g_no_credits
      assign push_word = {
        dq_push_entry.route, dq_push_entry.poisoned, dq_push_entry.lines, dq_push_entry.stamp
      };

      always_comb begin
        dq_pop_entry[r] = '0;
        {dq_pop_entry[r].route, dq_pop_entry[r].poisoned, dq_pop_entry[r].lines,
         dq_pop_entry[r].stamp} = pop_word;
      end
    end

    tdy_fifo #(
        .WIDTH(STORE_W),
        .DEPTH(DEPTH)
    ) u_dq (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (!i_dl_up),
        .i_push_valid(dq_push[r]),
        .i_push_data (push_word),
        .o_push_ready(dq_push_ready[r]),
        .o_pop_valid (dq_pop_valid[r]),
        .o_pop_data  (pop_word),
        .i_pop_ready (dq_pop[r]),
        .o_count     (count)
    );

    // verilator lint_off UNUSEDSIGNAL
    // The push side checks room at the start beat instead of the count.
    logic unused_count;
    assign unused_count = ^count;
    // verilator lint_on UNUSEDSIGNAL
  end

  // HEAD QUEUES
  tdy_tlp_hdr_t rd_hdr;
  tdy_tlp_hdr_t cur_hdr_r[NUM_REGIONS];
  rxq_head_t head_push_entry;
  rxq_head_t head_pop_entry[NUM_REGIONS];
  logic [NUM_REGIONS-1:0] head_pop_valid;
  logic [NUM_REGIONS-1:0] head_pop_ready;

  assign rd_hdr = {
    tdy_dw_swap(ram_rdata[63:32]),
    tdy_dw_swap(ram_rdata[95:64]),
    tdy_dw_swap(ram_rdata[127:96]),
    tdy_dw_swap(ram_rdata[159:128])
  };

  always_comb begin
    head_push_entry.line.sop = rd_sop_r;
    head_push_entry.line.eop = rd_eop_r;
    head_push_entry.line.desc.fc_type = tdy_fc_type_e'(rd_region_r);
    head_push_entry.line.desc.route = rd_entry_r.route;
    head_push_entry.line.desc.poisoned = rd_entry_r.poisoned;
    head_push_entry.line.desc.lines = rd_entry_r.lines;
    head_push_entry.line.desc.hdr = rd_sop_r ? rd_hdr : cur_hdr_r[rd_region_r];
    head_push_entry.line.data = ram_rdata;
    head_push_entry.stamp = rd_entry_r.stamp;
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r && rd_sop_r) begin
      cur_hdr_r[rd_region_r] <= rd_hdr;
    end
  end

  assign head_pop_ready = {i_cpl_ready, i_np_ready, i_p_ready};

  // Its lines are free from this cycle on
  assign o_cpl_left_valid = rd_valid_r && rd_eop_r && (rd_region_r == 2'(FC_CPL)) && !rd_old_line_r;
  assign o_cpl_left = head_push_entry.line.desc;

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_head
    tdy_fifo #(
        .WIDTH($bits(rxq_head_t)),
        .DEPTH(HEAD_DEPTH)
    ) u_head (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (1'b0),
        .i_push_valid(rd_valid_r && rd_region_r == 2'(r)),
        .i_push_data (head_push_entry),
        .o_push_ready(head_push_ready[r]),
        .o_pop_valid (head_pop_valid[r]),
        .o_pop_data  (head_pop_entry[r]),
        .i_pop_ready (head_pop_ready[r]),
        .o_count     (head_count[r])
    );
  end

  assign o_p_valid = head_pop_valid[FC_P];
  assign o_p = head_pop_entry[FC_P].line;
  assign o_np_valid = head_pop_valid[FC_NP];
  assign o_np = head_pop_entry[FC_NP].line;
  assign o_np_stamp = head_pop_entry[FC_NP].stamp;
  assign o_cpl_valid = head_pop_valid[FC_CPL];
  assign o_cpl = head_pop_entry[FC_CPL].line;
  assign o_cpl_stamp = head_pop_entry[FC_CPL].stamp;

  // PASSED MARKS
  logic [NUM_REGIONS-1:1] first_leave;  // first line of a TLP leaves a head queue
  logic [NUM_REGIONS-1:1] ring_retired;
  logic [NUM_REGIONS-1:1] ring_issued;
  logic [NUM_REGIONS-1:1] ring_head_first;
  logic [NUM_REGIONS-1:1][STAMP_W-1:0] ring_head_stamp;

  assign first_leave = {
    o_cpl_valid && i_cpl_ready && o_cpl.sop, o_np_valid && i_np_ready && o_np.sop
  };
  assign ring_head_first = {
    head_pop_valid[FC_CPL] && head_pop_entry[FC_CPL].line.sop,
    head_pop_valid[FC_NP] && head_pop_entry[FC_NP].line.sop
  };
  assign ring_head_stamp = {head_pop_entry[FC_CPL].stamp, head_pop_entry[FC_NP].stamp};

  tdy_rxq_mark #(
      .NP_DEPTH (NP_DEPTH + HEAD_DEPTH),
      .CPL_DEPTH(CPL_DEPTH + HEAD_DEPTH),
      .STAMP_W  (STAMP_W)
  ) u_mark (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dl_up      (i_dl_up),
      .i_push       (dq_push[NUM_REGIONS-1:1] & dq_push_ready[NUM_REGIONS-1:1]),
      .i_read_start (dq_pop[NUM_REGIONS-1:1]),
      .i_first_leave(first_leave),
      .i_stamp      (p_count_r),
      .i_retire_seq (i_retire_seq),
      .i_issue_seq  (i_issue_seq),
      .o_retired    (ring_retired),
      .o_issued     (ring_issued),
      .i_p_store    (store && cur_region == 2'(FC_P)),
      .i_p_start    (dq_pop[FC_P]),
      .i_head_first (ring_head_first),
      .i_head_stamp (ring_head_stamp)
  );

  assign o_np_retired  = ring_retired[FC_NP];
  assign o_np_issued   = ring_issued[FC_NP];
  assign o_cpl_retired = ring_retired[FC_CPL];
  assign o_cpl_issued  = ring_issued[FC_CPL];

  // verilator lint_off UNUSEDSIGNAL
  // Posted TLPs carry no stamp to the ordering unit.
  logic unused_p_stamp;
  assign unused_p_stamp = ^head_pop_entry[FC_P].stamp;
  // verilator lint_on UNUSEDSIGNAL

  // CREDIT RETURN
  // A TLP that was being read when the link went down returns nothing.
  tdy_rxq_fc #(
      .HDR_FINITE (HDR_FINITE),
      .DATA_FINITE(DATA_FINITE),
      .CREDIT_W   (CREDIT_W)
  ) u_fc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dl_up        (i_dl_up),
      .i_drop_region  (cur_region),
      .i_drop         (drop_return),
      .i_drop_credits (tlp_credits),
      .i_leave        (leave & ~rd_old_r),
      .i_leave_credits(pick_meta.credits),
      .o_fc_return    (o_fc_return)
  );

  // OVERFLOW EVENT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_evt <= '0;
    end else begin
      o_err_evt.cor <= '0;
      o_err_evt.advisory <= 1'b0;
      o_err_evt.unc <= '0;
      o_err_evt.unc[UNC_RX_OVERFLOW] <= overflow;
      o_err_evt.hdr_valid <= overflow;
      if (overflow) begin
        o_err_evt.hdr <= i_desc.hdr;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lines held by committed TLPs and lines of the TLP being written, for the
  // overwrite check only
  logic [LINES-1:0] held_r;
  logic [LINES-1:0] spec_r;
  logic [LINES-1:0] spec_now;

  always_comb begin
    spec_now = start ? '0 : spec_r;
    if (line_write) begin
      spec_now[cur_addr] = 1'b1;
    end
  end

  // Lines of the TLP being read, the only ones kept at link loss
  logic [LINES-1:0] reading;

  always_comb begin
    reading = '0;
    for (int l = 0; l < LINES; l++) begin
      for (int r = 0; r < NUM_REGIONS; r++) begin
        int unsigned offset;
        offset = 0;
        if (l >= int'(REGION_BASE[r]) && l <= int'(REGION_LAST[r])) begin
          offset = (l >= int'(rd_addr_r[r])) ? l - int'(rd_addr_r[r])
                                             : l + int'(REGION_SIZE[r]) - int'(rd_addr_r[r]);
          reading[l] = offset < int'(rd_left_r[r]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      spec_r <= '0;
    end else begin
      spec_r <= (!i_dl_up || at_end) ? '0 : spec_now;
      if (!i_dl_up) begin
        held_r <= held_r & reading;
      end else if (store) begin
        held_r <= held_r | spec_now;
      end
      if (rd_go) begin
        held_r[rd_addr_r[pick]] <= 1'b0;
      end
    end
  end

  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_write |-> !held_r[cur_addr]);

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_go |-> held_r[rd_addr_r[pick]]);

  a_free_bound_p :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r[0] <= REGION_SIZE[0]);

  a_free_bound_np :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r[1] <= REGION_SIZE[1]);

  a_free_bound_cpl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r[2] <= REGION_SIZE[2]);

  a_head_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_valid_r |-> head_push_ready[rd_region_r]);

  a_dq_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |dq_push |-> |(dq_push & dq_push_ready));

  a_valid_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> i_desc.fc_type != tdy_fc_type_e'(2'd3));

  a_p_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_p_valid && !i_p_ready |=> o_p_valid && $stable(
      o_p
  ));

  a_np_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_np_valid && !i_np_ready |=> o_np_valid && $stable(
      o_np
  ));

  a_cpl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(
      o_cpl
  ));

`endif

  // Fence properties of the proof in formal/fence, one expression each, also
  // run in simulation
`ifdef FORMAL
  `define TDY_RXQ_PROOF
`elsif SYNTHESIS
`else
  `define TDY_RXQ_PROOF
`endif
`ifdef TDY_RXQ_PROOF
  localparam int unsigned PROOF_CNT_W = 8;
  localparam int unsigned HEAD_ENTRY_W = $bits(rxq_head_t);

  logic [NUM_REGIONS-1:0] head_first_pop;  // first line of a TLP leaves a head queue

  assign head_first_pop = {
    o_cpl_valid && i_cpl_ready && o_cpl.sop,
    o_np_valid && i_np_ready && o_np.sop,
    o_p_valid && i_p_ready && o_p.sop
  };

  // Nothing enters the buffer without the commit of the check stage
  a_store_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !store || (i_commit && !ovf_block_r));

  // Per region, TLPs committed and not yet started by the read side, and TLPs
  // started whose first line has not left the head queue. The read side
  // starts only committed TLPs, and the heads pass on only started ones.
  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_proof
    logic [PROOF_CNT_W-1:0] committed_r;
    logic [PROOF_CNT_W-1:0] started_r;
    logic [PROOF_CNT_W-1:0] head_firsts;
    logic                   in_read;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_dl_up) begin
        committed_r <= '0;
      end else begin
        committed_r <= committed_r + PROOF_CNT_W'(dq_push[r] && dq_push_ready[r])
            - PROOF_CNT_W'(dq_pop[r]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        started_r <= '0;
      end else begin
        started_r <= started_r + PROOF_CNT_W'(rd_go && pick_start && (pick == 2'(r)))
            - PROOF_CNT_W'(head_first_pop[r]);
      end
    end

    always_comb begin
      head_firsts = '0;
      for (int k = 0; k < HEAD_DEPTH; k++) begin
        logic [HEAD_CNT_W-1:0] slot;
        slot = HEAD_CNT_W'((32'(g_head[r].u_head.rptr_r) + k) % HEAD_DEPTH);
        if (k < 32'(g_head[r].u_head.count_r) && g_head[r].u_head.mem_r[slot][HEAD_ENTRY_W-1]) begin
          head_firsts = head_firsts + PROOF_CNT_W'(1);
        end
      end
    end

    assign in_read = rd_valid_r && rd_sop_r && (rd_region_r == 2'(r));

    a_read_committed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !dq_pop[r] || committed_r != '0);

    a_committed_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      committed_r == PROOF_CNT_W'(g_dq[r].count));

    a_head_started :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !head_first_pop[r] || started_r != '0);

    a_started_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r == head_firsts + PROOF_CNT_W'(in_read));
  end
  `undef TDY_RXQ_PROOF
`endif

endmodule
