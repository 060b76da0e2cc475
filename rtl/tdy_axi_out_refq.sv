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

  // Head of a queue, and the link from a record to the next one of its ID
  typedef struct packed {
    logic [REFUSAL_W-1:0] rec;
    logic [BEATS_W-1:0]   beats;
  } head_t;

  typedef struct packed {
    logic [REFUSAL_W-1:0] rec;
    logic [TRACK_W-1:0]   anchor;
    logic [BEATS_W-1:0]   beats;
  } link_t;

  // NEWEST TRACKER ENTRY PER ID
  // Both per-ID tables on the split side are read at i_query_id in every
  // cycle. The splitter holds its command's ID from the load cycle on, so the
  // word read in the cycle before a split belongs to the ID of that split.
  logic [         IDS-1:0] id_busy_r;
  logic [READ_ENTRIES-1:0] newest_r;  // entry is the newest of its ID
  logic [        ID_W-1:0] query_id_r;
  logic [     TRACK_W-1:0] newest_rdata;
  logic                    append_r;
  logic [        ID_W-1:0] append_id_r;
  logic [     TRACK_W-1:0] append_entry_r;
  logic [     TRACK_W-1:0] newest_now;  // newest entry of query_id_r
  logic                    newest_read;
  logic                    tail_leaving;

  assign newest_read = id_busy_r[i_query_id];

  tdy_ram_1r1w #(
      .WIDTH(TRACK_W),
      .DEPTH(IDS)
  ) u_newest_ram (
      .i_clk  (i_clk),
      .i_we   (i_entry_append),
      .i_waddr(i_entry_append_id),
      .i_wdata(i_entry_append_entry),
      .i_re   (newest_read),
      .i_raddr(i_query_id),
      .o_rdata(newest_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      append_r <= 1'b0;
    end else begin
      append_r <= i_entry_append;
    end
  end

  always_ff @(posedge i_clk) begin
    query_id_r <= i_query_id;
    if (i_entry_append) begin
      append_id_r    <= i_entry_append_id;
      append_entry_r <= i_entry_append_entry;
    end
  end

  // An append in the cycle of the read is not in the RAM word yet
  assign newest_now = (append_r && (append_id_r == query_id_r)) ? append_entry_r : newest_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_busy_r <= '0;
      newest_r  <= '0;
    end else begin
      if (o_release_free) begin
        newest_r[ENTRY_IDX_W'(i_release_entry)] <= 1'b0;
        if (newest_r[ENTRY_IDX_W'(i_release_entry)] &&
            !(i_entry_append && (i_entry_append_id == i_release_id))) begin
          id_busy_r[i_release_id] <= 1'b0;
        end
      end
      if (i_entry_append) begin
        if (id_busy_r[i_entry_append_id]) begin
          newest_r[ENTRY_IDX_W'(newest_now)] <= 1'b0;
        end
        newest_r[ENTRY_IDX_W'(i_entry_append_entry)] <= 1'b1;
        id_busy_r[i_entry_append_id] <= 1'b1;
      end
    end
  end

  // An entry appended this cycle is the newest anchor. A tail at its last
  // beat may leave the list this cycle, so it is not used as an anchor.
  assign tail_leaving = i_release && (newest_now == i_release_entry);

  always_comb begin
    if (i_entry_append && (i_entry_append_id == i_query_id)) begin
      o_anchor_valid = 1'b1;
      o_anchor_entry = i_entry_append_entry;
    end else begin
      o_anchor_valid = id_busy_r[i_query_id] && !tail_leaving;
      o_anchor_entry = newest_now;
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
  // leave in order too, so the records of the entry at the head of the ID's
  // list are the first ones of the ID's queue.
  logic  [         IDS-1:0] queue_busy_r;
  logic  [    REFUSALS-1:0] linked_r;  // the record's link word names its successor
  logic  [READ_ENTRIES-1:0] waiting_r;  // records wait behind the entry
  logic  [   REFUSAL_W-1:0] queue_tail_rdata;
  logic                     tail_read;
  logic                     push_to_head;
  logic                     push_after_pop;
  logic                     pop_last;
  logic                     pending;
  logic                     head_re;
  logic                     head_we;
  logic  [        ID_W-1:0] head_waddr;
  head_t                    head_wdata;
  head_t                    head_rdata;
  head_t                    pop_head;
  logic                     head_fwd_r;
  head_t                    head_fwd_word_r;
  logic                     link_re;
  link_t                    link_wdata;
  link_t                    link_rdata;
  logic                     advance_r;  // the popped record's successor becomes the head
  logic  [        ID_W-1:0] advance_id_r;
  logic  [     TRACK_W-1:0] advance_anchor_r;
  logic  [     BEATS_W-1:0] redo_beats_r;

  // Queue tail, read at the split like the newest entry. Two pushes are at
  // least two cycles apart because a refusal ends its burst, so the word read
  // before a push needs no bypass.
  assign tail_read = queue_busy_r[i_query_id];

  tdy_ram_1r1w #(
      .WIDTH(REFUSAL_W),
      .DEPTH(IDS)
  ) u_tail_ram (
      .i_clk  (i_clk),
      .i_we   (i_push),
      .i_waddr(i_push_id),
      .i_wdata(i_push_rec),
      .i_re   (tail_read),
      .i_raddr(i_query_id),
      .o_rdata(queue_tail_rdata)
  );

  // Head word per ID, read at the last beat of an entry with records behind it
  assign pending = waiting_r[ENTRY_IDX_W'(i_release_entry)] ||
      (i_push && (i_push_anchor == i_release_entry));
  assign o_release_free = i_release && !pending;
  assign head_re = i_release && waiting_r[ENTRY_IDX_W'(i_release_entry)];

  tdy_ram_1r1w #(
      .WIDTH($bits(head_t)),
      .DEPTH(IDS)
  ) u_head_ram (
      .i_clk  (i_clk),
      .i_we   (head_we),
      .i_waddr(head_waddr),
      .i_wdata(head_wdata),
      .i_re   (head_re),
      .i_raddr(i_release_id),
      .o_rdata(head_rdata)
  );

  // A head written in the cycle of its read comes from the register instead
  assign pop_head = head_fwd_r ? head_fwd_word_r : head_rdata;
  assign pop_rec = pop_head.rec;
  assign pop_last = !linked_r[pop_rec];
  assign push_after_pop = i_push && pop_r && pop_last && (i_push_id == pop_id_r);
  assign push_to_head = !queue_busy_r[i_push_id] || push_after_pop;

  // The split stage is idle in the cycle after a pop, so a push never
  // writes a head in the cycle of an advance
  always_comb begin
    head_we    = advance_r || (i_push && push_to_head);
    head_waddr = i_push_id;
    head_wdata = '{rec: i_push_rec, beats: i_push_beats};
    if (advance_r) begin
      head_waddr = advance_id_r;
      head_wdata = '{rec: link_rdata.rec, beats: link_rdata.beats};
    end
  end

  // Links
  assign link_wdata = '{rec: i_push_rec, anchor: i_push_anchor, beats: i_push_beats};
  assign link_re = pop_r && !pop_last;

  tdy_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(REFUSALS)
  ) u_link_ram (
      .i_clk  (i_clk),
      .i_we   (i_push && !push_to_head),
      .i_waddr(queue_tail_rdata),
      .i_wdata(link_wdata),
      .i_re   (link_re),
      .i_raddr(pop_rec),
      .o_rdata(link_rdata)
  );

  // Queue state. A pop clears the entry's waiting flag when the new head of
  // the queue belongs to a later entry or the queue is empty. A push sets
  // the flag of its anchor afterwards.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_busy_r <= '0;
      linked_r     <= '0;
      waiting_r    <= '0;
    end else begin
      if (pop_r && pop_last) begin
        queue_busy_r[pop_id_r] <= 1'b0;
        waiting_r[ENTRY_IDX_W'(pop_anchor_r)] <= 1'b0;
      end
      if (advance_r && (link_rdata.anchor != advance_anchor_r)) begin
        waiting_r[ENTRY_IDX_W'(advance_anchor_r)] <= 1'b0;
      end
      if (i_push) begin
        queue_busy_r[i_push_id] <= 1'b1;
        linked_r[i_push_rec] <= 1'b0;
        if (!push_to_head) begin
          linked_r[queue_tail_rdata] <= 1'b1;
        end
        waiting_r[ENTRY_IDX_W'(i_push_anchor)] <= 1'b1;
      end
    end
  end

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
      pop_r     <= 1'b0;
      redo_r    <= 1'b0;
      advance_r <= 1'b0;
    end else begin
      pop_r     <= i_release && pending;
      redo_r    <= pop_r;
      advance_r <= link_re;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_release) begin
      pop_id_r        <= i_release_id;
      pop_anchor_r    <= i_release_entry;
      pop_port_r      <= i_release_port;
      pop_tlp_r       <= i_release_tlp;
      head_fwd_r      <= head_we && (head_waddr == i_release_id);
      head_fwd_word_r <= head_wdata;
    end
    if (pop_r) begin
      redo_entry_r     <= pop_anchor_r;
      redo_port_r      <= pop_port_r;
      redo_tlp_r       <= pop_tlp_r;
      redo_beats_r     <= pop_head.beats;
      advance_id_r     <= pop_id_r;
      advance_anchor_r <= pop_anchor_r;
    end
  end

  always_comb begin
    o_redo_rinfo       = '0;
    o_redo_rinfo.port  = redo_port_r;
    o_redo_rinfo.kind  = KIND_ANSWER;
    o_redo_rinfo.resp  = AXI_SLVERR;
    o_redo_rinfo.size  = 3'd6;
    o_redo_rinfo.beats = redo_beats_r;
    o_redo_rinfo.last  = 1'b1;
    o_redo_rinfo.tlp   = redo_tlp_r;
  end

  assign o_hold       = pop_r;
  assign o_redo_valid = redo_r;
  assign o_redo_entry = redo_entry_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  // Reference state kept beside the design: the owner, anchor, ID and place
  // in its ID's order of every record, the records behind every entry, and
  // the words of each RAM written since reset.
  logic [REFUSALS-1:0] rec_used_r;
  logic [ID_W-1:0] rec_id_r[REFUSALS];
  logic [TRACK_W-1:0] rec_anchor_r[REFUSALS];
  logic [BEATS_W-1:0] rec_beats_r[REFUSALS];
  logic [31:0] rec_order_r[REFUSALS];

  logic [31:0] id_pushed_r[IDS];
  logic [31:0] id_popped_r[IDS];
  logic [31:0] behind_r[READ_ENTRIES];

  logic [IDS-1:0] newest_written_r;
  logic [IDS-1:0] tail_written_r;
  logic [IDS-1:0] head_written_r;
  logic [REFUSALS-1:0] link_written_r;
  logic [31:0] behind_total;
  logic [31:0] free_total;
  logic [31:0] used_total;
  logic waiting_agrees;

  logic taken_r;  // a record is taken one cycle before its push
  logic push_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_used_r       <= '0;
      newest_written_r <= '0;
      tail_written_r   <= '0;
      head_written_r   <= '0;
      link_written_r   <= '0;
      taken_r          <= 1'b0;
      push_r           <= 1'b0;
      for (int unsigned i = 0; i < IDS; i++) begin
        id_pushed_r[i] <= 0;
        id_popped_r[i] <= 0;
      end
      for (int unsigned e = 0; e < READ_ENTRIES; e++) begin
        behind_r[e] <= 0;
      end
    end else begin
      taken_r <= i_rec_take;
      push_r  <= i_push;
      if (pop_r) begin
        rec_used_r[pop_rec]   <= 1'b0;
        id_popped_r[pop_id_r] <= id_popped_r[pop_id_r] + 1;
      end
      for (int unsigned e = 0; e < READ_ENTRIES; e++) begin
        behind_r[e] <= behind_r[e] + 32'(i_push && (i_push_anchor == TRACK_W'(e))) -
            32'(pop_r && (pop_anchor_r == TRACK_W'(e)));
      end
      if (i_push) begin
        rec_used_r[i_push_rec] <= 1'b1;
        rec_id_r[i_push_rec] <= i_push_id;
        rec_anchor_r[i_push_rec] <= i_push_anchor;
        rec_beats_r[i_push_rec] <= i_push_beats;
        rec_order_r[i_push_rec] <= id_pushed_r[i_push_id];
        id_pushed_r[i_push_id] <= id_pushed_r[i_push_id] + 1;
        tail_written_r[i_push_id] <= 1'b1;
        if (!push_to_head) begin
          link_written_r[queue_tail_rdata] <= 1'b1;
        end
      end
      if (i_entry_append) begin
        newest_written_r[i_entry_append_id] <= 1'b1;
      end
      if (head_we) begin
        head_written_r[head_waddr] <= 1'b1;
      end
    end
  end

  always_comb begin
    behind_total   = 0;
    used_total     = 0;
    waiting_agrees = 1'b1;
    for (int unsigned e = 0; e < READ_ENTRIES; e++) begin
      behind_total = behind_total + behind_r[e];
      // The flag of an entry whose next record belongs to a later entry is
      // cleared one cycle after the count reaches 0
      if (waiting_r[e] != (behind_r[e] != 0) &&
          !(advance_r && (advance_anchor_r == TRACK_W'(e)) && waiting_r[e])) begin
        waiting_agrees = 1'b0;
      end
    end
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

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_total <= REFUSALS);

  a_free_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_r |-> free_push_ready);

  a_push_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !rec_used_r[i_push_rec]);

  a_push_anchor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> 32'(i_push_anchor) < READ_ENTRIES);

  a_push_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !push_r);

  // The per-ID words read before a split, an append or a push are those of its ID
  a_query_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_take |-> query_id_r == i_query_id);

  a_query_append :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_entry_append |-> query_id_r == i_entry_append_id);

  a_query_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> query_id_r == i_push_id);

  // Every RAM read is of a word written since reset
  a_newest_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    newest_read |-> newest_written_r[i_query_id]);

  a_tail_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tail_read |-> tail_written_r[i_query_id]);

  a_head_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_re |-> head_written_r[i_release_id] && queue_busy_r[i_release_id]);

  a_link_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_re |-> link_written_r[pop_rec]);

  a_head_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(advance_r && i_push && push_to_head));

  // The flag of every entry agrees with the records queued behind it
  a_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting_agrees);

  // A record leaves at the last beat of its anchor, with its own beat count
  a_pop_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop_r |-> queue_busy_r[pop_id_r] && rec_used_r[pop_rec] && (rec_id_r[pop_rec] == pop_id_r) &&
      (rec_anchor_r[pop_rec] == pop_anchor_r) && (rec_beats_r[pop_rec] == pop_head.beats));

  // Each ID's records leave in push order
  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop_r |-> rec_order_r[pop_rec] == id_popped_r[pop_id_r]);

  // A queue is empty exactly when all its records have left
  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_busy_r[i_query_id] == (id_pushed_r[i_query_id] != id_popped_r[i_query_id]));

  a_redo_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) redo_r |-> redo_beats_r != '0);

  // An entry is handed its next refusal before it can end again
  a_redo_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> !(pop_r && (pop_anchor_r == i_release_entry)) &&
      !(redo_r && (redo_entry_r == i_release_entry)));
`else
  // The FIFO count and ready feed the assertions only
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{free_fifo_count, free_push_ready};
  // verilator lint_on UNUSEDSIGNAL
`endif

endmodule
