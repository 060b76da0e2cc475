// Peer TLP converter: receive-buffer lines to transmit-queue lines, with the posted-write wait of reads and completions.
module tdy_p2p_conv
  import tdy_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned CNT_W = 4,
    parameter bit ORDERED = 1'b0,  // the first line waits for earlier peer posted writes
    parameter bit RO_PASSES = 1'b0  // with ORDERED, a TLP with RO does not wait
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,  // source lost, drop everything and take every line

    input  logic         i_valid,
    input  tdy_rx_line_t i_line,
    output logic         o_ready,

    output logic                      o_valid,
    output tdy_tx_line_t              o_line,
    output logic         [PORT_W-1:0] o_target,
    input  logic                      i_ready,

    // PEER POSTED WRITES OF THIS SOURCE STILL INSIDE, PER TARGET
    input logic [NUM_PORTS-1:0][CNT_W-1:0] i_pend,
    input logic [NUM_PORTS-1:0]            i_pend_done
);

  localparam int unsigned MASK_W = LINE_DWORDS;
  localparam int unsigned REM_W = $clog2(LINE_DWORDS + 1);
  localparam int unsigned PAY_W = LEN_W + 1;
  localparam int unsigned OFF3_W = 4;  // STP token and 3 DW header
  localparam int unsigned OFF4_W = 5;  // STP token and 4 DW header

  // Payload and digest start after the token and the header, so an output line
  // joins the top of one input line to the bottom of the next.
  // verilator lint_off UNUSEDSIGNAL
  // Token and header DWs of the low line, and the rest of the high line, are not taken.
  function automatic logic [LINE_W-1:0] realign(input logic [LINE_W-1:0] low,
                                                input logic [LINE_W-1:0] high, input logic is_4dw);
    if (is_4dw) begin
      return {high[OFF4_W*32-1:0], low[LINE_W-1:OFF4_W*32]};
    end
    return {high[OFF3_W*32-1:0], low[LINE_W-1:OFF3_W*32]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [LINE_W-1:0] mask_line(input logic [LINE_W-1:0] data,
                                                  input logic [MASK_W-1:0] mask);
    logic [LINE_W-1:0] masked;
    for (int dw = 0; dw < MASK_W; dw++) begin
      masked[dw*32+:32] = mask[dw] ? data[dw*32+:32] : 32'd0;
    end
    return masked;
  endfunction

  // HEADER OF A NEW TLP
  tdy_tlp_hdr_t              in_hdr;
  logic                      in_4dw;
  logic         [ PAY_W-1:0] in_len_dw;
  logic         [ PAY_W-1:0] in_pay_dw;  // payload and digest
  logic         [ REM_W-1:0] in_last_dws;  // DWs on the last output line
  logic                      in_tail;
  logic         [MASK_W-1:0] in_mask;
  tdy_tlp_hdr_t              in_out_hdr;
  logic                      in_waits;

  assign in_hdr = i_line.desc.hdr;
  assign in_4dw = tdy_fmt_is_4dw(in_hdr.dw0.fmt);

  always_comb begin
    in_len_dw = '0;
    if (tdy_fmt_has_data(in_hdr.dw0.fmt)) begin
      in_len_dw = (in_hdr.dw0.length == '0) ? PAY_W'(1024) : {1'b0, in_hdr.dw0.length};
    end
  end

  assign in_pay_dw = in_len_dw + PAY_W'(in_hdr.dw0.td);

  always_comb begin
    if (in_pay_dw[3:0] != 4'd0) begin
      in_last_dws = REM_W'(in_pay_dw[3:0]);
    end else if (in_pay_dw == '0) begin
      in_last_dws = '0;
    end else begin
      in_last_dws = REM_W'(LINE_DWORDS);
    end
  end

  // The last input line then holds the last two output lines' data, so one
  // more output line follows it.
  assign in_tail = in_last_dws <= (in_4dw ? REM_W'(LINE_DWORDS - 1 - OFF4_W)
                                          : REM_W'(LINE_DWORDS - 1 - OFF3_W));

  always_comb begin
    for (int dw = 0; dw < MASK_W; dw++) begin
      in_mask[dw] = (REM_W'(dw) < in_last_dws);
    end
  end

  always_comb begin
    in_out_hdr        = in_hdr;
    in_out_hdr.dw0.ep = in_hdr.dw0.ep || i_line.desc.poisoned;
  end

  assign in_waits = ORDERED && !(RO_PASSES && in_hdr.dw0.ro);

  // STATE
  logic                                    in_tlp_r;  // first line taken, last not yet
  logic                                    first_out_r;
  logic                                    is_4dw_r;
  logic                                    tail_r;
  logic         [   MASK_W-1:0]            mask_r;
  tdy_tlp_hdr_t                            hdr_r;
  logic         [   PORT_W-1:0]            target_r;
  logic         [   LINE_W-1:0]            hold_r;
  logic                                    tail_pend_r;
  logic                                    out_valid_r;
  tdy_tx_line_t                            out_r;
  logic         [   PORT_W-1:0]            out_target_r;
  logic         [NUM_PORTS-1:0][CNT_W-1:0] snap_r;

  logic                                    waiting;
  logic                                    out_free;
  logic                                    take;
  logic                                    emit;
  tdy_tx_line_t                            emit_line;
  logic         [   PORT_W-1:0]            emit_target;

  // OUTPUT AND INPUT HANDSHAKES
  assign waiting  = ORDERED && (snap_r != '0);
  assign o_valid  = out_valid_r && !(out_r.sop && waiting) && !i_flush;
  assign o_line   = out_r;
  assign o_target = out_target_r;
  assign out_free = !out_valid_r || (o_valid && i_ready);
  assign o_ready  = (out_free && !tail_pend_r) || i_flush;
  assign take     = i_valid && o_ready && !i_flush;

  // LINE BUILD
  always_comb begin
    emit           = 1'b0;
    emit_line      = '0;
    emit_line.peer = 1'b1;
    emit_line.hdr  = hdr_r;
    emit_target    = target_r;
    if (tail_pend_r) begin
      emit           = out_free;
      emit_line.sop  = first_out_r;
      emit_line.eop  = 1'b1;
      emit_line.data = mask_line(realign(hold_r, '0, is_4dw_r), mask_r);
    end else if (take && i_line.sop) begin
      emit           = i_line.eop;
      emit_line.sop  = 1'b1;
      emit_line.eop  = 1'b1;
      emit_line.hdr  = in_out_hdr;
      emit_line.data = mask_line(realign(i_line.data, '0, in_4dw), in_mask);
      emit_target    = i_line.desc.route[PORT_W-1:0];
    end else if (take) begin
      emit           = 1'b1;
      emit_line.sop  = first_out_r;
      emit_line.eop  = i_line.eop && !tail_r;
      emit_line.data = realign(hold_r, i_line.data, is_4dw_r);
      if (emit_line.eop) begin
        emit_line.data = mask_line(emit_line.data, mask_r);
      end
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_tlp_r     <= 1'b0;
      first_out_r  <= 1'b0;
      is_4dw_r     <= 1'b0;
      tail_r       <= 1'b0;
      mask_r       <= '0;
      hdr_r        <= '0;
      target_r     <= '0;
      tail_pend_r  <= 1'b0;
      out_valid_r  <= 1'b0;
      out_r        <= '0;
      out_target_r <= '0;
    end else begin
      if (take) begin
        in_tlp_r <= !i_line.eop;
        if (i_line.sop) begin
          is_4dw_r <= in_4dw;
          tail_r   <= in_tail;
          mask_r   <= in_mask;
          hdr_r    <= in_out_hdr;
          target_r <= i_line.desc.route[PORT_W-1:0];
        end
        tail_pend_r <= !i_line.sop && i_line.eop && tail_r;
      end else if (tail_pend_r && out_free) begin
        tail_pend_r <= 1'b0;
      end
      if (take && i_line.sop) begin
        first_out_r <= !i_line.eop;
      end else if (emit) begin
        first_out_r <= 1'b0;
      end
      if (emit) begin
        out_valid_r  <= 1'b1;
        out_r        <= emit_line;
        out_target_r <= emit_target;
      end else if (out_free) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  // Payload lines need no reset, every use follows a first line.
  always_ff @(posedge i_clk) begin
    if (take) begin
      hold_r <= i_line.data;
    end
  end

  // POSTED-WRITE WAIT
  // The first line of a read or completion counts the source's peer posted
  // writes still inside per target, then counts each one down as it leaves.
  // Writes of one source leave each target in order, so the oldest leave first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      snap_r <= '0;
    end else begin
      for (int t = 0; t < NUM_PORTS; t++) begin
        if (take && i_line.sop) begin
          snap_r[t] <= in_waits ? (i_pend[t] - CNT_W'(i_pend_done[t])) : '0;
        end else if (i_pend_done[t] && (snap_r[t] != '0)) begin
          snap_r[t] <= snap_r[t] - 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_first_line_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (i_line.sop == !in_tlp_r));

  a_peer_route :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && i_line.sop) |-> (i_line.desc.route[3:2] == 2'b10)
      && (32'(i_line.desc.route[PORT_W-1:0]) < NUM_PORTS));

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> ((o_valid && $stable(
      o_line
  ) && $stable(
      o_target
  )) || i_flush));

  for (genvar t = 0; t < NUM_PORTS; t++) begin : g_assert
    a_snap_within_pend :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) snap_r[t] <= i_pend[t]);
  end
`endif

endmodule
