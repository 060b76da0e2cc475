// Completion status and completion-buffer lines of every read tracker entry.
module tdy_axi_out_rd_answer
  import tdy_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned READ_ENTRIES = 240
) (
    input logic i_clk,
    input logic i_rst_n,

    // NEW SPLIT ANSWERED AT ONCE, NO TLP
    input logic               i_append_answer,
    input logic [TRACK_W-1:0] i_append_entry,

    // ANSWERS
    input logic        [NUM_PORTS-1:0] i_rsp_valid,
    input tdy_np_rsp_t [NUM_PORTS-1:0] i_rsp,
    input logic                        i_lrd_done,
    input logic        [  TRACK_W-1:0] i_lrd_done_entry,
    input logic                        i_redo_valid,
    input logic        [  TRACK_W-1:0] i_redo_entry,

    // R ENGINE
    input  logic            [TRACK_W-1:0] i_pick,
    output tdy_rsp_status_e               o_pick_status,
    output logic            [        5:0] o_pick_line_base,
    output logic            [        3:0] o_pick_lines
);

  // ANSWER TABLE
  // Held in flip-flops because the R engine takes the picked entry's fields
  // in the cycle of the pick, and 13 bits by 240 entries is below the RAM
  // wrappers' macro threshold.
  tdy_rsp_status_e                 status_r   [READ_ENTRIES];
  logic            [          5:0] line_base_r[READ_ENTRIES];
  logic            [          3:0] lines_r    [READ_ENTRIES];
  logic            [NUM_PORTS-1:0] rsp_read;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rsp_read[p] = i_rsp_valid[p] && (32'(i_rsp[p].track) < READ_ENTRIES);
    end
  end

  // Later writes of one cycle win, as the tracker state does
  always_ff @(posedge i_clk) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (rsp_read[p]) begin
        status_r[i_rsp[p].track]    <= i_rsp[p].status;
        line_base_r[i_rsp[p].track] <= i_rsp[p].line_base;
        lines_r[i_rsp[p].track]     <= 4'(i_rsp[p].lines);
      end
    end
    if (i_lrd_done) begin
      status_r[i_lrd_done_entry] <= RSP_OK;
      lines_r[i_lrd_done_entry]  <= '0;
    end
    if (i_redo_valid) begin
      lines_r[i_redo_entry] <= '0;
    end
    if (i_append_answer) begin
      lines_r[i_append_entry] <= '0;
    end
  end

  assign o_pick_status    = status_r[i_pick];
  assign o_pick_line_base = line_base_r[i_pick];
  assign o_pick_lines     = lines_r[i_pick];

`ifndef SYNTHESIS
  // ASSERTIONS
  // The table keeps four bits of the line count
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_rsp_lines :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_read[p] |-> i_rsp[p].lines < 7'd16);
  end
`endif

endmodule
