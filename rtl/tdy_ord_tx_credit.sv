// Partner credit check of the three transmit queues.
module tdy_ord_tx_credit
  import tdy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,

    input tdy_fc_limit_t [NUM_FC_TYPES-1:0] i_fc_limit,
    input logic [NUM_FC_TYPES-1:0][DATA_FC_W-1:0] i_data_credits,  // needed by each head
    input logic [NUM_FC_TYPES-1:0] i_grant,

    output logic [NUM_FC_TYPES-1:0] o_credit_ok
);

  // LIMITS
  tdy_fc_limit_t [NUM_FC_TYPES-1:0] fc_limit_r;
  logic [NUM_FC_TYPES-1:0][HDR_FC_W-1:0] hdr_consumed_r;
  logic [NUM_FC_TYPES-1:0][DATA_FC_W-1:0] data_consumed_r;

  // The limits are cleared with the consumed counts, so the first cycle of a
  // new link never grants on the limits of the old one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      fc_limit_r <= '0;
    end else begin
      fc_limit_r <= i_fc_limit;
    end
  end

  // CONSUMED COUNTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      hdr_consumed_r  <= '0;
      data_consumed_r <= '0;
    end else begin
      for (int q = 0; q < NUM_FC_TYPES; q++) begin
        if (i_grant[q]) begin
          hdr_consumed_r[q]  <= hdr_consumed_r[q] + 1'b1;
          data_consumed_r[q] <= data_consumed_r[q] + i_data_credits[q];
        end
      end
    end
  end

  // CHECK
  // A TLP may go when CREDIT_LIMIT - (CREDITS_CONSUMED + needed) modulo the
  // field range is at most half the range.
  function automatic logic hdr_credit_ok(input logic [HDR_FC_W-1:0] limit,
                                         input logic [HDR_FC_W-1:0] consumed);
    logic [HDR_FC_W-1:0] margin;
    margin = limit - consumed - 1'b1;
    return !margin[HDR_FC_W-1] || (margin == {1'b1, {(HDR_FC_W - 1) {1'b0}}});
  endfunction

  function automatic logic data_credit_ok(input logic [DATA_FC_W-1:0] limit,
                                          input logic [DATA_FC_W-1:0] consumed,
                                          input logic [DATA_FC_W-1:0] needed);
    logic [DATA_FC_W-1:0] margin;
    margin = limit - consumed - needed;
    return (needed == '0) || !margin[DATA_FC_W-1] || (margin == {1'b1, {(DATA_FC_W - 1) {1'b0}}});
  endfunction

  always_comb begin
    for (int q = 0; q < NUM_FC_TYPES; q++) begin
      o_credit_ok[q] = (fc_limit_r[q].hdr_inf ||
                        hdr_credit_ok(fc_limit_r[q].hdr_limit, hdr_consumed_r[q])) &&
          (fc_limit_r[q].data_inf ||
           data_credit_ok(fc_limit_r[q].data_limit, data_consumed_r[q], i_data_credits[q]));
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  for (genvar q = 0; q < NUM_FC_TYPES; q++) begin : g_credit_checks
    logic [ HDR_FC_W-1:0] hdr_margin;
    logic [DATA_FC_W-1:0] data_margin;
    assign hdr_margin  = fc_limit_r[q].hdr_limit - hdr_consumed_r[q];
    assign data_margin = fc_limit_r[q].data_limit - data_consumed_r[q];

    a_hdr_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      !fc_limit_r[q].hdr_inf |-> 32'(hdr_margin) <= 32'(1 << (HDR_FC_W - 1)));

    a_data_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      !fc_limit_r[q].data_inf |-> 32'(data_margin) <= 32'(1 << (DATA_FC_W - 1)));

    a_grant_credits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      i_grant[q] |-> o_credit_ok[q]);
  end
`endif

endmodule
