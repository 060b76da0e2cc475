// Stall timer that flags a queue head waiting past the programmed limit.
module tdy_ord_tx_timer
  import tdy_pkg::*;
  import tdy_ord_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,
    input logic i_hard_flush, // link down or containment

    input logic         [NUM_FC_TYPES-1:0] i_head_valid,
    input tdy_tlp_hdr_t [NUM_FC_TYPES-1:0] i_head_hdr,
    input logic         [NUM_FC_TYPES-1:0] i_in_wait,     // a line held back for room
    input logic         [NUM_FC_TYPES-1:0] i_grant,

    input  logic         [TIMER_US_W-1:0] i_tx_stall_us,
    output logic                          o_stall,        // pulse, a head waited past the limit
    output tdy_err_evt_t                  o_err_evt
);

  localparam int unsigned NUM_Q = NUM_FC_TYPES;

  logic [NUM_Q-1:0][TIMER_US_W-1:0] wait_us_r;
  logic [NUM_Q-1:0] over_limit;
  logic stall_nxt;
  logic stall_r;
  logic [QUEUE_W-1:0] stall_queue;
  tdy_err_evt_t err_nxt;
  tdy_err_evt_t err_r;

  // WAIT COUNTS
  // A queue waits while it has a head, or while a line is held back for room.
  // Only a TLP leaving the queue restarts its count.
  always_ff @(posedge i_clk) begin
    for (int q = 0; q < NUM_Q; q++) begin
      if (!i_rst_n || i_hard_flush || stall_r || i_grant[q] || !(i_head_valid[q] || i_in_wait[q]))
      begin
        wait_us_r[q] <= '0;
      end else if (i_tick_1us && wait_us_r[q] != '1) begin
        wait_us_r[q] <= wait_us_r[q] + 1'b1;
      end
    end
  end

  // STALL EVENT
  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      over_limit[q] = (i_tx_stall_us != '0) && (wait_us_r[q] > i_tx_stall_us);
    end
    stall_nxt   = |over_limit && !stall_r && !i_hard_flush;

    stall_queue = Q_CPL;
    for (int q = NUM_Q - 1; q >= 0; q--) begin
      if (over_limit[q]) begin
        stall_queue = QUEUE_W'(q);
      end
    end

    err_nxt = '0;
    err_nxt.unc[UNC_TX_STALL] = stall_nxt;
    err_nxt.hdr_valid = stall_nxt && i_head_valid[stall_queue];
    err_nxt.hdr = i_head_hdr[stall_queue];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= 1'b0;
      err_r   <= '0;
    end else begin
      stall_r <= stall_nxt;
      err_r   <= err_nxt;
    end
  end

  assign o_stall   = stall_r;
  assign o_err_evt = err_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_stall_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stall |=> !o_stall);

  a_stall_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stall == o_err_evt.unc[UNC_TX_STALL]);
`endif

endmodule
