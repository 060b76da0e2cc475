// Write completions: done events of every write path, with their B responses.
module tdy_axi_out_wr_bdone
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter  int unsigned NUM_PORTS = 4,
    localparam int unsigned NUM_DONE  = 3 * NUM_PORTS + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ur_cfg_slverr,
    input logic i_ur_mem_slverr,

    // POSTED
    input logic [NUM_PORTS-1:0]               i_post_valid,
    input logic [NUM_PORTS-1:0][B_SLOT_W-1:0] i_post_slot,

    // NON-POSTED
    input logic        [NUM_PORTS-1:0]               i_rsp_write,
    input tdy_np_rsp_t [NUM_PORTS-1:0]               i_rsp,
    input logic        [NUM_PORTS-1:0][B_SLOT_W-1:0] i_rsp_bslot,
    input logic        [NUM_PORTS-1:0]               i_rsp_cfg_class,
    input logic        [NUM_PORTS-1:0]               i_expire,
    input logic        [NUM_PORTS-1:0][B_SLOT_W-1:0] i_expire_bslot,

    // HELD BEAT
    input logic                         i_beat_valid,
    input tdy_out_kind_e                i_beat_kind,
    input logic          [         1:0] i_beat_resp,
    input logic                         i_beat_last,
    input logic          [B_SLOT_W-1:0] i_beat_slot,
    input logic                         i_refuse,

    output tdy_out_bdone_t [NUM_DONE-1:0] o_bdone
);

  // IMMEDIATE ANSWERS
  // An answered burst is done at its last beat, and a refused non-posted
  // write at once.
  tdy_out_bdone_t imm_r;
  logic           answer_go;

  assign answer_go = i_beat_valid && (i_beat_kind == KIND_ANSWER);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      imm_r <= '0;
    end else begin
      imm_r.valid <= (answer_go && i_beat_last) || i_refuse;
      imm_r.slot  <= i_beat_slot;
      imm_r.resp  <= i_refuse ? AXI_SLVERR : (answer_go ? i_beat_resp : AXI_OKAY);
    end
  end

  // DONE EVENTS
  // Posted acceptance per port, non-posted answers per port, expiries per
  // port, then the immediate answer
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic ur_slverr;
      ur_slverr = i_rsp_cfg_class[p] ? i_ur_cfg_slverr : i_ur_mem_slverr;
      o_bdone[p].valid = i_post_valid[p];
      o_bdone[p].slot = i_post_slot[p];
      o_bdone[p].resp = AXI_OKAY;
      o_bdone[NUM_PORTS+p].valid = i_rsp_write[p];
      o_bdone[NUM_PORTS+p].slot = i_rsp_bslot[p];
      o_bdone[NUM_PORTS+p].resp = (i_rsp[p].status == RSP_CRS_VISIBLE) ? AXI_SLVERR :
        tdy_out_map_resp(i_rsp[p].status, ur_slverr);
      o_bdone[2*NUM_PORTS+p].valid = i_expire[p];
      o_bdone[2*NUM_PORTS+p].slot = i_expire_bslot[p];
      o_bdone[2*NUM_PORTS+p].resp = AXI_SLVERR;
    end
    o_bdone[3*NUM_PORTS] = imm_r;
  end

  // Answer fields that the completions do not need
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{i_rsp};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // ASSERTIONS
  a_refuse_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse |-> !answer_go);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_one_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_expire[p] && i_rsp_write[p] && (i_expire_bslot[p] == i_rsp_bslot[p])));
  end
`endif

endmodule
