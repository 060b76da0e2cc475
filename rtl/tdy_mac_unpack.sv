// Transmit unpacker of an x4 even port: each 512-bit link beat into one or two 256-bit MAC beats.
module tdy_mac_unpack
  import tdy_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_link_up,  // low drops every held half
    input  logic           i_valid,
    input  tdy_link_beat_t i_beat,   // from tdy_dll
    output logic           o_ready,
    output logic           o_valid,
    output tdy_mac_beat_t  o_beat,   // to the x4 MAC
    input  logic           i_ready   // MAC ready
);

  // The output register and two waiting halves. A link beat is taken only
  // while at most one half is held, so o_ready is a register and a taken beat
  // always fits, whatever the MAC does in that cycle.
  localparam int unsigned SLOTS = 3;
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);

  // INPUT HALVES
  logic          ready_r;
  logic          take;
  logic          two;  // the beat has an upper half
  tdy_mac_beat_t lower;
  tdy_mac_beat_t upper;

  assign take = i_valid && ready_r;
  assign two  = !(i_beat.sop && i_beat.dllp) && !(i_beat.eop && !i_beat.end_dw[LINK_END_W-1]);

  always_comb begin
    lower.sop = i_beat.sop;
    lower.eop = i_beat.eop && !two;
    lower.dllp = i_beat.dllp;
    lower.err = i_beat.err && !two;
    lower.end_dw = two ? MAC_END_W'(MAC_DWORDS - 1) : i_beat.end_dw[MAC_END_W-1:0];
    lower.data = i_beat.data[MAC_W-1:0];
  end

  always_comb begin
    upper.sop = 1'b0;
    upper.eop = i_beat.eop;
    upper.dllp = 1'b0;
    upper.err = i_beat.err;
    upper.end_dw = i_beat.end_dw[MAC_END_W-1:0];
    upper.data = i_beat.data[LINK_W-1:MAC_W];
  end

  // HALF QUEUE
  // Slot 0 is the output. The queue moves down when the MAC takes a beat and
  // new halves go in behind the ones kept.
  tdy_mac_beat_t               slot_r      [SLOTS];
  tdy_mac_beat_t               slot_nxt    [SLOTS];
  tdy_mac_beat_t               moved       [SLOTS];
  logic          [COUNT_W-1:0] count_r;
  logic          [COUNT_W-1:0] kept;
  logic          [COUNT_W-1:0] count_nxt;
  logic                        out_valid_r;
  logic                        fire;

  assign fire = out_valid_r && i_ready;
  assign kept = count_r - COUNT_W'(fire);
  assign count_nxt = kept + (take ? (two ? COUNT_W'(2) : COUNT_W'(1)) : '0);

  always_comb begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      moved[k] = (fire && k + 1 < SLOTS) ? slot_r[k+1] : slot_r[k];
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      if (COUNT_W'(k) < kept) begin
        slot_nxt[k] = moved[k];
      end else if (COUNT_W'(k) == kept) begin
        slot_nxt[k] = lower;
      end else begin
        slot_nxt[k] = upper;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      out_valid_r <= 1'b0;
      ready_r <= 1'b0;
    end else if (!i_link_up) begin
      count_r <= '0;
      out_valid_r <= 1'b0;
      ready_r <= 1'b1;
    end else begin
      count_r <= count_nxt;
      out_valid_r <= (count_nxt != '0);
      ready_r <= (count_nxt <= COUNT_W'(SLOTS - 2));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      if (fire || take) begin
        slot_r[k] <= slot_nxt[k];
      end
    end
  end

  assign o_ready = ready_r;
  assign o_valid = out_valid_r;
  assign o_beat  = slot_r[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  // Packets open on the input and the output. A start inside an open packet
  // is a cut, and every cut on the output must come from one on the input.
  logic in_open_r;
  logic out_open_r;
  int   in_cuts_r;
  int   out_cuts_r;

  // The link layer and this unit both drop a packet cut by link loss, so the
  // count starts again at every link down.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      in_open_r  <= 1'b0;
      out_open_r <= 1'b0;
      in_cuts_r  <= 0;
      out_cuts_r <= 0;
    end else begin
      if (take) begin
        in_open_r <= (i_beat.sop || in_open_r) && !i_beat.eop;
        in_cuts_r <= in_cuts_r + int'(i_beat.sop && in_open_r);
      end
      if (fire) begin
        out_open_r <= (o_beat.sop || out_open_r) && !o_beat.eop;
        out_cuts_r <= out_cuts_r + int'(o_beat.sop && out_open_r);
      end
    end
  end

  a_cut_from_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up) out_cuts_r <= in_cuts_r);

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    o_valid && !i_ready |=> o_valid && $stable(
      o_beat
  ));

  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up) o_valid == (count_r != '0));

  a_take_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up) take |-> count_r <= COUNT_W'(SLOTS - 2));

  // A packet on the output runs dry only when the link layer held back a beat
  // while o_ready was high.
  a_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up) out_open_r && !o_valid |-> $past(
      o_ready && !i_valid
  ));

  a_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
    take && kept == '0 |=> o_valid && o_beat.sop == $past(
      i_beat.sop
  ));
`endif

endmodule
