// Types and byte-range helpers of the inbound read path.
package tdy_inb_rd_pkg;
  import tdy_pkg::*;

  localparam int unsigned PAGE_W = AXI_ADDR_W - 12;  // AXI address above the 4 KB offset
  localparam int unsigned OFF_W = 12;  // byte offset inside the 4 KB page
  localparam int unsigned END_W = 13;  // exclusive end offset, up to 4096
  localparam int unsigned REQ_LINES_W = 7;  // buffer lines of one request, up to 64
  localparam int unsigned BURST_LINES_W = 4;  // buffer lines of one burst, up to 8
  localparam int unsigned BURST_LEN_W = 3;  // lines of a burst, minus 1

  // Bytes a read returns, [start, stop) inside its 4 KB page
  typedef struct packed {
    logic [OFF_W-1:0] start;
    logic [END_W-1:0] stop;
    logic             zero;   // Length 1 with First BE 0000b
  } tdy_rd_span_t;

  // Read request between the splitter and the completion builder
  typedef struct packed {
    logic [OFF_W-1:0]       start;
    logic [END_W-1:0]       stop;
    logic [REQ_LINES_W-1:0] lines;  // read-return lines reserved
    logic                   zero;
    logic                   ur;     // no inbound window hits any more
    logic                   dead;   // received on a lost link, discard
    tdy_tlp_hdr_t           hdr;
  } tdy_rd_cpl_req_t;

  // Read request between the window stage and the splitter
  typedef struct packed {
    logic [PAGE_W-1:0] page;
    tdy_rd_cpl_req_t   cpl;
  } tdy_rd_req_t;

  // verilator lint_off UNUSEDSIGNAL
  // The helpers take whole headers and offsets and read only some fields.
  // Address of the first DW of a memory request, 3DW or 4DW header
  function automatic logic [AXI_ADDR_W-1:0] tdy_rd_addr(input tdy_tlp_hdr_t hdr);
    logic [AXI_ADDR_W-1:0] addr;
    if (tdy_fmt_is_4dw(hdr.dw0.fmt)) begin
      addr = {hdr.dw2, hdr.dw3[31:2], 2'b00};
    end else begin
      addr = {32'd0, hdr.dw2[31:2], 2'b00};
    end
    return addr;
  endfunction

  // Byte range of a memory read from its Length and byte enables. Byte Count
  // of the first completion is stop - start, as the base specification
  // computes it, and the first byte's address gives the Lower Address.
  function automatic tdy_rd_span_t tdy_rd_span(input tdy_tlp_hdr_t hdr);
    tdy_rd_span_t span;
    tdy_req_dw1_t dw1;
    logic [OFF_W-1:0] dw_start;
    logic [END_W-1:0] len_bytes;
    tdy_be_skip_t skip;

    dw1 = tdy_req_dw1_t'(hdr.dw1);
    dw_start = {tdy_rd_addr(hdr) [11:2], 2'b00};
    len_bytes = (hdr.dw0.length == '0) ? END_W'(4096) : {1'b0, hdr.dw0.length, 2'b00};
    skip = tdy_be_skip(hdr.dw0.length, dw1.first_be, dw1.last_be);

    span.zero = skip.zero;
    if (span.zero) begin
      span.start = dw_start;
      span.stop  = {1'b0, dw_start} + END_W'(1);
    end else begin
      span.start = dw_start | OFF_W'(skip.head_skip);
      span.stop  = {1'b0, dw_start} + len_bytes - END_W'(skip.tail_skip);
    end
    return span;
  endfunction

  // 64-byte lines touched by [start, stop), stop > start
  function automatic logic [REQ_LINES_W-1:0] tdy_rd_lines(input logic [OFF_W-1:0] start,
                                                          input logic [END_W-1:0] stop);
    logic [END_W-7:0] last_line;
    last_line = (END_W - 6)'((stop - END_W'(1)) >> 6);
    return REQ_LINES_W'(last_line - {1'b0, start[OFF_W-1:6]} + 1'b1);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
