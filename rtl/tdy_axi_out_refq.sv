// Refused reads held outside the tracker, queued per ID behind the last tracker entry of their ID.
module tdy_axi_out_refq
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned ID_W = 8,
    parameter int unsigned READ_ENTRIES = 240
) (
    input logic i_clk,
    input logic i_rst_n,

    // TRACKER ENTRIES IN ID ORDER
    input logic               i_entry_append,
    input logic [TRACK_W-1:0] i_entry_append_entry,
    input logic [   ID_W-1:0] i_entry_append_id,

    // LAST BEAT OF AN ENTRY
    input  logic               i_release,
    input  logic [TRACK_W-1:0] i_release_entry,
    input  logic [   ID_W-1:0] i_release_id,
    input  logic [ PORT_W-1:0] i_release_port,
    input  logic               i_release_tlp,
    output logic               o_release_free,   // no refusal behind it, the entry leaves

    // ANCHOR OF A REFUSAL, THE LAST ENTRY OF ITS ID
    input  logic [   ID_W-1:0] i_query_id,
    output logic               o_anchor_valid,
    output logic [TRACK_W-1:0] o_anchor_entry,

    // FREE RECORDS
    output logic                 o_rec_avail,
    output logic [REFUSAL_W-1:0] o_rec_next,
    input  logic                 i_rec_take,

    // NEW REFUSAL
    input logic                 i_push,
    input logic [REFUSAL_W-1:0] i_push_rec,
    input logic [     ID_W-1:0] i_push_id,
    input logic [  TRACK_W-1:0] i_push_anchor,
    input logic [  BEATS_W-1:0] i_push_beats,

    // REFUSAL DESCRIBED IN PLACE OF ITS ENTRY
    output logic                         o_hold,        // the split stage must be idle next cycle
    output logic                         o_redo_valid,
    output logic           [TRACK_W-1:0] o_redo_entry,
    output tdy_out_rinfo_t               o_redo_rinfo
);

  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned COUNT_W = $clog2(REFUSALS + 1);
  localparam int unsigned ENTRY_IDX_W = $clog2(READ_ENTRIES);

  // LAST TRACKER ENTRY PER ID
  logic [    IDS-1:0] id_busy_r;
  logic [TRACK_W-1:0] id_tail_r    [IDS];
  logic               tail_leaving;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_busy_r <= '0;
    end else begin
      if (o_release_free && !(i_entry_append && (i_entry_append_id == i_release_id)) &&
          (id_tail_r[i_release_id] == i_release_entry)) begin
        id_busy_r[i_release_id] <= 1'b0;
      end
      if (i_entry_append) begin
        id_busy_r[i_entry_append_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_entry_append) begin
      id_tail_r[i_entry_append_id] <= i_entry_append_entry;
    end
  end

  // An entry appended this cycle is the newest anchor. A tail at its last
  // beat may leave the list this cycle, so it is not used as an anchor.
  assign tail_leaving = i_release && (id_tail_r[i_query_id] == i_release_entry);

  always_comb begin
    if (i_entry_append && (i_entry_append_id == i_query_id)) begin
      o_anchor_valid = 1'b1;
      o_anchor_entry = i_entry_append_entry;
    end else begin
      o_anchor_valid = id_busy_r[i_query_id] && !tail_leaving;
      o_anchor_entry = id_tail_r[i_query_id];
    end
  end

  // FREE RECORDS
  // Records never used since reset come from a counter, returned ones from
  // a FIFO, as for tracker entries.
  logic [  COUNT_W-1:0] never_used_r;
  logic                 fresh_avail;
  logic                 free_fifo_valid;
  logic [REFUSAL_W-1:0] free_fifo_rec;
  logic [REFUSAL_W-1:0] pop_rec;
  logic                 pop_r;  // oldest refusal of pop_id_r leaves
  logic [     ID_W-1:0] pop_id_r;
  logic [  TRACK_W-1:0] pop_anchor_r;
  logic [  COUNT_W-1:0] free_fifo_count;
  logic                 free_push_ready;

  assign fresh_avail = (32'(never_used_r) < REFUSALS);
  assign o_rec_avail = fresh_avail || free_fifo_valid;
  assign o_rec_next  = fresh_avail ? REFUSAL_W'(never_used_r) : free_fifo_rec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      never_used_r <= '0;
    end else if (i_rec_take && fresh_avail) begin
      never_used_r <= never_used_r + 1'b1;
    end
  end

  tdy_fifo #(
      .WIDTH(REFUSAL_W),
      .DEPTH(REFUSALS)
  ) u_free_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(pop_r),
      .i_push_data (pop_rec),
      .o_push_ready(free_push_ready),
      .o_pop_valid (free_fifo_valid),
      .o_pop_data  (free_fifo_rec),
      .i_pop_ready (i_rec_take && !fresh_avail),
      .o_count     (free_fifo_count)
  );

  // QUEUE PER ID
  // Records of one ID leave in the order they came. The entries of an ID
  // leave in order too, so the oldest record of the ID always belongs to
  // the entry at the head of the ID's list.
  logic [      IDS-1:0] queue_busy_r;
  logic [REFUSAL_W-1:0] queue_head_r   [         IDS];
  logic [REFUSAL_W-1:0] queue_tail_r   [         IDS];
  logic [REFUSAL_W-1:0] rec_next_r     [    REFUSALS];
  logic [  COUNT_W-1:0] behind_r       [READ_ENTRIES];  // records behind each entry
  logic                 pop_last;
  logic                 push_after_pop;
  logic                 pending;
  logic [  BEATS_W-1:0] redo_beats;

  assign pop_rec = queue_head_r[pop_id_r];
  assign pop_last = (queue_head_r[pop_id_r] == queue_tail_r[pop_id_r]);
  assign push_after_pop = i_push && pop_r && (i_push_id == pop_id_r) && pop_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_busy_r <= '0;
    end else begin
      if (pop_r && pop_last) begin
        queue_busy_r[pop_id_r] <= 1'b0;
      end
      if (i_push) begin
        queue_busy_r[i_push_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop_r && !pop_last) begin
      queue_head_r[pop_id_r] <= rec_next_r[pop_rec];
    end
    if (i_push) begin
      queue_tail_r[i_push_id] <= i_push_rec;
      if (!queue_busy_r[i_push_id] || push_after_pop) begin
        queue_head_r[i_push_id] <= i_push_rec;
      end else begin
        rec_next_r[queue_tail_r[i_push_id]] <= i_push_rec;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned e = 0; e < READ_ENTRIES; e++) begin
        behind_r[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < READ_ENTRIES; e++) begin
        behind_r[e] <= behind_r[e] +
            COUNT_W'(i_push && (i_push_anchor == TRACK_W'(e))) -
            COUNT_W'(pop_r && (pop_anchor_r == TRACK_W'(e)));
      end
    end
  end

  // A refusal pushed this cycle behind the entry counts already
  assign pending = (behind_r[ENTRY_IDX_W'(i_release_entry)] != '0) ||
      (i_push && (i_push_anchor == i_release_entry));
  assign o_release_free = i_release && !pending;

  // Beats of each record
  tdy_ram_1r1w #(
      .WIDTH(BEATS_W),
      .DEPTH(REFUSALS)
  ) u_beats_ram (
      .i_clk  (i_clk),
      .i_we   (i_push),
      .i_waddr(i_push_rec),
      .i_wdata(i_push_beats),
      .i_re   (pop_r),
      .i_raddr(pop_rec),
      .o_rdata(redo_beats)
  );

  // HAND-OVER TO THE R SIDE
  // An entry with refusals behind it stays at the head of its ID after its
  // last beat. The oldest refusal of the ID is read out in the next cycle and
  // written over the entry's description one cycle later, as an SLVERR answer
  // that keeps the entry's port class. Lines were handed back at the first
  // last beat, so the tracker shows none for the entry from then on.
  logic               redo_r;
  logic [TRACK_W-1:0] redo_entry_r;
  logic [ PORT_W-1:0] pop_port_r;
  logic               pop_tlp_r;
  logic [ PORT_W-1:0] redo_port_r;
  logic               redo_tlp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_r  <= 1'b0;
      redo_r <= 1'b0;
    end else begin
      pop_r  <= i_release && pending;
      redo_r <= pop_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_release) begin
      pop_id_r     <= i_release_id;
      pop_anchor_r <= i_release_entry;
      pop_port_r   <= i_release_port;
      pop_tlp_r    <= i_release_tlp;
    end
    if (pop_r) begin
      redo_entry_r <= pop_anchor_r;
      redo_port_r  <= pop_port_r;
      redo_tlp_r   <= pop_tlp_r;
    end
  end

  always_comb begin
    o_redo_rinfo       = '0;
    o_redo_rinfo.port  = redo_port_r;
    o_redo_rinfo.kind  = KIND_ANSWER;
    o_redo_rinfo.resp  = AXI_SLVERR;
    o_redo_rinfo.size  = 3'd6;
    o_redo_rinfo.beats = redo_beats;
    o_redo_rinfo.last  = 1'b1;
    o_redo_rinfo.tlp   = redo_tlp_r;
  end

  assign o_hold       = pop_r;
  assign o_redo_valid = redo_r;
  assign o_redo_entry = redo_entry_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [REFUSALS-1:0] rec_used_r;
  logic [    ID_W-1:0] rec_id_r     [REFUSALS];
  logic [ TRACK_W-1:0] rec_anchor_r [REFUSALS];
  logic [        31:0] behind_total;
  logic [        31:0] free_total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_used_r <= '0;
    end else begin
      if (pop_r) begin
        rec_used_r[pop_rec] <= 1'b0;
      end
      if (i_push) begin
        rec_used_r[i_push_rec] <= 1'b1;
        rec_id_r[i_push_rec] <= i_push_id;
        rec_anchor_r[i_push_rec] <= i_push_anchor;
      end
    end
  end

  logic        taken_r;  // a record is taken one cycle before its push
  logic [31:0] used_total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= 1'b0;
    end else begin
      taken_r <= i_rec_take;
    end
  end

  always_comb begin
    behind_total = 0;
    used_total   = 0;
    for (int unsigned e = 0; e < READ_ENTRIES; e++) behind_total = behind_total + 32'(behind_r[e]);
    for (int unsigned r = 0; r < REFUSALS; r++) used_total = used_total + 32'(rec_used_r[r]);
    free_total = (REFUSALS - 32'(never_used_r)) + 32'(free_fifo_count);
  end

  a_take_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_take |-> o_rec_avail);

  a_push_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push == taken_r);

  // Every record is free, taken for its push, or queued behind exactly one entry
  a_records_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (behind_total + free_total + 32'(taken_r) == REFUSALS) && (used_total == behind_total));

  a_push_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !rec_used_r[i_push_rec]);

  a_push_anchor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> 32'(i_push_anchor) < READ_ENTRIES);

  a_pop_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop_r |-> queue_busy_r[pop_id_r] && rec_used_r[pop_rec] && (rec_id_r[pop_rec] == pop_id_r) &&
      (rec_anchor_r[pop_rec] == pop_anchor_r) && (behind_r[ENTRY_IDX_W'(pop_anchor_r)] != '0));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_total <= REFUSALS);

  a_redo_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) redo_r |-> redo_beats != '0);

  // An entry is handed its next refusal before it can end again
  a_redo_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> !(pop_r && (pop_anchor_r == i_release_entry)) &&
      !(redo_r && (redo_entry_r == i_release_entry)));

  a_free_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_r |-> free_push_ready);
`else
  // The FIFO count and ready feed the assertions only
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{free_fifo_count, free_push_ready};
  // verilator lint_on UNUSEDSIGNAL
`endif

endmodule
