// Two register decoders side by side, compared as the port units see them.
module tdy_eq_regs_frame
  import tdy_pkg::*;
  import tdy_regs_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_apb_psel,
    input logic                  i_apb_penable,
    input logic                  i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic [APB_DATA_W-1:0] i_apb_pwdata,
    input logic [           3:0] i_apb_pstrb,
    input logic [           2:0] i_apb_pprot,

    input tdy_err_sts_t  [NUM_PORTS-1:0]      i_err_sts,
    input tdy_dl_state_e [NUM_PORTS-1:0]      i_dl_state,
    input logic          [NUM_PORTS-1:0]      i_link_up,
    input logic          [NUM_PORTS-1:0][5:0] i_link_width,
    input logic          [NUM_PORTS-1:0][3:0] i_link_speed,
    input logic          [NUM_PORTS-1:0]      i_fence,
    input tdy_dpc_sts_t  [NUM_PORTS-1:0]      i_dpc_sts,
    input logic          [NUM_PORTS-1:0]      i_port_irq,
    input tdy_msg_sts_t  [NUM_PORTS-1:0]      i_msg_sts
);

  // RESET
  // The first cycle resets both copies, so the proof starts from their reset
  // state. Later resets come from i_rst_n.
  logic init_r = 1'b1;
  logic rst_n;

  assign rst_n = !init_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // COPIES
  logic          [APB_DATA_W-1:0] gold_prdata;
  logic          [APB_DATA_W-1:0] gate_prdata;
  logic                           gold_pready;
  logic                           gate_pready;
  logic                           gold_pslverr;
  logic                           gate_pslverr;
  tdy_glb_ctl_t                   gold_glb_ctl;
  tdy_glb_ctl_t                   gate_glb_ctl;
  tdy_port_ctl_t [ NUM_PORTS-1:0] gold_port_ctl;
  tdy_port_ctl_t [ NUM_PORTS-1:0] gate_port_ctl;
  tdy_reg_wr_t   [ NUM_PORTS-1:0] gold_reg_wr;
  tdy_reg_wr_t   [ NUM_PORTS-1:0] gate_reg_wr;
  logic                           gold_ras_irq;
  logic                           gate_ras_irq;

  tdy_eq_regs_gold u_gold (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_apb_psel   (i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .i_apb_pstrb  (i_apb_pstrb),
      .i_apb_pprot  (i_apb_pprot),
      .o_apb_prdata (gold_prdata),
      .o_apb_pready (gold_pready),
      .o_apb_pslverr(gold_pslverr),
      .o_glb_ctl    (gold_glb_ctl),
      .o_port_ctl   (gold_port_ctl),
      .o_reg_wr     (gold_reg_wr),
      .i_err_sts    (i_err_sts),
      .i_dl_state   (i_dl_state),
      .i_link_up    (i_link_up),
      .i_link_width (i_link_width),
      .i_link_speed (i_link_speed),
      .i_fence      (i_fence),
      .i_dpc_sts    (i_dpc_sts),
      .i_port_irq   (i_port_irq),
      .i_msg_sts    (i_msg_sts),
      .o_ras_irq    (gold_ras_irq)
  );

  tdy_eq_regs_gate u_gate (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_apb_psel   (i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .i_apb_pstrb  (i_apb_pstrb),
      .i_apb_pprot  (i_apb_pprot),
      .o_apb_prdata (gate_prdata),
      .o_apb_pready (gate_pready),
      .o_apb_pslverr(gate_pslverr),
      .o_glb_ctl    (gate_glb_ctl),
      .o_port_ctl   (gate_port_ctl),
      .o_reg_wr     (gate_reg_wr),
      .i_err_sts    (i_err_sts),
      .i_dl_state   (i_dl_state),
      .i_link_up    (i_link_up),
      .i_link_width (i_link_width),
      .i_link_speed (i_link_speed),
      .i_fence      (i_fence),
      .i_dpc_sts    (i_dpc_sts),
      .i_port_irq   (i_port_irq),
      .i_msg_sts    (i_msg_sts),
      .o_ras_irq    (gate_ras_irq)
  );

  // RECEIVERS
  // The port units (tdy_err, tdy_dpc, tdy_msg_tx) read offset and data of
  // their write bus only in a cycle with valid high, so that is all a
  // receiver is given here.
  function automatic tdy_reg_wr_t received(input tdy_reg_wr_t bus);
    return bus.valid ? bus : '0;
  endfunction

  // ASSERTIONS
  // Every register of a copy drives one of its outputs, so equal outputs are
  // also the induction invariant.
  always_comb begin
    if (!init_r) begin
      assert (gold_prdata == gate_prdata);
      assert (gold_pready == gate_pready);
      assert (gold_pslverr == gate_pslverr);
      assert (gold_glb_ctl == gate_glb_ctl);
      assert (gold_port_ctl == gate_port_ctl);
      assert (gold_ras_irq == gate_ras_irq);
      for (int p = 0; p < NUM_PORTS; p++) begin
        assert (received(gold_reg_wr[p]) == received(gate_reg_wr[p]));
      end
    end
  end

endmodule
