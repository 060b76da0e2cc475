// Request input of the tag table: head and skid registers, and the completion fields a request implies.
module tdy_tag_req
  import tdy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_np_valid,
    input  tdy_np_req_t i_np,
    output logic        o_np_ready,

    input  logic              i_take,        // the head leaves this cycle
    output logic              o_head_valid,
    output tdy_np_req_t       o_head,
    output logic              o_held_nxt,    // a request is held in the next cycle
    output logic        [6:0] o_next_lines,  // lines of the request behind the head

    output logic            o_req_read,       // completions carry data
    output logic            o_req_mem,
    output logic [BCNT_W:0] o_req_bytes,
    output logic [     6:0] o_req_lower_addr
);

  localparam int unsigned LINES = 64;  // completion buffer
  localparam int unsigned LINE_CNT_W = 7;

  // INPUT REGISTERS
  logic        ready_r;
  logic        head_valid_r;
  tdy_np_req_t head_r;
  logic        skid_valid_r;
  tdy_np_req_t skid_r;
  logic        head_valid_nxt;
  tdy_np_req_t head_nxt;
  logic        skid_valid_nxt;
  tdy_np_req_t skid_nxt;
  logic        np_take;

  assign np_take = i_np_valid && ready_r;

  always_comb begin
    head_valid_nxt = head_valid_r;
    head_nxt = head_r;
    skid_valid_nxt = skid_valid_r;
    skid_nxt = skid_r;
    if (!head_valid_r || i_take) begin
      if (skid_valid_r) begin
        head_valid_nxt = 1'b1;
        head_nxt = skid_r;
        skid_valid_nxt = np_take;
        skid_nxt = i_np;
      end else begin
        head_valid_nxt = np_take;
        head_nxt = i_np;
      end
    end else if (np_take) begin
      skid_valid_nxt = 1'b1;
      skid_nxt = i_np;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      head_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      ready_r <= !skid_valid_nxt;
      head_valid_r <= head_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r <= head_nxt;
    skid_r <= skid_nxt;
  end

  assign o_np_ready = ready_r;
  assign o_head_valid = head_valid_r;
  assign o_head = head_r;
  assign o_held_nxt = head_valid_nxt || skid_valid_nxt;
  assign o_next_lines = skid_valid_r ? skid_r.lines : i_np.lines;

  // REQUEST DECODE
  tdy_tlp_hdr_t            req_hdr;
  logic         [     3:0] first_be;
  logic         [     3:1] last_be;  // bit 0 is implied when Length is above 1
  logic                    req_read;
  logic                    req_mem;
  logic         [ LEN_W:0] req_dwords;
  logic         [     1:0] first_skip;
  logic         [     1:0] last_skip;
  logic         [     1:0] first_last;
  logic         [     6:2] req_addr_low;
  logic         [BCNT_W:0] req_bytes;
  logic         [     6:0] req_lower_addr;

  assign req_hdr = head_r.hdr;
  assign first_be = req_hdr.dw1[3:0];
  assign last_be = req_hdr.dw1[7:5];
  assign req_read = head_r.lines != '0;
  assign req_mem = req_hdr.dw0.typ == TYPE_MEM;
  assign req_dwords = (req_hdr.dw0.length == '0) ? (LEN_W + 1)'(1 << LEN_W) :
      {1'b0, req_hdr.dw0.length};
  assign req_addr_low = tdy_fmt_is_4dw(req_hdr.dw0.fmt) ? req_hdr.dw3[6:2] : req_hdr.dw2[6:2];

  always_comb begin
    first_skip = 2'd0;
    if (!first_be[0]) begin
      first_skip = first_be[1] ? 2'd1 : first_be[2] ? 2'd2 : first_be[3] ? 2'd3 : 2'd0;
    end
    last_skip  = last_be[3] ? 2'd0 : last_be[2] ? 2'd1 : last_be[1] ? 2'd2 : 2'd3;
    first_last = first_be[3] ? 2'd3 : first_be[2] ? 2'd2 : first_be[1] ? 2'd1 : 2'd0;
  end

  // Byte Count and Lower Address the first completion must carry
  always_comb begin
    if (!(req_mem && req_read)) begin
      req_bytes = (BCNT_W + 1)'(4);
      req_lower_addr = '0;
    end else begin
      req_lower_addr = {req_addr_low[6:2], first_skip};
      if (req_dwords == (LEN_W + 1)'(1)) begin
        if (first_be == 4'b0000) begin
          req_bytes = (BCNT_W + 1)'(1);
        end else begin
          req_bytes = (BCNT_W + 1)'(first_last - first_skip) + (BCNT_W + 1)'(1);
        end
      end else begin
        req_bytes = (BCNT_W + 1)'({req_dwords, 2'b00}) - (BCNT_W + 1)'(first_skip) -
            (BCNT_W + 1)'(last_skip);
      end
    end
  end

  assign o_req_read = req_read;
  assign o_req_mem = req_mem;
  assign o_req_bytes = req_bytes;
  assign o_req_lower_addr = req_lower_addr;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_np_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_np_valid && !o_np_ready |=> i_np_valid && $stable(
      i_np
  ));

  a_np_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_np_valid |-> i_np.lines <= LINE_CNT_W'(LINES));

  a_mem_read_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r && req_mem && req_read |-> head_r.lane == req_lower_addr[5:0]);
`endif

  // Invariants of the tag proof, one expression each, also run in simulation
`ifdef FORMAL
  `define TDY_TAG_REQ_PROOF
`elsif SYNTHESIS
`else
  `define TDY_TAG_REQ_PROOF
`endif
`ifdef TDY_TAG_REQ_PROOF
  a_skid_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !skid_valid_r || (head_valid_r && !ready_r));
  `undef TDY_TAG_REQ_PROOF
`endif

endmodule
