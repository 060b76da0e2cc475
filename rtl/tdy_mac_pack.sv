// Receive packer of an x4 even port: two 256-bit MAC beats of a packet into one 512-bit link beat.
module tdy_mac_pack
  import tdy_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_link_up,  // low drops a held half
    input  logic           i_valid,
    input  tdy_mac_beat_t  i_beat,     // from the x4 MAC, no backpressure
    output logic           o_valid,
    output tdy_link_beat_t o_beat
);

  typedef enum logic [1:0] {
    HELD_NONE,
    HELD_WAIT,  // lower half waits for the next beat of its packet
    HELD_DONE   // complete lower-half beat, leaves behind the output beat
  } held_e;

  // BEAT FORMS
  function automatic tdy_link_beat_t lower_only(input tdy_mac_beat_t beat);
    tdy_link_beat_t link;
    link = '0;
    link.sop = beat.sop;
    link.eop = beat.eop;
    link.dllp = beat.dllp;
    link.err = beat.err;
    link.end_dw = LINK_END_W'(beat.end_dw);
    link.data[MAC_W-1:0] = beat.data;
    return link;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The start flags come from the lower half and the end fields from the upper.
  function automatic tdy_link_beat_t joined(input tdy_mac_beat_t lower, input tdy_mac_beat_t upper);
    tdy_link_beat_t link;
    link.sop = lower.sop;
    link.eop = upper.eop;
    link.dllp = lower.dllp;
    link.err = upper.err;
    link.end_dw = {1'b1, upper.end_dw};
    link.data = {upper.data, lower.data};
    return link;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // INPUT
  // Beats are dropped while the link is down.
  held_e         held_r;
  tdy_mac_beat_t held_beat_r;
  logic          take;
  logic          is_wait;
  logic          is_done;
  logic          cut;  // a start finds a lower half waiting
  logic          pair;  // the beat completes the waiting half
  logic          fresh;  // the beat opens a new link beat
  logic          single;  // the beat is a link beat on its own
  logic          hold;

  assign take    = i_valid && i_link_up;
  assign is_wait = (held_r == HELD_WAIT);
  assign is_done = (held_r == HELD_DONE);
  assign cut     = take && is_wait && i_beat.sop;
  assign pair    = take && is_wait && !i_beat.sop;
  assign fresh   = take && !pair;
  assign single  = fresh && ((i_beat.sop && i_beat.dllp) || i_beat.eop);
  assign hold    = fresh && !single;

  // OUTPUT SELECT
  // A held half that leaves on a cut or a done beat takes the output, so a
  // single beat arriving with it waits one cycle as the done beat.
  logic           out_valid_nxt;
  tdy_link_beat_t out_beat_nxt;
  held_e          held_nxt;
  logic           held_load;

  always_comb begin
    out_valid_nxt = 1'b1;
    if (is_done || cut) begin
      out_beat_nxt = lower_only(held_beat_r);
    end else if (pair) begin
      out_beat_nxt = joined(held_beat_r, i_beat);
    end else begin
      out_beat_nxt  = lower_only(i_beat);
      out_valid_nxt = single;
    end
  end

  always_comb begin
    held_load = 1'b0;
    if (!i_link_up || pair) begin
      held_nxt = HELD_NONE;
    end else if (hold) begin
      held_nxt  = HELD_WAIT;
      held_load = 1'b1;
    end else if (single && (is_done || cut)) begin
      held_nxt  = HELD_DONE;
      held_load = 1'b1;
    end else if (single || is_done) begin
      held_nxt = HELD_NONE;
    end else begin
      held_nxt = held_r;
    end
  end

  // REGISTERS
  logic           out_valid_r;
  tdy_link_beat_t out_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= HELD_NONE;
      out_valid_r <= 1'b0;
    end else begin
      held_r <= held_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (held_load) begin
      held_beat_r <= i_beat;
    end
    if (out_valid_nxt) begin
      out_beat_r <= out_beat_nxt;
    end
  end

  assign o_valid = out_valid_r;
  assign o_beat  = out_beat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Packets open on the input and the output. A start inside an open packet
  // is a cut, and every cut on the output must come from one on the input
  // (a start or a link loss inside a packet).
  logic in_open_r;
  logic out_open_r;
  int   in_cuts_r;
  int   out_cuts_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_open_r  <= 1'b0;
      out_open_r <= 1'b0;
      in_cuts_r  <= 0;
      out_cuts_r <= 0;
    end else begin
      if (!i_link_up) begin
        in_open_r <= 1'b0;
        in_cuts_r <= in_cuts_r + int'(in_open_r);
      end else if (take) begin
        in_open_r <= (i_beat.sop || in_open_r) && !i_beat.eop;
        in_cuts_r <= in_cuts_r + int'(i_beat.sop && in_open_r);
      end
      if (o_valid) begin
        out_open_r <= (o_beat.sop || out_open_r) && !o_beat.eop;
        out_cuts_r <= out_cuts_r + int'(o_beat.sop && out_open_r);
      end
    end
  end

  a_cut_from_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_cuts_r <= in_cuts_r);

  a_mac_dllp_one_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_beat.sop && i_beat.dllp |-> i_beat.eop);

  a_dllp_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_beat.sop && o_beat.dllp |-> !o_beat.end_dw[LINK_END_W-1]);

  a_lower_only_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !o_beat.end_dw[LINK_END_W-1] |-> o_beat.data[LINK_W-1:MAC_W] == '0);

  a_upper_not_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair |-> !held_beat_r.eop);

  a_link_down_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_up |=> held_r != HELD_WAIT);

  a_done_behind_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_done |-> o_valid);

  a_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pair || single) && !is_done && !cut |=> o_valid && o_beat.eop == $past(
      i_beat.eop
  ));
`endif

endmodule
