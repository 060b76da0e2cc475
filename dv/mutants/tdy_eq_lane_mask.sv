// Lane mask function of the outbound package as a module, for eqy.
module tdy_eq_lane_mask
  import tdy_axi_out_pkg::*;
(
    input  logic [                 6:0] i_lo,
    input  logic [                 6:0] i_hi,
    output logic [tdy_pkg::LINE_BYTES-1:0] o_mask
);

  assign o_mask = tdy_out_lane_mask(i_lo, i_hi);

endmodule
