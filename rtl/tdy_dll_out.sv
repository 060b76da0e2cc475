// MAC output register that places staged DLLPs between the TLP beats of the replay unit.
module tdy_dll_out
  import tdy_pkg::*;
#(
    parameter int unsigned BEAT_W = MAC_W  // link datapath, 256 or 512
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_up,

    input  logic        i_staged,
    input  logic [47:0] i_staged_dllp,  // CRC above content
    output logic        o_staged_taken,

    input  logic           i_beat_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The replay unit drives the bits above its beat to zero, and dllp and err are never set.
    input  tdy_link_beat_t i_beat,
    // verilator lint_on UNUSEDSIGNAL
    output logic           o_beat_pop,

    output logic           o_mac_tx_valid,
    output tdy_link_beat_t o_mac_tx,
    input  logic           i_mac_tx_ready
);

  localparam int unsigned END_W = $clog2(BEAT_W / 32);

  // LOAD CHOICE
  // Inside a TLP the next replay beat always follows, and at a packet
  // boundary a staged DLLP goes ahead of the next TLP.
  logic              mac_valid_r;
  logic              mac_sop_r;
  logic              mac_eop_r;
  logic              mac_dllp_r;
  logic [ END_W-1:0] mac_end_dw_r;
  logic [BEAT_W-1:0] mac_data_r;
  logic              out_in_tlp_r;
  logic              out_load;
  logic              load_dllp;
  logic              load_tlp;

  assign out_load = !mac_valid_r || i_mac_tx_ready;
  assign load_dllp = out_load && !out_in_tlp_r && i_staged;
  assign load_tlp = out_load && i_beat_valid && (out_in_tlp_r || !i_staged);
  assign o_beat_pop = load_tlp;
  assign o_staged_taken = load_dllp;

  // OUTPUT REGISTER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_link_up) begin
      mac_valid_r  <= 1'b0;
      out_in_tlp_r <= 1'b0;
    end else if (out_load) begin
      mac_valid_r <= load_dllp || load_tlp;
      if (load_tlp) begin
        out_in_tlp_r <= !i_beat.eop;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_dllp) begin
      mac_sop_r <= 1'b1;
      mac_eop_r <= 1'b1;
      mac_dllp_r <= 1'b1;
      mac_end_dw_r <= END_W'(1);
      mac_data_r <= BEAT_W'(i_staged_dllp);
    end else if (load_tlp) begin
      mac_sop_r <= i_beat.sop;
      mac_eop_r <= i_beat.eop;
      mac_dllp_r <= 1'b0;
      mac_end_dw_r <= i_beat.end_dw[END_W-1:0];
      mac_data_r <= i_beat.data[BEAT_W-1:0];
    end
  end

  // Bits above the beat of this instance are driven to zero.
  always_comb begin
    o_mac_tx = '0;
    o_mac_tx.sop = mac_sop_r;
    o_mac_tx.eop = mac_eop_r;
    o_mac_tx.dllp = mac_dllp_r;
    o_mac_tx.end_dw = LINK_END_W'(mac_end_dw_r);
    o_mac_tx.data[BEAT_W-1:0] = mac_data_r;
  end

  assign o_mac_tx_valid = mac_valid_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_mac_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      o_mac_tx_valid && !i_mac_tx_ready |=> o_mac_tx_valid && $stable(
      o_mac_tx
  ));

  a_mac_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      out_load && out_in_tlp_r |-> i_beat_valid);

  a_tlp_starts_with_sop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      load_tlp |-> i_beat.sop == !out_in_tlp_r);

  a_mac_tx_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mac_tx_valid |-> ({1'b0, o_mac_tx.data} >> BEAT_W) == '0 && 32'(o_mac_tx.end_dw) < BEAT_W / 32);

  a_dllp_between_tlps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_link_up)
      load_dllp |-> !out_in_tlp_r && !load_tlp);
`endif

endmodule
