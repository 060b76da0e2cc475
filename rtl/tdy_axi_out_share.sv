// Read entry shares per port class, and the refusal of bursts past a port's share or wait limit.
module tdy_axi_out_share
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned READ_ENTRIES = 240,
    localparam int unsigned MAX_SPLITS = (1 << PAGE_W) >> 7,  // a 4 KB burst at 128-byte splits
    localparam int unsigned SPLITS_W = $clog2(MAX_SPLITS + 1),
    localparam int unsigned CLASS_W = $clog2(NUM_PORTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // BURST AT THE SPLITTER
    input  logic                i_busy,
    input  logic                i_go,
    input  logic                i_tlp,      // the split sends a TLP
    input  logic [ CLASS_W-1:0] i_class,
    input  logic [  PORT_W-1:0] i_port,
    input  logic [SPLITS_W-1:0] i_splits,   // splits left in the burst
    output logic                o_room_ok,
    output logic                o_refuse,
    output logic                o_started,

    // ENTRY COUNTS
    input logic               i_take,
    input logic               i_release,
    input logic [CLASS_W-1:0] i_release_class,

    // READ WAIT LIMIT
    input logic                                 i_tick_1us,
    input logic [NUM_PORTS-1:0][TIMER_US_W-1:0] i_tx_stall_us
);

  localparam int unsigned FREE_COUNT_W = $clog2(READ_ENTRIES + 1);
  localparam int unsigned PORT_RESERVE = MAX_SPLITS;
  localparam int unsigned PORT_LIMIT = TAG_ENTRIES + MAX_SPLITS;
  localparam int unsigned LOCAL_RESERVE = 16;
  localparam int unsigned NUM_CLASSES = NUM_PORTS + 1;

  // ENTRY SHARES
  // Each port may hold at most PORT_LIMIT entries, enough for its 64 tags
  // and one more burst of the largest split count. Each port also keeps
  // PORT_RESERVE entries, and reads without a TLP LOCAL_RESERVE, that no other
  // class may take, so a port whose device stops answering leaves the others
  // their share. A burst starts only when all its splits fit.
  logic [FREE_COUNT_W-1:0] class_used_r[NUM_CLASSES];
  logic [FREE_COUNT_W-1:0] free_count_r;
  logic [FREE_COUNT_W-1:0] class_short[NUM_CLASSES];
  logic [FREE_COUNT_W-1:0] class_room[NUM_CLASSES];
  logic [FREE_COUNT_W-1:0] owed;

  function automatic int unsigned class_reserve(input int unsigned c);
    return (c < NUM_PORTS) ? PORT_RESERVE : LOCAL_RESERVE;
  endfunction

  function automatic int unsigned class_limit(input int unsigned c);
    return (c < NUM_PORTS) ? PORT_LIMIT : READ_ENTRIES;
  endfunction

  if (NUM_PORTS * PORT_RESERVE + LOCAL_RESERVE > READ_ENTRIES) begin : g_share_size
    $error("read entries do not cover the reserved shares");
  end

  always_comb begin
    owed = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (32'(class_used_r[c]) < class_reserve(c)) begin
        class_short[c] = FREE_COUNT_W'(class_reserve(c)) - class_used_r[c];
      end else begin
        class_short[c] = '0;
      end
      owed = owed + class_short[c];
    end
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      class_room[c] = FREE_COUNT_W'(class_limit(c)) - class_used_r[c];
      if (free_count_r - (owed - class_short[c]) < class_room[c]) begin
        class_room[c] = free_count_r - (owed - class_short[c]);
      end
    end
  end

  assign o_room_ok = (FREE_COUNT_W'(i_splits) <= class_room[i_class]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        class_used_r[c] <= '0;
      end
      free_count_r <= FREE_COUNT_W'(READ_ENTRIES);
    end else begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        class_used_r[c] <= class_used_r[c] +
            FREE_COUNT_W'(i_take && (i_class == CLASS_W'(c))) -
            FREE_COUNT_W'(i_release && (i_release_class == CLASS_W'(c)));
      end
      free_count_r <= free_count_r - FREE_COUNT_W'(i_take) + FREE_COUNT_W'(i_release);
    end
  end

  // REFUSALS
  // A burst whose splits do not fit in what is left of its port's limit is
  // answered SLVERR at once, so AR never waits on a port at its share. A
  // burst short only of shared entries waits, and that wait is bounded like
  // a non-posted write in its queue by the port's transmit stall limit.
  logic [TIMER_US_W-1:0] wait_us_r;
  logic                  refuse_r;
  logic                  started_r;
  logic                  blocked;
  logic                  share_full;

  assign blocked = i_busy && i_tlp && !o_room_ok && !started_r;
  assign share_full = (32'(class_used_r[CLASS_W'(i_port)]) + 32'(i_splits)) > PORT_LIMIT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_busy) begin
      wait_us_r <= '0;
      refuse_r  <= 1'b0;
      started_r <= 1'b0;
    end else begin
      if (i_go) begin
        started_r <= 1'b1;
      end
      if (blocked && i_tick_1us && (wait_us_r != '1)) begin
        wait_us_r <= wait_us_r + 1'b1;
      end
      if (blocked && share_full) begin
        refuse_r <= 1'b1;
      end
      if (blocked && (i_tx_stall_us[i_port] != '0) && (wait_us_r > i_tx_stall_us[i_port])) begin
        refuse_r <= 1'b1;
      end
    end
  end

  assign o_refuse  = refuse_r;
  assign o_started = started_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_take_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> free_count_r != '0);

  a_reserves_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count_r >= owed);

  a_share_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    blocked && share_full |=> refuse_r || !i_busy);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_share_check
    a_port_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(class_used_r[p]) <= PORT_LIMIT);
  end

  logic [31:0] used_total;
  always_comb begin
    used_total = 32'(free_count_r);
    for (int unsigned c = 0; c < NUM_CLASSES; c++) used_total = used_total + 32'(class_used_r[c]);
  end

  a_share_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_total == READ_ENTRIES);

  a_release_class_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> class_used_r[i_release_class] != '0);
`endif

endmodule
