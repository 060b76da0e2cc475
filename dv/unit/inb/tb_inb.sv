// Random testbench of two inbound write paths on one AXI manager against a byte-level memory model.
module tb_inb;
  import tdy_pkg::*;

  localparam int NPORTS = 2;
  localparam real LINK_BYTES_PER_CYCLE = 16.0e9 * 4.0 * 128.0 / 130.0 / 8.0 / 320.0e6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // CONFIGURATION
  tdy_glb_ctl_t glb = '0;
  logic [NPORTS-1:0] dl_up = '1;
  logic [NPORTS-1:0] contained = '0;

  // PORT SIDE
  logic [NPORTS-1:0] hw_valid = '0;
  tdy_rx_line_t hw_line[NPORTS];
  logic [7:0] hw_seq[NPORTS];
  logic [NPORTS-1:0] hw_ready;
  logic [NPORTS-1:0] msi_valid = '0;
  tdy_msi_wr_t msi_wr[NPORTS];
  logic [NPORTS-1:0] msi_ready;
  logic [NPORTS-1:0] msi_aw_done;
  logic [NPORTS-1:0] msi_b_done;
  logic [1:0] msi_bresp[NPORTS];
  logic [NPORTS-1:0] retire_valid;
  logic [5:0] retire_slot[NPORTS];
  logic [NPORTS-1:0] idle;
  tdy_err_evt_t err_evt[NPORTS];

  logic [1:0] aw_valid;
  tdy_axi_req_t [1:0] aw;
  logic [1:0] aw_ready;
  logic [1:0] w_valid;
  tdy_axi_wbeat_t [1:0] w;
  logic [1:0] w_ready;
  logic [1:0] b_valid;
  tdy_axi_bresp_t b;
  logic [1:0] ar_valid = '0;
  tdy_axi_req_t [1:0] ar = '0;
  logic [1:0] ar_ready;
  logic [1:0] r_valid;
  tdy_axi_rbeat_t r;

  // AXI SIDE
  logic [7:0] m_awid;
  logic [63:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_awlock;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic [15:0] m_awuser;
  logic m_awvalid;
  logic m_awready = 1'b0;
  logic [511:0] m_wdata;
  logic [63:0] m_wstrb;
  logic m_wlast;
  logic m_wvalid;
  logic m_wready = 1'b0;
  logic [7:0] m_bid = '0;
  logic [1:0] m_bresp = '0;
  logic m_bvalid = 1'b0;
  logic m_bready;
  logic [7:0] m_arid;
  logic [63:0] m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_arlock;
  logic [3:0] m_arcache;
  logic [2:0] m_arprot;
  logic [15:0] m_aruser;
  logic m_arvalid;
  logic m_arready = 1'b0;
  logic [7:0] m_rid = '0;
  logic [511:0] m_rdata = '0;
  logic [1:0] m_rresp = '0;
  logic m_rlast = 1'b0;
  logic m_rvalid = 1'b0;
  logic m_rready;

  for (genvar p = 0; p < NPORTS; p++) begin : g_port
    tdy_inb_wr u_wr (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_dl_up         (dl_up[p]),
        .i_contained     (contained[p]),
        .i_glb_ctl       (glb),
        .i_host_wr_valid (hw_valid[p]),
        .i_host_wr       (hw_line[p]),
        .i_host_wr_seq   (hw_seq[p]),
        .o_host_wr_ready (hw_ready[p]),
        .i_msi_wr_valid  (msi_valid[p]),
        .i_msi_wr        (msi_wr[p]),
        .o_msi_wr_ready  (msi_ready[p]),
        .o_msi_aw_done   (msi_aw_done[p]),
        .o_msi_b_done    (msi_b_done[p]),
        .o_msi_bresp     (msi_bresp[p]),
        .o_aw_valid      (aw_valid[p]),
        .o_aw            (aw[p]),
        .i_aw_ready      (aw_ready[p]),
        .o_w_valid       (w_valid[p]),
        .o_w             (w[p]),
        .i_w_ready       (w_ready[p]),
        .i_b_valid       (b_valid[p]),
        .i_b             (b),
        .o_p_retire_valid(retire_valid[p]),
        .o_p_retire_slot (retire_slot[p]),
        .o_idle          (idle[p]),
        .o_err_evt       (err_evt[p])
    );
  end

  tdy_axi_mst u_mst (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_aw_valid (aw_valid),
      .i_aw       (aw),
      .o_aw_ready (aw_ready),
      .i_w_valid  (w_valid),
      .i_w        (w),
      .o_w_ready  (w_ready),
      .o_b_valid  (b_valid),
      .o_b        (b),
      .i_ar_valid (ar_valid),
      .i_ar       (ar),
      .o_ar_ready (ar_ready),
      .o_r_valid  (r_valid),
      .o_r        (r),
      .o_m_awid   (m_awid),
      .o_m_awaddr (m_awaddr),
      .o_m_awlen  (m_awlen),
      .o_m_awsize (m_awsize),
      .o_m_awburst(m_awburst),
      .o_m_awlock (m_awlock),
      .o_m_awcache(m_awcache),
      .o_m_awprot (m_awprot),
      .o_m_awuser (m_awuser),
      .o_m_awvalid(m_awvalid),
      .i_m_awready(m_awready),
      .o_m_wdata  (m_wdata),
      .o_m_wstrb  (m_wstrb),
      .o_m_wlast  (m_wlast),
      .o_m_wvalid (m_wvalid),
      .i_m_wready (m_wready),
      .i_m_bid    (m_bid),
      .i_m_bresp  (m_bresp),
      .i_m_bvalid (m_bvalid),
      .o_m_bready (m_bready),
      .o_m_arid   (m_arid),
      .o_m_araddr (m_araddr),
      .o_m_arlen  (m_arlen),
      .o_m_arsize (m_arsize),
      .o_m_arburst(m_arburst),
      .o_m_arlock (m_arlock),
      .o_m_arcache(m_arcache),
      .o_m_arprot (m_arprot),
      .o_m_aruser (m_aruser),
      .o_m_arvalid(m_arvalid),
      .i_m_arready(m_arready),
      .i_m_rid    (m_rid),
      .i_m_rdata  (m_rdata),
      .i_m_rresp  (m_rresp),
      .i_m_rlast  (m_rlast),
      .i_m_rvalid (m_rvalid),
      .o_m_rready (m_rready)
  );

  // CHECK BOOKKEEPING
  int errors = 0;
  int passed = 0;
  int failed = 0;
  string test_name;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR %0t %s: %s", $time, test_name, what);
    end
  endfunction

  // KNOBS OF THE MEMORY MODEL
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int ar_ready_pct = 100;
  int lat_min = 200;
  int lat_max = 200;
  int slverr_pct = 0;

  // REFERENCE MODEL
  // Expected bursts of each port in issue order, built from the TLP alone.
  typedef struct {
    logic [63:0] addr;
    int lines;
    logic [15:0] user;
    logic [3:0] cache;
    int tlp;  // index into the port's TLP table
    bit first;
    bit last;
  } burst_t;

  typedef struct {
    tdy_tlp_hdr_t hdr;
    logic [5:0] slot;
    bit hit;
    bit zero;
    bit strict;  // first burst waits for every earlier B
    int nbursts;
    int issued;  // bursts seen on AW
    int bdone;  // B responses received
    bit berr;
    bit retired;
    byte data[$];  // payload bytes
    logic [63:0] xaddr;  // translated DW address of the first payload byte
  } tlp_t;

  typedef struct {
    logic [63:0] addr;
    logic [5:0] lane;
    logic [31:0] data;
    logic [15:0] rid;
    bit aw_seen;
    bit b_seen;
  } msi_t;

  tlp_t tlps[NPORTS][$];
  int tlp_aw_end[NPORTS][int];  // AXI writes of the port up to the TLP's last issued burst
  burst_t exp_bursts[NPORTS][$];
  msi_t msis[NPORTS][$];
  int msi_next_aw[NPORTS];
  int msi_next_b[NPORTS];
  int msi_aw_pulses[NPORTS];
  int msi_b_pulses[NPORTS];
  byte mem[logic [63:0]];  // written by the AXI model
  byte exp_mem[logic [63:0]];  // written by the reference model
  tdy_tlp_hdr_t exp_ca[NPORTS][$];
  tdy_tlp_hdr_t exp_ur[NPORTS][$];
  tdy_tlp_hdr_t seen_ca[NPORTS][$];
  tdy_tlp_hdr_t seen_ur[NPORTS][$];

  // Scoreboard of tdy_ord_rx: sequence numbers and the retirement pointer
  int issue_seq[NPORTS];
  int retire_ptr[NPORTS];
  int seq_tlp[NPORTS][64];  // TLP index by slot
  bit slot_done[NPORTS][64];

  function automatic logic [63:0] translate(input logic [63:0] addr, output bit hit);
    hit = 1'b0;
    for (int w = 0; w < NUM_IN_WINDOWS; w++) begin
      logic [63:0] mask;
      mask = (glb.in_win[w].size_log2 >= 64) ? '1 : ((64'd1 << glb.in_win[w].size_log2) - 64'd1);
      if (glb.in_win[w].enable && ((addr & ~mask) == (glb.in_win[w].base & ~mask))) begin
        hit = 1'b1;
        return glb.in_win[w].translation + (addr & mask);
      end
    end
    return '0;
  endfunction

  // Expected bursts: the lines touched, cut at every multiple of B
  function automatic int plan_bursts(input int port, input int index);
    tlp_t t;
    logic [63:0] first_byte;
    logic [63:0] last_byte;
    logic [63:0] line;
    logic [63:0] line_end;
    int bsize;
    int n;
    t = tlps[port][index];
    bsize = 64 << glb.max_burst;
    first_byte = t.xaddr + 64'(find_first(t.hdr.dw1[3:0]));
    if (t.hdr.dw0.length == 10'd1) begin
      last_byte = t.xaddr + 64'(find_last(t.hdr.dw1[3:0]));
    end else begin
      last_byte = t.xaddr + 64'(4 * (t.data.size() / 4 - 1)) + 64'(find_last(t.hdr.dw1[7:4]));
    end
    line = first_byte & ~64'd63;
    line_end = last_byte & ~64'd63;
    n = 0;
    while (line <= line_end) begin
      burst_t bu;
      bu.addr = line;
      bu.lines = 0;
      do begin
        bu.lines++;
        line += 64;
      end while (line <= line_end && (line % bsize) != 0);
      bu.user = t.hdr.dw1[31:16];
      bu.cache = t.hdr.dw0.ns ? 4'b0001 : 4'b0011;
      bu.tlp = index;
      bu.first = (n == 0);
      bu.last = (line > line_end);
      exp_bursts[port].push_back(bu);
      n++;
    end
    return n;
  endfunction

  function automatic int find_first(input logic [3:0] be);
    for (int i = 0; i < 4; i++) if (be[i]) return i;
    return 0;
  endfunction

  function automatic int find_last(input logic [3:0] be);
    for (int i = 3; i >= 0; i--) if (be[i]) return i;
    return 0;
  endfunction

  // Bytes the TLP writes, applied to the expected memory when a burst of it
  // is issued (a cut TLP writes only its issued bursts)
  function automatic void expect_burst(input int port, input burst_t bu);
    tlp_t t;
    t = tlps[port][bu.tlp];
    for (int i = 0; i < t.data.size(); i++) begin
      int dw;
      logic [3:0] be;
      logic [63:0] a;
      dw = i / 4;
      if (dw == 0) be = t.hdr.dw1[3:0];
      else if (dw == t.data.size() / 4 - 1) be = t.hdr.dw1[7:4];
      else be = 4'hF;
      a = t.xaddr + 64'(i);
      if (be[i%4] && a >= bu.addr && a < bu.addr + 64'(64 * bu.lines)) begin
        exp_mem[a] = t.data[i];
      end
    end
  endfunction

  // STIMULUS
  // Builds the receive lines of one MemWr: STP token, header, payload, LCRC
  task automatic build_tlp(input int port, input logic [63:0] addr, input int len_dw,
                           input logic [3:0] fbe, input logic [3:0] lbe, input bit ro, input bit ns,
                           input logic [15:0] rid, input bit strict, output tdy_rx_line_t lines[$],
                           output int seq);
    tlp_t t;
    byte stream[$];
    tdy_tlp_hdr_t hdr;
    bit is4dw;
    int nlines;
    int index;
    logic [31:0] dws[4];

    is4dw = (addr[63:32] != 0);
    hdr = '0;
    hdr.dw0.fmt = is4dw ? FMT_4DW_DATA : FMT_3DW_DATA;
    hdr.dw0.typ = TYPE_MEM;
    hdr.dw0.ro = ro;
    hdr.dw0.ns = ns;
    hdr.dw0.length = LEN_W'(len_dw);
    hdr.dw1 = {rid, 8'($urandom), lbe, fbe};
    if (is4dw) begin
      hdr.dw2 = addr[63:32];
      hdr.dw3 = {addr[31:2], 2'b00};
    end else begin
      hdr.dw2 = {addr[31:2], 2'b00};
      hdr.dw3 = 32'($urandom);
    end

    // wait for a scoreboard slot, as tdy_ord_rx does
    while (issue_seq[port] - retire_ptr[port] >= 64) @(posedge clk);
    seq = issue_seq[port];
    issue_seq[port]++;

    t.hdr = hdr;
    t.slot = 6'(seq);
    t.xaddr = translate({addr[63:2], 2'b00}, t.hit);
    t.zero = (len_dw == 1) && (fbe == 0);
    t.strict = strict && !ro;
    t.issued = 0;
    t.bdone = 0;
    t.berr = 1'b0;
    t.retired = 1'b0;
    for (int i = 0; i < 4 * len_dw; i++) t.data.push_back(byte'($urandom));
    tlps[port].push_back(t);
    index = tlps[port].size() - 1;
    seq_tlp[port][seq%64] = index;
    slot_done[port][seq%64] = 1'b0;
    if (t.hit && !t.zero) begin
      tlps[port][index].nbursts = plan_bursts(port, index);
    end else begin
      tlps[port][index].nbursts = 0;
    end
    if (!t.hit && !t.zero) exp_ur[port].push_back(hdr);

    dws[0] = hdr[127:96];
    dws[1] = hdr.dw1;
    dws[2] = hdr.dw2;
    dws[3] = hdr.dw3;
    for (int i = 0; i < 4; i++) stream.push_back(byte'($urandom));
    for (int d = 0; d < (is4dw ? 4 : 3); d++) begin
      for (int i = 3; i >= 0; i--) stream.push_back(dws[d][8*i+:8]);
    end
    foreach (t.data[i]) stream.push_back(t.data[i]);
    for (int i = 0; i < 4; i++) stream.push_back(byte'($urandom));
    nlines = (stream.size() + 63) / 64;

    lines.delete();
    for (int l = 0; l < nlines; l++) begin
      tdy_rx_line_t line;
      line = '0;
      line.sop = (l == 0);
      line.eop = (l == nlines - 1);
      line.desc.fc_type = FC_P;
      line.desc.route = ROUTE_HOST_WRITE;
      line.desc.lines = 8'(nlines);
      line.desc.hdr = hdr;
      for (int i = 0; i < 64; i++) begin
        line.data[8*i+:8] = (64 * l + i < stream.size()) ? stream[64*l+i] : byte'($urandom);
      end
      lines.push_back(line);
    end
  endtask

  task automatic send_tlp(input int port, input logic [63:0] addr, input int len_dw,
                          input logic [3:0] fbe, input logic [3:0] lbe, input bit ro, input bit ns,
                          input logic [15:0] rid, input bit strict, input int pace);
    tdy_rx_line_t lines[$];
    int seq;
    build_tlp(port, addr, len_dw, fbe, lbe, ro, ns, rid, strict, lines, seq);
    @(negedge clk);
    foreach (lines[l]) begin
      hw_line[port] = lines[l];
      hw_seq[port] = 8'(seq);
      hw_valid[port] = 1'b1;
      do @(posedge clk); while (!hw_ready[port]);
      @(negedge clk);
      if (pace > 0 && ($urandom % 100) < pace) begin
        hw_valid[port] = 1'b0;
        repeat ($urandom % 3) @(negedge clk);
      end
    end
    hw_valid[port] = 1'b0;
  endtask

  // Offers TLPs back to back, one line in every cycle, and counts the cycles
  // from the first line offered to the last line taken. Shape 0 gives
  // 256-byte writes aligned to 256 bytes, shape 1 the same at offset 50h,
  // shape 2 at a random DW offset, shape 3 against a 4 KB boundary (ending
  // at it or starting past it), and shape 4 random lengths of 256 to 512
  // bytes at a random offset, each with a random 3DW or 4DW header. The
  // stream needs its input lines in cycles, or its 64-byte lines at the AXI
  // side when there are more of those, because W takes one line per cycle.
  // Such a stream is also allowed the cycles from its first line to its
  // first W beat, because the ring and the line queue fill only after them.
  task automatic line_stream(input int port, input int shape, input int count, output int lines_sent,
                             output int cycles, output int least_cycles);
    tdy_rx_line_t lines[$];
    int seq;
    int out_sum;
    lines_sent = 0;
    cycles = 0;
    least_cycles = 0;
    out_sum = 0;
    @(negedge clk);
    for (int n = 0; n < count; n++) begin
      logic [63:0] a;
      int len;
      a = (($urandom % 2) == 0 ? 64'h0000_0001_0000_0000 : 64'h0000_0000_1000_0000)
          + 64'(n) * 1024;
      len = 64;
      a = a + 64'(n) * 3072;
      case (shape)
        0: ;
        1: a[9:0] = 10'h050;
        2: a[9:0] = {$urandom_range(0, 191), 2'b00};
        3: begin
          a[11:0] = ($urandom % 2 == 0) ? 12'hF00 : 12'h000;
          a[11:0] = a[11:0] + {$urandom_range(0, 15), 2'b00} - ((a[11:0] == 12'hF00) ? 12'd64 : 12'd0);
        end
        default: begin
          len = $urandom_range(64, 128);
          a[10:0] = {$urandom_range(0, 511 - len), 2'b00};
        end
      endcase
      begin
        int out_lines;
        out_lines = int'(((a[11:0] + 12'(4 * len - 1)) >> 6) - (a[11:0] >> 6)) + 1;
        out_lines_q.push_back(out_lines);
      end
      build_tlp(port, a, len, 4'hF, (len == 1) ? 4'h0 : 4'hF, 1'b0, 1'b0, 16'h0100, 1'b0, lines,
                seq);
      foreach (lines[l]) begin
        hw_line[port] = lines[l];
        hw_seq[port] = 8'(seq);
        hw_valid[port] = 1'b1;
        do begin
          @(posedge clk);
          cycles++;
        end while (!hw_ready[port]);
        @(negedge clk);
      end
      lines_sent += lines.size();
      out_sum += out_lines_q[0];
      void'(out_lines_q.pop_front());
    end
    hw_valid[port] = 1'b0;
    least_cycles = (lines_sent >= out_sum) ? lines_sent : out_sum + W_START_CYCLES;
  endtask

  int out_lines_q[$];
  localparam int W_START_CYCLES = 8;  // first input line to first W beat

  task automatic send_msi(input int port, input logic [63:0] addr, input int lane_dw,
                          input logic [31:0] data, input logic [15:0] rid);
    msi_t m;
    @(negedge clk);
    m.addr = addr;
    m.lane = 6'(4 * lane_dw);
    m.data = data;
    m.rid = rid;
    m.aw_seen = 1'b0;
    m.b_seen = 1'b0;
    msis[port].push_back(m);
    for (int i = 0; i < 4; i++) exp_mem[addr+64'(4*lane_dw+i)] = data[8*i+:8];
    msi_wr[port].addr = addr;
    msi_wr[port].lane = m.lane;
    msi_wr[port].strb = 64'hF << (4 * lane_dw);
    msi_wr[port].data = data;
    msi_wr[port].requester_id = rid;
    msi_valid[port] = 1'b1;
    do @(posedge clk); while (!msi_ready[port]);
    @(negedge clk);
    msi_valid[port] = 1'b0;
  endtask

  // AXI MEMORY MODEL
  typedef struct {
    logic [7:0] id;
    logic [63:0] addr;
    int lines;
    int beat;
    bit err;
    int msi;  // MSI index, -1 for host
  } awq_t;

  typedef struct {
    longint due;
    logic [1:0] resp;
  } bq_t;

  awq_t awq[$];
  bq_t bq[2][$];
  longint cycle = 0;
  int b_count[NPORTS];  // B handshakes per port on AXI
  int aw_count[NPORTS];
  int last_aw_cycle[NPORTS];
  int ar_sent[NPORTS];
  int r_seen[NPORTS];
  int r_exp[NPORTS][$];  // beats expected per AR
  tdy_axi_req_t ar_exp[NPORTS][$];  // ARs offered by each port, in order
  logic [7:0] arq_id[$];
  int arq_beats[$];

  always @(posedge clk) cycle <= cycle + 1;

  // Address and data channels, sampled at the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      // AW
      if (m_awvalid && m_awready) begin
        awq_t e;
        int port;
        int index;
        port = m_awid[7];
        check(m_awid[6:0] == 0, "AWID slot bits not zero");
        check(m_awsize == 3'd6 && m_awburst == 2'b01 && m_awprot == 3'b010 && !m_awlock,
              "AW fixed fields");
        e.msi = is_msi_aw(port, m_awaddr) ? msi_next_aw[port] : -1;
        index = match_aw(port);
        e.id = m_awid;
        e.addr = m_awaddr;
        e.lines = m_awlen + 1;
        e.beat = 0;
        e.err = index >= 0 && ($urandom % 100) < slverr_pct;
        if (e.err) tlps[port][index].berr = 1'b1;
        awq.push_back(e);
        aw_count[port]++;
      end
      // W
      if (m_wvalid && m_wready) begin
        check(awq.size() != 0, "W beat before its AW");
        if (awq.size() != 0) begin
          if (awq[0].msi >= 0) check_msi_beat(awq[0].id[7], awq[0].msi);
          for (int i = 0; i < 64; i++) begin
            if (m_wstrb[i]) mem[awq[0].addr+64'(64*awq[0].beat+i)] = m_wdata[8*i+:8];
          end
          check(m_wlast == (awq[0].beat == awq[0].lines - 1), "WLAST placement");
          awq[0].beat++;
          if (awq[0].beat == awq[0].lines) begin
            bq_t be;
            be.due = cycle + lat_min + (lat_max > lat_min ? $urandom % (lat_max - lat_min + 1) : 0);
            be.resp = awq[0].err ? 2'b10 : 2'b00;
            bq[awq[0].id[7]].push_back(be);
            void'(awq.pop_front());
          end
        end
      end
      // B
      if (m_bvalid && m_bready) begin
        b_count[m_bid[7]]++;
      end
      // AR
      if (m_arvalid && m_arready) begin
        arq_id.push_back(m_arid);
        arq_beats.push_back(m_arlen + 1);
        check(r_exp[m_arid[7]].size() != 0, "unexpected AR");
        check(m_arsize == 3'd6 && m_arburst == 2'b01 && m_arprot == 3'b010 && !m_arlock,
              "AR fixed fields");
        if (ar_exp[m_arid[7]].size() != 0) begin
          check(m_arid[6:0] == ar_exp[m_arid[7]][0].slot && m_araddr == ar_exp[m_arid[7]][0].addr
                && m_arlen == ar_exp[m_arid[7]][0].len && m_arcache == ar_exp[m_arid[7]][0].cache
                && m_aruser == ar_exp[m_arid[7]][0].user, "AR fields of the port's request");
          void'(ar_exp[m_arid[7]].pop_front());
        end
      end
      // no host AW leaves a port that is down or contained
      for (int p = 0; p < NPORTS; p++) begin
        if (aw_valid[p] && aw_ready[p]) begin
          check(dl_up[p] && !contained[p] || is_msi_aw(p, aw[p].addr),
                "host AW while the port is down");
        end
      end
      // R routed back
      for (int p = 0; p < NPORTS; p++) begin
        if (r_valid[p]) begin
          r_seen[p]++;
          check(r.slot == 7'(p + 5), "R slot routing");
        end
      end
    end
  end

  // MSI beat against its AW
  function automatic void check_msi_beat(input int port, input int index);
    msi_t m;
    m = msis[port][index];
    check(m_wstrb == 64'hF << m.lane && m_wdata[8*m.lane+:32] == m.data && m_wlast,
          $sformatf("port %0d MSI %0d at %h: strobe %h data %h, expected lane %0d data %h", port,
                    index, m.addr, m_wstrb, m_wdata[8*m.lane+:32], m.lane, m.data));
  endfunction

  function automatic bit is_msi_aw(input int port, input logic [63:0] addr);
    return msi_next_aw[port] < msis[port].size() && msis[port][msi_next_aw[port]].addr == addr;
  endfunction

  // The AW must be the next host burst or the next MSI of its port
  function automatic int match_aw(input int port);
    if (is_msi_aw(port, m_awaddr)) begin
      check(m_awlen == 0 && m_awcache == 4'b0011
            && m_awuser == msis[port][msi_next_aw[port]].rid, "MSI AW fields");
      msi_next_aw[port]++;
      return -1;
    end
    if (exp_bursts[port].size() == 0) begin
      check(0, $sformatf("port %0d AW %h without an expected burst", port, m_awaddr));
      return -1;
    end
    begin
      burst_t bu;
      bu = exp_bursts[port][0];
      check(m_awaddr == bu.addr, $sformatf("port %0d AWADDR %h expected %h", port, m_awaddr,
                                           bu.addr));
      check(m_awlen == 8'(bu.lines - 1), $sformatf("port %0d AWLEN %0d expected %0d", port,
                                                   m_awlen, bu.lines - 1));
      check(m_awuser == bu.user && m_awcache == bu.cache, "AWUSER or AWCACHE");
      if (bu.first && tlps[port][bu.tlp].strict) begin
        check(b_count[port] == aw_count[port], "strict write issued before earlier B");
      end
      expect_burst(port, bu);
      tlps[port][bu.tlp].issued++;
      tlp_aw_end[port][bu.tlp] = aw_count[port] + 1;
      void'(exp_bursts[port].pop_front());
      return bu.tlp;
    end
  endfunction

  // Ready and response drivers, changed away from the clock edge
  always @(negedge clk) begin
    if (!rst_n) begin
      m_awready <= 1'b0;
      m_wready  <= 1'b0;
      m_arready <= 1'b0;
      m_bvalid  <= 1'b0;
    end else begin
      m_awready <= ($urandom % 100) < aw_ready_pct;
      m_wready  <= ($urandom % 100) < w_ready_pct;
      m_arready <= ($urandom % 100) < ar_ready_pct;
      // B: a due head of either ID, held until taken
      if (!m_bvalid || m_bready) begin
        int pick;
        pick = -1;
        for (int k = 0; k < 2; k++) begin
          int id;
          id = (k + int'(cycle % 2)) % 2;
          if (pick < 0 && bq[id].size() != 0 && bq[id][0].due <= cycle) pick = id;
        end
        if (pick >= 0) begin
          m_bvalid <= 1'b1;
          m_bid <= {pick[0], 7'd0};
          m_bresp <= bq[pick][0].resp;
          void'(bq[pick].pop_front());
        end else begin
          m_bvalid <= 1'b0;
        end
      end
      // R: beats of the oldest AR, one burst at a time
      if (!m_rvalid || m_rready) begin
        if (arq_id.size() != 0 && ($urandom % 4) != 0) begin
          m_rvalid <= 1'b1;
          m_rid <= arq_id[0];
          m_rdata <= {16{$urandom}};
          m_rresp <= 2'b00;
          arq_beats[0]--;
          m_rlast <= (arq_beats[0] == 0);
          if (arq_beats[0] == 0) begin
            void'(arq_id.pop_front());
            void'(arq_beats.pop_front());
          end
        end else begin
          m_rvalid <= 1'b0;
        end
      end
    end
  end

  // B responses seen by the ports, and the error bit of each TLP
  int port_b[NPORTS];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NPORTS; p++) begin
        if (msi_aw_done[p]) msi_aw_pulses[p]++;
        if (msi_b_done[p]) begin
          msi_b_pulses[p]++;
          check(msi_bresp[p] == 2'b00, "MSI BRESP");
        end
      end
    end
  end

  // RETIREMENT AND ERROR MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NPORTS; p++) begin
        if (retire_valid[p]) begin
          int s;
          int index;
          s = retire_slot[p];
          index = seq_tlp[p][s];
          check(s - (retire_ptr[p] % 64) + (s < retire_ptr[p] % 64 ? 64 : 0)
                < issue_seq[p] - retire_ptr[p], "retired slot outside the scoreboard");
          check(!slot_done[p][s], $sformatf("port %0d slot %0d retired twice", p, s));
          check(!tlps[p][index].retired, "TLP retired twice");
          // every issued burst of the TLP has its B on AXI
          check(b_count[p] >= burst_index_end(p, index), $sformatf(
                "port %0d TLP %0d retired before the B of its last burst", p, index));
          tlps[p][index].retired = 1'b1;
          slot_done[p][s] = 1'b1;
        end
        while (retire_ptr[p] < issue_seq[p] && slot_done[p][retire_ptr[p]%64]) begin
          slot_done[p][retire_ptr[p]%64] = 1'b0;
          retire_ptr[p]++;
        end
        if (err_evt[p].unc[UNC_CA]) begin
          check(err_evt[p].hdr_valid, "CA event without header");
          seen_ca[p].push_back(err_evt[p].hdr);
        end
        if (err_evt[p].unc[UNC_UR]) begin
          check(err_evt[p].hdr_valid, "UR event without header");
          seen_ur[p].push_back(err_evt[p].hdr);
        end
      end
    end
  end

  function automatic int burst_index_end(input int port, input int index);
    if (tlp_aw_end[port].exists(index)) return tlp_aw_end[port][index];
    return 0;
  endfunction

  // DRIVERS
  function automatic void setup_windows(input int max_burst, input bit strict);
    glb = '0;
    glb.max_burst = 2'(max_burst);
    glb.strict_order = strict;
    // Window 0 and a larger window 2 over the same base: the lower one wins
    glb.in_win[0] = '{enable: 1'b1, size_log2: 6'd32, base: 64'h0000_0001_0000_0000,
                      translation: 64'h0000_0040_0000_3000};
    glb.in_win[2] = '{enable: 1'b1, size_log2: 6'd33, base: 64'h0000_0000_0000_0000,
                      translation: 64'h0000_0080_0000_0000};
    glb.in_win[1] = '{enable: 1'b1, size_log2: 6'd28, base: 64'h0000_0000_1000_0000,
                      translation: 64'h0000_00C0_0010_0000};
    glb.in_win[3] = '{enable: 1'b0, size_log2: 6'd12, base: 64'h0000_0000_2000_0000,
                      translation: 64'h0000_0100_0000_0000};
  endfunction

  // Addresses of port p: port 0 in windows 0 and 2, port 1 in window 1,
  // and some misses for both
  function automatic logic [63:0] pick_addr(input int port, input int len_dw, input bit allow_miss);
    logic [63:0] a;
    int r;
    r = $urandom % 100;
    if (allow_miss && r < 5) begin
      a = 64'h0000_0010_3000_0000 + 64'(port) * 64'h100_0000;
    end else if (port == 0) begin
      a = (r < 60) ? 64'h0000_0001_0000_0000 : 64'h0000_0000_4000_0000;
    end else begin
      a = 64'h0000_0000_1000_0000;
    end
    a += 64'($urandom % 64) << 12;
    a += 64'(($urandom % 1024) * 4);
    // stay inside the 4 KB page
    if ((a % 4096) + 64'(4 * len_dw) > 4096) a = a - (a % 4096) + 64'(4096 - 4 * len_dw);
    return a;
  endfunction

  task automatic random_tlps(input int port, input int count, input bit allow_miss,
                             input int pace, input bit strict);
    for (int n = 0; n < count; n++) begin
      int len;
      logic [3:0] fbe;
      logic [3:0] lbe;
      int r;
      r = $urandom % 100;
      if (r < 10) len = 1;
      else if (r < 20) len = 2;
      else if (r < 60) len = 1 + $urandom % 32;
      else len = 1 + $urandom % 128;
      if (len == 1) begin
        fbe = ($urandom % 10 == 0) ? 4'h0 : 4'(1 + $urandom % 15);
        lbe = 4'h0;
      end else if (len == 2) begin
        fbe = 4'(1 + $urandom % 15);
        lbe = 4'(1 + $urandom % 15);
      end else begin
        fbe = 4'hF << ($urandom % 4);
        lbe = 4'hF >> ($urandom % 4);
      end
      send_tlp(port, pick_addr(port, len, allow_miss), len, fbe, lbe, $urandom % 4 == 0,
               $urandom % 5 == 0, 16'h0100 + 16'(port) * 16'h10 + 16'($urandom % 4), strict,
               pace);
    end
  endtask

  task automatic random_msis(input int port, input int count);
    for (int n = 0; n < count; n++) begin
      int pulses_before;
      repeat (20 + $urandom % 200) @(negedge clk);
      pulses_before = msi_b_pulses[port];
      send_msi(port, 64'h0000_0200_0000_0000 + 64'(port) * 64'h1000 + 64'(n) * 64, $urandom % 16,
               $urandom, 16'h00F0 + 16'(port));
      // one MSI outstanding at a time, as tdy_msg does
      while (msi_b_pulses[port] == pulses_before) @(negedge clk);
    end
  endtask

  // MSIs back to back
  task automatic msi_stream(input int port, input int count);
    for (int n = 0; n < count; n++) begin
      repeat ($urandom % 4) @(negedge clk);
      send_msi(port, 64'h0000_0200_0000_8000 + 64'(port) * 64'h1000 + 64'(n) * 64, $urandom % 16,
               $urandom, 16'h00F0 + 16'(port));
    end
  endtask

  task automatic random_reads(input int port, input int count);
    for (int n = 0; n < count; n++) begin
      repeat ($urandom % 30) @(negedge clk);
      r_exp[port].push_back(1);
      ar[port] = '{slot: 7'(port + 5), addr: 64'h1000 * 64'(n), len: 8'($urandom % 8), cache: 4'd3,
                   user: 16'h1};
      ar_exp[port].push_back(ar[port]);
      ar_valid[port] = 1'b1;
      do @(posedge clk); while (!ar_ready[port]);
      ar_sent[port] += int'(ar[port].len) + 1;
      @(negedge clk);
      ar_valid[port] = 1'b0;
    end
  endtask

  task automatic wait_idle(input int limit);
    int n;
    n = 0;
    while (!(idle == '1 && awq.size() == 0 && bq[0].size() == 0 && bq[1].size() == 0
             && !m_bvalid && arq_id.size() == 0 && !m_rvalid) && n < limit) begin
      @(negedge clk);
      n++;
    end
    repeat (10) @(negedge clk);
    check(idle == '1, "ports not idle at the end");
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    hw_valid = '0;
    msi_valid = '0;
    ar_valid = '0;
    dl_up = '1;
    contained = '0;
    for (int p = 0; p < NPORTS; p++) begin
      tlps[p].delete();
      exp_bursts[p].delete();
      msis[p].delete();
      exp_ca[p].delete();
      exp_ur[p].delete();
      seen_ca[p].delete();
      seen_ur[p].delete();
      tlp_aw_end[p].delete();
      r_exp[p].delete();
      ar_exp[p].delete();
      issue_seq[p] = 0;
      retire_ptr[p] = 0;
      msi_next_aw[p] = 0;
      msi_aw_pulses[p] = 0;
      msi_b_pulses[p] = 0;
      b_count[p] = 0;
      aw_count[p] = 0;
      ar_sent[p] = 0;
      r_seen[p] = 0;
      for (int s = 0; s < 64; s++) slot_done[p][s] = 1'b0;
    end
    mem.delete();
    exp_mem.delete();
    awq.delete();
    bq[0].delete();
    bq[1].delete();
    arq_id.delete();
    arq_beats.delete();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // Final comparison of memory, retirement and logs against the model
  task automatic final_checks(input bit full_tlps);
    int diffs;
    diffs = 0;
    foreach (exp_mem[a]) begin
      if (!mem.exists(a) || mem[a] !== exp_mem[a]) begin
        diffs++;
        if (diffs < 5) check(0, $sformatf("memory byte %h expected %h seen %h", a, exp_mem[a],
                                          mem.exists(a) ? mem[a] : 8'hxx));
      end
    end
    foreach (mem[a]) begin
      if (!exp_mem.exists(a)) begin
        diffs++;
        if (diffs < 5) check(0, $sformatf("memory byte %h written, not expected", a));
      end
    end
    for (int p = 0; p < NPORTS; p++) begin
      check(retire_ptr[p] == issue_seq[p], $sformatf("port %0d retired %0d of %0d", p,
                                                     retire_ptr[p], issue_seq[p]));
      if (full_tlps) check(exp_bursts[p].size() == 0, "expected bursts never issued");
      check(msi_aw_pulses[p] == msis[p].size() && msi_b_pulses[p] == msis[p].size(),
            "MSI done pulses");
      for (int i = 0; i < tlps[p].size(); i++) begin
        if (tlps[p][i].berr) exp_ca[p].push_back(tlps[p][i].hdr);
      end
      check(seen_ur[p].size() == exp_ur[p].size(), $sformatf("port %0d UR events %0d expected %0d",
                                                             p, seen_ur[p].size(),
                                                             exp_ur[p].size()));
      for (int i = 0; i < seen_ur[p].size() && i < exp_ur[p].size(); i++) begin
        check(seen_ur[p][i] == exp_ur[p][i], "UR header");
      end
      check(seen_ca[p].size() == exp_ca[p].size(), $sformatf("port %0d CA events %0d expected %0d",
                                                             p, seen_ca[p].size(),
                                                             exp_ca[p].size()));
      for (int i = 0; i < seen_ca[p].size() && i < exp_ca[p].size(); i++) begin
        check(seen_ca[p][i] == exp_ca[p][i], "CA header");
      end
      check(r_seen[p] == ar_sent[p], $sformatf("port %0d R beats %0d expected %0d", p, r_seen[p],
                                               ar_sent[p]));
    end
  endtask

  string only = "";

  function automatic bit selected(input string name);
    return only == "" || only == name;
  endfunction

  function automatic bit start(input string name);
    test_name = name;
    errors = 0;
    return selected(name);
  endfunction

  real tput[NPORTS];

  task automatic paced_stream(input int port);
    longint t0;
    real period;
    period = 280.0 / (0.95 * LINK_BYTES_PER_CYCLE);
    @(negedge clk);
    t0 = cycle;
    for (int n = 0; n < 400; n++) begin
      logic [63:0] a;
      while (real'(cycle - t0) < real'(n) * period) @(negedge clk);
      a = (port == 0 ? 64'h0000_0001_0000_0000 : 64'h0000_0000_1000_0000) + 64'(n) * 256;
      send_tlp(port, a, 64, 4'hF, 4'hF, 1'b0, 1'b0, 16'h0100, 1'b0, 0);
    end
    tput[port] = 400.0 * 280.0 / real'(cycle - t0) / LINK_BYTES_PER_CYCLE;
  endtask

  // Tests named in +known_fail=NAME,NAME,... are listed known failures: they
  // still run and report, but do not fail the bench.
  function automatic bit known_failure();
    string list;
    string name;
    if (!$value$plusargs("known_fail=%s", list)) return 1'b0;
    name = "";
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (name == test_name) return 1'b1;
        name = "";
      end else begin
        name = {name, string'(list[i])};
      end
    end
    return 1'b0;
  endfunction

  task automatic finish();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
      if (known_failure()) $display("  known failure passed: update the known-issues list");
    end else if (known_failure()) begin
      $display("KNOWN FAIL %s: %0d errors", test_name, errors);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", test_name, errors);
    end
  endtask

  // TESTS
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("test=%s", only));
    void'($urandom(seed));
    for (int p = 0; p < NPORTS; p++) begin
      hw_line[p] = '0;
      hw_seq[p] = '0;
      msi_wr[p] = '0;
    end

    // Random TLPs and MSIs under backpressure, each MAX_BURST
    for (int mb = 0; mb < 4; mb++) begin
      if (start($sformatf("random_burst%0d", 64 << mb))) begin
        setup_windows(mb, 1'b0);
        reset_all();
        aw_ready_pct = 60;
        w_ready_pct = 70;
        ar_ready_pct = 50;
        lat_min = 1;
        lat_max = 300;
        slverr_pct = 0;
        fork
          random_tlps(0, 300, 1'b1, 30, 1'b0);
          random_tlps(1, 300, 1'b1, 30, 1'b0);
          random_msis(0, 8);
          random_msis(1, 8);
          random_reads(0, 20);
          random_reads(1, 20);
        join
        wait_idle(50000);
        final_checks(1'b1);
        finish();
      end
    end

    // AXI errors are logged once per TLP with its header
    if (start("slverr")) begin
      setup_windows(2, 1'b0);
      reset_all();
      aw_ready_pct = 80;
      w_ready_pct = 80;
      lat_min = 1;
      lat_max = 50;
      slverr_pct = 10;
      fork
        random_tlps(0, 200, 1'b1, 10, 1'b0);
        random_tlps(1, 200, 1'b0, 10, 1'b0);
      join
      wait_idle(50000);
      final_checks(1'b1);
      finish();
    end

    // Strict write ordering: the first burst of a write without RO waits
    if (start("strict")) begin
      setup_windows(1, 1'b1);
      reset_all();
      aw_ready_pct = 70;
      w_ready_pct = 70;
      lat_min = 1;
      lat_max = 100;
      slverr_pct = 0;
      fork
        random_tlps(0, 150, 1'b0, 10, 1'b1);
        random_tlps(1, 150, 1'b1, 10, 1'b1);
        random_msis(1, 4);
      join
      wait_idle(50000);
      final_checks(1'b1);
      finish();
    end

    // MSIs behind stalled bursts
    // tdy_msg waits for each B, but the write path itself takes the next MSI
    // once the data beat of the last one has left its single data register.
    if (start("msi_behind_bursts")) begin
      setup_windows(3, 1'b0);
      reset_all();
      aw_ready_pct = 100;
      w_ready_pct = 20;
      lat_min = 1;
      lat_max = 50;
      slverr_pct = 0;
      fork
        random_tlps(0, 120, 1'b0, 0, 1'b0);
        random_tlps(1, 120, 1'b0, 0, 1'b0);
        msi_stream(0, 40);
        msi_stream(1, 40);
      join
      wait_idle(50000);
      final_checks(1'b1);
      finish();
    end

    // Link down on port 0 in mid-stream: a prefix reaches memory, every TLP retires
    if (start("link_down")) begin
      setup_windows(2, 1'b0);
      reset_all();
      aw_ready_pct = 70;
      w_ready_pct = 70;
      lat_min = 20;
      lat_max = 200;
      slverr_pct = 0;
      fork
        random_tlps(0, 120, 1'b0, 0, 1'b0);
        random_tlps(1, 200, 1'b0, 10, 1'b0);
        begin
          repeat (600) @(negedge clk);
          dl_up[0] = 1'b0;
        end
      join
      wait_idle(50000);
      final_checks(1'b0);
      check(exp_bursts[1].size() == 0, "port 1 bursts missing");
      finish();
    end

    // Posted-write throughput: 256-byte MemWr offered at 95 % of the link on
    // both ports, 200-cycle write latency, at least 90 % reached
    for (int mb = 2; mb < 4; mb++) begin
      if (start($sformatf("throughput_burst%0d", 64 << mb))) begin
        setup_windows(mb, 1'b0);
        reset_all();
        aw_ready_pct = 100;
        w_ready_pct = 100;
        lat_min = 200;
        lat_max = 200;
        slverr_pct = 0;
        fork
          paced_stream(0);
          paced_stream(1);
        join
        wait_idle(50000);
        final_checks(1'b1);
        for (int p = 0; p < NPORTS; p++) begin
          $display("  port %0d: %.1f %% of link TLP capacity", p, 100.0 * tput[p]);
          check(tput[p] >= 0.90, $sformatf("port %0d reached %.3f of the link", p, tput[p]));
        end
        finish();
      end
    end

    // Line rate: one port, AXI always ready, one line per cycle at the input
    // for every shape and for MAX_BURST 256 and 512 bytes
    for (int mb = 2; mb < 4; mb++) begin
      for (int shape = 0; shape < 5; shape++) begin
        if (start($sformatf("line_rate_burst%0d_shape%0d", 64 << mb, shape))) begin
          int sent;
          int cycles;
          int least;
          setup_windows(mb, 1'b0);
          reset_all();
          aw_ready_pct = 100;
          w_ready_pct = 100;
          lat_min = 20;
          lat_max = 20;
          slverr_pct = 0;
          line_stream(0, shape, 200, sent, cycles, least);
          wait_idle(50000);
          final_checks(1'b1);
          $display("  %0d lines in %0d cycles, bound %0d", sent, cycles, least);
          check(cycles <= least, $sformatf("%0d lines took %0d cycles, above %0d", sent, cycles, least));
          finish();
        end
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "inbound write tests failed");
    $finish;
  end

  // CYCLE WATCHDOG
  tb_watchdog #(.LIMIT(3000000)) u_watchdog (.clk(clk));

endmodule
