// Round-robin merge of peer TLP streams into one target queue, discarding lines while the target is down.
module tdy_p2p_merge
  import tdy_pkg::*;
#(
    parameter  int unsigned NUM_IN = 4,
    localparam int unsigned IDX_W  = $clog2(NUM_IN)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_live,   // target in DL_Active and not contained
    input logic i_block,  // start no new TLP

    input  logic         [NUM_IN-1:0] i_src_live,  // source of each input live
    input  logic         [NUM_IN-1:0] i_valid,
    input  tdy_tx_line_t [NUM_IN-1:0] i_line,
    output logic         [NUM_IN-1:0] o_ready,

    output logic                     o_valid,
    output tdy_tx_line_t             o_line,
    input  logic                     i_ready,
    output logic         [IDX_W-1:0] o_src,            // input the output line came from
    output logic                     o_discard,        // output line offered to the discard side
    input  logic                     i_discard_ready,
    output logic                     o_done,           // output line handed or discarded
    output logic                     o_drop,           // first line of a lost source dropped
    output logic                     o_owner_held,     // a TLP of o_owner is inside
    output logic         [IDX_W-1:0] o_owner
);

  // STATE
  logic                      out_valid_r;
  tdy_tx_line_t              out_r;
  logic         [ IDX_W-1:0] out_src_r;
  logic                      dropping_r;  // rest of the TLP is discarded
  logic                      locked_r;
  logic         [ IDX_W-1:0] owner_r;
  logic         [ IDX_W-1:0] next_r;  // first input of the next round

  logic                      out_free;
  logic                      drop_first;
  logic                      abort;
  tdy_tx_line_t              abort_line;
  logic         [NUM_IN-1:0] cand;
  logic                      pick_valid;
  logic         [ IDX_W-1:0] pick;
  logic                      load;

  // LOST SOURCE
  // A source that is lost sends no more lines of its TLP. A first line that
  // the target has not taken is dropped. A TLP that has started at the target
  // is ended with a cut line, which the target queue discards with the lines
  // it already holds. A last line already here still goes.
  assign drop_first = out_valid_r && out_r.sop && !i_src_live[out_src_r];
  assign abort = locked_r && !i_src_live[owner_r]
      && (out_valid_r ? (!out_r.sop && !o_done) : 1'b1);

  always_comb begin
    abort_line      = '0;
    abort_line.eop  = 1'b1;
    abort_line.peer = 1'b1;
    abort_line.cut  = 1'b1;
    abort_line.hdr  = out_r.hdr;
  end

  // OUTPUT
  assign o_valid   = out_valid_r && i_live && !dropping_r && !drop_first;
  assign o_line    = out_r;
  assign o_src     = out_src_r;
  assign o_discard = out_valid_r && (!i_live || dropping_r) && !drop_first;
  assign o_done    = (o_valid && i_ready) || (o_discard && i_discard_ready);
  assign o_drop    = drop_first;
  assign out_free  = (!out_valid_r || o_done || drop_first) && !abort;
  assign o_owner_held = (locked_r || (out_valid_r && !out_r.cut)) && !drop_first && !abort;
  assign o_owner   = locked_r ? owner_r : out_src_r;

  // ARBITRATION
  // A grant holds from the first line of a TLP to its last.
  always_comb begin
    cand = '0;
    if (locked_r) begin
      cand[owner_r] = i_valid[owner_r] && i_src_live[owner_r];
    end else if (!i_block) begin
      cand = i_valid & i_src_live;
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick       = '0;
    for (int k = NUM_IN - 1; k >= 0; k--) begin
      int index;
      index = int'(next_r) + k;
      if (index >= NUM_IN) begin
        index = index - NUM_IN;
      end
      if (cand[index]) begin
        pick_valid = 1'b1;
        pick       = IDX_W'(index);
      end
    end
  end

  assign load = out_free && pick_valid;

  always_comb begin
    o_ready = '0;
    o_ready[pick] = load;
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_r       <= '0;
      out_src_r   <= '0;
      dropping_r  <= 1'b0;
      locked_r    <= 1'b0;
      owner_r     <= '0;
      next_r      <= '0;
    end else begin
      if (abort) begin
        out_valid_r <= 1'b1;
        out_r       <= abort_line;
        out_src_r   <= owner_r;
        locked_r    <= 1'b0;
      end else if (load) begin
        out_valid_r <= 1'b1;
        out_r       <= i_line[pick];
        out_src_r   <= pick;
        locked_r    <= !i_line[pick].eop;
        owner_r     <= pick;
        if (i_line[pick].sop) begin
          next_r <= (32'(pick) == NUM_IN - 1) ? '0 : pick + 1'b1;
        end
      end else if (o_done || drop_first) begin
        out_valid_r <= 1'b0;
        if (drop_first) begin
          locked_r <= 1'b0;
        end
      end
      // A TLP cut by a target going down loses the rest of its lines, also
      // those that arrive after the target is back.
      if (o_done && out_r.eop) begin
        dropping_r <= 1'b0;
      end else if ((o_done && o_discard) || (!i_live && locked_r)) begin
        dropping_r <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_first_line_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (load && !locked_r) |-> i_line[pick].sop);

  a_locked_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (load && locked_r) |-> (!i_line[pick].sop && pick == owner_r));

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> ((o_valid && $stable(
      o_line
  ) && $stable(
      o_src
  )) || !i_live || !i_src_live[o_src]));

  // A lost source starts nothing at the target
  a_lost_no_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_line.sop |-> i_src_live[o_src]);

  a_cut_from_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_line.cut |-> o_line.eop && !o_line.sop);

  a_not_live_no_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_live);
`endif

endmodule
