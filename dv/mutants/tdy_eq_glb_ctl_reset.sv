// Reset value of the global control registers as a module, for eqy.
module tdy_eq_glb_ctl_reset
  import tdy_pkg::*;
  import tdy_regs_pkg::*;
(
    output tdy_glb_ctl_t o_value
);

  assign o_value = glb_ctl_reset();

endmodule
