// Posted write line stage: line issue, realign and the per-port output registers.
module tdy_axi_out_wpack_line
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter  int unsigned NUM_PORTS   = 4,
    localparam int unsigned BANK_ADDR_W = $clog2(WPACK_BEATS / 2)
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [7:0] i_root_bus,

    // DESCRIPTORS
    input  logic           i_desc_valid,
    input  tdy_out_wdesc_t i_desc,
    output logic           o_desc_pop,

    // BEAT BUFFER
    output logic                        o_bank_read,
    output logic [1:0][BANK_ADDR_W-1:0] o_read_row,
    input  logic [1:0][     LINE_W-1:0] i_bank_data,
    output logic [1:0]                  o_free,       // beats freed this cycle

    // POSTED QUEUES
    output logic         [NUM_PORTS-1:0] o_txp_valid,
    output tdy_tx_line_t [NUM_PORTS-1:0] o_txp,
    input  logic         [NUM_PORTS-1:0] i_txp_ready,

    // BURSTS QUEUED
    output logic [NUM_PORTS-1:0]               o_done_valid,
    output logic [NUM_PORTS-1:0][B_SLOT_W-1:0] o_done_slot
);

  localparam int unsigned DW_IDX_W = $clog2(LINE_DWORDS);
  localparam int unsigned BUF_PTR_W = $clog2(WPACK_BEATS);

  // LINE ISSUE
  // Line n of a TLP takes beats rd_ptr and rd_ptr + 1. Beats before the last
  // one of the TLP are freed line by line, and the last one is kept when the
  // next TLP starts in it.
  logic         [    BUF_PTR_W-1:0] rd_ptr_r;
  logic         [WPACK_LINES_W-1:0] line_r;
  logic                             issue;
  logic                             issue_last;
  logic         [              1:0] advance;
  logic                             r_ready;
  tdy_tlp_hdr_t                     issue_hdr;

  assign issue         = i_desc_valid && r_ready;
  assign issue_last    = i_desc.marker || (line_r == i_desc.lines - 1'b1);
  assign o_desc_pop    = issue && issue_last;
  assign o_bank_read   = issue && !i_desc.marker;

  // The odd pointer reads the next beat from the even bank one row up
  assign o_read_row[0] = rd_ptr_r[BUF_PTR_W-1:1] + BANK_ADDR_W'(rd_ptr_r[0]);
  assign o_read_row[1] = rd_ptr_r[BUF_PTR_W-1:1];

  always_comb begin
    if (i_desc.marker) begin
      advance = 2'd0;
    end else if (issue_last) begin
      advance = 2'(i_desc.span - WPACK_SPAN_W'(i_desc.lines)) + 2'(!i_desc.shared);
    end else begin
      advance = 2'd1;
    end
    o_free = issue ? advance : 2'd0;
    issue_hdr = tdy_out_req_hdr(
      KIND_MEM,
      {
        i_desc.addr_hi, i_desc.first, 2'b00
      },
      i_desc.length,
      i_desc.first_be,
      i_desc.last_be,
      tdy_out_rid(
        i_root_bus, i_desc.port
      ),
      1'b1
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r   <= '0;
      rd_ptr_r <= '0;
    end else if (issue) begin
      line_r   <= issue_last ? '0 : line_r + 1'b1;
      rd_ptr_r <= rd_ptr_r + BUF_PTR_W'(advance);
    end
  end

  // REALIGN STAGE
  logic                        r_valid_r;
  logic                        r_marker_r;
  logic         [  PORT_W-1:0] r_port_r;
  logic         [B_SLOT_W-1:0] r_slot_r;
  logic                        r_sop_r;
  logic                        r_eop_r;
  logic                        r_bdone_r;
  logic         [DW_IDX_W-1:0] r_shift_r;
  logic                        r_odd_r;  // the first beat of the line is in the odd bank
  tdy_tlp_hdr_t                r_hdr_r;
  logic                        r_go;

  assign r_ready = !r_valid_r || r_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else if (r_ready) begin
      r_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      r_marker_r <= i_desc.marker;
      r_port_r   <= i_desc.port;
      r_slot_r   <= i_desc.slot;
      r_sop_r    <= (line_r == '0);
      r_eop_r    <= issue_last;
      r_bdone_r  <= i_desc.bdone && issue_last;
      r_shift_r  <= i_desc.first[DW_IDX_W-1:0];
      r_odd_r    <= rd_ptr_r[0];
      r_hdr_r    <= issue_hdr;
    end
  end

  // Lane i takes DW shift + i of the pair of beats
  logic [LINE_W-1:0] low_beat;
  logic [LINE_W-1:0] high_beat;
  logic [LINE_W-1:0] line_data;

  assign low_beat  = r_odd_r ? i_bank_data[1] : i_bank_data[0];
  assign high_beat = r_odd_r ? i_bank_data[0] : i_bank_data[1];

  always_comb begin
    for (int unsigned i = 0; i < LINE_DWORDS; i++) begin
      line_data[32*i+:32] = '0;
      for (int unsigned k = 0; k < LINE_DWORDS; k++) begin
        if (r_shift_r == DW_IDX_W'(k)) begin
          if (i + k < LINE_DWORDS) begin
            line_data[32*i+:32] = low_beat[32*(i+k)+:32];
          end else begin
            line_data[32*i+:32] = high_beat[32*(i+k-LINE_DWORDS)+:32];
          end
        end
      end
    end
  end

  // POSTED OUTPUT REGISTERS
  // A marker waits for an empty register, so its done event never meets the
  // done event of an accepted line on the same port.
  tdy_tx_line_t                 txp_r       [NUM_PORTS];
  logic         [NUM_PORTS-1:0] txp_valid_r;
  logic         [NUM_PORTS-1:0] txp_bdone_r;
  logic         [ B_SLOT_W-1:0] txp_slot_r  [NUM_PORTS];
  logic         [NUM_PORTS-1:0] txp_free;
  logic                         r_port_free;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      txp_free[p] = !txp_valid_r[p] || i_txp_ready[p];
    end
    r_port_free = r_marker_r ? !txp_valid_r[r_port_r] : txp_free[r_port_r];
  end

  assign r_go = r_valid_r && r_port_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txp_valid_r <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (i_txp_ready[p]) begin
          txp_valid_r[p] <= 1'b0;
        end
        if (r_go && !r_marker_r && (r_port_r == PORT_W'(p))) begin
          txp_valid_r[p] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (r_go && !r_marker_r && (r_port_r == PORT_W'(p))) begin
        txp_r[p].sop   <= r_sop_r;
        txp_r[p].eop   <= r_eop_r;
        txp_r[p].peer  <= 1'b0;
        txp_r[p].cut   <= 1'b0;
        txp_r[p].hdr   <= r_hdr_r;
        txp_r[p].data  <= line_data;
        txp_bdone_r[p] <= r_bdone_r;
        txp_slot_r[p]  <= r_slot_r;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic marker_here;
      marker_here = r_go && r_marker_r && (r_port_r == PORT_W'(p));
      o_txp_valid[p] = txp_valid_r[p];
      o_txp[p] = txp_r[p];
      o_done_valid[p] = (txp_valid_r[p] && i_txp_ready[p] && txp_bdone_r[p]) || marker_here;
      o_done_slot[p] = marker_here ? r_slot_r : txp_slot_r[p];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_done_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_go && r_marker_r |-> !txp_valid_r[r_port_r]);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    logic in_tlp_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        in_tlp_r <= 1'b0;
      end else if (o_txp_valid[p] && i_txp_ready[p]) begin
        in_tlp_r <= !o_txp[p].eop;
      end
    end

    a_txp_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_txp_valid[p] && !i_txp_ready[p] |=> o_txp_valid[p] && $stable(
        o_txp[p]
    ));

    a_txp_framing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_txp_valid[p] |-> (o_txp[p].sop == !in_tlp_r));
  end
`endif

endmodule
