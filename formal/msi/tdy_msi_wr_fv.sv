// Proof harness of the interrupt write side of tdy_inb_wr, against the AXI rules and the message unit's rule.
module tdy_msi_wr_fv
  import tdy_pkg::*;
#(
    parameter int unsigned STAMP_W = 6
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_dl_up,
    input logic         i_contained,
    input tdy_glb_ctl_t i_glb_ctl,

    input logic                       i_host_wr_valid,
    input tdy_rx_line_t               i_host_wr,
    input logic         [STAMP_W-1:0] i_host_wr_seq,

    input logic        i_msi_wr_valid,
    input tdy_msi_wr_t i_msi_wr,

    input logic           i_aw_ready,
    input logic           i_w_ready,
    input logic           i_b_valid,
    input tdy_axi_bresp_t i_b
);

  // RESET
  // The first cycle is a reset, later resets come from i_rst_n
  logic init_r = 1'b1;
  logic rst_n;

  assign rst_n = !init_r && i_rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // WRITE PATH
  logic           host_wr_ready;
  logic           msi_wr_ready;
  logic           msi_aw_done;
  logic           msi_b_done;
  logic     [1:0] msi_bresp;
  logic           aw_valid;
  tdy_axi_req_t   aw;
  logic           w_valid;
  tdy_axi_wbeat_t w;
  logic           p_retire_valid;
  logic     [5:0] p_retire_slot;
  logic           idle;
  tdy_err_evt_t   err_evt;

  tdy_inb_wr #(
      .STAGE_BYTES(1024),
      .STAMP_W    (STAMP_W)
  ) u_wr (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_dl_up         (i_dl_up),
      .i_contained     (i_contained),
      .i_glb_ctl       (i_glb_ctl),
      .i_host_wr_valid (i_host_wr_valid),
      .i_host_wr       (i_host_wr),
      .i_host_wr_seq   (i_host_wr_seq),
      .o_host_wr_ready (host_wr_ready),
      .i_msi_wr_valid  (i_msi_wr_valid),
      .i_msi_wr        (i_msi_wr),
      .o_msi_wr_ready  (msi_wr_ready),
      .o_msi_aw_done   (msi_aw_done),
      .o_msi_b_done    (msi_b_done),
      .o_msi_bresp     (msi_bresp),
      .o_aw_valid      (aw_valid),
      .o_aw            (aw),
      .i_aw_ready      (i_aw_ready),
      .o_w_valid       (w_valid),
      .o_w             (w),
      .i_w_ready       (i_w_ready),
      .i_b_valid       (i_b_valid),
      .i_b             (i_b),
      .o_p_retire_valid(p_retire_valid),
      .o_p_retire_slot (p_retire_slot),
      .o_idle          (idle),
      .o_err_evt       (err_evt)
  );

  // AXI WRITES OPEN
  // One AWID per port, so B answers the writes in AW order. A write can be
  // answered once its AW and its last W beat have been taken.
  localparam int unsigned OPEN_W = 8;
  logic [OPEN_W-1:0] aw_open_r;  // AW taken, no B yet
  logic [OPEN_W-1:0] w_open_r;  // last W beat taken, no B yet

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      aw_open_r <= '0;
      w_open_r  <= '0;
    end else begin
      aw_open_r <= aw_open_r + OPEN_W'(aw_valid && i_aw_ready) - OPEN_W'(i_b_valid);
      w_open_r  <= w_open_r + OPEN_W'(w_valid && i_w_ready && w.last) - OPEN_W'(i_b_valid);
    end
  end

  // INTERRUPT WRITES HANDED OVER
  logic [1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + 2'(i_msi_wr_valid && msi_wr_ready) - 2'(msi_b_done);
    end
  end

  // ENVIRONMENT
  // AWREADY, WREADY, BRESP and every host write input are free. The message
  // unit raises a write only while none is held, which the msg task proves.
  always_comb begin
    if (rst_n) begin
      assume (!i_b_valid || aw_open_r != '0);
      assume (!i_b_valid || w_open_r != '0);
      assume (!i_msi_wr_valid || held_r == '0);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (!msi_b_done || held_r != '0);
      assert (held_r != '0 || msi_wr_ready);
    end
  end

  // INDUCTION INVARIANTS
  // The interrupt write in flight is followed through the AW register, the W
  // order FIFO, the read stage and the W skid FIFO, and its entry in the burst
  // FIFO is placed against the writes whose last W beat has been taken.
  // Skid beats carry no MSI flag, so the harness keeps one beside each entry.
  logic [2:0] skid_msi_r;

  always_ff @(posedge i_clk) begin
    if (u_wr.u_w.rd_valid_r && u_wr.u_w.u_skid.o_push_ready) begin
      skid_msi_r[u_wr.u_w.u_skid.wptr_r] <= u_wr.u_w.rd_msi_r;
    end
  end

  logic [2:0] wq_msi;
  logic [1:0] wq_msi_pos;
  logic [2:0] wq_host_slot[2];
  logic [1:0] skid_last;
  logic [1:0] skid_msi;
  logic [1:0] skid_last_ahead;
  logic       skid_msi_last;  // every MSI beat in the skid FIFO is a last beat
  logic [6:0] ret_msi;
  logic [5:0] ret_msi_pos;
  logic       rd_last;
  logic       rd_msi;
  logic [3:0] beat_ahead;  // last beats to be taken ahead of the MSI's own

  always_comb begin
    logic [1:0] wq_index;
    logic [1:0] skid_index;
    logic [2:0] skid_sum;
    logic [5:0] ret_index;
    wq_msi = '0;
    wq_msi_pos = '0;
    wq_host_slot[0] = '0;
    wq_host_slot[1] = '0;
    for (int k = 0; k < 4; k++) begin
      wq_index = u_wr.u_w.u_wq.rptr_r + 2'(k);
      if (3'(k) < u_wr.u_w.u_wq.count_r) begin
        if (u_wr.u_w.u_wq.mem_r[wq_index][4]) begin
          wq_msi = wq_msi + 3'd1;
          wq_msi_pos = 2'(k);
        end else if (u_wr.u_w.u_wq.mem_r[wq_index][3]) begin
          wq_host_slot[1] = wq_host_slot[1] + 3'd1;
        end else begin
          wq_host_slot[0] = wq_host_slot[0] + 3'd1;
        end
      end
    end

    skid_last = '0;
    skid_msi = '0;
    skid_last_ahead = '0;
    skid_msi_last = 1'b1;
    for (int k = 0; k < 3; k++) begin
      skid_sum = 3'(u_wr.u_w.u_skid.rptr_r) + 3'(k);
      skid_index = (skid_sum >= 3'd3) ? 2'(skid_sum - 3'd3) : 2'(skid_sum);
      if (2'(k) < u_wr.u_w.u_skid.count_r) begin
        if (skid_msi_r[skid_index]) begin
          skid_msi = skid_msi + 2'd1;
          skid_last_ahead = skid_last;
          skid_msi_last = skid_msi_last && u_wr.u_w.u_skid.mem_r[skid_index][0];
        end
        if (u_wr.u_w.u_skid.mem_r[skid_index][0]) begin
          skid_last = skid_last + 2'd1;
        end
      end
    end

    ret_msi = '0;
    ret_msi_pos = '0;
    for (int k = 0; k < 64; k++) begin
      ret_index = u_wr.u_ret.u_bursts.rptr_r + 6'(k);
      if (7'(k) < u_wr.u_ret.u_bursts.count_r && u_wr.u_ret.u_bursts.mem_r[ret_index][7]) begin
        ret_msi = ret_msi + 7'd1;
        ret_msi_pos = 6'(k);
      end
    end

    rd_last = u_wr.u_w.rd_valid_r && u_wr.u_w.rd_last_r;
    rd_msi = u_wr.u_w.rd_valid_r && u_wr.u_w.rd_msi_r;

    if (skid_msi != '0) begin
      beat_ahead = 4'(skid_last_ahead);
    end else if (rd_msi) begin
      beat_ahead = 4'(skid_last);
    end else begin
      beat_ahead = 4'(skid_last) + 4'(rd_last) + 4'(wq_msi_pos);
    end
  end

  always_comb begin
    if (rst_n) begin
      // FIFO pointers
      assert (u_wr.u_w.u_wq.rptr_r + 2'(u_wr.u_w.u_wq.count_r) == u_wr.u_w.u_wq.wptr_r);
      assert (u_wr.u_w.u_wq.count_r <= 3'd4);
      assert (u_wr.u_w.u_skid.rptr_r < 2'd3 && u_wr.u_w.u_skid.wptr_r < 2'd3);
      assert (u_wr.u_w.u_skid.count_r <= 2'd3);
      assert ((3'(u_wr.u_w.u_skid.rptr_r) + 3'(u_wr.u_w.u_skid.count_r) == 3'(u_wr.u_w.u_skid.wptr_r))
          || (3'(u_wr.u_w.u_skid.rptr_r) + 3'(u_wr.u_w.u_skid.count_r)
          == 3'(u_wr.u_w.u_skid.wptr_r) + 3'd3));
      assert (u_wr.u_ret.u_bursts.rptr_r + 6'(u_wr.u_ret.u_bursts.count_r)
          == u_wr.u_ret.u_bursts.wptr_r);
      assert (u_wr.u_ret.u_bursts.count_r <= 7'd64);

      // writes open against the FIFOs
      assert (aw_open_r == 8'(u_wr.u_ret.u_bursts.count_r));
      assert (w_open_r <= aw_open_r);
      assert (aw_open_r - w_open_r
          == 8'(u_wr.u_w.u_wq.count_r) + 8'(rd_last) + 8'(skid_last));
      assert (!u_wr.aw_valid_r || u_wr.u_ret.u_bursts.count_r != 7'd64);
      assert (3'(u_wr.u_w.u_skid.count_r) + 3'(u_wr.u_w.rd_valid_r) <= 3'd3);

      // host slots
      for (int slot = 0; slot < 2; slot++) begin
        assert (wq_host_slot[slot] == 3'(u_wr.issued_r[slot]));
        assert (!u_wr.staged_r[slot] || !u_wr.issued_r[slot]);
      end
      if (u_wr.aw_valid_r && !u_wr.aw_msi_r) begin
        assert (u_wr.staged_r[u_wr.aw_slot_r] && !u_wr.issued_r[u_wr.aw_slot_r]);
      end

      // the interrupt write in flight
      assert (held_r <= 2'd1);
      assert (7'(held_r) == 7'(u_wr.msi_valid_r) + ret_msi + 7'(msi_b_done));
      assert (!(u_wr.aw_valid_r && u_wr.aw_msi_r) || u_wr.msi_valid_r);
      assert (7'(wq_msi) + 7'(rd_msi) + 7'(skid_msi) <= ret_msi);
      assert (u_wr.u_w.msi_pending_r == (wq_msi != '0 || rd_msi));
      assert (skid_msi_last);
      assert (!u_wr.u_w.rd_msi_r || u_wr.u_w.rd_last_r);
      if (ret_msi != '0) begin
        if (wq_msi != '0 || rd_msi || skid_msi != '0) begin
          assert (8'(ret_msi_pos) == w_open_r + 8'(beat_ahead));
        end else begin
          assert (8'(ret_msi_pos) < w_open_r);
        end
      end
    end
  end

  // REACHABILITY
  // The cover run must reach an interrupt write answered behind the B of a
  // host write, and a second one taken after the B of the first
  logic [1:0] msi_total_r;  // saturating
  logic [1:0] b_total_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      msi_total_r <= '0;
      b_total_r   <= '0;
    end else begin
      if (i_msi_wr_valid && msi_wr_ready && msi_total_r != 2'd3) begin
        msi_total_r <= msi_total_r + 2'd1;
      end
      if (i_b_valid && b_total_r != 2'd3) begin
        b_total_r <= b_total_r + 2'd1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (msi_b_done && msi_total_r == 2'd1 && b_total_r == 2'd2);
      cover (i_msi_wr_valid && msi_wr_ready && msi_total_r == 2'd1 && held_r == '0);
    end
  end

endmodule
