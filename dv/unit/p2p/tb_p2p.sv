// Self-checking testbench of tdy_p2p against a TLP, ordering and target-queue model.
module tb_p2p;
  import tdy_pkg::*;

  localparam int N = 4;
  localparam int P = 0;
  localparam int NP = 1;
  localparam int C = 2;
  localparam logic [7:0] ROOT_BUS = 8'h00;
  localparam int NP_QUEUE = 8;  // entries of a target's NP queue

  // Lifecycle of a TLP in the model
  localparam int ST_WAIT = 0;  // not yet taken by the DUT
  localparam int ST_INSIDE = 1;
  localparam int ST_DELIVERED = 2;  // P and CPL handed whole, NP handed to the NP queue
  localparam int ST_SENT = 3;  // NP left the target queue for the link
  localparam int ST_OWED = 4;  // NP reported on i_np_drop
  localparam int ST_ANSWERED = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  tb_watchdog #(.LIMIT(4_000_000)) u_watchdog (.clk(clk));

  // DUT
  logic            [           7:0] root_bus = ROOT_BUS;
  tdy_bridge_cfg_t [         N-1:0] bridge;
  logic            [         N-1:0] port_up = '1;
  logic            [         N-1:0] contained = '0;
  logic            [         N-1:0] cpl_ca = '0;
  logic            [2:0][   N-1:0] in_valid = '0;
  tdy_rx_line_t    [2:0][   N-1:0] in_line = '0;
  logic            [2:0][   N-1:0] in_ready;
  logic            [2:0][   N-1:0] out_valid;
  tdy_tx_line_t    [2:0][   N-1:0] out_line;
  logic            [2:0][   N-1:0] out_ready = '0;
  logic            [         N-1:0] drop_valid = '0;
  tdy_tlp_hdr_t    [         N-1:0] drop_hdr = '0;
  logic            [         N-1:0] busy;
  logic            [         N-1:0] link_busy = '0;
  logic            [N-1:0][   N-1:0] cpl_taken;
  tdy_tlp_hdr_t    [         N-1:0] cpl_taken_hdr;
  logic            [         N-1:0] cpl_held;

  tdy_p2p #(
      .NUM_PORTS(N)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_root_bus      (root_bus),
      .i_bridge        (bridge),
      .i_port_up       (port_up),
      .i_contained     (contained),
      .i_cpl_ca        (cpl_ca),
      .i_peer_p_valid  (in_valid[P]),
      .i_peer_p        (in_line[P]),
      .o_peer_p_ready  (in_ready[P]),
      .i_peer_np_valid (in_valid[NP]),
      .i_peer_np       (in_line[NP]),
      .o_peer_np_ready (in_ready[NP]),
      .i_peer_cpl_valid(in_valid[C]),
      .i_peer_cpl      (in_line[C]),
      .o_peer_cpl_ready(in_ready[C]),
      .o_txp_valid     (out_valid[P]),
      .o_txp           (out_line[P]),
      .i_txp_ready     (out_ready[P]),
      .o_txn_valid     (out_valid[NP]),
      .o_txn           (out_line[NP]),
      .i_txn_ready     (out_ready[NP]),
      .o_txc_valid     (out_valid[C]),
      .o_txc           (out_line[C]),
      .i_txc_ready     (out_ready[C]),
      .i_np_drop_valid (drop_valid),
      .i_np_drop       (drop_hdr),
      .i_link_busy     (link_busy),
      .o_busy          (busy),
      .o_cpl_taken     (cpl_taken),
      .o_cpl_taken_hdr (cpl_taken_hdr),
      .o_cpl_held      (cpl_held)
  );

  // Port p holds buses 10h * (p + 1) to 10h * (p + 1) + 0Fh
  always_comb begin
    for (int p = 0; p < N; p++) begin
      bridge[p]         = '0;
      bridge[p].sec_bus = 8'(16 * (p + 1));
      bridge[p].sub_bus = 8'(16 * (p + 1) + 15);
    end
  end

  // MODEL
  class tlp_c;
    int           cls;
    int           src;
    int           tgt;
    int unsigned  key;
    tdy_tlp_hdr_t hdr;
    bit           poisoned;
    int unsigned  data[$];  // payload, then the digest when TD is set
    int           state;
    longint       down_tgt;  // down cycles of the target when taken
    longint       down_src;  // down cycles of the source when taken
    longint       down_req;  // down cycles of the requester's port when taken
    int           req_port;  // port holding the requester bus, -1 for none
    int unsigned  pidx;  // posted writes of the source taken before this one
    int unsigned  snap;  // for NP and CPL, posted writes of the source taken before
    longint       taken_cycle;
  endclass

  int unsigned errors = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint cycle = 0;

  tlp_c table_of[3][int unsigned];  // by key
  int unsigned order_q[3][N][N][$];  // keys in the order the DUT took them
  tlp_c send_q[3][N][$];
  tlp_c p_by_idx[N][int unsigned];
  int unsigned p_taken[N];
  int unsigned p_low[N];  // posted writes below this index are all handed
  longint down_cnt[N];

  // Target NP queue model
  // Queued reads are granted after a delay; granted reads leave for the link
  // three cycles later, and a link-down or containment flush reports both.
  // Granted reads also stand for those the link layer holds unacknowledged,
  // sixteen at most together.
  tlp_c tq[N][$];
  longint tq_grant[N][$];
  tlp_c granted_q[N][$];
  longint granted_at[N][$];
  bit sent_hold = 1'b0;
  int granted_max = 3;
  tlp_c report_q[N][$];
  int grant_min = 1;
  int grant_max = 20;
  bit grant_hold = 1'b0;

  // Stimulus controls
  int valid_pct = 100;
  int ready_pct[3][N];
  int unsigned serial[3];

  // Statistics
  int unsigned p_passed_read = 0;  // posted writes handed before an earlier waiting read
  int unsigned ro_passed = 0;  // RO completions handed before an earlier posted write
  int unsigned answers = 0;
  int unsigned cut_seen = 0;
  int unsigned refused_answers = 0;
  int unsigned reported_answers = 0;
  int unsigned delivered[3][N];

  // Completions taken whole by the requester's port, expected on o_cpl_taken
  // one cycle later
  logic [N-1:0][N-1:0] taken_expect = '0;
  tdy_tlp_hdr_t taken_hdr_expect[N];
  bit taken_split[N];  // the completion expected at the port leaves bytes owed
  int unsigned taken_seen = 0;
  int unsigned splits_seen = 0;  // of taken_seen, splits that leave bytes owed
  int unsigned taken_together = 0;  // cycles with completions of one source at two ports

  function automatic void error(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic bit live(input int p);
    return port_up[p] && !contained[p];
  endfunction

  // HEADER AND LINE BUILD
  function automatic tlp_c make_tlp(input int cls, input int src, input int tgt, input bit hdr4,
                                    input bit td, input int len_dw);
    tlp_c t = new();
    int unsigned s;
    t.cls = cls;
    t.src = src;
    t.tgt = tgt;
    t.state = ST_WAIT;
    t.hdr = '0;
    t.req_port = src;
    s = serial[cls];
    t.hdr.dw0.td = td;
    t.hdr.dw0.tc = 3'($urandom_range(7));
    t.hdr.dw0.ns = 1'($urandom);
    if (cls == P) begin
      serial[cls] = (s + 1) % 65536;
      t.key = s;
      t.hdr.dw0.fmt = hdr4 ? FMT_4DW_DATA : FMT_3DW_DATA;
      t.hdr.dw0.typ = TYPE_MEM;
      t.hdr.dw0.ro = 1'($urandom);
      t.hdr.dw0.length = LEN_W'(len_dw);
      t.hdr.dw1 = {8'(16 * (src + 1) + $urandom_range(15)), 8'($urandom), 8'($urandom),
                   (len_dw == 1) ? 4'h0 : 4'hF, 4'hF};
      if (hdr4) begin
        t.hdr.dw2 = $urandom | 32'h1;
        t.hdr.dw3 = {16'(s), 14'($urandom), 2'b00};
      end else begin
        t.hdr.dw2 = {16'(s), 14'($urandom), 2'b00};
      end
      for (int i = 0; i < len_dw; i++) t.data.push_back($urandom);
    end else if (cls == NP) begin
      serial[cls] = (s + 1) % 65536;
      t.key = s;
      t.hdr.dw0.fmt = hdr4 ? FMT_4DW : FMT_3DW;
      t.hdr.dw0.typ = TYPE_MEM;
      t.hdr.dw0.tag9 = 1'($urandom);
      t.hdr.dw0.tag8 = 1'($urandom);
      t.hdr.dw0.ro = 1'($urandom);
      t.hdr.dw0.ido = 1'($urandom);
      t.hdr.dw0.length = LEN_W'(len_dw);
      t.hdr.dw1 = {8'(16 * (src + 1) + $urandom_range(15)), s[15:8], s[7:0], 4'h0, 4'hF};
      if (len_dw != 1) t.hdr.dw1[7:4] = 4'($urandom_range(15, 1));
      t.hdr.dw1[3:0] = 4'($urandom_range(15, (len_dw == 1) ? 0 : 1));
      if (hdr4) begin
        t.hdr.dw2 = $urandom | 32'h1;
        t.hdr.dw3 = {$urandom_range(32'hFFFFF), 12'h000};
        t.hdr.dw3[11:2] = 10'(read_offset(len_dw));
      end else begin
        t.hdr.dw2 = {$urandom_range(32'hFFFFF), 12'h000};
        t.hdr.dw2[11:2] = 10'(read_offset(len_dw));
      end
    end else begin
      serial[cls] = (s + 1 > 65535) ? 256 : s + 1;
      t.key = s;
      t.hdr.dw0.fmt = (len_dw == 0) ? FMT_3DW : FMT_3DW_DATA;
      t.hdr.dw0.typ = TYPE_CPL;
      t.hdr.dw0.ro = 1'($urandom);
      t.hdr.dw0.length = LEN_W'(len_dw);
      t.hdr.dw1 = {16'(s), 3'(CPL_SC), 1'b0, 12'($urandom)};
      t.hdr.dw2 = {8'(16 * (tgt + 1) + $urandom_range(15)), 8'($urandom), 8'($urandom), 1'b0,
                   7'($urandom)};
      t.poisoned = ($urandom_range(9) == 0);
      for (int i = 0; i < len_dw; i++) t.data.push_back($urandom);
    end
    if (td) t.data.push_back($urandom);
    return t;
  endfunction

  // DW offset of a read inside its 4 KB page, so the read stays inside it
  function automatic int read_offset(input int len_dw);
    int len = (len_dw == 0) ? 1024 : len_dw;
    return $urandom_range(1024 - len);
  endfunction

  function automatic logic [31:0] swap(input logic [31:0] dw);
    return {dw[7:0], dw[15:8], dw[23:16], dw[31:24]};
  endfunction

  typedef logic [LINE_W-1:0] line_q_t[$];

  // Receive-buffer lines: token, header, payload, digest, LCRC, then filler
  function automatic line_q_t rx_lines(input tlp_c t);
    line_q_t lines;
    int unsigned words[$];
    int count;
    logic [LINE_W-1:0] line;
    words.push_back($urandom);
    words.push_back(swap(t.hdr.dw0));
    words.push_back(swap(t.hdr.dw1));
    words.push_back(swap(t.hdr.dw2));
    if (t.hdr.dw0.fmt[0]) words.push_back(swap(t.hdr.dw3));
    foreach (t.data[i]) words.push_back(t.data[i]);
    words.push_back($urandom);
    count = (words.size() + 15) / 16;
    for (int l = 0; l < count; l++) begin
      for (int d = 0; d < 16; d++) begin
        line[d*32+:32] = (l * 16 + d < words.size()) ? words[l*16+d] : $urandom;
      end
      lines.push_back(line);
    end
    return lines;
  endfunction

  function automatic tdy_tlp_hdr_t expected_hdr(input tlp_c t);
    tdy_tlp_hdr_t h = t.hdr;
    h.dw0.ep = h.dw0.ep || t.poisoned;
    return h;
  endfunction

  // Completion for a refused or reported read, from the base specification
  // rules for the first completion of a memory read
  function automatic tdy_tlp_hdr_t answer_hdr(input tlp_c t);
    tdy_tlp_hdr_t h = '0;
    longint addr;
    int len;
    int first_be;
    int last_be;
    int start_skip;
    int end_skip;
    longint first_byte;
    longint end_byte;
    bit ca;
    addr = t.hdr.dw0.fmt[0] ? {t.hdr.dw3[31:2], 2'b00} : {t.hdr.dw2[31:2], 2'b00};
    len = (t.hdr.dw0.length == 0) ? 1024 : int'(t.hdr.dw0.length);
    first_be = int'(t.hdr.dw1[3:0]);
    last_be = (len == 1) ? first_be : int'(t.hdr.dw1[7:4]);
    if (len == 1 && first_be == 0) begin
      first_byte = addr;
      end_byte = addr + 1;
    end else begin
      start_skip = 0;
      while (!first_be[start_skip]) start_skip++;
      end_skip = 0;
      while (!last_be[3-end_skip]) end_skip++;
      first_byte = addr + start_skip;
      end_byte = addr + 4 * len - end_skip;
    end
    ca = contained[t.tgt] && cpl_ca[t.tgt];
    h.dw0.fmt = FMT_3DW;
    h.dw0.typ = TYPE_CPL;
    h.dw0.tc = t.hdr.dw0.tc;
    h.dw0.tag9 = t.hdr.dw0.tag9;
    h.dw0.tag8 = t.hdr.dw0.tag8;
    h.dw0.ro = t.hdr.dw0.ro;
    h.dw0.ns = t.hdr.dw0.ns;
    h.dw1 = {ROOT_BUS, 5'(t.tgt), 3'd0, ca ? 3'(CPL_CA) : 3'(CPL_UR), 1'b0,
             12'(end_byte - first_byte)};
    h.dw2 = {t.hdr.dw1[31:8], 1'b0, 7'(first_byte)};
    return h;
  endfunction

  function automatic int unsigned key_of(input int cls, input tdy_tlp_hdr_t h);
    if (cls == P) return h.dw0.fmt[0] ? 32'(h.dw3[31:16]) : 32'(h.dw2[31:16]);
    if (cls == NP) return 32'(h.dw1[23:8]);
    return 32'(h.dw1[31:16]);
  endfunction

  // A successful completion with data is a split when its Byte Count is more
  // than it carries. Only the split statistics use this.
  function automatic bit is_split(input tdy_tlp_hdr_t h);
    int bytes = (h.dw1[11:0] == 0) ? 4096 : int'(h.dw1[11:0]);
    int len = (h.dw0.length == 0) ? 1024 : int'(h.dw0.length);
    if (h.dw1[15:13] != 3'(CPL_SC) || !h.dw0.fmt[1]) return 1'b0;
    return bytes > 4 * len - int'(h.dw2[1:0]);
  endfunction

  // A TLP may be lost with its target, and with its source, whose later lines
  // never come
  function automatic bit may_drop(input tlp_c t);
    return down_cnt[t.tgt] != t.down_tgt || down_cnt[t.src] != t.down_src;
  endfunction

  // DRIVERS
  logic [LINE_W-1:0] cur_lines[3][N][$];
  tlp_c cur_tlp[3][N];
  int cur_line[3][N];
  bit took[3][N];

  // OUTPUT ASSEMBLY
  int unsigned asm_data[3][N][$];
  tdy_tlp_hdr_t asm_hdr[3][N];
  int asm_lines[3][N];
  bit asm_open[3][N];

  function automatic void take_input(input int cls, input int s);
    tlp_c t = cur_tlp[cls][s];
    took[cls][s] = 1'b1;
    if (cur_line[cls][s] == 0) begin
      t.state = ST_INSIDE;
      t.down_tgt = down_cnt[t.tgt];
      t.down_src = down_cnt[t.src];
      t.down_req = (t.req_port >= 0) ? down_cnt[t.req_port] : 0;
      t.taken_cycle = cycle;
      if (table_of[cls].exists(t.key)) error($sformatf("key %0h reused in class %0d", t.key, cls));
      table_of[cls][t.key] = t;
      order_q[cls][s][t.tgt].push_back(t.key);
      if (cls == P) begin
        t.pidx = p_taken[s];
        p_by_idx[s][t.pidx] = t;
      end else begin
        t.snap = p_taken[s];
      end
    end
    cur_line[cls][s]++;
  endfunction

  // Posted writes of the source taken done_before snap and not handed yet
  function automatic int unsigned posted_ahead(input int s, input int unsigned snap);
    int unsigned ahead = 0;
    for (int unsigned i = p_low[s]; i < snap; i++) begin
      if (p_by_idx[s].exists(i) && p_by_idx[s][i].state == ST_INSIDE && !may_drop(p_by_idx[s][i]))
        ahead++;
    end
    return ahead;
  endfunction

  // The TLP must be the oldest of its source and target still expected
  function automatic bit pop_in_order(input int cls, input tlp_c t);
    while (order_q[cls][t.src][t.tgt].size() != 0) begin
      int unsigned k = order_q[cls][t.src][t.tgt].pop_front();
      if (k == t.key) return 1'b1;
      if (!table_of[cls].exists(k)) continue;
      // a refused read may have its answer already
      if (table_of[cls][k].state == ST_ANSWERED) continue;
      if (table_of[cls][k].state != ST_INSIDE || !may_drop(table_of[cls][k])) begin
        error($sformatf("class %0d key %0h from %0d to %0d handed before key %0h (state %0d)", cls,
                        t.key, t.src, t.tgt, k, table_of[cls][k].state));
      end
    end
    error($sformatf("class %0d key %0h not in the order list", cls, t.key));
    return 1'b0;
  endfunction

  function automatic void check_tlp(input int cls, input int tgt, input tlp_c t);
    int words;
    int lines;
    if (t.tgt != tgt) error($sformatf("class %0d key %0h at port %0d, sent to %0d", cls, t.key, tgt, t.tgt));
    if (t.state != ST_INSIDE) error($sformatf("class %0d key %0h handed twice", cls, t.key));
    if (asm_hdr[cls][tgt] != expected_hdr(t)) begin
      error($sformatf("class %0d key %0h header %h, expected %h", cls, t.key, asm_hdr[cls][tgt],
                      expected_hdr(t)));
    end
    words = t.data.size();
    lines = (words == 0) ? 1 : (words + 15) / 16;
    if (asm_lines[cls][tgt] != lines) begin
      error($sformatf("class %0d key %0h %0d lines, expected %0d", cls, t.key, asm_lines[cls][tgt], lines));
    end else begin
      for (int i = 0; i < lines * 16; i++) begin
        logic [31:0] want = (i < words) ? t.data[i] : 32'd0;
        if (asm_data[cls][tgt][i] != want) begin
          error($sformatf("class %0d key %0h DW %0d %h, expected %h", cls, t.key, i,
                          asm_data[cls][tgt][i], want));
          break;
        end
      end
    end
    void'(pop_in_order(cls, t));
  endfunction

  function automatic void tlp_done(input int cls, input int tgt);
    tdy_tlp_hdr_t h = asm_hdr[cls][tgt];
    int unsigned k;
    tlp_c t;
    // Synthesized completion
    if (cls == C && h.dw1[31:24] == ROOT_BUS) begin
      k = 32'(h.dw2[23:8]);  // requester device, function and tag
      if (!table_of[NP].exists(k)) begin
        error($sformatf("completion %h answers no read", h));
        return;
      end
      t = table_of[NP][k];
      if (t.state == ST_INSIDE) begin
        if (!may_drop(t)) error($sformatf("read %0h answered while its target stayed up", k));
        refused_answers++;
      end else if (t.state == ST_OWED) begin
        reported_answers++;
      end else begin
        error($sformatf("read %0h answered in state %0d", k, t.state));
      end
      if (t.req_port != tgt) error($sformatf("read %0h answered at port %0d, requester behind %0d", k, tgt, t.req_port));
      if (h != answer_hdr(t)) error($sformatf("read %0h answer %h, expected %h", k, h, answer_hdr(t)));
      if (asm_lines[cls][tgt] != 1 || asm_data[cls][tgt][0] != 0) error("answer carries data");
      t.state = ST_ANSWERED;
      answers++;
      return;
    end
    k = key_of(cls, h);
    if (!table_of[cls].exists(k)) begin
      error($sformatf("class %0d at port %0d: unknown TLP %h", cls, tgt, h));
      return;
    end
    t = table_of[cls][k];
    check_tlp(cls, tgt, t);
    if (cls == C) begin
      taken_expect[t.src][tgt] = 1'b1;
      taken_hdr_expect[tgt] = expected_hdr(t);
      taken_split[tgt] = is_split(t.hdr);
    end
    // Posted-write rule
    if (cls == NP || (cls == C && !t.hdr.dw0.ro)) begin
      if (posted_ahead(t.src, t.snap) != 0) begin
        error($sformatf("class %0d key %0h handed with %0d earlier posted writes inside", cls, k,
                        posted_ahead(t.src, t.snap)));
      end
    end
    if (cls == C && t.hdr.dw0.ro && posted_ahead(t.src, t.snap) != 0) ro_passed++;
    // a read of the same source taken done_before this write and still waiting
    if (cls == P) begin
      bit passing = 1'b0;
      for (int u = 0; u < N; u++) begin
        if (order_q[NP][t.src][u].size() != 0) begin
          int unsigned rk = order_q[NP][t.src][u][0];
          if (table_of[NP].exists(rk) && table_of[NP][rk].state == ST_INSIDE
              && table_of[NP][rk].snap <= t.pidx) begin
            passing = 1'b1;
          end
        end
      end
      if (passing) p_passed_read++;
    end
    t.state = ST_DELIVERED;
    delivered[cls][t.src]++;
    if (cls == P) begin
      while (p_by_idx[t.src].exists(p_low[t.src]) && p_by_idx[t.src][p_low[t.src]].state != ST_INSIDE)
        p_low[t.src]++;
    end
    if (cls == NP) begin
      tq[tgt].push_back(t);
      tq_grant[tgt].push_back(cycle + $urandom_range(grant_max, grant_min));
    end
  endfunction

  function automatic void watch_output(input int cls, input int tgt);
    tdy_tx_line_t l = out_line[cls][tgt];
    if (!live(tgt)) begin
      if (out_valid[cls][tgt]) error($sformatf("class %0d valid at port %0d while down", cls, tgt));
      asm_open[cls][tgt] = 1'b0;
      return;
    end
    if (!(out_valid[cls][tgt] && out_ready[cls][tgt])) return;
    // answers are the root port's own completions, everything else is forwarded
    if (l.peer != !(cls == C && l.hdr.dw1[31:24] == ROOT_BUS)) error("peer flag wrong");
    if (l.cut) begin
      tlp_c t;
      if (!asm_open[cls][tgt] || l.sop || !l.eop) error("cut line outside a TLP");
      asm_open[cls][tgt] = 1'b0;
      if (table_of[cls].exists(key_of(cls, asm_hdr[cls][tgt]))) begin
        t = table_of[cls][key_of(cls, asm_hdr[cls][tgt])];
        if (down_cnt[t.src] == t.down_src) error($sformatf("class %0d key %0h cut while its source stayed up", cls, t.key));
        cut_seen++;
      end else begin
        error("cut line of an unknown TLP");
      end
      return;
    end
    if (l.sop) begin
      if (asm_open[cls][tgt]) error($sformatf("class %0d port %0d: first line inside a TLP", cls, tgt));
      asm_open[cls][tgt] = 1'b1;
      asm_hdr[cls][tgt] = l.hdr;
      asm_data[cls][tgt].delete();
      asm_lines[cls][tgt] = 0;
    end else if (!asm_open[cls][tgt]) begin
      error($sformatf("class %0d port %0d: line outside a TLP", cls, tgt));
      return;
    end
    for (int d = 0; d < 16; d++) asm_data[cls][tgt].push_back(l.data[d*32+:32]);
    asm_lines[cls][tgt]++;
    if (l.eop) begin
      asm_open[cls][tgt] = 1'b0;
      tlp_done(cls, tgt);
    end
  endfunction

  // SAMPLING
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // nothing is taken in reset
      taken_expect = '0;
    end else begin
      // completions taken in the last cycle
      for (int s = 0; s < N; s++) begin
        if (cpl_taken[s] != taken_expect[s]) begin
          error($sformatf("source %0d completions taken at ports %b, expected %b", s, cpl_taken[s],
                          taken_expect[s]));
        end
        if ($countones(cpl_taken[s] & taken_expect[s]) > 1) taken_together++;
      end
      for (int r = 0; r < N; r++) begin
        bit seen;
        seen = 1'b0;
        for (int s = 0; s < N; s++) seen |= taken_expect[s][r] && cpl_taken[s][r];
        if (seen) begin
          if (cpl_taken_hdr[r] != taken_hdr_expect[r]) begin
            error($sformatf("completion taken at port %0d header %h, expected %h", r, cpl_taken_hdr[r],
                            taken_hdr_expect[r]));
          end else begin
            taken_seen++;
            if (taken_split[r]) splits_seen++;
          end
        end
      end
      taken_expect = '0;
      for (int t = 0; t < N; t++) begin
        // reports of the target NP queue
        if (drop_valid[t] && report_q[t].size() != 0) begin
          automatic tlp_c r = report_q[t].pop_front();
          r.state = ST_OWED;
        end
      end
      // reads and completions first, so a write handed in the same cycle counts as later
      for (int t = 0; t < N; t++) watch_output(NP, t);
      for (int t = 0; t < N; t++) watch_output(C, t);
      for (int t = 0; t < N; t++) watch_output(P, t);
      for (int cls = 0; cls < 3; cls++) begin
        for (int s = 0; s < N; s++) begin
          if (in_valid[cls][s] && in_ready[cls][s]) take_input(cls, s);
        end
      end
      for (int s = 0; s < N; s++) begin
        if (in_valid[P][s] && in_ready[P][s] && cur_line[P][s] == 1) p_taken[s]++;
      end
      for (int t = 0; t < N; t++) begin
        if (!live(t)) down_cnt[t]++;
        while (granted_q[t].size() != 0 && !sent_hold && granted_at[t][0] + 3 <= cycle) begin
          automatic tlp_c g = granted_q[t].pop_front();
          void'(granted_at[t].pop_front());
          g.state = ST_SENT;
        end
        while (tq[t].size() != 0 && !grant_hold && granted_q[t].size() < granted_max
               && tq_grant[t][0] <= cycle) begin
          granted_q[t].push_back(tq[t].pop_front());
          void'(tq_grant[t].pop_front());
          granted_at[t].push_back(cycle);
        end
      end
    end
  end

  // DRIVING
  bit flush_req[N];
  logic [N-1:0] up_nxt = '1;
  logic [N-1:0] contained_nxt = '0;

  always @(negedge clk) begin
    begin
      for (int cls = 0; cls < 3; cls++) begin
        for (int s = 0; s < N; s++) begin
          if (cur_tlp[cls][s] != null && cur_line[cls][s] >= cur_lines[cls][s].size()) begin
            cur_tlp[cls][s] = null;
          end
          // The receive ordering of a lost port cuts the TLP it is sending
          if (cur_tlp[cls][s] != null && cur_line[cls][s] != 0
              && !(live(s) && up_nxt[s] && !contained_nxt[s])) begin
            cur_tlp[cls][s] = null;
          end
          if (cur_tlp[cls][s] == null && send_q[cls][s].size() != 0) begin
            cur_tlp[cls][s] = send_q[cls][s].pop_front();
            cur_lines[cls][s] = rx_lines(cur_tlp[cls][s]);
            cur_line[cls][s] = 0;
          end
          // a line once offered stays until taken
          if (cur_tlp[cls][s] != null
              && ((in_valid[cls][s] && !took[cls][s]) || $urandom_range(99) < valid_pct)) begin
            automatic tlp_c t = cur_tlp[cls][s];
            automatic int l = cur_line[cls][s];
            in_valid[cls][s] <= 1'b1;
            in_line[cls][s].sop <= (l == 0);
            in_line[cls][s].eop <= (l == cur_lines[cls][s].size() - 1);
            in_line[cls][s].data <= cur_lines[cls][s][l];
            in_line[cls][s].desc.hdr <= t.hdr;
            in_line[cls][s].desc.route <= tdy_route_e'(4'(ROUTE_PEER0) + 4'(t.tgt));
            in_line[cls][s].desc.poisoned <= t.poisoned;
            in_line[cls][s].desc.lines <= 8'(cur_lines[cls][s].size());
            in_line[cls][s].desc.fc_type <= (cls == P) ? FC_P : (cls == NP) ? FC_NP : FC_CPL;
          end else begin
            in_valid[cls][s] <= 1'b0;
          end
          took[cls][s] = 1'b0;
        end
      end
    end
    for (int t = 0; t < N; t++) begin
      out_ready[P][t] <= ($urandom_range(99) < ready_pct[P][t]);
      out_ready[C][t] <= ($urandom_range(99) < ready_pct[C][t]);
      out_ready[NP][t] <= (tq[t].size() < NP_QUEUE) && ($urandom_range(99) < ready_pct[NP][t]);
      // a flush of the target queue reports every queued read
      if ((live(t) && !(up_nxt[t] && !contained_nxt[t])) || flush_req[t]) begin
        while (tq[t].size() != 0) begin
          report_q[t].push_back(tq[t].pop_front());
          void'(tq_grant[t].pop_front());
        end
        if (!(up_nxt[t] && !contained_nxt[t])) begin
          while (granted_q[t].size() != 0) begin
            report_q[t].push_back(granted_q[t].pop_front());
            void'(granted_at[t].pop_front());
          end
        end
        flush_req[t] = 1'b0;
      end
      port_up[t]   <= up_nxt[t];
      contained[t] <= contained_nxt[t];
      if (rst_n && report_q[t].size() != 0) begin
        drop_valid[t] <= 1'b1;
        drop_hdr[t]   <= report_q[t][0].hdr;
      end else begin
        drop_valid[t] <= 1'b0;
      end
    end
  end

  // In flight: every driver has sent its TLP
  function automatic bit inputs_idle();
    for (int cls = 0; cls < 3; cls++) begin
      for (int s = 0; s < N; s++) begin
        if (send_q[cls][s].size() != 0 || cur_tlp[cls][s] != null) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Waits until the DUT is empty, then checks every TLP of the run
  task automatic drain_and_check();
    int quiet = 0;
    grant_hold = 1'b0;
    sent_hold = 1'b0;
    while (!inputs_idle()) @(negedge clk);
    while (quiet < 60) begin
      @(negedge clk);
      if (busy != 0 || out_valid != 0 || in_valid != 0 || drop_valid != 0) quiet = 0;
      else begin
        quiet++;
        for (int t = 0; t < N; t++) begin
          if (report_q[t].size() != 0 || tq[t].size() != 0 || granted_q[t].size() != 0) quiet = 0;
        end
      end
    end
    for (int cls = 0; cls < 3; cls++) begin
      foreach (table_of[cls][k]) begin
        tlp_c t = table_of[cls][k];
        if (cls == NP) begin
          bit req_down = (t.req_port < 0) || (down_cnt[t.req_port] != t.down_req)
              || (down_cnt[t.src] != t.down_src);
          if (t.state == ST_INSIDE && !(may_drop(t) && req_down)) begin
            error($sformatf("read %0h to port %0d never handed or answered", k, t.tgt));
          end
          if (t.state == ST_OWED && !req_down) error($sformatf("reported read %0h never answered", k));
        end else if (t.state != ST_DELIVERED && !may_drop(t)) begin
          error($sformatf("class %0d key %0h to port %0d lost", cls, k, t.tgt));
        end
      end
      table_of[cls].delete();
      for (int s = 0; s < N; s++) begin
        for (int t = 0; t < N; t++) order_q[cls][s][t].delete();
      end
    end
    for (int s = 0; s < N; s++) begin
      p_by_idx[s].delete();
      p_low[s] = p_taken[s];
    end
  endtask

  int unsigned taken_last = 0;
  int unsigned splits_last = 0;

  task automatic finish_test(input string name, input int unsigned errors_before);
    drain_and_check();
    if (taken_seen != taken_last) begin
      $display("  completions taken %0d, splits %0d", taken_seen - taken_last, splits_seen - splits_last);
    end
    taken_last = taken_seen;
    splits_last = splits_seen;
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  task automatic set_ready(input int pct);
    for (int c = 0; c < 3; c++) for (int t = 0; t < N; t++) ready_pct[c][t] = pct;
  endtask

  task automatic send(input tlp_c t);
    send_q[t.cls][t.src].push_back(t);
  endtask

  function automatic int other_port(input int s);
    int t = $urandom_range(N - 2);
    return (t >= s) ? t + 1 : t;
  endfunction

  function automatic tlp_c random_tlp(input int cls, input int s, input int t, input int max_dw);
    int len;
    if (cls == NP) begin
      len = ($urandom_range(3) == 0) ? $urandom_range(1023) : $urandom_range(4, 1);
      return make_tlp(NP, s, t, 1'($urandom), 1'($urandom), len);
    end
    len = $urandom_range(max_dw, (cls == P) ? 1 : 0);
    return make_tlp(cls, s, t, (cls == P) ? 1'($urandom) : 1'b0, 1'($urandom), len);
  endfunction

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    // the model forgets everything in flight
    for (int cls = 0; cls < 3; cls++) begin
      table_of[cls].delete();
      for (int s = 0; s < N; s++) begin
        send_q[cls][s].delete();
        cur_tlp[cls][s] = null;
        asm_open[cls][s] = 1'b0;
        for (int t = 0; t < N; t++) order_q[cls][s][t].delete();
      end
    end
    for (int s = 0; s < N; s++) begin
      p_by_idx[s].delete();
      p_low[s] = p_taken[s];
      tq[s].delete();
      tq_grant[s].delete();
      granted_q[s].delete();
      granted_at[s].delete();
      report_q[s].delete();
    end
  endtask

  // TESTS
  initial begin
    int unsigned e;
    int unsigned answers_start;
    int unsigned splits_start;
    serial[P] = 1;
    serial[NP] = 1;
    serial[C] = 256;
    set_ready(100);
    wait_cycles(4);

    // An access in the first cycle after reset
    e = errors;
    send(make_tlp(P, 0, 1, 1'b0, 1'b0, 1));
    send(make_tlp(NP, 2, 3, 1'b0, 1'b0, 1));
    send(make_tlp(C, 3, 0, 1'b0, 1'b0, 2));
    wait_cycles(2);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (!(took[P][0] && took[NP][2] && took[C][3])) error("first cycle after reset: line not taken");
    finish_test("first_cycle", e);

    // Every length and alignment, 3 and 4 DW headers, with and without digest
    e = errors;
    for (int len = 1; len <= 48; len++) begin
      for (int h = 0; h < 2; h++) begin
        for (int td = 0; td < 2; td++) begin
          send(make_tlp(P, 0, 1, 1'(h), 1'(td), len));
          send(make_tlp(C, 2, 3, 1'b0, 1'(td), len - 1));
        end
      end
    end
    for (int i = 0; i < 8; i++) begin
      automatic int lens[8] = '{64, 100, 127, 128, 129, 200, 255, 256};
      for (int td = 0; td < 2; td++) begin
        send(make_tlp(P, 1, 0, 1'(td), 1'(td), lens[i]));
        send(make_tlp(C, 3, 2, 1'b0, 1'(td), (lens[i] > 128) ? 128 : lens[i]));
      end
    end
    for (int len = 0; len < 1024; len += 37) begin
      send(make_tlp(NP, 1, 2, 1'(len % 2), 1'(len % 3 == 0), len));
    end
    send(make_tlp(NP, 1, 2, 1'b1, 1'b1, 0));
    finish_test("lengths_and_alignments", e);

    // Link rate: one line per cycle per target
    e = errors;
    grant_min = 1;
    grant_max = 1;
    begin
      automatic longint start;
      automatic int unsigned done_before = delivered[NP][0] + delivered[NP][1] + delivered[NP][2];
      for (int i = 0; i < 60; i++) begin
        for (int s = 0; s < 3; s++) send(make_tlp(NP, s, 3, 1'($urandom), 1'b0, 1));
      end
      start = cycle;
      while (delivered[NP][0] + delivered[NP][1] + delivered[NP][2] - done_before < 180) @(negedge clk);
      if (cycle - start > 180 + 12) error($sformatf("180 reads to one target took %0d cycles", cycle - start));
      done_before = delivered[P][0];
      for (int i = 0; i < 30; i++) send(make_tlp(P, 0, 2, 1'b0, 1'b0, 64));
      start = cycle;
      while (delivered[P][0] - done_before < 30) @(negedge clk);
      if (cycle - start > 30 * 5 + 12) error($sformatf("30 writes of 256 bytes took %0d cycles", cycle - start));
    end
    grant_max = 20;
    finish_test("throughput", e);

    // All sources to one target at once, with backpressure on every output
    e = errors;
    set_ready(40);
    valid_pct = 70;
    begin
      automatic int unsigned done_before[3];
      for (int s = 0; s < 3; s++) done_before[s] = delivered[P][s] + delivered[NP][s] + delivered[C][s];
      for (int i = 0; i < 120; i++) begin
        for (int s = 0; s < 3; s++) begin
          automatic int cls = $urandom_range(2);
          send(random_tlp(cls, s, 3, 40));
        end
      end
      drain_and_check();
      for (int s = 0; s < 3; s++) begin
        if (delivered[P][s] + delivered[NP][s] + delivered[C][s] - done_before[s] < 100) begin
          error($sformatf("source %0d starved", s));
        end
      end
    end
    finish_test("all_to_one", e);

    // Ordering between one source and one target: slow P queues make reads wait
    e = errors;
    begin
      automatic int unsigned passed_before = p_passed_read;
      automatic int unsigned ro_before = ro_passed;
      valid_pct = 90;
      for (int t = 0; t < N; t++) begin
        ready_pct[P][t] = 8;
        ready_pct[NP][t] = 100;
        ready_pct[C][t] = 100;
      end
      for (int i = 0; i < 300; i++) begin
        automatic int s = $urandom_range(N - 1);
        automatic int cls = ($urandom_range(2) == 0) ? P : ($urandom_range(1) ? NP : C);
        send(random_tlp(cls, s, other_port(s), 20));
      end
      drain_and_check();
      // reads held by a slow P queue while later writes to a fast one pass them
      for (int t = 0; t < N; t++) ready_pct[P][t] = (t == 0) ? 3 : 100;
      for (int i = 0; i < 200; i++) begin
        automatic int s = 1 + $urandom_range(N - 2);
        case ($urandom_range(3))
          0: send(random_tlp(P, s, 0, 8));
          1: send(random_tlp(NP, s, other_port(s), 8));
          2: send(random_tlp(C, s, other_port(s), 8));
          default: send(random_tlp(P, s, (s == 1) ? 2 : 1, 8));
        endcase
      end
      drain_and_check();
      if (p_passed_read == passed_before) error("no posted write passed a waiting read");
      if (ro_passed == ro_before) error("no RO completion passed a posted write");
      $display("  writes past waiting reads %0d, RO completions past writes %0d",
               p_passed_read - passed_before, ro_passed - ro_before);
    end
    finish_test("ordering", e);

    // Targets going down and coming back, with reads reported by the target queue
    e = errors;
    set_ready(70);
    valid_pct = 80;
    grant_min = 5;
    grant_max = 60;
    begin
      automatic int unsigned answers_before = answers;
      for (int round = 0; round < 12; round++) begin
        for (int i = 0; i < 60; i++) begin
          automatic int s = $urandom_range(N - 1);
          send(random_tlp($urandom_range(2), s, other_port(s), 24));
        end
        repeat ($urandom_range(120, 20)) begin
          @(negedge clk);
          for (int t = 0; t < N; t++) begin
            if ($urandom_range(99) < 2) up_nxt[t] = !up_nxt[t];
          end
        end
        up_nxt = '1;
      end
      up_nxt = '1;
      drain_and_check();
      if (answers == answers_before) error("no read answered");
      $display("  answers %0d (refused %0d, reported %0d)", answers - answers_before,
               refused_answers, reported_answers);
    end
    finish_test("target_down", e);

    // Containment with CA and with UR, released only when nothing is held
    e = errors;
    // Port 3 goes down without containment, so its answers stay UR with CPL_CA set.
    for (int ca = 0; ca < 2; ca++) begin
      cpl_ca = ca ? 4'b1110 : 4'b0000;
      for (int i = 0; i < 80; i++) begin
        automatic int s = $urandom_range(N - 1);
        send(random_tlp($urandom_range(2), s, other_port(s), 16));
      end
      wait_cycles(30);
      contained_nxt = 4'b0110;
      up_nxt[3] = 1'b0;
      wait_cycles(150);
      for (int i = 0; i < 40; i++) send(random_tlp(NP, 0, 1 + $urandom_range(2), 0));
      while (!inputs_idle()) @(negedge clk);
      while (busy != 0) @(negedge clk);
      wait_cycles(2);
      contained_nxt = '0;
      up_nxt[3] = 1'b1;
      drain_and_check();
    end
    cpl_ca = '0;
    finish_test("containment", e);

    // Answer fields: every byte enable pattern, lengths up to 1024 DWs, and
    // requesters behind another port or behind none
    e = errors;
    answers_start = answers;
    set_ready(100);
    valid_pct = 100;
    up_nxt[2] = 1'b0;
    wait_cycles(2);
    for (int first = 0; first < 16; first++) begin
      automatic tlp_c t = make_tlp(NP, 0, 2, 1'(first % 2), 1'b0, 1);
      t.hdr.dw1[7:0] = {4'h0, 4'(first)};
      send(t);
      for (int last = 1; last < 16; last++) begin
        if (first != 0) begin
          t = make_tlp(NP, 1, 2, 1'(last % 2), 1'(first % 3 == 0), (last % 3 == 0) ? 2 : 1 + last * 37);
          t.hdr.dw1[7:0] = {4'(last), 4'(first)};
          send(t);
        end
      end
    end
    for (int i = 0; i < 16; i++) begin
      automatic tlp_c t = make_tlp(NP, 0, 2, 1'($urandom), 1'b0, (i < 4) ? 0 : $urandom_range(1023));
      // behind port 3, behind no port, on the root bus
      t.hdr.dw1[31:24] = (i % 2) ? 8'h48 : (i % 4 == 0) ? ROOT_BUS : 8'hF3;
      t.req_port = (i % 2) ? 3 : -1;
      send(t);
    end
    while (!inputs_idle()) @(negedge clk);
    wait_cycles(40);
    up_nxt[2] = 1'b1;
    drain_and_check();
    // 16 + 15 x 15 reads from ports 0 and 1, and 8 of the last 16
    if (answers - answers_start != 249) error($sformatf("%0d answers, expected 249", answers - answers_start));
    finish_test("answer_fields", e);

    // Stall flushes of a live target queue report reads
    e = errors;
    grant_min = 30;
    grant_max = 200;
    for (int round = 0; round < 10; round++) begin
      for (int i = 0; i < 40; i++) begin
        automatic int s = $urandom_range(N - 1);
        send(random_tlp(($urandom_range(3) == 0) ? P : NP, s, other_port(s), 8));
      end
      wait_cycles($urandom_range(80, 10));
      flush_req[$urandom_range(N - 1)] = 1'b1;
    end
    drain_and_check();
    finish_test("stall_flush_reports", e);

    // Held reads: a link-down flush reports eight queued reads and sixteen
    // granted or held by the link layer while the requester's completion
    // queue is stopped; reads for the target stop until the answers have left
    e = errors;
    begin
      automatic int unsigned handed_before;
      automatic int unsigned answers_before = answers;
      automatic int low_ready = 0;
      set_ready(100);
      valid_pct = 100;
      grant_min = 1;
      grant_max = 1;
      sent_hold = 1'b1;
      granted_max = 16;
      for (int i = 0; i < 24; i++) send(make_tlp(NP, 0, 1, 1'b0, 1'b0, 1));
      while (tq[1].size() < 8 || granted_q[1].size() < 16) @(negedge clk);
      ready_pct[C][0] = 0;
      up_nxt[1] = 1'b0;
      wait_cycles(40);
      if (!busy[1]) error("nothing held after 24 reports");
      granted_max = 3;
      up_nxt[1] = 1'b1;
      wait_cycles(2);
      for (int i = 0; i < 12; i++) send(make_tlp(NP, 0, 1, 1'b0, 1'b0, 1));
      handed_before = delivered[NP][0];
      for (int i = 0; i < 100; i++) begin
        @(negedge clk);
        if (!in_ready[NP][0]) low_ready++;
      end
      if (delivered[NP][0] != handed_before) error("a read was handed while answers were held");
      if (low_ready < 90) error($sformatf("reads still taken while answers were held (%0d)", low_ready));
      ready_pct[C][0] = 100;
      drain_and_check();
      if (delivered[NP][0] != handed_before + 12) error("held reads not handed after the answers");
      if (answers - answers_before != 24) error($sformatf("%0d answers, expected 24", answers - answers_before));
    end
    finish_test("held_full", e);

    // A target whose NP queue stops granting loses its link for a long time
    // while one source streams writes to it and two sources have reads queued
    e = errors;
    begin
      set_ready(100);
      ready_pct[C][0] = 60;
      valid_pct = 100;
      grant_min = 1;
      grant_max = 4;
      grant_hold = 1'b1;
      for (int i = 0; i < 150; i++) send(make_tlp(P, 0, 2, 1'b0, 1'b0, 32));
      for (int i = 0; i < 20; i++) send(make_tlp(NP, 0, 2, 1'b0, 1'b0, 16));
      for (int i = 0; i < 40; i++) send(make_tlp(NP, 3, 2, 1'b0, 1'b0, 16));
      for (int i = 0; i < 10; i++) begin
        send(make_tlp(C, 2, 0, 1'b0, 1'b0, 16));
        send(make_tlp(C, 2, 3, 1'b0, 1'b0, 16));
      end
      wait_cycles(300);
      up_nxt[2] = 1'b0;
      wait_cycles(3000);
      up_nxt[2] = 1'b1;
      grant_hold = 1'b0;
      for (int i = 0; i < 4; i++) send(make_tlp(NP, 0, 1, 1'b0, 1'b0, 16));
      drain_and_check();
    end
    finish_test("long_loss_with_queued_reads", e);

    // Completions taken for the completer's link layer: three splits taken
    // before their final completion, which is taken or discarded, a completion
    // cut after the loss of its source, and a final completion and a split
    // whose held last lines still go once taken
    e = errors;
    begin
      automatic int unsigned taken_before;
      automatic int unsigned splits_before;
      automatic tlp_c split[4];
      automatic tlp_c whole;
      automatic bit held;
      set_ready(100);
      valid_pct = 100;
      taken_before = taken_seen;
      splits_before = splits_seen;
      for (int discard = 0; discard < 2; discard++) begin
        for (int i = 0; i < 4; i++) begin
          split[i] = make_tlp(C, 1, 2, 1'b0, 1'b0, 16);
          split[i].hdr.dw1[11:0] = 12'(256 - 64 * i);
          split[i].hdr.dw2[31:8] = split[0].hdr.dw2[31:8];
          split[i].hdr.dw2[6:0] = 7'(64 * i);
          split[i].poisoned = 1'b0;
        end
        for (int i = 0; i < 3; i++) send(split[i]);
        while (split[2].state != ST_DELIVERED) @(negedge clk);
        if (discard) ready_pct[C][2] = 0;
        send(split[3]);
        if (discard) begin
          while (!(out_valid[C][2] && out_line[C][2].sop)) @(negedge clk);
          up_nxt[2] = 1'b0;
          wait_cycles(20);
          up_nxt[2] = 1'b1;
          ready_pct[C][2] = 100;
        end
        drain_and_check();
        if (taken_seen - taken_before != 4 - discard || splits_seen - splits_before != 3) begin
          error($sformatf("%0d completions taken, %0d of them splits, with the final one %s",
                          taken_seen - taken_before, splits_seen - splits_before,
                          discard ? "discarded" : "taken"));
        end
        taken_before = taken_seen;
        splits_before = splits_seen;
      end

      // a cut line, the last line of a final completion, the last line of a split
      for (int variant = 0; variant < 3; variant++) begin
        held = (variant != 0);
        whole = make_tlp(C, 1, 2, 1'b0, 1'b0, held ? 20 : 40);
        whole.hdr.dw1[11:0] = 12'((variant == 1) ? 80 : 160);
        whole.hdr.dw2[6:0] = '0;
        send(whole);
        // the first line goes, then the requester's port stops taking
        do begin
          @(posedge clk);
          #1;
        end while (!asm_open[C][2]);
        ready_pct[C][2] = 0;
        if (held) begin
          while (!(out_valid[C][2] && out_line[C][2].eop)) @(negedge clk);
        end else begin
          while (!(out_valid[C][2] && !out_line[C][2].sop)) @(negedge clk);
        end
        up_nxt[1] = 1'b0;
        wait_cycles(3);
        for (int i = 0; i < 20; i++) begin
          @(negedge clk);
          if (cpl_held[1] != held) error($sformatf("o_cpl_held %0b with a %s line held", cpl_held[1],
                                                   held ? "last" : "cut"));
        end
        ready_pct[C][2] = 100;
        wait_cycles(6);
        if (cpl_held[1]) error("o_cpl_held still set after the merge emptied");
        if (taken_seen - taken_before != 32'(held)
            || splits_seen - splits_before != 32'(variant == 2)) begin
          error($sformatf("%0d completions taken, %0d of them splits, with a %s line held at the loss",
                          taken_seen - taken_before, splits_seen - splits_before,
                          held ? "last" : "middle"));
        end
        taken_before = taken_seen;
        splits_before = splits_seen;
        up_nxt[1] = 1'b1;
        drain_and_check();
      end

      // two requester ports take completions of one source together
      begin
        automatic int unsigned together_before = taken_together;
        ready_pct[C][2] = 0;
        ready_pct[C][3] = 0;
        for (int r = 2; r < 4; r++) begin
          whole = make_tlp(C, 1, r, 1'b0, 1'b0, 8);
          whole.hdr.dw1[11:0] = 12'd32;
          whole.hdr.dw2[6:0] = '0;
          send(whole);
        end
        while (!(out_valid[C][2] && out_valid[C][3])) @(negedge clk);
        ready_pct[C][2] = 100;
        ready_pct[C][3] = 100;
        drain_and_check();
        if (taken_seen - taken_before != 2) begin
          error($sformatf("%0d completions taken, expected 2", taken_seen - taken_before));
        end
        if (taken_together == together_before) error("no two completions of one source taken in one cycle");
        taken_before = taken_seen;
      end

      // reads the link layer still reports keep busy set
      link_busy = 4'b0100;
      wait_cycles(2);
      if (busy != 4'b0100) error($sformatf("busy %b with port 2's link layer reporting", busy));
      link_busy = '0;
    end
    finish_test("final_completions", e);

    // Reset in the middle of traffic
    e = errors;
    set_ready(60);
    valid_pct = 80;
    for (int i = 0; i < 200; i++) begin
      automatic int s = $urandom_range(N - 1);
      send(random_tlp($urandom_range(2), s, other_port(s), 64));
    end
    wait_cycles($urandom_range(200, 50));
    reset_dut();
    @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < 100; i++) begin
      automatic int s = $urandom_range(N - 1);
      send(random_tlp($urandom_range(2), s, other_port(s), 64));
    end
    finish_test("reset_mid_traffic", e);

    // Random traffic, backpressure, down targets and reports
    e = errors;
    grant_min = 1;
    grant_max = 80;
    splits_start = splits_seen;
    for (int round = 0; round < 20; round++) begin
      valid_pct = $urandom_range(100, 30);
      for (int c = 0; c < 3; c++) for (int t = 0; t < N; t++) ready_pct[c][t] = $urandom_range(100, 10);
      for (int i = 0; i < 80; i++) begin
        automatic int s = $urandom_range(N - 1);
        send(random_tlp($urandom_range(2), s, other_port(s), ($urandom_range(3) == 0) ? 256 : 32));
      end
      repeat ($urandom_range(300, 50)) begin
        @(negedge clk);
        for (int t = 0; t < N; t++) begin
          if ($urandom_range(999) < 3) up_nxt[t] = !up_nxt[t];
          if ($urandom_range(999) < 2) flush_req[t] = 1'b1;
        end
      end
      up_nxt = '1;
      drain_and_check();
    end
    if (splits_seen - splits_start < 200) begin
      error($sformatf("only %0d splits taken", splits_seen - splits_start));
    end
    finish_test("random", e);

    $display("TLPs of a lost source ended by a cut line: %0d", cut_seen);
    $display("completions taken %0d, splits %0d, cycles with two of one source %0d", taken_seen,
             splits_seen, taken_together);
    if (cut_seen == 0) begin
      failed++;
      $display("FAIL no TLP of a lost source was cut at its target");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tdy_p2p tests failed");
    $finish;
  end

endmodule
