// Peer-to-peer router between the root ports.
// verilog_format: off
module tdy_p2p
  import tdy_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic            [           7:0] i_root_bus,        // Completer ID of synthesized completions
    input  tdy_bridge_cfg_t [NUM_PORTS-1:0]  i_bridge,          // secondary/subordinate bus per port
    input  logic            [NUM_PORTS-1:0]  i_port_up,         // DL_Active
    input  logic            [NUM_PORTS-1:0]  i_contained,
    input  logic            [NUM_PORTS-1:0]  i_cpl_ca,          // DPC_CTL CPL_CA per port
    // from each source port (receive side), one tdy_rx_line_t per cycle, desc.route = ROUTE_PEERn names the target
    input  logic            [NUM_PORTS-1:0]  i_peer_p_valid,    // o_peer_p of tdy_ord_rx
    input  tdy_rx_line_t    [NUM_PORTS-1:0]  i_peer_p,
    output logic            [NUM_PORTS-1:0]  o_peer_p_ready,
    input  logic            [NUM_PORTS-1:0]  i_peer_np_valid,   // o_peer_np of tdy_ord_rx
    input  tdy_rx_line_t    [NUM_PORTS-1:0]  i_peer_np,
    output logic            [NUM_PORTS-1:0]  o_peer_np_ready,
    input  logic            [NUM_PORTS-1:0]  i_peer_cpl_valid,  // completions whose requester is behind another port
    input  tdy_rx_line_t    [NUM_PORTS-1:0]  i_peer_cpl,
    output logic            [NUM_PORTS-1:0]  o_peer_cpl_ready,
    // to each target port's transmit queues, tdy_tx_line_t with peer = 1
    output logic            [NUM_PORTS-1:0]  o_txp_valid,
    output tdy_tx_line_t    [NUM_PORTS-1:0]  o_txp,
    input  logic            [NUM_PORTS-1:0]  i_txp_ready,
    output logic            [NUM_PORTS-1:0]  o_txn_valid,
    output tdy_tx_line_t    [NUM_PORTS-1:0]  o_txn,
    input  logic            [NUM_PORTS-1:0]  i_txn_ready,
    output logic            [NUM_PORTS-1:0]  o_txc_valid,       // peer completions and synthesized UR/CA completions
    output tdy_tx_line_t    [NUM_PORTS-1:0]  o_txc,
    input  logic            [NUM_PORTS-1:0]  i_txc_ready,
    // NP entries with peer = 1 that a target's tdy_ord_tx discarded on a flush, one per cycle, no ready
    input  logic            [NUM_PORTS-1:0]  i_np_drop_valid,
    input  tdy_tlp_hdr_t    [NUM_PORTS-1:0]  i_np_drop,
    input  logic            [NUM_PORTS-1:0]  i_link_busy,       // per target: tdy_dll still reports peer reads
    output logic            [NUM_PORTS-1:0]  o_busy,            // per target: synthesized completions still owed, to tdy_dpc i_p2p_busy
    // to each completer's tdy_dll: completions taken whole by the requester ports
    output logic            [NUM_PORTS-1:0][NUM_PORTS-1:0] o_cpl_taken,    // [source][requester port]
    output tdy_tlp_hdr_t    [NUM_PORTS-1:0]  o_cpl_taken_hdr,   // per requester port
    output logic            [NUM_PORTS-1:0]  o_cpl_held         // per source: a completion may still be taken
);
// verilog_format: on

  localparam int unsigned CNT_W = 4;  // peer posted writes of one source to one target inside
  // One burst of reports from a target is at most its eight queued reads, the
  // sixteen that tdy_dll and the granted record of tdy_ord_tx hold together,
  // and two handed before the target is seen down or the first report blocks
  // the NP merge.
  localparam int unsigned HELD = 8 + 16 + 2;
  localparam int unsigned LINE_IN_W = $bits(tdy_rx_line_t);
  localparam int unsigned SRC_W = $clog2(NUM_PORTS);
  localparam int unsigned CPL_IN = 2 * NUM_PORTS;  // peer completions, then answers
  localparam int unsigned CPL_SRC_W = $clog2(CPL_IN);

  logic [NUM_PORTS-1:0] live;

  assign live = i_port_up & ~i_contained;

  // INPUT SKID BUFFERS
  // The ready outputs are registered, so the ready chain through the merges
  // and converters stops here. Lines pass through while a buffer is empty,
  // behind the output registers of tdy_ord_rx.
  logic         [NUM_PORTS-1:0] p_in_valid;
  tdy_rx_line_t [NUM_PORTS-1:0] p_in;
  logic         [NUM_PORTS-1:0] p_in_ready;
  logic         [NUM_PORTS-1:0] np_in_valid;
  tdy_rx_line_t [NUM_PORTS-1:0] np_in;
  logic         [NUM_PORTS-1:0] np_in_ready;
  logic         [NUM_PORTS-1:0] cpl_in_valid;
  tdy_rx_line_t [NUM_PORTS-1:0] cpl_in;
  logic         [NUM_PORTS-1:0] cpl_in_ready;

  for (genvar s = 0; s < NUM_PORTS; s++) begin : g_in
    tdy_p2p_skid #(
        .WIDTH(LINE_IN_W)
    ) u_p_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_peer_p_valid[s]),
        .i_data (i_peer_p[s]),
        .o_ready(o_peer_p_ready[s]),
        .o_valid(p_in_valid[s]),
        .o_data (p_in[s]),
        .i_ready(p_in_ready[s])
    );

    tdy_p2p_skid #(
        .WIDTH(LINE_IN_W)
    ) u_np_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_peer_np_valid[s]),
        .i_data (i_peer_np[s]),
        .o_ready(o_peer_np_ready[s]),
        .o_valid(np_in_valid[s]),
        .o_data (np_in[s]),
        .i_ready(np_in_ready[s])
    );

    tdy_p2p_skid #(
        .WIDTH(LINE_IN_W)
    ) u_cpl_skid (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_peer_cpl_valid[s]),
        .i_data (i_peer_cpl[s]),
        .o_ready(o_peer_cpl_ready[s]),
        .o_valid(cpl_in_valid[s]),
        .o_data (cpl_in[s]),
        .i_ready(cpl_in_ready[s])
    );
  end

  // PEER POSTED WRITES INSIDE
  // Counted per source and target from the first line taken to the last line
  // handed to the target or discarded. While a source is lost its converters
  // are flushed, so only a TLP in a merge can still be inside, and the count
  // is taken from the merges.
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0][CNT_W-1:0] pend_r;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]            pend_in;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]            pend_done;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0]            pend_merge;
  logic [NUM_PORTS-1:0]                           p_done;
  logic [NUM_PORTS-1:0]                           p_drop;
  logic [NUM_PORTS-1:0]                           p_held;
  logic [NUM_PORTS-1:0][    SRC_W-1:0]            p_owner;
  logic [NUM_PORTS-1:0][    SRC_W-1:0]            p_src;

  always_comb begin
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int t = 0; t < NUM_PORTS; t++) begin
        pend_in[s][t] = i_peer_p_valid[s] && o_peer_p_ready[s] && i_peer_p[s].sop && live[s]
            && (32'(i_peer_p[s].desc.route[PORT_W-1:0]) == t);
        pend_done[s][t] = ((p_done[t] && o_txp[t].eop && !o_txp[t].cut) || p_drop[t])
            && (32'(p_src[t]) == s);
        pend_merge[s][t] = p_held[t] && (32'(p_owner[t]) == s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= '0;
    end else begin
      for (int s = 0; s < NUM_PORTS; s++) begin
        for (int t = 0; t < NUM_PORTS; t++) begin
          if (!live[s]) begin
            pend_r[s][t] <= CNT_W'(pend_merge[s][t] && !pend_done[s][t]);
          end else begin
            pend_r[s][t] <= pend_r[s][t] + CNT_W'(pend_in[s][t]) - CNT_W'(pend_done[s][t]);
          end
        end
      end
    end
  end

  // CONVERTERS
  logic         [NUM_PORTS-1:0]             p_cv_valid;
  tdy_tx_line_t [NUM_PORTS-1:0]             p_cv;
  logic         [NUM_PORTS-1:0][PORT_W-1:0] p_cv_target;
  logic         [NUM_PORTS-1:0]             p_cv_ready;
  logic         [NUM_PORTS-1:0]             np_cv_valid;
  tdy_tx_line_t [NUM_PORTS-1:0]             np_cv;
  logic         [NUM_PORTS-1:0][PORT_W-1:0] np_cv_target;
  logic         [NUM_PORTS-1:0]             np_cv_ready;
  logic         [NUM_PORTS-1:0]             cpl_cv_valid;
  tdy_tx_line_t [NUM_PORTS-1:0]             cpl_cv;
  logic         [NUM_PORTS-1:0][PORT_W-1:0] cpl_cv_target;
  logic         [NUM_PORTS-1:0]             cpl_cv_ready;

  for (genvar s = 0; s < NUM_PORTS; s++) begin : g_conv
    tdy_p2p_conv #(
        .NUM_PORTS(NUM_PORTS),
        .CNT_W    (CNT_W),
        .ORDERED  (1'b0),
        .RO_PASSES(1'b0)
    ) u_p (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (!live[s]),
        .i_valid    (p_in_valid[s]),
        .i_line     (p_in[s]),
        .o_ready    (p_in_ready[s]),
        .o_valid    (p_cv_valid[s]),
        .o_line     (p_cv[s]),
        .o_target   (p_cv_target[s]),
        .i_ready    (p_cv_ready[s]),
        .i_pend     (pend_r[s]),
        .i_pend_done(pend_done[s])
    );

    tdy_p2p_conv #(
        .NUM_PORTS(NUM_PORTS),
        .CNT_W    (CNT_W),
        .ORDERED  (1'b1),
        .RO_PASSES(1'b0)
    ) u_np (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (!live[s]),
        .i_valid    (np_in_valid[s]),
        .i_line     (np_in[s]),
        .o_ready    (np_in_ready[s]),
        .o_valid    (np_cv_valid[s]),
        .o_line     (np_cv[s]),
        .o_target   (np_cv_target[s]),
        .i_ready    (np_cv_ready[s]),
        .i_pend     (pend_r[s]),
        .i_pend_done(pend_done[s])
    );

    tdy_p2p_conv #(
        .NUM_PORTS(NUM_PORTS),
        .CNT_W    (CNT_W),
        .ORDERED  (1'b1),
        .RO_PASSES(1'b1)
    ) u_cpl (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_flush    (!live[s]),
        .i_valid    (cpl_in_valid[s]),
        .i_line     (cpl_in[s]),
        .o_ready    (cpl_in_ready[s]),
        .o_valid    (cpl_cv_valid[s]),
        .o_line     (cpl_cv[s]),
        .o_target   (cpl_cv_target[s]),
        .i_ready    (cpl_cv_ready[s]),
        .i_pend     (pend_r[s]),
        .i_pend_done(pend_done[s])
    );
  end

  // ANSWERS
  logic         [NUM_PORTS-1:0]             ans_valid;
  tdy_tx_line_t [NUM_PORTS-1:0]             ans;
  logic         [NUM_PORTS-1:0][PORT_W-1:0] ans_dest;
  logic         [NUM_PORTS-1:0]             ans_ready;
  logic         [NUM_PORTS-1:0]             held_empty;
  logic         [NUM_PORTS-1:0]             refuse_valid;
  logic         [NUM_PORTS-1:0]             refuse_ready;
  logic         [NUM_PORTS-1:0]             np_discard;
  logic         [NUM_PORTS-1:0]             ans_done;
  logic         [NUM_PORTS-1:0]             ans_busy;

  for (genvar t = 0; t < NUM_PORTS; t++) begin : g_ans
    assign refuse_valid[t] = np_discard[t] && o_txn[t].sop;

    tdy_p2p_ans #(
        .NUM_PORTS(NUM_PORTS),
        .TARGET   (t),
        .HELD     (HELD)
    ) u_ans (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_root_bus    (i_root_bus),
        .i_bridge      (i_bridge),
        .i_contained   (i_contained[t]),
        .i_cpl_ca      (i_cpl_ca[t]),
        .i_drop_valid  (i_np_drop_valid[t]),
        .i_drop        (i_np_drop[t]),
        .i_refuse_valid(refuse_valid[t]),
        .i_refuse      (o_txn[t].hdr),
        .o_refuse_ready(refuse_ready[t]),
        .o_valid       (ans_valid[t]),
        .o_line        (ans[t]),
        .o_dest        (ans_dest[t]),
        .i_ready       (ans_ready[t]),
        .o_done        (ans_done[t]),
        .o_held_empty  (held_empty[t]),
        .o_busy        (ans_busy[t])
    );
  end

  // MERGES PER TARGET
  // verilator lint_off PINCONNECTEMPTY
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] p_mg_ready;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] np_mg_ready;
  logic [NUM_PORTS-1:0][   CPL_IN-1:0] cpl_mg_ready;
  logic [NUM_PORTS-1:0][    SRC_W-1:0] np_src;
  logic [NUM_PORTS-1:0][CPL_SRC_W-1:0] cpl_src;
  logic [NUM_PORTS-1:0]                np_done;
  logic [NUM_PORTS-1:0]                cpl_done;
  logic [NUM_PORTS-1:0]                cpl_discard;
  logic [NUM_PORTS-1:0]                cpl_owner_held;
  logic [NUM_PORTS-1:0][CPL_SRC_W-1:0] cpl_owner;
  logic [   CPL_IN-1:0]                cpl_src_live;

  assign cpl_src_live = {{NUM_PORTS{1'b1}}, live};

  for (genvar t = 0; t < NUM_PORTS; t++) begin : g_merge
    logic         [NUM_PORTS-1:0] p_valid;
    logic         [NUM_PORTS-1:0] np_valid;
    logic         [   CPL_IN-1:0] cpl_valid;
    tdy_tx_line_t [   CPL_IN-1:0] cpl_lines;

    always_comb begin
      for (int s = 0; s < NUM_PORTS; s++) begin
        p_valid[s] = p_cv_valid[s] && (32'(p_cv_target[s]) == t);
        np_valid[s] = np_cv_valid[s] && (32'(np_cv_target[s]) == t);
        cpl_valid[s] = cpl_cv_valid[s] && (32'(cpl_cv_target[s]) == t);
        cpl_lines[s] = cpl_cv[s];
        cpl_valid[NUM_PORTS+s] = ans_valid[s] && (32'(ans_dest[s]) == t);
        cpl_lines[NUM_PORTS+s] = ans[s];
      end
    end

    tdy_p2p_merge #(
        .NUM_IN(NUM_PORTS)
    ) u_p (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_live         (live[t]),
        .i_block        (1'b0),
        .i_src_live     (live),
        .i_valid        (p_valid),
        .i_line         (p_cv),
        .o_ready        (p_mg_ready[t]),
        .o_valid        (o_txp_valid[t]),
        .o_line         (o_txp[t]),
        .i_ready        (i_txp_ready[t]),
        .o_src          (p_src[t]),
        .o_discard      (),
        .i_discard_ready(1'b1),
        .o_done         (p_done[t]),
        .o_drop         (p_drop[t]),
        .o_owner_held   (p_held[t]),
        .o_owner        (p_owner[t])
    );

    // A read waits while answers for this target are held, so the target's
    // NP queue never reports more reads than the held FIFO can take.
    tdy_p2p_merge #(
        .NUM_IN(NUM_PORTS)
    ) u_np (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_live         (live[t]),
        .i_block        (!held_empty[t]),
        .i_src_live     (live),
        .i_valid        (np_valid),
        .i_line         (np_cv),
        .o_ready        (np_mg_ready[t]),
        .o_valid        (o_txn_valid[t]),
        .o_line         (o_txn[t]),
        .i_ready        (i_txn_ready[t]),
        .o_src          (np_src[t]),
        .o_discard      (np_discard[t]),
        .i_discard_ready(!o_txn[t].sop || refuse_ready[t]),
        .o_done         (np_done[t]),
        .o_drop         (),
        .o_owner_held   (),
        .o_owner        ()
    );

    tdy_p2p_merge #(
        .NUM_IN(CPL_IN)
    ) u_cpl (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_live         (live[t]),
        .i_block        (1'b0),
        .i_src_live     (cpl_src_live),
        .i_valid        (cpl_valid),
        .i_line         (cpl_lines),
        .o_ready        (cpl_mg_ready[t]),
        .o_valid        (o_txc_valid[t]),
        .o_line         (o_txc[t]),
        .i_ready        (i_txc_ready[t]),
        .o_src          (cpl_src[t]),
        .o_discard      (cpl_discard[t]),
        .i_discard_ready(1'b1),
        .o_done         (cpl_done[t]),
        .o_drop         (),
        .o_owner_held   (cpl_owner_held[t]),
        .o_owner        (cpl_owner[t])
    );
  end

  // verilator lint_on PINCONNECTEMPTY

  // BUSY PER TARGET
  // An answer counts until the requester's port takes it or discards it, and
  // a read that the target's link layer may still report counts too.
  always_comb begin
    for (int t = 0; t < NUM_PORTS; t++) begin
      o_busy[t] = ans_busy[t] || i_link_busy[t];
      for (int r = 0; r < NUM_PORTS; r++) begin
        o_busy[t] |= (o_txc_valid[r] || cpl_discard[r]) && (32'(cpl_src[r]) == NUM_PORTS + t);
      end
    end
  end

  // COMPLETIONS TAKEN
  // A peer completion counts for its read once its requester's port has taken
  // it whole, so one that is dropped, cut or discarded counts for nothing. A
  // lost source's converter and skid buffer hand nothing on, so after the
  // loss only a merge can still hold one of its completions, and o_cpl_held
  // shows that. Both outputs are registered in the same stage.
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] cpl_taken;
  logic [NUM_PORTS-1:0]                cpl_taken_any;
  logic [NUM_PORTS-1:0]                cpl_held;

  always_comb begin
    cpl_taken = '0;
    cpl_held  = '0;
    for (int r = 0; r < NUM_PORTS; r++) begin
      cpl_taken_any[r] = o_txc_valid[r] && i_txc_ready[r] && o_txc[r].eop && !o_txc[r].cut
          && (32'(cpl_src[r]) < NUM_PORTS);
      for (int s = 0; s < NUM_PORTS; s++) begin
        cpl_taken[s][r] = cpl_taken_any[r] && (32'(cpl_src[r]) == s);
        cpl_held[s] |= cpl_owner_held[r] && (32'(cpl_owner[r]) == s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cpl_taken <= '0;
      o_cpl_held  <= '0;
    end else begin
      o_cpl_taken <= cpl_taken;
      o_cpl_held  <= cpl_held;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_PORTS; r++) begin
      if (cpl_taken_any[r]) begin
        o_cpl_taken_hdr[r] <= o_txc[r].hdr;
      end
    end
  end

  // READY BACK TO THE CONVERTERS AND ANSWERS
  always_comb begin
    p_cv_ready   = '0;
    np_cv_ready  = '0;
    cpl_cv_ready = '0;
    ans_ready    = '0;
    for (int t = 0; t < NUM_PORTS; t++) begin
      p_cv_ready |= p_mg_ready[t];
      np_cv_ready |= np_mg_ready[t];
      cpl_cv_ready |= cpl_mg_ready[t][NUM_PORTS-1:0];
      ans_ready |= cpl_mg_ready[t][CPL_IN-1:NUM_PORTS];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off UNUSEDSIGNAL
  // The reference indices are whole integers taken modulo the port count.
  // Reference for the posted-write rule: wide counts of the writes each source
  // sent to each target and of those gone, and for every read or completion in
  // flight the sent counts at its arrival. Reads and completions of one source
  // and target leave in order, so a ring per pair holds them.
  localparam int unsigned REF_SLOTS = 16;
  int unsigned                 ref_p_in    [NUM_PORTS] [NUM_PORTS];
  int unsigned                 ref_p_out   [NUM_PORTS] [NUM_PORTS];
  int unsigned                 ref_np_snap [NUM_PORTS] [NUM_PORTS] [REF_SLOTS] [NUM_PORTS];
  int unsigned                 ref_np_wr   [NUM_PORTS] [NUM_PORTS];
  int unsigned                 ref_np_rd   [NUM_PORTS] [NUM_PORTS];
  int unsigned                 ref_c_snap  [NUM_PORTS] [NUM_PORTS] [REF_SLOTS] [NUM_PORTS];
  logic                        ref_c_ro    [NUM_PORTS] [NUM_PORTS] [REF_SLOTS];
  int unsigned                 ref_c_wr    [NUM_PORTS] [NUM_PORTS];
  int unsigned                 ref_c_rd    [NUM_PORTS] [NUM_PORTS];
  int                          ref_owed    [NUM_PORTS];
  logic        [NUM_PORTS-1:0] np_early;
  logic        [NUM_PORTS-1:0] cpl_early;
  logic        [NUM_PORTS-1:0] owed_none;
  logic        [NUM_PORTS-1:0] owed_unseen;

  always_comb begin
    for (int t = 0; t < NUM_PORTS; t++) begin
      int unsigned s;
      int unsigned slot;
      np_early[t] = 1'b0;
      s = 32'(np_src[t]);
      slot = ref_np_rd[s][t] % REF_SLOTS;
      if (o_txn_valid[t] && i_txn_ready[t] && o_txn[t].sop) begin
        for (int u = 0; u < NUM_PORTS; u++) begin
          np_early[t] |= ref_p_out[s][u] < ref_np_snap[s][t][slot][u];
        end
      end
      cpl_early[t] = 1'b0;
      s = 32'(cpl_src[t]) % NUM_PORTS;
      slot = ref_c_rd[s][t] % REF_SLOTS;
      if (o_txc_valid[t] && i_txc_ready[t] && o_txc[t].sop && 32'(cpl_src[t]) < NUM_PORTS
          && !ref_c_ro[s][t][slot]) begin
        for (int u = 0; u < NUM_PORTS; u++) begin
          cpl_early[t] |= ref_p_out[s][u] < ref_c_snap[s][t][slot][u];
        end
      end
      owed_none[t]   = ans_done[t] && (ref_owed[t] <= 0);
      owed_unseen[t] = (ref_owed[t] != 0) && !o_busy[t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < NUM_PORTS; s++) begin
        for (int t = 0; t < NUM_PORTS; t++) begin
          ref_p_in[s][t]  <= 0;
          ref_p_out[s][t] <= 0;
          ref_np_wr[s][t] <= 0;
          ref_np_rd[s][t] <= 0;
          ref_c_wr[s][t]  <= 0;
          ref_c_rd[s][t]  <= 0;
        end
        ref_owed[s] <= 0;
      end
    end else begin
      for (int s = 0; s < NUM_PORTS; s++) begin
        for (int t = 0; t < NUM_PORTS; t++) begin
          if (pend_in[s][t]) begin
            ref_p_in[s][t] <= ref_p_in[s][t] + 1;
          end
          if (pend_done[s][t]) begin
            ref_p_out[s][t] <= ref_p_out[s][t] + 1;
          end
        end
        if (i_peer_np_valid[s] && o_peer_np_ready[s] && i_peer_np[s].sop && live[s]) begin
          int unsigned t;
          t = 32'(i_peer_np[s].desc.route[PORT_W-1:0]) % NUM_PORTS;
          for (int u = 0; u < NUM_PORTS; u++) begin
            ref_np_snap[s][t][ref_np_wr[s][t]%REF_SLOTS][u] <= ref_p_in[s][u];
          end
          ref_np_wr[s][t] <= ref_np_wr[s][t] + 1;
        end
        if (i_peer_cpl_valid[s] && o_peer_cpl_ready[s] && i_peer_cpl[s].sop && live[s]) begin
          int unsigned t;
          t = 32'(i_peer_cpl[s].desc.route[PORT_W-1:0]) % NUM_PORTS;
          for (int u = 0; u < NUM_PORTS; u++) begin
            ref_c_snap[s][t][ref_c_wr[s][t]%REF_SLOTS][u] <= ref_p_in[s][u];
          end
          ref_c_ro[s][t][ref_c_wr[s][t]%REF_SLOTS] <= i_peer_cpl[s].desc.hdr.dw0.ro;
          ref_c_wr[s][t] <= ref_c_wr[s][t] + 1;
        end
      end
      for (int t = 0; t < NUM_PORTS; t++) begin
        if (np_done[t] && o_txn[t].sop) begin
          ref_np_rd[32'(np_src[t])][t] <= ref_np_rd[32'(np_src[t])][t] + 1;
        end
        if (cpl_done[t] && o_txc[t].sop && 32'(cpl_src[t]) < NUM_PORTS) begin
          ref_c_rd[32'(cpl_src[t])%NUM_PORTS][t] <= ref_c_rd[32'(cpl_src[t])%NUM_PORTS][t] + 1;
        end
        ref_owed[t] <= ref_owed[t] + int'(i_np_drop_valid[t])
            + int'(refuse_valid[t] && refuse_ready[t]) - int'(ans_done[t]);
      end
      // A lost source keeps only what a merge still holds
      for (int s = 0; s < NUM_PORTS; s++) begin
        if (!live[s]) begin
          for (int t = 0; t < NUM_PORTS; t++) begin
            ref_p_out[s][t] <= ref_p_in[s][t] - 32'(pend_merge[s][t] && !pend_done[s][t]);
            ref_np_rd[s][t] <= ref_np_wr[s][t];
            ref_c_rd[s][t]  <= ref_c_wr[s][t];
          end
        end
      end
    end
  end

  // verilator lint_on UNUSEDSIGNAL

  for (genvar t = 0; t < NUM_PORTS; t++) begin : g_assert
    a_read_after_posted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !np_early[t]);

    a_cpl_after_posted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !cpl_early[t]);

    a_answer_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !owed_none[t]);

    a_owed_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !owed_unseen[t]);

    a_no_line_to_dead_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_txp_valid[t] || o_txn_valid[t] || o_txc_valid[t]) |-> live[t]);

    a_txp_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_txp_valid[t] && !i_txp_ready[t]) |=> ((o_txp_valid[t] && $stable(
        o_txp[t]
    )) || !live[t] || !live[p_src[t]]));

    a_txn_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_txn_valid[t] && !i_txn_ready[t]) |=> ((o_txn_valid[t] && $stable(
        o_txn[t]
    )) || !live[t] || !live[np_src[t]]));

    a_txc_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_txc_valid[t] && !i_txc_ready[t]) |=> ((o_txc_valid[t] && $stable(
        o_txc[t]
    )) || !live[t] || !cpl_src_live[cpl_src[t]]));

    // A source withdraws a line only when it is lost
    a_p_in_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_peer_p_valid[t] && !o_peer_p_ready[t]) |=> i_peer_p_valid[t] || !live[t]);

    a_np_in_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_peer_np_valid[t] && !o_peer_np_ready[t]) |=> i_peer_np_valid[t] || !live[t]);

    a_cpl_in_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_peer_cpl_valid[t] && !o_peer_cpl_ready[t]) |=> i_peer_cpl_valid[t] || !live[t]);

    // A lost source is never held
    a_lost_source_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !live[t] |=> o_peer_p_ready[t] && o_peer_np_ready[t] && o_peer_cpl_ready[t]);

    // The walk of a lost link relies on these
    a_cpl_taken_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cpl_taken[t] != '0) |-> cpl_held[t]);

    a_lost_cpl_not_held_again :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !live[t] && !cpl_held[t] |=> !cpl_held[t]);

    a_lost_cpl_not_converted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !live[t] |-> !cpl_cv_valid[t]);

    a_read_one_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_peer_np_valid[t] |-> (i_peer_np[t].sop && i_peer_np[t].eop));

    for (genvar u = 0; u < NUM_PORTS; u++) begin : g_pend
      a_pend_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pend_in[t][u] |-> (pend_r[t][u] != '1));

      a_pend_counted :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(pend_r[t][u]) == ref_p_in[t][u] - ref_p_out[t][u]);
    end
  end
`endif

endmodule
