// Inbound read path testbench: tdy_inb_rd against a completion model and an AXI memory model.
module tb_inb_rd;
  import tdy_pkg::*;

  // FIGURES OF THE SPECIFICATION
  localparam int PORT = 2;
  localparam int READ_SLOTS = 128;
  localparam int RDBUF_BYTES = 65536;
  localparam int OUTSTANDING_TARGET = 128;  // AXI reads of one port outstanding at once
  localparam int OUTSTANDING_LATENCY = 3000;
  localparam real READ_TARGET = 19.4;  // payload bytes per cycle, MRRS 512 reads at 85 %
  localparam int THROUGHPUT_LATENCY = 300;
  localparam int LOSS_LATENCY = 2200;  // AXI read latency across five link losses
  localparam int LOSS_UP_CYCLES = 300;
  localparam int RETRAIN_CYCLES = 200;
  localparam int LOSS_READS = 40;  // per link, enough to fill the read slots across the losses
  localparam logic [7:0] ROOT_BUS = 8'h00;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  tb_watchdog #(.LIMIT(3000000)) u_watchdog (.clk(clk));

  // DUT
  logic dl_up;
  logic contained;
  tdy_glb_ctl_t glb;
  tdy_bridge_cfg_t bridge;
  logic host_rd_valid;
  tdy_rx_line_t host_rd;
  logic host_rd_ready;
  logic ur_valid;
  tdy_rx_line_t ur;
  logic ur_ready;
  logic ar_valid;
  tdy_axi_req_t ar;
  logic ar_ready;
  logic r_valid;
  tdy_axi_rbeat_t r;
  logic txc_valid;
  tdy_tx_line_t txc;
  logic txc_ready;
  logic idle;
  tdy_err_evt_t err_evt;

  tdy_inb_rd #(
      .PORT(PORT),
      .RDBUF_BYTES(RDBUF_BYTES),
      .READ_SLOTS(READ_SLOTS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_dl_up        (dl_up),
      .i_contained    (contained),
      .i_glb_ctl      (glb),
      .i_bridge       (bridge),
      .i_host_rd_valid(host_rd_valid),
      .i_host_rd      (host_rd),
      .o_host_rd_ready(host_rd_ready),
      .i_ur_valid     (ur_valid),
      .i_ur           (ur),
      .o_ur_ready     (ur_ready),
      .o_ar_valid     (ar_valid),
      .o_ar           (ar),
      .i_ar_ready     (ar_ready),
      .i_r_valid      (r_valid),
      .i_r            (r),
      .o_txc_valid    (txc_valid),
      .o_txc          (txc),
      .i_txc_ready    (txc_ready),
      .o_idle         (idle),
      .o_err_evt      (err_evt)
  );

  // RESULTS
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  task automatic fail(input string msg);
    failed++;
    if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, msg);
  endtask

  // MEMORY AND WINDOWS
  logic [63:0] win_base[4];
  int win_size[4];
  logic [63:0] win_xlat[4];
  int err_permille = 0;
  int err_seed = 0;

  function automatic byte unsigned mem_byte(input logic [63:0] a);
    logic [63:0] h;
    h = a * 64'h9E37_79B9_7F4A_7C15;
    return byte'(h[47:40] ^ a[7:0]);
  endfunction

  function automatic bit bad_line(input logic [63:0] line);
    logic [63:0] h;
    h = (line ^ 64'(err_seed)) * 64'hD6E8_FEB8_6659_FD93;
    return (int'(h[40:31]) % 1000) < err_permille;
  endfunction

  // lowest numbered hit, -1 for none
  function automatic int window_of(input logic [63:0] a);
    for (int w = 0; w < 4; w++) begin
      logic [63:0] mask;
      mask = ~((64'd1 << win_size[w]) - 1);
      if (glb.in_win[w].enable && ((a & mask) == (win_base[w] & mask))) return w;
    end
    return -1;
  endfunction

  function automatic logic [63:0] xlat(input int w, input logic [63:0] a);
    return win_xlat[w] + (a & ((64'd1 << win_size[w]) - 1));
  endfunction

  // EXPECTED COMPLETIONS
  typedef struct {
    bit [2:0] status;
    bit with_data;
    bit locked;
    int len_dw;
    int byte_count;
    int lower_addr;
    logic [63:0] first_byte;  // link address of the first returned byte
    int bytes;  // returned bytes to check
    bit zero_data;
    int axi_window;
    bit evt;  // an error event with the request header comes with it
    int evt_bit;
  } exp_cpl_t;

  typedef struct {
    tdy_tlp_hdr_t hdr;
    exp_cpl_t cpls[$];
    bit cut;  // link lost while outstanding
    bit reads_axi;
    logic [63:0] axi_lo;  // AXI lines the request may read
    logic [63:0] axi_hi;
  } exp_req_t;

  exp_req_t outstanding[int];  // by {requester ID, tag}
  int keys_in_use[int];
  tdy_tlp_hdr_t events[$];
  int mps_sel = 1;
  int burst_sel = 3;
  longint payload_bytes = 0;

  function automatic int key_of(input logic [15:0] rid, input logic [9:0] tag);
    return int'({rid, tag});
  endfunction

  // First and last enabled byte, counted here bit by bit
  function automatic void byte_range(input tdy_tlp_hdr_t h, input logic [63:0] a, output longint s,
                                     output longint e, output bit zero);
    int len;
    int lo;
    int hi;
    logic [3:0] fbe;
    logic [3:0] lbe;
    len  = (h.dw0.length == 0) ? 1024 : int'(h.dw0.length);
    fbe  = h.dw1[3:0];
    lbe  = h.dw1[7:4];
    zero = (len == 1) && (fbe == 0);
    lo   = 0;
    while (lo < 4 && !fbe[lo]) lo++;
    if (zero) lo = 0;
    s = longint'(a) + lo;
    if (len == 1) begin
      hi = 3;
      while (hi > 0 && !fbe[hi]) hi--;
      e = zero ? s + 1 : longint'(a) + hi + 1;
    end else begin
      hi = 3;
      while (hi > 0 && !lbe[hi]) hi--;
      e = longint'(a) + 4 * (len - 1) + hi + 1;
    end
  endfunction

  function automatic void model_read(input tdy_tlp_hdr_t h, input logic [63:0] a);
    exp_req_t q;
    exp_cpl_t c;
    longint s, e, pos, cend, failed_from, chunk, bsz, mps, lo_c, hi_c;
    bit zero;
    int w;
    q.hdr = h;
    q.cut = 0;
    q.reads_axi = 0;
    byte_range(h, a, s, e, zero);
    w = window_of(a);
    if (w >= 0 && !zero) begin
      q.reads_axi = 1;
      q.axi_lo = xlat(w, 64'(s)) & ~64'h3F;
      q.axi_hi = xlat(w, 64'(e - 1)) | 64'h3F;
    end
    mps = 128 << mps_sel;
    bsz = 64 << burst_sel;
    c = '{default: 0};
    c.locked = 0;
    c.axi_window = w;
    if (w < 0) begin
      c.status = CPL_UR;
      c.byte_count = int'(e - s);
      c.lower_addr = int'(s[6:0]);
      c.evt = 1;
      c.evt_bit = UNC_UR;
      q.cpls.push_back(c);
    end else if (zero) begin
      c.status = CPL_SC;
      c.with_data = 1;
      c.len_dw = 1;
      c.byte_count = 1;
      c.lower_addr = int'({a[6:2], 2'b00});
      c.zero_data = 1;
      q.cpls.push_back(c);
    end else begin
      // first byte of the first failed burst
      failed_from = e;
      chunk = s;
      while (chunk < e) begin
        hi_c = ((chunk / bsz) + 1) * bsz;
        if (hi_c > e) hi_c = e;
        for (longint l = chunk >> 6; l <= (hi_c - 1) >> 6; l++) begin
          if (bad_line(xlat(w, 64'(l << 6)) >> 6) && failed_from == e) failed_from = chunk;
        end
        chunk = hi_c;
      end
      pos = s;
      while (pos < e) begin
        cend = ((pos / mps) + 1) * mps;
        if (cend > e) cend = e;
        c = '{default: 0};
        c.axi_window = w;
        c.byte_count = int'(e - pos);
        c.lower_addr = int'(pos[6:0]);
        if (failed_from < cend) begin
          c.status = CPL_CA;
          c.evt = 1;
          c.evt_bit = UNC_CA;
          q.cpls.push_back(c);
          break;
        end
        c.status = CPL_SC;
        c.with_data = 1;
        c.len_dw = int'(((cend + 3) >> 2) - (pos >> 2));
        c.first_byte = 64'(pos);
        c.bytes = int'(cend - pos);
        q.cpls.push_back(c);
        pos = cend;
      end
    end
    outstanding[key_of(h.dw1[31:16], {h.dw0.tag9, h.dw0.tag8, h.dw1[15:8]})] = q;
  endfunction

  function automatic void model_ur(input tdy_tlp_hdr_t h, input logic [63:0] a);
    exp_req_t q;
    exp_cpl_t c;
    longint s, e;
    bit zero;
    bit is_read;
    q.hdr = h;
    q.cut = 0;
    q.reads_axi = 0;
    c = '{default: 0};
    c.status = CPL_UR;
    c.locked = (h.dw0.typ == TYPE_MEM_LOCKED);
    is_read = !h.dw0.fmt[1] && (h.dw0.typ == TYPE_MEM || h.dw0.typ == TYPE_MEM_LOCKED);
    if (is_read) begin
      byte_range(h, a, s, e, zero);
      c.byte_count = int'(e - s);
      c.lower_addr = int'(s[6:0]);
    end else begin
      c.byte_count = 4;
      c.lower_addr = 0;
    end
    q.cpls.push_back(c);
    outstanding[key_of(h.dw1[31:16], {h.dw0.tag9, h.dw0.tag8, h.dw1[15:8]})] = q;
  endfunction

  // REQUEST GENERATION
  tdy_tlp_hdr_t rd_queue[$];
  tdy_tlp_hdr_t ur_queue[$];
  int n_reads = 0;
  int n_urs = 0;

  function automatic logic [9:0] free_tag(input logic [15:0] rid);
    logic [9:0] t;
    do t = 10'($urandom); while (keys_in_use.exists(key_of(rid, t)));
    keys_in_use[key_of(rid, t)] = 1;
    return t;
  endfunction

  function automatic tdy_tlp_hdr_t make_req(input logic [4:0] typ, input bit with_data,
                                            input logic [63:0] a, input int len,
                                            input logic [3:0] fbe, input logic [3:0] lbe);
    tdy_tlp_hdr_t h;
    logic [15:0] rid;
    logic [9:0] tag;
    h = '0;
    rid = {8'h05, 5'($urandom_range(0, 3)), 3'd0};
    tag = free_tag(rid);
    h.dw0.fmt = {1'b0, with_data, (a[63:32] != 0)};
    h.dw0.typ = typ;
    h.dw0.tag9 = tag[9];
    h.dw0.tag8 = tag[8];
    h.dw0.ro = 1'($urandom);
    h.dw0.ns = 1'($urandom);
    h.dw0.length = 10'(len);
    h.dw1 = {rid, tag[7:0], lbe, fbe};
    if (a[63:32] != 0) begin
      h.dw2 = a[63:32];
      h.dw3 = {a[31:2], 2'b00};
    end else begin
      h.dw2 = {a[31:2], 2'b00};
    end
    return h;
  endfunction

  // A legal memory read that stays inside its 4 KB page
  task automatic gen_read(input int max_dw, input bit aligned512);
    logic [63:0] a;
    int len, pick;
    logic [3:0] fbe, lbe;
    tdy_tlp_hdr_t h;
    pick = $urandom_range(0, 99);
    if (pick < 40) a = win_base[0] + 64'($urandom_range(0, (1 << 20) - 1));
    else if (pick < 55) a = win_base[1] + 64'($urandom_range(0, 65535));
    else if (pick < 80) a = win_base[2] + {32'($urandom_range(0, 15)), 32'($urandom)};
    else if (pick < 95) a = win_base[3] + 64'($urandom_range(0, (1 << 20) - 1));
    else a = 64'h0000_0000_4000_0000 + 64'($urandom_range(0, 1 << 20));
    a[1:0] = 2'b00;
    if (aligned512) begin
      a[8:0] = 9'd0;
      len = 128;
    end else begin
      len = $urandom_range(1, 99) < 10 ? 1 : $urandom_range(1, max_dw);
      if ((a[11:0] + 4 * len) > 4096) len = (4096 - a[11:0]) / 4;
      if (len == 0) len = 1;
    end
    if (len == 1) begin
      fbe = 4'($urandom);
      lbe = 4'b0000;
    end else begin
      fbe = 4'b1111 << $urandom_range(0, 3);
      lbe = 4'b1111 >> $urandom_range(0, 3);
    end
    if (aligned512) begin
      fbe = 4'hF;
      lbe = 4'hF;
    end
    h = make_req(TYPE_MEM, 1'b0, a, (len == 1024) ? 0 : len, fbe, lbe);
    model_read(h, a);
    rd_queue.push_back(h);
    n_reads++;
  endtask

  task automatic gen_ur();
    logic [63:0] a;
    int pick;
    tdy_tlp_hdr_t h;
    pick = $urandom_range(0, 5);
    a = {32'd0, 20'($urandom), 10'($urandom), 2'b00};
    case (pick)
      0: h = make_req(TYPE_MEM, 1'b0, a, 1, 4'($urandom), 4'b0000);
      1: h = make_req(TYPE_MEM_LOCKED, 1'b0, a, 2, 4'b1100, 4'b0011);
      2: h = make_req(TYPE_CFG0, 1'b0, a, 1, 4'b1111, 4'b0000);
      3: h = make_req(TYPE_CFG1, 1'b1, a, 1, 4'b0011, 4'b0000);
      4: h = make_req(TYPE_IO, 1'b1, a, 1, 4'b0001, 4'b0000);
      default: h = make_req(TYPE_FETCH_ADD, 1'b1, a, 2, 4'b1111, 4'b1111);
    endcase
    model_ur(h, a);
    ur_queue.push_back(h);
    n_urs++;
  endtask

  // AXI MEMORY MODEL
  typedef struct {
    int slot;
    logic [63:0] addr;
    int beats;
    int sent;
    longint due;
    bit fail;
    logic [1:0] err;
  } burst_t;

  burst_t bursts[$];
  bit slot_busy[READ_SLOTS];
  int lat_min = 1;
  int lat_max = 40;
  int ar_ready_pct = 80;
  int txc_ready_pct = 80;
  int in_valid_pct = 70;
  bit interleave = 1;
  int cur_burst = -1;
  int max_outstanding = 0;
  int most_outstanding = 0;  // over the whole run
  bit check_order = 0;
  int order_q[$];  // request keys in arrival order

  // CYCLE PROCESS
  tdy_tx_line_t cpl_lines[$];
  bit link_is_up = 1;
  bit boot_offer = 0;  // offer a read from reset on, whatever the link state
  bit trace = 0;
  bit ar_was_valid = 0;
  int down_cycles = 0;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // AR accepted
      if (ar_valid && ar_ready) begin
        burst_t b;
        b.slot  = int'(ar.slot);
        b.addr  = ar.addr;
        b.beats = int'(ar.len) + 1;
        b.sent  = 0;
        b.due   = cycle + $urandom_range(lat_min, lat_max);
        b.fail  = 0;
        for (int k = 0; k < b.beats; k++) begin
          if (bad_line((ar.addr >> 6) + 64'(k))) b.fail = 1;
        end
        b.err = 2'($urandom_range(2, 3));
        if (ar.addr[5:0] != 0) fail("AR address not 64-byte aligned");
        if ((ar.addr[11:0] + 64 * b.beats) > 4096) fail("AR crosses 4 KB");
        if (b.beats > (1 << burst_sel))
          fail($sformatf("AR of %0d beats above the burst size", b.beats));
        if (slot_busy[b.slot]) fail($sformatf("slot %0d issued twice", b.slot));
        // a request of this requester covers the burst, with its No Snoop
        begin
          bit found;
          found = 0;
          foreach (outstanding[k]) begin
            if (outstanding[k].reads_axi && outstanding[k].hdr.dw1[31:16] == ar.user
                && ar.cache == (outstanding[k].hdr.dw0.ns ? 4'b0001 : 4'b0011)
                && ar.addr >= outstanding[k].axi_lo
                && ar.addr + 64'(64 * b.beats - 1) <= outstanding[k].axi_hi)
              found = 1;
          end
          if (!found)
            fail($sformatf(
                 "AR at %h user %h cache %h matches no request", ar.addr, ar.user, ar.cache));
        end
        slot_busy[b.slot] = 1;
        bursts.push_back(b);
        if (trace) $display("%0d AR slot %0d addr %h beats %0d", cycle, b.slot, b.addr, b.beats);
        if (bursts.size() > max_outstanding) max_outstanding = bursts.size();
        if (bursts.size() > most_outstanding) most_outstanding = bursts.size();
      end

      // the link state reaches the DUT one cycle after this process may see it
      if (ar_valid && !ar_was_valid && down_cycles > 2) fail("AR offered while the link is down");
      down_cycles  = link_is_up ? 0 : down_cycles + 1;
      ar_was_valid = ar_valid && !ar_ready;

      // completion lines
      if (txc_valid && txc_ready) begin
        cpl_lines.push_back(txc);
        if (txc.eop) check_cpl();
      end

      // error events
      if (err_evt.hdr_valid) events.push_back(err_evt.hdr);
      if (err_evt.unc != 0 && !err_evt.hdr_valid) fail("error event without header");

      // requests
      if (host_rd_valid && host_rd_ready && rd_queue.size() > 0) void'(rd_queue.pop_front());
      if (ur_valid && ur_ready && ur_queue.size() > 0) void'(ur_queue.pop_front());
    end

    // next request
    host_rd_valid <= boot_offer;
    ur_valid <= 1'b0;
    if (rst_n && link_is_up && rd_queue.size() > 0 && $urandom_range(0, 99) < in_valid_pct) begin
      host_rd_valid <= 1'b1;
      host_rd.desc.hdr <= rd_queue[0];
    end
    if (rst_n && link_is_up && ur_queue.size() > 0 && $urandom_range(0, 99) < in_valid_pct) begin
      ur_valid <= 1'b1;
      ur.desc.hdr <= ur_queue[0];
    end
    // hold a request offered but not taken
    if (host_rd_valid && !host_rd_ready) host_rd_valid <= 1'b1;
    if (ur_valid && !ur_ready) ur_valid <= 1'b1;

    ar_ready  <= ($urandom_range(0, 99) < ar_ready_pct);
    txc_ready <= ($urandom_range(0, 99) < txc_ready_pct);

    // R beat
    r_valid   <= 1'b0;
    if (rst_n) begin
      int pick;
      pick = -1;
      if (cur_burst >= 0 && cur_burst < bursts.size() && (!interleave || $urandom_range(0, 3) != 0))
        pick = cur_burst;
      else begin
        int ready_idx[$];
        ready_idx.delete();
        for (int i = 0; i < bursts.size(); i++) if (bursts[i].due <= cycle) ready_idx.push_back(i);
        if (ready_idx.size() > 0)
          pick = ready_idx[interleave?$urandom_range(0, ready_idx.size()-1) : 0];
      end
      if (pick >= 0 && (interleave ? $urandom_range(0, 9) != 0 : 1)) begin
        logic [LINE_W-1:0] data;
        logic [63:0] line;
        line = bursts[pick].addr + 64'(64 * bursts[pick].sent);
        for (int k = 0; k < 64; k++) data[8*k+:8] = mem_byte(line + 64'(k));
        if (trace)
          $display(
              "%0d R slot %0d beat %0d of %0d pick %0d size %0d",
              cycle,
              bursts[pick].slot,
              bursts[pick].sent,
              bursts[pick].beats,
              pick,
              bursts.size()
          );
        r_valid <= 1'b1;
        r.slot  <= 7'(bursts[pick].slot);
        r.data  <= data;
        r.resp  <= bursts[pick].fail ? bursts[pick].err : 2'b00;
        r.last  <= (bursts[pick].sent == bursts[pick].beats - 1);
        bursts[pick].sent++;
        if (bursts[pick].sent == bursts[pick].beats) begin
          slot_busy[bursts[pick].slot] = 0;
          bursts.delete(pick);
          cur_burst = -1;
        end else begin
          cur_burst = pick;
        end
      end
    end
  end

  // COMPLETION CHECK
  task automatic check_cpl();
    tdy_tlp_hdr_t h;
    tdy_cpl_dw1_t d1;
    tdy_cpl_dw2_t d2;
    int key;
    exp_cpl_t c;
    exp_req_t q;
    string who;
    int errs;
    h   = cpl_lines[0].hdr;
    d1  = tdy_cpl_dw1_t'(h.dw1);
    d2  = tdy_cpl_dw2_t'(h.dw2);
    key = key_of(d2.requester_id, {h.dw0.tag9, h.dw0.tag8, d2.tag});
    who = $sformatf("completion rid %h tag %h", d2.requester_id, {h.dw0.tag9, h.dw0.tag8, d2.tag});
    if (!cpl_lines[0].sop) fail({who, ": first line without sop"});
    if (!outstanding.exists(key) || outstanding[key].cpls.size() == 0) begin
      fail({who, ": not expected"});
      cpl_lines.delete();
      return;
    end
    q = outstanding[key];
    if (check_order) begin
      if (order_q.size() == 0 || order_q[0] != key) fail({who, ": out of request order"});
    end
    if (q.cut && link_is_up) fail({who, ": request of a lost link answered on the new link"});
    c = outstanding[key].cpls.pop_front();
    errs = 0;
    if (h.dw0.fmt != (c.with_data ? FMT_3DW_DATA : FMT_3DW)) errs++;
    if (h.dw0.typ != (c.locked ? TYPE_CPL_LOCKED : TYPE_CPL)) errs++;
    if (h.dw0.tc != 0 || h.dw0.ido || h.dw0.th || h.dw0.td || h.dw0.ep || h.dw0.at != 0) errs++;
    if (h.dw0.ro != q.hdr.dw0.ro || h.dw0.ns != q.hdr.dw0.ns) errs++;
    if (c.with_data && int'(h.dw0.length) != c.len_dw) errs++;
    if (!c.with_data && h.dw0.length != 0) errs++;
    if (d1.completer_id != {ROOT_BUS, 5'(PORT), 3'd0}) errs++;
    if (d1.status != c.status || d1.bcm) errs++;
    if (d1.byte_count != 12'(c.byte_count)) errs++;
    if (d2.lower_addr != 7'(c.lower_addr)) errs++;
    if (errs != 0) begin
      fail($sformatf(
           "%s: header %h, expected status %0d len %0d bc %0d la %h",
           who,
           h,
           c.status,
           c.len_dw,
           c.byte_count,
           c.lower_addr
           ));
    end
    // lines and payload
    if (cpl_lines.size() != (c.with_data ? (c.len_dw + 15) / 16 : 1))
      fail($sformatf("%s: %0d lines", who, cpl_lines.size()));
    if (c.zero_data && cpl_lines[0].data[31:0] != 0) fail({who, ": zero-length read data"});
    if (c.bytes > 0) begin
      logic [63:0] dw_start;
      dw_start = {c.first_byte[63:2], 2'b00};
      for (int i = 0; i < c.bytes; i++) begin
        int idx;
        logic [63:0] link;
        byte unsigned got;
        link = c.first_byte + 64'(i);
        idx  = int'(link - dw_start);
        if (idx / 64 < cpl_lines.size()) begin
          got = cpl_lines[idx/64].data[8*(idx%64)+:8];
          if (got != mem_byte(xlat(c.axi_window, link))) begin
            fail($sformatf(
                 "%s: byte at %h is %h, expected %h",
                 who,
                 link,
                 got,
                 mem_byte(
                     xlat(c.axi_window, link)
                 )
                 ));
            break;
          end
        end
      end
      payload_bytes += c.bytes;
    end
    if (c.evt) begin
      int found;
      found = -1;
      foreach (events[i]) if (events[i] == q.hdr && found < 0) found = i;
      if (found < 0) fail({who, ": no error event with the request header"});
      else events.delete(found);
    end
    if (outstanding[key].cpls.size() == 0) begin
      outstanding.delete(key);
      keys_in_use.delete(key);
      if (check_order && order_q.size() != 0 && order_q[0] == key) void'(order_q.pop_front());
    end
    if (errs == 0) passed++;
    cpl_lines.delete();
  endtask

  // PHASES
  task automatic wait_idle(input int limit);
    int n;
    n = 0;
    while ((rd_queue.size() != 0 || ur_queue.size() != 0 || !idle || outstanding.size() != 0
            || bursts.size() != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n == limit) begin
      fail($sformatf(
           "not idle: %0d requests outstanding, %0d bursts, idle %0d",
           outstanding.size(),
           bursts.size(),
           idle
           ));
      foreach (outstanding[k]) begin
        $display("  outstanding %h: %0d completions left, cut %0d", k, outstanding[k].cpls.size(),
                 outstanding[k].cut);
        break;
      end
    end
    if (events.size() != 0) begin
      fail($sformatf("%0d error events without their completion", events.size()));
      events.delete();
    end
  endtask

  task automatic set_modes(input int mps, input int burst);
    mps_sel = mps;
    burst_sel = burst;
    bridge.mps = 3'(mps);
    glb.max_burst = 2'(burst);
  endtask

  task automatic random_phase(input string name, input int count, input int max_dw,
                              input int ur_pct);
    int start_fail;
    start_fail = failed;
    for (int i = 0; i < count; i++) begin
      while (outstanding.size() > 200) @(posedge clk);
      if ($urandom_range(0, 99) < ur_pct) gen_ur();
      else gen_read(max_dw, 0);
      if ($urandom_range(0, 3) == 0) @(posedge clk);
    end
    wait_idle(200000);
    $display("phase %s: %0d failures", name, failed - start_fail);
  endtask

  // Link loss in mid-traffic: completions of requests in flight may stop at
  // any point, and none may come after the link is back.
  task automatic link_loss_phase(input int rounds, input bit by_containment);
    int start_fail;
    start_fail = failed;
    for (int round = 0; round < rounds; round++) begin
      for (int i = 0; i < 60; i++) begin
        if ($urandom_range(0, 99) < 10) gen_ur();
        else gen_read(128, 0);
      end
      repeat ($urandom_range(20, 400)) @(posedge clk);
      link_is_up = 0;
      if (by_containment) contained <= 1'b1;
      else dl_up <= 1'b0;
      foreach (outstanding[k]) outstanding[k].cut = 1;
      rd_queue.delete();
      ur_queue.delete();
      repeat ($urandom_range(2, 300)) @(posedge clk);
      while (bursts.size() != 0) @(posedge clk);
      for (int n = 0; n < 300 && !idle; n++) @(posedge clk);
      if (!idle) begin
        fail("not idle after the link loss drained");
        $display(
            "  in %0d %0d %0d rq %0d ar %0d slots %0d/%0d r %0d err %0d lines %0d/%0d cq %0d pa %0d pb %0d ur %0d d %0d out %0d",
            u_dut.u_req.in_valid_r, u_dut.u_req.win_valid_r, u_dut.u_req.xl_valid_r,
            u_dut.u_req.o_head_valid, u_dut.u_split.ar_valid_r, u_dut.u_split.slot_head_r,
            u_dut.u_slot.scan_ptr_r, u_dut.u_rbeat.r_valid_r, u_dut.u_slot.err_pending_r,
            u_dut.u_split.line_head_r, u_dut.line_tail, u_dut.u_cplgen.cq_count,
            u_dut.u_cplgen.pa_valid_r, u_dut.u_cplgen.pb_valid_r, u_dut.u_cplgen.ur_count,
            u_dut.u_cplgen.d_valid_r, u_dut.u_cplgen.out_count);
      end
      foreach (outstanding[k]) begin
        if (outstanding[k].cut) begin
          keys_in_use.delete(k);
          outstanding.delete(k);
        end
      end
      events.delete();
      link_is_up = 1;
      contained <= 1'b0;
      dl_up <= 1'b1;
      @(posedge clk);
    end
    random_phase("after link loss", 200, 128, 10);
    $display("phase link loss (%s): %0d failures", by_containment ? "containment" : "link down",
             failed - start_fail);
  endtask

  // Five losses in a row (four link downs, then containment) with AXI data
  // that outlasts every retrain. Data of reads from every earlier link comes
  // back while a later link is up, and none of them may be answered.
  task automatic long_latency_loss_phase();
    int start_fail;
    int n;
    bit live_left;
    int split_dead;  // losses that found requests queued before the splitter
    int built_dead;  // and in the request queue of the builder
    start_fail = failed;
    split_dead = 0;
    built_dead = 0;
    set_modes(1, 1);
    lat_min = LOSS_LATENCY;
    lat_max = LOSS_LATENCY + 50;
    for (int loss = 0; loss < 5; loss++) begin
      for (int i = 0; i < LOSS_READS; i++) begin
        if ($urandom_range(0, 99) < 10) gen_ur();
        else gen_read(128, 0);
      end
      repeat (LOSS_UP_CYCLES) @(posedge clk);
      if (bursts.size() == 0) fail($sformatf("loss %0d: no AXI read outstanding", loss));
      link_is_up = 0;
      if (loss == 4) contained <= 1'b1;
      else dl_up <= 1'b0;
      foreach (outstanding[k]) outstanding[k].cut = 1;
      rd_queue.delete();
      ur_queue.delete();
      repeat (3) @(posedge clk);
      if (u_dut.u_req.rq_dead_r != 0) split_dead++;
      if (u_dut.u_cplgen.cq_dead_r != 0) built_dead++;
      repeat (RETRAIN_CYCLES - 3) @(posedge clk);
      if (bursts.size() == 0) fail($sformatf("loss %0d: AXI data back within the retrain", loss));
      link_is_up = 1;
      contained <= 1'b0;
      dl_up <= 1'b1;
      @(posedge clk);
    end

    // reads of the last link, behind the lines of the lost ones
    for (int i = 0; i < 40; i++) begin
      if ($urandom_range(0, 99) < 10) gen_ur();
      else gen_read(128, 0);
    end
    n = 0;
    do begin
      @(posedge clk);
      n++;
      live_left = 0;
      foreach (outstanding[k]) if (!outstanding[k].cut) live_left = 1;
    end while ((live_left || rd_queue.size() != 0 || ur_queue.size() != 0 || bursts.size() != 0
                || !idle) && n < 100000);
    if (n == 100000)
      fail($sformatf("lost-link reads: not idle, %0d bursts, idle %0d", bursts.size(), idle));
    foreach (outstanding[k]) begin
      if (!outstanding[k].cut) fail($sformatf("request %h of the last link not answered", k));
    end
    foreach (outstanding[k]) begin
      keys_in_use.delete(k);
      outstanding.delete(k);
    end
    if (events.size() != 0) begin
      fail($sformatf("%0d error events without their completion", events.size()));
      events.delete();
    end
    if (split_dead == 0 || built_dead == 0)
      fail($sformatf(
           "losses with queued requests: %0d before the splitter, %0d in the builder",
           split_dead,
           built_dead
           ));
    lat_min = 1;
    lat_max = 40;
    random_phase("after lost-link reads", 200, 128, 10);
    $display("phase lost-link reads (%0d and %0d losses with queued requests): %0d failures",
             split_dead, built_dead, failed - start_fail);
  endtask

  // Reads behind a long AXI read latency, of one burst each or split into
  // several: every slot is outstanding at once, and the completions leave in
  // request order.
  task automatic outstanding_phase(input string name, input int len_dw, input int burst);
    int start_fail;
    tdy_tlp_hdr_t h;
    logic [63:0] a;
    start_fail = failed;
    set_modes(1, burst);
    lat_min = OUTSTANDING_LATENCY;
    lat_max = OUTSTANDING_LATENCY;
    ar_ready_pct = 100;
    txc_ready_pct = 100;
    in_valid_pct = 100;
    max_outstanding = 0;
    check_order = 1;
    for (int i = 0; i < OUTSTANDING_TARGET + 72; i++) begin
      a = win_base[0] + 64'($urandom_range(0, (1 << 20) / (4 * len_dw) - 1) * (4 * len_dw));
      h = make_req(TYPE_MEM, 1'b0, a, len_dw, 4'hF, 4'hF);
      model_read(h, a);
      order_q.push_back(key_of(h.dw1[31:16], {h.dw0.tag9, h.dw0.tag8, h.dw1[15:8]}));
      rd_queue.push_back(h);
      n_reads++;
    end
    wait_idle(400000);
    $display("%s: most AXI reads outstanding %0d, target %0d", name, max_outstanding,
             OUTSTANDING_TARGET);
    if (max_outstanding < OUTSTANDING_TARGET)
      fail($sformatf("%s: %0d AXI reads outstanding at most, target %0d", name, max_outstanding,
                     OUTSTANDING_TARGET));
    if (order_q.size() != 0) fail($sformatf("%s: %0d requests not answered", name, order_q.size()));
    check_order = 0;
    order_q.delete();
    lat_min = 1;
    lat_max = 40;
    ar_ready_pct = 80;
    txc_ready_pct = 80;
    in_valid_pct = 70;
    $display("phase %s: %0d failures", name, failed - start_fail);
  endtask

  task automatic throughput_phase();
    longint start_cycle, start_bytes, n;
    real rate;
    int  start_fail;
    start_fail = failed;
    set_modes(1, 3);
    lat_min = THROUGHPUT_LATENCY;
    lat_max = THROUGHPUT_LATENCY;
    interleave = 0;
    ar_ready_pct = 100;
    txc_ready_pct = 100;
    in_valid_pct = 100;
    err_permille = 0;
    for (int i = 0; i < 40; i++) gen_read(128, 1);
    repeat (2000) begin
      while (rd_queue.size() > 8) @(posedge clk);
      gen_read(128, 1);
      if (cycle % 97 == 0) break;
    end
    // measure over a steady window
    start_cycle = cycle;
    start_bytes = payload_bytes;
    n = 0;
    while (n < 20000) begin
      while (rd_queue.size() < 8) gen_read(128, 1);
      @(posedge clk);
      n++;
    end
    rate = real'(payload_bytes - start_bytes) / real'(cycle - start_cycle);
    $display(
        "read throughput (MRRS 512, MPS 256, %0d-cycle latency): %0.1f payload bytes per cycle, target %0.1f",
        THROUGHPUT_LATENCY, rate, READ_TARGET);
    if (rate < READ_TARGET) fail($sformatf("read throughput %0.1f below %0.1f", rate, READ_TARGET));
    wait_idle(200000);
    lat_min = 1;
    lat_max = 40;
    interleave = 1;
    ar_ready_pct = 80;
    txc_ready_pct = 80;
    in_valid_pct = 70;
    $display("phase throughput: %0d failures", failed - start_fail);
  endtask

  // Completions at line rate: the reads and their R data are all in before
  // i_txc opens, and from then on the builder must spend one cycle on each
  // completion line, or on each buffer line it reads when a completion
  // touches more buffer lines than it has lines of its own. Both counts come
  // from the completion model.
  task automatic line_rate_phase(input int mps, input int burst, input int count, input int ur_pct);
    longint first_cycle, last_cycle;
    int lines, steps, seen, urs, start_fail;
    start_fail = failed;
    urs = 0;
    set_modes(mps, burst);
    lat_min = 1;
    lat_max = 20;
    interleave = 0;
    ar_ready_pct = 100;
    txc_ready_pct = 0;
    in_valid_pct = 100;
    err_permille = 0;
    for (int i = 0; i < count; i++) begin
      // the UR queue holds four, and nothing leaves before i_txc opens
      if (urs < 3 && $urandom_range(0, 99) < ur_pct) begin
        gen_ur();
        urs++;
      end else begin
        gen_read(128, 0);
      end
    end
    while (rd_queue.size() != 0 || ur_queue.size() != 0 || bursts.size() != 0) @(posedge clk);
    repeat (50) @(posedge clk);
    lines = 0;
    steps = 0;
    foreach (outstanding[k]) begin
      foreach (outstanding[k].cpls[c]) begin
        exp_cpl_t e;
        int own, touched;
        e = outstanding[k].cpls[c];
        own = e.with_data ? (e.len_dw + 15) / 16 : 1;
        touched = (e.with_data && !e.zero_data)
            ? int'(((e.first_byte + 64'(e.bytes) - 1) >> 6) - (e.first_byte >> 6)) + 1 : 0;
        lines += own;
        steps += (touched > own) ? touched : own;
      end
    end
    seen = 0;
    first_cycle = 0;
    last_cycle = 0;
    txc_ready_pct = 100;
    while (outstanding.size() != 0 && seen < 4 * lines + 100) begin
      @(negedge clk);
      if (txc_valid && txc_ready) begin
        if (seen == 0) first_cycle = cycle;
        last_cycle = cycle;
        seen++;
      end
    end
    $display("completions at line rate (MPS %0d, burst %0d): %0d lines in %0d cycles, bound %0d",
             128 << mps, 64 << burst, lines, last_cycle - first_cycle + 1, steps);
    if (seen != lines) fail($sformatf("%0d completion lines seen, %0d expected", seen, lines));
    if (last_cycle - first_cycle + 1 > longint'(steps))
      fail($sformatf("%0d completion lines took %0d cycles, above %0d", lines,
                     last_cycle - first_cycle + 1, steps));
    wait_idle(200000);
    lat_min = 1;
    lat_max = 40;
    interleave = 1;
    ar_ready_pct = 80;
    txc_ready_pct = 80;
    in_valid_pct = 70;
    $display("phase line rate: %0d failures", failed - start_fail);
  endtask

  task automatic directed_phase();
    tdy_tlp_hdr_t h;
    int start_fail;
    start_fail = failed;
    // 512-byte read at 0x1010 with MPS 256: 240, 256 and 16 bytes
    set_modes(1, 3);
    h = make_req(TYPE_MEM, 1'b0, win_base[3] + 64'h1010, 128, 4'hF, 4'hF);
    model_read(h, win_base[3] + 64'h1010);
    if (outstanding[key_of(
            h.dw1[31:16], {h.dw0.tag9, h.dw0.tag8, h.dw1[15:8]}
        )].cpls.size() != 3 || outstanding[key_of(
            h.dw1[31:16], {h.dw0.tag9, h.dw0.tag8, h.dw1[15:8]}
        )].cpls[1].byte_count != 272)
      fail("model disagrees with the specification example");
    rd_queue.push_back(h);
    // 4 KB read with 64-byte bursts and MPS 128
    wait_idle(20000);
    set_modes(0, 0);
    h = make_req(TYPE_MEM, 1'b0, win_base[0] + 64'h3000, 0, 4'hF, 4'hF);
    model_read(h, win_base[0] + 64'h3000);
    rd_queue.push_back(h);
    wait_idle(20000);
    $display("phase directed: %0d failures", failed - start_fail);
  endtask

  initial begin
    dl_up = 1'b0;
    contained = 1'b0;
    glb = '0;
    bridge = '0;
    host_rd = '0;
    host_rd.sop = 1'b1;
    host_rd.eop = 1'b1;
    host_rd.desc.route = ROUTE_HOST_READ;
    host_rd.desc.fc_type = FC_NP;
    ur = '0;
    ur.sop = 1'b1;
    ur.eop = 1'b1;
    ur.desc.route = ROUTE_UR;
    ur.desc.fc_type = FC_NP;
    host_rd_valid = 1'b0;
    ur_valid = 1'b0;
    ar_ready = 1'b0;
    r_valid = 1'b0;
    r = '0;
    txc_ready = 1'b0;
    glb.root_bus = ROOT_BUS;
    win_base[0] = 64'h0000_0000_8000_0000;
    win_size[0] = 20;
    win_size[1] = 16;
    win_base[2] = 64'h0000_0080_0000_0000;
    win_size[2] = 36;
    win_base[3] = 64'h0000_0000_0010_0000;
    win_size[3] = 20;
    win_base[1] = 64'h0000_0000_8008_0000;  // inside window 0, which wins
    for (int w = 0; w < 4; w++) begin
      win_xlat[w] = {32'($urandom), 20'($urandom), 12'd0};
      glb.in_win[w].enable = 1'b1;
      glb.in_win[w].base = win_base[w];
      glb.in_win[w].size_log2 = 6'(win_size[w]);
      glb.in_win[w].translation = win_xlat[w];
    end
    win_xlat[2][35:12] = 24'hFFFFFF;  // carry into the upper bits
    glb.in_win[2].translation = win_xlat[2];
    set_modes(1, 3);

    // The link is down from reset on, so a read offered from the first cycle
    // is dropped at once and the path stays idle.
    link_is_up = 0;
    host_rd.desc.hdr = make_req(TYPE_MEM, 1'b0, win_base[3] + 64'h40, 16, 4'hF, 4'hF);
    boot_offer = 1;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (8) begin
      #1;
      if (!host_rd_ready) fail("read not taken while the link is down after reset");
      else if (!idle || ar_valid) fail("read kept while the link is down after reset");
      else passed++;
      @(posedge clk);
    end
    boot_offer = 0;
    link_is_up = 1;
    dl_up = 1'b1;
    repeat (5) @(posedge clk);

    directed_phase();
    for (int m = 0; m < 3; m++) begin
      for (int b = 0; b < 4; b++) begin
        set_modes(m, b);
        random_phase($sformatf("mps %0d burst %0d", 128 << m, 64 << b), 150, 128, 15);
      end
    end
    set_modes(2, 1);
    random_phase("4 KB reads", 60, 1024, 0);
    err_permille = 20;
    err_seed = 1;
    set_modes(1, 0);
    random_phase("R errors, 64-byte bursts", 300, 128, 5);
    set_modes(2, 3);
    err_seed = 2;
    random_phase("R errors, 512-byte bursts", 300, 256, 5);
    err_permille = 0;
    link_loss_phase(4, 0);
    link_loss_phase(3, 1);
    long_latency_loss_phase();
    outstanding_phase("64-byte reads outstanding", 16, 3);
    outstanding_phase("512-byte reads outstanding", 128, 3);
    outstanding_phase("512-byte reads in 64-byte bursts outstanding", 128, 0);
    throughput_phase();
    line_rate_phase(1, 3, 60, 10);
    line_rate_phase(0, 0, 60, 10);
    line_rate_phase(2, 2, 60, 0);

    $display("reads %0d, refused requests %0d, most bursts outstanding %0d", n_reads, n_urs,
             most_outstanding);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_inb_rd failed");
    $finish;
  end

endmodule
