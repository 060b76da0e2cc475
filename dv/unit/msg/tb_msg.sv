// Self-checking testbench of tdy_msg against a posted-stream, write-path and message model.
module tb_msg;
  import tdy_pkg::*;
  import tdy_regs_pkg::*;

  localparam int PORT = 1;
  localparam logic [7:0] ROOT_BUS = 8'h00;
  localparam logic [15:0] ROOT_ID = {ROOT_BUS, 5'(PORT), 3'd0};
  localparam int SB_ENTRIES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  tb_watchdog #(.LIMIT(3_000_000)) u_watchdog (.clk(clk));

  // DUT
  logic          tick = 1'b0;
  logic          msg_valid = 1'b0;
  tdy_rx_line_t  msg_line = '0;
  logic    [7:0] msg_seq = '0;
  logic          msg_ready;
  logic    [7:0] retire_seq = '0;
  logic          msi_issued;
  logic          wr_valid;
  tdy_msi_wr_t   wr;
  logic          wr_ready = 1'b0;
  logic          aw_done = 1'b0;
  logic          b_done = 1'b0;
  logic    [1:0] bresp = 2'b00;
  logic          txp_valid;
  tdy_tx_line_t  txp;
  logic          txp_ready = 1'b0;
  logic          pm_l1_req = 1'b0;
  logic          dl_up = 1'b0;
  logic          contained = 1'b0;
  tdy_glb_ctl_t  glb_ctl;
  tdy_port_ctl_t port_ctl;
  tdy_reg_wr_t   reg_wr = '0;
  tdy_cfg_msg_t  cfg = '0;
  tdy_msg_cfg_t  msg_cfg;
  logic          err_irq = 1'b0;
  logic          dpc_irq = 1'b0;
  tdy_msg_sts_t  sts;
  logic    [3:0] intx;
  tdy_err_evt_t  err_evt;

  tdy_msg #(
      .PORT      (PORT),
      .HOTPLUG_EN(1'b1)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tick_1us    (tick),
      .i_msg_valid   (msg_valid),
      .i_msg         (msg_line),
      .i_msg_seq     (msg_seq),
      .o_msg_ready   (msg_ready),
      .i_retire_seq  (retire_seq),
      .o_msi_issued  (msi_issued),
      .o_msi_wr_valid(wr_valid),
      .o_msi_wr      (wr),
      .i_msi_wr_ready(wr_ready),
      .i_msi_aw_done (aw_done),
      .i_msi_b_done  (b_done),
      .i_msi_bresp   (bresp),
      .o_txp_valid   (txp_valid),
      .o_txp         (txp),
      .i_txp_ready   (txp_ready),
      .i_pm_l1_req   (pm_l1_req),
      .i_dl_up       (dl_up),
      .i_contained   (contained),
      .i_glb_ctl     (glb_ctl),
      .i_port_ctl    (port_ctl),
      .i_reg_wr      (reg_wr),
      .i_cfg         (cfg),
      .o_cfg         (msg_cfg),
      .i_err_irq     (err_irq),
      .i_dpc_irq     (dpc_irq),
      .o_sts         (sts),
      .o_intx        (intx),
      .o_err_evt     (err_evt)
  );

  // CHECKS
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("ERROR %0t %s", $time, what);
    end
  endfunction

  // POSTED STREAM MODEL
  // The model stands in for tdy_ord_rx: it hands out sequence numbers, keeps
  // the 64-slot scoreboard and retirement pointer, holds writes without RO
  // behind held MSIs, and passes MSIs and messages to the DUT one line a
  // cycle through one output register.
  typedef enum int {
    ITEM_HOST,
    ITEM_MSI,
    ITEM_MSG
  } item_kind_e;

  typedef struct {
    item_kind_e   kind;
    bit           ro;
    int           b_latency;  // host writes
    tdy_rx_line_t lines[$];
    // expected outcome of a window write
    bit           deliver;
    tdy_msi_wr_t  expect_wr;
    bit           log_ur;
    // message
    logic [7:0]   code;
    logic [15:0]  rid;
  } item_t;

  item_t stream[$];  // not yet dispatched
  item_t sent[$];  // dispatched, by order; index is the dispatch number

  longint issue_count = 0;  // posted TLPs dispatched
  longint retire_count = 0;  // retirement pointer, unwrapped
  bit done_slot[longint];
  longint b_due[longint];  // host write dispatch number to B cycle
  int held = 0;
  longint cycle = 0;

  // line stream into the DUT
  tdy_rx_line_t out_lines[$];
  logic [7:0] out_seq;
  longint out_index;

  // knobs
  int wr_ready_pct = 100;
  int txp_ready_pct = 100;
  int aw_latency_min = 1;
  int aw_latency_max = 4;
  int b_latency_min = 2;
  int b_latency_max = 10;
  int bresp_error_pct = 0;
  bit strict = 1'b0;
  int tick_period = 1;

  function automatic logic [7:0] wrap(input longint value);
    return 8'(value);
  endfunction

  // Set_Slot_Power_Limit payload bytes in wire order, byte 0 in bits 7:0
  function automatic logic [31:0] spl_payload(input logic [7:0] value, input logic [1:0] scale);
    logic [7:0] bytes[4];
    bytes[0] = value;
    bytes[1] = {6'd0, scale};
    bytes[2] = 8'h00;
    bytes[3] = 8'h00;
    return {bytes[3], bytes[2], bytes[1], bytes[0]};
  endfunction

  function automatic void item_clear(ref item_t item);
    item.kind = ITEM_HOST;
    item.ro = 1'b0;
    item.b_latency = 0;
    item.lines.delete();
    item.deliver = 1'b0;
    item.expect_wr = '0;
    item.log_ur = 1'b0;
    item.code = '0;
    item.rid = '0;
  endfunction

  // header and line builders
  function automatic tdy_rx_line_t msg_line_make(input logic [7:0] code, input logic [15:0] rid,
                                                 input tdy_type_e routing);
    tdy_rx_line_t line;
    line = '0;
    line.sop = 1'b1;
    line.eop = 1'b1;
    line.desc.fc_type = FC_P;
    line.desc.route = ROUTE_LOCAL_MSG;
    line.desc.lines = 8'd1;
    line.desc.hdr.dw0.fmt = FMT_4DW;
    line.desc.hdr.dw0.typ = routing;
    line.desc.hdr.dw1 = {rid, 8'h00, code};
    for (int d = 0; d < 4; d++) begin
      line.data[(d+1)*32+:32] = tdy_dw_swap(line.desc.hdr[127-32*d-:32]);
    end
    return line;
  endfunction

  // A memory write into the MSI window. The expected AXI write is computed
  // here from the address, byte enables and payload.
  function automatic item_t msi_make(input logic [63:0] address, input logic [3:0] first_be,
                                     input logic [31:0] payload, input logic [15:0] rid,
                                     input bit four_dw, input bit ro, input int length = 1,
                                     input bit poisoned = 1'b0);
    item_t item;
    tdy_rx_line_t line;
    int dws;
    int hdr_dws;
    item_clear(item);
    item.kind = ITEM_MSI;
    item.ro = ro;
    item.rid = rid;
    hdr_dws = four_dw ? 4 : 3;
    dws = 1 + hdr_dws + length + 1;
    line = '0;
    line.desc.fc_type = FC_P;
    line.desc.route = ROUTE_MSI;
    line.desc.poisoned = poisoned;
    line.desc.lines = 8'((dws + 15) / 16);
    line.desc.hdr.dw0.fmt = four_dw ? FMT_4DW_DATA : FMT_3DW_DATA;
    line.desc.hdr.dw0.typ = TYPE_MEM;
    line.desc.hdr.dw0.ro = ro;
    line.desc.hdr.dw0.length = LEN_W'(length);
    line.desc.hdr.dw1 = {rid, 8'h00, (length > 1) ? 4'hF : 4'h0, first_be};
    if (four_dw) begin
      line.desc.hdr.dw2 = address[63:32];
      line.desc.hdr.dw3 = {address[31:2], 2'b00};
    end else begin
      line.desc.hdr.dw2 = {address[31:2], 2'b00};
    end
    for (int l = 0; l < (dws + 15) / 16; l++) begin
      tdy_rx_line_t part;
      part = line;
      part.sop = (l == 0);
      part.eop = (l == (dws + 15) / 16 - 1);
      for (int d = 0; d < 16; d++) begin
        int w;
        w = l * 16 + d;
        if (w >= 1 && w <= hdr_dws) part.data[d*32+:32] = tdy_dw_swap(line.desc.hdr[127-32*(w-1)-:32]);
        else if (w == hdr_dws + 1) part.data[d*32+:32] = payload;
        else part.data[d*32+:32] = $urandom;
      end
      item.lines.push_back(part);
    end
    item.deliver = (length == 1) && !poisoned && (first_be != 4'b0000);
    item.log_ur = (length != 1) && !poisoned;
    item.expect_wr.addr = {address[63:6], 6'd0};
    item.expect_wr.lane = {address[5:2], 2'b00};
    for (int b = 0; b < 4; b++) begin
      item.expect_wr.strb[{address[5:2], 2'b00}+b] = first_be[b];
    end
    item.expect_wr.data = payload;
    item.expect_wr.requester_id = rid;
    return item;
  endfunction

  function automatic item_t host_make(input bit ro, input int b_latency);
    item_t item;
    item_clear(item);
    item.kind = ITEM_HOST;
    item.ro = ro;
    item.b_latency = b_latency;
    return item;
  endfunction

  function automatic item_t message_make(input logic [7:0] code, input logic [15:0] rid);
    item_t item;
    tdy_type_e routing;
    item_clear(item);
    item.kind = ITEM_MSG;
    item.code = code;
    item.rid = rid;
    routing = (code == MSG_PM_PME || code == MSG_ERR_COR) ? TYPE_MSG_TO_RC
        : (code == MSG_PME_TO_ACK) ? TYPE_MSG_GATHER : TYPE_MSG_LOCAL;
    item.lines.push_back(msg_line_make(code, rid, routing));
    return item;
  endfunction

  // WRITE PATH MODEL
  bit          wr_outstanding = 1'b0;
  bit          wr_is_device;
  longint      wr_index;  // dispatch number of a device MSI
  longint      aw_at;
  longint      b_at;
  longint      issue_expect_at = -1;
  int          free_pulses = 0;  // window writes that may report without a write
  int          root_writes = 0;
  tdy_msi_wr_t root_expect;
  longint      msi_next_device = 0;  // next window write to deliver, by dispatch number
  bit          msi_b_seen[longint];
  tdy_msi_wr_t writes_seen[$];

  // MESSAGE AND INTX MODEL
  logic [3:0]  intx_state[$];  // device wires after each INTx item in order
  longint      intx_item[$];  // dispatch number of each INTx item
  int          intx_applied = 0;  // smallest prefix seen on the wires
  bit          root_intx_check = 1'b0;
  tdy_tx_line_t txp_seen[$];
  int          ur_events = 0;
  int          ca_events = 0;
  tdy_tlp_hdr_t ca_hdr;
  logic         ca_hdr_valid;

  // A dispatched TLP is done when a host write has its B, a window write
  // has its B or is not delivered, and a message has been dispatched.
  longint earliest_open = 0;  // dispatch numbers below this are all done

  function automatic bit item_done(input longint index);
    if (sent[index].kind == ITEM_HOST) return done_slot[index];
    if (sent[index].kind == ITEM_MSI && sent[index].deliver) return msi_b_seen.exists(index);
    return 1'b1;
  endfunction

  // True when every TLP dispatched before index is done
  function automatic bit earlier_done(input longint index);
    return earliest_open >= index;
  endfunction

  // PER-CYCLE MODEL
  // Runs just after each rising edge: reads what the DUT shows for this
  // cycle, drives the inputs for this cycle, then applies the transfers that
  // take place at the next edge.
  bit msg_took = 1'b0;

  always @(posedge clk) begin
    #1;
    cycle++;
    if (!rst_n) begin
      msg_valid = 1'b0;
    end else begin
      bit msg_take;
      bit wr_take;
      bit txp_take;

      // a line taken at the last edge leaves the output register
      if (msg_took) msg_valid = 1'b0;

      // OUTPUTS OF THIS CYCLE
      if (msi_issued) begin
        if (issue_expect_at == cycle) begin
          issue_expect_at = -1;
        end else begin
          check(free_pulses > 0, "o_msi_issued without a reported MSI");
          free_pulses--;
        end
        held--;
        check(held >= 0, "more MSI reports than MSIs held");
      end
      check(issue_expect_at != cycle, "o_msi_issued missing the cycle after AW or B");

      if (err_evt.unc[UNC_UR]) ur_events++;
      if (err_evt.unc[UNC_CA]) begin
        ca_events++;
        ca_hdr = err_evt.hdr;
        ca_hdr_valid = err_evt.hdr_valid;
      end

      while (earliest_open < sent.size() && item_done(earliest_open)) earliest_open++;

      // device wires: some prefix of the INTx items whose turn has come
      begin
        bit found;
        int limit;
        if (root_intx_check) begin
          check(intx[3:1] == 3'd0, "only the own INTA of the root port");
        end else begin
          limit = intx_applied;
          while (limit < intx_state.size() && earlier_done(intx_item[limit])) limit++;
          found = 1'b0;
          for (int m = intx_applied; m <= limit; m++) begin
            logic [3:0] state;
            state = (m == 0) ? 4'd0 : intx_state[m-1];
            if (!found && state == (intx & 4'hF)) begin
              found = 1'b1;
              intx_applied = m;
            end
          end
          check(found, $sformatf("o_intx %b not reachable in order", intx));
        end
      end

      // INPUTS OF THIS CYCLE
      // retirement pointer
      if (retire_count < issue_count && done_slot[retire_count]) retire_count++;
      retire_seq = wrap(retire_count);

      // B of host writes
      foreach (b_due[i]) begin
        if (b_due[i] == cycle) done_slot[i] = 1'b1;
      end

      // write path
      aw_done = 1'b0;
      b_done  = 1'b0;
      bresp   = 2'b00;
      if (wr_outstanding && aw_at == cycle) begin
        aw_done = 1'b1;
        if (wr_is_device && !strict) issue_expect_at = cycle + 1;
      end
      if (wr_outstanding && b_at == cycle) begin
        b_done = 1'b1;
        bresp = ($urandom_range(99) < bresp_error_pct) ? 2'b10 : 2'b00;
        wr_outstanding = 1'b0;
        if (wr_is_device) begin
          msi_b_seen[wr_index] = 1'b1;
          if (strict) issue_expect_at = cycle + 1;
        end
      end
      wr_ready = !wr_outstanding && ($urandom_range(99) < wr_ready_pct);
      txp_ready = ($urandom_range(99) < txp_ready_pct);
      tick = (cycle % tick_period) == 0;

      // dispatch: one line a cycle, through the one output register
      if (!msg_valid && out_lines.size() == 0 && stream.size() > 0) begin
        item_t head;
        bit blocked;
        head = stream[0];
        blocked = (issue_count - retire_count) >= SB_ENTRIES;
        if (dl_up && !head.ro && (head.kind == ITEM_HOST || head.kind == ITEM_MSI) && held > 0) begin
          blocked = 1'b1;
        end
        if (!blocked) begin
          void'(stream.pop_front());
          sent.push_back(head);
          if (!dl_up) begin
            // discarded without ordering, the slot retires as it leaves
            done_slot[issue_count] = 1'b1;
            if (head.kind == ITEM_MSI && head.deliver) msi_b_seen[issue_count] = 1'b1;
            sent[issue_count].deliver = 1'b0;
          end else if (head.kind == ITEM_HOST) begin
            b_due[issue_count] = cycle + head.b_latency;
          end else begin
            done_slot[issue_count] = 1'b1;
            out_lines = head.lines;
            out_seq = wrap(issue_count);
            out_index = issue_count;
            if (head.kind == ITEM_MSI) begin
              held++;
              if (!head.deliver) free_pulses++;
            end
            if (head.kind == ITEM_MSG && head.code inside {[MSG_ASSERT_INTA : MSG_DEASSERT_INTD]}) begin
              logic [3:0] state;
              state = (intx_state.size() == 0) ? 4'd0 : intx_state[$];
              state[head.code[1:0]] = !head.code[2];
              intx_state.push_back(state);
              intx_item.push_back(issue_count);
            end
          end
          issue_count++;
        end
      end
      if (!msg_valid && out_lines.size() > 0) begin
        msg_line  = out_lines.pop_front();
        msg_seq   = out_seq;
        msg_valid = 1'b1;
      end

      // TRANSFERS AT THE NEXT EDGE
      msg_take = msg_valid && msg_ready;
      wr_take  = wr_valid && wr_ready;
      txp_take = txp_valid && txp_ready;

      msg_took = msg_take;

      if (wr_take) begin
        check(!wr_outstanding, "second interrupt write before the B of the first");
        writes_seen.push_back(wr);
        wr_outstanding = 1'b1;
        aw_at = cycle + $urandom_range(aw_latency_max, aw_latency_min);
        b_at = aw_at + $urandom_range(b_latency_max, b_latency_min);
        if (wr.requester_id == ROOT_ID) begin
          wr_is_device = 1'b0;
          root_writes++;
          check(wr == root_expect, "root-port MSI write fields");
        end else begin
          // next device MSI in order
          wr_is_device = 1'b1;
          while (msi_next_device < sent.size() && !(sent[msi_next_device].kind == ITEM_MSI
                 && sent[msi_next_device].deliver)) begin
            msi_next_device++;
          end
          check(msi_next_device < sent.size(), "MSI write with no MSI dispatched");
          if (msi_next_device < sent.size()) begin
            wr_index = msi_next_device;
            check(wr == sent[wr_index].expect_wr, $sformatf(
                  "MSI %0d fields: addr %h strb %h data %h", wr_index, wr.addr, wr.strb, wr.data));
            check(earlier_done(wr_index), $sformatf("MSI %0d before earlier writes had their B",
                                                    wr_index));
            msi_next_device++;
          end
        end
      end

      if (txp_take) txp_seen.push_back(txp);
    end
  end

  // TEST HELPERS
  // Inputs change 2 time units after an edge, away from the DUT's sampling
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  // Waits until the stream is dispatched and every write has finished
  task automatic drain(input int extra = 20);
    int guard;
    guard = 0;
    while ((stream.size() > 0 || out_lines.size() > 0 || msg_valid || wr_outstanding || wr_valid
            || retire_count != issue_count || held != 0) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 200000, "stream did not drain");
    wait_cycles(extra);
  endtask

  task automatic reg_write(input logic [9:0] offset, input logic [31:0] data);
    @(posedge clk);
    #2;
    reg_wr.valid = 1'b1;
    reg_wr.offset = offset;
    reg_wr.data = data;
    @(posedge clk);
    #2;
    reg_wr = '0;
  endtask

  task automatic cfg_pulse_pme_clear();
    @(posedge clk);
    #2;
    cfg.pme_status_clear = 1'b1;
    @(posedge clk);
    #2;
    cfg.pme_status_clear = 1'b0;
  endtask

  task automatic finish_test(input string name, input int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s (cycle %0d)", name, cycle);
    end else begin
      failed++;
      $display("FAIL %s (cycle %0d)", name, cycle);
    end
  endtask

  function automatic logic [63:0] msi_address(input int unsigned vector);
    return 64'hFEE0_0000 + 64'(vector * 4);
  endfunction

  // Expected header of a message sent by the root port
  function automatic tdy_tlp_hdr_t sent_header(input logic [7:0] code, input logic [2:0] fmt,
                                               input logic [4:0] typ, input logic [9:0] length);
    tdy_tlp_hdr_t hdr;
    hdr = '0;
    hdr.dw0.fmt = fmt;
    hdr.dw0.typ = typ;
    hdr.dw0.length = length;
    hdr.dw1 = {ROOT_ID, 8'h00, code};
    return hdr;
  endfunction

  // TESTS
  initial begin
    int unsigned start_errors;

    glb_ctl = '0;
    glb_ctl.root_bus = ROOT_BUS;
    port_ctl = '0;
    port_ctl.pme_to_us = 24'd50;
    cfg.msi_enable = 1'b1;
    cfg.msi_addr = 64'h0000_0000_FEE0_1000;
    cfg.msi_data = 16'h4021;
    cfg.slot_power = 10'h2A5;
    root_expect = '0;
    root_expect.addr = 64'h0000_0000_FEE0_1000;
    root_expect.lane = 6'd0;
    root_expect.strb = 64'hF;
    root_expect.data = 32'h0000_4021;
    root_expect.requester_id = ROOT_ID;

    wait_cycles(4);
    rst_n = 1'b1;
    dl_up = 1'b1;
    wait_cycles(10);

    // first link up sends Set_Slot_Power_Limit
    start_errors = errors;
    check(txp_seen.size() == 1, "one message after link up");
    if (txp_seen.size() == 1) begin
      check(txp_seen[0].hdr == sent_header(MSG_SET_SPL, FMT_4DW_DATA, TYPE_MSG_LOCAL, 10'd1),
            "Set_Slot_Power_Limit header");
      check(txp_seen[0].data[31:0] == spl_payload(8'hA5, 2'd2), "Set_Slot_Power_Limit data");
      check(txp_seen[0].sop && txp_seen[0].eop, "Set_Slot_Power_Limit is one line");
    end
    txp_seen.delete();
    finish_test("slot_power_link_up", start_errors);

    // MSIs alone, 3DW and 4DW, byte enables, lanes
    start_errors = errors;
    stream.push_back(msi_make(msi_address(0), 4'hF, 32'h1111_0001, 16'h0100, 1'b0, 1'b0));
    stream.push_back(msi_make(64'h0000_0001_0000_0F3C, 4'h3, 32'h0000_2222, 16'h0200, 1'b1, 1'b0));
    stream.push_back(msi_make(msi_address(17), 4'hF, 32'h3333_0003, 16'h0100, 1'b0, 1'b1));
    drain();
    check(writes_seen.size() == 3, $sformatf("three MSI writes, saw %0d", writes_seen.size()));
    check(free_pulses == 0 && held == 0, "every MSI reported once");
    finish_test("msi_basic", start_errors);

    // MSI behind slow writes, writes without RO held behind it by the model
    start_errors = errors;
    b_latency_min = 20;
    b_latency_max = 60;
    aw_latency_max = 8;
    for (int round = 0; round < 20; round++) begin
      stream.push_back(host_make(1'b0, $urandom_range(200, 30)));
      stream.push_back(host_make(1'b1, $urandom_range(300, 10)));
      stream.push_back(msi_make(msi_address(round), 4'hF, 32'(round), 16'h0300, 1'b0, 1'b0));
      stream.push_back(host_make(1'b0, $urandom_range(100, 5)));
      stream.push_back(host_make(1'b1, $urandom_range(100, 5)));
    end
    drain();
    check(free_pulses == 0 && held == 0, "every MSI reported once");
    finish_test("msi_order", start_errors);

    // strict mode: report on B
    start_errors = errors;
    strict = 1'b1;
    glb_ctl.strict_order = 1'b1;
    wait_cycles(2);
    for (int round = 0; round < 10; round++) begin
      stream.push_back(host_make(1'b0, $urandom_range(80, 10)));
      stream.push_back(msi_make(msi_address(round), 4'hF, 32'(round + 100), 16'h0300, 1'b0,
                                1'b0));
      stream.push_back(host_make(1'b0, $urandom_range(80, 10)));
    end
    drain();
    strict = 1'b0;
    glb_ctl.strict_order = 1'b0;
    check(held == 0, "strict MSIs all reported");
    finish_test("msi_strict", start_errors);

    // An MSI waits behind another with a long B while 300 writes with RO
    // retire, which moves the pointer more than 128 past it.
    start_errors = errors;
    b_latency_min = 900;
    b_latency_max = 900;
    stream.push_back(msi_make(msi_address(1), 4'hF, 32'hAAAA_0001, 16'h0400, 1'b0, 1'b0));
    stream.push_back(msi_make(msi_address(2), 4'hF, 32'hAAAA_0002, 16'h0400, 1'b0, 1'b1));
    stream.push_back(message_make(MSG_ASSERT_INTB, 16'h0400));
    for (int w = 0; w < 300; w++) stream.push_back(host_make(1'b1, 2));
    stream.push_back(message_make(MSG_DEASSERT_INTB, 16'h0400));
    drain();
    b_latency_min = 2;
    b_latency_max = 10;
    check(intx == 4'b0000 && intx_state[$] == 4'b0000, "INTB asserted and cleared");
    check(held == 0, "both MSIs reported");
    finish_test("msi_wrap", start_errors);

    // INTx wires on all pins behind slow writes, repeated asserts
    start_errors = errors;
    for (int round = 0; round < 40; round++) begin
      logic [7:0] code;
      code = 8'(MSG_ASSERT_INTA) + 8'($urandom_range(7));
      stream.push_back(host_make(1'($urandom), $urandom_range(60, 1)));
      stream.push_back(message_make(code, 16'h0500));
      if (round % 5 == 0) stream.push_back(msi_make(msi_address(5), 4'hF, 32'(round), 16'h0500,
                                                    1'b0, 1'b0));
    end
    for (int p = 0; p < 4; p++) stream.push_back(message_make(8'(MSG_DEASSERT_INTA) + 8'(p),
                                                              16'h0500));
    drain();
    check(intx == 4'b0000 && intx_state[$] == 4'b0000, "INTx wires follow the messages");
    finish_test("intx_pins", start_errors);

    // PM_PME with pending, drop and promotion
    start_errors = errors;
    stream.push_back(host_make(1'b0, 50));
    stream.push_back(message_make(MSG_PM_PME, 16'h0A01));
    drain();
    check(msg_cfg.root_status == {14'd0, 1'b0, 1'b1, 16'h0A01}, "PME Status and requester ID");
    stream.push_back(message_make(MSG_PM_PME, 16'h0A02));
    stream.push_back(message_make(MSG_PM_PME, 16'h0A03));
    drain();
    check(msg_cfg.root_status == {14'd0, 1'b1, 1'b1, 16'h0A01}, "PME Pending keeps the first ID");
    cfg_pulse_pme_clear();
    @(posedge clk);
    #2;
    check(msg_cfg.root_status == {14'd0, 1'b0, 1'b1, 16'h0A02}, "clear promotes the pending PME");
    cfg_pulse_pme_clear();
    @(posedge clk);
    #2;
    check(msg_cfg.root_status[17:16] == 2'b00, "PME Status cleared");
    finish_test("pme", start_errors);

    // other messages change nothing
    start_errors = errors;
    stream.push_back(message_make(MSG_ERR_COR, 16'h0B00));
    stream.push_back(message_make(MSG_UNLOCK, 16'h0B00));
    stream.push_back(message_make(MSG_PM_AS_NAK, 16'h0B00));
    stream.push_back(message_make(MSG_PME_TURN_OFF, 16'h0B00));
    stream.push_back(message_make(MSG_SET_SPL, 16'h0B00));
    drain();
    check(txp_seen.size() == 0 && intx == 0 && writes_seen.size() > 0, "other messages ignored");
    check(msg_cfg.root_status[17:16] == 2'b00 && !sts.to_ack, "no PME or acknowledge");
    finish_test("other_messages", start_errors);

    // PME_Turn_Off with acknowledge
    start_errors = errors;
    reg_write(PORT_PM_CTL, 32'h1);
    wait_cycles(4);
    check(txp_seen.size() == 1, "one PME_Turn_Off");
    if (txp_seen.size() == 1) begin
      check(txp_seen[0].hdr == sent_header(MSG_PME_TURN_OFF, FMT_4DW, TYPE_MSG_BCAST, 10'd0),
            "PME_Turn_Off header");
    end
    txp_seen.delete();
    check(!sts.turn_off_busy && !sts.to_ack, "sent, not yet acknowledged");
    stream.push_back(message_make(MSG_PME_TO_ACK, 16'h0C00));
    drain();
    check(sts.to_ack && !sts.to_timeout, "TO_ACK set");
    wait_cycles(100);
    check(!sts.to_timeout, "no timeout after the acknowledge");
    reg_write(PORT_PM_CTL, 32'h100);
    wait_cycles(2);
    check(!sts.to_ack, "TO_ACK cleared by W1C");
    finish_test("turn_off_ack", start_errors);

    // PME_Turn_Off without acknowledge: timeout after PM_TO_LIMIT ticks
    start_errors = errors;
    tick_period = 4;
    txp_ready_pct = 0;
    reg_write(PORT_PM_CTL, 32'h1);
    wait_cycles(3);
    check(sts.turn_off_busy, "busy while the queue does not take it");
    reg_write(PORT_PM_CTL, 32'h1);
    txp_ready_pct = 100;
    wait_cycles(5);
    check(txp_seen.size() == 1 && !sts.turn_off_busy, "a write while busy sends nothing more");
    txp_seen.delete();
    wait_cycles(4 * 50 - 40);
    check(!sts.to_timeout, "no timeout before the limit");
    wait_cycles(60);
    check(sts.to_timeout && !sts.to_ack, "TO_TIMEOUT after the limit");
    reg_write(PORT_PM_CTL, 32'h400);
    wait_cycles(2);
    check(!sts.to_timeout, "TO_TIMEOUT cleared by W1C");
    tick_period = 1;
    finish_test("turn_off_timeout", start_errors);

    // PM_Active_State_Nak, and Set_Slot_Power_Limit on a Slot Capabilities write
    start_errors = errors;
    @(posedge clk);
    #2 pm_l1_req = 1'b1;
    cfg.slot_power_wr = 1'b1;
    cfg.slot_power = 10'h155;
    @(posedge clk);
    #2 pm_l1_req = 1'b0;
    cfg.slot_power_wr = 1'b0;
    wait_cycles(6);
    check(txp_seen.size() == 2, "two messages");
    if (txp_seen.size() == 2) begin
      check(txp_seen[0].hdr == sent_header(MSG_SET_SPL, FMT_4DW_DATA, TYPE_MSG_LOCAL, 10'd1),
            "Set_Slot_Power_Limit goes first");
      check(txp_seen[0].data[31:0] == spl_payload(8'h55, 2'd1), "new slot power data");
      check(txp_seen[1].hdr == sent_header(MSG_PM_AS_NAK, FMT_4DW, TYPE_MSG_LOCAL, 10'd0),
            "PM_Active_State_Nak header");
    end
    txp_seen.delete();
    finish_test("nak_slot_power", start_errors);

    // Root-port MSI: unmasked, masked with pending, unmask, every source
    start_errors = errors;
    root_writes = 0;
    cfg.pme_int_en = 1'b1;
    stream.push_back(message_make(MSG_PM_PME, 16'h0D01));
    drain();
    check(root_writes == 1, "PME raises one root-port MSI");
    cfg_pulse_pme_clear();
    wait_cycles(5);
    cfg.msi_mask = 1'b1;
    cfg.hp_event = 1'b1;
    wait_cycles(20);
    check(root_writes == 1 && msg_cfg.msi_pending, "masked: pending, no write");
    cfg.msi_mask = 1'b0;
    wait_cycles(20);
    check(root_writes == 2 && !msg_cfg.msi_pending, "unmask sends the pending MSI");
    cfg.hp_event = 1'b0;
    wait_cycles(2);
    err_irq = 1'b1;
    wait_cycles(20);
    err_irq = 1'b0;
    wait_cycles(2);
    dpc_irq = 1'b1;
    wait_cycles(20);
    dpc_irq = 1'b0;
    wait_cycles(2);
    check(root_writes == 4, "error and containment events raise MSIs");
    check(intx == 0, "no INTA while MSI is on");
    finish_test("root_msi", start_errors);

    // Root port's own INTA while MSI is off
    start_errors = errors;
    root_intx_check = 1'b1;
    cfg.msi_enable = 1'b0;
    wait_cycles(3);
    check(intx[0] == 1'b0, "no INTA without an event");
    cfg.hp_event = 1'b1;
    wait_cycles(3);
    check(intx[0] == 1'b1 && msg_cfg.intx_status, "INTA and Interrupt Status on an event");
    cfg.intx_disable = 1'b1;
    wait_cycles(3);
    check(intx[0] == 1'b0, "Interrupt Disable masks INTA");
    check(msg_cfg.intx_status, "Interrupt Status kept with Interrupt Disable");
    cfg.hp_event = 1'b0;
    cfg.intx_disable = 1'b0;
    wait_cycles(3);
    check(intx[0] == 1'b0 && !msg_cfg.intx_status, "INTA falls with the event");
    check(root_writes == 4, "no MSI while MSI is off");
    cfg.msi_enable = 1'b1;
    root_intx_check = 1'b0;
    wait_cycles(5);
    finish_test("root_intx", start_errors);

    // Window writes that are not delivered
    start_errors = errors;
    ur_events = 0;
    stream.push_back(msi_make(msi_address(3), 4'hF, 32'h5, 16'h0E00, 1'b0, 1'b0, 2));
    stream.push_back(msi_make(msi_address(0), 4'hF, 32'h6, 16'h0E00, 1'b0, 1'b0, 16));
    stream.push_back(msi_make(msi_address(4), 4'hF, 32'h7, 16'h0E00, 1'b0, 1'b0, 1, 1'b1));
    stream.push_back(msi_make(msi_address(5), 4'h0, 32'h8, 16'h0E00, 1'b0, 1'b0));
    stream.push_back(msi_make(msi_address(6), 4'hF, 32'h9, 16'h0E00, 1'b0, 1'b0));
    drain();
    check(ur_events == 2, $sformatf("two UR events for long window writes, saw %0d", ur_events));
    check(free_pulses == 0 && held == 0, "every window write reported");
    finish_test("msi_not_delivered", start_errors);

    // B with SLVERR logs CA with the header
    start_errors = errors;
    ca_events = 0;
    bresp_error_pct = 100;
    stream.push_back(msi_make(msi_address(9), 4'hF, 32'h99, 16'h0F00, 1'b0, 1'b0));
    drain();
    bresp_error_pct = 0;
    check(ca_events == 1 && ca_hdr.dw1[31:16] == 16'h0F00, "CA logged with the MSI header");
    check(ca_hdr_valid, "CA of a device MSI has a header");

    // A root-port MSI was not received as a TLP, so its CA has no header
    ca_events = 0;
    begin
      int writes_before;
      writes_before = root_writes;
      bresp_error_pct = 100;
      cfg.hp_event = 1'b1;
      wait_cycles(40);
      cfg.hp_event = 1'b0;
      bresp_error_pct = 0;
      wait_cycles(5);
      check(root_writes == writes_before + 1, "one root-port MSI for the event");
    end
    check(ca_events == 1, "CA logged for the root-port MSI");
    check(!ca_hdr_valid && ca_hdr == '0, "root-port MSI CA without a header");
    finish_test("msi_slverr", start_errors);

    // Link down or containment with MSIs held behind a write without B, with
    // and without an MSI in flight, and an INTx wire set
    for (int variant = 0; variant < 3; variant++) begin
      int writes_before;
      int first_index;
      bit in_flight;
      in_flight = (variant != 2);
      start_errors = errors;
      b_latency_min = 300;
      b_latency_max = 300;
      aw_latency_min = 150;
      aw_latency_max = 150;
      first_index = sent.size();
      writes_before = writes_seen.size();
      stream.push_back(message_make(MSG_ASSERT_INTD, 16'h1000));
      if (in_flight) stream.push_back(msi_make(msi_address(1), 4'hF, 32'h1, 16'h1000, 1'b0, 1'b0));
      stream.push_back(host_make(1'b1, 2000));
      stream.push_back(message_make(MSG_ASSERT_INTC, 16'h1000));
      stream.push_back(msi_make(msi_address(2), 4'hF, 32'h2, 16'h1000, 1'b0, 1'b1));
      stream.push_back(msi_make(msi_address(3), 4'hF, 32'h3, 16'h1000, 1'b0, 1'b1));
      stream.push_back(msi_make(msi_address(4), 4'hF, 32'h4, 16'h1000, 1'b0, 1'b1));
      wait_cycles(60);
      check(wr_outstanding == in_flight, "first MSI in flight");
      check(intx == 4'b1000, "INTD set before the link goes");
      // the queued MSIs will not be written
      for (int i = first_index; i < sent.size(); i++) begin
        if ((!in_flight || i > wr_index) && sent[i].kind == ITEM_MSI && sent[i].deliver) begin
          sent[i].deliver = 1'b0;
          free_pulses++;
        end
      end
      if (variant == 1) contained = 1'b1;
      else dl_up = 1'b0;
      // every INTx item queued so far is dropped and the wires clear
      intx_state.delete();
      intx_item.delete();
      intx_applied = 0;
      wait_cycles(10);
      check(intx == 0, "INTx cleared");
      check(held == int'(in_flight), "queued MSIs reported, the one in flight still held");
      wait_cycles(400);
      check(held == 0, "the MSI in flight reported after its AW");
      check(writes_seen.size() == writes_before + int'(in_flight),
            "only the MSI in flight was written");
      dl_up = 1'b1;
      contained = 1'b0;
      drain();
      b_latency_min = 2;
      b_latency_max = 10;
      aw_latency_min = 1;
      aw_latency_max = 8;
      check(free_pulses == 0, "every dropped MSI reported");
      check(writes_seen.size() == writes_before + int'(in_flight), "nothing written after");
      txp_seen.delete();
      finish_test(variant == 0 ? "link_down_held" : variant == 1 ? "contained_held"
                  : "link_down_queued", start_errors);
    end

    // Random mixed stream with backpressure
    start_errors = errors;
    wr_ready_pct = 60;
    txp_ready_pct = 70;
    b_latency_min = 1;
    b_latency_max = 120;
    for (int n = 0; n < 3000; n++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 60) begin
        stream.push_back(host_make(1'($urandom), $urandom_range(150, 1)));
      end else if (pick < 80) begin
        stream.push_back(msi_make(msi_address($urandom_range(63)), 4'($urandom_range(15, 1)),
                                  $urandom, 16'($urandom_range(16'hFF00, 16'h0100)),
                                  1'($urandom), 1'($urandom)));
      end else begin
        stream.push_back(message_make(8'(MSG_ASSERT_INTA) + 8'($urandom_range(7)),
                                      16'h2000));
      end
    end
    drain();
    check(held == 0 && free_pulses == 0, "all MSIs reported");
    check(intx == ((intx_state.size() == 0) ? 4'd0 : intx_state[$]), "every INTx change applied");
    finish_test("random_mix", start_errors);

    $display("%0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tdy_msg tests failed");
    $finish;
  end

endmodule
