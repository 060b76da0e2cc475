// Completions that answer the peer reads a target port can no longer take.
module tdy_p2p_ans
  import tdy_pkg::*;
  import tdy_p2p_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned TARGET = 0,
    parameter int unsigned HELD = 16  // reported reads held per target
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic            [          7:0] i_root_bus,
    input tdy_bridge_cfg_t [NUM_PORTS-1:0] i_bridge,
    input logic                            i_contained,  // of the target
    input logic                            i_cpl_ca,     // of the target

    // REQUESTS TO ANSWER
    input  logic         i_drop_valid,    // reported by the target's NP queue, no ready
    input  tdy_tlp_hdr_t i_drop,
    input  logic         i_refuse_valid,  // refused at the target's NP merge
    input  tdy_tlp_hdr_t i_refuse,
    output logic         o_refuse_ready,

    // COMPLETION TO THE REQUESTER'S PORT
    output logic                      o_valid,
    output tdy_tx_line_t              o_line,
    output logic         [PORT_W-1:0] o_dest,
    input  logic                      i_ready,

    output logic o_done,  // completion handed on, or dropped for want of a port
    output logic o_held_empty,
    output logic o_busy
);

  localparam int unsigned COUNT_W = $clog2(HELD + 1);

  // Byte Count and Lower Address of the first completion of a memory read,
  // so the whole request counts and the address of its first byte
  function automatic tdy_tlp_hdr_t cpl_hdr(input tdy_p2p_read_t read, input logic [15:0] cid,
                                           input tdy_cpl_status_e status);
    tdy_tlp_hdr_t              hdr;
    tdy_cpl_dw1_t              dw1;
    tdy_cpl_dw2_t              dw2;
    tdy_be_skip_t              skip;
    logic         [BCNT_W-1:0] len_bytes;  // 4096 wraps to 0
    logic         [BCNT_W-1:0] byte_count;

    skip = tdy_be_skip(read.length, read.first_be, read.last_be);
    len_bytes = {read.length, 2'b00};
    byte_count = skip.zero ? BCNT_W'(1)
        : (len_bytes - BCNT_W'(skip.head_skip) - BCNT_W'(skip.tail_skip));

    hdr = '0;
    hdr.dw0.fmt = FMT_3DW;
    hdr.dw0.typ = TYPE_CPL;
    hdr.dw0.tc = read.tc;
    hdr.dw0.tag9 = read.tag9;
    hdr.dw0.tag8 = read.tag8;
    hdr.dw0.ro = read.ro;
    hdr.dw0.ns = read.ns;
    dw1.completer_id = cid;
    dw1.status = status;
    dw1.bcm = 1'b0;
    dw1.byte_count = byte_count;
    dw2.requester_id = read.requester_id;
    dw2.tag = read.tag;
    dw2.rsvd = 1'b0;
    dw2.lower_addr = {read.addr, skip.zero ? 2'b00 : skip.head_skip};
    hdr.dw1 = dw1;
    hdr.dw2 = dw2;
    return hdr;
  endfunction

  // HELD HEADERS
  logic                        held_valid;
  tdy_p2p_read_t               held_head;
  logic                        held_pop;
  logic                        held_push_ready;
  logic          [COUNT_W-1:0] held_count;

  tdy_fifo #(
      .WIDTH($bits(tdy_p2p_read_t)),
      .DEPTH(HELD)
  ) u_held (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_drop_valid),
      .i_push_data (tdy_p2p_read(i_drop)),
      .o_push_ready(held_push_ready),
      .o_pop_valid (held_valid),
      .o_pop_data  (held_head),
      .i_pop_ready (held_pop),
      .o_count     (held_count)
  );

  // COMPLETION BUILD
  // Held reads go first: no new read is handed to the target while any is
  // held, so the refused reads wait only for those. A requester on the root
  // bus is the root port itself, which unconfigured bridges must not claim.
  logic                            out_valid_r;
  tdy_tlp_hdr_t                    out_hdr_r;
  logic            [   PORT_W-1:0] out_dest_r;
  logic                            out_none_r;  // no port holds the requester bus

  logic                            out_free;
  logic                            load;
  tdy_p2p_read_t                   req;
  logic            [          7:0] req_bus;
  logic            [NUM_PORTS-1:0] holds_bus;
  logic                            dest_found;
  logic            [   PORT_W-1:0] dest;
  tdy_cpl_status_e                 status;
  logic            [         15:0] completer_id;

  assign o_valid        = out_valid_r && !out_none_r;
  assign o_dest         = out_dest_r;
  assign out_free       = !out_valid_r || out_none_r || (o_valid && i_ready);
  assign held_pop       = out_free && held_valid;
  assign o_refuse_ready = out_free && !held_valid;
  assign load           = held_pop || (i_refuse_valid && o_refuse_ready);

  assign req            = held_valid ? held_head : tdy_p2p_read(i_refuse);
  assign req_bus        = req.requester_id[15:8];
  assign status         = (i_contained && i_cpl_ca) ? CPL_CA : CPL_UR;
  assign completer_id   = {i_root_bus, 5'(TARGET), 3'd0};

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      holds_bus[p] = tdy_bus_below(req_bus, i_root_bus, i_bridge[p].sec_bus, i_bridge[p].sub_bus);
    end
  end

  // Lowest port wins when ranges overlap
  always_comb begin
    dest_found = 1'b0;
    dest       = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (holds_bus[p]) begin
        dest_found = 1'b1;
        dest       = PORT_W'(p);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_hdr_r   <= '0;
      out_dest_r  <= '0;
      out_none_r  <= 1'b0;
    end else if (load) begin
      out_valid_r <= 1'b1;
      out_hdr_r   <= cpl_hdr(req, completer_id, status);
      out_dest_r  <= dest;
      out_none_r  <= !dest_found;
    end else if (out_free) begin
      out_valid_r <= 1'b0;
    end
  end

  // One line without data. The root port's own TLP gets a digest.
  always_comb begin
    o_line      = '0;
    o_line.sop  = 1'b1;
    o_line.eop  = 1'b1;
    o_line.peer = 1'b0;
    o_line.hdr  = out_hdr_r;
  end

  assign o_done       = out_valid_r && out_free;
  assign o_held_empty = (held_count == '0);
  assign o_busy       = held_valid || out_valid_r || i_refuse_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_held_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_valid |-> held_push_ready);

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(
      o_line
  ) && $stable(
      o_dest
  )));
`endif

endmodule
