// Transmit ECRC stage: sets TD and appends the digest to the TLPs the port originates.
module tdy_ecrc_gen
  import tdy_pkg::*;
#(
    parameter int unsigned BEAT_W = MAC_W,
    parameter int unsigned OUT_BEATS = 6
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,  // link down or containment, drops every beat held
    input logic i_enable, // GEN_EN, sampled on each first beat

    input  logic         i_tx_valid,
    // verilator lint_off UNUSEDSIGNAL
    // A 256-bit instance reads the low half of the data and of end_dw only.
    input  tdy_tx_beat_t i_tx,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         i_tx_peer,   // forwarded TLP, sent unchanged
    output logic         o_tx_ready,

    output logic         o_tx_valid,
    output tdy_tx_beat_t o_tx,
    input  logic         i_tx_ready
);

  localparam int unsigned BEAT_DWORDS = BEAT_W / 32;
  localparam int unsigned BEAT_END_W = $clog2(BEAT_DWORDS);
  localparam int unsigned CRC_COUNT_W = $clog2(BEAT_DWORDS + 1);
  localparam int unsigned HELD_W = $clog2(OUT_BEATS + 3);
  localparam logic [HELD_W-1:0] HELD_LIMIT = HELD_W'(OUT_BEATS - 2);
  localparam logic [BEAT_END_W-1:0] LAST_DW = BEAT_END_W'(BEAT_DWORDS - 1);

  // Header DW0 bits in a beat, first byte on the wire in bits 7:0
  localparam int unsigned TYPE0_BIT = 0;
  localparam int unsigned EP_BIT = 22;
  localparam int unsigned TD_BIT = 23;

  // One beat as it is held inside, BEAT_W bits of data
  typedef struct packed {
    logic                  sop;
    logic                  eop;
    logic [BEAT_END_W-1:0] end_dw;
    logic [10:0]           len_dw;
    logic [BEAT_W-1:0]     data;
  } gen_beat_t;

  // WIDTH CHECK
  if (BEAT_W != MAC_W && BEAT_W != LINK_W) begin : g_width_check
    $fatal(1, "tdy_ecrc_gen: BEAT_W %0d is neither %0d nor %0d", BEAT_W, MAC_W, LINK_W);
  end

  // ACCEPT
  logic                       ready_r;
  logic                       accept;
  logic                       in_tlp_r;
  logic                       gen_r;  // the TLP being accepted gets a digest
  logic                       gen_now;
  logic                       extra_now;  // full end beat, the digest needs a beat of its own
  logic      [BEAT_END_W-1:0] in_end_dw;
  gen_beat_t                  in_beat;

  assign accept    = i_tx_valid && ready_r;
  assign gen_now   = i_tx.sop ? (i_enable && !i_tx_peer && !i_tx.data[TD_BIT]) : gen_r;
  assign in_end_dw = i_tx.end_dw[BEAT_END_W-1:0];
  assign extra_now = accept && gen_now && i_tx.eop && (in_end_dw == LAST_DW);

  always_comb begin
    in_beat        = '0;
    in_beat.sop    = i_tx.sop;
    in_beat.eop    = i_tx.eop;
    in_beat.end_dw = in_end_dw;
    in_beat.len_dw = i_tx.len_dw;
    in_beat.data   = i_tx.data[BEAT_W-1:0];
    if (i_tx.sop && gen_now) begin
      in_beat.data[TD_BIT] = 1'b1;
      in_beat.len_dw       = i_tx.len_dw + 11'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_tlp_r <= 1'b0;
      gen_r    <= 1'b0;
    end else if (accept) begin
      in_tlp_r <= !i_tx.eop;
      gen_r    <= gen_now;
    end
  end

  // CRC ENGINE
  // Type bit 0 and EP are variant bits and enter the ECRC as ones.
  logic [     BEAT_W-1:0] crc_data;
  logic [CRC_COUNT_W-1:0] crc_dwords;
  logic [           31:0] crc_state;

  always_comb begin
    crc_data = in_beat.data;
    if (i_tx.sop) begin
      crc_data[TYPE0_BIT] = 1'b1;
      crc_data[EP_BIT]    = 1'b1;
    end
    crc_dwords = i_tx.eop ? CRC_COUNT_W'(in_end_dw) + 1'b1 : CRC_COUNT_W'(BEAT_DWORDS);
  end

  tdy_crc32 #(
      .DWORDS    (BEAT_DWORDS),
      .SKIP_BYTES(0)
  ) u_crc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (accept && gen_now),
      .i_start (i_tx.sop),
      .i_data  (crc_data),
      .i_dwords(crc_dwords),
      .o_state (crc_state)
  );

  // STAGES 1 AND 2
  // The beats move in step with the engine and never stall, so the
  // remainder of an end beat is ready when that beat reaches stage 2.
  logic      s1_valid_r;
  logic      s1_gen_r;
  gen_beat_t s1_r;
  logic      s2_valid_r;
  logic      s2_gen_r;
  gen_beat_t s2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= accept;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      s1_r     <= in_beat;
      s1_gen_r <= gen_now;
    end
    if (s1_valid_r) begin
      s2_r     <= s1_r;
      s2_gen_r <= s1_gen_r;
    end
  end

  // DIGEST INSERTION
  logic             s2_digest;
  logic             s2_extra;
  logic      [31:0] digest;
  logic             extra_r;
  logic      [31:0] extra_digest_r;
  gen_beat_t        s2_beat;
  gen_beat_t        extra_beat;
  logic             push_valid;
  gen_beat_t        push_beat;

  assign digest    = ~crc_state;
  assign s2_digest = s2_valid_r && s2_gen_r && s2_r.eop;
  assign s2_extra  = s2_digest && (s2_r.end_dw == LAST_DW);

  always_comb begin
    s2_beat = s2_r;
    if (s2_digest) begin
      if (s2_extra) begin
        s2_beat.eop = 1'b0;
      end else begin
        s2_beat.end_dw = s2_r.end_dw + 1'b1;
        for (int dw = 1; dw < int'(BEAT_DWORDS); dw++) begin
          if (BEAT_END_W'(dw) == s2_beat.end_dw) begin
            s2_beat.data[dw*32+:32] = digest;
          end
        end
      end
    end

    extra_beat            = '0;
    extra_beat.eop        = 1'b1;
    extra_beat.data[31:0] = extra_digest_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      extra_r <= 1'b0;
    end else begin
      extra_r <= s2_extra;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_extra) begin
      extra_digest_r <= digest;
    end
  end

  assign push_valid = s2_valid_r || extra_r;
  assign push_beat  = s2_valid_r ? s2_beat : extra_beat;

  // OUTPUT FIFO AND REGISTER
  logic                                fifo_push_ready;
  logic                                fifo_valid;
  gen_beat_t                           fifo_beat;
  logic      [$clog2(OUT_BEATS+1)-1:0] fifo_count;
  logic                                out_load;
  logic                                out_valid_r;
  gen_beat_t                           out_r;

  assign out_load = !out_valid_r || i_tx_ready;

  tdy_fifo #(
      .WIDTH($bits(gen_beat_t)),
      .DEPTH(OUT_BEATS)
  ) u_beats (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(push_valid),
      .i_push_data (push_beat),
      .o_push_ready(fifo_push_ready),
      .o_pop_valid (fifo_valid),
      .o_pop_data  (fifo_beat),
      .i_pop_ready (out_load),
      .o_count     (fifo_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= fifo_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load && fifo_valid) begin
      out_r <= fifo_beat;
    end
  end

  // Bits above BEAT_W and the end_dw values above the last DW stay zero.
  always_comb begin
    o_tx        = '0;
    o_tx.sop    = out_r.sop;
    o_tx.eop    = out_r.eop;
    o_tx.end_dw = LINK_END_W'(out_r.end_dw);
    o_tx.len_dw = out_r.len_dw;
    o_tx.data   = LINK_W'(out_r.data);
  end

  assign o_tx_valid = out_valid_r;

  // INPUT READY
  // Every accepted beat, and the digest beat it may owe, is counted from
  // its accept until it leaves the FIFO. A beat is only taken when there is
  // room for it and its digest beat, and never in the cycle after a full end
  // beat, which the digest beat takes instead.
  logic [HELD_W-1:0] held_r;
  logic [HELD_W-1:0] held_nxt;
  logic              ready_nxt;

  always_comb begin
    held_nxt = held_r - HELD_W'(out_load && fifo_valid);
    if (accept) begin
      held_nxt = held_nxt + (extra_now ? HELD_W'(2) : HELD_W'(1));
    end
    if (i_flush) begin
      held_nxt = '0;
    end
    ready_nxt = (held_nxt <= HELD_LIMIT) && !(extra_now && !i_flush);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= '0;
      ready_r <= 1'b0;
    end else begin
      held_r  <= held_nxt;
      ready_r <= ready_nxt;
    end
  end

  assign o_tx_ready = ready_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic out_tlp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_tlp_r <= 1'b0;
    end else if (o_tx_valid && i_tx_ready) begin
      out_tlp_r <= !o_tx.eop;
    end
  end

  a_tx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_valid && !i_tx_ready && !i_flush |=> o_tx_valid && $stable(
      o_tx
  ));

  a_tx_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_tlp_r && !i_flush |-> o_tx_valid);

  a_tx_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_valid |-> (o_tx.sop != out_tlp_r));

  a_in_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (i_tx.sop != in_tlp_r));

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_valid |-> fifo_push_ready);

  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held_r <= HELD_W'(OUT_BEATS) && HELD_W'(fifo_count) <= held_r);

  a_digest_beat_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s2_valid_r && extra_r));

  a_digest_never_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_tx.sop && i_tx.data[TD_BIT] |-> !gen_now);

  a_bubble_after_full_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) extra_now && !i_flush |=> !o_tx_ready);
`endif

endmodule
