// Completion checks and reassembly into the completion buffer of one port.
module tdy_cpl
  import tdy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic         i_cpl_valid,  // from tdy_ord_rx
    input  tdy_rx_line_t i_cpl,
    output logic         o_cpl_ready,

    input  logic              i_cbuf_rd,    // from tdy_axi_out, data one cycle later
    input  logic [       5:0] i_cbuf_addr,
    output logic [LINE_W-1:0] o_cbuf_data,

    // from tdy_tag
    input logic [TAG_ENTRIES-1:0]                i_live,
    input logic [TAG_ENTRIES-1:0][TAG_GEN_W-1:0] i_live_gen,
    input logic                                  i_alloc_valid,
    input logic [TAG_ENTRY_W-1:0]                i_alloc_entry,
    input logic [       BCNT_W:0]                i_alloc_bytes,
    input logic [            6:0]                i_alloc_lower_addr,
    input logic [            5:0]                i_alloc_lane,
    input logic [            5:0]                i_alloc_line_base,
    input logic                                  i_alloc_read,
    input logic                                  i_alloc_cfg,

    // to tdy_tag
    output logic                              o_upd_valid,
    output logic            [TAG_ENTRY_W-1:0] o_upd_entry,
    output logic            [  TAG_GEN_W-1:0] o_upd_gen,
    output logic                              o_upd_crs,
    output tdy_rsp_status_e                   o_upd_status,

    input  logic            [15:0] i_requester_id,  // the root port's own ID
    // verilator lint_off UNUSEDSIGNAL
    // The bridge settings are not needed here, and only the mask, severity and
    // DPC enable are read from the port controls.
    input  tdy_bridge_cfg_t        i_bridge,
    input  tdy_port_ctl_t          i_port_ctl,
    // verilator lint_on UNUSEDSIGNAL
    output logic                   o_fence_close,   // uncorrectable error at DPC severity
    output tdy_err_evt_t           o_err_evt
);

  localparam int unsigned ENTRIES = TAG_ENTRIES;
  localparam int unsigned ENTRY_W = TAG_ENTRY_W;
  localparam int unsigned GEN_W = TAG_GEN_W;
  localparam int unsigned LANES = LINE_BYTES;
  localparam int unsigned LANE_W = 6;
  localparam int unsigned LINE_IDX_W = 6;
  localparam int unsigned BANK_DEPTH = 32;  // even and odd lines
  localparam int unsigned BANK_ADDR_W = 5;
  localparam int unsigned BYTES_W = 13;  // byte counts up to 4096, offsets up to 4159
  localparam int unsigned REL_W = 8;  // signed line index inside one completion
  localparam int unsigned PAYLOAD_START = 16;  // STP token and 3-DW header

  // INPUT
  // The line is decoded as it comes from the output register of tdy_ord_rx,
  // without a copy of its own.
  logic ready_r;
  logic c1_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign c1_valid = i_cpl_valid && ready_r;
  assign o_cpl_ready = ready_r;

  // HEADER DECODE
  tdy_tlp_hdr_t               c1_hdr;
  // verilator lint_off UNUSEDSIGNAL
  // Completer ID, BCM and the reserved bit are not checked.
  tdy_cpl_dw1_t               c1_dw1;
  tdy_cpl_dw2_t               c1_dw2;
  // verilator lint_on UNUSEDSIGNAL
  logic         [    LEN_W:0] c1_dwords;
  logic         [BYTES_W-1:0] c1_len_bytes;
  logic         [BYTES_W-1:0] c1_byte_count;
  logic         [BYTES_W-1:0] c1_avail;  // payload bytes from Lower Address on
  logic         [BYTES_W-1:0] c1_spare;
  logic                       c1_fits;
  logic                       c1_partial;
  logic                       c1_ends_rcb;

  assign c1_hdr = i_cpl.desc.hdr;
  assign c1_dw1 = tdy_cpl_dw1_t'(c1_hdr.dw1);
  assign c1_dw2 = tdy_cpl_dw2_t'(c1_hdr.dw2);
  assign c1_dwords = (c1_hdr.dw0.length == '0) ? (LEN_W + 1)'(1 << LEN_W) :
      {1'b0, c1_hdr.dw0.length};
  assign c1_len_bytes = BYTES_W'({c1_dwords, 2'b00});
  assign c1_byte_count = (c1_dw1.byte_count == '0) ? BYTES_W'(1 << BCNT_W) :
      BYTES_W'(c1_dw1.byte_count);
  assign c1_avail = c1_len_bytes - BYTES_W'(c1_dw2.lower_addr[1:0]);
  assign c1_spare = c1_avail - c1_byte_count;
  assign c1_partial = c1_byte_count > c1_avail;
  assign c1_fits = !c1_partial && (c1_spare < BYTES_W'(4));
  assign c1_ends_rcb = (c1_dw2.lower_addr[5:2] + c1_dwords[3:0]) == 4'd0;

  logic                       c2_valid_r;
  logic                       c2_sop_r;
  logic                       c2_eop_r;
  logic         [ LINE_W-1:0] c2_data_r;
  tdy_tlp_hdr_t               c2_hdr_r;
  logic         [ENTRY_W-1:0] c2_entry_r;
  logic         [  GEN_W-1:0] c2_gen_r;
  logic         [        2:0] c2_status_r;
  logic                       c2_has_data_r;
  logic         [BYTES_W-1:0] c2_byte_count_r;
  logic         [        6:0] c2_lower_addr_r;
  logic         [BYTES_W-1:0] c2_len_bytes_r;
  logic         [BYTES_W-1:0] c2_avail_r;
  logic                       c2_fits_r;
  logic                       c2_partial_r;
  logic                       c2_ends_rcb_r;
  logic                       c2_rid_ok_r;
  logic                       c2_locked_r;
  logic                       c2_poisoned_r;
  logic                       c2_ep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r <= 1'b0;
    end else begin
      c2_valid_r <= c1_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c1_valid) begin
      c2_sop_r <= i_cpl.sop;
      c2_eop_r <= i_cpl.eop;
      c2_data_r <= i_cpl.data;
      c2_hdr_r <= c1_hdr;
      c2_entry_r <= c1_dw2.tag[ENTRY_W-1:0];
      c2_gen_r <= {c1_hdr.dw0.tag9, c1_hdr.dw0.tag8, c1_dw2.tag[7:ENTRY_W]};
      c2_status_r <= c1_dw1.status;
      c2_has_data_r <= tdy_fmt_has_data(c1_hdr.dw0.fmt);
      c2_byte_count_r <= c1_byte_count;
      c2_lower_addr_r <= c1_dw2.lower_addr;
      c2_len_bytes_r <= c1_len_bytes;
      c2_avail_r <= c1_avail;
      c2_fits_r <= c1_fits;
      c2_partial_r <= c1_partial;
      c2_ends_rcb_r <= c1_ends_rcb;
      c2_rid_ok_r <= c1_dw2.requester_id == i_requester_id;
      c2_locked_r <= c1_hdr.dw0.typ == TYPE_CPL_LOCKED;
      c2_poisoned_r <= c1_hdr.dw0.ep || i_cpl.desc.poisoned;
      c2_ep_r <= c1_hdr.dw0.ep;
    end
  end

  // REQUEST PROGRESS
  // Byte Count and Lower Address still expected, and where the next byte goes.
  logic [   BYTES_W-1:0] rem_r                                                  [ENTRIES];
  logic [   BYTES_W-1:0] off_r                                                  [ENTRIES];
  logic [           6:0] exp_la_r                                               [ENTRIES];
  logic [LINE_IDX_W-1:0] base_r                                                 [ENTRIES];
  logic [   ENTRIES-1:0] read_r;
  logic [   ENTRIES-1:0] cfg_r;
  logic [   ENTRIES-1:0] done_r;  // an earlier completion ended the request

  // Stage 3 registers that stage 2 forwards from
  logic                  c3_valid_r;
  logic                  c3_sop_r;
  logic                  c3_eop_r;
  logic                  c3_known_r;
  logic [   ENTRY_W-1:0] c3_entry_r;
  logic [   BYTES_W-1:0] c3_rem_r;
  logic [   BYTES_W-1:0] c3_off_r;
  logic [           6:0] c3_exp_la_r;
  logic                  c3_ends_r;
  logic                  c3_progress_r;  // good split that leaves bytes to come

  logic [   BYTES_W-1:0] c2_rem;
  logic [   BYTES_W-1:0] c2_off;
  logic [           6:0] c2_exp_la;
  logic                  c2_done;
  logic                  c2_forward;

  assign c2_forward = c3_valid_r && c3_sop_r && c3_known_r && (c3_entry_r == c2_entry_r);
  assign c2_rem = (c2_forward && c3_progress_r) ? c3_rem_r : rem_r[c2_entry_r];
  assign c2_off = (c2_forward && c3_progress_r) ? c3_off_r : off_r[c2_entry_r];
  assign c2_exp_la = (c2_forward && c3_progress_r) ? c3_exp_la_r : exp_la_r[c2_entry_r];
  assign c2_done = (c2_forward && c3_ends_r) || done_r[c2_entry_r];

  // CHECKS
  logic                             c2_known;
  logic                             c2_unexpected;
  logic                             c2_malformed;
  logic                             c2_bad_status_crs;
  logic                             c2_sc_bad;
  logic                             c2_ends;
  logic                             c2_crs;
  logic                             c2_write;
  tdy_rsp_status_e                  c2_rsp;
  logic            [    LANE_W-1:0] c2_lane_dw;
  logic            [    LANE_W-1:0] c2_rot;
  logic            [     LANES-1:0] c2_lane_mask;
  logic            [LINE_IDX_W-1:0] c2_first_line;
  logic            [     BYTES_W:0] c2_span_bytes;
  logic            [     REL_W-1:0] c2_nlines;
  logic                             c2_skip;

  assign c2_known = i_live[c2_entry_r] && !c2_done && (i_live_gen[c2_entry_r] == c2_gen_r) &&
      c2_rid_ok_r && !c2_locked_r;
  assign c2_unexpected = !c2_known;

  assign c2_sc_bad = (c2_has_data_r != read_r[c2_entry_r]) || (c2_byte_count_r != c2_rem) ||
      (c2_lower_addr_r != c2_exp_la) ||
      (read_r[c2_entry_r] && !(c2_fits_r || (c2_partial_r && c2_ends_rcb_r)));
  assign c2_bad_status_crs = !cfg_r[c2_entry_r];

  always_comb begin
    c2_malformed = 1'b0;
    c2_crs = 1'b0;
    c2_ends = 1'b1;
    c2_write = 1'b0;
    c2_rsp = RSP_UR;
    unique case (c2_status_r)
      CPL_SC: begin
        c2_malformed = c2_sc_bad;
        if (c2_sc_bad) begin
          c2_rsp = RSP_MALFORMED;
        end else if (c2_poisoned_r) begin
          c2_rsp = RSP_POISONED;
        end else begin
          c2_rsp   = RSP_OK;
          c2_ends  = !(read_r[c2_entry_r] && c2_partial_r);
          c2_write = read_r[c2_entry_r];
        end
      end
      CPL_CRS: begin
        c2_malformed = c2_bad_status_crs;
        c2_crs = !c2_bad_status_crs;
        c2_ends = c2_bad_status_crs;
        c2_rsp = RSP_MALFORMED;
      end
      CPL_CA:  c2_rsp = RSP_CA;
      default: c2_rsp = RSP_UR;
    endcase
  end

  // PLACEMENT
  // The payload starts at byte 16 of the first receive line, so a rotation
  // by (lane - 16) puts each byte on its buffer lane. A first lane below 16
  // makes the first receive line fall on the line before the data.
  assign c2_lane_dw = {c2_off[5:2], 2'b00};
  assign c2_rot = c2_lane_dw - LANE_W'(PAYLOAD_START);
  assign c2_skip = c2_lane_dw < LANE_W'(PAYLOAD_START);
  assign c2_first_line = base_r[c2_entry_r] + c2_off[LINE_IDX_W+5:6] - LINE_IDX_W'(c2_skip);
  assign c2_span_bytes = (BYTES_W + 1)'(c2_lane_dw) + (BYTES_W + 1)'(c2_len_bytes_r) +
      (BYTES_W + 1)'(LANES - 1);
  assign c2_nlines = REL_W'(c2_span_bytes >> 6);

  always_comb begin
    for (int d = 0; d < LANES; d++) begin
      c2_lane_mask[d] = LANE_W'(d) >= c2_rot;
    end
  end

  // ERROR EVENTS AND FENCE
  tdy_err_evt_t err_nxt;
  logic         fence_nxt;
  logic         unexpected_advisory;

  function automatic logic dpc_hit(input logic masked, input logic fatal,
                                   input logic [1:0] trigger_en, input logic advisory);
    logic enabled;
    if (masked) begin
      enabled = 1'b0;
    end else if (fatal) begin
      enabled = trigger_en != 2'd0;
    end else begin
      enabled = (trigger_en >= 2'd2) && !advisory;
    end
    return enabled;
  endfunction

  assign unexpected_advisory = !i_port_ctl.unc_severity[UNC_UNEXPECTED_CPL];

  always_comb begin
    err_nxt   = '0;
    fence_nxt = 1'b0;
    if (c2_valid_r && c2_sop_r) begin
      err_nxt.hdr = c2_hdr_r;
      if (c2_unexpected) begin
        err_nxt.unc[UNC_UNEXPECTED_CPL] = 1'b1;
        err_nxt.advisory = unexpected_advisory;
        err_nxt.hdr_valid = 1'b1;
        fence_nxt = dpc_hit(
          i_port_ctl.unc_mask[UNC_UNEXPECTED_CPL],
          i_port_ctl.unc_severity[UNC_UNEXPECTED_CPL],
          i_port_ctl.dpc_trigger_en,
          unexpected_advisory
        );
      end else if (c2_malformed) begin
        err_nxt.unc[UNC_MALFORMED] = 1'b1;
        err_nxt.hdr_valid = 1'b1;
        fence_nxt = dpc_hit(
          i_port_ctl.unc_mask[UNC_MALFORMED],
          i_port_ctl.unc_severity[UNC_MALFORMED],
          i_port_ctl.dpc_trigger_en,
          1'b0
        );
      end else if (c2_rsp == RSP_POISONED && c2_ep_r) begin
        // Poisoned by a bad digest alone, the check stage has logged it
        err_nxt.unc[UNC_POISONED] = 1'b1;
        err_nxt.hdr_valid = 1'b1;
        fence_nxt = dpc_hit(
          i_port_ctl.unc_mask[UNC_POISONED],
          i_port_ctl.unc_severity[UNC_POISONED],
          i_port_ctl.dpc_trigger_en,
          1'b0
        );
      end
    end
  end

  tdy_err_evt_t err_r;
  logic         fence_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r   <= '0;
      fence_r <= 1'b0;
    end else begin
      err_r   <= err_nxt;
      fence_r <= fence_nxt;
    end
  end

  assign o_err_evt = err_r;
  assign o_fence_close = fence_r;

  // STAGE 3
  // Per-completion values load with the first line, the line counters step
  // on every later line.
  logic [LINE_W-1:0] c3_data_r;
  logic [GEN_W-1:0] c3_gen_r;
  logic c3_write_r;
  logic c3_crs_r;
  tdy_rsp_status_e c3_rsp_r;
  logic [LANE_W-1:0] c3_rot_r;
  logic [LANES-1:0] c3_lane_mask_r;
  logic [LINE_IDX_W-1:0] c3_line_r;
  logic [REL_W-1:0] c3_rel_r;  // line index inside the completion, -1 for a lead-in line
  logic [REL_W-1:0] c3_nlines_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c3_valid_r <= 1'b0;
    end else begin
      c3_valid_r <= c2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c2_valid_r) begin
      c3_sop_r  <= c2_sop_r;
      c3_eop_r  <= c2_eop_r;
      c3_data_r <= c2_data_r;
      if (c2_sop_r) begin
        c3_known_r <= c2_known;
        c3_entry_r <= c2_entry_r;
        c3_gen_r <= c2_gen_r;
        c3_rem_r <= c2_rem - c2_avail_r;
        c3_off_r <= c2_off + c2_avail_r;
        c3_exp_la_r <= c2_exp_la + c2_avail_r[6:0];
        c3_ends_r <= c2_ends;
        c3_progress_r <= c2_known && c2_write && !c2_ends;
        c3_write_r <= c2_known && c2_write;
        c3_crs_r <= c2_crs;
        c3_rsp_r <= c2_rsp;
        c3_rot_r <= c2_rot;
        c3_lane_mask_r <= c2_lane_mask;
        c3_line_r <= c2_first_line;
        c3_rel_r <= c2_skip ? '1 : '0;
        c3_nlines_r <= c2_nlines;
      end else begin
        c3_line_r <= c3_line_r + LINE_IDX_W'(1);
        c3_rel_r  <= c3_rel_r + REL_W'(1);
      end
    end
  end

  // ROTATION AND MERGE
  logic [LINE_W-1:0] c3_rotated;
  logic [LINE_W-1:0] c3_merged;
  logic [LINE_W-1:0] carry_r;  // previous line, rotated
  logic              c3_main_we;
  logic              c3_tail_we;
  logic [ REL_W-1:0] c3_rel_next;

  assign c3_rotated = (c3_data_r << {c3_rot_r, 3'b000}) |
      (c3_data_r >> (LINE_W - 32'({c3_rot_r, 3'b000})));

  always_comb begin
    for (int d = 0; d < LANES; d++) begin
      c3_merged[d*8+:8] = c3_lane_mask_r[d] ? c3_rotated[d*8+:8] : carry_r[d*8+:8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (c3_valid_r) begin
      carry_r <= c3_rotated;
    end
  end

  assign c3_rel_next = c3_rel_r + REL_W'(1);
  assign c3_main_we  = c3_valid_r && c3_write_r && !c3_rel_r[REL_W-1] && (c3_rel_r < c3_nlines_r);
  assign c3_tail_we  = c3_valid_r && c3_write_r && c3_eop_r && (c3_rel_next < c3_nlines_r);

  // PROGRESS TABLE WRITE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
    end else begin
      if (c3_valid_r && c3_sop_r && c3_known_r && c3_ends_r) begin
        done_r[c3_entry_r] <= 1'b1;
      end
      if (i_alloc_valid) begin
        done_r[i_alloc_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (c3_valid_r && c3_sop_r && c3_progress_r) begin
      rem_r[c3_entry_r] <= c3_rem_r;
      off_r[c3_entry_r] <= c3_off_r;
      exp_la_r[c3_entry_r] <= c3_exp_la_r;
    end
    if (i_alloc_valid) begin
      rem_r[i_alloc_entry] <= i_alloc_bytes;
      off_r[i_alloc_entry] <= BYTES_W'(i_alloc_lane);
      exp_la_r[i_alloc_entry] <= i_alloc_lower_addr;
      base_r[i_alloc_entry] <= i_alloc_line_base;
      read_r[i_alloc_entry] <= i_alloc_read;
      cfg_r[i_alloc_entry] <= i_alloc_cfg;
    end
  end

  // BUFFER WRITE STAGE
  // The main line and the tail line of one receive line are consecutive,
  // so they always fall in different banks.
  logic                   wr_even_r;
  logic                   wr_odd_r;
  logic [BANK_ADDR_W-1:0] wr_even_addr_r;
  logic [BANK_ADDR_W-1:0] wr_odd_addr_r;
  logic [     LINE_W-1:0] wr_even_data_r;
  logic [     LINE_W-1:0] wr_odd_data_r;
  logic [ LINE_IDX_W-1:0] tail_line;

  assign tail_line = c3_line_r + LINE_IDX_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_even_r <= 1'b0;
      wr_odd_r  <= 1'b0;
    end else begin
      wr_even_r <= (c3_main_we && !c3_line_r[0]) || (c3_tail_we && !tail_line[0]);
      wr_odd_r  <= (c3_main_we && c3_line_r[0]) || (c3_tail_we && tail_line[0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!c3_line_r[0]) begin
      wr_even_addr_r <= c3_line_r[LINE_IDX_W-1:1];
      wr_even_data_r <= c3_merged;
      wr_odd_addr_r  <= tail_line[LINE_IDX_W-1:1];
      wr_odd_data_r  <= c3_rotated;
    end else begin
      wr_odd_addr_r  <= c3_line_r[LINE_IDX_W-1:1];
      wr_odd_data_r  <= c3_merged;
      wr_even_addr_r <= tail_line[LINE_IDX_W-1:1];
      wr_even_data_r <= c3_rotated;
    end
  end

  // BUFFER BANKS
  logic [LINE_W-1:0] even_rdata;
  logic [LINE_W-1:0] odd_rdata;
  logic              rd_odd_r;

  tdy_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(BANK_DEPTH)
  ) u_even_bank (
      .i_clk  (i_clk),
      .i_we   (wr_even_r),
      .i_waddr(wr_even_addr_r),
      .i_wdata(wr_even_data_r),
      .i_re   (i_cbuf_rd),
      .i_raddr(i_cbuf_addr[LINE_IDX_W-1:1]),
      .o_rdata(even_rdata)
  );

  tdy_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(BANK_DEPTH)
  ) u_odd_bank (
      .i_clk  (i_clk),
      .i_we   (wr_odd_r),
      .i_waddr(wr_odd_addr_r),
      .i_wdata(wr_odd_data_r),
      .i_re   (i_cbuf_rd),
      .i_raddr(i_cbuf_addr[LINE_IDX_W-1:1]),
      .o_rdata(odd_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (i_cbuf_rd) begin
      rd_odd_r <= i_cbuf_addr[0];
    end
  end

  assign o_cbuf_data = rd_odd_r ? odd_rdata : even_rdata;

  // REQUEST END TO tdy_tag
  // Sent with the last line, in the cycle its buffer writes happen.
  logic                          upd_valid_r;
  logic            [ENTRY_W-1:0] upd_entry_r;
  logic            [  GEN_W-1:0] upd_gen_r;
  logic                          upd_crs_r;
  tdy_rsp_status_e               upd_status_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
    end else begin
      upd_valid_r <= c3_valid_r && c3_eop_r && c3_known_r && (c3_ends_r || c3_crs_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (c3_valid_r && c3_eop_r) begin
      upd_entry_r <= c3_entry_r;
      upd_gen_r <= c3_gen_r;
      upd_crs_r <= c3_crs_r;
      upd_status_r <= c3_rsp_r;
    end
  end

  assign o_upd_valid = upd_valid_r;
  assign o_upd_entry = upd_entry_r;
  assign o_upd_gen = upd_gen_r;
  assign o_upd_crs = upd_crs_r;
  assign o_upd_status = upd_status_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [   ENTRIES-1:0] sva_ended;
  logic                  sva_in_tlp;
  logic [     REL_W-1:0] sva_resv     [ENTRIES];  // lines reserved by the entry
  logic [LINE_IDX_W-1:0] sva_main_rel;
  logic [LINE_IDX_W-1:0] sva_tail_rel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_ended <= '0;
    end else begin
      if (o_upd_valid && !o_upd_crs) begin
        sva_ended[o_upd_entry] <= 1'b1;
      end
      if (i_alloc_valid) begin
        sva_ended[i_alloc_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_in_tlp <= 1'b0;
    end else if (i_cpl_valid && o_cpl_ready) begin
      sva_in_tlp <= !i_cpl.eop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      sva_resv[i_alloc_entry] <= REL_W'(((BYTES_W + 1)'(i_alloc_lane) +
          (BYTES_W + 1)'(i_alloc_read ? i_alloc_bytes : '0) + (BYTES_W + 1)'(LANES - 1)) >> 6);
    end
  end

  assign sva_main_rel = c3_line_r - base_r[c3_entry_r];
  assign sva_tail_rel = tail_line - base_r[c3_entry_r];

  a_ready_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_cpl_ready);

  a_sop_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid && o_cpl_ready |-> i_cpl.sop == !sva_in_tlp);

  // Buffer lines are written only inside the reservation of a read
  a_main_write_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c3_main_we |-> read_r[c3_entry_r] && (REL_W'(sva_main_rel) < sva_resv[c3_entry_r]));

  a_tail_write_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c3_tail_we |-> REL_W'(sva_tail_rel) < sva_resv[c3_entry_r]);

  a_banks_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c3_main_we && c3_tail_we |-> c3_line_r[0] != tail_line[0]);

  // No request is ended twice from here
  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_upd_valid && !o_upd_crs |-> !sva_ended[o_upd_entry]);

  a_crs_only_cfg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_upd_valid && o_upd_crs |-> cfg_r[o_upd_entry]);
`endif

endmodule
