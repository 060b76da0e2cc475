// Cover points of receive and transmit ordering and of transmit credits.
`default_nettype none

module tdy_cov_ord_rx
  import tdy_pkg::*;
#(
    parameter int unsigned STAMP_W = 16
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_dl_up,
    input logic               i_p_first,      // first line of a posted TLP taken
    input logic               i_p_ro,
    input logic               i_p_write,
    input logic               i_p_msi,
    input logic               i_p_host_write,
    input logic [  LEN_W-1:0] i_p_length,
    input logic [STAMP_W-1:0] i_p_seq,
    input logic               i_msi_held,
    input logic               i_cpl_first,    // first line of a completion taken
    input logic               i_cpl_ro,
    input logic               i_cpl_ido,
    input logic               i_np_ido_pass,
    input logic [STAMP_W-1:0] i_issue_seq,
    input logic [STAMP_W-1:0] i_retire_seq
);

  logic               unretired;
  logic [STAMP_W-1:0] in_flight;
  logic [STAMP_W-1:0] since_last;
  logic [       13:0] run_bytes_r;
  logic [STAMP_W-1:0] last_seq_r;
  logic               last_valid_r;

  assign unretired = i_issue_seq != i_retire_seq;
  assign in_flight = i_issue_seq - i_retire_seq;
  assign since_last = i_issue_seq - last_seq_r;

  // Host write bytes taken since the last MSI, saturating at 8 KB
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      run_bytes_r  <= '0;
      last_seq_r   <= '0;
      last_valid_r <= 1'b0;
    end else if (i_p_first && i_p_msi) begin
      run_bytes_r <= '0;
    end else if (i_p_first && i_p_host_write) begin
      last_seq_r   <= i_p_seq;
      last_valid_r <= 1'b1;
      if (!run_bytes_r[13]) begin
        run_bytes_r <= run_bytes_r + ((i_p_length == '0) ? 14'd4096 : 14'({i_p_length, 2'b00}));
      end
    end
  end

  // Retirement is in stamp order, so the last host write is unretired
  // exactly when its stamp is among the in-flight ones.
  c_msi_behind_4k_of_writes : cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      i_p_first && i_p_msi && run_bytes_r >= 14'd4096 && last_valid_r && since_last <= in_flight);
  c_ro_write_passes_held_msi : cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      i_p_first && i_p_ro && i_p_write && i_msi_held);
  c_ro_cpl_passes_writes : cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      i_cpl_first && i_cpl_ro && unretired);
  c_ido_cpl_passes_writes : cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      i_cpl_first && !i_cpl_ro && i_cpl_ido && unretired);
  c_ido_np_passes_writes : cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      i_np_ido_pass);

endmodule

bind tdy_ord_rx tdy_cov_ord_rx #(
    .STAMP_W(STAMP_W)
) u_cov_ord_rx (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_dl_up       (i_dl_up),
    .i_p_first     (p_first),
    .i_p_ro        (i_p.desc.hdr.dw0.ro),
    .i_p_write     (i_p.desc.route inside {ROUTE_HOST_WRITE, ROUTE_MSI, ROUTE_PEER0, ROUTE_PEER1,
                                           ROUTE_PEER2, ROUTE_PEER3}),
    .i_p_msi       (i_p.desc.route == ROUTE_MSI),
    .i_p_host_write(i_p.desc.route == ROUTE_HOST_WRITE),
    .i_p_length    (i_p.desc.hdr.dw0.length),
    .i_p_seq       (issue_seq),
    .i_msi_held    (msi_held),
    .i_cpl_first   (cpl_first),
    .i_cpl_ro      (i_cpl.desc.hdr.dw0.ro),
    .i_cpl_ido     (i_cpl.desc.hdr.dw0.ido),
    .i_np_ido_pass (np_first && i_dl_up && i_np.desc.hdr.dw0.ido
        && (i_np.desc.route inside {ROUTE_HOST_READ, ROUTE_PEER0, ROUTE_PEER1, ROUTE_PEER2,
                                    ROUTE_PEER3}) && (retire_seq != issue_seq)),
    .i_issue_seq   (issue_seq),
    .i_retire_seq  (retire_seq)
);

// Credits are judged on the head of each queue. A type is exhausted when its
// head waits for credits, and refilled when the same head then has them.
// The transmit queues have no ID-Based Ordering rule, so only Relaxed
// Ordering has a transmit-side point.
module tdy_cov_ord_tx (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_dl_up,
    input logic [2:0] i_head_valid,
    input logic [2:0] i_credit_ok,
    input logic       i_ro_cpl_passes,
    input logic       i_stall
);

  logic [2:0] blocked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      blocked_r <= '0;
    end else begin
      blocked_r <= i_head_valid & ~i_credit_ok;
    end
  end

  c_p_credits_exhausted : cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      i_head_valid[0] && !i_credit_ok[0]);
  c_p_credits_refilled : cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      blocked_r[0] && i_head_valid[0] && i_credit_ok[0]);
  c_np_credits_exhausted : cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      i_head_valid[1] && !i_credit_ok[1]);
  c_np_credits_refilled : cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      blocked_r[1] && i_head_valid[1] && i_credit_ok[1]);
  c_cpl_credits_exhausted : cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      i_head_valid[2] && !i_credit_ok[2]);
  c_cpl_credits_refilled : cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      blocked_r[2] && i_head_valid[2] && i_credit_ok[2]);
  c_ro_cpl_passes_posted : cover property (@(posedge i_clk) disable iff (!i_rst_n || !i_dl_up)
      i_ro_cpl_passes);
  c_tx_stall : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stall);

endmodule

bind tdy_ord_tx tdy_cov_ord_tx u_cov_ord_tx (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_dl_up        (i_dl_up),
    .i_head_valid   (head_valid),
    .i_credit_ok    (credit_ok),
    .i_ro_cpl_passes(enq[Q_CPL] && enq_ro[Q_CPL] && (u_order.p_ahead != '0)),
    .i_stall        (o_stall)
);

`default_nettype wire
