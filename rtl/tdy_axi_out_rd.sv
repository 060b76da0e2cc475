// Read splitter, tracker entries in per-ID order, and refused reads queued behind them.
module tdy_axi_out_rd
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ID_W = 8,
    parameter int unsigned TRACK_ENTRIES = 256,
    localparam int unsigned READ_ENTRIES = TRACK_ENTRIES - NPW_SLOTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // DECODED AR
    output logic                       o_ar_ready,
    input  logic                       i_ar_accept,
    input  logic                       i_cmd_valid,
    input  logic         [   ID_W-1:0] i_cmd_id,
    input  tdy_out_cmd_t               i_cmd,
    input  logic         [B_SLOTS-1:0] i_cmd_wait,   // posted writes whose AW came first

    // POSTED WRITES STILL TO BE QUEUED
    input logic [NUM_PORTS-1:0][B_SLOTS-1:0] i_wpend,     // per port
    input logic [  B_SLOTS-1:0]              i_wpend_all, // any port

    input tdy_glb_ctl_t                    i_glb_ctl,
    input tdy_bridge_cfg_t [NUM_PORTS-1:0] i_bridge,

    // REQUESTS TO tdy_tag
    output logic        [NUM_PORTS-1:0] o_np_valid,
    output tdy_np_req_t [NUM_PORTS-1:0] o_np,
    input  logic        [NUM_PORTS-1:0] i_np_ready,
    input  logic        [NUM_PORTS-1:0] i_tag_free,
    input  logic        [NUM_PORTS-1:0] i_wnp_valid,  // non-posted writes
    input  tdy_np_req_t [NUM_PORTS-1:0] i_wnp,
    output logic        [NUM_PORTS-1:0] o_wnp_take,
    input  logic        [NUM_PORTS-1:0] i_rsp_valid,
    input  tdy_np_rsp_t [NUM_PORTS-1:0] i_rsp,

    // LOCAL READS
    output logic                        o_lrd_valid,
    output logic          [TRACK_W-1:0] o_lrd_entry,
    output tdy_lcfg_req_t               o_lrd,
    output logic          [ PORT_W-1:0] o_lrd_port,
    input  logic                        i_lrd_ready,
    input  logic                        i_lrd_done,
    input  logic          [TRACK_W-1:0] i_lrd_done_entry,

    // R ENGINE
    output logic                               o_rinfo_we,
    output logic            [     TRACK_W-1:0] o_rinfo_entry,
    output tdy_out_rinfo_t                     o_rinfo,
    output logic            [READ_ENTRIES-1:0] o_sendable,
    input  logic            [     TRACK_W-1:0] i_pick,
    output logic            [        ID_W-1:0] o_pick_id,
    output tdy_rsp_status_e                    o_pick_status,
    output logic            [             5:0] o_pick_line_base,
    output logic            [             3:0] o_pick_lines,
    input  logic                               i_release,
    input  logic            [     TRACK_W-1:0] i_release_entry,
    input  logic            [      PORT_W-1:0] i_release_port,
    input  logic                               i_release_tlp,

    // READ WAIT LIMIT
    input logic                                 i_tick_1us,
    input logic [NUM_PORTS-1:0][TIMER_US_W-1:0] i_tx_stall_us
);

  localparam int unsigned LRD_DEPTH = 2;
  localparam int unsigned LRD_COUNT_W = $clog2(LRD_DEPTH + 1);

  // One entry class per port and one for reads without a TLP
  localparam int unsigned MAX_SPLITS = (1 << PAGE_W) >> 7;  // a 4 KB burst at 128-byte splits
  localparam int unsigned CLASS_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned SPLITS_W = $clog2(MAX_SPLITS + 1);
  localparam int unsigned REQ_W = 2 + 4 + 6 + HDR_W;

  // SPLITTER
  logic                           entry_avail;
  logic         [    TRACK_W-1:0] entry_next;
  logic                           entry_take;
  logic                           split_busy;
  logic                           split_go;
  logic                           split_tlp;
  logic         [    CLASS_W-1:0] split_class;
  logic         [     PORT_W-1:0] split_port;
  logic         [   SPLITS_W-1:0] split_splits;
  logic                           room_ok;
  logic                           refuse;
  logic                           split_started;
  logic         [       ID_W-1:0] query_id;
  logic                           anchor_valid;
  logic         [    TRACK_W-1:0] anchor_entry;
  logic                           rec_avail;
  logic         [  REFUSAL_W-1:0] rec_next;
  logic                           refusal_hold;
  logic                           rec_take;
  logic         [LRD_COUNT_W-1:0] lrd_count;
  logic                           p1_valid;
  logic                           p1_record;
  logic         [    TRACK_W-1:0] p1_entry;
  logic         [       ID_W-1:0] p1_id;
  tdy_out_cmd_t                   p1_cmd;
  logic         [     PAGE_W-1:0] p1_start;
  logic         [       PAGE_W:0] p1_end;
  logic                           p1_last;
  logic                           p1_local;
  logic         [  REFUSAL_W-1:0] p1_rec;
  logic         [    TRACK_W-1:0] p1_anchor;

  tdy_axi_out_rd_split #(
      .NUM_PORTS(NUM_PORTS),
      .ID_W     (ID_W),
      .LRD_DEPTH(LRD_DEPTH)
  ) u_split (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_ar_ready    (o_ar_ready),
      .i_ar_accept   (i_ar_accept),
      .i_cmd_valid   (i_cmd_valid),
      .i_cmd_id      (i_cmd_id),
      .i_cmd         (i_cmd),
      .i_cmd_wait    (i_cmd_wait),
      .i_wpend       (i_wpend),
      .i_wpend_all   (i_wpend_all),
      .i_bridge      (i_bridge),
      .i_entry_avail (entry_avail),
      .i_entry_next  (entry_next),
      .o_entry_take  (entry_take),
      .o_busy        (split_busy),
      .o_go          (split_go),
      .o_tlp         (split_tlp),
      .o_class       (split_class),
      .o_port        (split_port),
      .o_splits      (split_splits),
      .i_room_ok     (room_ok),
      .i_refuse      (refuse),
      .i_started     (split_started),
      .o_query_id    (query_id),
      .i_anchor_valid(anchor_valid),
      .i_anchor_entry(anchor_entry),
      .i_rec_avail   (rec_avail),
      .i_rec_next    (rec_next),
      .i_hold        (refusal_hold),
      .o_rec_take    (rec_take),
      .i_lrd_count   (lrd_count),
      .o_p1_valid    (p1_valid),
      .o_p1_record   (p1_record),
      .o_p1_entry    (p1_entry),
      .o_p1_id       (p1_id),
      .o_p1_cmd      (p1_cmd),
      .o_p1_start    (p1_start),
      .o_p1_end      (p1_end),
      .o_p1_last     (p1_last),
      .o_p1_local    (p1_local),
      .o_p1_rec      (p1_rec),
      .o_p1_anchor   (p1_anchor)
  );

  // FREE ENTRIES
  logic release_free;  // entry leaves the tracker

  tdy_axi_out_rd_free #(
      .READ_ENTRIES(READ_ENTRIES)
  ) u_free (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_avail        (entry_avail),
      .o_entry        (entry_next),
      .i_take         (entry_take),
      .i_release      (release_free),
      .i_release_entry(i_release_entry)
  );

  // ENTRY SHARES AND REFUSALS
  logic [CLASS_W-1:0] release_class;

  assign release_class = i_release_tlp ? CLASS_W'(i_release_port) : CLASS_W'(NUM_PORTS);

  tdy_axi_out_share #(
      .NUM_PORTS   (NUM_PORTS),
      .READ_ENTRIES(READ_ENTRIES)
  ) u_share (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_busy         (split_busy),
      .i_go           (split_go),
      .i_tlp          (split_tlp),
      .i_class        (split_class),
      .i_port         (split_port),
      .i_splits       (split_splits),
      .o_room_ok      (room_ok),
      .o_refuse       (refuse),
      .o_started      (split_started),
      .i_take         (entry_take),
      .i_release      (release_free),
      .i_release_class(release_class),
      .i_tick_1us     (i_tick_1us),
      .i_tx_stall_us  (i_tx_stall_us)
  );

  // SPLIT STAGE 2: HEADER AND ENTRY
  logic                         issue;
  logic           [  REQ_W-1:0] issue_req;
  logic           [BEATS_W-1:0] beats;
  logic                         redo_valid;  // refusal described in place of its entry
  logic           [TRACK_W-1:0] redo_entry;
  tdy_out_rinfo_t               redo_rinfo;

  tdy_axi_out_rd_hdr #(
      .LRD_DEPTH(LRD_DEPTH)
  ) u_hdr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_glb_ctl    (i_glb_ctl),
      .i_p1_valid   (p1_valid),
      .i_p1_entry   (p1_entry),
      .i_p1_cmd     (p1_cmd),
      .i_p1_start   (p1_start),
      .i_p1_end     (p1_end),
      .i_p1_last    (p1_last),
      .i_p1_local   (p1_local),
      .o_issue      (issue),
      .o_issue_req  (issue_req),
      .o_beats      (beats),
      .o_lrd_valid  (o_lrd_valid),
      .o_lrd_entry  (o_lrd_entry),
      .o_lrd        (o_lrd),
      .o_lrd_port   (o_lrd_port),
      .i_lrd_ready  (i_lrd_ready),
      .o_lrd_count  (lrd_count),
      .i_redo_valid (redo_valid),
      .i_redo_entry (redo_entry),
      .i_redo_rinfo (redo_rinfo),
      .o_rinfo_we   (o_rinfo_we),
      .o_rinfo_entry(o_rinfo_entry),
      .o_rinfo      (o_rinfo)
  );

  // ENTRY STATE
  logic                    append_answer;
  logic [READ_ENTRIES-1:0] head;
  logic [        ID_W-1:0] release_id;

  assign append_answer = p1_valid && (p1_cmd.kind == KIND_ANSWER);

  tdy_axi_out_rd_entry #(
      .NUM_PORTS   (NUM_PORTS),
      .ID_W        (ID_W),
      .READ_ENTRIES(READ_ENTRIES)
  ) u_entry (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_append        (p1_valid),
      .i_append_entry  (p1_entry),
      .i_append_id     (p1_id),
      .i_append_answer (append_answer),
      .i_rsp_valid     (i_rsp_valid),
      .i_rsp           (i_rsp),
      .i_lrd_done      (i_lrd_done),
      .i_lrd_done_entry(i_lrd_done_entry),
      .i_redo_valid    (redo_valid),
      .i_redo_entry    (redo_entry),
      .i_release       (i_release),
      .i_release_entry (i_release_entry),
      .i_release_free  (release_free),
      .o_release_id    (release_id),
      .i_head          (head),
      .o_sendable      (o_sendable),
      .i_pick          (i_pick),
      .o_pick_id       (o_pick_id),
      .i_record        (p1_record),
      .i_record_anchor (p1_anchor),
      .i_record_id     (p1_id)
  );

  tdy_axi_out_rd_answer #(
      .NUM_PORTS   (NUM_PORTS),
      .READ_ENTRIES(READ_ENTRIES)
  ) u_answer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_append_entry  (p1_entry),
      .i_append_answer (append_answer),
      .i_rsp_valid     (i_rsp_valid),
      .i_rsp           (i_rsp),
      .i_lrd_done      (i_lrd_done),
      .i_lrd_done_entry(i_lrd_done_entry),
      .i_redo_valid    (redo_valid),
      .i_redo_entry    (redo_entry),
      .i_pick          (i_pick),
      .o_pick_status   (o_pick_status),
      .o_pick_line_base(o_pick_line_base),
      .o_pick_lines    (o_pick_lines)
  );

  // Return order per ID
  tdy_id_list #(
      .ENTRIES(READ_ENTRIES),
      .ENTRY_W(TRACK_W),
      .ID_W   (ID_W)
  ) u_list (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_append       (p1_valid),
      .i_append_entry (p1_entry),
      .i_append_id    (p1_id),
      .i_release      (release_free),
      .i_release_entry(i_release_entry),
      .i_release_id   (release_id),
      .o_head         (head)
  );

  // REFUSED READS
  tdy_axi_out_refq #(
      .ID_W        (ID_W),
      .READ_ENTRIES(READ_ENTRIES)
  ) u_refq (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_entry_append      (p1_valid),
      .i_entry_append_entry(p1_entry),
      .i_entry_append_id   (p1_id),
      .i_release           (i_release),
      .i_release_entry     (i_release_entry),
      .i_release_id        (release_id),
      .i_release_port      (i_release_port),
      .i_release_tlp       (i_release_tlp),
      .o_release_free      (release_free),
      .i_query_id          (query_id),
      .o_anchor_valid      (anchor_valid),
      .o_anchor_entry      (anchor_entry),
      .o_rec_avail         (rec_avail),
      .o_rec_next          (rec_next),
      .i_rec_take          (rec_take),
      .i_push              (p1_record),
      .i_push_rec          (p1_rec),
      .i_push_id           (p1_id),
      .i_push_anchor       (p1_anchor),
      .i_push_beats        (beats),
      .o_hold              (refusal_hold),
      .o_redo_valid        (redo_valid),
      .o_redo_entry        (redo_entry),
      .o_redo_rinfo        (redo_rinfo)
  );

  // ISSUE
  tdy_axi_out_issue #(
      .NUM_PORTS    (NUM_PORTS),
      .TRACK_ENTRIES(TRACK_ENTRIES)
  ) u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_append      (issue),
      .i_append_entry(p1_entry),
      .i_append_port (p1_cmd.port),
      .i_append_req  (issue_req),
      .o_np_valid    (o_np_valid),
      .o_np          (o_np),
      .i_np_ready    (i_np_ready),
      .i_tag_free    (i_tag_free),
      .i_wnp_valid   (i_wnp_valid),
      .i_wnp         (i_wnp),
      .o_wnp_take    (o_wnp_take)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  // A record is taken in place of an entry, never beside one
  a_take_or_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(entry_take && rec_take));

  a_go_takes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) split_go |-> entry_take || rec_take);
`endif

endmodule
