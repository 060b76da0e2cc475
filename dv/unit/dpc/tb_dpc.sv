// Self-checking testbench of tdy_dpc with a containment model, a MAC model and a tag walk model.
module tb_dpc;
  import tdy_pkg::*;

  localparam logic [9:0] OFFSET_DPC_CTL = 10'h040;
  localparam logic [9:0] OFFSET_DPC_STATUS = 10'h044;
  localparam logic [9:0] OFFSET_UNC_STATUS = 10'h000;
  localparam int WALK_ENTRIES = 64;
  localparam int RANDOM_CYCLES = 200000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic            rst_n;
  logic            chk_trigger;
  tdy_dpc_reason_e chk_reason;
  logic            err_trigger;
  tdy_dpc_reason_e err_reason;
  logic            stall;
  tdy_port_ctl_t   port_ctl;
  tdy_reg_wr_t     reg_wr;
  logic            link_up;
  logic            walk_busy;
  logic            inb_idle;
  logic            p2p_busy;
  logic            contained;
  logic            flush;
  tdy_rsp_status_e flush_status;
  logic            link_disable;
  logic            fence_close;
  logic            fence_release;
  tdy_dpc_sts_t    status;
  logic            irq;

  tdy_dpc u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_chk_trigger  (chk_trigger),
      .i_chk_reason   (chk_reason),
      .i_err_trigger  (err_trigger),
      .i_err_reason   (err_reason),
      .i_stall        (stall),
      .i_port_ctl     (port_ctl),
      .i_reg_wr       (reg_wr),
      .i_link_up      (link_up),
      .i_walk_busy    (walk_busy),
      .i_inb_idle     (inb_idle),
      .i_p2p_busy     (p2p_busy),
      .o_contained    (contained),
      .o_flush        (flush),
      .o_flush_status (flush_status),
      .o_link_disable (link_disable),
      .o_fence_close  (fence_close),
      .o_fence_release(fence_release),
      .o_status       (status),
      .o_irq          (irq)
  );

  tb_watchdog #(.LIMIT(2000000)) u_watchdog (.clk(clk));

  // RESULTS
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned errors = 0;
  longint cycle = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // CONTAINMENT MODEL
  // Written from the unit specification: the state after a clock edge is
  // derived from the inputs seen before it.
  bit     m_status;
  int     m_reason;
  bit     m_busy;
  bit     m_walk_armed;  // T + 2 reached, the tag table has seen the flush
  bit     m_walk_over;   // a cycle without a walk since then
  bit     m_close;
  bit     m_release;
  bit     m_irq;
  bit     m_stall_hist [2];
  bit     m_flush;

  // Priority of DPC_STATUS REASON values, first wins
  int reason_order[6] = '{2, 1, 3, 4, 0, 5};

  function automatic int pick_reason(input bit chk, input int chk_r, input bit err, input int err_r,
                                     input bit sw);
    foreach (reason_order[i]) begin
      if (chk && chk_r == reason_order[i]) return chk_r;
      if (err && err_r == reason_order[i]) return err_r;
      if (sw && reason_order[i] == 5) return 5;
    end
    return -1;
  endfunction

  task automatic model_reset();
    m_status = 0;
    m_reason = 0;
    m_busy = 0;
    m_walk_armed = 0;
    m_walk_over = 0;
    m_close = 0;
    m_release = 0;
    m_irq = 0;
    m_flush = 0;
    foreach (m_stall_hist[i]) m_stall_hist[i] = 0;
  endtask

  // Counters that show the random phase reached every case
  int unsigned n_trigger = 0;
  int unsigned n_ignored = 0;
  int unsigned n_release = 0;
  int unsigned n_release_busy = 0;
  int unsigned n_release_idle = 0;
  int unsigned n_busy_clear = 0;
  int unsigned n_reset_contained = 0;
  int unsigned n_stall_flush = 0;
  int unsigned n_stall_contained = 0;
  int unsigned n_sw_off = 0;
  int unsigned n_reason[6];

  task automatic model_step();
    bit sw;
    bit rel;
    bit any;
    bit walk_over_now;
    int reason;
    bit status_before;

    sw = reg_wr.valid && reg_wr.offset == OFFSET_DPC_CTL && reg_wr.data[8]
        && port_ctl.dpc_trigger_en != 0;
    if (reg_wr.valid && reg_wr.offset == OFFSET_DPC_CTL && reg_wr.data[8]
        && port_ctl.dpc_trigger_en == 0) n_sw_off++;
    rel = reg_wr.valid && reg_wr.offset == OFFSET_DPC_STATUS && reg_wr.data[0];
    any = chk_trigger || err_trigger || sw;
    status_before = m_status;

    walk_over_now = m_walk_over || (m_walk_armed && !walk_busy);

    m_close = 0;
    m_release = 0;
    if (!m_status && any) begin
      reason = pick_reason(chk_trigger, int'(chk_reason), err_trigger, int'(err_reason), sw);
      m_status = 1;
      m_reason = reason;
      m_busy = 1;
      m_walk_armed = 0;
      m_walk_over = 0;
      m_close = 1;
      n_trigger++;
      n_reason[reason]++;
    end else begin
      if (m_status && any) n_ignored++;
      if (rel && m_status && !m_busy) begin
        m_status = 0;
        m_reason = 0;
        m_release = 1;
        n_release++;
      end else if (rel && m_status) begin
        n_release_busy++;
      end else if (rel) begin
        n_release_idle++;
      end
      if (m_busy && walk_over_now && inb_idle && !p2p_busy && !link_up) begin
        m_busy = 0;
        n_busy_clear++;
      end
      m_walk_over = walk_over_now;
      if (status_before) m_walk_armed = 1;
    end

    m_irq = m_status && port_ctl.dpc_int_en;
    // The stall of cycle c flushes in cycle c + 3, with the status of that cycle
    if (m_stall_hist[1]) begin
      n_stall_flush++;
      if (m_status) n_stall_contained++;
    end
    m_flush = m_stall_hist[1] || m_status;
    m_stall_hist[1] = m_stall_hist[0];
    m_stall_hist[0] = stall;
  endtask

  task automatic compare();
    check(contained == m_status, $sformatf("contained %0b, model %0b", contained, m_status));
    check(link_disable == m_status, $sformatf("link disable %0b, model %0b", link_disable, m_status));
    check(status.trigger_status == m_status, "TRIGGER_STATUS");
    check(int'(status.reason) == m_reason, $sformatf("REASON %0d, model %0d", status.reason, m_reason));
    check(status.busy == m_busy, $sformatf("BUSY %0b, model %0b", status.busy, m_busy));
    check(fence_close == m_close, $sformatf("fence close %0b, model %0b", fence_close, m_close));
    check(fence_release == m_release, $sformatf("fence release %0b, model %0b", fence_release,
                                                m_release));
    check(irq == m_irq, $sformatf("irq %0b, model %0b", irq, m_irq));
    check(flush == m_flush, $sformatf("flush %0b, model %0b", flush, m_flush));
    check(flush_status == (m_status ? RSP_CONTAINED : RSP_UR), "flush status");
  endtask

  // ENVIRONMENT
  // MAC: drops the link some cycles after disable, trains again after it falls
  int  mac_wait = 0;
  bit  mac_auto = 1;
  int  mac_drop_pct = 0;  // per mille of a link loss per cycle while up

  // Tag walk: 64 entries plus a few stalls, restarts while the flush is held
  bit  tag_flush;
  int  walk_left = 0;
  bit  walk_gap = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic env_step();
    // MAC
    if (mac_auto) begin
      if (link_disable) begin
        if (link_up) begin
          if (mac_wait == 0) mac_wait = 1 + $urandom_range(0, 20);
          mac_wait--;
          if (mac_wait == 0) link_up = 0;
        end
      end else if (!link_up) begin
        if (mac_wait == 0) mac_wait = 20 + $urandom_range(0, 150);
        mac_wait--;
        if (mac_wait == 0) link_up = 1;
      end else if ($urandom_range(0, 999) < mac_drop_pct) begin
        link_up = 0;
        mac_wait = 0;
      end
    end

    // Tag walk, with the flush seen as the tag unit sees it
    tag_flush = flush || !link_up;
    if (walk_busy) begin
      if ($urandom_range(0, 9) != 0 && walk_left > 0) walk_left--;
      if (walk_left == 0) begin
        walk_busy = 0;
        walk_gap = 1;
      end
    end else if (tag_flush && !walk_gap) begin
      // A tag table with nothing outstanding may skip the walk
      walk_busy = ($urandom_range(0, 3) != 0);
      walk_left = WALK_ENTRIES;
      walk_gap = !walk_busy;
    end else begin
      walk_gap = 0;
    end
  endtask

  task automatic clear_inputs();
    chk_trigger = 0;
    chk_reason = DPC_UNC_ERROR;
    err_trigger = 0;
    err_reason = DPC_UNC_ERROR;
    stall = 0;
    reg_wr = '0;
  endtask

  // One clock: inputs are set before the edge, outputs compared after it
  task automatic tick();
    @(posedge clk);
    if (rst_n) begin
      model_step();
    end else begin
      model_reset();
    end
    #1;
    if (rst_n) compare();
    env_step();
    clear_inputs();
  endtask

  task automatic reg_write(input logic [9:0] offset, input logic [31:0] data);
    reg_wr.valid = 1'b1;
    reg_wr.offset = offset;
    reg_wr.data = data;
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 0;
    repeat (cycles) tick();
    rst_n = 1;
  endtask

  // DIRECTED CASES
  // Expected values here are the cycle table and rules of the specification.
  task automatic wait_status(input bit value, input int limit, input string what);
    int n;
    n = 0;
    while (status.trigger_status != value && n < limit) begin
      tick();
      n++;
    end
    check(status.trigger_status == value, what);
  endtask

  task automatic directed();
    int t;

    // ERR_FATAL from the check stage, then the cycle table
    port_ctl.dpc_trigger_en = 2'd1;
    port_ctl.dpc_int_en = 1'b1;
    repeat (200) tick();
    check(link_up, "link up before the trigger");
    chk_trigger = 1;
    chk_reason = DPC_ERR_FATAL;
    tick();
    check(status.trigger_status && status.busy && status.reason == DPC_ERR_FATAL,
          "T + 1: status, busy and ERR_FATAL");
    check(fence_close && link_disable && contained && flush && flush_status == RSP_CONTAINED,
          "T + 1: fence close, disable, flush with the containment status");
    check(irq, "T + 1: interrupt with INT_EN");
    tick();
    check(!fence_close, "fence close is one pulse");

    // A second trigger changes nothing
    err_trigger = 1;
    err_reason = DPC_SURPRISE_DOWN;
    reg_write(OFFSET_DPC_CTL, 32'h100);
    tick();
    check(status.reason == DPC_ERR_FATAL && !fence_close, "trigger while contained ignored");

    // Release before the link went down is ignored
    check(link_up && status.busy, "link still up just after the trigger");
    reg_write(OFFSET_DPC_STATUS, 32'h1);
    tick();
    tick();
    check(status.trigger_status && !fence_release, "release while busy ignored");

    // Busy clears after the walk and the link loss
    t = 0;
    while (status.busy && t < 1000) begin
      tick();
      t++;
    end
    check(!status.busy, "busy clears after the walk and the link loss");
    check(!link_up, "busy clear only with the link down");
    check(status.trigger_status && link_disable, "still contained after busy clears");

    // Release: status falls in the cycle after the write is seen
    reg_write(OFFSET_DPC_STATUS, 32'h1);
    tick();
    check(!status.trigger_status && fence_release && !link_disable && !contained,
          "release clears the status and pulses the fence release");
    check(status.reason == DPC_UNC_ERROR && !irq, "release clears REASON and the interrupt");
    tick();
    check(!fence_release, "fence release is one pulse");
    t = 0;
    while (!link_up && t < 1000) begin
      tick();
      t++;
    end
    check(link_up, "link trains after the release");

    // Software trigger needs TRIGGER_EN
    port_ctl.dpc_trigger_en = 2'd0;
    reg_write(OFFSET_DPC_CTL, 32'h100);
    tick();
    tick();
    check(!status.trigger_status, "software trigger ignored with TRIGGER_EN 0");
    port_ctl.dpc_trigger_en = 2'd2;
    reg_write(OFFSET_DPC_CTL, 32'h102);
    tick();
    check(status.trigger_status && status.reason == DPC_SOFTWARE, "software trigger");

    // Block reset while contained clears everything
    do_reset(4);
    tick();
    check(!status.trigger_status && !status.busy && !link_disable && !flush,
          "reset clears containment");
    wait_status(0, 1, "no status after reset");
    t = 0;
    while (!link_up && t < 1000) begin
      tick();
      t++;
    end

    // Triggers in one cycle: ERR_FATAL, ERR_NONFATAL, surprise down, stall, other, software
    err_trigger = 1;
    err_reason = DPC_TX_STALL;
    chk_trigger = 1;
    chk_reason = DPC_UNC_ERROR;
    reg_write(OFFSET_DPC_CTL, 32'h102);
    tick();
    check(status.reason == DPC_TX_STALL, "transmit stall before other error and software");
    repeat (400) tick();
    reg_write(OFFSET_DPC_STATUS, 32'h1);
    tick();
    check(!status.trigger_status, "release after the flush");
    repeat (300) tick();

    err_trigger = 1;
    err_reason = DPC_SURPRISE_DOWN;
    chk_trigger = 1;
    chk_reason = DPC_ERR_NONFATAL;
    tick();
    check(status.reason == DPC_ERR_NONFATAL, "ERR_NONFATAL before surprise down");
    repeat (400) tick();
    reg_write(OFFSET_DPC_STATUS, 32'h1);
    tick();
    repeat (300) tick();

    // Every pair of check stage and tdy_err reasons in one cycle
    for (int chk_value = 0; chk_value < 5; chk_value++) begin
      for (int err_value = 0; err_value < 5; err_value++) begin
        chk_trigger = 1;
        chk_reason = tdy_dpc_reason_e'(chk_value);
        err_trigger = 1;
        err_reason = tdy_dpc_reason_e'(err_value);
        tick();
        check(status.trigger_status && 32'(status.reason) == 32'(pick_reason(1, chk_value, 1, err_value, 0)),
              $sformatf("reason of check %0d and error %0d in one cycle", chk_value, err_value));
        t = 0;
        while (status.busy && t < 2000) begin
          tick();
          t++;
        end
        check(!status.busy && status.trigger_status, "busy clears, status held");
        reg_write(OFFSET_DPC_STATUS, 32'h1);
        tick();
        check(!status.trigger_status, $sformatf("release after check %0d and error %0d", chk_value,
                                                err_value));
        repeat (300) tick();
      end
    end

    // Stall without containment: flush three cycles later with UR
    port_ctl.dpc_trigger_en = 2'd0;
    stall = 1;
    tick();
    check(!flush, "stall flush waits for the error stages (1)");
    tick();
    check(!flush, "stall flush waits for the error stages (2)");
    tick();
    check(flush && flush_status == RSP_UR, "stall flush with UR");
    tick();
    check(!flush, "stall flush is one pulse");
    repeat (100) tick();

    // Stall with containment: tdy_err triggers two cycles after the stall
    port_ctl.dpc_trigger_en = 2'd1;
    stall = 1;
    tick();
    tick();
    err_trigger = 1;
    err_reason = DPC_TX_STALL;
    tick();
    check(flush && flush_status == RSP_CONTAINED && status.reason == DPC_TX_STALL,
          "stall flush with the containment status");
    repeat (400) tick();
    reg_write(OFFSET_DPC_STATUS, 32'h1);
    tick();
    repeat (300) tick();

    // Trigger in the cycle of the release write is ignored
    chk_trigger = 1;
    chk_reason = DPC_ERR_FATAL;
    tick();
    repeat (400) tick();
    check(!status.busy, "flush over");
    reg_write(OFFSET_DPC_STATUS, 32'h1);
    err_trigger = 1;
    err_reason = DPC_UNC_ERROR;
    tick();
    check(!status.trigger_status, "trigger with the release write ignored");
    err_trigger = 1;
    tick();
    check(status.trigger_status && status.reason == DPC_UNC_ERROR, "later trigger counts");
    repeat (400) tick();
    reg_write(OFFSET_DPC_STATUS, 32'h1);
    tick();
    repeat (300) tick();

    // Busy waits for the inbound path and the peer router
    inb_idle = 0;
    p2p_busy = 1;
    chk_trigger = 1;
    tick();
    repeat (600) tick();
    check(status.busy, "busy held by the inbound path");
    inb_idle = 1;
    repeat (5) tick();
    check(status.busy, "busy held by the peer router");
    p2p_busy = 0;
    repeat (3) tick();
    check(!status.busy, "busy clears when both are done");
    reg_write(OFFSET_DPC_STATUS, 32'h1);
    tick();
    repeat (300) tick();
  endtask

  // RANDOM PHASE
  task automatic random_phase();
    int contained_for;
    contained_for = 0;
    mac_drop_pct = 2;
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      if ($urandom_range(0, 599) == 0) begin
        chk_trigger = 1;
        chk_reason = tdy_dpc_reason_e'($urandom_range(0, 2));
      end
      if ($urandom_range(0, 599) == 0) begin
        err_trigger = 1;
        err_reason = tdy_dpc_reason_e'($urandom_range(0, 4));
      end
      if ($urandom_range(0, 999) == 0) stall = 1;
      if ($urandom_range(0, 1999) == 0) port_ctl.dpc_trigger_en = 2'($urandom_range(0, 3));
      if ($urandom_range(0, 999) == 0) port_ctl.dpc_int_en = 1'($urandom_range(0, 1));
      if ($urandom_range(0, 99) == 0) inb_idle = !inb_idle || ($urandom_range(0, 3) != 0);
      if ($urandom_range(0, 99) == 0) p2p_busy = ($urandom_range(0, 3) == 0);

      // Software writes: trigger, release, other registers
      contained_for = status.trigger_status ? contained_for + 1 : 0;
      case ($urandom_range(0, 399))
        0: reg_write(OFFSET_DPC_CTL, {$urandom} | 32'h100);
        1: reg_write(OFFSET_DPC_CTL, {$urandom} & ~32'h100);
        2: reg_write(OFFSET_DPC_STATUS, {$urandom});
        3: reg_write(OFFSET_UNC_STATUS, {$urandom});
        default: begin
          if (contained_for > 200 && $urandom_range(0, 19) == 0) begin
            reg_write(OFFSET_DPC_STATUS, 32'h1);
          end
        end
      endcase

      if ($urandom_range(0, 49999) == 0) begin
        if (status.trigger_status) n_reset_contained++;
        do_reset(1 + $urandom_range(0, 4));
      end else begin
        tick();
      end
    end
  endtask

  initial begin
    rst_n = 0;
    port_ctl = '0;
    link_up = 0;
    walk_busy = 0;
    inb_idle = 1;
    p2p_busy = 0;
    clear_inputs();
    model_reset();
    repeat (4) tick();
    rst_n = 1;

    directed();
    random_phase();

    $display("random phase: %0d triggers, %0d ignored while contained, %0d releases", n_trigger,
             n_ignored, n_release);
    $display("  %0d releases while busy, %0d without containment, %0d busy clears, %0d resets contained",
             n_release_busy, n_release_idle, n_busy_clear, n_reset_contained);
    $display("  %0d stall flushes (%0d contained), %0d software triggers with TRIGGER_EN 0",
             n_stall_flush, n_stall_contained, n_sw_off);
    $display("  reasons: %0d %0d %0d %0d %0d %0d", n_reason[0], n_reason[1], n_reason[2],
             n_reason[3], n_reason[4], n_reason[5]);

    // The random phase must have reached every case
    check(n_trigger > 50 && n_ignored > 20 && n_release > 50, "random phase: triggers and releases");
    check(n_release_busy > 5 && n_release_idle > 5, "random phase: ignored release writes");
    check(n_reset_contained > 0, "random phase: reset while contained");
    check(n_stall_flush > 20 && n_stall_contained > 0, "random phase: stall flushes");
    foreach (n_reason[i]) check(n_reason[i] > 0, $sformatf("random phase: reason %0d", i));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "containment tests failed");
    $finish;
  end

endmodule
