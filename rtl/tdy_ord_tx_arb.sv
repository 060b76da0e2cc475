// Round-robin arbiter that hands the next eligible queue head to the serialiser.
module tdy_ord_tx_arb
  import tdy_pkg::*;
  import tdy_ord_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hold,   // flush or stall, nothing is granted

    input logic          [NUM_FC_TYPES-1:0] i_head_valid,
    input tdy_tx_entry_t [NUM_FC_TYPES-1:0] i_head,
    input logic          [NUM_FC_TYPES-1:0] i_credit_ok,
    input logic                             i_np_free,     // a NP head is past its P TLPs
    input logic                             i_cpl_free,
    input logic                             i_peer_room,   // a peer read may be granted

    output logic        [NUM_FC_TYPES-1:0] o_grant,
    output logic                           o_job_valid,
    output tdy_tx_job_t                    o_job,
    input  logic                           i_job_ready
);

  localparam int unsigned NUM_Q = NUM_FC_TYPES;

  logic [  NUM_Q-1:0] eligible;
  logic [QUEUE_W-1:0] last_grant_r;
  logic [QUEUE_W-1:0] grant_queue;

  always_comb begin
    eligible[Q_P] = i_head_valid[Q_P] && i_credit_ok[Q_P];
    eligible[Q_NP] = i_head_valid[Q_NP] && i_credit_ok[Q_NP] && i_np_free
        && (!i_head[Q_NP].peer || i_peer_room);
    eligible[Q_CPL] = i_head_valid[Q_CPL] && i_credit_ok[Q_CPL] && i_cpl_free;
    if (!i_job_ready || i_hold) begin
      eligible = '0;
    end

    // Round robin, starting after the last queue granted
    o_grant = '0;
    grant_queue = '0;
    for (int step = NUM_Q; step >= 1; step--) begin
      logic [QUEUE_W-1:0] candidate;
      candidate = (32'(last_grant_r) + step >= NUM_Q) ?
          QUEUE_W'(32'(last_grant_r) + step - NUM_Q) : QUEUE_W'(32'(last_grant_r) + step);
      if (eligible[candidate]) begin
        o_grant = '0;
        o_grant[candidate] = 1'b1;
        grant_queue = candidate;
      end
    end
    o_job_valid = |o_grant;

    o_job = '0;
    o_job.source = grant_queue;
    o_job.entry = i_head[grant_queue];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_grant_r <= Q_CPL;
    end else if (o_job_valid) begin
      last_grant_r <= grant_queue;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_head_valid) == '0);

  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> i_job_ready);

  a_last_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(last_grant_r) < NUM_Q);
`endif

endmodule
