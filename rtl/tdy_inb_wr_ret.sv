// Issued-burst FIFO, B responses, posted-write retirement and error logging of the inbound write path.
module tdy_inb_wr_ret
  import tdy_pkg::*;
#(
    parameter int unsigned BURSTS = 64,  // issued bursts awaiting their B
    parameter int unsigned DIRECT_DEPTH = 8  // TLPs retiring without a B
) (
    input logic i_clk,
    input logic i_rst_n,

    // HEADERS OF OUTSTANDING TLPS
    input logic               i_hdr_we,
    input logic         [5:0] i_hdr_slot,
    input tdy_tlp_hdr_t       i_hdr,

    // ISSUED BURSTS
    input  logic                        i_push_valid,
    input  logic                        i_push_msi,
    input  logic                        i_push_last,   // last burst of its TLP
    input  logic [                 5:0] i_push_slot,
    output logic [$clog2(BURSTS+1)-1:0] o_count,

    // B RESPONSES
    input logic           i_b_valid,
    input tdy_axi_bresp_t i_b,

    // TLPS ENDING WITHOUT A B OF THEIR LAST BURST
    input  logic       i_end_valid,
    input  logic [5:0] i_end_slot,
    input  logic       i_end_cut,     // some bursts issued, retire after their B
    input  logic       i_end_miss,    // no inbound window, log UR
    output logic       o_end_ready,
    input  logic       i_zero_valid,  // write of no bytes
    input  logic [5:0] i_zero_slot,
    output logic       o_zero_ready,

    // RESULTS
    output logic               o_p_retire_valid,
    output logic         [5:0] o_p_retire_slot,
    output logic               o_msi_b_done,
    output logic         [1:0] o_msi_bresp,
    output tdy_err_evt_t       o_err_evt,
    output logic               o_cut_idle,
    output logic               o_idle
);

  localparam int unsigned COUNT_W = $clog2(BURSTS + 1);
  localparam int unsigned DIRECT_COUNT_W = $clog2(DIRECT_DEPTH + 1);

  typedef struct packed {
    logic       msi;
    logic       last;
    logic [5:0] slot;
  } burst_t;

  // ISSUED BURST FIFO
  burst_t head;
  logic   head_valid;
  logic   push_ready;
  logic   pop;
  burst_t push_entry;

  assign push_entry = '{msi: i_push_msi, last: i_push_last, slot: i_push_slot};
  assign pop = i_b_valid;

  tdy_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURSTS)
  ) u_bursts (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_push_valid),
      .i_push_data (push_entry),
      .o_push_ready(push_ready),
      .o_pop_valid (head_valid),
      .o_pop_data  (head),
      .i_pop_ready (pop),
      .o_count     (o_count)
  );

  // B OF THE HEAD BURST
  logic b_error;
  logic b_host;
  logic b_retire;
  logic b_log;
  logic err_acc_r;

  assign b_error  = i_b.resp[1];
  assign b_host   = pop && !head.msi;
  assign b_retire = b_host && head.last;
  assign b_log    = b_retire && (err_acc_r || b_error);

  // CUT TLP
  // A TLP cut by link down or containment retires once every burst queued
  // at the cut has its B, so its last issued burst is covered.
  logic cut_pending_r;
  logic [COUNT_W-1:0] cut_count_r;
  logic [5:0] cut_slot_r;
  logic cut_due;
  logic cut_log;
  logic [COUNT_W-1:0] count_nxt;

  assign count_nxt = o_count + COUNT_W'(i_push_valid) - COUNT_W'(pop);
  assign cut_due   = cut_pending_r && (cut_count_r == '0);
  assign cut_log   = cut_due && err_acc_r;

  // SHARED RESOURCES
  // The header RAM read port serves B errors first, then the cut TLP, then
  // window misses. The direct retirement FIFO takes the cut TLP first.
  logic direct_push;
  logic [5:0] direct_push_slot;
  logic direct_ready;
  logic direct_valid;
  logic [5:0] direct_slot;
  logic direct_pop;
  logic [DIRECT_COUNT_W-1:0] direct_count;
  logic cut_go;
  logic end_go;
  logic zero_go;
  logic end_needs_read;

  assign cut_go = cut_due && direct_ready && !(cut_log && b_log);
  assign end_needs_read = i_end_miss && !i_end_cut;
  assign o_end_ready = i_end_cut ? !cut_pending_r
      : (direct_ready && !cut_due && !(end_needs_read && b_log));
  assign end_go = i_end_valid && o_end_ready;
  assign o_zero_ready = direct_ready && !cut_due && !(i_end_valid && !i_end_cut);
  assign zero_go = i_zero_valid && o_zero_ready;

  always_comb begin
    direct_push = 1'b0;
    direct_push_slot = cut_slot_r;
    if (cut_go) begin
      direct_push = 1'b1;
    end else if (end_go && !i_end_cut) begin
      direct_push = 1'b1;
      direct_push_slot = i_end_slot;
    end else if (zero_go) begin
      direct_push = 1'b1;
      direct_push_slot = i_zero_slot;
    end
  end

  assign direct_pop = direct_valid && !b_retire;

  tdy_fifo #(
      .WIDTH(6),
      .DEPTH(DIRECT_DEPTH)
  ) u_direct (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(direct_push),
      .i_push_data (direct_push_slot),
      .o_push_ready(direct_ready),
      .o_pop_valid (direct_valid),
      .o_pop_data  (direct_slot),
      .i_pop_ready (direct_pop),
      .o_count     (direct_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_pending_r <= 1'b0;
      cut_count_r <= '0;
      cut_slot_r <= '0;
      err_acc_r <= 1'b0;
    end else begin
      if (end_go && i_end_cut) begin
        cut_pending_r <= 1'b1;
        cut_count_r <= count_nxt;
        cut_slot_r <= i_end_slot;
      end else if (cut_go) begin
        cut_pending_r <= 1'b0;
      end else if (cut_pending_r && pop) begin
        cut_count_r <= cut_count_r - COUNT_W'(1);
      end
      if (b_retire || cut_go) begin
        err_acc_r <= 1'b0;
      end else if (b_host && b_error) begin
        err_acc_r <= 1'b1;
      end
    end
  end

  // RETIREMENT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_p_retire_valid <= 1'b0;
      o_p_retire_slot <= '0;
      o_msi_b_done <= 1'b0;
      o_msi_bresp <= '0;
    end else begin
      o_p_retire_valid <= b_retire || direct_pop;
      o_p_retire_slot <= b_retire ? head.slot : direct_slot;
      o_msi_b_done <= pop && head.msi;
      o_msi_bresp <= i_b.resp;
    end
  end

  // HEADER LOG
  logic hdr_re;
  logic [5:0] hdr_raddr;
  logic [HDR_W-1:0] hdr_rdata;
  logic log_ca_r;
  logic log_ur_r;

  always_comb begin
    hdr_re = 1'b1;
    hdr_raddr = i_end_slot;
    if (b_log) begin
      hdr_raddr = head.slot;
    end else if (cut_go && cut_log) begin
      hdr_raddr = cut_slot_r;
    end else if (end_go && end_needs_read) begin
      hdr_raddr = i_end_slot;
    end else begin
      hdr_re = 1'b0;
    end
  end

  tdy_ram_1r1w #(
      .WIDTH(HDR_W),
      .DEPTH(64)
  ) u_hdr (
      .i_clk  (i_clk),
      .i_we   (i_hdr_we),
      .i_waddr(i_hdr_slot),
      .i_wdata(i_hdr),
      .i_re   (hdr_re),
      .i_raddr(hdr_raddr),
      .o_rdata(hdr_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_ca_r <= 1'b0;
      log_ur_r <= 1'b0;
    end else begin
      log_ca_r <= b_log || (cut_go && cut_log);
      log_ur_r <= !b_log && !(cut_go && cut_log) && end_go && end_needs_read;
    end
  end

  always_comb begin
    o_err_evt = '0;
    o_err_evt.unc[UNC_CA] = log_ca_r;
    o_err_evt.unc[UNC_UR] = log_ur_r;
    o_err_evt.hdr_valid = log_ca_r || log_ur_r;
    o_err_evt.hdr = hdr_rdata;
  end

  assign o_cut_idle = !cut_pending_r;
  assign o_idle = !head_valid && !direct_valid && !cut_pending_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> push_ready);

  a_b_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_b_valid |-> head_valid && (i_b.slot == '0));

  a_one_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_end_valid && i_end_cut |-> !i_end_miss);

  a_cut_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cut_pending_r |-> cut_count_r <= o_count);

  a_direct_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(direct_count) <= DIRECT_DEPTH);

  a_one_log :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(log_ca_r && log_ur_r));
`endif

endmodule
