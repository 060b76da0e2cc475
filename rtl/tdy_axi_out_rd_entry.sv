// Use and answer flags and the AXI ID of every read tracker entry.
module tdy_axi_out_rd_entry
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ID_W = 8,
    parameter int unsigned READ_ENTRIES = 240
) (
    input logic i_clk,
    input logic i_rst_n,

    // NEW SPLIT
    input logic               i_append,
    input logic [TRACK_W-1:0] i_append_entry,
    input logic [   ID_W-1:0] i_append_id,
    input logic               i_append_answer, // answered at once, no TLP

    // ANSWERS
    input logic        [NUM_PORTS-1:0] i_rsp_valid,
    input tdy_np_rsp_t [NUM_PORTS-1:0] i_rsp,
    input logic                        i_lrd_done,
    input logic        [  TRACK_W-1:0] i_lrd_done_entry,
    input logic                        i_redo_valid,
    input logic        [  TRACK_W-1:0] i_redo_entry,

    // LAST R BEAT
    input  logic               i_release,
    input  logic [TRACK_W-1:0] i_release_entry,
    input  logic               i_release_free,   // no refusal behind it, the entry leaves
    output logic [   ID_W-1:0] o_release_id,

    // R ENGINE
    input  logic [READ_ENTRIES-1:0] i_head,
    output logic [READ_ENTRIES-1:0] o_sendable,
    input  logic [     TRACK_W-1:0] i_pick,
    output logic [        ID_W-1:0] o_pick_id,

    // REFUSAL RECORD, CHECKED AGAINST ITS ANCHOR
    input logic               i_record,
    input logic [TRACK_W-1:0] i_record_anchor,
    input logic [   ID_W-1:0] i_record_id
);

  // ENTRY STATE
  logic [READ_ENTRIES-1:0] used_r;
  logic [READ_ENTRIES-1:0] done_r;
  logic [        ID_W-1:0] entry_id_r[READ_ENTRIES];
  logic [   NUM_PORTS-1:0] rsp_read;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rsp_read[p] = i_rsp_valid[p] && (32'(i_rsp[p].track) < READ_ENTRIES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
      done_r <= '0;
    end else begin
      // Answers
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (rsp_read[p]) begin
          done_r[i_rsp[p].track] <= 1'b1;
        end
      end
      if (i_lrd_done) begin
        done_r[i_lrd_done_entry] <= 1'b1;
      end

      // Release after the last R beat, or wait for the next refusal behind it
      if (i_release) begin
        used_r[i_release_entry] <= !i_release_free;
        done_r[i_release_entry] <= 1'b0;
      end
      if (i_redo_valid) begin
        done_r[i_redo_entry] <= 1'b1;
      end

      // New split
      if (i_append) begin
        used_r[i_append_entry] <= 1'b1;
        done_r[i_append_entry] <= i_append_answer;
      end
    end
  end

  // AXI ID
  always_ff @(posedge i_clk) begin
    if (i_append) begin
      entry_id_r[i_append_entry] <= i_append_id;
    end
  end

  assign o_release_id = entry_id_r[i_release_entry];
  assign o_sendable   = used_r & done_r & i_head;
  assign o_pick_id    = entry_id_r[i_pick];

  // Fields of the responses that only the answer table needs
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^i_rsp;
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // ASSERTIONS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_append |-> !used_r[i_append_entry] ||
      (i_release_free && (i_release_entry == i_append_entry)));

  a_release_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release |-> used_r[i_release_entry] && done_r[i_release_entry] && i_head[i_release_entry]);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_rsp_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_read[p] |-> used_r[i_rsp[p].track] && !done_r[i_rsp[p].track]);
  end

  a_lrd_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lrd_done |-> used_r[i_lrd_done_entry] && !done_r[i_lrd_done_entry]);

  // A record waits behind a live entry of its own ID
  a_record_anchor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_record |-> (used_r[i_record_anchor] || (i_append && (i_append_entry == i_record_anchor))) &&
      ((entry_id_r[i_record_anchor] == i_record_id) ||
       (i_append && (i_append_entry == i_record_anchor))));

  a_redo_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_redo_valid |-> used_r[i_redo_entry] && !done_r[i_redo_entry] && i_head[i_redo_entry]);
`endif

endmodule
