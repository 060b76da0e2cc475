// Proof harness of tdy_ord_rx at four scoreboard slots and 4-bit stamps.
module tdy_ord_rx_fv
  import tdy_pkg::*;
(
    input logic i_clk,
    input logic i_dl_up,

    input logic       i_p_valid,
    input logic       i_p_eop,
    input tdy_route_e i_p_route,
    input logic       i_p_ro,
    input logic       i_p_id,
    input logic       i_np_valid,
    input logic       i_np_eop,
    input tdy_route_e i_np_route,
    input logic       i_np_ido,
    input logic       i_np_id,
    input logic       i_cpl_valid,
    input logic       i_cpl_eop,
    input logic       i_cpl_ro,
    input logic       i_cpl_ido,
    input logic       i_cpl_id,

    input logic i_host_wr_ready,
    input logic i_msg_ready,
    input logic i_peer_p_ready,
    input logic i_host_rd_ready,
    input logic i_peer_np_ready,
    input logic i_ur_ready,
    input logic i_cpl_ready,

    input logic       i_p_retire_valid,
    input logic [1:0] i_p_retire_slot,
    input logic       i_msi_issued,
    input logic       i_watch,           // follow this MSI

    // Heads of the second copy, for the posted property only
    input logic               i_np2_valid,
    input tdy_rx_line_t       i_np2,
    input logic         [3:0] i_np2_stamp,
    input logic               i_cpl2_valid,
    input tdy_rx_line_t       i_cpl2,
    input logic         [3:0] i_cpl2_stamp,
    input logic               i_host_rd2_ready,
    input logic               i_peer_np2_ready,
    input logic               i_ur2_ready,
    input logic               i_cpl2_ready
);

  localparam int unsigned STAMP_W = 4;
  localparam int unsigned SB_ENTRIES = 4;
  localparam int unsigned COUNT_W = 3;  // posted TLPs offered and not retired, at most five

  function automatic tdy_rx_line_t make(input logic sop, input logic eop, input tdy_fc_type_e fc,
                                        input tdy_route_e route, input logic ro, input logic ido,
                                        input logic id);
    tdy_rx_line_t line;
    line = '0;
    line.sop = sop;
    line.eop = eop;
    line.desc.fc_type = fc;
    line.desc.route = route;
    line.desc.lines = 8'd1;
    line.desc.hdr.dw0.ro = ro;
    line.desc.hdr.dw0.ido = ido;
    line.desc.hdr.dw1[16] = id;
    return line;
  endfunction

  logic init_r = 1'b1;
  logic rst_n;

  assign rst_n = !init_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // HEADS
  // Each head is offered until taken, and its first line carries sop. A
  // posted TLP counts as received when its first line is first offered, and
  // a NP or CPL head takes as stamp the posted TLPs received before it.
  logic p_busy_r;
  logic np_busy_r;
  logic cpl_busy_r;
  logic p_wait_r;
  logic np_wait_r;
  logic cpl_wait_r;
  logic p_new;
  logic np_new;
  logic cpl_new;
  logic [STAMP_W-1:0] received_r;
  logic [STAMP_W-1:0] np_stamp;
  logic [STAMP_W-1:0] np_stamp_r;
  logic [STAMP_W-1:0] cpl_stamp;
  logic [STAMP_W-1:0] cpl_stamp_r;
  tdy_rx_line_t p_line;
  tdy_rx_line_t np_line;
  tdy_rx_line_t cpl_line;
  logic p_ready;
  logic np_ready;
  logic cpl_ready;

  assign p_line = make(!p_busy_r, i_p_eop, FC_P, i_p_route, i_p_ro, 1'b0, i_p_id);
  assign np_line = make(!np_busy_r, i_np_eop, FC_NP, i_np_route, 1'b0, i_np_ido, i_np_id);
  assign cpl_line = make(!cpl_busy_r, i_cpl_eop, FC_CPL, ROUTE_CPL, i_cpl_ro, i_cpl_ido, i_cpl_id);

  assign p_new = i_p_valid && !p_busy_r && !p_wait_r;
  assign np_new = i_np_valid && !np_busy_r && !np_wait_r;
  assign cpl_new = i_cpl_valid && !cpl_busy_r && !cpl_wait_r;
  assign np_stamp = np_new ? received_r : np_stamp_r;
  assign cpl_stamp = cpl_new ? received_r : cpl_stamp_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      p_busy_r   <= 1'b0;
      np_busy_r  <= 1'b0;
      cpl_busy_r <= 1'b0;
      p_wait_r   <= 1'b0;
      np_wait_r  <= 1'b0;
      cpl_wait_r <= 1'b0;
      received_r <= '0;
    end else begin
      if (i_p_valid && p_ready) p_busy_r <= !i_p_eop;
      if (i_np_valid && np_ready) np_busy_r <= !i_np_eop;
      if (i_cpl_valid && cpl_ready) cpl_busy_r <= !i_cpl_eop;
      p_wait_r   <= i_p_valid && !p_ready;
      np_wait_r  <= i_np_valid && !np_ready;
      cpl_wait_r <= i_cpl_valid && !cpl_ready;
      received_r <= received_r + STAMP_W'(p_new);
    end
    np_stamp_r  <= np_stamp;
    cpl_stamp_r <= cpl_stamp;
  end

  logic       p_eop_r;
  tdy_route_e p_route_r;
  logic       p_ro_r;
  logic       p_id_r;
  logic       np_eop_r;
  tdy_route_e np_route_r;
  logic       np_ido_r;
  logic       np_id_r;
  logic       cpl_eop_r;
  logic       cpl_ro_r;
  logic       cpl_ido_r;
  logic       cpl_id_r;

  always_ff @(posedge i_clk) begin
    {p_eop_r, p_route_r, p_ro_r, p_id_r} <= {i_p_eop, i_p_route, i_p_ro, i_p_id};
    {np_eop_r, np_route_r, np_ido_r, np_id_r} <= {i_np_eop, i_np_route, i_np_ido, i_np_id};
    {cpl_eop_r, cpl_ro_r, cpl_ido_r, cpl_id_r} <= {i_cpl_eop, i_cpl_ro, i_cpl_ido, i_cpl_id};
  end

  always_comb begin
    assume (i_p_route inside {ROUTE_HOST_WRITE, ROUTE_MSI, ROUTE_LOCAL_MSG, ROUTE_PEER0,
                              ROUTE_PEER1, ROUTE_PEER2, ROUTE_PEER3, ROUTE_DROP});
    assume (i_np_route inside {ROUTE_HOST_READ, ROUTE_PEER0, ROUTE_PEER1, ROUTE_PEER2,
                               ROUTE_PEER3, ROUTE_UR, ROUTE_DROP});
    if (p_wait_r) begin
      assume (i_p_valid && {i_p_eop, i_p_route, i_p_ro, i_p_id} ==
              {p_eop_r, p_route_r, p_ro_r, p_id_r});
    end
    if (np_wait_r) begin
      assume (i_np_valid && {i_np_eop, i_np_route, i_np_ido, i_np_id} ==
              {np_eop_r, np_route_r, np_ido_r, np_id_r});
    end
    if (cpl_wait_r) begin
      assume (i_cpl_valid && {i_cpl_eop, i_cpl_ro, i_cpl_ido, i_cpl_id} ==
              {cpl_eop_r, cpl_ro_r, cpl_ido_r, cpl_id_r});
    end
  end

  // DESIGN
  logic                       host_wr_valid;
  tdy_rx_line_t               host_wr;
  logic         [STAMP_W-1:0] host_wr_seq;
  logic                       msg_valid;
  tdy_rx_line_t               msg;
  logic         [STAMP_W-1:0] msg_seq;
  logic                       peer_p_valid;
  logic         [STAMP_W-1:0] peer_p_seq;
  logic         [STAMP_W-1:0] retire_seq;

  tdy_ord_rx #(
      .STAMP_W        (STAMP_W),
      .SB_ENTRIES     (SB_ENTRIES),
      .HOST_RETIRE_EXT(1'b1),
      .MSI_ISSUE_EXT  (1'b1)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_dl_up         (i_dl_up),
      .i_p_valid       (i_p_valid),
      .i_p             (p_line),
      .o_p_ready       (p_ready),
      .i_np_valid      (i_np_valid),
      .i_np            (np_line),
      .i_np_stamp      (np_stamp),
      .i_np_retired    (1'b0),
      .i_np_issued     (1'b0),
      .o_np_ready      (np_ready),
      .i_cpl_valid     (i_cpl_valid),
      .i_cpl           (cpl_line),
      .i_cpl_stamp     (cpl_stamp),
      .i_cpl_retired   (1'b0),
      .i_cpl_issued    (1'b0),
      .o_cpl_ready     (cpl_ready),
      .o_host_wr_valid (host_wr_valid),
      .o_host_wr       (host_wr),
      .o_host_wr_seq   (host_wr_seq),
      .i_host_wr_ready (i_host_wr_ready),
      .o_msg_valid     (msg_valid),
      .o_msg           (msg),
      .o_msg_seq       (msg_seq),
      .i_msg_ready     (i_msg_ready),
      .o_peer_p_valid  (peer_p_valid),
      .o_peer_p        (),
      .o_peer_p_seq    (peer_p_seq),
      .i_peer_p_ready  (i_peer_p_ready),
      .o_host_rd_valid (),
      .o_host_rd       (),
      .i_host_rd_ready (i_host_rd_ready),
      .o_peer_np_valid (),
      .o_peer_np       (),
      .i_peer_np_ready (i_peer_np_ready),
      .o_ur_valid      (),
      .o_ur            (),
      .i_ur_ready      (i_ur_ready),
      .o_cpl_valid     (),
      .o_cpl           (),
      .i_cpl_ready     (i_cpl_ready),
      .i_p_retire_valid(i_p_retire_valid),
      .i_p_retire_slot (i_p_retire_slot),
      .i_msi_issued    (i_msi_issued),
      .o_retire_seq    (retire_seq),
      .o_issue_seq     ()
  );

  // B RESPONSES
  // A host write gets its B only after it has left on o_host_wr, once, and
  // an MSI is reported issued only while one is held.
  logic [SB_ENTRIES-1:0] wait_b_r;
  logic [SB_ENTRIES-1:0] wait_b;
  logic                  host_wr_start;

  assign host_wr_start = host_wr_valid && i_host_wr_ready && host_wr.sop;

  always_comb begin
    wait_b = wait_b_r;
    if (i_p_retire_valid) wait_b[i_p_retire_slot] = 1'b0;
    if (host_wr_start) wait_b[host_wr_seq[1:0]] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      wait_b_r <= '0;
    end else begin
      wait_b_r <= wait_b;
    end
  end

  always_comb begin
    assume (!i_p_retire_valid || wait_b_r[i_p_retire_slot]);
    assume (!i_msi_issued || u_dut.msi_held);
  end

  // REFERENCE COUNTS
  // Posted TLPs received and not yet retired, in all and before each head.
  // Retirement is in order, so while a head has earlier posted TLPs left,
  // the one that retires is one of them.
  logic [COUNT_W-1:0] open_r;
  logic [COUNT_W-1:0] np_before;
  logic [COUNT_W-1:0] np_before_r;
  logic [COUNT_W-1:0] cpl_before;
  logic [COUNT_W-1:0] cpl_before_r;
  logic               retire_go;

  assign retire_go  = u_dut.retire_go;
  assign np_before  = np_new ? open_r : np_before_r;
  assign cpl_before = cpl_new ? open_r : cpl_before_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      open_r <= '0;
      np_before_r <= '0;
      cpl_before_r <= '0;
    end else begin
      open_r <= open_r + COUNT_W'(p_new) - COUNT_W'(retire_go);
      np_before_r <= np_before - COUNT_W'(retire_go && np_before != '0);
      cpl_before_r <= cpl_before - COUNT_W'(retire_go && cpl_before != '0);
    end
  end

  // Followed MSI and the host writes before it still without their B
  logic                  watched_r;
  logic [   STAMP_W-1:0] watch_seq_r;
  logic [SB_ENTRIES-1:0] earlier_r;
  logic                  msi_start;
  logic                  watch_passed;

  assign msi_start = msg_valid && i_msg_ready && msg.sop && msg.desc.route == ROUTE_MSI;
  assign watch_passed = watched_r && retire_go && retire_seq == watch_seq_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watched_r <= 1'b0;
      earlier_r <= '0;
    end else if (!watched_r) begin
      if (msi_start && i_watch) begin
        watched_r   <= 1'b1;
        watch_seq_r <= msg_seq;
        earlier_r   <= wait_b;
      end
    end else begin
      earlier_r <= earlier_r & wait_b;
      if (watch_passed) watched_r <= 1'b0;
    end
  end

  // SECOND COPY
  // Same posted stream, retirement and MSI reports, any NP and CPL heads.
  logic               p2_ready;
  logic               host_wr2_valid;
  logic [STAMP_W-1:0] host_wr2_seq;
  logic               msg2_valid;
  logic [STAMP_W-1:0] msg2_seq;
  logic               peer_p2_valid;
  logic [STAMP_W-1:0] peer_p2_seq;
  logic [STAMP_W-1:0] retire2_seq;

`ifdef PROVE_P
  tdy_ord_rx #(
      .STAMP_W        (STAMP_W),
      .SB_ENTRIES     (SB_ENTRIES),
      .HOST_RETIRE_EXT(1'b1),
      .MSI_ISSUE_EXT  (1'b1)
  ) u_dut2 (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_dl_up         (i_dl_up),
      .i_p_valid       (i_p_valid),
      .i_p             (p_line),
      .o_p_ready       (p2_ready),
      .i_np_valid      (i_np2_valid),
      .i_np            (i_np2),
      .i_np_stamp      (i_np2_stamp),
      .i_np_retired    (1'b0),
      .i_np_issued     (1'b0),
      .o_np_ready      (),
      .i_cpl_valid     (i_cpl2_valid),
      .i_cpl           (i_cpl2),
      .i_cpl_stamp     (i_cpl2_stamp),
      .i_cpl_retired   (1'b0),
      .i_cpl_issued    (1'b0),
      .o_cpl_ready     (),
      .o_host_wr_valid (host_wr2_valid),
      .o_host_wr       (),
      .o_host_wr_seq   (host_wr2_seq),
      .i_host_wr_ready (i_host_wr_ready),
      .o_msg_valid     (msg2_valid),
      .o_msg           (),
      .o_msg_seq       (msg2_seq),
      .i_msg_ready     (i_msg_ready),
      .o_peer_p_valid  (peer_p2_valid),
      .o_peer_p        (),
      .o_peer_p_seq    (peer_p2_seq),
      .i_peer_p_ready  (i_peer_p_ready),
      .o_host_rd_valid (),
      .o_host_rd       (),
      .i_host_rd_ready (i_host_rd2_ready),
      .o_peer_np_valid (),
      .o_peer_np       (),
      .i_peer_np_ready (i_peer_np2_ready),
      .o_ur_valid      (),
      .o_ur            (),
      .i_ur_ready      (i_ur2_ready),
      .o_cpl_valid     (),
      .o_cpl           (),
      .i_cpl_ready     (i_cpl2_ready),
      .i_p_retire_valid(i_p_retire_valid),
      .i_p_retire_slot (i_p_retire_slot),
      .i_msi_issued    (i_msi_issued),
      .o_retire_seq    (retire2_seq),
      .o_issue_seq     ()
  );
`else
  assign {p2_ready, host_wr2_valid, host_wr2_seq, msg2_valid, msg2_seq} = '0;
  assign {peer_p2_valid, peer_p2_seq, retire2_seq} = '0;
`endif

  // PROPERTIES
  logic np_first;
  logic cpl_first;
  logic np_ordered;
  logic cpl_ordered;
  logic np_waiting;  // first line offered, output free
  logic cpl_waiting;

  assign np_first = i_np_valid && np_ready && !np_busy_r && i_dl_up;
  assign cpl_first = i_cpl_valid && cpl_ready && !cpl_busy_r && i_dl_up;
  assign np_ordered = !i_np_ido && i_np_route inside {ROUTE_HOST_READ, ROUTE_PEER0, ROUTE_PEER1,
                                                      ROUTE_PEER2, ROUTE_PEER3};
  assign cpl_ordered = !i_cpl_ro && !i_cpl_ido;
  assign np_waiting = i_np_valid && !np_busy_r && i_dl_up && u_dut.u_np.out_free;
  assign cpl_waiting = i_cpl_valid && !cpl_busy_r && i_dl_up
      && (!u_dut.u_cpl.out_valid_r || i_cpl_ready);

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
`ifdef PROVE_NP
      // A NP request without IDO leaves after every earlier posted TLP retired
      np_order : assert (!(np_first && np_ordered) || np_before == '0);
      // and goes as soon as they have, however many passed while it waited
      np_prompt : assert (!(np_waiting && np_ordered && np_before == '0) || np_ready);
`endif
`ifdef PROVE_CPL
      // A completion without RO or IDO likewise
      cpl_order : assert (!(cpl_first && cpl_ordered) || cpl_before == '0);
      cpl_prompt : assert (!(cpl_waiting && cpl_ordered && cpl_before == '0) || cpl_ready);
`endif
`ifdef PROVE_MSI
      // The pointer that releases an MSI in tdy_msg passes it only after the
      // B of every host write before it
      msi_after_b : assert (!watch_passed || earlier_r == '0);
`endif
`ifdef PROVE_P
      // NP and CPL heads change nothing on the posted side
      p_free :
      assert ({p_ready, host_wr_valid, msg_valid, peer_p_valid, retire_seq} ==
                       {p2_ready, host_wr2_valid, msg2_valid, peer_p2_valid, retire2_seq}
                       && (!host_wr_valid || host_wr_seq == host_wr2_seq)
                       && (!msg_valid || msg_seq == msg2_seq)
                       && (!peer_p_valid || peer_p_seq == peer_p2_seq));
`endif
    end
  end

  // REACHABILITY
  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      cover (np_first && np_ordered && u_dut.u_np.u_judge.seen_r && u_dut.u_np.u_judge.retired_r
             && STAMP_W'(retire_seq - np_stamp) >= STAMP_W'(1 << (STAMP_W - 1)));
      cover (watch_passed);
      cover (i_p_valid && p_ready && !p_busy_r && i_np_valid && !np_ready && i_cpl_valid
             && !cpl_ready);
    end
  end

endmodule
