// Two ECRC checks side by side on beat streams whose end beat agrees with the STP length.
module tdy_eq_ecrc_frame
  import tdy_pkg::*;
(
    input logic             i_clk,
    input logic             i_valid,
    input logic             i_sop,
    input logic [MAC_W-1:0] i_data,
    input logic [     10:0] i_stp_len,
    input logic             i_end_kept  // clear when the link drops with the end beat
);

  localparam int unsigned COV_W = 13;

  logic init_r = 1'b1;
  logic rst_n;

  assign rst_n = !init_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // FRAMING
  // DWs ahead of the digest still to come, counted from the token as the
  // check counts them. The beat holding the LCRC, two DWs on, is the end
  // beat, and its end reaches the check one stage later. A start beat may cut
  // a TLP short, as the first TLP after a link loss does.
  logic                    in_tlp_r;
  logic signed [COV_W-1:0] cov_r;
  logic signed [COV_W-1:0] cov_now;
  logic                    last_beat;
  logic                    end_r;
  logic                    check_end;

  assign cov_now   = i_sop ? $signed(COV_W'(i_stp_len)) - COV_W'(2) : cov_r;
  assign last_beat = cov_now < $signed(COV_W'(MAC_DWORDS - 1));
  assign check_end = end_r && i_end_kept;

  always_comb begin
    if (!rst_n) begin
      assume (!i_valid);
    end
    if (i_valid && !i_sop) begin
      assume (in_tlp_r);
    end
    // a TLP holds at least the token and the LCRC
    if (i_valid && i_sop) begin
      assume (i_stp_len >= 11'd2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      in_tlp_r <= 1'b0;
      cov_r    <= '0;
      end_r    <= 1'b0;
    end else begin
      if (i_valid) begin
        in_tlp_r <= !last_beat;
        cov_r    <= cov_now - COV_W'(MAC_DWORDS);
      end
      end_r <= i_valid && last_beat;
    end
  end

  // CHECKS
  // Both copies have their count and digest registers exposed as outputs by
  // the proof script, so the invariants below can name them.
  logic                    gold_bad;
  logic                    gate_bad;
  logic signed [COV_W-1:0] gold_cov;
  logic signed [COV_W-1:0] gate_cov;
  logic        [     31:0] gold_digest1;
  logic        [     31:0] gate_digest1;
  logic        [     31:0] gold_digest2;
  logic        [     31:0] gate_digest2;

  tdy_eq_ecrc_gold u_gold (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_valid  (i_valid),
      .i_sop    (i_sop),
      .i_data   (i_data),
      .i_stp_len(i_stp_len),
      .i_end    (check_end),
      .o_bad    (gold_bad),
      .cov_r    (gold_cov),
      .digest1_r(gold_digest1),
      .digest2_r(gold_digest2)
  );

  tdy_eq_ecrc_gate u_gate (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_valid  (i_valid),
      .i_sop    (i_sop),
      .i_data   (i_data),
      .i_stp_len(i_stp_len),
      .i_end    (check_end),
      .o_bad    (gate_bad),
      .cov_r    (gate_cov),
      .digest1_r(gate_digest1),
      .digest2_r(gate_digest2)
  );

  // ASSERTIONS
  logic verdict_r;  // o_bad is the verdict of the TLP that ended last cycle

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      verdict_r <= 1'b0;
    end else begin
      verdict_r <= check_end;
    end
  end

  always_comb begin
    if (rst_n) begin
      // induction invariants
      assert (gold_cov == cov_r && gate_cov == cov_r);
      assert (!in_tlp_r || cov_r >= -1);
      assert (!(in_tlp_r && cov_r == -1) || gold_digest1 == gate_digest1);
      assert (!end_r || gold_digest1 == gate_digest1);
      assert (!verdict_r || gold_digest2 == gate_digest2);

      // the verdicts agree
      assert (!verdict_r || gold_bad == gate_bad);
    end
  end

endmodule
