// Cover points of containment triggers and release, and of ACS refusals.
`default_nettype none

module tdy_cov_dpc
  import tdy_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_accept,
    input tdy_dpc_reason_e i_reason,
    input logic            i_trigger_held,  // a trigger while already contained
    input logic            i_release,
    input logic            i_release_busy   // release written while still settling
);

  c_trigger_unc_error : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_accept && i_reason == DPC_UNC_ERROR);
  c_trigger_err_nonfatal : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_accept && i_reason == DPC_ERR_NONFATAL);
  c_trigger_err_fatal : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_accept && i_reason == DPC_ERR_FATAL);
  c_trigger_surprise_down : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_accept && i_reason == DPC_SURPRISE_DOWN);
  c_trigger_tx_stall : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_accept && i_reason == DPC_TX_STALL);
  c_trigger_software : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_accept && i_reason == DPC_SOFTWARE);
  c_trigger_while_contained : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_trigger_held);
  c_release : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_release);
  c_release_while_busy : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_release_busy);

endmodule

bind tdy_dpc tdy_cov_dpc u_cov_dpc (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_accept      (accept),
    .i_reason      (trigger_reason),
    .i_trigger_held(any_trigger && status_r),
    .i_release     (release_accept),
    .i_release_busy(release_write && status_r && busy_r)
);

module tdy_cov_acs (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_refused,
    input logic i_source_bad,
    input logic i_translation_blocked,
    input logic i_egress_blocked
);

  c_acs_source_validation : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused && i_source_bad);
  c_acs_translation_blocking : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused && i_translation_blocked);
  c_acs_egress_control : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refused && i_egress_blocked);

endmodule

bind tdy_inb_chk tdy_cov_acs u_cov_acs (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_refused            (accepted && err_kind == ERR_ACS),
    .i_source_bad         (h3_src_bad_r),
    .i_translation_blocked(h3_at_bad_r && translation_block),
    .i_egress_blocked     (route_acs)
);

`default_nettype wire
