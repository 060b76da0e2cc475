// Check stage testbench at either beat width: tdy_inb_chk alone against a TLP model of its outputs.
module tb_chk #(
    parameter int unsigned BEAT_W = 512
);
  import tdy_pkg::*;

  localparam int BEAT_BYTES = BEAT_W / 8;
  localparam int BEAT_DWORDS = BEAT_W / 32;
  localparam int LATENCY = 4;
  localparam int RANDOM_TLPS = 6000;
  localparam logic [31:0] SEVERITY = 32'h0046_2030;
  localparam logic [63:0] HOST_BASE = 64'h0000_0010_0000_0000;

  typedef enum int {
    K_MWR,
    K_MRD,
    K_CPLD,
    K_CPL,
    K_MSG
  } kind_e;

  // TLP AND ITS EXPECTED OUTCOME
  class Tlp;
    kind_e kind;
    bit td;
    bit ep;
    bit ecrc_bad;
    bit stp_bad;
    int len_adjust;
    bit ok;
    int len;
    bit [7:0] code;
    byte unsigned bytes[$];
    logic [31:0] hdr_dw[4];
    int stp_len;
    // model results
    tdy_fc_type_e fc;
    tdy_route_e route;
    bit poisoned;
    int err_bit;
    bit commit;
    bit trigger;
    tdy_severity_e msg_sev;
    tdy_dpc_reason_e reason;

    function new();
      ok = 1'b1;
      err_bit = -1;
      msg_sev = SEV_NONE;
    endfunction
  endclass

  // CLOCK AND STIMULUS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic dl_up = 1'b0;
  logic rx_valid = 1'b0;
  tdy_rx_beat_t rx = '0;
  tdy_glb_ctl_t glb_ctl;
  tdy_port_ctl_t port_ctl;
  tdy_bridge_cfg_t [MAX_PORTS-1:0] bridge;
  logic fence_release = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  tb_watchdog #(.LIMIT(4000000)) u_watchdog (.clk(clk));

  // DUT
  logic beat_valid;
  tdy_rx_beat_t beat;
  tdy_rx_desc_t desc;
  logic commit;
  logic ovf_trigger_en;
  logic fence;
  logic dpc_trigger;
  tdy_dpc_reason_e dpc_reason;
  tdy_err_evt_t err_evt;
  logic err_msg_valid;
  tdy_err_msg_t err_msg;

  tdy_inb_chk #(
      .BEAT_W   (BEAT_W),
      .NUM_PORTS(MAX_PORTS),
      .PORT     (0),
      .P2P_EN   (1'b1),
      .ECRC_EN  (1'b1)
  ) u_chk (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_dl_up         (dl_up),
      .i_rx_valid      (rx_valid),
      .i_rx            (rx),
      .o_beat_valid    (beat_valid),
      .o_beat          (beat),
      .o_desc          (desc),
      .o_commit        (commit),
      .o_ovf_trigger_en(ovf_trigger_en),
      .i_ovf_fence     (1'b0),
      .i_glb_ctl       (glb_ctl),
      .i_port_ctl      (port_ctl),
      .i_bridge        (bridge),
      .i_port_up       (4'hF),
      .i_fence_close   (1'b0),
      .i_fence_release (fence_release),
      .o_fence         (fence),
      .o_dpc_trigger   (dpc_trigger),
      .o_dpc_reason    (dpc_reason),
      .o_err_evt       (err_evt),
      .o_err_msg_valid (err_msg_valid),
      .o_err_msg       (err_msg)
  );

  // CHECKS
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("FAIL %s at cycle %0d", what, cycle);
    end
  endfunction

  // WIRE IMAGE
  function automatic void put_dw(Tlp t, input logic [31:0] dw);
    t.bytes.push_back(dw[31:24]);
    t.bytes.push_back(dw[23:16]);
    t.bytes.push_back(dw[15:8]);
    t.bytes.push_back(dw[7:0]);
  endfunction

  function automatic void build_wire(Tlp t);
    logic [2:0] fmt;
    logic [4:0] typ;
    logic [9:0] length;
    logic [31:0] dw[4];
    logic [63:0] addr;
    int hdr_dws;
    int data_dws;
    logic [31:0] crc;
    byte unsigned value;
    length = 10'(t.len);
    hdr_dws = 4;
    dw[1] = {16'h0100, 8'($urandom()), 4'hF, 4'hF};
    addr = HOST_BASE + {$urandom_range(0, 1023), 12'h000};
    addr[11:2] = 10'($urandom_range(0, 1024 - t.len));
    dw[2] = addr[63:32];
    dw[3] = {addr[31:2], 2'b00};
    case (t.kind)
      K_MWR: begin
        fmt = 3'b011;
        typ = 5'b00000;
        if (t.len == 1) dw[1][7:4] = 4'h0;
      end
      K_MRD: begin
        fmt = 3'b001;
        typ = 5'b00000;
        if (t.len == 1) dw[1][7:4] = 4'h0;
      end
      K_CPLD, K_CPL: begin
        fmt = (t.kind == K_CPLD) ? 3'b010 : 3'b000;
        typ = 5'b01010;
        hdr_dws = 3;
        dw[1] = {16'h0100, 3'b000, 1'b0, 12'(4 * t.len)};
        dw[2] = {16'h0000, 8'($urandom()), 1'b0, 7'h00};
        dw[3] = 32'h0;
      end
      default: begin
        fmt = 3'b001;
        typ = 5'b10000;
        length = 10'd0;
        dw[1] = {16'h0100, 8'($urandom()), t.code};
        dw[2] = 32'h0;
        dw[3] = 32'h0;
      end
    endcase
    dw[0]   = {fmt, typ, 1'b0, 3'b000, 4'b0000, t.td, t.ep, 4'b0000, length};
    t.bytes = {8'h00, 8'h00, 8'h00, 8'h00};
    for (int k = 0; k < hdr_dws; k++) put_dw(t, dw[k]);
    data_dws = fmt[1] ? t.len + t.len_adjust : 0;
    for (int k = 0; k < data_dws; k++) put_dw(t, $urandom());
    if (t.td) begin
      crc = 32'hFFFF_FFFF;
      for (int k = 4; k < t.bytes.size(); k++) begin
        value = t.bytes[k];
        if (k == 4) value[0] = 1'b1;
        if (k == 6) value[6] = 1'b1;
        crc = crc ^ {24'h0, value};
        for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
      for (int k = 0; k < 4; k++) begin
        value = ~crc[8*k+:8];
        if (t.ecrc_bad && k == 2) value = value ^ 8'h01;
        t.bytes.push_back(value);
      end
    end
    put_dw(t, $urandom());
    t.stp_len  = t.bytes.size() / 4 + (t.stp_bad ? 1 : 0);
    t.bytes[0] = {4'(t.stp_len), 4'hF};
    t.bytes[1] = {1'b0, 7'(t.stp_len >> 4)};
    t.bytes[2] = 8'h00;
    t.bytes[3] = 8'($urandom());
    // The stage passes on four header DWs whatever the header size, the
    // fourth of a 3 DW header being the next DW on the wire.
    for (int k = 0; k < 4; k++) begin
      t.hdr_dw[k] = {t.bytes[4+4*k], t.bytes[5+4*k], t.bytes[6+4*k], t.bytes[7+4*k]};
    end
  endfunction

  // REFERENCE MODEL
  bit model_fence;
  Tlp outcome_q[$];

  typedef struct {
    tdy_rx_beat_t beat;
    longint       due;
  } beat_expect_t;

  beat_expect_t beat_q[$];
  int unsigned commits_seen;
  int unsigned triggers_seen;
  int unsigned one_beat_seen;
  int unsigned fenced_seen;
  int unsigned ecrc_seen;

  function automatic void model_accept(Tlp t);
    bit err_any;
    bit drop;
    bit open;
    bit err_trigger;
    bit msg_trigger;
    logic [1:0] dpc_en;
    dpc_en = port_ctl.dpc_trigger_en;
    case (t.kind)
      K_MWR: begin
        t.fc = FC_P;
        t.route = ROUTE_HOST_WRITE;
      end
      K_MRD: begin
        t.fc = FC_NP;
        t.route = ROUTE_HOST_READ;
      end
      K_CPLD, K_CPL: begin
        t.fc = FC_CPL;
        t.route = ROUTE_CPL;
      end
      default: begin
        t.fc = FC_P;
        t.route = ROUTE_LOCAL_MSG;
        t.msg_sev = (t.code == 8'h30) ? SEV_COR : (t.code == 8'h31) ? SEV_NONFATAL : SEV_FATAL;
      end
    endcase
    if (t.td && t.ecrc_bad) begin
      t.err_bit = UNC_ECRC;
    end else if (t.len_adjust != 0 || t.stp_bad) begin
      t.err_bit = UNC_MALFORMED;
    end else if (t.ep) begin
      t.err_bit = UNC_POISONED;
    end
    t.poisoned = t.ep || (t.td && t.ecrc_bad);
    err_any = (t.err_bit >= 0);
    drop = (t.err_bit == UNC_MALFORMED) || (err_any && t.fc == FC_P);
    if (err_any && t.fc == FC_NP) t.route = ROUTE_UR;
    open = t.ok && !model_fence;
    err_trigger = err_any && dpc_en != 2'd0 && !port_ctl.unc_mask[t.err_bit]
        && (port_ctl.unc_severity[t.err_bit] || dpc_en[1]);
    msg_trigger = !err_any && dpc_en != 2'd0
        && (t.msg_sev == SEV_FATAL || (t.msg_sev == SEV_NONFATAL && dpc_en[1]));
    t.trigger = open && (err_trigger || msg_trigger);
    t.reason = (t.trigger && msg_trigger)
        ? ((t.msg_sev == SEV_FATAL) ? DPC_ERR_FATAL : DPC_ERR_NONFATAL) : DPC_UNC_ERROR;
    t.commit = open && !t.trigger && !drop;
    if (!open) begin
      t.err_bit = -1;
      t.msg_sev = SEV_NONE;
      if (t.ok) fenced_seen++;
    end else if (err_any) begin
      t.msg_sev = SEV_NONE;
    end
    if (t.trigger) begin
      model_fence = 1'b1;
      triggers_seen++;
    end
    if (t.commit) commits_seen++;
    if (t.td && t.ecrc_bad && t.ok) ecrc_seen++;
    outcome_q.push_back(t);
  endfunction

  // MONITOR
  // Every beat leaves LATENCY cycles after it entered, with the bits above the
  // beat width zero, and the results of a TLP come with its end beat.
  always @(posedge clk) begin
    if (rst_n) begin
      if (beat_valid) begin
        if (beat_q.size() == 0) begin
          check(1'b0, "beat without an input beat");
        end else begin
          check(beat == beat_q[0].beat, "beat differs from its input");
          check(cycle == beat_q[0].due, $sformatf(
                "beat in cycle %0d, due in %0d", cycle, beat_q[0].due));
          void'(beat_q.pop_front());
        end
      end
      if (beat_valid && beat.eop) begin
        Tlp t;
        if (outcome_q.size() == 0) begin
          check(1'b0, "end beat without a TLP");
        end else begin
          t = outcome_q.pop_front();
          check(commit == t.commit, $sformatf(
                "commit %0d, expected %0d (err %0d, ok %0d)", commit, t.commit, t.err_bit, t.ok));
          if (t.commit) begin
            check(desc.fc_type == t.fc, "descriptor type");
            check(desc.route == t.route, $sformatf(
                  "route %s, expected %s", desc.route.name(), t.route.name()));
            check(desc.poisoned == t.poisoned, "descriptor poisoned");
            check(32'(desc.lines) == (t.stp_len + 15) / 16, "descriptor lines");
            check(desc.hdr == {t.hdr_dw[0], t.hdr_dw[1], t.hdr_dw[2], t.hdr_dw[3]},
                  "descriptor header");
          end
          check(err_evt.unc == ((t.err_bit >= 0) ? (32'd1 << t.err_bit) : 32'd0), $sformatf(
                "error %h, expected bit %0d", err_evt.unc, t.err_bit));
          check(err_evt.hdr_valid == (t.err_bit >= 0), "error header valid");
          if (t.err_bit >= 0) begin
            check(err_evt.hdr == {t.hdr_dw[0], t.hdr_dw[1], t.hdr_dw[2], t.hdr_dw[3]},
                  "error header");
          end
          check(err_msg_valid == (t.msg_sev != SEV_NONE), "error message valid");
          if (t.msg_sev != SEV_NONE) begin
            check(err_msg.severity == t.msg_sev && err_msg.source_id == 16'h0100,
                  "error message severity and source");
          end
          check(dpc_trigger == t.trigger, $sformatf(
                "trigger %0d, expected %0d", dpc_trigger, t.trigger));
          if (t.trigger) check(dpc_reason == t.reason, "trigger reason");
        end
      end else begin
        check(!commit && err_evt.unc == '0 && !err_msg_valid && !dpc_trigger,
              "result without an end beat");
      end
    end
  end

  // DRIVER
  task automatic drive(Tlp t, input int inner_gap_pct);
    int beats;
    int last;
    tdy_rx_beat_t in;
    beats = (t.bytes.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    last  = (t.bytes.size() / 4 - 1) % BEAT_DWORDS;
    if (beats == 1) one_beat_seen++;
    for (int b = 0; b < beats; b++) begin
      in = '0;
      for (int k = 0; k < BEAT_BYTES; k++) begin
        in.data[8*k+:8] = (BEAT_BYTES * b + k < t.bytes.size()) ? t.bytes[BEAT_BYTES*b+k]
            : 8'($urandom());
      end
      in.sop = (b == 0);
      in.eop = (b == beats - 1);
      in.ok = in.eop && t.ok;
      in.end_dw = in.eop ? 4'(last) : 4'(BEAT_DWORDS - 1);
      @(negedge clk);
      rx_valid = 1'b1;
      // Bits above the beat width carry junk, which the stage must not pass on.
      rx = in;
      if (BEAT_W < LINK_W) begin
        for (int k = BEAT_W; k < LINK_W; k += 32) rx.data[k+:32] = $urandom();
      end
      beat_q.push_back('{beat: in, due: cycle + LATENCY});
      if (in.eop) model_accept(t);
      while (b != beats - 1 && $urandom_range(
          0, 99
      ) < inner_gap_pct) begin
        @(negedge clk);
        rx_valid = 1'b0;
        rx.data  = {16{$urandom()}};
      end
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      rx_valid = 1'b0;
    end
  endtask

  function automatic Tlp random_tlp(input int error_pct, input int short_pct);
    Tlp t;
    int pick;
    t = new();
    pick = $urandom_range(0, 99);
    t.kind = (pick < 35) ? K_MWR : (pick < 55) ? K_MRD : (pick < 80) ? K_CPLD
        : (pick < 90) ? K_CPL : K_MSG;
    t.code = ($urandom_range(0, 2) == 0) ? 8'h30 : ($urandom_range(0, 1) == 0) ? 8'h31 : 8'h33;
    t.td = $urandom_range(0, 1);
    if ($urandom_range(0, 99) < short_pct) begin
      t.len = $urandom_range(1, 10);
    end else begin
      t.len = $urandom_range(1, 80);
    end
    if (t.kind == K_MRD) t.len = $urandom_range(1, 256);
    if (t.kind == K_CPL) t.len = $urandom_range(1, 4);
    if ($urandom_range(0, 99) < error_pct) begin
      case ($urandom_range(
          0, 4
      ))
        0: t.ecrc_bad = t.td;
        1: if (t.kind inside {K_MWR, K_CPLD}) t.len_adjust = ($urandom_range(0, 1) == 0) ? -1 : 1;
        2: begin
          t.stp_bad = !t.td;
        end
        3: t.ep = 1'b1;
        default: t.ok = 1'b0;
      endcase
      if (t.kind inside {K_MWR, K_CPLD} && t.len == 1 && t.len_adjust < 0) t.len_adjust = 1;
    end
    build_wire(t);
    return t;
  endfunction

  task automatic run_random(input int count, input int error_pct, input int gap_pct,
                            input int inner_gap_pct, input int short_pct);
    Tlp t;
    for (int n = 0; n < count; n++) begin
      t = random_tlp(error_pct, short_pct);
      if ($urandom_range(0, 99) < gap_pct) idle($urandom_range(1, 3));
      drive(t, inner_gap_pct);
      if (model_fence && $urandom_range(0, 3) == 0) release_fence();
    end
  endtask

  task automatic drain();
    idle(LATENCY + 3);
    check(beat_q.size() == 0 && outcome_q.size() == 0, "beats or TLPs never came out");
  endtask

  task automatic release_fence();
    drain();
    check(fence == model_fence, "fence state");
    @(negedge clk);
    fence_release = 1'b1;
    @(negedge clk);
    fence_release = 1'b0;
    model_fence   = 1'b0;
    idle(1);
    check(!fence, "fence open after release");
  endtask

  // Two TLPs that end in consecutive cycles, the first one triggering
  task automatic back_to_back_trigger(input kind_e second_kind);
    Tlp first;
    Tlp second;
    first = new();
    first.kind = K_MWR;
    first.len = 1;
    first.len_adjust = 1;
    build_wire(first);
    second = new();
    second.kind = second_kind;
    second.len = 1;
    build_wire(second);
    drive(first, 0);
    drive(second, 0);
    drain();
    check(fence && model_fence, "fence closed by the first TLP");
    check(!second.commit, "TLP behind the trigger not committed");
    release_fence();
  endtask

  initial begin
    glb_ctl = '0;
    glb_ctl.in_win[0].enable = 1'b1;
    glb_ctl.in_win[0].base = HOST_BASE;
    glb_ctl.in_win[0].size_log2 = 6'd36;
    port_ctl = '0;
    port_ctl.unc_severity = SEVERITY;
    for (int p = 0; p < MAX_PORTS; p++) begin
      bridge[p] = '0;
      bridge[p].mem_base = 32'hFFF0_0000;
      bridge[p].pref_base = 64'hFFFF_FFFF_FFF0_0000;
      bridge[p].mps = 3'd5;
      bridge[p].mrrs = 3'd5;
      bridge[p].mem_en = 1'b1;
      bridge[p].bus_master_en = 1'b1;
    end
    bridge[0].sec_bus = 8'd1;
    bridge[0].sub_bus = 8'd1;
    model_fence = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    dl_up = 1'b1;
    idle(4);

    // No containment: every outcome, back to back and with gaps
    run_random(RANDOM_TLPS, 30, 0, 0, 50);
    drain();
    run_random(RANDOM_TLPS, 30, 30, 25, 30);
    drain();
    check(!fence, "no fence without containment");

    // Containment of fatal errors, ECRC and poisoned TLPs masked, so a
    // malformed TLP or ERR_FATAL closes the fence
    port_ctl.dpc_trigger_en = 2'd1;
    port_ctl.unc_mask[UNC_ECRC] = 1'b1;
    port_ctl.unc_mask[UNC_POISONED] = 1'b1;
    idle(4);
    back_to_back_trigger(K_MWR);
    back_to_back_trigger(K_MRD);
    back_to_back_trigger(K_CPL);
    run_random(RANDOM_TLPS, 8, 0, 0, 70);
    drain();
    run_random(RANDOM_TLPS, 8, 30, 25, 50);
    drain();
    if (model_fence) release_fence();

    // Non-fatal and fatal errors trigger
    port_ctl.dpc_trigger_en = 2'd2;
    port_ctl.unc_mask = '0;
    idle(4);
    run_random(RANDOM_TLPS, 4, 0, 0, 70);
    drain();
    if (model_fence) release_fence();

    check(
        commits_seen > 10000 && triggers_seen > 100 && one_beat_seen > 4000
          && fenced_seen > 1000 && ecrc_seen > 300,
        $sformatf(
        "coverage: %0d commits, %0d triggers, %0d one-beat TLPs, %0d fenced, %0d ECRC errors",
        commits_seen,
        triggers_seen,
        one_beat_seen,
        fenced_seen,
        ecrc_seen
        ));
    $display("chk %0d bits: %0d commits, %0d triggers, %0d one-beat TLPs, %0d fenced, %0d ECRC",
             BEAT_W, commits_seen, triggers_seen, one_beat_seen, fenced_seen, ecrc_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "check stage tests failed");
    $finish;
  end

endmodule
