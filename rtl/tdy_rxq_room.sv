// Completion-region room of one port, reserved by its own reads and by the peer reads it carries.
module tdy_rxq_room
  import tdy_pkg::*;
#(
    parameter int unsigned POOL_LINES = 129,  // completion-region lines shared by reads
    parameter int unsigned SLOTS = 16,  // peer reads outstanding at this port
    parameter int unsigned OWN_DEPTH = 4  // own requests between accept and allocation
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,
    input logic i_dl_up,
    input logic i_cto_disable,
    input logic [TIMER_US_W-1:0] i_cto_us,

    // OWN REQUESTS OF tdy_axi_out
    input  logic               i_own_valid,
    input  logic [        6:0] i_own_lines,        // completion-buffer lines, 0 for writes
    input  logic [TRACK_W-1:0] i_own_track,
    input  logic               i_own_ready,        // tdy_tag takes a request
    output logic               o_own_ok,
    input  logic               i_own_alloc,        // tdy_tag gave the oldest request a tag
    input  logic               i_rsp_valid,
    input  logic [TRACK_W-1:0] i_rsp_track,
    input  logic [        6:0] i_rsp_lines,
    input  logic               i_line_free_valid,
    input  logic [        3:0] i_line_free_count,

    // PEER READS FROM tdy_p2p
    input  logic         i_peer_valid,
    input  tdy_tlp_hdr_t i_peer_hdr,
    output logic         o_peer_ok,
    input  logic         i_peer_take,   // the transmit NP merge takes the read
    input  logic         i_drop_valid,  // read reported for a synthesized answer
    input  tdy_tlp_hdr_t i_drop_hdr,

    // PEER COMPLETIONS IN THE RECEIVE BUFFER
    input logic         i_cpl_in_valid,    // peer completion committed
    input logic         i_cpl_left_valid,  // last line of a peer completion read
    input tdy_tlp_hdr_t i_cpl_left_hdr,
    input logic         i_cpl_old          // a completion from before a link loss is read
);

  localparam int unsigned USED_W = $clog2(POOL_LINES + 1) + 1;
  localparam int unsigned NEED_W = 8;  // 2 x 65 blocks at most
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned KEY_W = 26;  // requester ID and 10-bit tag
  localparam int unsigned LARGEST_READ = 128;  // 4 KB read in 64-byte completions

  if (POOL_LINES < LARGEST_READ) begin : g_pool_err
    $fatal(1, "tdy_rxq_room: %0d pool lines cannot hold a 4 KB read", POOL_LINES);
  end

  // FIELD CUTS
  // verilator lint_off UNUSEDSIGNAL
  // Each cut takes the whole header for clarity at the call.
  function automatic logic [KEY_W-1:0] request_key(input tdy_tlp_hdr_t hdr);
    return {hdr.dw1[31:16], hdr.dw0.tag9, hdr.dw0.tag8, hdr.dw1[15:8]};
  endfunction

  function automatic logic [KEY_W-1:0] completion_key(input tdy_tlp_hdr_t hdr);
    return {hdr.dw2[31:16], hdr.dw0.tag9, hdr.dw0.tag8, hdr.dw2[15:8]};
  endfunction

  // Two lines per 64-byte block the read touches. A completer splits at
  // 64-byte boundaries at the finest, so a completion of b blocks takes at
  // most b + 1 lines and the completions of the read at most two per block.
  function automatic logic [NEED_W-1:0] read_need(input tdy_tlp_hdr_t hdr);
    logic [LEN_W:0] dws;
    logic [3:0] first_dw;
    logic [LEN_W+1:0] last_dw;
    dws = (hdr.dw0.length == '0) ? (LEN_W + 1)'(1 << LEN_W) : {1'b0, hdr.dw0.length};
    first_dw = tdy_fmt_is_4dw(hdr.dw0.fmt) ? hdr.dw3[5:2] : hdr.dw2[5:2];
    last_dw = (LEN_W + 2)'(first_dw) + (LEN_W + 2)'(dws) - (LEN_W + 2)'(1);
    return NEED_W'(((last_dw >> 4) + (LEN_W + 2)'(1)) << 1);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [SLOT_W-1:0] lowest(input logic [SLOTS-1:0] bits);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (bits[s]) begin
        index = SLOT_W'(s);
      end
    end
    return index;
  endfunction

  // POOL
  logic [USED_W-1:0] own_r;  // twice the completion-buffer lines of own reads
  logic [USED_W-1:0] peer_r;  // worst case of the peer reads in the slots
  logic [USED_W-1:0] used;
  logic [NEED_W-1:0] peer_need;
  logic [USED_W-1:0] peer_hold;
  logic slot_free;
  logic own_offer;
  logic own_offer_r;  // own request offered to tdy_tag and not taken
  logic [USED_W-1:0] own_hold_r;  // its room, kept from peer reads

  assign used = own_r + peer_r;
  assign peer_need = read_need(i_peer_hdr);
  assign peer_hold = (i_peer_valid && slot_free) ? USED_W'(peer_need) : '0;

  // A peer read that is offered keeps its room from the own reads, so a
  // stream of own reads cannot starve it. Once an own request is offered to
  // tdy_tag it keeps its room until taken, because tdy_tag requires valid to
  // be held, and a peer read that arrives meanwhile waits for the room left.
  assign o_own_ok = own_offer_r || (i_own_lines == '0)
      || (used + USED_W'({i_own_lines, 1'b0}) + peer_hold <= USED_W'(POOL_LINES));
  assign o_peer_ok = slot_free && (used + own_hold_r + USED_W'(peer_need) <= USED_W'(POOL_LINES));

  assign own_offer = i_own_valid && o_own_ok && !i_own_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_offer_r <= 1'b0;
      own_hold_r  <= '0;
    end else begin
      own_offer_r <= own_offer;
      own_hold_r  <= own_offer ? USED_W'({i_own_lines, 1'b0}) : '0;
    end
  end

  // OWN REQUESTS
  // tdy_tag takes a request into its input stage and later gives it a tag,
  // or refuses it during a flush without taking lines. The requests in that
  // stage are mirrored here in order, and a refusal is recognised by its
  // answer, which carries the track of the oldest one and no lines.
  typedef struct packed {
    logic [TRACK_W-1:0] track;
    logic [6:0]         lines;
  } own_req_t;

  logic own_take;
  logic own_pop_valid;
  own_req_t own_pop;
  logic own_push_ready;
  logic own_refused;
  logic [$clog2(OWN_DEPTH+1)-1:0] own_count;

  assign own_take = i_own_valid && i_own_ready && o_own_ok;
  assign own_refused = own_pop_valid && i_rsp_valid && (i_rsp_lines == '0)
      && (i_rsp_track == own_pop.track) && !i_own_alloc;

  tdy_fifo #(
      .WIDTH($bits(own_req_t)),
      .DEPTH(OWN_DEPTH)
  ) u_own (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(own_take),
      .i_push_data ({i_own_track, i_own_lines}),
      .o_push_ready(own_push_ready),
      .o_pop_valid (own_pop_valid),
      .o_pop_data  (own_pop),
      .i_pop_ready (i_own_alloc || own_refused),
      .o_count     (own_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_r <= '0;
    end else begin
      own_r <= own_r + (own_take ? USED_W'({i_own_lines, 1'b0}) : '0)
          - (i_line_free_valid ? USED_W'({i_line_free_count, 1'b0}) : '0)
          - (own_refused ? USED_W'({own_pop.lines, 1'b0}) : '0);
    end
  end

  // PEER READ SLOTS
  logic [SLOTS-1:0] valid_r;
  logic [SLOTS-1:0] age_r;  // live at the last timeout tick
  logic [SLOTS-1:0] sweep_r;  // to be given back, one per cycle
  logic [KEY_W-1:0] key_r[SLOTS];
  logic [NEED_W-1:0] need_r[SLOTS];
  logic [SLOT_W-1:0] alloc_slot;
  logic [SLOTS-1:0] alloc_mask;

  assign slot_free  = !(&valid_r);
  assign alloc_slot = lowest(~valid_r);
  assign alloc_mask = i_peer_take ? (SLOTS'(1) << alloc_slot) : '0;

  // Completions and reports are registered and compared in the next cycle.
  logic cpl_end_r;
  logic [KEY_W-1:0] cpl_key_r;
  logic drop_r;
  logic [KEY_W-1:0] drop_key_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_end_r <= 1'b0;
      drop_r <= 1'b0;
    end else begin
      cpl_end_r <= i_cpl_left_valid && tdy_cpl_ends(i_cpl_left_hdr);
      drop_r <= i_drop_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cpl_left_valid) begin
      cpl_key_r <= completion_key(i_cpl_left_hdr);
    end
    if (i_drop_valid) begin
      drop_key_r <= request_key(i_drop_hdr);
    end
  end

  // Up to three slots are given back a cycle: the read a completion ends,
  // the read a report names and one swept slot. Two reads that share a key
  // give back the lower slot first.
  logic [ SLOTS-1:0] cpl_hit;
  logic [ SLOTS-1:0] drop_hit;
  logic [ SLOTS-1:0] cpl_free;
  logic [ SLOTS-1:0] drop_free;
  logic [ SLOTS-1:0] sweep_free;
  logic [ SLOTS-1:0] freed;
  logic [SLOT_W-1:0] cpl_slot;
  logic [SLOT_W-1:0] drop_slot;
  logic [SLOT_W-1:0] sweep_slot;
  logic [USED_W-1:0] peer_back;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      cpl_hit[s]  = cpl_end_r && valid_r[s] && (key_r[s] == cpl_key_r);
      drop_hit[s] = drop_r && valid_r[s] && (key_r[s] == drop_key_r);
    end
  end

  assign cpl_slot = lowest(cpl_hit);
  assign cpl_free = (cpl_hit != '0) ? (SLOTS'(1) << cpl_slot) : '0;
  assign drop_slot = lowest(drop_hit & ~cpl_free);
  assign drop_free = ((drop_hit & ~cpl_free) != '0) ? (SLOTS'(1) << drop_slot) : '0;
  assign sweep_slot = lowest(sweep_r & valid_r & ~cpl_free & ~drop_free);
  assign sweep_free = ((sweep_r & valid_r & ~cpl_free & ~drop_free) != '0)
      ? (SLOTS'(1) << sweep_slot) : '0;
  assign freed = cpl_free | drop_free | sweep_free;
  assign peer_back = ((cpl_free != '0) ? USED_W'(need_r[cpl_slot]) : '0)
      + ((drop_free != '0) ? USED_W'(need_r[drop_slot]) : '0)
      + ((sweep_free != '0) ? USED_W'(need_r[sweep_slot]) : '0);

  // TIMEOUT AND LINK LOSS
  // Slots live at one tick of the completion timeout period and still live at
  // the next are swept, so a read that is never answered gives its room back
  // within two periods. The period counts only while no peer completion is
  // held in the buffer, because a completion that waits for its requester's
  // transmit side still needs the room of its read. After a link loss every
  // slot is swept once the completion read out from the old link has left.
  localparam int unsigned HELD_W = $clog2(POOL_LINES + 1) + 1;


  logic [TIMER_US_W-1:0] period_r;
  logic [TIMER_US_W-1:0] period_last;
  logic [HELD_W-1:0] held_r;  // peer completions in the buffer
  logic period_end;
  logic clear_pending_r;
  logic clear;

  assign period_last = (i_cto_us == '0) ? TIMER_US_W'(CTO_DEFAULT_US) : i_cto_us;
  assign period_end = i_tick_1us && !i_cto_disable && (held_r == '0) && (period_r >= period_last);
  assign clear = clear_pending_r && !i_cpl_old;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + HELD_W'(i_cpl_in_valid) - HELD_W'(i_cpl_left_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cto_disable) begin
      period_r <= '0;
    end else if (i_tick_1us && (held_r == '0)) begin
      period_r <= period_end ? '0 : period_r + TIMER_US_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_pending_r <= 1'b0;
    end else begin
      clear_pending_r <= !i_dl_up || (clear_pending_r && i_cpl_old);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      age_r   <= '0;
      sweep_r <= '0;
      peer_r  <= '0;
    end else begin
      valid_r <= (valid_r & ~freed) | alloc_mask;
      if (period_end) begin
        age_r <= valid_r & ~freed;
      end else if (i_cto_disable) begin
        age_r <= '0;
      end else begin
        age_r <= age_r & ~freed;
      end
      sweep_r <= (sweep_r | (period_end ? age_r : '0) | (clear ? valid_r : '0)) & ~freed;
      peer_r  <= peer_r + (i_peer_take ? USED_W'(peer_need) : '0) - peer_back;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_peer_take) begin
      key_r[alloc_slot]  <= request_key(i_peer_hdr);
      need_r[alloc_slot] <= peer_need;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [USED_W+SLOT_W:0] slot_sum;

  always_comb begin
    slot_sum = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (valid_r[s]) begin
        slot_sum = slot_sum + (USED_W + SLOT_W + 1)'(need_r[s]);
      end
    end
  end

  a_pool_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(own_r) + 32'(peer_r) + 32'(own_hold_r) <= POOL_LINES);

  a_own_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_own_valid && !(i_own_ready && o_own_ok) |=> i_own_valid && $stable(
      i_own_lines
  ) && $stable(
      i_own_track
  ));

  a_own_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_own_valid && o_own_ok && !i_own_ready |=> i_own_valid && o_own_ok);

  a_own_hold_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    own_offer_r |-> own_hold_r == USED_W'({i_own_lines, 1'b0}));

  a_peer_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (USED_W + SLOT_W + 1)'(peer_r) == slot_sum);

  a_peer_take_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_peer_take |-> i_peer_valid && o_peer_ok);

  a_own_mirror_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_take |-> own_push_ready);

  a_alloc_mirrored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_own_alloc |-> own_pop_valid);

  a_own_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_line_free_valid |-> 32'(own_r) >= 2 * 32'(i_line_free_count));

  a_held_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_left_valid && !i_cpl_in_valid |-> held_r != '0);

  a_sweep_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sweep_r & ~valid_r) == '0);

  // verilator lint_off UNUSEDSIGNAL
  logic unused_count;
  assign unused_count = ^own_count;
  // verilator lint_on UNUSEDSIGNAL
`endif

endmodule
