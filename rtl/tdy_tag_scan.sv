// Timer base and timer scan of the tag table, one entry per cycle.
module tdy_tag_scan
  import tdy_pkg::*;
  import tdy_tag_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = TAG_ENTRIES,
    parameter int unsigned STAMP_W = TIMER_US_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,

    input logic                  i_cto_disable,
    input logic [TIMER_US_W-1:0] i_cto_us,
    input logic [          15:0] i_crs_interval_us,
    input logic [TIMER_US_W-1:0] i_crs_limit_us,

    output logic [STAMP_W-1:0] o_now,

    // entry table read at the scan pointer
    output logic           [TAG_ENTRY_W-1:0] o_scan_idx,
    input  tdy_tag_state_e                   i_scan_state,
    input  logic           [  TAG_GEN_W-1:0] i_scan_gen,
    input  logic           [    STAMP_W-1:0] i_scan_stamp,
    input  logic           [    STAMP_W-1:0] i_scan_crs_stamp,

    // event for the update port
    output logic                             o_ev_valid,
    output logic           [TAG_ENTRY_W-1:0] o_ev_idx,
    output logic           [  TAG_GEN_W-1:0] o_ev_gen,
    output tdy_tag_event_e                   o_ev_kind
);

  localparam int unsigned ENTRY_W = TAG_ENTRY_W;
  localparam int unsigned GEN_W = TAG_GEN_W;

  // TIMER BASE
  logic [STAMP_W-1:0] now_r;
  logic [STAMP_W-1:0] cto_limit_r;
  logic               cto_en_r;
  logic [STAMP_W-1:0] crs_interval_r;
  logic [STAMP_W-1:0] crs_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
      cto_limit_r <= STAMP_W'(CTO_DEFAULT_US);
      cto_en_r <= 1'b0;
      crs_interval_r <= '0;
      crs_limit_r <= '0;
    end else begin
      if (i_tick_1us) begin
        now_r <= now_r + STAMP_W'(1);
      end
      cto_limit_r <= (i_cto_us == '0) ? STAMP_W'(CTO_DEFAULT_US) : STAMP_W'(i_cto_us);
      cto_en_r <= !i_cto_disable;
      crs_interval_r <= STAMP_W'(i_crs_interval_us);
      crs_limit_r <= STAMP_W'(i_crs_limit_us);
    end
  end

  assign o_now = now_r;

  // TIMER SCAN
  // One entry per cycle over three stages: read, subtract, compare. The
  // event names the state and generation it saw, so a stale one is dropped.
  logic           [ENTRY_W-1:0] scan_ptr_r;
  logic                         s1_valid_r;
  logic           [ENTRY_W-1:0] s1_idx_r;
  tdy_tag_state_e               s1_state_r;
  logic           [  GEN_W-1:0] s1_gen_r;
  logic           [STAMP_W-1:0] s1_stamp_r;
  logic           [STAMP_W-1:0] s1_crs_stamp_r;
  logic                         s2_valid_r;
  logic           [ENTRY_W-1:0] s2_idx_r;
  tdy_tag_state_e               s2_state_r;
  logic           [  GEN_W-1:0] s2_gen_r;
  logic           [STAMP_W-1:0] s2_elapsed_r;
  logic           [STAMP_W-1:0] s2_crs_elapsed_r;
  logic                         scan_ev_valid_r;
  logic           [ENTRY_W-1:0] scan_ev_idx_r;
  logic           [  GEN_W-1:0] scan_ev_gen_r;
  tdy_tag_event_e               scan_ev_kind_r;
  logic                         scan_ev_valid_nxt;
  tdy_tag_event_e               scan_ev_kind_nxt;

  always_comb begin
    scan_ev_valid_nxt = 1'b0;
    scan_ev_kind_nxt  = EV_TIMEOUT;
    if (s2_valid_r) begin
      unique case (s2_state_r)
        ST_PEND: begin
          scan_ev_valid_nxt = cto_en_r && (s2_elapsed_r >= cto_limit_r);
          scan_ev_kind_nxt  = EV_TIMEOUT;
        end
        ST_QUAR: begin
          scan_ev_valid_nxt = s2_elapsed_r >= cto_limit_r;
          scan_ev_kind_nxt  = EV_QUAR_EXPIRE;
        end
        ST_CRS_WAIT: begin
          if (s2_crs_elapsed_r >= crs_limit_r) begin
            scan_ev_valid_nxt = 1'b1;
            scan_ev_kind_nxt  = EV_CRS_LIMIT;
          end else begin
            scan_ev_valid_nxt = s2_elapsed_r >= crs_interval_r;
            scan_ev_kind_nxt  = EV_RESEND;
          end
        end
        default: scan_ev_valid_nxt = 1'b0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_ptr_r <= '0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      scan_ev_valid_r <= 1'b0;
    end else begin
      scan_ptr_r <= (scan_ptr_r == ENTRY_W'(NUM_ENTRIES - 1)) ? '0 : scan_ptr_r + ENTRY_W'(1);
      s1_valid_r <= 1'b1;
      s2_valid_r <= s1_valid_r;
      scan_ev_valid_r <= scan_ev_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_idx_r <= scan_ptr_r;
    s1_state_r <= i_scan_state;
    s1_gen_r <= i_scan_gen;
    s1_stamp_r <= i_scan_stamp;
    s1_crs_stamp_r <= i_scan_crs_stamp;
    s2_idx_r <= s1_idx_r;
    s2_state_r <= s1_state_r;
    s2_gen_r <= s1_gen_r;
    s2_elapsed_r <= now_r - s1_stamp_r;
    s2_crs_elapsed_r <= now_r - s1_crs_stamp_r;
    scan_ev_idx_r <= s2_idx_r;
    scan_ev_gen_r <= s2_gen_r;
    scan_ev_kind_r <= scan_ev_kind_nxt;
  end

  assign o_scan_idx = scan_ptr_r;
  assign o_ev_valid = scan_ev_valid_r;
  assign o_ev_idx   = scan_ev_idx_r;
  assign o_ev_gen   = scan_ev_gen_r;
  assign o_ev_kind  = scan_ev_kind_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_scan_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(scan_ptr_r) < NUM_ENTRIES);
`endif

endmodule
