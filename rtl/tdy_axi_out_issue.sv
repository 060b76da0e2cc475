// Per-port lists of reads waiting for tdy_tag, and the request register of each port.
module tdy_axi_out_issue
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned TRACK_ENTRIES = 256,
    localparam int unsigned READ_ENTRIES = TRACK_ENTRIES - NPW_SLOTS,
    localparam int unsigned REQ_W = 2 + 4 + 6 + HDR_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // NEW READ SPLIT WITH A TLP
    input logic               i_append,
    input logic [TRACK_W-1:0] i_append_entry,
    input logic [ PORT_W-1:0] i_append_port,
    input logic [  REQ_W-1:0] i_append_req,

    // REQUESTS TO tdy_tag
    output logic        [NUM_PORTS-1:0] o_np_valid,
    output tdy_np_req_t [NUM_PORTS-1:0] o_np,
    input  logic        [NUM_PORTS-1:0] i_np_ready,
    input  logic        [NUM_PORTS-1:0] i_tag_free,
    input  logic        [NUM_PORTS-1:0] i_wnp_valid,  // non-posted writes
    input  tdy_np_req_t [NUM_PORTS-1:0] i_wnp,
    output logic        [NUM_PORTS-1:0] o_wnp_take
);

  // REQUEST RAM
  logic               issue_go;
  logic [TRACK_W-1:0] issue_entry;
  logic [  REQ_W-1:0] req_rdata;

  tdy_ram_1r1w #(
      .WIDTH(REQ_W),
      .DEPTH(TRACK_ENTRIES)
  ) u_req_ram (
      .i_clk  (i_clk),
      .i_we   (i_append),
      .i_waddr(i_append_entry),
      .i_wdata(i_append_req),
      .i_re   (issue_go),
      .i_raddr(issue_entry),
      .o_rdata(req_rdata)
  );

  // PENDING LISTS
  logic [  TRACK_W-1:0] pend_next_r [READ_ENTRIES];
  logic [NUM_PORTS-1:0] pend_busy_r;
  logic [  TRACK_W-1:0] pend_head_r [   NUM_PORTS];
  logic [  TRACK_W-1:0] pend_tail_r [   NUM_PORTS];
  logic [   PORT_W-1:0] issue_port;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_busy_r <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (issue_go && (issue_port == PORT_W'(p)) && (pend_head_r[p] == pend_tail_r[p])) begin
          pend_busy_r[p] <= 1'b0;
        end
        if (i_append && (i_append_port == PORT_W'(p))) begin
          pend_busy_r[p] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (issue_go && (issue_port == PORT_W'(p)) && (pend_head_r[p] != pend_tail_r[p])) begin
        pend_head_r[p] <= pend_next_r[pend_head_r[p]];
      end
      if (i_append && (i_append_port == PORT_W'(p))) begin
        pend_tail_r[p] <= i_append_entry;
        if (!pend_busy_r[p] ||
            (issue_go && (issue_port == PORT_W'(p)) && (pend_head_r[p] == pend_tail_r[p]))) begin
          pend_head_r[p] <= i_append_entry;
        end else begin
          pend_next_r[pend_tail_r[p]] <= i_append_entry;
        end
      end
    end
  end

  // ISSUE
  // A port's request register is refilled when it is empty or being taken.
  // Non-posted writes win over reads at the same port. A write leaves its
  // queue only into an empty register while the tag unit shows a free entry,
  // so it never waits for a tag outside the queue's wait limit.
  logic        [NUM_PORTS-1:0] np_valid_r;
  tdy_np_req_t                 np_r       [NUM_PORTS];
  logic        [NUM_PORTS-1:0] slot_free;
  logic        [NUM_PORTS-1:0] read_cand;
  logic                        i1_valid_r;
  logic        [   PORT_W-1:0] i1_port_r;
  logic        [  TRACK_W-1:0] i1_entry_r;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      slot_free[p] = (!np_valid_r[p] || i_np_ready[p]) &&
        !(i1_valid_r && (i1_port_r == PORT_W'(p)));
      read_cand[p] = pend_busy_r[p] && slot_free[p] && !i_wnp_valid[p];
      o_wnp_take[p] = slot_free[p] && i_wnp_valid[p] && !np_valid_r[p] && i_tag_free[p];
    end
  end

  tdy_axi_out_rr #(
      .N(NUM_PORTS)
  ) u_issue_rr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (read_cand),
      .i_take (1'b1),
      .o_valid(issue_go),
      .o_index(issue_port)
  );

  assign issue_entry = pend_head_r[issue_port];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i1_valid_r <= 1'b0;
    end else begin
      i1_valid_r <= issue_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_go) begin
      i1_port_r  <= issue_port;
      i1_entry_r <= issue_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      np_valid_r <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (i_np_ready[p]) begin
          np_valid_r[p] <= 1'b0;
        end
        if (o_wnp_take[p] || (i1_valid_r && (i1_port_r == PORT_W'(p)))) begin
          np_valid_r[p] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (o_wnp_take[p]) begin
        np_r[p] <= i_wnp[p];
      end else if (i1_valid_r && (i1_port_r == PORT_W'(p))) begin
        np_r[p] <= '0;
        np_r[p].track <= i1_entry_r;
        {np_r[p].is_cfg, np_r[p].vid_read, np_r[p].lines[3:0], np_r[p].lane, np_r[p].hdr} <=
          req_rdata;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      o_np_valid[p] = np_valid_r[p];
      o_np[p] = np_r[p];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_np_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_np_valid[p] && !i_np_ready[p] |=> o_np_valid[p] && $stable(
        o_np[p]
    ));
  end

  a_issue_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_go |-> pend_busy_r[issue_port] && (32'(issue_entry) < READ_ENTRIES));
`endif

endmodule
