// Request forwarding of the tag table: the transmit register and the CRS retry sender with its header RAM.
module tdy_tag_fwd
  import tdy_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = TAG_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // new request, tagged
    input logic                           i_alloc,
    input logic         [TAG_ENTRY_W-1:0] i_alloc_idx,
    input logic                           i_alloc_cfg,  // kept for a CRS retry
    input tdy_tlp_hdr_t                   i_alloc_hdr,
    input logic         [           31:0] i_alloc_data,

    // retry requests
    input  logic [NUM_ENTRIES-1:0] i_resend,
    input  logic                   i_flush_busy,
    input  logic                   i_upd_valid,
    input  logic [TAG_ENTRY_W-1:0] i_upd_idx,
    output logic                   o_resend_send,  // a retry leaves this cycle
    output logic [TAG_ENTRY_W-1:0] o_resend_idx,
    output logic                   o_out_free,     // the transmit register can load

    // to tdy_ord_tx
    output logic         o_txn_valid,
    output tdy_tx_line_t o_txn,
    input  logic         i_txn_ready
);

  localparam int unsigned ENTRY_W = TAG_ENTRY_W;
  localparam int unsigned RETRY_W = 128;  // header DW0 to DW2 and one data DW

  // RETRY SENDER
  logic                       rs2_valid_r;
  logic         [ENTRY_W-1:0] rs2_idx_r;
  logic                       rs_start;
  logic         [ENTRY_W-1:0] rs_pick;
  logic                       rs_send;
  logic                       out_free;
  logic         [RETRY_W-1:0] retry_rdata;
  logic         [RETRY_W-1:0] retry_wdata;
  logic                       txn_valid_r;
  tdy_tlp_hdr_t               txn_hdr_r;
  logic         [       31:0] txn_data_r;

  assign out_free = !txn_valid_r || i_txn_ready;

  always_comb begin
    rs_pick = '0;
    for (int e = NUM_ENTRIES - 1; e >= 0; e--) begin
      if (i_resend[e]) begin
        rs_pick = ENTRY_W'(e);
      end
    end
  end

  assign rs_start = !rs2_valid_r && (|i_resend) && !i_flush_busy;
  assign rs_send = rs2_valid_r && i_resend[rs2_idx_r] && out_free && !i_flush_busy &&
      !(i_upd_valid && i_upd_idx == rs2_idx_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rs2_valid_r <= 1'b0;
      rs2_idx_r   <= '0;
    end else if (rs_start) begin
      rs2_valid_r <= 1'b1;
      rs2_idx_r   <= rs_pick;
    end else if (rs_send || (rs2_valid_r && !i_resend[rs2_idx_r])) begin
      rs2_valid_r <= 1'b0;
    end
  end

  assign retry_wdata = {i_alloc_hdr.dw0, i_alloc_hdr.dw1, i_alloc_hdr.dw2, i_alloc_data};

  tdy_ram_1r1w #(
      .WIDTH(RETRY_W),
      .DEPTH(TAG_ENTRIES)
  ) u_retry_ram (
      .i_clk  (i_clk),
      .i_we   (i_alloc && i_alloc_cfg),
      .i_waddr(i_alloc_idx),
      .i_wdata(retry_wdata),
      .i_re   (rs_start),
      .i_raddr(rs_pick),
      .o_rdata(retry_rdata)
  );

  assign o_resend_send = rs_send;
  assign o_resend_idx = rs2_idx_r;
  assign o_out_free = out_free;

  // TRANSMIT REGISTER
  // Only the header and one data DW are held. The line is built at the output.
  tdy_tlp_hdr_t        txn_hdr_nxt;
  logic         [31:0] txn_data_nxt;

  always_comb begin
    if (rs_send) begin
      txn_hdr_nxt.dw0 = tdy_hdr_dw0_t'(retry_rdata[127:96]);
      txn_hdr_nxt.dw1 = retry_rdata[95:64];
      txn_hdr_nxt.dw2 = retry_rdata[63:32];
      txn_hdr_nxt.dw3 = '0;
      txn_data_nxt    = retry_rdata[31:0];
    end else begin
      txn_hdr_nxt  = i_alloc_hdr;
      txn_data_nxt = i_alloc_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txn_valid_r <= 1'b0;
    end else if (out_free) begin
      txn_valid_r <= rs_send || i_alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free && (rs_send || i_alloc)) begin
      txn_hdr_r  <= txn_hdr_nxt;
      txn_data_r <= txn_data_nxt;
    end
  end

  always_comb begin
    o_txn      = '0;
    o_txn.sop  = 1'b1;
    o_txn.eop  = 1'b1;
    o_txn.hdr  = txn_hdr_r;
    o_txn.data = LINE_W'(txn_data_r);
  end

  assign o_txn_valid = txn_valid_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_txn_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_txn_valid && !i_txn_ready |=> o_txn_valid && $stable(
      o_txn
  ));

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rs_send && i_alloc));
`endif

endmodule
