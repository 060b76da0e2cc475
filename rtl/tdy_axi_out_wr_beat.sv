// W intake: beats matched to the head command, memory beats to the packer, others held as one DW.
module tdy_axi_out_wr_beat
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned W_DEPTH   = 4
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input tdy_bridge_cfg_t [NUM_PORTS-1:0] i_bridge,

    // HEAD COMMAND
    input  logic                        i_cmd_valid,
    input  logic         [B_SLOT_W-1:0] i_cmd_slot,
    input  tdy_out_cmd_t                i_cmd,
    output logic                        o_cmd_pop,

    // W CHANNEL
    input  logic [AXI_DATA_W-1:0] i_s_wdata,
    input  logic [AXI_STRB_W-1:0] i_s_wstrb,
    input  logic                  i_s_wlast,
    input  logic                  i_s_wvalid,
    output logic                  o_s_wready,

    // MEMORY BEATS
    output logic                  o_pack_valid,
    input  logic                  i_pack_ready,
    output logic [    LINE_W-1:0] o_pack_data,
    output logic [LINE_BYTES-1:0] o_pack_strb,
    output logic [AXI_ADDR_W-1:6] o_pack_addr,
    output logic [    PORT_W-1:0] o_pack_port,
    output logic [  B_SLOT_W-1:0] o_pack_slot,
    output logic [           2:0] o_pack_mps,
    output logic                  o_pack_wide,
    output logic                  o_pack_last,

    // HELD BEAT
    output logic                         o_beat_valid,
    output tdy_out_kind_e                o_beat_kind,
    output logic          [  PORT_W-1:0] o_beat_port,
    output logic                         o_beat_cfg_class,
    output logic          [         1:0] o_beat_resp,
    output logic          [        31:0] o_beat_addr,       // byte address, low 32 bits
    output logic          [         3:0] o_beat_be,
    output logic          [        31:0] o_beat_data,
    output logic                         o_beat_last,
    output logic          [B_SLOT_W-1:0] o_beat_slot,

    // LOCAL WRITES
    output logic                         o_lwr_valid,
    output tdy_lcfg_req_t                o_lwr,
    output logic          [  PORT_W-1:0] o_lwr_port,
    output logic          [B_SLOT_W-1:0] o_lwr_slot,
    input  logic                         i_lwr_ready
);

  localparam int unsigned DW_IDX_W = $clog2(LINE_DWORDS);

  // W QUEUE
  logic                  w_valid;
  logic [AXI_DATA_W-1:0] w_data;
  logic [AXI_STRB_W-1:0] w_strb;
  logic                  w_last;
  logic                  w_pop;

  // Unused FIFO outputs are left open
  // verilator lint_off PINCONNECTEMPTY
  tdy_fifo #(
      .WIDTH(AXI_DATA_W + AXI_STRB_W + 1),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_s_wvalid),
      .i_push_data ({i_s_wdata, i_s_wstrb, i_s_wlast}),
      .o_push_ready(o_s_wready),
      .o_pop_valid (w_valid),
      .o_pop_data  ({w_data, w_strb, w_last}),
      .i_pop_ready (w_pop),
      .o_count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // BEAT LOAD
  // The burst at the head of the command queue takes W beats in order, and
  // each beat's strobes are masked to its own bytes. Memory beats go straight
  // to the packer, every other beat to the beat register.
  logic                  beat_valid_r;
  logic                  beat_done;
  logic                  beat_room;
  logic                  beat_load;
  logic [           7:0] beat_idx_r;
  logic [    PAGE_W-1:0] beat_addr_r;
  logic [           2:0] burst_mps_r;
  logic                  burst_active_r;
  logic [    PAGE_W-1:0] beat_addr;
  logic [           2:0] beat_mps;
  logic [           6:0] size_bytes;
  logic [           6:0] lane_hi;
  logic [AXI_STRB_W-1:0] strb_masked;
  logic                  beat_is_last;
  logic                  cmd_is_mem;

  assign beat_addr = burst_active_r ? beat_addr_r : i_cmd.addr[PAGE_W-1:0];
  assign beat_mps = burst_active_r ? burst_mps_r : i_bridge[i_cmd.port].mps;
  assign size_bytes = 7'd1 << i_cmd.size;
  assign lane_hi = 7'({1'b0, beat_addr[5:0]} & ~(size_bytes - 1'b1)) + size_bytes;
  assign strb_masked = w_strb & tdy_out_lane_mask({1'b0, beat_addr[5:0]}, lane_hi);
  assign cmd_is_mem = (i_cmd.kind == KIND_MEM);
  assign beat_room = !beat_valid_r || beat_done;
  assign beat_load = i_cmd_valid && w_valid && beat_room && (!cmd_is_mem || i_pack_ready);
  assign beat_is_last = (beat_idx_r == i_cmd.len) || !burst_active_r && (i_cmd.len == '0);
  assign w_pop = beat_load;
  assign o_cmd_pop = beat_load && beat_is_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_active_r <= 1'b0;
      beat_idx_r     <= '0;
    end else if (beat_load) begin
      burst_active_r <= !beat_is_last;
      beat_idx_r     <= beat_is_last ? '0 : beat_idx_r + 1'b1;
    end
  end

  // MPS is taken once per burst, so a change in mid-burst cannot make the
  // packer see two split sizes in one TLP
  always_ff @(posedge i_clk) begin
    if (beat_load) begin
      beat_addr_r <= (beat_addr & ~PAGE_W'(size_bytes - 1'b1)) + PAGE_W'(size_bytes);
      burst_mps_r <= beat_mps;
    end
  end

  // Packer feed
  assign o_pack_valid = i_cmd_valid && w_valid && beat_room && cmd_is_mem;
  assign o_pack_data  = w_data;
  assign o_pack_strb  = strb_masked;
  assign o_pack_addr  = {i_cmd.addr[AXI_ADDR_W-1:PAGE_W], beat_addr[PAGE_W-1:6]};
  assign o_pack_port  = i_cmd.port;
  assign o_pack_slot  = i_cmd_slot;
  assign o_pack_mps   = beat_mps;
  assign o_pack_wide  = (i_cmd.size == 3'd6);
  assign o_pack_last  = beat_is_last;

  // BEAT REGISTER
  // Every beat held here is a single DW access or an immediate answer, so
  // only the addressed DW and its byte enables are kept.
  logic          [DW_IDX_W-1:0] load_dw;
  tdy_out_kind_e                kind_r;
  logic          [  PORT_W-1:0] port_r;
  logic                         cfg_class_r;
  logic          [         1:0] resp_r;
  logic          [        31:0] addr_r;
  logic          [         3:0] be_r;
  logic          [        31:0] data_r;
  logic                         last_r;
  logic          [B_SLOT_W-1:0] slot_r;

  assign load_dw = beat_addr[5:2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else if (beat_load && !cmd_is_mem) begin
      beat_valid_r <= 1'b1;
    end else if (beat_done) begin
      beat_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_load && !cmd_is_mem) begin
      kind_r      <= i_cmd.kind;
      port_r      <= i_cmd.port;
      cfg_class_r <= i_cmd.cfg_class;
      resp_r      <= i_cmd.resp;
      addr_r      <= {i_cmd.addr[31:PAGE_W], beat_addr};
      be_r        <= strb_masked[4*load_dw+:4];
      data_r      <= w_data[32*load_dw+:32];
      last_r      <= beat_is_last;
      slot_r      <= i_cmd_slot;
    end
  end

  assign o_beat_valid     = beat_valid_r;
  assign o_beat_kind      = kind_r;
  assign o_beat_port      = port_r;
  assign o_beat_cfg_class = cfg_class_r;
  assign o_beat_resp      = resp_r;
  assign o_beat_addr      = addr_r;
  assign o_beat_be        = be_r;
  assign o_beat_data      = data_r;
  assign o_beat_last      = last_r;
  assign o_beat_slot      = slot_r;

  // BEAT DISPOSAL
  // A local write waits for the engine, and every other held beat leaves in
  // its first cycle, queued or answered.
  assign beat_done        = beat_valid_r && ((kind_r != KIND_LOCAL) || i_lwr_ready);

  // Local write
  assign o_lwr_valid      = beat_valid_r && (kind_r == KIND_LOCAL);
  assign o_lwr_port       = port_r;
  assign o_lwr_slot       = slot_r;

  always_comb begin
    o_lwr         = '0;
    o_lwr.write   = 1'b1;
    o_lwr.dw_addr = addr_r[PAGE_W-1:2];
    o_lwr.be      = be_r;
    o_lwr.wdata   = data_r;
  end

  // Fields of the shared structs that the W intake does not need
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{i_bridge, i_cmd.ones};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // ASSERTIONS
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_load |-> (w_last == beat_is_last));

  a_mem_bypass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid_r |-> (kind_r != KIND_MEM));

  a_pack_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pack_valid && !i_pack_ready |-> !beat_load);

  a_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_load && !cmd_is_mem && (i_cmd.kind != KIND_ANSWER) |-> beat_is_last);
`endif

endmodule
