// Update port of the tag table: picks one event per cycle and decides what it does to its entry.
module tdy_tag_upd
  import tdy_pkg::*;
  import tdy_tag_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = TAG_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // from tdy_cpl
    input logic                              i_upd_valid,
    input logic            [TAG_ENTRY_W-1:0] i_upd_entry,
    input logic            [  TAG_GEN_W-1:0] i_upd_gen,
    input logic                              i_upd_crs,
    input tdy_rsp_status_e                   i_upd_status,

    // flush walk
    input logic                              i_flush_active,
    input logic            [TAG_ENTRY_W-1:0] i_flush_ptr,
    input tdy_rsp_status_e                   i_flush_status,
    input logic                              i_flush_quarantine,

    // timer scan
    input logic                             i_scan_valid,
    input logic           [TAG_ENTRY_W-1:0] i_scan_idx,
    input logic           [  TAG_GEN_W-1:0] i_scan_gen,
    input tdy_tag_event_e                   i_scan_kind,

    // entry table
    input tdy_tag_state_e                   i_state    [NUM_ENTRIES],
    input logic           [  TAG_GEN_W-1:0] i_gen      [NUM_ENTRIES],
    input logic           [NUM_ENTRIES-1:0] i_resend,
    input logic           [NUM_ENTRIES-1:0] i_single,
    input logic           [NUM_ENTRIES-1:0] i_vid_read,
    input logic                             i_crs_sv_en,

    output logic                              o_valid,
    output logic            [TAG_ENTRY_W-1:0] o_idx,
    output tdy_tag_event_e                    o_kind,
    output logic                              o_apply,          // the event changes its entry
    output logic                              o_answer,         // and answers its request
    output tdy_rsp_status_e                   o_answer_status,
    output logic                              o_to_quarantine,
    output logic                              o_timeout
);

  localparam int unsigned ENTRY_W = TAG_ENTRY_W;
  localparam int unsigned GEN_W = TAG_GEN_W;

  // EVENT PICK
  // Completion events win, then the flush walk, then the timer scan. A scan
  // event that loses is dropped and comes back on the next round.
  logic                          upd_valid;
  logic            [ENTRY_W-1:0] upd_idx;
  logic            [  GEN_W-1:0] upd_gen;
  tdy_tag_event_e                upd_kind;
  tdy_rsp_status_e               upd_status;
  tdy_tag_state_e                upd_state;
  logic                          upd_match;

  always_comb begin
    upd_valid = 1'b1;
    upd_idx = i_scan_idx;
    upd_gen = i_scan_gen;
    upd_kind = i_scan_kind;
    upd_status = RSP_OK;
    if (i_upd_valid) begin
      upd_idx = i_upd_entry;
      upd_gen = i_upd_gen;
      upd_kind = i_upd_crs ? EV_CRS : EV_END;
      upd_status = i_upd_status;
    end else if (i_flush_active) begin
      upd_idx = i_flush_ptr;
      upd_gen = i_gen[i_flush_ptr];
      upd_kind = EV_FLUSH;
      upd_status = i_flush_status;
    end else begin
      upd_valid = i_scan_valid;
    end
  end

  assign upd_state = i_state[upd_idx];
  assign upd_match = (32'(upd_idx) < NUM_ENTRIES) && (i_gen[upd_idx] == upd_gen);

  // EVENT ACTION
  always_comb begin
    o_apply = 1'b0;
    o_answer = 1'b0;
    o_answer_status = upd_status;
    o_to_quarantine = 1'b0;
    o_timeout = 1'b0;
    if (upd_valid && upd_match) begin
      unique case (upd_kind)
        EV_END: begin
          o_apply = (upd_state == ST_PEND) && !i_resend[upd_idx];
          o_answer = o_apply;
          o_to_quarantine = !((upd_status == RSP_OK) || (upd_status == RSP_CRS_VISIBLE) ||
              (i_single[upd_idx] && ((upd_status == RSP_UR) || (upd_status == RSP_CA))));
        end
        EV_CRS: begin
          o_apply = (upd_state == ST_PEND) && !i_resend[upd_idx];
          o_answer = o_apply && i_crs_sv_en && i_vid_read[upd_idx];
          o_answer_status = RSP_CRS_VISIBLE;
        end
        // A walk with the link up leaves quarantined and free entries alone
        EV_FLUSH: begin
          o_answer = (upd_state == ST_PEND) || (upd_state == ST_CRS_WAIT);
          o_apply = o_answer || !i_flush_quarantine;
          o_to_quarantine = i_flush_quarantine;
        end
        EV_TIMEOUT: begin
          o_apply = upd_state == ST_PEND;
          o_answer = o_apply;
          o_answer_status = RSP_TIMEOUT;
          o_to_quarantine = 1'b1;
          o_timeout = o_apply;
        end
        EV_QUAR_EXPIRE: begin
          o_apply = upd_state == ST_QUAR;
        end
        EV_RESEND: begin
          o_apply = upd_state == ST_CRS_WAIT;
        end
        EV_CRS_LIMIT: begin
          o_apply = upd_state == ST_CRS_WAIT;
          o_answer = o_apply;
          o_answer_status = RSP_UR;
        end
        default: o_apply = 1'b0;
      endcase
    end
  end

  assign o_valid = upd_valid;
  assign o_idx   = upd_idx;
  assign o_kind  = upd_kind;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_answer_applies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_answer |-> o_apply);

  a_timeout_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_timeout |-> o_answer);

  a_flush_quarantines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_apply && (o_kind == EV_FLUSH) && i_flush_quarantine |-> o_answer && o_to_quarantine);
`endif

endmodule
