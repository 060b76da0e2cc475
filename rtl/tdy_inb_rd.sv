// Inbound host reads of one port: window lookup, burst split, AXI reads into the read-return buffer.
module tdy_inb_rd
  import tdy_pkg::*;
  import tdy_inb_rd_pkg::*;
#(
    parameter int unsigned PORT = 0,  // root port number, for the Completer ID device field
    parameter int unsigned RDBUF_BYTES = 65536,  // read-return buffer, LINE_BYTES per line
    parameter int unsigned READ_SLOTS = 128
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_dl_up,
    input logic            i_contained,
    // verilator lint_off UNUSEDSIGNAL
    // Only the inbound windows, MAX_BURST and the root bus are used here.
    input tdy_glb_ctl_t    i_glb_ctl,
    input tdy_bridge_cfg_t i_bridge,
    // verilator lint_on UNUSEDSIGNAL

    // REQUESTS FROM tdy_ord_rx
    input  logic         i_host_rd_valid,
    // verilator lint_off UNUSEDSIGNAL
    // A read is one line, and only its header is used.
    input  tdy_rx_line_t i_host_rd,
    // verilator lint_on UNUSEDSIGNAL
    output logic         o_host_rd_ready,
    input  logic         i_ur_valid,
    input  tdy_rx_line_t i_ur,
    output logic         o_ur_ready,

    // AXI READ ADDRESS AND DATA
    output logic           o_ar_valid,
    output tdy_axi_req_t   o_ar,
    input  logic           i_ar_ready,
    input  logic           i_r_valid,
    input  tdy_axi_rbeat_t i_r,

    // COMPLETIONS
    output logic         o_txc_valid,
    output tdy_tx_line_t o_txc,
    input  logic         i_txc_ready,

    output logic         o_idle,
    output tdy_err_evt_t o_err_evt
);

  localparam int unsigned RD_LINES = RDBUF_BYTES / LINE_BYTES;
  localparam int unsigned LINE_IDX_W = $clog2(RD_LINES);
  localparam int unsigned LPTR_W = LINE_IDX_W + 1;
  localparam int unsigned SLOT_W = $clog2(READ_SLOTS);
  localparam int unsigned SPTR_W = SLOT_W + 1;
  // A request enters the builder's queue with its last AR, so one entry per
  // slot lets every slot carry a one-burst request.
  localparam int unsigned REQ_DEPTH = READ_SLOTS;

  // REQUEST INTAKE
  logic        down_r;
  logic        head_valid;
  tdy_rd_req_t head;
  logic        head_dead;
  logic        head_pop;
  logic        req_idle;

  tdy_inb_rd_req u_req (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dl_up        (i_dl_up),
      .i_contained    (i_contained),
      .i_in_win       (i_glb_ctl.in_win),
      .i_host_rd_valid(i_host_rd_valid),
      .i_host_rd_sop  (i_host_rd.sop),
      .i_host_rd_hdr  (i_host_rd.desc.hdr),
      .o_host_rd_ready(o_host_rd_ready),
      .o_head_valid   (head_valid),
      .o_head         (head),
      .o_head_dead    (head_dead),
      .i_head_pop     (head_pop),
      .o_down         (down_r),
      .o_idle         (req_idle)
  );

  // BURST SPLIT
  logic            [     SPTR_W-1:0] scan_ptr;
  logic            [     LPTR_W-1:0] line_tail;
  logic            [     SPTR_W-1:0] slot_head;
  logic            [     LPTR_W-1:0] line_head;
  logic                              issue;
  logic            [     SLOT_W-1:0] issue_slot;
  logic            [     LPTR_W-1:0] issue_line;
  logic            [BURST_LEN_W-1:0] issue_len;
  logic                              cq_push;
  tdy_rd_cpl_req_t                   cq_req;
  logic                              cq_ready;
  logic                              split_idle;

  tdy_inb_rd_split #(
      .RD_LINES  (RD_LINES),
      .READ_SLOTS(READ_SLOTS)
  ) u_split (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_max_burst (i_glb_ctl.max_burst),
      .i_head_valid(head_valid),
      .i_head      (head),
      .i_head_dead (head_dead),
      .o_head_pop  (head_pop),
      .i_scan_ptr  (scan_ptr),
      .i_line_tail (line_tail),
      .o_slot_head (slot_head),
      .o_line_head (line_head),
      .o_issue     (issue),
      .o_issue_slot(issue_slot),
      .o_issue_line(issue_line),
      .o_issue_len (issue_len),
      .o_ar_valid  (o_ar_valid),
      .o_ar        (o_ar),
      .i_ar_ready  (i_ar_ready),
      .o_req_valid (cq_push),
      .o_req       (cq_req),
      .i_req_ready (cq_ready),
      .o_idle      (split_idle)
  );

  // SLOT TABLE
  logic              r_valid;
  logic [SLOT_W-1:0] r_slot;
  logic              r_last;
  logic              r_err;
  logic [LPTR_W-1:0] r_line;
  logic [LPTR_W-1:0] done_line_r;
  logic              err_pending_r;
  logic [LPTR_W-1:0] err_line_r;
  logic              err_clear;
  logic              slot_idle;

  tdy_inb_rd_slot #(
      .RD_LINES  (RD_LINES),
      .READ_SLOTS(READ_SLOTS)
  ) u_slot (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue      (issue),
      .i_issue_slot (issue_slot),
      .i_issue_line (issue_line),
      .i_issue_len  (issue_len),
      .i_slot_head  (slot_head),
      .i_r_valid    (r_valid),
      .i_r_slot     (r_slot),
      .i_r_last     (r_last),
      .i_r_err      (r_err),
      .o_r_line     (r_line),
      .o_scan_ptr   (scan_ptr),
      .o_done_line  (done_line_r),
      .o_err_pending(err_pending_r),
      .o_err_line   (err_line_r),
      .i_err_clear  (err_clear),
      .o_idle       (slot_idle)
  );

  // R INTAKE AND READ-RETURN BUFFER
  logic                  rd_en;
  logic [LINE_IDX_W-1:0] rd_addr;
  logic [    LINE_W-1:0] rd_data;

  tdy_inb_rd_rbeat #(
      .RD_LINES  (RD_LINES),
      .READ_SLOTS(READ_SLOTS)
  ) u_rbeat (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_r_valid(i_r_valid),
      .i_r      (i_r),
      .o_r_valid(r_valid),
      .o_r_slot (r_slot),
      .o_r_last (r_last),
      .o_r_err  (r_err),
      .i_r_line (r_line),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // COMPLETIONS
  logic cpl_idle;

  tdy_inb_cplgen #(
      .PORT     (PORT),
      .RD_LINES (RD_LINES),
      .REQ_DEPTH(REQ_DEPTH)
  ) u_cplgen (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_down       (down_r),
      .i_root_bus   (i_glb_ctl.root_bus),
      .i_mps        (i_bridge.mps),
      .i_req_valid  (cq_push),
      .i_req        (cq_req),
      .o_req_ready  (cq_ready),
      .i_ur_valid   (i_ur_valid),
      .i_ur         (i_ur),
      .o_ur_ready   (o_ur_ready),
      .i_done_line  (done_line_r),
      .i_err_pending(err_pending_r),
      .i_err_line   (err_line_r),
      .o_err_clear  (err_clear),
      .o_line_tail  (line_tail),
      .o_rd_en      (rd_en),
      .o_rd_addr    (rd_addr),
      .i_rd_data    (rd_data),
      .o_txc_valid  (o_txc_valid),
      .o_txc        (o_txc),
      .i_txc_ready  (i_txc_ready),
      .o_idle       (cpl_idle),
      .o_err_evt    (o_err_evt)
  );

  assign o_idle = req_idle && split_idle && slot_idle && !r_valid && cpl_idle;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_ar_when_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> i_dl_up && !i_contained);

  a_no_live_push_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cq_push && (!i_dl_up || i_contained) |-> cq_req.dead);

  a_done_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (done_line_r - line_tail) <= (line_head - line_tail));
`endif

endmodule
