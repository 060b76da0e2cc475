// Window match function of the shared package as a module, for eqy.
module tdy_eq_win_match
  import tdy_pkg::*;
(
    input  logic           [AXI_ADDR_W-1:0] i_addr,
    input  logic           [AXI_ADDR_W-1:0] i_base,
    input  logic           [           5:0] i_size_log2,
    output tdy_win_match_t                  o_match
);

  assign o_match = tdy_win_match(i_addr, i_base, i_size_log2);

endmodule
