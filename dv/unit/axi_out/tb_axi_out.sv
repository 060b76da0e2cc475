// Random self-checking testbench of the outbound AXI subordinate.
module tb_axi_out;
  import tdy_pkg::*;

  localparam int NP = 4;
  localparam int IDW = 8;
  localparam int TRACKS = 256;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int unsigned seed;
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic tick = 1'b0;
  logic [IDW-1:0] awid;
  logic [63:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid = 1'b0;
  logic awready;
  logic [511:0] wdata;
  logic [63:0] wstrb;
  logic wlast;
  logic wvalid = 1'b0;
  logic wready;
  logic [IDW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [IDW-1:0] arid;
  logic [63:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid = 1'b0;
  logic arready;
  logic [IDW-1:0] rid;
  logic [511:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready = 1'b0;
  tdy_glb_ctl_t glb;
  tdy_bridge_cfg_t [NP-1:0] bridge;
  logic [NP-1:0] port_up;
  logic [NP-1:0] contained;
  logic [NP-1:0][TIMER_US_W-1:0] stall_us;
  logic [NP-1:0] txp_valid;
  tdy_tx_line_t [NP-1:0] txp;
  logic [NP-1:0] txp_ready = '0;
  logic [NP-1:0] np_valid;
  tdy_np_req_t [NP-1:0] np;
  logic [NP-1:0] np_ready = '0;
  logic [NP-1:0] rsp_valid = '0;
  tdy_np_rsp_t [NP-1:0] rsp;
  logic [NP-1:0] free_valid;
  logic [NP-1:0][5:0] free_base;
  logic [NP-1:0][3:0] free_count;
  logic [NP-1:0] cbuf_rd;
  logic [NP-1:0][5:0] cbuf_addr;
  logic [NP-1:0][511:0] cbuf_data;
  logic [NP-1:0] lcfg_valid;
  tdy_lcfg_req_t [NP-1:0] lcfg;
  logic [NP-1:0] lcfg_ready = '0;
  logic [NP-1:0] lcfg_rsp_valid = '0;
  logic [NP-1:0][31:0] lcfg_rdata;

  tdy_axi_out #(
    .NUM_PORTS(NP),
    .S_ID_W(IDW),
    .TRACK_ENTRIES(TRACKS)
  ) dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_tick_1us(tick),
    .i_s_awid(awid),
    .i_s_awaddr(awaddr),
    .i_s_awlen(awlen),
    .i_s_awsize(awsize),
    .i_s_awburst(awburst),
    .i_s_awlock(1'b0),
    .i_s_awcache(4'd0),
    .i_s_awprot(3'd0),
    .i_s_awvalid(awvalid),
    .o_s_awready(awready),
    .i_s_wdata(wdata),
    .i_s_wstrb(wstrb),
    .i_s_wlast(wlast),
    .i_s_wvalid(wvalid),
    .o_s_wready(wready),
    .o_s_bid(bid),
    .o_s_bresp(bresp),
    .o_s_bvalid(bvalid),
    .i_s_bready(bready),
    .i_s_arid(arid),
    .i_s_araddr(araddr),
    .i_s_arlen(arlen),
    .i_s_arsize(arsize),
    .i_s_arburst(arburst),
    .i_s_arlock(1'b0),
    .i_s_arcache(4'd0),
    .i_s_arprot(3'd0),
    .i_s_arvalid(arvalid),
    .o_s_arready(arready),
    .o_s_rid(rid),
    .o_s_rdata(rdata),
    .o_s_rresp(rresp),
    .o_s_rlast(rlast),
    .o_s_rvalid(rvalid),
    .i_s_rready(rready),
    .i_glb_ctl(glb),
    .i_bridge(bridge),
    .i_port_up(port_up),
    .i_port_contained(contained),
    .i_tx_stall_us(stall_us),
    .o_txp_valid(txp_valid),
    .o_txp(txp),
    .i_txp_ready(txp_ready),
    .o_np_valid(np_valid),
    .o_np(np),
    .i_np_ready(np_ready),
    .i_tag_free(~np_block),
    .i_rsp_valid(rsp_valid),
    .i_rsp(rsp),
    .o_line_free_valid(free_valid),
    .o_line_free_base(free_base),
    .o_line_free_count(free_count),
    .o_cbuf_rd(cbuf_rd),
    .o_cbuf_addr(cbuf_addr),
    .i_cbuf_data(cbuf_data),
    .o_lcfg_valid(lcfg_valid),
    .o_lcfg(lcfg),
    .i_lcfg_ready(lcfg_ready),
    .i_lcfg_rsp_valid(lcfg_rsp_valid),
    .i_lcfg_rdata(lcfg_rdata)
  );

  // CHECK HELPERS
  function automatic void fail(input string msg);
    errors++;
    if (errors < 20) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // TEST CONFIGURATION
  localparam logic [63:0] AXI_MEM32 = 64'h0000_0040_0000_0000;
  localparam logic [63:0] AXI_MEM64 = 64'h0000_0050_0000_0000;
  localparam logic [63:0] AXI_IO = 64'h0000_0060_0000_0000;
  localparam logic [63:0] AXI_CFG = 64'h0000_0070_0000_0000;
  localparam logic [63:0] PREF_TRANS = 64'h0000_0080_0000_0000;

  bit [NP-1:0] np_block = '0;  // hold a port's tdy_tag without tags
  bit [NP-1:0] rsp_hold = '0;  // a port's device stops answering
  int p_rready = 100;
  int p_bready = 100;
  int p_txp = 100;
  bit [NP-1:0] txp_hold = '0;  // a port's posted queue takes nothing
  int p_np = 100;
  int rsp_delay_max = 40;
  int crowd_port = -1;  // every random request goes to this port

  function automatic logic [31:0] mem_base(int p);
    return 32'h1000_0000 + 32'(p) * 32'h0100_0000;
  endfunction

  function automatic logic [63:0] pref_base(int p);
    return PREF_TRANS + 64'(p) * 64'h1_0000_0000;
  endfunction

  task automatic setup_config(input bit randomize_modes);
    glb = '0;
    glb.out_win[0].win_type = WIN_MEM;
    glb.out_win[0].size_log2 = 6'd32;
    glb.out_win[0].base = AXI_MEM32;
    glb.out_win[0].translation = 64'h0;
    glb.out_win[1].win_type = WIN_MEM;
    glb.out_win[1].size_log2 = 6'd36;
    glb.out_win[1].base = AXI_MEM64;
    glb.out_win[1].translation = PREF_TRANS;
    glb.out_win[2].win_type = WIN_IO;
    glb.out_win[2].size_log2 = 6'd16;
    glb.out_win[2].base = AXI_IO;
    glb.out_win[3].win_type = WIN_CFG;
    glb.out_win[3].size_log2 = 6'd28;
    glb.out_win[3].base = AXI_CFG;
    glb.root_bus = 8'd0;
    glb.ecam_bus_last = 8'h7F;
    glb.ur_cfg_slverr = randomize_modes ? 1'($urandom_range(0, 1)) : 1'b0;
    glb.ur_mem_slverr = randomize_modes ? 1'($urandom_range(0, 1)) : 1'b1;
    for (int p = 0; p < NP; p++) begin
      bridge[p] = '0;
      bridge[p].mem_en = randomize_modes ? ($urandom_range(0, 7) != 0) : 1'b1;
      bridge[p].io_en = 1'b1;
      bridge[p].sec_bus = 8'(1 + p * 16);
      bridge[p].sub_bus = 8'(1 + p * 16 + 15);
      bridge[p].mem_base = mem_base(p);
      bridge[p].mem_limit = mem_base(p) + 32'h00FF_FFFF;
      bridge[p].pref_base = pref_base(p);
      bridge[p].pref_limit = pref_base(p) + 64'h0000_0000_FFFF_FFFF;
      bridge[p].io_base = 32'h1000 * 32'(p + 1);
      bridge[p].io_limit = 32'h1000 * 32'(p + 1) + 32'hFFF;
      bridge[p].mrrs = randomize_modes ? 3'($urandom_range(0, 5)) : 3'd2;
      bridge[p].mps = randomize_modes ? 3'($urandom_range(0, 3)) : 3'd2;
      bridge[p].ari_fwd_en = randomize_modes ? ($urandom_range(0, 3) == 0) : 1'b0;
      port_up[p] = randomize_modes ? ($urandom_range(0, 5) != 0) : 1'b1;
      contained[p] = randomize_modes ? ($urandom_range(0, 7) == 0) : 1'b0;
      stall_us[p] = '0;
    end
  endtask

  // REFERENCE DECODE
  localparam int K_MEM = 0, K_IO = 1, K_CFG0 = 2, K_CFG1 = 3, K_LOCAL = 4, K_ANSWER = 5;

  typedef struct {
    int kind;
    int port;
    bit cfg_class;
    logic [1:0] resp;
    bit ones;
    logic [63:0] taddr;
  } dec_t;

  function automatic dec_t ur_answer(bit cfg_class);
    dec_t d;
    bit mode;
    d.kind = K_ANSWER;
    d.port = 0;
    d.cfg_class = cfg_class;
    mode = cfg_class ? glb.ur_cfg_slverr : glb.ur_mem_slverr;
    d.resp = mode ? 2'b10 : 2'b00;
    d.ones = !mode;
    d.taddr = '0;
    return d;
  endfunction

  function automatic dec_t ref_decode(logic [63:0] addr, int len, int size, int burst);
    dec_t d;
    int w = -1;
    bit one_dw;
    logic [63:0] taddr;
    int bus, dev, fn;
    d.kind = K_ANSWER;
    d.port = 0;
    d.cfg_class = 0;
    d.resp = 2'b00;
    d.ones = 0;
    d.taddr = '0;
    for (int i = 7; i >= 0; i--) begin
      if (glb.out_win[i].win_type != WIN_OFF &&
          (addr >> glb.out_win[i].size_log2) == (glb.out_win[i].base >> glb.out_win[i].size_log2))
        w = i;
    end
    if (w < 0) begin
      d.resp = 2'b11;
      return d;
    end
    taddr = addr - glb.out_win[w].base + {glb.out_win[w].translation[63:12], 12'h0};
    d.taddr = taddr;
    d.cfg_class = (glb.out_win[w].win_type == WIN_CFG);
    if (burst == 2 || burst == 3 || (burst == 0 && len != 0)) begin
      d.resp = 2'b10;
      d.kind = K_ANSWER;
      return d;
    end
    one_dw = (len == 0) && (size <= 2);
    if (glb.out_win[w].win_type == WIN_MEM) begin
      d.kind = -1;
      for (int p = NP - 1; p >= 0; p--) begin
        bit hit32, hit64;
        hit32 = taddr < 64'h1_0000_0000 && taddr[31:0] >= bridge[p].mem_base &&
          taddr[31:0] <= bridge[p].mem_limit;
        hit64 = taddr >= bridge[p].pref_base && taddr <= bridge[p].pref_limit;
        if (bridge[p].mem_en && (hit32 || hit64)) begin
          d.kind = K_MEM;
          d.port = p;
        end
      end
      if (d.kind < 0) return ur_answer(0);
    end else if (glb.out_win[w].win_type == WIN_IO) begin
      if (!one_dw) begin
        d.kind = K_ANSWER;
        d.resp = 2'b10;
        return d;
      end
      d.kind = -1;
      for (int p = NP - 1; p >= 0; p--) begin
        if (bridge[p].io_en && taddr < 64'h1_0000_0000 && taddr[31:0] >= bridge[p].io_base &&
            taddr[31:0] <= bridge[p].io_limit) begin
          d.kind = K_IO;
          d.port = p;
        end
      end
      if (d.kind < 0) return ur_answer(0);
    end else begin
      if (!one_dw) begin
        d.kind = K_ANSWER;
        d.resp = 2'b10;
        return d;
      end
      bus = int'(taddr[27:20]);
      dev = int'(taddr[19:15]);
      fn = int'(taddr[14:12]);
      if (bus < glb.root_bus || bus > glb.ecam_bus_last) return ur_answer(1);
      if (bus == glb.root_bus) begin
        if (dev < NP && fn == 0) begin
          d.kind = K_LOCAL;
          d.port = dev;
          return d;
        end
        return ur_answer(1);
      end
      d.kind = -1;
      for (int p = NP - 1; p >= 0; p--) begin
        if (d.kind < 0 && bus == bridge[p].sec_bus) begin
          d.port = p;
          d.kind = (dev == 0 || bridge[p].ari_fwd_en) ? K_CFG0 : -2;
        end
      end
      if (d.kind == -2) return ur_answer(1);
      if (d.kind < 0) begin
        for (int p = NP - 1; p >= 0; p--) begin
          if (bus > bridge[p].sec_bus && bus <= bridge[p].sub_bus) begin
            d.kind = K_CFG1;
            d.port = p;
          end
        end
      end
      if (d.kind < 0) return ur_answer(1);
    end
    if (contained[d.port]) begin
      d.kind = K_ANSWER;
      d.resp = 2'b10;
      d.ones = 0;
      return d;
    end
    if (!port_up[d.port]) return ur_answer(d.cfg_class);
    return d;
  endfunction

  // REFERENCE HEADERS
  function automatic tdy_tlp_hdr_t ref_hdr(int kind, int port, logic [63:0] a, int len_dw,
                                           logic [3:0] fbe, logic [3:0] lbe, bit data);
    logic [31:0] dw0, dw1, dw2, dw3;
    bit four;
    logic [4:0] typ;
    four = (kind == K_MEM) && (a[63:32] != 0);
    typ = (kind == K_MEM) ? 5'b00000 : (kind == K_IO) ? 5'b00010 :
      (kind == K_CFG0) ? 5'b00100 : 5'b00101;
    dw0 = {1'b0, data, four, typ, 14'd0, 10'(len_dw)};
    dw1 = {glb.root_bus, 5'(port), 3'd0, 8'd0, lbe, fbe};
    dw3 = 32'd0;
    if (kind == K_CFG0 || kind == K_CFG1) begin
      dw2 = {a[27:20], a[19:15], a[14:12], 4'd0, a[11:8], a[7:2], 2'b00};
    end else if (four) begin
      dw2 = a[63:32];
      dw3 = {a[31:2], 2'b00};
    end else begin
      dw2 = {a[31:2], 2'b00};
    end
    return {dw0, dw1, dw2, dw3};
  endfunction

  // MEMORY AND STATUS MODELS
  function automatic logic [7:0] mem_byte(int port, logic [63:0] a);
    logic [31:0] h;
    h = a[31:0] * 32'h9E37_79B1 ^ a[63:32] ^ (32'(port) << 13);
    return h[23:16] ^ h[7:0];
  endfunction

  // Status of a request, a function of what was asked so both sides agree
  function automatic tdy_rsp_status_e req_status(int port, logic [63:0] dw_addr, bit vid);
    logic [31:0] h;
    h = (dw_addr[31:0] * 32'h2545_F491) ^ (32'(port) * 32'h51) ^ 32'(dw_addr[63:32]);
    h = h ^ (h >> 15);
    if (vid && h[6:5] == 2'd0) return RSP_CRS_VISIBLE;
    case (h[4:0])
      5'd0: return RSP_UR;
      5'd1: return RSP_CA;
      5'd2: return RSP_TIMEOUT;
      5'd3: return RSP_POISONED;
      5'd4: return RSP_MALFORMED;
      5'd5: return RSP_CONTAINED;
      default: return RSP_OK;
    endcase
  endfunction

  function automatic logic [31:0] lcfg_word(int port, int dw);
    return 32'hC0DE_0000 ^ (32'(port) << 12) ^ 32'(dw) * 32'h101;
  endfunction

  // EXPECTATIONS
  typedef struct {
    logic [511:0] data;
    logic [63:0] mask;
    logic [1:0] resp;
    bit last;
    int read;  // serial of its read in the share model
    int entry;  // share entry whose split ends at this beat, or -1
    bit open;  // the read may also be refused
  } rbeat_t;

  rbeat_t exp_r[int][$];  // per ID, beats in order
  typedef struct {
    logic [1:0] resp;
    string np_key;  // non-posted write
    int np_port;
    bit may_refuse;  // its port's slots or all slots may be held, or it may expire
  } bexp_t;
  bexp_t exp_b[int][$];
  int np_refused = 0;
  // Non-posted writes that may hold a slot, counted from W until B
  localparam int NP_SLOTS = 16;
  localparam int NP_PORT_SLOTS = 4;
  int np_held[NP];
  int np_held_all = 0;
  longint b_cycle[int];
  int exp_np[string];  // expected non-posted requests per port and header
  typedef struct {
    tdy_tlp_hdr_t hdr;
    int n;
    logic [31:0] dw[$];
  } exp_tlp_t;
  exp_tlp_t exp_txp[NP][$];
  int txp_line[NP];  // line of the TLP at the head of exp_txp
  tdy_lcfg_req_t exp_lwr[$];
  int exp_lwr_port[$];
  int outstanding_r = 0;
  string last_np_key;
  int seen[string];  // stimulus coverage
  int outstanding_b = 0;

  function automatic string np_key(int port, tdy_tlp_hdr_t hdr, int lines, int lane, bit is_cfg,
                                   bit vid, logic [31:0] data);
    return $sformatf("%0d %032h %0d %0d %0d %0d %08h", port, hdr, lines, lane, is_cfg, vid, data);
  endfunction

  // READ SHARE MODEL
  // The splitter decides a refusal some cycles after the AR, and entries may
  // leave in between, so the test keeps two counts. share_held counts every
  // entry that may still be held at the AR: a split from its AR to its last R
  // beat, and the last split of a read until the refused or undecided reads
  // of its ID that may be queued behind it have ended. A read that fits under
  // it must be taken. Any other read is open and may be refused, but it may
  // be taken only if it also fits over the entries of earlier taken reads
  // whose splits had not ended by its first request or R beat.
  localparam int PORT_SHARE = 96;  // 64 tags and one 4 KB burst of 128-byte splits
  localparam int AR_MODEL = 0, AR_TAKEN = 1, AR_REFUSED = 2;
  localparam int READ_TAKEN = 0, READ_REFUSED = 1, READ_OPEN = 2, READ_EITHER = 3;

  typedef struct {
    int port;
    int read;
    bit done;  // its split's last beat seen
  } share_entry_t;

  typedef struct {
    int id;
    int port;
    int splits;
    int state;
    int lower;  // entries of earlier taken reads at its first request or R beat
    bit sent;  // a request that only this read can have sent was seen
    bit may_take;
    bit may_refuse;
    string keys[$];  // requests of an open read
    int entries[$];
    int leaving[$];  // entries that leave at its last beat
  } share_read_t;

  share_entry_t share_entry[int];
  share_read_t share_read[int];
  int share_next_entry = 0;
  int share_next_read = 0;
  int share_held[NP];
  int id_tail[int];  // newest read of an ID still streaming
  int share_opened = 0;
  int share_refused = 0;
  int share_either = 0;
  // Requests of open reads are not matched to a read, only counted by header
  int open_keys[string];  // headers of undecided open reads
  int np_slack[string];  // open reads that could not be told apart on R
  int np_owed[string];  // requests seen beyond the expected ones

  function automatic void count_add(ref int counts[string], input string k, input int n);
    if (counts.exists(k)) n += counts[k];
    if (n == 0) counts.delete(k);
    else counts[k] = n;
  endfunction

  function automatic int count_of(ref int counts[string], input string k);
    return counts.exists(k) ? counts[k] : 0;
  endfunction

  function automatic void share_release(int e);
    if (share_entry.exists(e)) begin
      share_held[share_entry[e].port]--;
      share_entry.delete(e);
    end
  endfunction

  // Entries of earlier taken reads that are certainly still held
  function automatic int share_lower(int s);
    int n = 0;
    foreach (share_entry[e]) begin
      if (share_entry[e].port == share_read[s].port && !share_entry[e].done &&
          share_entry[e].read < s && share_read.exists(share_entry[e].read) &&
          (share_read[share_entry[e].read].state == READ_TAKEN ||
           share_read[share_entry[e].read].sent))
        n++;
    end
    return n;
  endfunction

  // A read that takes entries ends the chain of its ID, a read that may be
  // refused moves the chain behind itself
  function automatic int share_add_read(int id, int port, int splits, bit tlp, int how);
    int s;
    int tail;
    s = share_next_read++;
    share_read[s].id = id;
    share_read[s].port = port;
    share_read[s].splits = splits;
    share_read[s].lower = -1;
    share_read[s].sent = 0;
    share_read[s].may_take = 1;
    share_read[s].may_refuse = 1;
    if (!tlp) begin
      share_read[s].state = READ_TAKEN;
    end else if (how == AR_TAKEN) begin
      check(share_held[port] + splits <= PORT_SHARE, $sformatf(
            "read of ID %0d expected taken with %0d entries of port %0d's share held, %0d splits",
            id, share_held[port], port, splits));
      share_read[s].state = READ_TAKEN;
    end else if (how == AR_REFUSED) begin
      check(share_held[port] + splits > PORT_SHARE, $sformatf(
            "read of ID %0d expected refused with %0d entries of port %0d's share held, %0d splits",
            id, share_held[port], port, splits));
      share_read[s].state = READ_REFUSED;
    end else if (share_held[port] + splits <= PORT_SHARE) begin
      share_read[s].state = READ_TAKEN;
    end else begin
      share_read[s].state = READ_OPEN;
      share_opened++;
    end
    if (tlp && share_read[s].state != READ_REFUSED) begin
      for (int i = 0; i < splits; i++) begin
        int e = share_next_entry++;
        share_entry[e].port = port;
        share_entry[e].read = s;
        share_entry[e].done = 0;
        share_read[s].entries.push_back(e);
      end
      share_held[port] += splits;
    end

    tail = id_tail.exists(id) ? id_tail[id] : -1;
    if (tail >= 0 && tlp && share_read[s].state != READ_TAKEN) begin
      share_read[s].leaving = share_read[tail].leaving;
      share_read[tail].leaving.delete();
    end
    if (tlp && share_read[s].state != READ_REFUSED)
      share_read[s].leaving.push_back(share_read[s].entries[splits-1]);
    id_tail[id] = s;
    return s;
  endfunction

  function automatic void share_split_end(int s, int e);
    if (!share_entry.exists(e)) return;
    share_entry[e].done = 1;
    if (e != share_read[s].entries[share_read[s].splits-1]) share_release(e);
  endfunction

  // One beat of an open read, compared with its answer and with a refusal
  function automatic void share_open_beat(rbeat_t b, logic [1:0] resp, logic [511:0] data,
                                          bit last);
    bit as_taken = (resp == b.resp);
    bit as_refused = (resp == 2'b10);
    int s = b.read;
    for (int k = 0; k < 64; k++) begin
      if (b.mask[k] && data[8*k+:8] !== b.data[8*k+:8]) as_taken = 0;
      if (b.mask[k] && data[8*k+:8] !== 8'h00) as_refused = 0;
    end
    if (share_read[s].lower < 0) share_read[s].lower = share_lower(s);
    check(last == b.last, $sformatf("R id %0d last %0d expected %0d", share_read[s].id, last,
                                    b.last));
    if (share_read[s].may_take && !as_taken && share_read[s].may_refuse && !as_refused)
      fail($sformatf("R id %0d resp %0d is neither the answer of the read nor a refusal",
                     share_read[s].id, resp));
    share_read[s].may_take &= as_taken;
    share_read[s].may_refuse &= as_refused;
  endfunction

  // The last beat decides an open read. A refused one must not have sent its
  // requests, and one that R cannot tell apart may have sent them.
  function automatic void share_read_end(int s);
    int id = share_read[s].id;
    if (share_read[s].state == READ_OPEN) begin
      if (share_read[s].may_take && (share_read[s].sent || !share_read[s].may_refuse)) begin
        share_read[s].state = READ_TAKEN;
        check(share_read[s].lower + share_read[s].splits <= PORT_SHARE, $sformatf(
              "read of ID %0d taken with %0d entries of port %0d's share held, %0d splits", id,
              share_read[s].lower, share_read[s].port, share_read[s].splits));
        foreach (share_read[s].keys[i]) begin
          string k = share_read[s].keys[i];
          count_add(open_keys, k, -1);
          if (count_of(np_owed, k) > 0) count_add(np_owed, k, -1);
          else count_add(exp_np, k, 1);
        end
      end else begin
        share_read[s].state = share_read[s].may_take ? READ_EITHER : READ_REFUSED;
        if (share_read[s].may_take) share_either++;
        else share_refused++;
        foreach (share_read[s].keys[i]) begin
          string k = share_read[s].keys[i];
          count_add(open_keys, k, -1);
          if (share_read[s].may_take) count_add(np_slack, k, 1);
          if (count_of(np_owed, k) > count_of(open_keys, k) + count_of(np_slack, k)) begin
            fail($sformatf("refused read of ID %0d sent request %s", id, k));
            count_add(np_owed, k, -1);
          end
        end
        if (share_read[s].state == READ_REFUSED)
          foreach (share_read[s].entries[i]) share_release(share_read[s].entries[i]);
      end
    end
    foreach (share_read[s].leaving[i]) share_release(share_read[s].leaving[i]);
    if (id_tail.exists(id) && id_tail[id] == s) id_tail.delete(id);
    share_read.delete(s);
  endfunction

  // The one open read that expects this request was taken
  function automatic void share_sent(string k);
    foreach (share_read[s]) begin
      if (share_read[s].state == READ_OPEN && !share_read[s].sent) begin
        foreach (share_read[s].keys[i]) begin
          if (share_read[s].keys[i] == k) begin
            share_read[s].sent = 1;
            if (share_read[s].lower < 0) share_read[s].lower = share_lower(s);
            return;
          end
        end
      end
    end
  endfunction

  // A request that no taken read expects belongs to an open read
  function automatic bit np_expected(string k);
    if (count_of(exp_np, k) > 0) begin
      count_add(exp_np, k, -1);
      return 1;
    end
    if (count_of(np_owed, k) < count_of(open_keys, k) + count_of(np_slack, k)) begin
      count_add(np_owed, k, 1);
      if (np_owed[k] == 1 && count_of(open_keys, k) == 1 && count_of(np_slack, k) == 0)
        share_sent(k);
      return 1;
    end
    return 0;
  endfunction

  // Once every read has ended, each request of an open read is accounted for
  function automatic void share_settled();
    foreach (np_owed[k])
      check(np_owed[k] <= count_of(np_slack, k), $sformatf("request %s of a refused read", k));
    for (int p = 0; p < NP; p++)
      check(share_held[p] == 0, $sformatf("share model: %0d entries of port %0d still held",
                                          share_held[p], p));
    check(share_entry.size() == 0 && share_read.size() == 0 && open_keys.size() == 0,
          "share model: reads left open");
    np_owed.delete();
    np_slack.delete();
  endfunction

  function automatic void share_clear();
    share_entry.delete();
    share_read.delete();
    id_tail.delete();
    open_keys.delete();
    np_slack.delete();
    np_owed.delete();
    for (int p = 0; p < NP; p++) share_held[p] = 0;
  endfunction

  function automatic logic [1:0] map_status(tdy_rsp_status_e st, bit cfg_class, output bit ones,
                                            output bit crs);
    bit mode;
    mode = cfg_class ? glb.ur_cfg_slverr : glb.ur_mem_slverr;
    ones = 0;
    crs = 0;
    case (st)
      RSP_OK: return 2'b00;
      RSP_UR: begin
        ones = !mode;
        return mode ? 2'b10 : 2'b00;
      end
      RSP_CRS_VISIBLE: begin
        crs = 1;
        return 2'b00;
      end
      default: return 2'b10;
    endcase
  endfunction

  // Expected splits and beats of one read
  // A refused read is answered SLVERR with zero data and sends no request
  task automatic expect_read(int id, logic [63:0] addr, int len, int size, int burst,
                             int how = AR_MODEL);
    dec_t d;
    longint start, aligned, stop, split_size;
    string keys[$];
    longint split_end[$];
    bit tlp;
    int serial, split;
    d = ref_decode(addr, len, size, burst);
    start = longint'(addr[11:0]);
    aligned = start & ~((longint'(1) << size) - 1);
    if (d.kind inside {K_IO, K_CFG0, K_CFG1, K_LOCAL}) stop = aligned + (longint'(1) << size);
    else stop = aligned + longint'(len + 1) * (longint'(1) << size);
    split_size = (bridge[d.port].mrrs >= 2) ? 512 : (128 << bridge[d.port].mrrs);
    seen[$sformatf("read kind %0d resp %0d", d.kind, d.resp)]++;
    if (d.kind == K_MEM && (start / split_size) != ((stop - 1) / split_size)) seen["read multi-split"]++;
    if (d.kind == K_MEM && d.taddr[63:32] != 0) seen["read 4DW"]++;
    if (size < 6 && len > 0) seen["read narrow burst"]++;

    // Requests
    if (d.kind inside {K_MEM, K_IO, K_CFG0, K_CFG1}) begin
      longint s = start;
      while (s < stop) begin
        longint e, ld;
        logic [3:0] fbe, lbe;
        logic [63:0] a;
        bit vid, is_cfg;
        e = (d.kind == K_MEM) ? ((s / split_size) + 1) * split_size : stop;
        if (e > stop) e = stop;
        ld = e - 1;
        fbe = 4'hF << s[1:0];
        lbe = 4'hF >> (3 - ld[1:0]);
        if ((s >> 2) == (ld >> 2)) begin
          fbe = fbe & lbe;
          lbe = 0;
        end
        a = {d.taddr[63:12], 12'(s)};
        is_cfg = d.kind inside {K_CFG0, K_CFG1};
        vid = is_cfg && (s >> 2) == 0 && fbe[1:0] == 2'b11;
        keys.push_back(np_key(d.port, ref_hdr(d.kind, d.port, a, int'((ld >> 2) - (s >> 2) + 1),
                                              fbe, lbe, 0),
                              int'((ld >> 6) - (s >> 6) + 1), int'(s % 64), is_cfg, vid, 0));
        split_end.push_back(e);
        s = e;
      end
    end

    // Share of the port
    tlp = keys.size() != 0;
    serial = share_add_read(id, d.port, keys.size(), tlp, how);
    if (share_read[serial].state == READ_TAKEN) begin
      foreach (keys[i]) exp_np[keys[i]]++;
    end else if (share_read[serial].state == READ_OPEN) begin
      share_read[serial].keys = keys;
      foreach (keys[i]) open_keys[keys[i]]++;
    end else if (share_read[serial].state == READ_REFUSED) begin
      d.kind = K_ANSWER;
      d.resp = 2'b10;
      d.ones = 0;
      split_end.delete();
    end
    split = 0;

    // Beats
    for (int i = 0; i <= len; i++) begin
      rbeat_t b;
      longint ba, lo, hi;
      ba = (i == 0) ? start : aligned + longint'(i) * (longint'(1) << size);
      lo = ba % 64;
      hi = ((ba & ~((longint'(1) << size) - 1)) % 64) + (longint'(1) << size);
      b.mask = '0;
      for (longint k = lo; k < hi; k++) b.mask[k] = 1'b1;
      b.last = (i == len);
      b.data = '0;
      b.read = serial;
      b.open = share_read[serial].state == READ_OPEN;
      b.entry = -1;
      if (split < split_end.size()) begin
        longint next;
        next = aligned + longint'(i + 1) * (longint'(1) << size);
        if (i == len || next >= split_end[split]) begin
          b.entry = share_read[serial].entries[split];
          split++;
        end
      end
      if (d.kind == K_ANSWER) begin
        b.resp = d.resp;
        b.data = d.ones ? '1 : '0;
      end else if (d.kind == K_LOCAL) begin
        b.resp = 2'b00;
        b.data = {16{lcfg_word(d.port, int'(ba >> 2) % 1024)}};
      end else begin
        longint ss;
        bit ones, crs, vid;
        logic [3:0] fbe;
        tdy_rsp_status_e st;
        ss = (d.kind == K_MEM) ? (ba / split_size) * split_size : start;
        if (ss < start) ss = start;
        fbe = 4'hF << ss[1:0];
        if (d.kind != K_MEM) begin
          longint last_byte;
          last_byte = stop - 1;
          fbe = fbe & (4'hF >> (3 - last_byte[1:0]));
        end
        vid = (d.kind inside {K_CFG0, K_CFG1}) && (ss >> 2) == 0 && fbe[1:0] == 2'b11;
        st = req_status(d.port, {d.taddr[63:12], 12'(ss)} >> 2, vid);
        b.resp = map_status(st, d.cfg_class, ones, crs);
        seen[$sformatf("read status %0d", st)]++;
        if (st == RSP_OK) begin
          for (longint k = lo; k < hi; k++)
            b.data[8*k+:8] = mem_byte(d.port, {d.taddr[63:12], 6'(ba >> 6), 6'(k)});
        end else if (crs) begin
          b.data = {{496{1'b1}}, 16'h0001};
        end else begin
          b.data = ones ? '1 : '0;
        end
      end
      exp_r[id].push_back(b);
    end
    outstanding_r++;
  endtask

  // Expected TLPs and B of one write beat; the decode comes from the AW
  task automatic expect_write_beat(dec_t d, logic [63:0] ba, int size, logic [511:0] data,
                                   logic [63:0] strb);
    longint lo, hi;
    logic [63:0] m;
    lo = ba[5:0];
    hi = ((ba[5:0] & ~((longint'(1) << size) - 1))) + (longint'(1) << size);
    m = '0;
    for (longint k = lo; k < hi; k++) m[k] = strb[k];
    seen[$sformatf("write kind %0d", d.kind)]++;
    // Memory writes are expected by expect_mem_burst for the whole burst
    if (d.kind inside {K_IO, K_CFG0, K_CFG1}) begin
      tdy_tlp_hdr_t h;
      int dwi = int'(ba[5:2]);
      h = ref_hdr(d.kind, d.port, {d.taddr[63:12], ba[11:0]}, 1, m[4*dwi+:4], 4'b0, 1);
      last_np_key = np_key(d.port, h, 0, 0, d.kind != K_IO, 0, data[32*dwi+:32]);
      exp_np[last_np_key]++;
    end else if (d.kind == K_LOCAL) begin
      tdy_lcfg_req_t q;
      int dwi = int'(ba[5:2]);
      q = '0;
      q.write = 1;
      q.dw_addr = ba[11:2];
      q.be = m[4*dwi+:4];
      q.wdata = data[32*dwi+:32];
      exp_lwr.push_back(q);
      exp_lwr_port.push_back(d.port);
    end
  endtask

  // Split size of a port: MPS, capped at 512 bytes
  function automatic int split_bytes(int port);
    return 128 << ((bridge[port].mps > 2) ? 2 : bridge[port].mps);
  endfunction

  // Expected MemWr TLPs of a memory write burst. DWs are taken in address
  // order with the strobes of their own beat. A DW continues the open TLP when
  // the previous DW ends at byte 3, this DW starts at byte 0, both are in one
  // beat or in consecutive beats of a burst of 64-byte beats, and this DW does
  // not start a split. Every other DW with a strobe set starts a TLP.
  task automatic expect_mem_burst(dec_t d, logic [63:0] addr, int len, int size,
                                 logic [511:0] data[], logic [63:0] strb[]);
    int split;
    int open_n;
    int open_idx;
    logic [3:0] open_fbe, prev_be;
    logic [31:0] dws[$];
    split = split_bytes(d.port);
    open_n = 0;
    open_idx = 0;
    open_fbe = 0;
    prev_be = 0;
    for (int b = 0; b <= len; b++) begin
      logic [63:0] ba, aligned, m;
      longint lo, hi;
      aligned = addr & ~((64'd1 << size) - 1);
      ba = (b == 0) ? addr : aligned + 64'(b) * (64'd1 << size);
      lo = ba[5:0];
      hi = ((ba[5:0] & ~((longint'(1) << size) - 1))) + (longint'(1) << size);
      m = '0;
      for (longint k = lo; k < hi; k++) m[k] = strb[b][k];
      if (size < 6 && open_n > 0) begin
        close_mem_tlp(d, open_idx, open_n, open_fbe, prev_be, dws);
        open_n = 0;
      end
      for (int dw = 0; dw < 16; dw++) begin
        logic [3:0] be;
        int idx;
        bit go_on;
        be = m[4*dw+:4];
        idx = int'(ba[11:6]) * 16 + dw;
        go_on = open_n > 0 && be != 0 && (prev_be inside {4'hF, 4'hE, 4'hC, 4'h8}) &&
          (be inside {4'hF, 4'h7, 4'h3, 4'h1}) && ((idx * 4) % split != 0);
        if (open_n > 0 && !go_on) begin
          close_mem_tlp(d, open_idx, open_n, open_fbe, prev_be, dws);
          open_n = 0;
        end
        if (be != 0) begin
          if (open_n == 0) begin
            open_idx = idx;
            open_fbe = be;
            dws.delete();
          end
          dws.push_back(data[b][32*dw+:32]);
          open_n++;
        end
        prev_be = be;
      end
    end
    if (open_n > 0) close_mem_tlp(d, open_idx, open_n, open_fbe, prev_be, dws);
  endtask

  task automatic close_mem_tlp(dec_t d, int idx, int n, logic [3:0] fbe, logic [3:0] lbe,
                               logic [31:0] dws[$]);
    exp_tlp_t t;
    t.hdr = ref_hdr(K_MEM, d.port, {d.taddr[63:12], 12'(idx * 4)}, n, fbe, (n == 1) ? 4'b0 : lbe, 1);
    t.n = n;
    t.dw = dws;
    exp_txp[d.port].push_back(t);
    seen[(n == 1) ? "MemWr 1 DW" : (n < 16) ? "MemWr 2 to 15 DW" : (n == 16) ? "MemWr 16 DW" :
      "MemWr 17 DW or more"]++;
    if (n * 4 == split_bytes(d.port)) seen[$sformatf("MemWr full split %0d", n * 4)]++;
    if (idx % 16 != 0 && (idx % 16) + n > 16) seen["MemWr realigned across beats"]++;
    if (n > 1 && lbe != 4'hF) seen["MemWr partial last DW"]++;
  endtask

  function automatic logic [1:0] write_resp(dec_t d, logic [63:0] ba);
    bit ones, crs;
    if (d.kind == K_ANSWER) return d.resp;
    if (d.kind inside {K_IO, K_CFG0, K_CFG1}) begin
      tdy_rsp_status_e st;
      logic [1:0] r;
      st = req_status(d.port, {d.taddr[63:12], ba[11:0]} >> 2, 0);
      r = map_status(st, d.cfg_class, ones, crs);
      return (st == RSP_CRS_VISIBLE) ? 2'b10 : r;
    end
    return 2'b00;
  endfunction

  // STIMULUS
  typedef struct {
    int id;
    logic [63:0] addr;
    int len;
    int size;
    int burst;
  } req_t;

  function automatic req_t random_req(bit is_write);
    req_t r;
    int target;
    int p;
    int max_beats;
    r.id = $urandom_range(0, 3) == 0 ? $urandom_range(0, 255) : $urandom_range(0, 7);
    r.size = $urandom_range(0, 6);
    r.burst = 1;
    p = $urandom_range(0, NP - 1);
    if (crowd_port >= 0) p = crowd_port;
    target = $urandom_range(0, 99);
    if (target < 40) begin
      r.addr = AXI_MEM32 + 64'(mem_base(p)) + 64'($urandom_range(0, 32'h3FFFF));
    end else if (target < 60) begin
      r.addr = AXI_MEM64 + (pref_base(p) - PREF_TRANS) + {$urandom_range(0, 255), 24'h0} +
        64'($urandom_range(0, 32'hFFFFF));
    end else if (target < 68) begin
      r.addr = AXI_IO + 64'(32'h1000 * (p + 1)) + 64'($urandom_range(0, 32'hFFF));
      r.size = $urandom_range(0, 2);
    end else if (target < 88) begin
      int bus, dev;
      case ($urandom_range(0, 5))
        0: bus = 0;
        1, 2: bus = 1 + p * 16;
        3: bus = 2 + p * 16 + $urandom_range(0, 14);
        4: bus = $urandom_range('h70, 'h90);
        default: bus = $urandom_range(0, 255);
      endcase
      dev = $urandom_range(0, 3) == 0 ? $urandom_range(0, 31) : $urandom_range(0, 5);
      r.addr = AXI_CFG + {36'h0, 8'(bus), 5'(dev), 3'($urandom_range(0, 3) == 0),
                          ($urandom_range(0, 1) ? 12'h000 : 12'($urandom_range(0, 4095)))};
      if (bus == 0) r.addr[11:0] = is_write ? 12'($urandom_range(0, 511)) :
        12'($urandom_range(2048, 4095));
      r.size = $urandom_range(0, 2);
    end else if (target < 94) begin
      r.addr = {$urandom, $urandom};
      r.addr[63:44] = '0;
    end else begin
      r.addr = AXI_MEM32 + 64'h0800_0000 + 64'($urandom_range(0, 32'hFFFF));
    end
    if (r.size <= 2 && $urandom_range(0, 1)) r.len = 0;
    else begin
      longint room = 4096 - longint'(r.addr[11:0] & ~((64'd1 << r.size) - 1));
      max_beats = int'(room >> r.size);
      if (max_beats > 256) max_beats = 256;
      r.len = $urandom_range(0, 3) == 0 ? $urandom_range(0, max_beats - 1) :
        $urandom_range(0, (max_beats < 4 ? max_beats : 4) - 1);
    end
    case ($urandom_range(0, 39))
      0: r.burst = 2;
      1: r.burst = 0;
      2: r.burst = 3;
      default: r.burst = 1;
    endcase
    if (r.burst == 0 && $urandom_range(0, 1)) r.len = 0;
    return r;
  endfunction

  function automatic logic [63:0] random_strb();
    logic [63:0] s;
    case ($urandom_range(0, 5))
      0, 1: s = '1;
      2: s = {$urandom, $urandom};
      3: begin
        int a = $urandom_range(0, 63);
        int b = $urandom_range(a, 63);
        s = '0;
        for (int k = a; k <= b; k++) s[k] = 1;
      end
      4: s = '0;
      default: begin
        s = '1;
        for (int k = 0; k < 3; k++) s[$urandom_range(0, 63)] = 0;
      end
    endcase
    return s;
  endfunction

  int n_reads;
  int n_writes;
  bit ar_done;
  bit aw_done;
  typedef struct {
    dec_t d;
    req_t r;
    bexp_t b;
    int id;
    int b_index;
  } aw_rec_t;
  int b_popped[int];
  aw_rec_t aw_q[$];

  bit abort = 0;  // reset in progress, drop the transfer being driven

  task automatic issue_ar(req_t r, int how = AR_MODEL);
    arid = IDW'(r.id);
    araddr = r.addr;
    arlen = 8'(r.len);
    arsize = 3'(r.size);
    arburst = 2'(r.burst);
    arvalid = 1'b1;
    while (!arready && !abort) @(negedge clk);
    if (!abort) begin
      expect_read(r.id, r.addr, r.len, r.size, r.burst, how);
      @(negedge clk);
    end
    arvalid = 1'b0;
  endtask

  task automatic issue_aw(req_t r);
    aw_rec_t rec;
    awid = IDW'(r.id);
    awaddr = r.addr;
    awlen = 8'(r.len);
    awsize = 3'(r.size);
    awburst = 2'(r.burst);
    awvalid = 1'b1;
    while (!awready && !abort) @(negedge clk);
    if (!abort) begin
      rec.r = r;
      rec.d = ref_decode(r.addr, r.len, r.size, r.burst);
      rec.b.resp = write_resp(rec.d, r.addr);
      rec.b.np_key = "";
      rec.b.np_port = 0;
      rec.b.may_refuse = 0;
      rec.id = r.id;
      exp_b[r.id].push_back(rec.b);
      rec.b_index = exp_b[r.id].size() - 1 + b_popped[r.id];
      outstanding_b++;
      aw_q.push_back(rec);
      @(negedge clk);
    end
    awvalid = 1'b0;
  endtask

  // W beats of the oldest AW not yet sent, with the given strobes or random ones.
  // The expected TLPs of the whole burst are queued before its first beat.
  bit w_gaps = 1;
  longint w_times[$];

  task automatic send_w(bit full_strobes);
    aw_rec_t rec;
    logic [63:0] ba;
    logic [63:0] aligned;
    logic [511:0] dt[];
    logic [63:0] st[];
    int mode;
    while (aw_q.size() == 0 && !abort) @(negedge clk);
    if (abort) return;
    rec = aw_q.pop_front();
    ba = rec.r.addr;
    aligned = ba & ~((64'd1 << rec.r.size) - 1);
    dt = new[rec.r.len + 1];
    st = new[rec.r.len + 1];
    mode = full_strobes ? 0 : $urandom_range(0, 9);
    for (int b = 0; b <= rec.r.len; b++) begin
      for (int k = 0; k < 16; k++) dt[b][32*k+:32] = $urandom;
      case (mode)
        0, 1, 2: st[b] = '1;
        3: begin
          st[b] = '1;
          if ($urandom_range(0, 7) == 0) st[b][$urandom_range(0, 63)] = 1'b0;
        end
        default: st[b] = random_strb();
      endcase
    end
    if (rec.d.kind == K_MEM) expect_mem_burst(rec.d, rec.r.addr, rec.r.len, rec.r.size, dt, st);
    for (int b = 0; b <= rec.r.len; b++) begin
      logic [63:0] cur;
      cur = (b == 0) ? ba : aligned + 64'(b) * (64'd1 << rec.r.size);
      last_np_key = "";
      expect_write_beat(rec.d, cur, rec.r.size, dt[b], st[b]);
      if (last_np_key != "") begin
        int idx;
        idx = rec.b_index - b_popped[rec.id];
        exp_b[rec.id][idx].np_key = last_np_key;
        exp_b[rec.id][idx].np_port = rec.d.port;
        exp_b[rec.id][idx].may_refuse = np_held[rec.d.port] >= NP_PORT_SLOTS ||
          np_held_all >= NP_SLOTS || stall_us[rec.d.port] != 0;
        np_held[rec.d.port]++;
        np_held_all++;
      end
      if (w_gaps) repeat ($urandom_range(0, 1)) @(negedge clk);
      wdata = dt[b];
      wstrb = st[b];
      wlast = (b == rec.r.len);
      wvalid = 1'b1;
      while (!wready && !abort) @(negedge clk);
      if (abort) begin
        wvalid = 1'b0;
        return;
      end
      w_times.push_back(cycle);
      @(negedge clk);
      wvalid = 1'b0;
      w_beats++;
    end
  endtask

  int w_beats = 0;

  task automatic run_reads(int n);
    @(negedge clk);
    for (int i = 0; i < n && !abort; i++) begin
      repeat ($urandom_range(0, 3)) @(negedge clk);
      issue_ar(random_req(0));
    end
  endtask

  task automatic run_aw(int n);
    @(negedge clk);
    for (int i = 0; i < n && !abort; i++) begin
      repeat ($urandom_range(0, 3)) @(negedge clk);
      issue_aw(random_req(1));
    end
  endtask

  task automatic run_w(int n);
    @(negedge clk);
    for (int i = 0; i < n && !abort; i++) send_w(0);
  endtask

  // R AND B CHECKS
  always @(negedge clk) begin
    rready <= ($urandom_range(0, 99) < p_rready);
    bready <= ($urandom_range(0, 99) < p_bready);
  end

  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      if (!exp_r.exists(int'(rid)) || exp_r[int'(rid)].size() == 0) begin
        fail($sformatf("unexpected R beat id %0d", rid));
      end else begin
        rbeat_t b;
        b = exp_r[int'(rid)].pop_front();
        if (b.open) begin
          share_open_beat(b, rresp, rdata, rlast);
        end else begin
          check(rresp == b.resp, $sformatf("R id %0d resp %0d expected %0d", rid, rresp, b.resp));
          check(rlast == b.last, $sformatf("R id %0d last %0d expected %0d", rid, rlast, b.last));
          if (rresp == b.resp) begin
            for (int k = 0; k < 64; k++) begin
              if (b.mask[k] && rdata[8*k+:8] !== b.data[8*k+:8]) begin
                fail($sformatf("R id %0d byte %0d is %02h expected %02h", rid, k, rdata[8*k+:8],
                               b.data[8*k+:8]));
                break;
              end
            end
          end
        end
        if (b.entry >= 0) share_split_end(b.read, b.entry);
        if (b.last) begin
          share_read_end(b.read);
          outstanding_r--;
        end
      end
    end
    if (rst_n && bvalid && bready) begin
      if (!exp_b.exists(int'(bid)) || exp_b[int'(bid)].size() == 0) begin
        fail($sformatf("unexpected B id %0d", bid));
      end else begin
        bexp_t e;
        e = exp_b[int'(bid)].pop_front();
        b_popped[int'(bid)]++;
        b_cycle[int'(bid)] = cycle;
        // A refused non-posted write never reached tdy_tag
        if (e.np_key != "" && exp_np.exists(e.np_key)) begin
          // A write whose request never came was refused
          check(bresp == 2'b10 && e.may_refuse, $sformatf(
                "B id %0d resp %0d for a write to port %0d that sent no request and had a slot",
                bid, bresp, e.np_port));
          np_refused++;
          exp_np[e.np_key]--;
          if (exp_np[e.np_key] == 0) exp_np.delete(e.np_key);
        end else begin
          check(bresp == e.resp, $sformatf("B id %0d resp %0d expected %0d", bid, bresp, e.resp));
        end
        if (e.np_key != "") begin
          np_held[e.np_port]--;
          np_held_all--;
        end
        outstanding_b--;
      end
    end
  end

  // POSTED QUEUE MODELS
  int txp_lines_seen[NP];
  int txp_tlps_seen[NP];
  longint txp_times[$];

  always @(negedge clk) begin
    for (int p = 0; p < NP; p++) txp_ready[p] <= ($urandom_range(0, 99) < p_txp) && !txp_hold[p];
  end

  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      if (rst_n && txp_valid[p] && txp_ready[p]) begin
        if (exp_txp[p].size() == 0) begin
          fail($sformatf("unexpected MemWr line on port %0d: %032h", p, txp[p].hdr));
        end else begin
          int lines, li, top;
          li = txp_line[p];
          lines = (exp_txp[p][0].n + 15) / 16;
          check(txp[p].sop == (li == 0) && txp[p].eop == (li == lines - 1),
                $sformatf("port %0d MemWr line %0d of %0d has sop %0d eop %0d", p, li, lines,
                          txp[p].sop, txp[p].eop));
          if (li == 0) begin
            check(txp[p].hdr == exp_txp[p][0].hdr, $sformatf(
                  "port %0d MemWr header %032h expected %032h", p, txp[p].hdr, exp_txp[p][0].hdr));
          end
          top = (exp_txp[p][0].n < 16 * (li + 1)) ? exp_txp[p][0].n : 16 * (li + 1);
          for (int k = 16 * li; k < top; k++) begin
            if (txp[p].data[32*(k%16)+:32] !== exp_txp[p][0].dw[k]) begin
              fail($sformatf("port %0d MemWr DW %0d is %08h expected %08h", p, k,
                             txp[p].data[32*(k%16)+:32], exp_txp[p][0].dw[k]));
              break;
            end
          end
          txp_lines_seen[p]++;
          txp_times.push_back(cycle);
          if (li == 0) txp_tlps_seen[p]++;
          if (li == lines - 1) begin
            void'(exp_txp[p].pop_front());
            txp_line[p] = 0;
          end else begin
            txp_line[p] = li + 1;
          end
        end
      end
    end
  end

  // TAG, COMPLETION AND BUFFER MODEL
  logic [511:0] cbuf[NP][64];
  bit line_busy[NP][64];  // reserved
  bit line_ready[NP][64];  // answered, may be read
  int line_ptr[NP];
  typedef struct {
    longint due;
    tdy_np_rsp_t r;
    bit read;
    logic [63:0] first;
    int n;
  } pend_t;
  pend_t pend[NP][$];
  int frees_expected[string];

  function automatic bit lines_free(int p, int base, int n);
    for (int k = 0; k < n; k++) if (line_busy[p][(base + k) % 64]) return 0;
    return 1;
  endfunction

  always @(negedge clk) begin
    for (int p = 0; p < NP; p++) begin
      bit ok;
      ok = ($urandom_range(0, 99) < p_np);
      if (np_valid[p] && np[p].lines != 0 && !lines_free(p, line_ptr[p], int'(np[p].lines)))
        ok = 0;
      if (np_block[p]) ok = 0;
      np_ready[p] <= ok;
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      // Accept a request
      if (rst_n && np_valid[p] && np_ready[p]) begin
        string k;
        pend_t e;
        tdy_tlp_hdr_t h;
        logic [63:0] a;
        h = np[p].hdr;
        k = np_key(p, h, int'(np[p].lines), int'(np[p].lane), np[p].is_cfg, np[p].vid_read,
                   np[p].data);
        if (!np_expected(k)) fail($sformatf("unexpected NP request %s", k));
        if (h.dw0.typ == TYPE_CFG0 || h.dw0.typ == TYPE_CFG1) a = {36'h0, h.dw2[31:16], h.dw2[11:2], 2'b00};
        else if (h.dw0.fmt[0]) a = {h.dw2, h.dw3};
        else a = {32'h0, h.dw2};
        e.due = cycle + $urandom_range(2, rsp_delay_max);
        e.read = (np[p].lines != 0);
        e.r.track = np[p].track;
        e.r.status = req_status(p, a >> 2, np[p].vid_read);
        e.r.lines = np[p].lines;
        e.r.line_base = 6'(line_ptr[p]);
        e.first = {a[63:6], np[p].lane};
        e.n = 0;
        // Bytes requested
        for (int b = 0; b < 4; b++) if (h.dw1[b]) begin
          e.first[1:0] = 2'(b);
          break;
        end
        if (e.read) begin
          for (int l = 0; l < int'(np[p].lines); l++) line_busy[p][(line_ptr[p] + l) % 64] = 1;
          line_ptr[p] = (line_ptr[p] + int'(np[p].lines)) % 64;
        end
        pend[p].push_back(e);
      end
    end
  end

  // Answers after their delay, the completion data first
  always @(negedge clk) begin
    for (int p = 0; p < NP; p++) begin
      rsp_valid[p] <= 1'b0;
      for (int i = 0; i < pend[p].size(); i++) begin
        if (pend[p][i].due <= cycle && !rsp_hold[p]) begin
          pend_t e;
          e = pend[p][i];
          pend[p].delete(i);
          if (e.read) begin
            for (int l = 0; l < int'(e.r.lines); l++) begin
              int line;
              line = (int'(e.r.line_base) + l) % 64;
              for (int k = 0; k < 64; k++)
                cbuf[p][line][8*k+:8] = mem_byte(p, {e.first[63:6] + 58'(l), 6'(k)});
              line_ready[p][line] = 1;
            end
            frees_expected[$sformatf("%0d %0d %0d", p, e.r.line_base, e.r.lines)]++;
          end
          rsp[p] <= e.r;
          rsp_valid[p] <= 1'b1;
          break;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      if (rst_n && cbuf_rd[p]) begin
        check(line_ready[p][cbuf_addr[p]], $sformatf("port %0d reads line %0d before its answer", p,
                                                      cbuf_addr[p]));
        cbuf_data[p] <= cbuf[p][cbuf_addr[p]];
      end
      if (rst_n && free_valid[p]) begin
        string k;
        k = $sformatf("%0d %0d %0d", p, free_base[p], free_count[p]);
        if (!frees_expected.exists(k)) begin
          fail($sformatf("unexpected line free %s", k));
        end else begin
          frees_expected[k]--;
          if (frees_expected[k] == 0) frees_expected.delete(k);
          for (int l = 0; l < int'(free_count[p]); l++) begin
            line_busy[p][(int'(free_base[p]) + l) % 64] = 0;
            line_ready[p][(int'(free_base[p]) + l) % 64] = 0;
          end
        end
      end
    end
  end

  // ROOT PORT HEADER MODEL
  int lcfg_delay[NP];
  always @(negedge clk) begin
    for (int p = 0; p < NP; p++) begin
      lcfg_ready[p] <= ($urandom_range(0, 2) == 0);
    end
  end

  int lcfg_rsp_due[NP];
  logic [31:0] lcfg_rsp_word[NP];
  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      lcfg_rsp_valid[p] <= 1'b0;
      if (lcfg_rsp_due[p] > 0) begin
        lcfg_rsp_due[p]--;
        if (lcfg_rsp_due[p] == 0) begin
          lcfg_rsp_valid[p] <= 1'b1;
          lcfg_rdata[p] <= lcfg_rsp_word[p];
        end
      end
      if (rst_n && lcfg_valid[p] && lcfg_ready[p]) begin
        if (lcfg[p].write) begin
          if (exp_lwr.size() == 0) fail("unexpected local write");
          else begin
            tdy_lcfg_req_t e;
            int ep;
            e = exp_lwr.pop_front();
            ep = exp_lwr_port.pop_front();
            check(e == lcfg[p] && ep == p, $sformatf("local write port %0d %h expected port %0d %h",
                                                      p, lcfg[p], ep, e));
          end
          lcfg_rsp_due[p] = $urandom_range(1, 4);
          lcfg_rsp_word[p] = 32'hDEAD_BEEF;
        end else begin
          lcfg_rsp_due[p] = $urandom_range(1, 4);
          lcfg_rsp_word[p] = lcfg_word(p, int'(lcfg[p].dw_addr));
        end
      end
    end
  end

  // MAIN
  task automatic drain(int limit);
    int waited = 0;
    while ((outstanding_r != 0 || outstanding_b != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (50) @(posedge clk);
    check(outstanding_r == 0 && outstanding_b == 0,
          $sformatf("drain: %0d reads and %0d writes still open", outstanding_r, outstanding_b));
    if (outstanding_r == 0) share_settled();
  endtask

  task automatic phase(int reads, int writes);
    fork
      run_reads(reads);
      run_aw(writes);
      run_w(writes);
    join
    drain(200000);
  endtask

  string required[] = '{
    "read kind 0 resp 0", "read kind 1 resp 0", "read kind 2 resp 0", "read kind 3 resp 0",
    "read kind 4 resp 0", "read kind 5 resp 0", "read kind 5 resp 2", "read kind 5 resp 3",
    "read multi-split", "read 4DW", "read narrow burst", "read status 0", "read status 1",
    "read status 2", "read status 3", "read status 4", "read status 5", "read status 6",
    "read status 7",
    "write kind 0", "write kind 1", "write kind 2", "write kind 3", "write kind 4",
    "write kind 5", "MemWr 1 DW", "MemWr 16 DW", "MemWr 2 to 15 DW", "MemWr 17 DW or more",
    "MemWr full split 128", "MemWr full split 256", "MemWr full split 512",
    "MemWr realigned across beats", "MemWr partial last DW"
  };

  // LATENCY
  bit lat_on = 0;
  longint t_ar, t_np, t_rsp, t_r, t_aw, t_txp, t_b;

  always @(posedge clk) begin
    if (lat_on) begin
      if (arvalid && arready) t_ar = cycle;
      if (|np_valid && t_np < 0) t_np = cycle;
      if (|rsp_valid && t_rsp < 0) t_rsp = cycle;
      if (rvalid && t_r < 0) t_r = cycle;
      if (awvalid && awready) t_aw = cycle;
      if (|txp_valid && t_txp < 0) t_txp = cycle;
      if (bvalid && t_b < 0) t_b = cycle;
    end
  end

  task automatic lat_clear();
    t_ar = -1;
    t_np = -1;
    t_rsp = -1;
    t_r = -1;
    t_aw = -1;
    t_txp = -1;
    t_b = -1;
  endtask

  // Latencies on an idle unit, bounds as given in the documentation
  task automatic test_latency();
    req_t r;
    setup_config(0);
    lat_on = 1;
    lat_clear();
    @(negedge clk);
    issue_ar(mem_read(9, 2, 0));
    drain(2000);
    $display("latency: AR to o_np_valid %0d, i_rsp_valid to RVALID %0d", t_np - t_ar, t_r - t_rsp);
    check(t_np - t_ar <= 11 && t_r - t_rsp <= 6, "read latency above its documented bound");
    lat_clear();
    r = mem_read(9, 2, 0);
    r.addr = 64'h10;
    @(negedge clk);
    issue_ar(r);
    drain(2000);
    $display("latency: AR to RVALID for DECERR %0d", t_r - t_ar);
    check(t_r - t_ar <= 14, "immediate answer latency above its documented bound");
    lat_clear();
    @(negedge clk);
    fork
      issue_aw(mem_read(9, 2, 0));
      send_w(1);
    join
    drain(2000);
    $display("latency: AW to o_txp_valid %0d, o_txp_valid to BVALID %0d", t_txp - t_aw,
             t_b - t_txp);
    // Single-beat entries back to back: one R beat every other cycle
    begin
      longint first_r, last_r;
      int beats;
      first_r = -1;
      beats = 0;
      fork
        begin
          @(negedge clk);
          for (int i = 0; i < 16; i++) begin
            r = mem_read(20 + i, 0, i);
            r.addr = 64'h10;
            issue_ar(r);
          end
        end
        // Sampled at the falling edge, where valid and ready are stable
        while (beats < 16) begin
          @(negedge clk);
          if (rvalid && rready) begin
            if (first_r < 0) first_r = cycle;
            last_r = cycle;
            beats++;
          end
        end
      join
      drain(2000);
      $display("latency: 16 single-beat reads returned in %0d cycles", last_r - first_r + 1);
      check(last_r - first_r + 1 <= 31, "single-beat reads slower than one every other cycle");
    end
    // Complete single-beat splits of different IDs, held back by RREADY, then
    // streamed without a gap
    begin
      longint first_r, last_r;
      int beats;
      int waited;
      first_r = -1;
      beats = 0;
      waited = 0;
      p_rready = 0;
      @(negedge clk);
      for (int i = 0; i < 16; i++) begin
        r = mem_read(40 + i, 0, i);
        r.addr = 64'h10;
        issue_ar(r);
      end
      repeat (200) @(negedge clk);
      p_rready = 100;
      // Sampled at the rising edge, as the R checker does, because RREADY
      // changes at the falling edge here
      while (beats < 16 && waited < 2000) begin
        @(posedge clk);
        waited++;
        if (rvalid && rready) begin
          if (first_r < 0) first_r = cycle;
          last_r = cycle;
          beats++;
        end
      end
      drain(2000);
      $display("latency: 16 complete single-beat reads streamed in %0d cycles", last_r - first_r + 1);
      check(beats == 16 && last_r - first_r + 1 <= 16,
            "complete single-beat splits of different IDs not streamed back to back");
    end
    check(t_txp - t_aw <= 10 && t_b - t_txp <= 2, "write latency above its documented bound");
    lat_on = 0;
  endtask

  task automatic reset_models();
    exp_r.delete();
    exp_b.delete();
    exp_np.delete();
    b_popped.delete();
    frees_expected.delete();
    exp_lwr.delete();
    exp_lwr_port.delete();
    aw_q.delete();
    outstanding_r = 0;
    outstanding_b = 0;
    share_clear();
    np_held_all = 0;
    for (int p = 0; p < NP; p++) begin
      exp_txp[p].delete();
      np_held[p] = 0;
      txp_line[p] = 0;
      pend[p].delete();
      line_ptr[p] = 0;
      lcfg_rsp_due[p] = 0;
      for (int l = 0; l < 64; l++) begin
        line_busy[p][l] = 0;
        line_ready[p][l] = 0;
      end
    end
  endtask

  function automatic req_t mem_read(int id, int port, int index);
    req_t r;
    r.id = id;
    r.addr = AXI_MEM32 + 64'(mem_base(port)) + 64'(index * 64);
    r.len = 0;
    r.size = 6;
    r.burst = 1;
    return r;
  endfunction

  // Eight lines, four splits at 128-byte MRRS
  function automatic req_t mem_burst(int id, int port, int index);
    req_t r;
    r = mem_read(id, port, 0);
    r.addr = AXI_MEM32 + 64'(mem_base(port)) + 64'h8000 + 64'(index * 512);
    r.len = 7;
    return r;
  endfunction

  // One-DW Type 0 write to device 0 on the port's secondary bus, BAR 0 onwards
  function automatic req_t cfg_write(int id, int port, int index);
    req_t r;
    r.id = id;
    r.addr = AXI_CFG + {36'h0, 8'(1 + port * 16), 5'd0, 3'd0, 12'(16 + 4 * index)};
    r.len = 0;
    r.size = 2;
    r.burst = 1;
    return r;
  endfunction

  // One-DW I/O write inside the port's I/O window
  function automatic req_t io_write(int id, int port, int index);
    req_t r;
    r.id = id;
    r.addr = AXI_IO + 64'(32'h1000 * (port + 1)) + 64'(4 * index);
    r.len = 0;
    r.size = 2;
    r.burst = 1;
    return r;
  endfunction

  // Full-strobe bursts of 64 beats are cut at the split size, and W and the
  // posted queue run at one beat per cycle
  task automatic test_write_stream();
    setup_config(0);
    w_gaps = 0;
    for (int c = 0; c < 3; c++) begin
      req_t r;
      int tlps, lines, want_tlps;
      longint w_span, line_span;
      bridge[1].mps = (c == 0) ? 3'd2 : (c == 1) ? 3'd0 : 3'd1;
      r.id = 60;
      r.size = 6;
      r.burst = 1;
      r.addr = AXI_MEM32 + 64'(mem_base(1)) + 64'h2000 + ((c == 2) ? 64'h24 : 64'h0);
      r.len = (c == 2) ? 62 : 63;
      want_tlps = (c == 0) ? 8 : (c == 1) ? 32 : 16;
      tlps = txp_tlps_seen[1];
      lines = txp_lines_seen[1];
      w_times.delete();
      txp_times.delete();
      @(negedge clk);
      fork
        issue_aw(r);
        send_w(1);
      join
      drain(2000);
      tlps = txp_tlps_seen[1] - tlps;
      lines = txp_lines_seen[1] - lines;
      w_span = w_times[w_times.size()-1] - w_times[8] + 1;
      line_span = txp_times[txp_times.size()-1] - txp_times[0] + 1;
      $display("write stream: MPS %0d, %0d TLPs, %0d lines in %0d cycles, W beats 9 to %0d in %0d cycles",
               128 << bridge[1].mps, tlps, lines, line_span, w_times.size(), w_span);
      check(tlps == want_tlps, $sformatf("write stream: %0d TLPs, expected %0d", tlps, want_tlps));
      check(w_span <= longint'(w_times.size() - 8) + 1, "write stream: W slower than one beat per cycle");
      check(line_span <= longint'(lines) + 1, "write stream: posted lines slower than one per cycle");
    end
    w_gaps = 1;
  endtask

  // Reads to a port without tags wait in the tracker, reads to other ports pass
  task automatic test_busy_port();
    bit others_done;
    setup_config(0);
    np_block = 4'b0001;
    @(negedge clk);
    for (int i = 0; i < 24; i++) issue_ar(mem_read(100 + i % 4, 0, i));
    for (int i = 0; i < 24; i++) issue_ar(mem_read(120 + i % 8, 1 + i % 3, i));
    others_done = 0;
    for (int t = 0; t < 3000 && !others_done; t++) begin
      @(posedge clk);
      others_done = 1;
      for (int id = 120; id < 128; id++) if (exp_r[id].size() != 0) others_done = 0;
    end
    check(others_done, "reads to ports 1 to 3 were held behind port 0");
    check(exp_r[100].size() != 0, "port 0 reads completed without tags");
    np_block = '0;
    drain(20000);
  endtask

  // A port whose device stops answering holds at most its share of the
  // tracker. A read whose splits do not fit in what is left of the share is
  // answered SLVERR at once without a TLP, in AXI order per ID, so AR never
  // waits for the port and reads to the other ports keep flowing.
  localparam int READ_ENTRIES = TRACKS - 16;
  localparam int SHARE_AR_LIMIT = 40;  // AR handshake with the command queue full of refusals

  longint ar_wait_worst;

  task automatic issue_ar_timed(req_t r, bit refused, longint limit);
    longint t0;
    bit done;
    t0 = cycle;
    done = 0;
    fork
      begin
        issue_ar(r, refused ? AR_REFUSED : AR_TAKEN);
        done = 1;
      end
      begin
        while (!done && cycle - t0 <= limit) @(negedge clk);
      end
    join_any
    if (!done) begin
      fail($sformatf("AR of ID %0d to %h held for more than %0d cycles", r.id, r.addr, limit));
      abort = 1;
      wait (done);
      abort = 0;
    end
    if (cycle - t0 > ar_wait_worst) ar_wait_worst = cycle - t0;
  endtask

  task automatic test_port_share();
    int extra, refused_id_reads;
    longint t0, took;
    bit others_done;
    setup_config(0);
    // No stall limit, so only the share can end a read's wait
    stall_us[0] = '0;
    rsp_hold[0] = 1'b1;
    // Enough reads for the port alone to have taken every read entry before
    extra = READ_ENTRIES - PORT_SHARE + 20;
    // More refusals behind the held IDs than the tracker has entries left,
    // and 24 more than the refusal queue holds, which take tracker entries
    refused_id_reads = 280;
    ar_wait_worst = 0;
    @(negedge clk);
    for (int i = 0; i < PORT_SHARE; i++) begin
      issue_ar_timed(mem_read(100 + i % 4, 0, i), 0, 200);
    end
    // Fresh IDs, so the refused reads can return at once
    for (int i = 0; i < extra; i++) begin
      issue_ar_timed(mem_read(104 + i % 8, 0, PORT_SHARE + i), 1, SHARE_AR_LIMIT);
    end
    $display("port share: %0d reads past the share refused, worst AR wait %0d cycles", extra,
             ar_wait_worst);
    // Refused reads behind held reads of the same ID keep their order
    ar_wait_worst = 0;
    for (int i = 0; i < refused_id_reads; i++) begin
      issue_ar_timed(mem_read(100 + i % 4, 0, PORT_SHARE + extra + i), 1, SHARE_AR_LIMIT);
    end
    $display("port share: %0d refused reads behind the held IDs, worst AR wait %0d cycles",
             refused_id_reads, ar_wait_worst);

    // Reads to ports 1 to 3, one in ten to the held port
    t0 = cycle;
    ar_wait_worst = 0;
    for (int i = 0; i < 200; i++) begin
      if (i % 10 == 9) begin
        issue_ar_timed(mem_read(104 + i % 8, 0, 400 + i), 1, SHARE_AR_LIMIT);
      end else begin
        issue_ar_timed(mem_read(120 + i % 8, 1 + i % 3, i), 0, SHARE_AR_LIMIT);
      end
    end
    others_done = 0;
    for (int t = 0; t < 3000 && !others_done; t++) begin
      @(posedge clk);
      others_done = 1;
      for (int id = 104; id < 128; id++) if (exp_r[id].size() != 0) others_done = 0;
    end
    took = cycle - t0;
    $display("port share: 180 reads to other ports and 20 refused in %0d cycles, worst AR wait %0d",
             took, ar_wait_worst);
    check(others_done, "reads to ports 1 to 3 or refused reads held behind the held port");
    check(took <= 200 * SHARE_AR_LIMIT, $sformatf("other ports slowed to %0d cycles", took));
    for (int id = 100; id < 104; id++) begin
      check(exp_r[id].size() != 0, $sformatf("read ID %0d ended while its port does not answer",
                                             id));
    end

    // A burst that needs more splits than the share has left is refused whole
    rsp_hold[0] = 1'b0;
    drain(50000);
    bridge[0].mrrs = 3'd0;
    rsp_hold[0] = 1'b1;
    for (int i = 0; i < PORT_SHARE - 2; i++) begin
      issue_ar_timed(mem_read(100 + i % 4, 0, i), 0, 200);
    end
    issue_ar_timed(mem_burst(108, 0, 8), 1, SHARE_AR_LIMIT);
    issue_ar_timed(mem_read(109, 0, PORT_SHARE), 0, SHARE_AR_LIMIT);
    issue_ar_timed(mem_read(110, 0, PORT_SHARE + 1), 0, SHARE_AR_LIMIT);
    issue_ar_timed(mem_read(111, 0, PORT_SHARE + 2), 1, SHARE_AR_LIMIT);
    repeat (100) @(negedge clk);

    // The port answers again: its held reads end, then the refused ones of the same IDs
    rsp_hold[0] = 1'b0;
    drain(50000);
  endtask

  // Immediate answers have no limit of their own. Held behind a read of their
  // ID at a port that does not answer, they may fill the reserve of reads
  // without a TLP and every shared entry, which is more than a port's share,
  // and AR still takes each of them at once.
  localparam int PORT_RESERVE = 32;
  localparam int LOCAL_ROOM = READ_ENTRIES - NP * PORT_RESERVE;  // 96 shared and 16 reserved
  localparam int HELD_IDS = 4;

  task automatic test_held_answers();
    req_t r;
    bit others_done;
    setup_config(0);
    stall_us[0] = '0;
    rsp_hold[0] = 1'b1;

    // One read per ID waits at port 0, within the port's reserve
    ar_wait_worst = 0;
    @(negedge clk);
    for (int i = 0; i < HELD_IDS; i++) issue_ar_timed(mem_read(150 + i, 0, i), 0, 200);

    // DECERR answers of the same IDs stay in the tracker behind them
    for (int i = 0; i < LOCAL_ROOM; i++) begin
      r = mem_read(150 + i % HELD_IDS, 0, 0);
      r.addr = 64'h10;
      issue_ar_timed(r, 0, SHARE_AR_LIMIT);
    end
    $display("held answers: %0d DECERR reads held behind port 0, worst AR wait %0d cycles",
             LOCAL_ROOM, ar_wait_worst);

    // Reads to the other ports still use their reserves
    for (int i = 0; i < 24; i++) begin
      issue_ar_timed(mem_read(160 + i % 8, 1 + i % 3, 64 + i), 0, SHARE_AR_LIMIT);
    end
    others_done = 0;
    for (int t = 0; t < 3000 && !others_done; t++) begin
      @(posedge clk);
      others_done = 1;
      for (int id = 160; id < 168; id++) if (exp_r[id].size() != 0) others_done = 0;
    end
    check(others_done, "reads to ports 1 to 3 held behind the held answers");
    for (int id = 150; id < 150 + HELD_IDS; id++) begin
      check(exp_r[id].size() == 1 + LOCAL_ROOM / HELD_IDS,
            $sformatf("ID %0d has %0d R beats left while its read at port 0 is held", id,
                      exp_r[id].size()));
    end

    // The port answers again: its reads end, then the answers in ID order
    rsp_hold[0] = 1'b0;
    drain(50000);
  endtask

  // A read whose AR comes while the W beats of an earlier posted write to its
  // port still arrive leaves for tdy_tag only after the write's last line has
  // been taken by the port. A read to another port does not wait for it.
  longint first_np_cycle[NP];
  longint last_txp_cycle[NP];
  int txp_eops[NP];  // MemWr TLPs taken by the port
  int first_np_eops[NP];  // MemWr TLPs taken before the first request

  always @(posedge clk) begin
    for (int p = 0; p < NP; p++) begin
      if (rst_n && np_valid[p] && np_ready[p] && first_np_cycle[p] < 0) begin
        first_np_cycle[p] = cycle;
        first_np_eops[p]  = txp_eops[p];
      end
      if (rst_n && txp_valid[p] && txp_ready[p] && txp[p].eop) begin
        last_txp_cycle[p] = cycle;
        txp_eops[p]++;
      end
    end
  end

  task automatic test_read_after_write();
    req_t w;
    setup_config(0);
    for (int round = 0; round < 4; round++) begin
      longint t_w;
      w.id = 70;
      w.addr = AXI_MEM32 + 64'(mem_base(1)) + 64'h3000 + 64'(round * 64);
      w.len = 3;
      w.size = 6;
      w.burst = 1;
      for (int p = 0; p < NP; p++) first_np_cycle[p] = -1;
      @(negedge clk);
      issue_aw(w);
      // The other port's read comes first, the same port's read right after
      issue_ar(mem_read(71, 2, 8 + round));
      issue_ar(mem_read(72, 1, 48 + round));
      repeat (30 + 10 * round) @(negedge clk);
      t_w = cycle;
      send_w(1);
      drain(2000);
      check(first_np_cycle[2] >= 0 && first_np_cycle[2] < t_w,
            $sformatf("read to port 2 waited for a write to port 1 (round %0d)", round));
      check(first_np_cycle[1] > last_txp_cycle[1],
            $sformatf("read to port 1 at cycle %0d passed the write ending at %0d (round %0d)",
                      first_np_cycle[1], last_txp_cycle[1], round));
    end
  endtask

  // A configuration or I/O write follows every posted write to its port whose
  // AW came first. Port 0 takes 34 of 41 one-DW MemWr slowly and then holds
  // the rest, which all fit in the packer, for 2,000 cycles. A write to
  // another port and a later posted write to port 0 do not hold it back.
  task automatic test_np_after_write();
    setup_config(0);
    p_txp = 100;
    p_np  = 100;
    for (int round = 0; round < 2; round++) begin
      req_t w, n, other, later;
      bit n_sent;
      longint t_release;
      int eops_start;
      string what;
      what = (round == 0) ? "CfgWr0" : "IOWr";
      w.id = 5;
      w.addr = AXI_MEM32 + 64'(mem_base(0)) + 64'h6000 + 64'(round * 64);
      w.len = 40;
      w.size = 0;
      w.burst = 1;
      n = (round == 0) ? cfg_write(5, 0, 8) : io_write(5, 0, 8);
      other = cfg_write(74, 2, 9 + round);
      later = mem_read(75, 0, 0);
      later.addr = AXI_MEM32 + 64'(mem_base(0)) + 64'h7000;
      later.len = 15;
      for (int p = 0; p < NP; p++) first_np_cycle[p] = -1;
      eops_start = txp_eops[0];
      n_sent = 0;
      t_release = -1;
      txp_hold[0] = 1'b1;
      @(negedge clk);
      fork
        begin
          issue_aw(w);
          repeat (200) @(negedge clk);
          issue_aw(n);
          issue_aw(other);
          issue_aw(later);
        end
        begin
          send_w(1);
          send_w(1);
          n_sent = 1;
          send_w(1);
          send_w(1);
        end
        begin
          // One line every 8 cycles, then none
          repeat (200) @(negedge clk);
          while (!n_sent || txp_eops[0] - eops_start < 34) begin
            txp_hold[0] = (cycle % 8 != 0);
            @(negedge clk);
          end
          txp_hold[0] = 1'b1;
          repeat (2000) @(negedge clk);
          t_release = cycle;
          txp_hold[0] = 1'b0;
        end
      join
      drain(5000);
      $display("np after write: %s to port 0 after %0d of 41 MemWr, %0d cycles after the release",
               what, first_np_eops[0] - eops_start, first_np_cycle[0] - t_release);
      check(first_np_eops[0] - eops_start == 41,
            $sformatf("%s reached o_np after %0d of the 41 earlier MemWr of its port", what,
                      first_np_eops[0] - eops_start));
      check(first_np_cycle[0] > t_release && first_np_cycle[0] < last_txp_cycle[0],
            $sformatf("%s at cycle %0d, release at %0d, later MemWr done at %0d", what,
                      first_np_cycle[0], t_release, last_txp_cycle[0]));
      check(first_np_cycle[2] >= 0 && first_np_cycle[2] < t_release,
            $sformatf("CfgWr0 to port 2 waited for the posted writes of port 0 (%s round)", what));
    end
  endtask

  // Non-posted writes never hold W: queue full and wait limit give SLVERR
  task automatic test_np_expiry();
    longint t_start, t_w;
    int refused_before;
    setup_config(0);
    stall_us[3] = 24'd3;
    np_block[3] = 1'b1;
    refused_before = np_refused;
    t_start = cycle;
    fork
      begin
        @(negedge clk);
        for (int i = 0; i < 7; i++) issue_aw(cfg_write(50 + i, 3, i));
      end
      begin
        @(negedge clk);
        for (int i = 0; i < 7; i++) send_w(1);
      end
    join
    t_w = cycle;
    check(t_w - t_start < 60, $sformatf("W held for %0d cycles by a port without tags",
                                         t_w - t_start));
    repeat (200) @(posedge clk);
    // A write goes to tdy_tag only while it shows a free tag, so every one of
    // them is answered here, none waits at tdy_tag
    for (int id = 50; id < 57; id++) begin
      check(exp_b[id].size() == 0, $sformatf("write %0d not answered while its port waits", id));
    end
    check(np_refused - refused_before == 7, $sformatf("%0d writes refused, expected 7",
                                                     np_refused - refused_before));
    // Queued writes expire after more than 3 ticks, the ones that found no slot at once
    check(b_cycle[51] - t_start >= 27, "queued write expired before its limit");
    // Four writes wait in the queue, which fills the port's four slots
    check(b_cycle[54] < b_cycle[51] && b_cycle[55] < b_cycle[51] && b_cycle[56] < b_cycle[51],
          "writes refused on a full queue were not answered at once");
    np_block = '0;
    drain(20000);
    stall_us[3] = '0;
  endtask

  // Every slot is free again after the expiries: four writes per port, held
  // at ports without tags, fill all sixteen slots and none is refused
  task automatic test_np_slots_back();
    int refused_before;
    bit held;
    setup_config(0);
    np_block = '1;
    refused_before = np_refused;
    fork
      begin
        @(negedge clk);
        for (int p = 0; p < NP; p++) begin
          for (int i = 0; i < 4; i++) issue_aw(cfg_write(60 + 4 * p + i, p, i));
        end
      end
      begin
        @(negedge clk);
        for (int i = 0; i < 4 * NP; i++) send_w(1);
      end
    join
    repeat (100) @(posedge clk);
    held = 1;
    for (int id = 60; id < 60 + 4 * NP; id++) if (exp_b[id].size() == 0) held = 0;
    check(held, "a write was answered while its port had no tags");
    np_block = '0;
    drain(20000);
    check(np_refused == refused_before, $sformatf(
          "%0d of %0d writes refused with every slot free", np_refused - refused_before, 4 * NP));
  endtask

  // A read waits only for the posted writes whose AW came before its AR, also
  // when such a write ends while the read is still decoded or queued and a
  // later AW takes its response slot. The later write's W beats are held
  // until the read has its data, which the AXI ordering rules allow.
  localparam int REUSE_LIMIT = 2000;

  task automatic wait_bresp(int id, string what);
    longint t0;
    t0 = cycle;
    while (exp_b[id].size() != 0 && cycle - t0 < REUSE_LIMIT) @(negedge clk);
    check(exp_b[id].size() == 0, $sformatf("slot reuse: no B for %s", what));
  endtask

  task automatic wait_read(int id, string what);
    longint t0;
    t0 = cycle;
    while (exp_r[id].size() != 0 && cycle - t0 < REUSE_LIMIT) @(negedge clk);
    check(exp_r[id].size() == 0, $sformatf(
          "slot reuse: %s has no data %0d cycles after the later AW", what, REUSE_LIMIT));
  endtask

  task automatic test_read_slot_reuse();
    req_t first, other, later, read_other, read;
    logic [63:0] base;
    setup_config(0);
    p_rready = 100;
    p_bready = 100;
    p_txp = 100;
    p_np = 100;
    rsp_delay_max = 40;
    base = AXI_MEM32 + 64'(mem_base(1)) + 64'h2_0000;
    first.id = 'h21;
    first.addr = base;
    first.len = 3;
    first.size = 6;
    first.burst = 1;
    later = first;
    later.id = 'h24;
    later.addr = base + 64'h400;
    read = mem_read('h23, 1, 0);
    read.addr = base + 64'h1800;

    // Queued read: the read ahead of it waits at the splitter for a write to
    // port 2 whose W beats follow those of the first write
    other = mem_read('h25, 2, 0);
    other.addr = AXI_MEM32 + 64'(mem_base(2)) + 64'h2_0000;
    read_other = mem_read('h22, 2, 0);
    read_other.addr = other.addr + 64'h1000;
    @(negedge clk);
    issue_aw(first);
    issue_aw(other);
    issue_ar(read_other);
    issue_ar(read);
    send_w(1);
    wait_bresp('h21, "the first write");
    issue_aw(later);
    send_w(1);
    wait_read('h23, "the queued read");
    send_w(1);
    drain(5000);

    // Read in the decode stages: the first write's last line is released
    // from 4 cycles before the AR to 11 cycles after it
    for (int offset = 0; offset < 16; offset++) begin
      longint t_first;
      first.addr = base + 64'(offset * 256);
      read.addr = base + 64'h1800 + 64'(offset * 64);
      later.addr = base + 64'h4000 + 64'(offset * 256);
      for (int p = 0; p < NP; p++) first_np_cycle[p] = -1;
      txp_hold[1] = 1'b1;
      @(negedge clk);
      issue_aw(first);
      send_w(1);
      repeat (20) @(negedge clk);
      fork
        begin
          repeat (offset) @(negedge clk);
          txp_hold[1] = 1'b0;
        end
        begin
          repeat (4) @(negedge clk);
          issue_ar(read);
        end
      join
      wait_bresp('h21, $sformatf("the first write (offset %0d)", offset));
      t_first = last_txp_cycle[1];
      issue_aw(later);
      wait_read('h23, $sformatf("the read (offset %0d)", offset));
      if (exp_r['h23].size() == 0) begin
        check(first_np_cycle[1] > t_first, $sformatf(
              "slot reuse: read at cycle %0d passed the earlier write ending at %0d (offset %0d)",
              first_np_cycle[1], t_first, offset));
      end
      send_w(1);
      drain(5000);
    end
  endtask

  // Reset in mid-traffic, then an access in the first cycle after reset
  task automatic test_reset();
    int ready_seen;
    setup_config(1);
    for (int p = 0; p < NP; p++) port_up[p] = 1'b1;
    p_rready = 70;
    p_bready = 70;
    p_txp = 70;
    p_np = 70;
    fork
      begin
        fork
          run_reads(400);
          run_aw(400);
          run_w(400);
        join
      end
      begin
        repeat (1500) @(negedge clk);
        rst_n = 1'b0;
        abort = 1;
      end
    join
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    @(negedge clk);
    reset_models();
    ready_seen = 0;
    for (int i = 0; i < 8; i++) begin
      @(negedge clk);
      if (awready || arready || wready) ready_seen++;
    end
    check(ready_seen == 0, "a ready output was high during reset");
    abort = 0;
    rst_n = 1'b1;
    fork
      issue_ar(mem_read(7, 2, 3));
      issue_aw(mem_read(7, 1, 5));
      send_w(0);
    join
    phase(100, 100);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int p = 0; p < NP; p++) begin
      line_ptr[p] = 0;
      lcfg_rsp_due[p] = 0;
      for (int l = 0; l < 64; l++) begin
        line_busy[p][l] = 0;
        line_ready[p][l] = 0;
      end
    end
    setup_config(0);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Everything up, no backpressure
    phase(200, 200);
    $display("phase 0 done at cycle %0d, %0d checks, %0d errors", cycle, checks, errors);

    // Random modes and backpressure
    for (int ph = 1; ph <= 8; ph++) begin
      setup_config(1);
      p_rready = $urandom_range(20, 100);
      p_bready = $urandom_range(20, 100);
      p_txp = $urandom_range(20, 100);
      p_np = $urandom_range(10, 100);
      rsp_delay_max = $urandom_range(3, 200);
      phase(300, 300);
      $display("phase %0d done at cycle %0d, %0d checks, %0d errors", ph, cycle, checks, errors);
    end

    // Directed
    p_rready = 100;
    p_bready = 100;
    p_txp = 100;
    p_np = 100;
    rsp_delay_max = 40;
    test_latency();
    test_write_stream();
    $display("write stream test done at cycle %0d, %0d errors", cycle, errors);
    test_busy_port();
    $display("busy port test done at cycle %0d, %0d errors", cycle, errors);
    test_np_expiry();
    $display("wait limit test done at cycle %0d, %0d errors", cycle, errors);
    test_np_slots_back();
    $display("slot return test done at cycle %0d, %0d errors", cycle, errors);
    test_port_share();
    $display("port share test done at cycle %0d, %0d errors", cycle, errors);
    test_read_after_write();
    $display("read after write test done at cycle %0d, %0d errors", cycle, errors);
    test_reset();
    $display("reset test done at cycle %0d, %0d errors", cycle, errors);
    test_np_after_write();
    $display("non-posted write order test done at cycle %0d, %0d errors", cycle, errors);
    test_held_answers();
    $display("held answers test done at cycle %0d, %0d errors", cycle, errors);

    // Random traffic to one port with slow answers, which takes it past its share
    setup_config(1);
    crowd_port = $urandom_range(0, NP - 1);
    port_up[crowd_port] = 1'b1;
    contained[crowd_port] = 1'b0;
    bridge[crowd_port].mem_en = 1'b1;
    bridge[crowd_port].mrrs = 3'd0;
    p_rready = $urandom_range(50, 100);
    rsp_delay_max = 600;
    phase(150, 40);
    crowd_port = -1;
    $display("crowded port phase done at cycle %0d, %0d errors", cycle, errors);
    test_read_slot_reuse();
    $display("slot reuse test done at cycle %0d, %0d errors", cycle, errors);

    check(exp_np.size() == 0, $sformatf("%0d expected NP requests never seen", exp_np.size()));
    for (int p = 0; p < NP; p++)
      check(exp_txp[p].size() == 0, $sformatf("port %0d: %0d MemWr never seen", p,
                                               exp_txp[p].size()));
    check(frees_expected.size() == 0, "line frees missing");
    $display("non-posted writes refused: %0d", np_refused);
    $display("reads past the share: %0d open, %0d refused, %0d either on R", share_opened,
             share_refused, share_either);
    foreach (seen[k]) $display("  %-28s %0d", k, seen[k]);
    // Visible CRS needs a Vendor ID read that draws it, so fewer are asked for
    foreach (required[i])
      check(seen.exists(required[i]) && seen[required[i]] >= (required[i] == "read status 7" ? 2 : 5),
            {"too few: ", required[i]});
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "test failed");
    $finish;
  end

  initial begin
    forever begin
      repeat (8) @(posedge clk);
      tick <= 1'b1;
      @(posedge clk);
      tick <= 1'b0;
    end
  end

  tb_watchdog #(.LIMIT(10_000_000)) u_watchdog (.clk(clk));

endmodule
