// Directed testbench of tdy_ord_rx with B-response retirement and held MSIs.
module tb_ord_rx;
  import tdy_pkg::*;

  localparam int NUM_TARGETS = 7;
  localparam int T_HOST_WR = 0;
  localparam int T_MSG = 1;
  localparam int T_PEER_P = 2;
  localparam int T_HOST_RD = 3;
  localparam int T_PEER_NP = 4;
  localparam int T_UR = 5;
  localparam int T_CPL = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dl_up = 1'b1;

  always #5 clk = !clk;

  // HEADS
  logic p_valid = 1'b0;
  logic np_valid = 1'b0;
  logic cpl_valid = 1'b0;
  tdy_rx_line_t p_line = '0;
  tdy_rx_line_t np_line = '0;
  tdy_rx_line_t cpl_line = '0;
  logic [7:0] np_stamp = '0;
  logic [7:0] cpl_stamp = '0;
  logic p_ready;
  logic np_ready;
  logic cpl_ready;

  logic retire_valid = 1'b0;
  logic [5:0] retire_slot = '0;
  logic msi_issued = 1'b0;
  logic [7:0] retire_seq;
  logic [7:0] host_wr_seq;
  logic [7:0] msg_seq;
  logic [7:0] peer_p_seq;
  logic peer_p_ready = 1'b1;
  logic peer_np_ready = 1'b1;
  logic cpl_out_ready = 1'b1;
  logic out_valid[NUM_TARGETS];
  tdy_rx_line_t out_line[NUM_TARGETS];

  // LINE-RATE STREAMS
  // Each queue is offered a prepared stream of lines, valid in every cycle
  // until the last line is taken, with every target ready.
  localparam int Q_P = 0;
  localparam int Q_NP = 1;
  localparam int Q_CPL = 2;

  typedef struct {
    int target;  // -1 for a discarded TLP
    tdy_rx_line_t line;
  } tp_exp_t;

  logic tp_on = 1'b0;
  logic tp_marks = 1'b0;  // heads come with the retired marks of tdy_rxq
  tdy_rx_line_t tp_lines[3][$];
  tp_exp_t tp_exp[NUM_TARGETS][$];
  int tp_index[3];
  logic tp_valid[3];
  tdy_rx_line_t tp_head[3];
  longint tp_first[3];
  longint tp_last[3];
  int tp_taken[3];
  int tp_out_lines;
  int tp_bad_lines;
  longint cycle = 0;
  logic tp_retire_valid = 1'b0;
  logic [5:0] tp_retire_slot = '0;
  logic [5:0] tp_retire_q[$];
  longint tp_retire_due[$];

  always_comb begin
    for (int q = 0; q < 3; q++) begin
      tp_valid[q] = tp_on && (tp_index[q] < tp_lines[q].size());
      tp_head[q]  = tp_valid[q] ? tp_lines[q][tp_index[q]] : '0;
    end
  end

  tdy_ord_rx #(
      .STAMP_W        (8),
      .HOST_RETIRE_EXT(1'b1),
      .MSI_ISSUE_EXT  (1'b1)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dl_up         (dl_up),
      .i_p_valid       (tp_on ? tp_valid[Q_P] : p_valid),
      .i_p             (tp_on ? tp_head[Q_P] : p_line),
      .o_p_ready       (p_ready),
      .i_np_valid      (tp_on ? tp_valid[Q_NP] : np_valid),
      .i_np            (tp_on ? tp_head[Q_NP] : np_line),
      .i_np_stamp      (tp_on ? 8'd0 : np_stamp),
      .i_np_retired    (tp_marks),
      .i_np_issued     (1'b0),
      .o_np_ready      (np_ready),
      .i_cpl_valid     (tp_on ? tp_valid[Q_CPL] : cpl_valid),
      .i_cpl           (tp_on ? tp_head[Q_CPL] : cpl_line),
      .i_cpl_stamp     (tp_on ? 8'd0 : cpl_stamp),
      .i_cpl_retired   (tp_marks),
      .i_cpl_issued    (1'b0),
      .o_cpl_ready     (cpl_ready),
      .o_host_wr_valid (out_valid[T_HOST_WR]),
      .o_host_wr       (out_line[T_HOST_WR]),
      .o_host_wr_seq   (host_wr_seq),
      .i_host_wr_ready (1'b1),
      .o_msg_valid     (out_valid[T_MSG]),
      .o_msg           (out_line[T_MSG]),
      .o_msg_seq       (msg_seq),
      .i_msg_ready     (1'b1),
      .o_peer_p_valid  (out_valid[T_PEER_P]),
      .o_peer_p        (out_line[T_PEER_P]),
      .o_peer_p_seq    (peer_p_seq),
      .i_peer_p_ready  (peer_p_ready),
      .o_host_rd_valid (out_valid[T_HOST_RD]),
      .o_host_rd       (out_line[T_HOST_RD]),
      .i_host_rd_ready (1'b1),
      .o_peer_np_valid (out_valid[T_PEER_NP]),
      .o_peer_np       (out_line[T_PEER_NP]),
      .i_peer_np_ready (peer_np_ready),
      .o_ur_valid      (out_valid[T_UR]),
      .o_ur            (out_line[T_UR]),
      .i_ur_ready      (1'b1),
      .o_cpl_valid     (out_valid[T_CPL]),
      .o_cpl           (out_line[T_CPL]),
      .i_cpl_ready     (cpl_out_ready),
      .i_p_retire_valid(tp_on ? tp_retire_valid : retire_valid),
      .i_p_retire_slot (tp_on ? tp_retire_slot : retire_slot),
      .i_msi_issued    (msi_issued),
      .o_retire_seq    (retire_seq),
      .o_issue_seq     ()
  );

  // CHECKS
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned errors = 0;
  int seen[NUM_TARGETS];  // TLPs seen at each output
  logic [15:0] last_id[NUM_TARGETS];
  logic [15:0] peer_np_ids[$];  // requester IDs in the order they leave
  int unsigned p_taken = 0;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR %0t %s", $time, what);
    end
  endfunction

  int lines[NUM_TARGETS];  // lines seen at each output

  always @(posedge clk) begin
    if (rst_n) begin
      for (int t = 0; t < NUM_TARGETS; t++) begin
        if (out_valid[t] && (t != T_PEER_P || peer_p_ready) && (t != T_PEER_NP || peer_np_ready)
            && (t != T_CPL || cpl_out_ready)) begin
          lines[t]++;
        end
        if (out_valid[t] && out_line[t].sop && (t != T_PEER_P || peer_p_ready)
            && (t != T_PEER_NP || peer_np_ready) && (t != T_CPL || cpl_out_ready)) begin
          seen[t]++;
          last_id[t] = out_line[t].desc.hdr.dw1[31:16];
          if (t == T_PEER_NP) peer_np_ids.push_back(last_id[t]);
        end
      end
      if (p_valid && p_ready) p_taken++;
    end
  end

  // Line-rate bookkeeping: takes per queue, lines per output in order, and
  // the B of each host write a few cycles after its last line left
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && tp_on) begin
      for (int q = 0; q < 3; q++) begin
        logic ready;
        ready = (q == Q_P) ? p_ready : (q == Q_NP) ? np_ready : cpl_ready;
        if (tp_valid[q] && ready) begin
          if (tp_taken[q] == 0) tp_first[q] = cycle;
          tp_last[q] = cycle;
          tp_taken[q]++;
          tp_index[q] <= tp_index[q] + 1;
        end
      end
      for (int t = 0; t < NUM_TARGETS; t++) begin
        if (out_valid[t]) begin
          tp_out_lines++;
          if (tp_exp[t].size() == 0 || tp_exp[t][0].line != out_line[t]) begin
            tp_bad_lines++;
          end
          if (tp_exp[t].size() != 0) void'(tp_exp[t].pop_front());
          if (t == T_HOST_WR && out_line[t].eop) begin
            tp_retire_q.push_back(host_wr_seq[5:0]);
            tp_retire_due.push_back(cycle + 4);
          end
        end
      end
      tp_retire_valid <= 1'b0;
      if (tp_retire_q.size() != 0 && tp_retire_due[0] <= cycle) begin
        tp_retire_valid <= 1'b1;
        tp_retire_slot  <= tp_retire_q.pop_front();
        void'(tp_retire_due.pop_front());
      end
    end
  end

  function automatic int route_target(input tdy_fc_type_e fc, input tdy_route_e route);
    case (fc)
      FC_P: begin
        if (route == ROUTE_HOST_WRITE) return T_HOST_WR;
        if (route == ROUTE_LOCAL_MSG || route == ROUTE_MSI) return T_MSG;
        if (route inside {ROUTE_PEER0, ROUTE_PEER1, ROUTE_PEER2, ROUTE_PEER3}) return T_PEER_P;
        return -1;
      end
      FC_NP: begin
        if (route == ROUTE_HOST_READ) return T_HOST_RD;
        if (route inside {ROUTE_PEER0, ROUTE_PEER1, ROUTE_PEER2, ROUTE_PEER3}) return T_PEER_NP;
        if (route == ROUTE_UR) return T_UR;
        return -1;
      end
      default: return T_CPL;
    endcase
  endfunction

  // Appends one TLP of n lines to the stream of its queue
  function automatic void tp_add(input int q, input tdy_fc_type_e fc, input tdy_route_e route,
                                 input bit ro, input bit ido, input int n);
    tdy_rx_line_t line;
    int target;
    target = route_target(fc, route);
    line = make(fc, route, ro, ido, 16'($urandom));
    line.desc.lines = 8'(n);
    for (int l = 0; l < n; l++) begin
      line.sop  = (l == 0);
      line.eop  = (l == n - 1);
      line.data = {16{32'($urandom)}};
      tp_lines[q].push_back(line);
      if (target >= 0) tp_exp[target].push_back('{target: target, line: line});
    end
  endfunction

  // Offers the prepared streams and checks that each queue took one line per
  // cycle from its first take to its last
  task automatic line_rate(input string name, input int n_p, input int n_np, input int n_cpl,
                           input bit marks);
    tdy_route_e p_routes[4] = '{ROUTE_HOST_WRITE, ROUTE_LOCAL_MSG, ROUTE_PEER1, ROUTE_DROP};
    tdy_route_e np_routes[3] = '{ROUTE_HOST_READ, ROUTE_PEER2, ROUTE_UR};
    int expect_lines[3];
    start(name);
    for (int q = 0; q < 3; q++) begin
      tp_lines[q].delete();
      tp_index[q] = 0;
      tp_taken[q] = 0;
    end
    for (int t = 0; t < NUM_TARGETS; t++) tp_exp[t].delete();
    tp_out_lines = 0;
    tp_bad_lines = 0;
    // Peer writes carry RO, because one without RO waits for every earlier
    // B by rule, and no MSI is sent, because a held MSI stops later writes.
    for (int i = 0; i < n_p; i++) begin
      tdy_route_e route;
      route = p_routes[$urandom % 4];
      tp_add(Q_P, FC_P, route, (route == ROUTE_PEER1) || ($urandom % 2 == 0), 1'b0,
             1 + ($urandom % 5));
    end
    for (int i = 0; i < n_np; i++) begin
      tp_add(Q_NP, FC_NP, np_routes[$urandom % 3], 1'b0, ($urandom % 3 == 0), 1 + ($urandom % 2));
    end
    for (int i = 0; i < n_cpl; i++) begin
      tp_add(Q_CPL, FC_CPL, ROUTE_CPL, ($urandom % 3 == 0), ($urandom % 3 == 0),
             1 + ($urandom % 5));
    end
    for (int q = 0; q < 3; q++) expect_lines[q] = tp_lines[q].size();
    @(negedge clk);
    tp_marks = marks;
    tp_on = 1'b1;
    for (int c = 0; c < 4 * (expect_lines[Q_P] + expect_lines[Q_NP] + expect_lines[Q_CPL]); c++) begin
      if (tp_taken[Q_P] == expect_lines[Q_P] && tp_taken[Q_NP] == expect_lines[Q_NP]
          && tp_taken[Q_CPL] == expect_lines[Q_CPL]) begin
        break;
      end
      @(negedge clk);
    end
    wait_cycles(20);
    for (int q = 0; q < 3; q++) begin
      if (expect_lines[q] != 0) begin
        $display("  queue %0d: %0d lines in %0d cycles", q, expect_lines[q],
                 tp_last[q] - tp_first[q] + 1);
        check(tp_taken[q] == expect_lines[q], $sformatf("queue %0d took %0d of %0d lines", q,
                                                        tp_taken[q], expect_lines[q]));
        check(tp_last[q] - tp_first[q] + 1 == longint'(expect_lines[q]),
              $sformatf("queue %0d took %0d lines in %0d cycles", q, expect_lines[q],
                        tp_last[q] - tp_first[q] + 1));
      end
    end
    for (int t = 0; t < NUM_TARGETS; t++) begin
      check(tp_exp[t].size() == 0, $sformatf("%0d lines missing at output %0d", tp_exp[t].size(), t));
    end
    check(tp_bad_lines == 0, $sformatf("%0d lines out of order or wrong", tp_bad_lines));
    check(retire_seq == 8'(n_p), $sformatf("retirement pointer %0d after %0d posted TLPs",
                                            retire_seq, n_p));
    @(negedge clk);
    tp_on = 1'b0;
    tp_marks = 1'b0;
    finish(name);
  endtask

  function automatic tdy_rx_line_t make(input tdy_fc_type_e fc, input tdy_route_e route,
                                        input bit ro, input bit ido, input logic [15:0] id);
    tdy_rx_line_t line;
    line = '0;
    line.sop = 1'b1;
    line.eop = 1'b1;
    line.desc.fc_type = fc;
    line.desc.route = route;
    line.desc.lines = 8'd1;
    line.desc.hdr.dw0.ro = ro;
    line.desc.hdr.dw0.ido = ido;
    line.desc.hdr.dw1 = {id, 16'h0};
    return line;
  endfunction

  // Offer one posted TLP and wait until it is taken
  task automatic put_p(input tdy_route_e route, input bit ro, input logic [15:0] id);
    @(negedge clk);
    p_line  = make(FC_P, route, ro, 1'b0, id);
    p_valid = 1'b1;
    do @(posedge clk); while (!p_ready);
    @(negedge clk);
    p_valid = 1'b0;
  endtask

  task automatic offer_np(input tdy_route_e route, input bit ido, input logic [15:0] id,
                          input logic [7:0] stamp);
    @(negedge clk);
    np_line  = make(FC_NP, route, 1'b0, ido, id);
    np_stamp = stamp;
    np_valid = 1'b1;
  endtask

  task automatic offer_cpl(input bit ro, input bit ido, input logic [15:0] id,
                           input logic [7:0] stamp);
    @(negedge clk);
    cpl_line  = make(FC_CPL, ROUTE_CPL, ro, ido, id);
    cpl_stamp = stamp;
    cpl_valid = 1'b1;
  endtask

  // Offer n posted TLPs back to back
  task automatic stream_p(input tdy_route_e route, input int unsigned n);
    int unsigned target;
    @(negedge clk);
    target  = p_taken + n;
    p_line  = make(FC_P, route, 1'b0, 1'b0, 16'h0900);
    p_valid = 1'b1;
    while (p_taken < target) @(negedge clk);
    p_valid = 1'b0;
  endtask

  task automatic retire(input int slot);
    @(negedge clk);
    retire_valid = 1'b1;
    retire_slot  = 6'(slot);
    @(negedge clk);
    retire_valid = 1'b0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // The head is taken when valid falls after a handshake
  always @(posedge clk) begin
    if (np_valid && np_ready) np_valid <= 1'b0;
    if (cpl_valid && cpl_ready) cpl_valid <= 1'b0;
  end

  task automatic start(input string name);
    @(negedge clk);
    rst_n = 1'b0;
    p_valid = 1'b0;
    np_valid = 1'b0;
    cpl_valid = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    dl_up = 1'b1;
    for (int t = 0; t < NUM_TARGETS; t++) begin
      seen[t]  = 0;
      lines[t] = 0;
    end
    peer_np_ids.delete();
    p_taken = 0;
    errors  = 0;
    $display("-- %s", name);
  endtask

  task automatic finish(input string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  initial begin
    // A read waits for the B of an earlier host write
    start("read_after_write");
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0100);
    offer_np(ROUTE_HOST_READ, 1'b0, 16'h0100, 8'd1);
    wait_cycles(20);
    check(seen[T_HOST_RD] == 0, "read passed an unretired write");
    retire(0);
    wait_cycles(8);
    check(seen[T_HOST_RD] == 1, "read not dispatched after retirement");
    check(retire_seq == 8'd1, "retirement pointer");
    finish("read_after_write");

    // RO completion passes, a plain one waits, a UR request never waits
    start("completions");
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0100);
    offer_cpl(1'b1, 1'b0, 16'h0200, 8'd1);
    wait_cycles(6);
    check(seen[T_CPL] == 1, "RO completion held");
    offer_cpl(1'b0, 1'b0, 16'h0200, 8'd1);
    offer_np(ROUTE_UR, 1'b0, 16'h0100, 8'd1);
    wait_cycles(20);
    check(seen[T_CPL] == 1, "completion passed an unretired write");
    check(seen[T_UR] == 1, "UR request held");
    retire(0);
    wait_cycles(8);
    check(seen[T_CPL] == 2, "completion not released");
    finish("completions");

    // IDO completion waits only for writes from its completer
    start("ido_completion");
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0300);
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0400);
    offer_cpl(1'b0, 1'b1, 16'h0500, 8'd2);
    wait_cycles(8);
    check(seen[T_CPL] == 1, "IDO completion held by other requesters");
    offer_cpl(1'b0, 1'b1, 16'h0400, 8'd2);
    wait_cycles(20);
    check(seen[T_CPL] == 1, "IDO completion passed a write of its completer");
    retire(0);
    wait_cycles(10);
    check(seen[T_CPL] == 1, "IDO completion released by another write");
    retire(1);
    wait_cycles(10);
    check(seen[T_CPL] == 2, "IDO completion not released");
    offer_np(ROUTE_HOST_READ, 1'b1, 16'h0600, 8'd2);
    wait_cycles(8);
    check(seen[T_HOST_RD] == 1, "IDO read held");
    finish("ido_completion");

    // An IDO read waits only for the writes of its requester that have no B
    // yet. A write whose B has come no longer holds it, even while an earlier
    // write keeps the retirement pointer back.
    start("ido_read");
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0300);
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0400);
    offer_np(ROUTE_HOST_READ, 1'b1, 16'h0500, 8'd2);
    wait_cycles(8);
    check(seen[T_HOST_RD] == 1, "IDO read held by other requesters");

    // Non-posted writes are answered with UR and never wait, IDO or not
    offer_np(ROUTE_UR, 1'b1, 16'h0400, 8'd2);
    np_line.desc.hdr.dw0.fmt = FMT_3DW_DATA;
    np_line.desc.hdr.dw0.typ = TYPE_FETCH_ADD;
    wait_cycles(8);
    check(seen[T_UR] == 1, "IDO non-posted write held");

    // Held write of the same requester
    offer_np(ROUTE_HOST_READ, 1'b1, 16'h0400, 8'd2);
    wait_cycles(20);
    check(seen[T_HOST_RD] == 1, "IDO read passed a write of its requester without its B");
    retire(0);
    wait_cycles(10);
    check(seen[T_HOST_RD] == 1, "IDO read released by the B of another requester");
    retire(1);
    wait_cycles(10);
    check(seen[T_HOST_RD] == 2 && last_id[T_HOST_RD] == 16'h0400, "IDO read not released");
    check(retire_seq == 8'd2, "retirement pointer after both B");

    // Same requester done, an earlier write of another requester still open
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0300);
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0400);
    retire(3);
    wait_cycles(6);
    check(retire_seq == 8'd2, "retirement pointer passed a write without its B");
    offer_np(ROUTE_HOST_READ, 1'b1, 16'h0400, 8'd4);
    wait_cycles(8);
    check(seen[T_HOST_RD] == 3 && last_id[T_HOST_RD] == 16'h0400,
          "IDO read held by a write of its requester that has its B");
    offer_cpl(1'b0, 1'b1, 16'h0400, 8'd4);
    wait_cycles(8);
    check(seen[T_CPL] == 1, "IDO completion held by a write of its completer that has its B");
    offer_np(ROUTE_HOST_READ, 1'b1, 16'h0300, 8'd4);
    wait_cycles(20);
    check(seen[T_HOST_RD] == 3, "IDO read passed a write of its requester behind a done slot");
    retire(2);
    wait_cycles(10);
    check(seen[T_HOST_RD] == 4 && last_id[T_HOST_RD] == 16'h0300, "IDO read not released");
    check(retire_seq == 8'd4, "retirement pointer did not cover the done slots");
    finish("ido_read");

    // Writes behind a held MSI: RO passes, no RO waits for the MSI issue
    start("msi_hold");
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0100);
    put_p(ROUTE_MSI, 1'b0, 16'h0100);
    wait_cycles(3);
    check(seen[T_MSG] == 1 && msg_seq == 8'd1, "MSI not dispatched in order");
    put_p(ROUTE_HOST_WRITE, 1'b1, 16'h0100);
    wait_cycles(3);
    check(seen[T_HOST_WR] == 2, "RO write held behind MSI");
    fork
      put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0100);
    join_none
    wait_cycles(20);
    check(seen[T_HOST_WR] == 2, "write passed a held MSI");
    @(negedge clk);
    msi_issued = 1'b1;
    @(negedge clk);
    msi_issued = 1'b0;
    wait_cycles(6);
    check(seen[T_HOST_WR] == 3, "write not released after the MSI issue");
    // The MSI slot retires once the write before it has its B
    retire(0);
    wait_cycles(6);
    check(retire_seq == 8'd2, "MSI slot did not retire after the earlier B");
    finish("msi_hold");

    // A peer write without RO waits for every earlier B
    start("peer_write");
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0100);
    fork
      put_p(ROUTE_PEER1, 1'b0, 16'h0100);
    join_none
    wait_cycles(20);
    check(seen[T_PEER_P] == 0, "peer write passed an unretired host write");
    retire(0);
    wait_cycles(8);
    check(seen[T_PEER_P] == 1 && peer_p_seq == 8'd1, "peer write not released");
    finish("peer_write");

    // A peer write retires when tdy_p2p takes its last line
    start("peer_retire");
    @(negedge clk);
    peer_p_ready = 1'b0;
    put_p(ROUTE_PEER2, 1'b1, 16'h0200);
    offer_np(ROUTE_HOST_READ, 1'b0, 16'h0700, 8'd1);
    wait_cycles(12);
    check(seen[T_PEER_P] == 0, "peer write taken while tdy_p2p was not ready");
    check(retire_seq == 8'd0, "peer write retired before tdy_p2p took it");
    check(seen[T_HOST_RD] == 0, "read passed a peer write that tdy_p2p had not taken");
    @(negedge clk);
    peer_p_ready = 1'b1;
    wait_cycles(8);
    check(seen[T_PEER_P] == 1, "peer write not taken");
    check(retire_seq == 8'd1, "peer write did not retire");
    check(seen[T_HOST_RD] == 1, "read not released after the peer write retired");
    finish("peer_retire");

    // The scoreboard holds 64 writes
    start("scoreboard_full");
    for (int n = 0; n < 64; n++) put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0100);
    fork
      put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0100);
    join_none
    wait_cycles(20);
    check(seen[T_HOST_WR] == 64, "write issued into a full scoreboard");
    retire(1);
    wait_cycles(10);
    check(seen[T_HOST_WR] == 64, "retirement passed an unretired slot");
    check(retire_seq == 8'd0, "retirement pointer moved past slot 0");
    retire(0);
    wait_cycles(10);
    check(retire_seq == 8'd2, "retirement pointer did not cover the done prefix");
    check(seen[T_HOST_WR] == 65, "write not issued after retirement");
    finish("scoreboard_full");

    // A peer read held at its target while 100,000 posted TLPs pass, so both
    // stamp widths have wrapped into the half that reads as not retired (the
    // count is past 70,000 and 100,000 mod 2**16 and mod 2**8 are in the upper
    // half). The read at the head and a completion behind a held one keep
    // their judgement and leave in order once released.
    start("held_read_many_posted");
    @(negedge clk);
    peer_np_ready = 1'b0;
    cpl_out_ready = 1'b0;
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0100);
    offer_np(ROUTE_PEER1, 1'b0, 16'h0a01, 8'd1);
    offer_cpl(1'b0, 1'b0, 16'h0b01, 8'd1);
    wait_cycles(10);
    check(np_valid && cpl_valid, "heads left before the write retired");
    retire(0);
    wait (!np_valid && !cpl_valid);
    offer_np(ROUTE_PEER1, 1'b0, 16'h0a02, 8'd1);
    offer_cpl(1'b0, 1'b0, 16'h0b02, 8'd1);
    stream_p(ROUTE_LOCAL_MSG, 100000);
    wait_cycles(8);
    check(seen[T_MSG] == 100000, $sformatf("posted TLPs held behind the reads: %0d", seen[T_MSG]));
    check(retire_seq == 8'(100001), "posted TLPs not retired");
    check(seen[T_PEER_NP] == 0 && seen[T_CPL] == 0, "read or completion left a full target");
    check(np_valid && cpl_valid, "second read or completion left a full output");
    @(negedge clk);
    peer_np_ready = 1'b1;
    cpl_out_ready = 1'b1;
    wait_cycles(8);
    check(seen[T_PEER_NP] == 2, $sformatf("held reads not released: %0d", seen[T_PEER_NP]));
    check(seen[T_CPL] == 2, $sformatf("held completions not released: %0d", seen[T_CPL]));
    check(last_id[T_CPL] == 16'h0b02, "completions out of order");
    // Later reads, one of them behind a new write without its B
    offer_np(ROUTE_PEER1, 1'b0, 16'h0a03, 8'(100001));
    wait (!np_valid);
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0100);
    offer_np(ROUTE_PEER1, 1'b0, 16'h0a04, 8'(100002));
    wait_cycles(20);
    check(seen[T_PEER_NP] == 3, "read passed the new unretired write");
    retire(int'(100001 % 64));
    wait_cycles(8);
    check(seen[T_PEER_NP] == 4, "read not released after the new write retired");
    check(
        peer_np_ids.size() == 4 && peer_np_ids[0] == 16'h0a01 && peer_np_ids[1] == 16'h0a02
          && peer_np_ids[2] == 16'h0a03 && peer_np_ids[3] == 16'h0a04,
        "reads out of order");
    finish("held_read_many_posted");

    // Link down: every head that has not started on an output is discarded
    // without waiting, and a posted TLP still takes and retires its slot
    start("link_down_discard");
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0100);
    put_p(ROUTE_MSI, 1'b0, 16'h0100);
    wait_cycles(3);
    check(seen[T_HOST_WR] == 1 && seen[T_MSG] == 1, "write and MSI before the link loss");
    @(negedge clk);
    dl_up = 1'b0;
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0200);
    put_p(ROUTE_MSI, 1'b0, 16'h0200);
    put_p(ROUTE_LOCAL_MSG, 1'b0, 16'h0200);
    put_p(ROUTE_PEER1, 1'b0, 16'h0200);
    put_p(ROUTE_PEER2, 1'b1, 16'h0200);
    put_p(ROUTE_UR, 1'b0, 16'h0200);
    offer_np(ROUTE_HOST_READ, 1'b0, 16'h0200, 8'd9);
    wait_cycles(4);
    check(!np_valid, "read held while the link is down");
    offer_np(ROUTE_PEER3, 1'b1, 16'h0200, 8'd9);
    wait_cycles(4);
    check(!np_valid, "peer read held while the link is down");
    offer_np(ROUTE_UR, 1'b0, 16'h0200, 8'd9);
    wait_cycles(4);
    check(!np_valid, "UR request held while the link is down");
    offer_cpl(1'b0, 1'b0, 16'h0200, 8'd9);
    wait_cycles(4);
    check(!cpl_valid, "completion held while the link is down");
    offer_cpl(1'b0, 1'b1, 16'h0200, 8'd9);
    wait_cycles(4);
    check(!cpl_valid, "IDO completion held while the link is down");
    check(seen[T_HOST_WR] == 1 && seen[T_MSG] == 1 && seen[T_PEER_P] == 0 && seen[T_HOST_RD] == 0
          && seen[T_PEER_NP] == 0 && seen[T_UR] == 0 && seen[T_CPL] == 0,
          "a head reached an output while the link was down");
    // Slot 0 waits for its B, so the pointer stays, and every later slot is done
    check(retire_seq == 8'd0, "retirement passed the write without its B");
    retire(0);
    wait_cycles(10);
    check(retire_seq == 8'd8, $sformatf("discarded posted TLPs not retired: %0d", retire_seq));
    @(negedge clk);
    msi_issued = 1'b1;
    @(negedge clk);
    msi_issued = 1'b0;
    // Back up: routing and ordering as before
    dl_up = 1'b1;
    put_p(ROUTE_HOST_WRITE, 1'b0, 16'h0300);
    offer_np(ROUTE_HOST_READ, 1'b0, 16'h0300, 8'd9);
    wait_cycles(10);
    check(seen[T_HOST_WR] == 2, "write after the link came back");
    check(seen[T_HOST_RD] == 0, "read after the link came back passed an unretired write");
    retire(8);
    wait_cycles(8);
    check(seen[T_HOST_RD] == 1, "read after the link came back not released");
    // A head whose stamp the pointer has already passed goes at once
    offer_np(ROUTE_HOST_READ, 1'b0, 16'h0300, 8'd3);
    offer_cpl(1'b0, 1'b0, 16'h0300, 8'd2);
    wait_cycles(4);
    check(seen[T_HOST_RD] == 2, "read with a passed stamp held");
    check(seen[T_CPL] == 1, "completion with a passed stamp held");
    finish("link_down_discard");

    // A TLP that started on an output finishes there after the link falls
    start("link_down_mid_tlp");
    @(negedge clk);
    p_line = make(FC_P, ROUTE_HOST_WRITE, 1'b0, 1'b0, 16'h0400);
    p_line.eop = 1'b0;
    p_valid = 1'b1;
    do @(posedge clk); while (!p_ready);
    @(negedge clk);
    dl_up = 1'b0;
    p_line.sop = 1'b0;
    p_line.eop = 1'b1;
    do @(posedge clk); while (!p_ready);
    @(negedge clk);
    p_valid = 1'b0;
    np_line = make(FC_NP, ROUTE_HOST_READ, 1'b0, 1'b0, 16'h0400);
    np_line.eop = 1'b0;
    np_stamp = 8'd0;
    dl_up = 1'b1;
    np_valid = 1'b1;
    do @(posedge clk); while (!np_ready);
    @(negedge clk);
    dl_up = 1'b0;
    np_line.sop = 1'b0;
    np_line.eop = 1'b1;
    np_valid = 1'b1;
    do @(posedge clk); while (!np_ready);
    @(negedge clk);
    np_valid = 1'b0;
    cpl_line = make(FC_CPL, ROUTE_CPL, 1'b1, 1'b0, 16'h0400);
    cpl_line.eop = 1'b0;
    cpl_stamp = 8'd1;
    dl_up = 1'b1;
    cpl_valid = 1'b1;
    do @(posedge clk); while (!cpl_ready);
    @(negedge clk);
    dl_up = 1'b0;
    cpl_line.sop = 1'b0;
    cpl_line.eop = 1'b1;
    cpl_valid = 1'b1;
    do @(posedge clk); while (!cpl_ready);
    @(negedge clk);
    cpl_valid = 1'b0;
    wait_cycles(4);
    check(lines[T_HOST_WR] == 2 && seen[T_HOST_WR] == 1, "write cut at the link loss");
    check(lines[T_HOST_RD] == 2 && seen[T_HOST_RD] == 1, "read cut at the link loss");
    check(lines[T_CPL] == 2 && seen[T_CPL] == 1, "completion cut at the link loss");
    finish("link_down_mid_tlp");

    // One line per cycle from each head, back-to-back TLPs of one to five
    // lines and changing targets, alone and all three queues at once
    line_rate("line_rate_p", 400, 0, 0, 1'b0);
    line_rate("line_rate_np", 0, 400, 0, 1'b0);
    line_rate("line_rate_cpl", 0, 0, 400, 1'b0);
    line_rate("line_rate_all", 400, 400, 400, 1'b1);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ordering tests failed");
    $finish;
  end

  // CYCLE WATCHDOG
  tb_watchdog u_watchdog (.clk(clk));

endmodule
