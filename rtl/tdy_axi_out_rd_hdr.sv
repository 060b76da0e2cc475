// Second split stage, which builds the request header, the R description and local reads.
module tdy_axi_out_rd_hdr
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned LRD_DEPTH = 2,
    localparam int unsigned LRD_COUNT_W = $clog2(LRD_DEPTH + 1),
    localparam int unsigned REQ_W = 2 + 4 + 6 + HDR_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input tdy_glb_ctl_t i_glb_ctl,

    // SPLIT STAGE 1
    input logic                       i_p1_valid,
    input logic         [TRACK_W-1:0] i_p1_entry,
    input tdy_out_cmd_t               i_p1_cmd,
    input logic         [ PAGE_W-1:0] i_p1_start,
    input logic         [   PAGE_W:0] i_p1_end,
    input logic                       i_p1_last,
    input logic                       i_p1_local,

    // REQUEST TO THE ISSUE LISTS
    output logic               o_issue,
    output logic [  REQ_W-1:0] o_issue_req,
    output logic [BEATS_W-1:0] o_beats,

    // LOCAL READS
    output logic                            o_lrd_valid,
    output logic          [    TRACK_W-1:0] o_lrd_entry,
    output tdy_lcfg_req_t                   o_lrd,
    output logic          [     PORT_W-1:0] o_lrd_port,
    input  logic                            i_lrd_ready,
    output logic          [LRD_COUNT_W-1:0] o_lrd_count,

    // REFUSAL DESCRIBED IN PLACE OF ITS ENTRY
    input logic                         i_redo_valid,
    input logic           [TRACK_W-1:0] i_redo_entry,
    input tdy_out_rinfo_t               i_redo_rinfo,

    // R DESCRIPTION
    output logic                         o_rinfo_we,
    output logic           [TRACK_W-1:0] o_rinfo_entry,
    output tdy_out_rinfo_t               o_rinfo
);

  // HEADER AND DESCRIPTION
  logic           [    PAGE_W-1:0] first_byte;
  logic           [    PAGE_W-1:0] last_byte;
  logic           [    PAGE_W-1:0] first_aligned;
  logic           [     LEN_W-1:0] length;
  logic           [           3:0] first_be;
  logic           [           3:0] last_be;
  logic           [           3:0] lines;
  logic           [   BEATS_W-1:0] beats;
  logic           [AXI_ADDR_W-1:0] req_addr;
  logic                            sends_tlp;
  logic                            is_cfg;
  tdy_np_req_t                     req;
  tdy_out_rinfo_t                  rinfo;
  logic           [          15:0] requester_id;

  always_comb begin
    first_byte = i_p1_start;
    last_byte = PAGE_W'(i_p1_end - 1'b1);
    first_aligned = first_byte & ~(PAGE_W'(7'd1 << i_p1_cmd.size) - 1'b1);
    length = LEN_W'(last_byte[PAGE_W-1:2] - first_byte[PAGE_W-1:2]) + 1'b1;
    first_be = 4'b1111 << first_byte[1:0];
    last_be = 4'b1111 >> (2'd3 - last_byte[1:0]);
    if (first_byte[PAGE_W-1:2] == last_byte[PAGE_W-1:2]) begin
      first_be = first_be & last_be;
      last_be  = 4'b0000;
    end
    lines = 4'(last_byte[PAGE_W-1:6] - first_byte[PAGE_W-1:6]) + 1'b1;
    beats = BEATS_W'((last_byte - first_aligned) >> i_p1_cmd.size) + 1'b1;
    req_addr = {i_p1_cmd.addr[AXI_ADDR_W-1:PAGE_W], first_byte};
    sends_tlp = i_p1_cmd.kind inside {KIND_MEM, KIND_IO, KIND_CFG0, KIND_CFG1};
    is_cfg = i_p1_cmd.kind inside {KIND_CFG0, KIND_CFG1};
    requester_id = tdy_out_rid(i_glb_ctl.root_bus, i_p1_cmd.port);

    req = '0;
    req.track = i_p1_entry;
    req.is_cfg = is_cfg;
    req.vid_read = is_cfg && (first_byte[PAGE_W-1:2] == '0) && (first_be[1:0] == 2'b11);
    req.lines[3:0] = lines;
    req.lane = first_byte[5:0];
    req.hdr =
        tdy_out_req_hdr(i_p1_cmd.kind, req_addr, length, first_be, last_be, requester_id, 1'b0);

    rinfo = '0;
    rinfo.port = i_p1_cmd.port;
    rinfo.kind = i_p1_cmd.kind;
    rinfo.cfg_class = i_p1_cmd.cfg_class;
    rinfo.resp = i_p1_cmd.resp;
    rinfo.ones = i_p1_cmd.ones;
    rinfo.addr = first_byte;
    rinfo.size = i_p1_cmd.size;
    rinfo.beats = beats;
    rinfo.last = i_p1_last;
    rinfo.tlp = sends_tlp;
  end

  assign o_issue     = i_p1_valid && sends_tlp;
  assign o_issue_req = {req.is_cfg, req.vid_read, lines, req.lane, req.hdr};
  assign o_beats     = beats;

  // LOCAL READS
  tdy_lcfg_req_t lrd_req;

  always_comb begin
    lrd_req = '0;
    lrd_req.dw_addr = first_byte[PAGE_W-1:2];
    lrd_req.be = first_be;
  end

  // Unused FIFO outputs are left open
  // verilator lint_off PINCONNECTEMPTY
  tdy_fifo #(
      .WIDTH(TRACK_W + PORT_W + $bits(tdy_lcfg_req_t)),
      .DEPTH(LRD_DEPTH)
  ) u_lrd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_p1_valid && i_p1_local),
      .i_push_data ({i_p1_entry, i_p1_cmd.port, lrd_req}),
      .o_push_ready(),
      .o_pop_valid (o_lrd_valid),
      .o_pop_data  ({o_lrd_entry, o_lrd_port, o_lrd}),
      .i_pop_ready (i_lrd_ready),
      .o_count     (o_lrd_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // R DESCRIPTION
  // The splitter stops while a refusal is read out, so the split stage is
  // idle when the refusal's description is written
  assign o_rinfo_we    = i_p1_valid || i_redo_valid;
  assign o_rinfo_entry = i_redo_valid ? i_redo_entry : i_p1_entry;
  assign o_rinfo       = i_redo_valid ? i_redo_rinfo : rinfo;

  // Fields of the shared structs that the read side does not need
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{i_glb_ctl, i_p1_cmd.len, req.track, req.lines, req.data};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // ASSERTIONS
  // The description RAM has one write port
  a_redo_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_redo_valid |-> !i_p1_valid);

  a_lrd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_p1_valid && i_p1_local |-> 32'(o_lrd_count) < LRD_DEPTH);
`endif

endmodule
