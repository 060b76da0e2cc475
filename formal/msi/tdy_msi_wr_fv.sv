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

  // REACHABILITY
  // The bounded run must reach an interrupt write answered behind the B of a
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
