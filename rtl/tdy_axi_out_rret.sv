// R channel: streams complete tracker entries from the completion buffers or synthesized data.
module tdy_axi_out_rret
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ID_W = 8,
    parameter int unsigned TRACK_ENTRIES = 256,
    localparam int unsigned READ_ENTRIES = TRACK_ENTRIES - NPW_SLOTS
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input tdy_glb_ctl_t i_glb_ctl,

    // ENTRY DESCRIPTIONS
    input logic                         i_rinfo_we,
    input logic           [TRACK_W-1:0] i_rinfo_entry,
    input tdy_out_rinfo_t               i_rinfo,
    input logic                         i_ldata_we,     // local read data
    input logic           [TRACK_W-1:0] i_ldata_entry,
    input logic           [       31:0] i_ldata,

    // TRACKER
    input  logic            [READ_ENTRIES-1:0] i_sendable,
    output logic            [     TRACK_W-1:0] o_pick,
    input  logic            [        ID_W-1:0] i_pick_id,
    input  tdy_rsp_status_e                    i_pick_status,
    input  logic            [             5:0] i_pick_line_base,
    input  logic            [             3:0] i_pick_lines,
    output logic                               o_release,
    output logic            [     TRACK_W-1:0] o_release_entry,
    output logic            [      PORT_W-1:0] o_release_port,
    output logic                               o_release_tlp,     // the entry sent a TLP

    // COMPLETION BUFFERS
    output logic [NUM_PORTS-1:0]             o_cbuf_rd,
    output logic [NUM_PORTS-1:0][       5:0] o_cbuf_addr,
    input  logic [NUM_PORTS-1:0][LINE_W-1:0] i_cbuf_data,
    output logic [NUM_PORTS-1:0]             o_line_free_valid,
    output logic [NUM_PORTS-1:0][       5:0] o_line_free_base,
    output logic [NUM_PORTS-1:0][       3:0] o_line_free_count,

    // R CHANNEL
    output logic [      ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast,
    output logic                  o_rvalid,
    input  logic                  i_rready
);

  localparam int unsigned ENTRY_IDX_W = $clog2(READ_ENTRIES);
  localparam int unsigned R_DEPTH = 4;
  localparam int unsigned R_COUNT_W = $clog2(R_DEPTH + 1);

  // Data source of a beat
  typedef enum logic [1:0] {
    SRC_CBUF  = 2'd0,
    SRC_FILL  = 2'd1,  // constant, all ones or zero
    SRC_CRS   = 2'd2,
    SRC_LOCAL = 2'd3
  } source_e;

  // Entry ready to stream
  typedef struct packed {
    logic [TRACK_W-1:0] entry;
    logic [ID_W-1:0]    id;
    tdy_rsp_status_e    status;
    logic [5:0]         line_base;
    logic [3:0]         lines;
    tdy_out_rinfo_t     info;
    logic [31:0]        ldata;
    source_e            source;
    logic [1:0]         resp;
    logic               fill_ones;
  } desc_t;

  // DESCRIPTION RAMS
  logic [$bits(tdy_out_rinfo_t)-1:0] rinfo_rdata;
  logic [                      31:0] ldata_rdata;
  logic                              info_rd;

  tdy_ram_1r1w #(
      .WIDTH($bits(tdy_out_rinfo_t)),
      .DEPTH(TRACK_ENTRIES)
  ) u_rinfo_ram (
      .i_clk  (i_clk),
      .i_we   (i_rinfo_we),
      .i_waddr(i_rinfo_entry),
      .i_wdata(i_rinfo),
      .i_re   (info_rd),
      .i_raddr(o_pick),
      .o_rdata(rinfo_rdata)
  );

  tdy_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(TRACK_ENTRIES)
  ) u_ldata_ram (
      .i_clk  (i_clk),
      .i_we   (i_ldata_we),
      .i_waddr(i_ldata_entry),
      .i_wdata(i_ldata),
      .i_re   (info_rd),
      .i_raddr(o_pick),
      .o_rdata(ldata_rdata)
  );

  // PICK
  // Entries pass three stages: the pick with its RAM read, the description
  // stage on the RAM output, and streaming. The next entry is picked while
  // the current one streams, so splits follow without a gap. An entry stays
  // flagged sendable until the cycle after its last beat, so every entry held
  // in a stage is masked from the pick.
  logic                     pick_valid;
  logic  [ ENTRY_IDX_W-1:0] pick_index;
  logic  [READ_ENTRIES-1:0] pick_req;
  logic                     pick_ok;
  logic                     beat_go;
  logic                     beat_last;
  logic                     desc_valid_r;  // description stage
  logic  [     TRACK_W-1:0] desc_entry_r;
  logic                     next_valid_r;  // described, waiting for the current entry
  desc_t                    next_r;
  logic                     cur_valid_r;  // streaming
  desc_t                    cur_r;
  logic                     cur_free;
  logic  [      PAGE_W-1:0] beat_addr_r;
  logic  [     BEATS_W-1:0] beat_r;

  always_comb begin
    pick_req = i_sendable;
    if (desc_valid_r) begin
      pick_req[ENTRY_IDX_W'(desc_entry_r)] = 1'b0;
    end
    if (next_valid_r) begin
      pick_req[ENTRY_IDX_W'(next_r.entry)] = 1'b0;
    end
    if (cur_valid_r) begin
      pick_req[ENTRY_IDX_W'(cur_r.entry)] = 1'b0;
    end
  end

  // A picked entry never waits in the description stage: the next register
  // is empty whenever the description stage is full, and a pick is made only
  // when the entry ahead of it moves on in the same cycle.
  assign cur_free = !cur_valid_r || (beat_go && beat_last);
  assign pick_ok  = cur_free || !(desc_valid_r || next_valid_r);

  tdy_axi_out_rr #(
      .N(READ_ENTRIES)
  ) u_rr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (pick_req),
      .i_take (pick_ok),
      .o_valid(pick_valid),
      .o_index(pick_index)
  );

  assign o_pick  = TRACK_W'(pick_index);
  assign info_rd = pick_ok && pick_valid;

  // DESCRIPTION STAGE
  logic            [ID_W-1:0] desc_id_r;
  tdy_rsp_status_e            desc_status_r;
  logic            [     5:0] desc_line_base_r;
  logic            [     3:0] desc_lines_r;
  tdy_out_rinfo_t             info_now;
  source_e                    source_nxt;
  logic            [     1:0] resp_nxt;
  logic                       fill_ones_nxt;
  logic                       ur_slverr;
  desc_t                      desc_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_valid_r <= 1'b0;
    end else begin
      desc_valid_r <= info_rd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (info_rd) begin
      desc_entry_r     <= o_pick;
      desc_id_r        <= i_pick_id;
      desc_status_r    <= i_pick_status;
      desc_line_base_r <= i_pick_line_base;
      desc_lines_r     <= i_pick_lines;
    end
  end

  assign info_now = tdy_out_rinfo_t'(rinfo_rdata);

  // Response of the split
  always_comb begin
    ur_slverr     = info_now.cfg_class ? i_glb_ctl.ur_cfg_slverr : i_glb_ctl.ur_mem_slverr;
    source_nxt    = SRC_FILL;
    resp_nxt      = AXI_OKAY;
    fill_ones_nxt = 1'b0;
    if (info_now.kind == KIND_ANSWER) begin
      resp_nxt      = info_now.resp;
      fill_ones_nxt = info_now.ones;
    end else if (info_now.kind == KIND_LOCAL) begin
      source_nxt = SRC_LOCAL;
    end else begin
      resp_nxt = tdy_out_map_resp(desc_status_r, ur_slverr);
      case (desc_status_r)
        RSP_OK: source_nxt = SRC_CBUF;
        RSP_CRS_VISIBLE: source_nxt = SRC_CRS;
        RSP_UR: fill_ones_nxt = !ur_slverr;
        default: fill_ones_nxt = 1'b0;
      endcase
    end
  end

  always_comb begin
    desc_now.entry     = desc_entry_r;
    desc_now.id        = desc_id_r;
    desc_now.status    = desc_status_r;
    desc_now.line_base = desc_line_base_r;
    desc_now.lines     = desc_lines_r;
    desc_now.info      = info_now;
    desc_now.ldata     = ldata_rdata;
    desc_now.source    = source_nxt;
    desc_now.resp      = resp_nxt;
    desc_now.fill_ones = fill_ones_nxt;
  end

  // BEAT ISSUE
  logic                 b1_valid_r;
  logic                 b2_valid_r;
  logic [R_COUNT_W-1:0] r_count;
  logic                 credit_ok;
  logic [          6:0] size_bytes;
  logic [          5:0] line;

  assign credit_ok  = (32'(r_count) + 32'(b1_valid_r) + 32'(b2_valid_r)) < R_DEPTH;
  assign beat_go    = cur_valid_r && credit_ok;
  assign beat_last  = (beat_r == cur_r.info.beats - 1'b1);
  assign size_bytes = 7'd1 << cur_r.info.size;
  assign line       = cur_r.line_base + beat_addr_r[PAGE_W-1:6] - cur_r.info.addr[PAGE_W-1:6];

  // NEXT AND CURRENT ENTRY
  logic  cur_load;
  desc_t cur_nxt;

  assign cur_load = cur_free && (next_valid_r || desc_valid_r);
  assign cur_nxt  = next_valid_r ? next_r : desc_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      cur_valid_r  <= 1'b0;
    end else begin
      next_valid_r <= (next_valid_r || desc_valid_r) && !cur_free;
      cur_valid_r  <= cur_load || !cur_free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (desc_valid_r && !cur_free) begin
      next_r <= desc_now;
    end
    if (cur_load) begin
      cur_r       <= cur_nxt;
      beat_addr_r <= cur_nxt.info.addr;
      beat_r      <= '0;
    end else if (beat_go) begin
      beat_addr_r <= (beat_addr_r & ~PAGE_W'(size_bytes - 1'b1)) + PAGE_W'(size_bytes);
      beat_r      <= beat_r + 1'b1;
    end
  end

  assign o_release       = beat_go && beat_last;
  assign o_release_entry = cur_r.entry;
  assign o_release_port  = cur_r.info.port;
  assign o_release_tlp   = cur_r.info.tlp;

  // Completion buffer read and line return
  logic [NUM_PORTS-1:0] cbuf_rd_r;
  logic [          5:0] cbuf_addr_r;
  logic [NUM_PORTS-1:0] free_valid_r;
  logic [          5:0] free_base_r;
  logic [          3:0] free_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cbuf_rd_r    <= '0;
      free_valid_r <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        cbuf_rd_r[p] <= beat_go && (cur_r.source == SRC_CBUF) && (cur_r.info.port == PORT_W'(p));
        free_valid_r[p] <= beat_go && beat_last && (cur_r.lines != '0) &&
            (cur_r.info.port == PORT_W'(p));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_go) begin
      cbuf_addr_r  <= line;
      free_base_r  <= cur_r.line_base;
      free_count_r <= cur_r.lines;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      o_cbuf_rd[p]         = cbuf_rd_r[p];
      o_cbuf_addr[p]       = cbuf_addr_r;
      o_line_free_valid[p] = free_valid_r[p];
      o_line_free_base[p]  = free_base_r;
      o_line_free_count[p] = free_count_r;
    end
  end

  // BEAT PIPELINE
  logic    [  ID_W-1:0] b1_id_r;
  logic    [       1:0] b1_resp_r;
  logic                 b1_last_r;
  source_e              b1_source_r;
  logic                 b1_ones_r;
  logic    [PORT_W-1:0] b1_port_r;
  logic    [      31:0] b1_ldata_r;
  logic    [  ID_W-1:0] b2_id_r;
  logic    [       1:0] b2_resp_r;
  logic                 b2_last_r;
  source_e              b2_source_r;
  logic                 b2_ones_r;
  logic    [PORT_W-1:0] b2_port_r;
  logic    [      31:0] b2_ldata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b1_valid_r <= 1'b0;
      b2_valid_r <= 1'b0;
    end else begin
      b1_valid_r <= beat_go;
      b2_valid_r <= b1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_go) begin
      b1_id_r     <= cur_r.id;
      b1_resp_r   <= cur_r.resp;
      b1_last_r   <= beat_last && cur_r.info.last;
      b1_source_r <= cur_r.source;
      b1_ones_r   <= cur_r.fill_ones;
      b1_port_r   <= cur_r.info.port;
      b1_ldata_r  <= cur_r.ldata;
    end
    if (b1_valid_r) begin
      b2_id_r     <= b1_id_r;
      b2_resp_r   <= b1_resp_r;
      b2_last_r   <= b1_last_r;
      b2_source_r <= b1_source_r;
      b2_ones_r   <= b1_ones_r;
      b2_port_r   <= b1_port_r;
      b2_ldata_r  <= b1_ldata_r;
    end
  end

  // Vendor ID 0001h in lanes 0 and 1, all ones elsewhere
  localparam logic [AXI_DATA_W-1:0] CRS_DATA = {{(AXI_DATA_W - 16) {1'b1}}, 16'h0001};

  logic [AXI_DATA_W-1:0] beat_data;

  always_comb begin
    case (b2_source_r)
      SRC_CBUF:  beat_data = i_cbuf_data[b2_port_r];
      SRC_CRS:   beat_data = CRS_DATA;
      SRC_LOCAL: beat_data = {LINE_DWORDS{b2_ldata_r}};
      default:   beat_data = {AXI_DATA_W{b2_ones_r}};
    endcase
  end

  // R OUTPUT QUEUE
  logic r_push_ready;

  tdy_fifo #(
      .WIDTH(ID_W + AXI_DATA_W + 3),
      .DEPTH(R_DEPTH)
  ) u_r_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(b2_valid_r),
      .i_push_data ({b2_id_r, beat_data, b2_resp_r, b2_last_r}),
      .o_push_ready(r_push_ready),
      .o_pop_valid (o_rvalid),
      .o_pop_data  ({o_rid, o_rdata, o_rresp, o_rlast}),
      .i_pop_ready (i_rready),
      .o_count     (r_count)
  );

  // The answer fields are used from the RAM output in the description stage
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{i_glb_ctl, cur_r.info.kind, cur_r.info.cfg_class, cur_r.info.resp, cur_r.info.ones};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // ASSERTIONS
  a_r_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b2_valid_r |-> r_push_ready);

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rid
  ) && $stable(
      o_rdata
  ) && $stable(
      o_rresp
  ) && $stable(
      o_rlast
  ));

  a_pick_sendable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) info_rd |-> i_sendable[pick_index]);

  // Lines are only read for an answered entry with RSP_OK
  a_cbuf_after_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_go && (cur_r.source == SRC_CBUF) |-> (cur_r.status == RSP_OK) && (cur_r.lines != '0) &&
      i_sendable[ENTRY_IDX_W'(cur_r.entry)]);

  a_beats_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_valid_r |-> info_now.beats != '0);

  // A described entry waits only in the next register, which is then empty
  a_desc_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_valid_r |-> !next_valid_r);

  a_next_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_valid_r |-> cur_valid_r);
`endif

endmodule
