// Write side of the receive buffer: room check, line assembly, commit, rewind and free lines.
module tdy_rxq_wr
  import tdy_pkg::*;
  import tdy_rxq_pkg::*;
#(
    parameter int unsigned BEAT_W = MAC_W,
    parameter int unsigned LINES = 256,
    parameter int unsigned P_LINES = 111,
    parameter int unsigned NP_LINES = 12,
    parameter int unsigned STAMP_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dl_up,

    // FROM tdy_inb_chk
    input  logic         i_beat_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Lines hold whole beats, so the end index and the bits above BEAT_W are not needed.
    input  tdy_rx_beat_t i_beat,
    // verilator lint_on UNUSEDSIGNAL
    input  tdy_rx_desc_t i_desc,
    input  logic         i_commit,
    input  logic         i_ovf_trigger_en,
    output logic         o_ovf_fence,       // pulse

    // RAM WRITE PORT
    output logic                     o_ram_we,
    output logic [$clog2(LINES)-1:0] o_ram_waddr,
    output logic [       LINE_W-1:0] o_ram_wdata,

    // DESCRIPTOR QUEUES
    output logic           [RXQ_REGIONS-1:0] o_dq_push,
    output tdy_rxq_entry_t                   o_dq_entry,
    output logic           [    STAMP_W-1:0] o_stamp,         // posted TLPs committed
    input  logic           [RXQ_REGIONS-1:0] i_dq_push_ready,

    // FROM THE READ SIDE
    input logic [RXQ_REGIONS-1:0] i_freed,  // a TLP left last cycle
    input logic [RXQ_LINES_W-1:0] i_freed_lines,
    input logic [RXQ_REGIONS-1:0][RXQ_LINES_W-1:0] i_held_lines,  // lines of the TLP being read
    input logic [RXQ_REGIONS-1:0][$clog2(LINES)-1:0] i_read_end,  // line after the TLP being read
    input logic [STAMP_W-1:0] i_p_started,  // posted TLPs handed to the heads

    // COMMIT AND DROP
    output logic                          o_store,         // TLP committed
    output logic                          o_overflow,      // accepted TLP without room
    output logic       [             1:0] o_region,        // of the TLP at the input
    output logic                          o_drop,          // accepted TLP dropped at its end beat
    output logic       [RXQ_CREDIT_W-1:0] o_drop_credits,
    output logic                          o_cpl_in_valid,
    output tdy_route_e                    o_cpl_in_route,

    output tdy_err_evt_t o_err_evt
);

  localparam int unsigned ADDR_W = $clog2(LINES);
  localparam int unsigned FREE_W = $clog2(LINES + 1);
  localparam int unsigned BEATS_PER_LINE = LINE_W / BEAT_W;
  localparam int unsigned HALF_W = LINE_W / 2;

  localparam logic [ADDR_W-1:0] REGION_BASE[RXQ_REGIONS] = '{
      ADDR_W'(tdy_rxq_base(0, P_LINES, NP_LINES)),
      ADDR_W'(tdy_rxq_base(1, P_LINES, NP_LINES)),
      ADDR_W'(tdy_rxq_base(2, P_LINES, NP_LINES))
  };
  localparam logic [ADDR_W-1:0] REGION_LAST[RXQ_REGIONS] = '{
      ADDR_W'(P_LINES - 1),
      ADDR_W'(P_LINES + NP_LINES - 1),
      ADDR_W'(LINES - 1)
  };
  localparam logic [FREE_W-1:0] REGION_SIZE[RXQ_REGIONS] = '{
      FREE_W'(tdy_rxq_size(0, LINES, P_LINES, NP_LINES)),
      FREE_W'(tdy_rxq_size(1, LINES, P_LINES, NP_LINES)),
      FREE_W'(tdy_rxq_size(2, LINES, P_LINES, NP_LINES))
  };

  if (BEAT_W != 256 && BEAT_W != 512) begin : g_width_err
    $fatal(1, "tdy_rxq_wr: BEAT_W must be 256 or 512, not %0d", BEAT_W);
  end

  function automatic logic [ADDR_W-1:0] next_addr(input logic [ADDR_W-1:0] addr,
                                                  input logic [1:0] region);
    return (addr == REGION_LAST[region]) ? REGION_BASE[region] : addr + ADDR_W'(1);
  endfunction

  // STATE
  logic [ADDR_W-1:0] commit_addr_r[RXQ_REGIONS];
  logic [FREE_W-1:0] free_r[RXQ_REGIONS];
  logic [STAMP_W-1:0] p_count_r;
  logic wr_active_r;  // TLP being written
  logic wr_skip_r;  // TLP that found no room
  logic wr_overrun_r;
  logic [1:0] wr_region_r;
  logic [ADDR_W-1:0] wr_addr_r;
  logic [RXQ_LINES_W-1:0] wr_count_r;
  logic [RXQ_LINES_W-1:0] wr_lines_r;
  logic ovf_block_r;

  // CURRENT BEAT
  logic beat;
  logic start;
  logic at_end;
  logic fits;
  logic [1:0] cur_region;
  logic cur_active;
  logic cur_skip;
  logic cur_overrun;
  logic [ADDR_W-1:0] cur_addr;
  logic [RXQ_LINES_W-1:0] cur_count;
  logic line_done;  // this beat completes a line
  logic line_overrun;
  logic line_write;
  logic [ADDR_W-1:0] addr_after;
  logic [RXQ_LINES_W-1:0] count_after;
  logic commit_eff;
  logic store;
  logic overflow;
  logic [LEN_W:0] len_dws;
  logic [RXQ_CREDIT_W-1:0] tlp_credits;

  assign beat = i_beat_valid && i_dl_up;
  assign start = beat && i_beat.sop;
  assign at_end = beat && i_beat.eop;

  assign fits = (i_desc.lines != '0)
      && (FREE_W'(i_desc.lines) <= free_r[i_desc.fc_type])
      && i_dq_push_ready[i_desc.fc_type];

  assign cur_region = start ? i_desc.fc_type : wr_region_r;
  assign cur_active = start ? fits : wr_active_r;
  assign cur_skip = start ? !fits : wr_skip_r;
  assign cur_overrun = start ? 1'b0 : wr_overrun_r;
  assign cur_addr = start ? commit_addr_r[i_desc.fc_type] : wr_addr_r;
  assign cur_count = start ? '0 : wr_count_r;

  // LINE ASSEMBLY
  // A 512-bit beat is one line. Two 256-bit beats make a line, and a TLP
  // always starts a new one.
  if (BEATS_PER_LINE == 1) begin : g_wide
    assign line_done   = 1'b1;
    assign o_ram_wdata = i_beat.data[LINE_W-1:0];
  end else begin : g_narrow
    logic              half_valid_r;
    logic              cur_half_valid;
    logic [HALF_W-1:0] half_r;

    assign cur_half_valid = start ? 1'b0 : half_valid_r;
    assign line_done = cur_half_valid || i_beat.eop;
    assign o_ram_wdata = cur_half_valid ? {i_beat.data[HALF_W-1:0], half_r}
                                        : {{HALF_W{1'b0}}, i_beat.data[HALF_W-1:0]};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_dl_up) begin
        half_valid_r <= 1'b0;
      end else if (beat) begin
        half_valid_r <= cur_active && !cur_half_valid && !i_beat.eop;
      end
    end

    always_ff @(posedge i_clk) begin
      if (beat && !cur_half_valid) begin
        half_r <= i_beat.data[HALF_W-1:0];
      end
    end
  end

  // A TLP never writes more lines than it reserved
  assign line_overrun = cur_count >= (start ? i_desc.lines : wr_lines_r);
  assign line_write = beat && cur_active && line_done && !line_overrun;
  assign addr_after = line_write ? next_addr(cur_addr, cur_region) : cur_addr;
  assign count_after = line_write ? cur_count + RXQ_LINES_W'(1) : cur_count;

  assign o_ram_we = line_write;
  assign o_ram_waddr = cur_addr;

  // COMMIT OR REWIND
  // The TLP right behind an overflow at trigger severity is refused here,
  // because the check stage folds the overflow into its fence a cycle later.
  assign commit_eff = i_commit && !ovf_block_r;
  assign store = at_end && cur_active && commit_eff && !cur_overrun && !(line_done && line_overrun);
  assign overflow = at_end && cur_skip && commit_eff;

  assign len_dws = (i_desc.hdr.dw0.length == '0) ? (LEN_W + 1)'(1024)
                                                 : {1'b0, i_desc.hdr.dw0.length};
  assign tlp_credits = tdy_fmt_has_data(
      i_desc.hdr.dw0.fmt
  ) ? RXQ_CREDIT_W'(({1'b0, len_dws} + (LEN_W + 2)'(3)) >> 2) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dl_up) begin
      wr_active_r <= 1'b0;
      wr_skip_r <= 1'b0;
      wr_overrun_r <= 1'b0;
      ovf_block_r <= 1'b0;
    end else begin
      ovf_block_r <= overflow && i_ovf_trigger_en;
      if (beat) begin
        wr_active_r  <= cur_active && !i_beat.eop;
        wr_skip_r    <= cur_skip && !i_beat.eop;
        wr_overrun_r <= cur_overrun || (cur_active && line_done && line_overrun);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      wr_region_r <= cur_region;
      wr_addr_r   <= addr_after;
      wr_count_r  <= count_after;
      if (start) begin
        wr_lines_r <= i_desc.lines;
      end
    end
  end

  assign o_store = store;
  assign o_overflow = overflow;
  assign o_region = cur_region;
  assign o_drop = at_end && i_beat.ok && !store && !overflow;
  assign o_drop_credits = tlp_credits;
  assign o_ovf_fence = ovf_block_r;
  assign o_cpl_in_valid = store && (cur_region == 2'(FC_CPL));
  assign o_cpl_in_route = i_desc.route;

  // DESCRIPTOR PUSH
  always_comb begin
    o_dq_push = '0;
    o_dq_push[cur_region] = store;
    o_dq_entry.route = i_desc.route;
    o_dq_entry.poisoned = i_desc.poisoned;
    o_dq_entry.lines = count_after;
    o_dq_entry.credits = tlp_credits;
  end

  assign o_stamp = p_count_r;

  // COMMIT POINTERS
  // While the link is down every committed TLP that has not started to be
  // read is erased, so the commit pointer goes back to the end of the TLP
  // being read and the posted count to the posted TLPs handed to the heads.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_count_r <= '0;
      for (int r = 0; r < RXQ_REGIONS; r++) begin
        commit_addr_r[r] <= REGION_BASE[r];
      end
    end else if (!i_dl_up) begin
      p_count_r <= i_p_started;
      for (int r = 0; r < RXQ_REGIONS; r++) begin
        commit_addr_r[r] <= i_read_end[r];
      end
    end else if (store) begin
      commit_addr_r[cur_region] <= addr_after;
      if (cur_region == 2'(FC_P)) begin
        p_count_r <= p_count_r + STAMP_W'(1);
      end
    end
  end

  // FREE LINES
  // Lines come back one cycle after the last line of their TLP was read.
  for (genvar r = 0; r < RXQ_REGIONS; r++) begin : g_free
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        free_r[r] <= REGION_SIZE[r];
      end else if (!i_dl_up) begin
        free_r[r] <= REGION_SIZE[r] - FREE_W'(i_held_lines[r]);
      end else begin
        free_r[r] <= free_r[r]
            - ((store && cur_region == 2'(r)) ? FREE_W'(count_after) : '0)
            + (i_freed[r] ? FREE_W'(i_freed_lines) : '0);
      end
    end
  end

  // OVERFLOW EVENT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err_evt <= '0;
    end else begin
      o_err_evt.cor <= '0;
      o_err_evt.advisory <= 1'b0;
      o_err_evt.unc <= '0;
      o_err_evt.unc[UNC_RX_OVERFLOW] <= overflow;
      o_err_evt.hdr_valid <= overflow;
      if (overflow) begin
        o_err_evt.hdr <= i_desc.hdr;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_free_bound_p :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r[0] <= REGION_SIZE[0]);

  a_free_bound_np :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r[1] <= REGION_SIZE[1]);

  a_free_bound_cpl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r[2] <= REGION_SIZE[2]);

  a_dq_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |o_dq_push |-> |(o_dq_push & i_dq_push_ready));

  a_valid_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start |-> i_desc.fc_type != tdy_fc_type_e'(2'd3));

  a_one_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_freed));
`endif

  // Fence property of the proof in formal/fence, also run in simulation:
  // nothing enters the buffer without the commit of the check stage.
`ifdef FORMAL
  a_store_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !store || (i_commit && !ovf_block_r));
`elsif SYNTHESIS
`else
  a_store_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !store || (i_commit && !ovf_block_r));
`endif

endmodule
