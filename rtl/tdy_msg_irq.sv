// Root-port interrupt: MSI with mask and pending bit, or the port's own INTA while MSI is off.
module tdy_msg_irq
  import tdy_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Slot power and the PME Status clear are used by the other parts of tdy_msg
    input tdy_cfg_msg_t        i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [15:0] i_requester_id,
    input logic                i_pme_status,
    input logic                i_err_irq,
    input logic                i_dpc_irq,

    output logic        o_req_valid,    // an MSI is owed and unmasked
    output tdy_msi_wr_t o_req,
    input  logic        i_req_take,     // the write port took it
    output logic        o_msi_pending,  // owed while masked
    output logic        o_intx,         // level on pin A
    output logic        o_intx_status
);

  // INTERRUPT CONDITION
  logic condition;
  logic msi_condition;
  logic msi_condition_r;
  logic rise;

  assign condition = i_cfg.hp_event || (i_cfg.pme_int_en && i_pme_status) || i_err_irq || i_dpc_irq;
  assign msi_condition = condition && i_cfg.msi_enable;
  assign rise = msi_condition && !msi_condition_r;

  // MSI OWED
  // An MSI is owed from a rise of the condition until the write port takes
  // it. While the vector is masked the owed MSI shows as the pending bit.
  logic owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msi_condition_r <= 1'b0;
      owed_r          <= 1'b0;
    end else begin
      msi_condition_r <= msi_condition;
      owed_r          <= i_cfg.msi_enable && (rise || (owed_r && !i_req_take));
    end
  end

  assign o_req_valid   = owed_r && !i_cfg.msi_mask && i_cfg.msi_enable;
  assign o_msi_pending = owed_r && i_cfg.msi_mask;

  always_comb begin
    o_req              = '0;
    o_req.addr         = {i_cfg.msi_addr[63:6], 6'd0};
    o_req.lane         = {i_cfg.msi_addr[5:2], 2'd0};
    o_req.strb         = AXI_STRB_W'(4'b1111) << {i_cfg.msi_addr[5:2], 2'd0};
    o_req.data         = {16'd0, i_cfg.msi_data};
    o_req.requester_id = i_requester_id;
  end

  // OWN INTX
  logic intx_r;
  logic intx_status_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intx_r        <= 1'b0;
      intx_status_r <= 1'b0;
    end else begin
      intx_r        <= condition && !i_cfg.msi_enable && !i_cfg.intx_disable;
      intx_status_r <= condition && !i_cfg.msi_enable;
    end
  end

  assign o_intx        = intx_r;
  assign o_intx_status = intx_status_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_take |-> o_req_valid);

  a_no_intx_with_msi :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_intx |-> !$past(i_cfg.msi_enable));

  a_port_in_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_requester_id[7:3] == 5'(PORT));
`endif

endmodule
