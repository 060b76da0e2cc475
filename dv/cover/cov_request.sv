// Cover points of outstanding requests: completion checks, timeouts and CRS retry.
`default_nettype none

module tdy_cov_cpl (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_first,       // first line of a completion at the check
    input logic       i_known,
    input logic [2:0] i_status,
    input logic       i_partial,
    input logic       i_ends_rcb
);

  c_cpl_known_sc : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first && i_known && i_status == 3'b000);
  c_cpl_known_ur : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first && i_known && i_status == 3'b001);
  c_cpl_known_crs : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first && i_known && i_status == 3'b010);
  c_cpl_known_ca : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first && i_known && i_status == 3'b100);
  c_cpl_partial_at_rcb : cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_first && i_known && i_partial && i_ends_rcb);
  c_cpl_unexpected : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first && !i_known);

endmodule

bind tdy_cpl tdy_cov_cpl u_cov_cpl (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_first   (c2_valid_r && c2_sop_r),
    .i_known   (c2_known),
    .i_status  (c2_status_r),
    .i_partial (c2_partial_r),
    .i_ends_rcb(c2_ends_rcb_r)
);

module tdy_cov_tag (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_timeout,
    input logic i_crs_wait,
    input logic i_crs_answer,
    input logic i_crs_resend,
    input logic i_crs_limit,
    input logic i_quarantine_expire,
    input logic i_flush_answer
);

  c_cpl_timeout : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_timeout);
  c_crs_retry_wait : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_crs_wait);
  c_crs_visible_answer : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_crs_answer);
  c_crs_retry_sent : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_crs_resend);
  c_crs_limit_reached : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_crs_limit);
  c_quarantine_expired : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_quarantine_expire);
  c_flush_answer : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_answer);

endmodule

bind tdy_tag tdy_cov_tag u_cov_tag (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_timeout          (timeout_hit),
    .i_crs_wait         (upd_apply && upd_kind == EV_CRS && !answer),
    .i_crs_answer       (upd_apply && upd_kind == EV_CRS && answer),
    .i_crs_resend       (rs_send),
    .i_crs_limit        (upd_apply && upd_kind == EV_CRS_LIMIT),
    .i_quarantine_expire(upd_apply && upd_kind == EV_QUAR_EXPIRE),
    .i_flush_answer     (upd_kind == EV_FLUSH && answer)
);

`default_nettype wire
