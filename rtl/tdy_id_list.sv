// Per-ID order of tracker entries: one linked list per ID and a head flag per entry.
module tdy_id_list #(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned ENTRY_W = $clog2(ENTRIES),  // may address more than ENTRIES
    parameter int unsigned ID_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // New entry at the tail of its ID
    input logic               i_append,
    input logic [ENTRY_W-1:0] i_append_entry,
    input logic [   ID_W-1:0] i_append_id,

    // Head entry leaves, its successor becomes the head
    input logic               i_release,
    input logic [ENTRY_W-1:0] i_release_entry,
    input logic [   ID_W-1:0] i_release_id,

    output logic [ENTRIES-1:0] o_head
);

  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned INDEXES = 1 << ENTRY_W;

  // LIST STATE
  logic [ENTRIES-1:0] head_r;
  logic [ENTRIES-1:0] has_next_r;
  logic [ENTRY_W-1:0] next_r         [ENTRIES];
  logic [    IDS-1:0] id_busy_r;
  logic [ENTRY_W-1:0] id_tail_r      [    IDS];

  // Indexed through a full-width copy because the index can exceed the entries
  logic [INDEXES-1:0] has_next_wide;
  logic               release_last;
  logic               append_to_tail;

  assign has_next_wide = INDEXES'(has_next_r);
  assign release_last = !has_next_wide[i_release_entry];
  assign append_to_tail = id_busy_r[i_append_id] &&
    !(i_release && release_last && (i_release_id == i_append_id));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r     <= '0;
      has_next_r <= '0;
      id_busy_r  <= '0;
    end else begin
      if (i_release) begin
        head_r[i_release_entry]     <= 1'b0;
        has_next_r[i_release_entry] <= 1'b0;
        if (!release_last) begin
          head_r[next_r[i_release_entry]] <= 1'b1;
        end else if (!(i_append && (i_append_id == i_release_id))) begin
          id_busy_r[i_release_id] <= 1'b0;
        end
      end

      if (i_append) begin
        has_next_r[i_append_entry] <= 1'b0;
        head_r[i_append_entry]     <= !append_to_tail;
        if (append_to_tail) begin
          has_next_r[id_tail_r[i_append_id]] <= 1'b1;
        end
        id_busy_r[i_append_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_append) begin
      id_tail_r[i_append_id] <= i_append_entry;
      if (append_to_tail) begin
        next_r[id_tail_r[i_append_id]] <= i_append_entry;
      end
    end
  end

  assign o_head = head_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_release_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> (32'(i_release_entry) < ENTRIES) && head_r[i_release_entry]);

  a_append_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_append |-> 32'(i_append_entry) < ENTRIES);

  a_append_not_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_append |-> !head_r[i_append_entry] || (i_release && i_release_entry == i_append_entry));
`endif

endmodule
