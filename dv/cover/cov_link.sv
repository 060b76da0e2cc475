// Cover points of the link layer: Ack and Nak, replay, duplicates and bad packets.
`default_nettype none

module tdy_cov_dll_tx (
    input logic i_clk,
    input logic i_clear,
    input logic i_acknak_valid,
    input logic i_acknak_nak,
    input logic i_ack_in_window,
    input logic i_nak_replay,
    input logic i_timer_expire,
    input logic i_rollover,
    input logic i_replay_begin,
    input logic i_replay_run
);

  c_nak_in_window : cover property (@(posedge i_clk) disable iff (i_clear)
      i_acknak_valid && i_acknak_nak && i_ack_in_window);
  c_nak_replay : cover property (@(posedge i_clk) disable iff (i_clear) i_nak_replay);
  c_nak_outside_window : cover property (@(posedge i_clk) disable iff (i_clear)
      i_acknak_valid && i_acknak_nak && !i_ack_in_window);
  c_ack_outside_window : cover property (@(posedge i_clk) disable iff (i_clear)
      i_acknak_valid && !i_acknak_nak && !i_ack_in_window);
  c_replay_timer_expired : cover property (@(posedge i_clk) disable iff (i_clear) i_timer_expire);
  c_replay_begin : cover property (@(posedge i_clk) disable iff (i_clear) i_replay_begin);
  c_replay_rollover : cover property (@(posedge i_clk) disable iff (i_clear) i_rollover);
  c_nak_during_replay : cover property (@(posedge i_clk) disable iff (i_clear) i_nak_replay && i_replay_run);

endmodule

bind tdy_dll_tx tdy_cov_dll_tx u_cov_dll_tx (
    .i_clk          (i_clk),
    .i_clear        (clear),
    .i_acknak_valid (i_acknak_valid),
    .i_acknak_nak   (i_acknak_nak),
    .i_ack_in_window(ack_in_window),
    .i_nak_replay   (nak_replay),
    .i_timer_expire (timer_expire),
    .i_rollover     (rollover),
    .i_replay_begin (replay_begin),
    .i_replay_run   (replay_run_r)
);

// A DLLP lost on the wire never reaches the block, so the receive side
// covers the DLLPs it discards for a bad CRC.
module tdy_cov_dll_rx (
    input logic i_clk,
    input logic i_clear,
    input logic i_duplicate_end,
    input logic i_bad_end,
    input logic i_nullified_end,
    input logic i_bad_dllp,
    input logic i_nak_sent
);

  c_duplicate_tlp : cover property (@(posedge i_clk) disable iff (i_clear) i_duplicate_end);
  c_bad_tlp : cover property (@(posedge i_clk) disable iff (i_clear) i_bad_end);
  c_nullified_tlp : cover property (@(posedge i_clk) disable iff (i_clear) i_nullified_end);
  c_bad_dllp_discarded : cover property (@(posedge i_clk) disable iff (i_clear) i_bad_dllp);
  c_nak_sent : cover property (@(posedge i_clk) disable iff (i_clear) i_nak_sent);

endmodule

bind tdy_dll_rx tdy_cov_dll_rx u_cov_dll_rx (
    .i_clk          (i_clk),
    .i_clear        (clear),
    .i_duplicate_end(duplicate_end),
    .i_bad_end      (bad_end),
    .i_nullified_end(r2_end && nullified),
    .i_bad_dllp     (bad_dllp_r),
    .i_nak_sent     (i_nak_sent)
);

`default_nettype wire
