// Credit return of the receive buffer to the link layer.
module tdy_rxq_fc
  import tdy_pkg::*;
#(
    parameter bit [NUM_FC_TYPES-1:0] HDR_FINITE = '1,
    parameter bit [NUM_FC_TYPES-1:0] DATA_FINITE = '1,
    parameter int unsigned CREDIT_W = 9
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,

    input logic [             1:0] i_drop_region,
    input logic                    i_drop,          // TLP dropped at its end beat
    input logic [    CREDIT_W-1:0] i_drop_credits,
    input logic [NUM_FC_TYPES-1:0] i_leave,         // TLP leaves with credit
    input logic [    CREDIT_W-1:0] i_leave_credits,

    output tdy_fc_return_t o_fc_return  // to tdy_dll
);

  localparam int unsigned NUM_REGIONS = NUM_FC_TYPES;

  // Returns gather per type, and each cycle one header credit goes out with
  // every data credit gathered for its type.
  logic [HDR_FC_W-1:0] hdr_pend_r[NUM_REGIONS];
  logic [DATA_FC_W-1:0] data_pend_r[NUM_REGIONS];
  logic [NUM_REGIONS-1:0] ret_sel;
  logic ret_any;
  logic [1:0] ret_type;

  always_comb begin
    ret_any  = 1'b0;
    ret_type = '0;
    for (int r = NUM_REGIONS - 1; r >= 0; r--) begin
      if (hdr_pend_r[r] != '0) begin
        ret_any  = 1'b1;
        ret_type = 2'(r);
      end
    end
    ret_sel = '0;
    ret_sel[ret_type] = ret_any;
  end

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_pend
    logic add_drop;
    logic add_leave;
    logic [DATA_FC_W-1:0] data_add;

    assign add_drop = i_drop && (i_drop_region == 2'(r));
    assign add_leave = i_leave[r];
    assign data_add = (add_drop && DATA_FINITE[r] ? DATA_FC_W'(i_drop_credits) : '0)
        + (add_leave && DATA_FINITE[r] ? DATA_FC_W'(i_leave_credits) : '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_dl_up || !(HDR_FINITE[r] || DATA_FINITE[r])) begin
        hdr_pend_r[r]  <= '0;
        data_pend_r[r] <= '0;
      end else begin
        hdr_pend_r[r] <= hdr_pend_r[r] + HDR_FC_W'(add_drop) + HDR_FC_W'(add_leave)
            - HDR_FC_W'(ret_sel[r]);
        data_pend_r[r] <= (ret_sel[r] ? '0 : data_pend_r[r]) + data_add;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      o_fc_return <= '0;
    end else begin
      o_fc_return.valid <= ret_any;
      o_fc_return.fc_type <= tdy_fc_type_e'(ret_type);
      o_fc_return.data_credits <= data_pend_r[ret_type];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pend_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_pend_r[0] != '1 && hdr_pend_r[1] != '1 && hdr_pend_r[2] != '1);

  a_one_leave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_leave));
`endif

endmodule
