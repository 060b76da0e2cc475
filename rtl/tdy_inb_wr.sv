// Inbound write path of one port: window translation, burst staging, AW and W towards the AXI manager.
module tdy_inb_wr
  import tdy_pkg::*;
#(
    parameter int unsigned STAGE_BYTES = 1024,  // two burst slots
    parameter int unsigned STAMP_W = 8
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_dl_up,
    input logic         i_contained,
    // verilator lint_off UNUSEDSIGNAL
    // Only the inbound windows, MAX_BURST and STRICT_ORDER are used here.
    input tdy_glb_ctl_t i_glb_ctl,
    // verilator lint_on UNUSEDSIGNAL

    // HOST WRITES FROM tdy_ord_rx
    input  logic                       i_host_wr_valid,
    input  tdy_rx_line_t               i_host_wr,
    // verilator lint_off UNUSEDSIGNAL
    // The sequence modulo 64 is the scoreboard slot.
    input  logic         [STAMP_W-1:0] i_host_wr_seq,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       o_host_wr_ready,

    // INTERRUPT WRITES FROM tdy_msg
    input  logic              i_msi_wr_valid,
    input  tdy_msi_wr_t       i_msi_wr,
    output logic              o_msi_wr_ready,
    output logic              o_msi_aw_done,
    output logic              o_msi_b_done,
    output logic        [1:0] o_msi_bresp,

    // AXI MANAGER
    output logic           o_aw_valid,
    output tdy_axi_req_t   o_aw,
    input  logic           i_aw_ready,
    output logic           o_w_valid,
    output tdy_axi_wbeat_t o_w,
    input  logic           i_w_ready,
    input  logic           i_b_valid,
    input  tdy_axi_bresp_t i_b,

    // RETIREMENT AND STATUS
    output logic               o_p_retire_valid,
    output logic         [5:0] o_p_retire_slot,
    output logic               o_idle,
    output tdy_err_evt_t       o_err_evt
);

  localparam int unsigned STAGE_LINES = STAGE_BYTES / LINE_BYTES;
  localparam int unsigned SLOT_LINES = STAGE_LINES / 2;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_LINES);
  localparam int unsigned SLOT_LINE_W = $clog2(SLOT_LINES);
  localparam int unsigned BURST_LINE_W = 3;  // up to 8 lines of 64 bytes
  localparam int unsigned PAGE_LINE_W = 6;  // 64-byte lines in 4 KB
  localparam int unsigned LINES_W = PAGE_LINE_W + 1;
  localparam int unsigned XLAT_W = AXI_ADDR_W - 12;
  localparam int unsigned INFO_DEPTH = 4;
  localparam int unsigned INFO_COUNT_W = $clog2(INFO_DEPTH + 1);
  localparam int unsigned BURSTS = 64;
  localparam int unsigned BURST_COUNT_W = $clog2(BURSTS + 1);
  localparam int unsigned STAGE_W = LINE_W + AXI_STRB_W;

  if (SLOT_LINES < 8 || (STAGE_LINES & (STAGE_LINES - 1)) != 0) begin : g_size_check
    $fatal(1, "tdy_inb_wr: each of the two staging slots must hold a 512-byte burst");
  end

  logic down;
  assign down = !i_dl_up || i_contained;

  // TLP PARAMETERS
  // Translation offsets are 4 KB aligned, so the lane rotation and the burst
  // cuts use the untranslated address bits 11:0.
  tdy_tlp_hdr_t                   in_hdr;
  logic                           in_4dw;
  logic         [           11:0] in_addr;
  logic         [           10:0] in_len;
  logic         [            9:0] in_end_dw;
  logic         [            9:0] in_last_dw;  // DW index of the last DW in the page
  logic         [PAGE_LINE_W-1:0] in_first_line;
  logic         [    LINES_W-1:0] in_lines;
  logic         [            5:0] in_hdr_bytes;
  logic         [            5:0] in_off;
  logic         [            4:0] in_lpb;
  logic         [            3:0] in_first_room;
  logic         [            3:0] in_first_burst;
  logic                           in_zero;
  logic         [ AXI_ADDR_W-1:0] in_full_addr;

  assign in_hdr = i_host_wr.desc.hdr;
  assign in_4dw = tdy_fmt_is_4dw(in_hdr.dw0.fmt);
  assign in_addr = in_4dw ? {in_hdr.dw3[11:2], 2'b00} : {in_hdr.dw2[11:2], 2'b00};
  assign in_full_addr = in_4dw ? {in_hdr.dw2, in_hdr.dw3[31:2], 2'b00}
      : {32'd0, in_hdr.dw2[31:2], 2'b00};
  assign in_len = {in_hdr.dw0.length == '0, in_hdr.dw0.length};
  assign in_end_dw = in_addr[11:2] + in_len[9:0];
  assign in_last_dw = in_end_dw - 10'd1;
  assign in_first_line = in_addr[11:6];
  assign in_lines = {1'b0, in_last_dw[9:4]} - {1'b0, in_first_line} + LINES_W'(1);
  assign in_hdr_bytes = in_4dw ? 6'd20 : 6'd16;
  assign in_off = in_addr[5:0];
  assign in_lpb = 5'd1 << i_glb_ctl.max_burst;
  assign in_first_room = 4'(in_lpb) - 4'(in_first_line & PAGE_LINE_W'(in_lpb - 5'd1));
  assign in_first_burst = (in_lines < LINES_W'(in_first_room)) ? 4'(in_lines) : in_first_room;
  assign in_zero = (in_len == 11'd1) && (in_hdr.dw1[3:0] == 4'd0);

  // INPUT
  logic info_room;
  logic zero_ready;
  logic s2_free;
  logic in_take;
  logic in_start;
  logic in_load;
  logic [INFO_COUNT_W-1:0] info_count_r;
  logic info_pop;

  assign info_room = info_count_r != INFO_COUNT_W'(INFO_DEPTH);

  always_comb begin
    if (i_host_wr.sop && in_zero) begin
      o_host_wr_ready = zero_ready;
    end else begin
      o_host_wr_ready = s2_free && (!i_host_wr.sop || info_room);
    end
  end

  assign in_take  = i_host_wr_valid && o_host_wr_ready;
  assign in_start = in_take && i_host_wr.sop;
  assign in_load  = in_take && !(i_host_wr.sop && in_zero);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_count_r <= '0;
    end else begin
      info_count_r <= info_count_r + INFO_COUNT_W'(in_load && i_host_wr.sop)
          - INFO_COUNT_W'(info_pop);
    end
  end

  // STAGING SLOTS
  logic [1:0] staged_r;
  logic [1:0] issued_r;
  logic [PAGE_LINE_W-1:0] slot_line_r[2];
  logic [BURST_LINE_W-1:0] slot_len_r[2];
  logic [1:0] slot_first_r;
  logic [1:0] slot_last_r;

  // ROTATE AND STAGE
  // Output line k takes bytes d to d + 63 of {input line, previous input
  // line}. A TLP whose payload ends past its last input line gets one extra
  // zero line.
  logic s2_valid_r;
  logic [LINE_W-1:0] cur_r;
  logic [LINE_W-1:0] prev_r;
  logic s2_sop_r;
  logic s2_eop_r;
  logic s2_virtual_r;
  logic q_neg_r;
  logic [5:0] shift_r;
  logic [3:0] first_dw_r;
  logic [3:0] last_dw_r;
  logic [3:0] fbe_r;
  logic [3:0] lbe_r;
  logic first_out_r;
  logic [LINES_W-1:0] lines_left_r;
  logic [3:0] burst_left_r;
  logic [BURST_LINE_W-1:0] burst_line_r;
  logic [PAGE_LINE_W-1:0] page_line_r;
  logic [PAGE_LINE_W-1:0] burst_start_r;
  logic burst_first_r;
  logic [3:0] lpb_r;
  logic wr_slot_r;

  logic emit;
  logic slot_ok;
  logic s2_step;
  logic need_virtual;
  logic s2_done;
  logic burst_end;
  logic last_out;
  logic [LINES_W-1:0] lines_after;
  logic [3:0] next_burst;
  logic [2*LINE_W-1:0] pair;
  logic [LINE_W-1:0] rotated;
  logic [AXI_STRB_W-1:0] strobes;

  assign slot_ok = !staged_r[wr_slot_r] && !issued_r[wr_slot_r];
  assign emit = s2_valid_r && (q_neg_r || !s2_sop_r) && (lines_left_r != '0);
  assign s2_step = s2_valid_r && (!emit || slot_ok);
  assign lines_after = lines_left_r - LINES_W'(emit);
  assign need_virtual = s2_eop_r && (lines_after != '0);
  assign s2_done = s2_step && !need_virtual;
  assign s2_free = !s2_valid_r || s2_done;
  assign last_out = (lines_left_r == LINES_W'(1));
  assign burst_end = (burst_left_r == 4'd1);
  assign next_burst = (lines_after < LINES_W'(lpb_r)) ? 4'(lines_after) : lpb_r;

  assign pair = {cur_r, prev_r};
  assign rotated = LINE_W'(pair >> {shift_r, 3'b000});

  always_comb begin
    for (int dw = 0; dw < LINE_DWORDS; dw++) begin
      if (first_out_r && 4'(dw) < first_dw_r) begin
        strobes[dw*4+:4] = 4'b0000;
      end else if (last_out && 4'(dw) > last_dw_r) begin
        strobes[dw*4+:4] = 4'b0000;
      end else if (first_out_r && 4'(dw) == first_dw_r) begin
        strobes[dw*4+:4] = fbe_r;
      end else if (last_out && 4'(dw) == last_dw_r) begin
        strobes[dw*4+:4] = lbe_r;
      end else begin
        strobes[dw*4+:4] = 4'b1111;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_virtual_r <= 1'b0;
      wr_slot_r <= 1'b0;
    end else begin
      if (s2_step && need_virtual) begin
        s2_virtual_r <= 1'b1;
      end else if (s2_free) begin
        s2_valid_r   <= in_load;
        s2_virtual_r <= 1'b0;
      end
      if (emit && slot_ok && burst_end) begin
        wr_slot_r <= !wr_slot_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_step && need_virtual) begin
      prev_r <= cur_r;
      cur_r <= '0;
      s2_sop_r <= 1'b0;
    end else if (s2_free && in_load) begin
      prev_r <= cur_r;
      cur_r <= i_host_wr.data;
      s2_sop_r <= i_host_wr.sop;
      s2_eop_r <= i_host_wr.eop;
    end
    if (s2_free && in_load && i_host_wr.sop) begin
      q_neg_r <= in_off > in_hdr_bytes;
      shift_r <= in_hdr_bytes - in_off;
      first_dw_r <= in_addr[5:2];
      last_dw_r <= in_last_dw[3:0];
      fbe_r <= in_hdr.dw1[3:0];
      lbe_r <= (in_len == 11'd1) ? in_hdr.dw1[3:0] : in_hdr.dw1[7:4];
      first_out_r <= 1'b1;
      lines_left_r <= in_lines;
      burst_left_r <= in_first_burst;
      burst_line_r <= '0;
      page_line_r <= in_first_line;
      burst_start_r <= in_first_line;
      burst_first_r <= 1'b1;
      lpb_r <= 4'(in_lpb);
    end else if (emit && slot_ok) begin
      first_out_r  <= 1'b0;
      lines_left_r <= lines_after;
      page_line_r  <= page_line_r + PAGE_LINE_W'(1);
      if (burst_end) begin
        burst_left_r  <= next_burst;
        burst_line_r  <= '0;
        burst_start_r <= page_line_r + PAGE_LINE_W'(1);
        burst_first_r <= 1'b0;
      end else begin
        burst_left_r <= burst_left_r - 4'd1;
        burst_line_r <= burst_line_r + BURST_LINE_W'(1);
      end
    end
  end

  // STAGING BUFFER
  logic stage_we;
  logic [STAGE_ADDR_W-1:0] stage_waddr;
  logic stage_re;
  logic [STAGE_ADDR_W-1:0] stage_raddr;
  logic [STAGE_W-1:0] stage_rdata;

  assign stage_we = emit && slot_ok;
  assign stage_waddr = {wr_slot_r, SLOT_LINE_W'(burst_line_r)};

  tdy_ram_1r1w #(
      .WIDTH(STAGE_W),
      .DEPTH(STAGE_LINES)
  ) u_stage (
      .i_clk  (i_clk),
      .i_we   (stage_we),
      .i_waddr(stage_waddr),
      .i_wdata({strobes, rotated}),
      .i_re   (stage_re),
      .i_raddr(stage_raddr),
      .o_rdata(stage_rdata)
  );

  // WINDOW TRANSLATION
  logic info_valid;
  logic [XLAT_W-1:0] info_high;
  logic info_hit;
  logic [AXI_USER_W-1:0] info_user;
  logic info_ns;
  logic info_ro;
  logic info_strict;
  logic [5:0] info_slot;

  tdy_inb_wr_xlat #(
      .INFO_DEPTH(INFO_DEPTH)
  ) u_xlat (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_glb_ctl(i_glb_ctl),
      .i_valid  (in_load && i_host_wr.sop),
      .i_addr   (in_full_addr),
      .i_user   (in_hdr.dw1[31:16]),
      .i_ns     (in_hdr.dw0.ns),
      .i_ro     (in_hdr.dw0.ro),
      .i_strict (i_glb_ctl.strict_order),
      .i_slot   (i_host_wr_seq[5:0]),
      .o_valid  (info_valid),
      .o_high   (info_high),
      .o_hit    (info_hit),
      .o_user   (info_user),
      .o_ns     (info_ns),
      .o_ro     (info_ro),
      .o_strict (info_strict),
      .o_slot   (info_slot),
      .i_pop    (info_pop)
  );

  // AW OFFER
  logic aw_valid_r;
  logic aw_msi_r;
  tdy_axi_req_t aw_r;
  logic aw_take;
  logic aw_drop;
  logic discard_r;
  logic discard;
  logic issued_any_r;
  logic head_ready;
  logic head_strict_wait;
  logic head_issue;
  logic head_discard;
  logic head_go;
  logic msi_valid_r;
  logic msi_w_pending;
  tdy_msi_wr_t msi_r;
  logic msi_strict_wait;
  logic msi_issue;
  logic bursts_room;
  logic [BURST_COUNT_W-1:0] burst_count;
  logic end_valid;
  logic end_ready;
  logic cut_idle;
  logic ret_idle;

  assign discard = down || discard_r;
  assign o_aw_valid = aw_valid_r && (aw_msi_r || !down);
  assign o_aw = aw_r;
  assign aw_take = o_aw_valid && i_aw_ready;
  assign aw_drop = aw_valid_r && !aw_msi_r && down;
  assign bursts_room = burst_count != BURST_COUNT_W'(BURSTS);

  logic aw_slot_r;
  assign head_ready = staged_r[aw_slot_r] && info_valid;
  assign head_strict_wait = slot_first_r[aw_slot_r] && info_strict && !info_ro
      && (burst_count != '0);
  assign msi_strict_wait = i_glb_ctl.strict_order && (burst_count != '0);
  assign msi_issue = !aw_valid_r && msi_valid_r && bursts_room && !msi_strict_wait;
  assign head_issue = !aw_valid_r && !msi_issue && head_ready && !discard && info_hit
      && bursts_room && !head_strict_wait;
  assign end_valid = !aw_valid_r && head_ready && (discard || !info_hit) && slot_last_r[aw_slot_r];
  assign head_discard = !aw_valid_r && head_ready && (discard || !info_hit)
      && (!slot_last_r[aw_slot_r] || end_ready);
  assign head_go = (aw_take && !aw_msi_r) || head_discard;
  assign info_pop = head_go && slot_last_r[aw_slot_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      aw_msi_r <= 1'b0;
      aw_slot_r <= 1'b0;
      discard_r <= 1'b0;
      issued_any_r <= 1'b0;
    end else begin
      if (aw_take || aw_drop) begin
        aw_valid_r <= 1'b0;
      end else if (msi_issue || head_issue) begin
        aw_valid_r <= 1'b1;
        aw_msi_r   <= msi_issue;
      end
      if (head_go) begin
        aw_slot_r <= !aw_slot_r;
      end
      if (info_pop) begin
        issued_any_r <= 1'b0;
      end else if (aw_take && !aw_msi_r) begin
        issued_any_r <= 1'b1;
      end
      discard_r <= down || (discard_r && !(!s2_valid_r && (info_count_r == '0)
          && (staged_r == '0) && cut_idle));
    end
  end

  always_ff @(posedge i_clk) begin
    if (msi_issue) begin
      aw_r <= '{
          slot: '0,
          addr: {msi_r.addr[AXI_ADDR_W-1:6], 6'd0},
          len: 8'd0,
          cache: 4'b0011,
          user: msi_r.requester_id
      };
    end else if (head_issue) begin
      aw_r <= '{
          slot: '0,
          addr: {info_high, slot_line_r[aw_slot_r], 6'd0},
          len: 8'(slot_len_r[aw_slot_r]),
          cache: info_ns ? 4'b0001 : 4'b0011,
          user: info_user
      };
    end
  end

  // SLOT STATE
  logic rd_free;
  logic rd_free_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_r <= '0;
      issued_r <= '0;
    end else begin
      if (emit && slot_ok && burst_end) begin
        staged_r[wr_slot_r] <= 1'b1;
      end
      if (head_go) begin
        staged_r[aw_slot_r] <= 1'b0;
      end
      if (aw_take && !aw_msi_r) begin
        issued_r[aw_slot_r] <= 1'b1;
      end
      if (rd_free) begin
        issued_r[rd_free_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit && slot_ok && burst_end) begin
      slot_line_r[wr_slot_r]  <= burst_start_r;
      slot_len_r[wr_slot_r]   <= burst_line_r;
      slot_first_r[wr_slot_r] <= burst_first_r;
      slot_last_r[wr_slot_r]  <= last_out;
    end
  end

  // INTERRUPT WRITES
  assign o_msi_wr_ready = !msi_valid_r && !msi_w_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msi_valid_r   <= 1'b0;
      o_msi_aw_done <= 1'b0;
    end else begin
      if (i_msi_wr_valid && o_msi_wr_ready) begin
        msi_valid_r <= 1'b1;
      end else if (aw_take && aw_msi_r) begin
        msi_valid_r <= 1'b0;
      end
      o_msi_aw_done <= aw_take && aw_msi_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_msi_wr_valid && o_msi_wr_ready) begin
      msi_r <= i_msi_wr;
    end
  end

  // W BEATS
  logic w_idle;

  tdy_inb_wr_w #(
      .STAGE_LINES(STAGE_LINES)
  ) u_w (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_aw_valid   (aw_take),
      .i_aw_msi     (aw_msi_r),
      .i_aw_slot    (aw_slot_r),
      .i_aw_len     (aw_r.len[BURST_LINE_W-1:0]),
      .i_msi_data   (msi_r.data),
      .i_msi_lane   (msi_r.lane),
      .i_msi_strb   (msi_r.strb),
      .o_msi_pending(msi_w_pending),
      .o_stage_re   (stage_re),
      .o_stage_raddr(stage_raddr),
      .i_stage_rdata(stage_rdata),
      .o_free       (rd_free),
      .o_free_slot  (rd_free_slot),
      .o_w_valid    (o_w_valid),
      .o_w          (o_w),
      .i_w_ready    (i_w_ready),
      .o_idle       (w_idle)
  );

  // RETIREMENT AND ERRORS
  tdy_inb_wr_ret #(
      .BURSTS(BURSTS)
  ) u_ret (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hdr_we        (in_start),
      .i_hdr_slot      (i_host_wr_seq[5:0]),
      .i_hdr           (in_hdr),
      .i_push_valid    (aw_take),
      .i_push_msi      (aw_msi_r),
      .i_push_last     (slot_last_r[aw_slot_r]),
      .i_push_slot     (info_slot),
      .o_count         (burst_count),
      .i_b_valid       (i_b_valid),
      .i_b             (i_b),
      .i_end_valid     (end_valid),
      .i_end_slot      (info_slot),
      .i_end_cut       (issued_any_r),
      .i_end_miss      (!info_hit),
      .o_end_ready     (end_ready),
      .i_zero_valid    (i_host_wr_valid && i_host_wr.sop && in_zero),
      .i_zero_slot     (i_host_wr_seq[5:0]),
      .o_zero_ready    (zero_ready),
      .o_p_retire_valid(o_p_retire_valid),
      .o_p_retire_slot (o_p_retire_slot),
      .o_msi_b_done    (o_msi_b_done),
      .o_msi_bresp     (o_msi_bresp),
      .o_err_evt       (o_err_evt),
      .o_cut_idle      (cut_idle),
      .o_idle          (ret_idle)
  );

  assign o_idle = ret_idle && w_idle && !s2_valid_r && (info_count_r == '0) && (staged_r == '0)
      && (issued_r == '0) && !aw_valid_r && !msi_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_aw_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_take && !aw_msi_r |-> staged_r[aw_slot_r] && !issued_r[aw_slot_r]);

  a_no_aw_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_take && !aw_msi_r |-> !down);

  // A host burst offered but not granted is withdrawn when the port goes down
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid && !i_aw_ready |=> down || (o_aw_valid && $stable(
      o_aw
  )));

  a_stage_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_we |-> !staged_r[wr_slot_r] && !issued_r[wr_slot_r]);

  a_read_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_re |-> issued_r[rd_free_slot] && !staged_r[rd_free_slot]);

  a_virtual_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && s2_virtual_r |-> !need_virtual);

  a_burst_in_tlp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    emit && burst_end |-> ({1'b0, burst_line_r} + 4'd1) <= lpb_r);

  a_info_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(info_count_r) <= INFO_DEPTH);

  a_info_for_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_go |-> info_valid);

  a_zero_one_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_take && i_host_wr.sop && in_zero |-> i_host_wr.eop);


  a_host_wr_sop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && in_load && s2_free |-> i_host_wr.sop == (s2_eop_r || s2_virtual_r));
`endif

endmodule
