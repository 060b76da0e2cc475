// Receive buffer of one port with P, NP and CPL regions and credit return.
module tdy_rxq
  import tdy_pkg::*;
  import tdy_rxq_pkg::*;
#(
    parameter int unsigned BEAT_W = MAC_W,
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
    input  tdy_rx_beat_t i_beat,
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
  localparam int unsigned ADDR_W = $clog2(LINES);
  localparam int unsigned FLOP_LIMIT = 4096;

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

  // Completion queue depth. Every read completion covers at least one 64-byte
  // block whose reservation is two lines, so the room pool holds at most half
  // its lines in completions, plus one per non-posted write slot. The queue
  // keeps one entry per line while that fits in flip-flops, and otherwise
  // stops at the flip-flop limit of its entries and of the stamp ring.
  localparam int unsigned CPL_STORE_W = $bits(tdy_rxq_entry_t) - RXQ_CREDIT_W + STAMP_W;
  localparam int unsigned CPL_FLOP_DEPTH = (FLOP_LIMIT / CPL_STORE_W < FLOP_LIMIT / STAMP_W - RXQ_HEAD_DEPTH)
      ? FLOP_LIMIT / CPL_STORE_W : FLOP_LIMIT / STAMP_W - RXQ_HEAD_DEPTH;
  localparam int unsigned CPL_HELD = (CPL_LINES > NP_WRITE_SLOTS)
      ? (CPL_LINES - NP_WRITE_SLOTS) / 2 + NP_WRITE_SLOTS : CPL_LINES;

  localparam int unsigned P_DEPTH = ADV_P_HDR;
  localparam int unsigned NP_DEPTH = ADV_NP_HDR;
  localparam int unsigned CPL_DEPTH = !CPL_INF ? ADV_CPL_HDR
      : (CPL_LINES <= CPL_FLOP_DEPTH) ? CPL_LINES : CPL_FLOP_DEPTH;

  localparam bit [RXQ_REGIONS-1:0] HDR_FINITE = {ADV_CPL_HDR != 0, ADV_NP_HDR != 0, ADV_P_HDR != 0};
  localparam bit [RXQ_REGIONS-1:0] DATA_FINITE = {
    ADV_CPL_DATA != 0, ADV_NP_DATA != 0, ADV_P_DATA != 0
  };

  // CREDITS OF A X8 LINK
  // The even ports advertise these. 256-byte MemWr (280 bytes on the wire)
  // at 90 % of 15.754 GB/s, 49,231 millibytes per cycle, and MRRS 512 reads
  // whose 552-byte completions fill 85 % of the link. A credit comes back to
  // the partner within 132 cycles plus the 129-cycle UpdateFC period.
  localparam longint X8_LINK_MB = 49_231;
  localparam longint X8_CYCLES = 132 + 129;
  localparam longint X8_P_MB = X8_LINK_MB * 90 / 100;
  localparam longint X8_READ_MB = X8_LINK_MB * 85 / 100 * 512 / 552;
  localparam int unsigned X8_P_HDR_NEED = int'((X8_CYCLES * X8_P_MB + 279_999) / 280_000);
  localparam int unsigned X8_P_DATA_NEED = int'((X8_CYCLES * X8_P_MB * 16 + 279_999) / 280_000);
  localparam int unsigned X8_NP_NEED = int'((X8_CYCLES * X8_READ_MB + 511_999) / 512_000);

  // 42 TLPs of 256 bytes, and the x4 margin of 12 over 10 reads
  localparam int unsigned X8_P_HDR = X8_ADV_P_HDR;
  localparam int unsigned X8_P_DATA = X8_ADV_P_DATA;
  localparam int unsigned X8_NP_HDR = X8_ADV_NP_HDR;
  localparam int unsigned X8_NP_DATA = X8_ADV_NP_DATA;
  localparam int unsigned X8_LINES = 512;

  if (X8_P_HDR < X8_P_HDR_NEED || X8_P_DATA < X8_P_DATA_NEED || X8_NP_HDR < X8_NP_NEED
      || tdy_rx_worst_lines(
          X8_P_HDR, X8_P_DATA, 256
      ) + tdy_rx_worst_lines(
          X8_NP_HDR, X8_NP_DATA, NP_MAX_CREDITS
      ) + 2 * CPL_BUF_LINES + NP_WRITE_SLOTS > X8_LINES) begin : g_x8_err
    $fatal(
        1,
        "tdy_rxq: x8 credits %0d/%0d P and %0d NP, the link needs %0d/%0d and %0d",
        X8_P_HDR,
        X8_P_DATA,
        X8_NP_HDR,
        X8_P_HDR_NEED,
        X8_P_DATA_NEED,
        X8_NP_NEED
    );
  end

  if (BEAT_W != 256 && BEAT_W != 512) begin : g_width_err
    $fatal(1, "tdy_rxq: BEAT_W must be 256 or 512, not %0d", BEAT_W);
  end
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
  if (CPL_INF && CPL_DEPTH < CPL_HELD) begin : g_cpl_depth_err
    $fatal(1, "tdy_rxq: %0d completion entries, reads can bring %0d", CPL_DEPTH, CPL_HELD);
  end
  if (ADV_P_HDR + TAG_ENTRIES + 8 >= (1 << (STAMP_W - 1))) begin : g_stamp_err
    $fatal(1, "tdy_rxq: STAMP_W too narrow for the posted TLPs in flight");
  end

  // BUFFER
  logic              ram_we;
  logic [ADDR_W-1:0] ram_waddr;
  logic [LINE_W-1:0] ram_wdata;
  logic              ram_re;
  logic [ADDR_W-1:0] ram_raddr;
  logic [LINE_W-1:0] ram_rdata;

  tdy_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(LINES)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // WRITE SIDE
  logic           [ RXQ_REGIONS-1:0]                  dq_push;
  tdy_rxq_entry_t                                     dq_push_entry;
  logic           [     STAMP_W-1:0]                  p_count;
  logic           [ RXQ_REGIONS-1:0]                  dq_push_ready;
  logic           [ RXQ_REGIONS-1:0]                  freed;
  logic           [ RXQ_LINES_W-1:0]                  freed_lines;
  logic           [ RXQ_REGIONS-1:0][RXQ_LINES_W-1:0] held_lines;
  logic           [ RXQ_REGIONS-1:0][     ADDR_W-1:0] read_end;
  logic           [     STAMP_W-1:0]                  p_started;
  logic                                               store;
  logic                                               overflow;
  logic           [             1:0]                  wr_region;
  logic                                               drop;
  logic           [RXQ_CREDIT_W-1:0]                  drop_credits;

  tdy_rxq_wr #(
      .BEAT_W  (BEAT_W),
      .LINES   (LINES),
      .P_LINES (P_LINES),
      .NP_LINES(NP_LINES),
      .STAMP_W (STAMP_W)
  ) u_wr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dl_up         (i_dl_up),
      .i_beat_valid    (i_beat_valid),
      .i_beat          (i_beat),
      .i_desc          (i_desc),
      .i_commit        (i_commit),
      .i_ovf_trigger_en(i_ovf_trigger_en),
      .o_ovf_fence     (o_ovf_fence),
      .o_ram_we        (ram_we),
      .o_ram_waddr     (ram_waddr),
      .o_ram_wdata     (ram_wdata),
      .o_dq_push       (dq_push),
      .o_dq_entry      (dq_push_entry),
      .o_stamp         (p_count),
      .i_dq_push_ready (dq_push_ready),
      .i_freed         (freed),
      .i_freed_lines   (freed_lines),
      .i_held_lines    (held_lines),
      .i_read_end      (read_end),
      .i_p_started     (p_started),
      .o_store         (store),
      .o_overflow      (overflow),
      .o_region        (wr_region),
      .o_drop          (drop),
      .o_drop_credits  (drop_credits),
      .o_cpl_in_valid  (o_cpl_in_valid),
      .o_cpl_in_route  (o_cpl_in_route),
      .o_err_evt       (o_err_evt)
  );

  // DESCRIPTOR QUEUES
  logic           [RXQ_REGIONS-1:0]              dq_pop_valid;
  tdy_rxq_entry_t [RXQ_REGIONS-1:0]              dq_pop_entry;
  logic           [RXQ_REGIONS-1:0][STAMP_W-1:0] dq_pop_stamp;
  logic           [RXQ_REGIONS-1:0]              dq_pop;

  tdy_rxq_desc #(
      .P_DEPTH    (P_DEPTH),
      .NP_DEPTH   (NP_DEPTH),
      .CPL_DEPTH  (CPL_DEPTH),
      .DATA_FINITE(DATA_FINITE),
      .STAMP_W    (STAMP_W)
  ) u_desc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dl_up     (i_dl_up),
      .i_push      (dq_push),
      .i_push_entry(dq_push_entry),
      .i_push_stamp(p_count),
      .o_push_ready(dq_push_ready),
      .o_pop_valid (dq_pop_valid),
      .o_pop_entry (dq_pop_entry),
      .o_pop_stamp (dq_pop_stamp),
      .i_pop       (dq_pop)
  );

  // READ SIDE
  logic           [ RXQ_REGIONS-1:0][RXQ_HEAD_COUNT_W-1:0] head_count;
  logic                                                    rd_valid;
  logic           [             1:0]                       rd_region;
  logic                                                    rd_sop;
  logic                                                    rd_eop;
  logic                                                    rd_old;
  tdy_rxq_entry_t                                          rd_entry;
  logic           [     STAMP_W-1:0]                       rd_stamp;
  logic           [ RXQ_REGIONS-1:0]                       leave;
  logic           [RXQ_CREDIT_W-1:0]                       leave_credits;

  tdy_rxq_rd #(
      .LINES   (LINES),
      .P_LINES (P_LINES),
      .NP_LINES(NP_LINES),
      .STAMP_W (STAMP_W)
  ) u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dl_up        (i_dl_up),
      .i_dq_valid     (dq_pop_valid),
      .i_dq_entry     (dq_pop_entry),
      .i_dq_stamp     (dq_pop_stamp),
      .o_dq_pop       (dq_pop),
      .i_head_count   (head_count),
      .o_ram_re       (ram_re),
      .o_ram_raddr    (ram_raddr),
      .o_rd_valid     (rd_valid),
      .o_rd_region    (rd_region),
      .o_rd_sop       (rd_sop),
      .o_rd_eop       (rd_eop),
      .o_rd_old       (rd_old),
      .o_rd_entry     (rd_entry),
      .o_rd_stamp     (rd_stamp),
      .o_freed        (freed),
      .o_freed_lines  (freed_lines),
      .o_leave        (leave),
      .o_leave_credits(leave_credits),
      .o_held_lines   (held_lines),
      .o_read_end     (read_end),
      .o_p_started    (p_started),
      .o_cpl_old      (o_cpl_old)
  );

  // HEAD QUEUES
  logic         [RXQ_REGIONS-1:0]              head_valid;
  tdy_rx_line_t [RXQ_REGIONS-1:0]              head_line;
  logic         [RXQ_REGIONS-1:0][STAMP_W-1:0] head_stamp;
  logic         [RXQ_REGIONS-1:0]              head_ready;

  assign head_ready = {i_cpl_ready, i_np_ready, i_p_ready};

  tdy_rxq_head #(
      .STAMP_W(STAMP_W)
  ) u_head (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_valid      (rd_valid),
      .i_rd_region     (rd_region),
      .i_rd_sop        (rd_sop),
      .i_rd_eop        (rd_eop),
      .i_rd_old        (rd_old),
      .i_rd_entry      (rd_entry),
      .i_rd_stamp      (rd_stamp),
      .i_ram_rdata     (ram_rdata),
      .o_count         (head_count),
      .o_valid         (head_valid),
      .o_line          (head_line),
      .o_stamp         (head_stamp),
      .i_ready         (head_ready),
      .o_cpl_left_valid(o_cpl_left_valid),
      .o_cpl_left      (o_cpl_left)
  );

  assign o_p_valid = head_valid[FC_P];
  assign o_p = head_line[FC_P];
  assign o_np_valid = head_valid[FC_NP];
  assign o_np = head_line[FC_NP];
  assign o_np_stamp = head_stamp[FC_NP];
  assign o_cpl_valid = head_valid[FC_CPL];
  assign o_cpl = head_line[FC_CPL];
  assign o_cpl_stamp = head_stamp[FC_CPL];

  // verilator lint_off UNUSEDSIGNAL
  // Posted TLPs carry no stamp to the ordering unit.
  logic unused_p_stamp;
  assign unused_p_stamp = ^head_stamp[FC_P];
  // verilator lint_on UNUSEDSIGNAL

  // PASSED MARKS
  logic [RXQ_REGIONS-1:1] first_leave;  // first line of a TLP leaves a head queue
  logic [RXQ_REGIONS-1:1] ring_retired;
  logic [RXQ_REGIONS-1:1] ring_issued;
  logic [RXQ_REGIONS-1:1] ring_head_first;
  logic [RXQ_REGIONS-1:1][STAMP_W-1:0] ring_head_stamp;

  assign first_leave = {
    o_cpl_valid && i_cpl_ready && o_cpl.sop, o_np_valid && i_np_ready && o_np.sop
  };
  assign ring_head_first = {o_cpl_valid && o_cpl.sop, o_np_valid && o_np.sop};
  assign ring_head_stamp = {o_cpl_stamp, o_np_stamp};

  tdy_rxq_mark #(
      .NP_DEPTH (NP_DEPTH + RXQ_HEAD_DEPTH),
      .CPL_DEPTH(CPL_DEPTH + RXQ_HEAD_DEPTH),
      .STAMP_W  (STAMP_W)
  ) u_mark (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dl_up      (i_dl_up),
      .i_push       (dq_push[RXQ_REGIONS-1:1] & dq_push_ready[RXQ_REGIONS-1:1]),
      .i_read_start (dq_pop[RXQ_REGIONS-1:1]),
      .i_first_leave(first_leave),
      .i_stamp      (p_count),
      .i_retire_seq (i_retire_seq),
      .i_issue_seq  (i_issue_seq),
      .o_retired    (ring_retired),
      .o_issued     (ring_issued),
      .i_p_store    (store && wr_region == 2'(FC_P)),
      .i_p_start    (dq_pop[FC_P]),
      .i_head_first (ring_head_first),
      .i_head_stamp (ring_head_stamp)
  );

  assign o_np_retired  = ring_retired[FC_NP];
  assign o_np_issued   = ring_issued[FC_NP];
  assign o_cpl_retired = ring_retired[FC_CPL];
  assign o_cpl_issued  = ring_issued[FC_CPL];

  // CREDIT RETURN
  tdy_rxq_fc #(
      .HDR_FINITE (HDR_FINITE),
      .DATA_FINITE(DATA_FINITE),
      .CREDIT_W   (RXQ_CREDIT_W)
  ) u_fc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dl_up        (i_dl_up),
      .i_drop_region  (wr_region),
      .i_drop         (drop),
      .i_drop_credits (drop_credits),
      .i_leave        (leave),
      .i_leave_credits(leave_credits),
      .o_fc_return    (o_fc_return)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lines held by committed TLPs and lines of the TLP being written, for the
  // overwrite check only
  logic [LINES-1:0] held_r;
  logic [LINES-1:0] spec_r;
  logic [LINES-1:0] spec_now;
  logic             tlp_start;
  logic             tlp_end;

  assign tlp_start = i_beat_valid && i_dl_up && i_beat.sop;
  assign tlp_end   = i_beat_valid && i_dl_up && i_beat.eop;

  always_comb begin
    spec_now = tlp_start ? '0 : spec_r;
    if (ram_we) begin
      spec_now[ram_waddr] = 1'b1;
    end
  end

  // Lines of the TLP being read, the only ones kept at link loss
  logic [LINES-1:0] reading;

  always_comb begin
    reading = '0;
    for (int l = 0; l < LINES; l++) begin
      for (int r = 0; r < RXQ_REGIONS; r++) begin
        int unsigned base;
        int unsigned size;
        int unsigned addr;
        int unsigned offset;
        base   = tdy_rxq_base(r, P_LINES, NP_LINES);
        size   = tdy_rxq_size(r, LINES, P_LINES, NP_LINES);
        addr   = 32'(u_rd.rd_addr_r[r]);
        offset = 0;
        if (l >= base && l < base + size) begin
          offset = (l >= addr) ? l - addr : l + size - addr;
          reading[l] = offset < 32'(u_rd.rd_left_r[r]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      spec_r <= '0;
    end else begin
      spec_r <= (!i_dl_up || tlp_end) ? '0 : spec_now;
      if (!i_dl_up) begin
        held_r <= held_r & reading;
      end else if (store) begin
        held_r <= held_r | spec_now;
      end
      if (ram_re) begin
        held_r[ram_raddr] <= 1'b0;
      end
    end
  end

  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_we |-> !held_r[ram_waddr]);

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_re |-> held_r[ram_raddr]);

  a_overflow_not_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(overflow && store));

  // A line is never read in the cycle it is written
  a_no_read_during_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_we && ram_re |-> ram_waddr != ram_raddr);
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
  localparam int unsigned HEAD_ENTRY_W = $bits(tdy_rx_line_t) + STAMP_W;

  logic [RXQ_REGIONS-1:0] head_first_pop;  // first line of a TLP leaves a head queue

  assign head_first_pop = {
    o_cpl_valid && i_cpl_ready && o_cpl.sop,
    o_np_valid && i_np_ready && o_np.sop,
    o_p_valid && i_p_ready && o_p.sop
  };

  // Per region, TLPs committed and not yet started by the read side, and TLPs
  // started whose first line has not left the head queue. The read side
  // starts only committed TLPs, and the heads pass on only started ones.
  for (genvar r = 0; r < RXQ_REGIONS; r++) begin : g_proof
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
        started_r <= started_r + PROOF_CNT_W'(dq_pop[r]) - PROOF_CNT_W'(head_first_pop[r]);
      end
    end

    always_comb begin
      head_firsts = '0;
      for (int k = 0; k < RXQ_HEAD_DEPTH; k++) begin
        logic [RXQ_HEAD_COUNT_W-1:0] slot;
        slot = RXQ_HEAD_COUNT_W'((32'(u_head.g_head[r].u_head.rptr_r) + k) % RXQ_HEAD_DEPTH);
        if (k < 32'(u_head.g_head[r].u_head.count_r)
            && u_head.g_head[r].u_head.mem_r[slot][HEAD_ENTRY_W-1]) begin
          head_firsts = head_firsts + PROOF_CNT_W'(1);
        end
      end
    end

    assign in_read = rd_valid && rd_sop && (rd_region == 2'(r));

    a_read_committed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !dq_pop[r] || committed_r != '0);

    a_committed_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      committed_r == PROOF_CNT_W'(u_desc.g_dq[r].count));

    a_head_started :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !head_first_pop[r] || started_r != '0);

    a_started_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r == head_firsts + PROOF_CNT_W'(in_read));
  end
  `undef TDY_RXQ_PROOF
`endif

endmodule
