// Write-response slots kept in AW order per ID, sent when done at the head of their ID.
module tdy_axi_out_bord
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned ID_W = 8,
    parameter int unsigned NUM_DONE = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // SLOT ALLOCATION AT AW
    output logic                o_alloc_ready,
    output logic [B_SLOT_W-1:0] o_alloc_slot,
    input  logic                i_alloc_valid,
    input  logic [    ID_W-1:0] i_alloc_id,

    // COMPLETIONS
    input tdy_out_bdone_t [NUM_DONE-1:0] i_done,

    // B CHANNEL
    output logic [ID_W-1:0] o_bid,
    output logic [     1:0] o_bresp,
    output logic            o_bvalid,
    input  logic            i_bready
);


  // SLOT STATE
  logic [ B_SLOTS-1:0] used_r;
  logic [ B_SLOTS-1:0] done_r;
  logic [ B_SLOTS-1:0] head;
  logic [    ID_W-1:0] slot_id_r    [B_SLOTS];
  logic [         1:0] slot_resp_r  [B_SLOTS];

  // FREE SLOT
  logic                free_valid_r;
  logic [B_SLOT_W-1:0] free_slot_r;

  assign o_alloc_ready = free_valid_r;
  assign o_alloc_slot  = free_slot_r;

  logic alloc;
  assign alloc = i_alloc_valid && free_valid_r;

  // SEND PICK
  logic [ B_SLOTS-1:0] sendable;
  logic                pick_valid;
  logic [B_SLOT_W-1:0] pick;
  logic                load;
  logic                release_now;
  logic [    ID_W-1:0] release_id;

  assign sendable    = used_r & done_r & head;
  assign load        = !o_bvalid || i_bready;
  assign release_now = load && pick_valid;
  assign release_id  = slot_id_r[pick];

  tdy_axi_out_rr #(
      .N(B_SLOTS)
  ) u_rr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (sendable),
      .i_take (release_now),
      .o_valid(pick_valid),
      .o_index(pick)
  );

  // AW order per ID
  tdy_id_list #(
      .ENTRIES(B_SLOTS),
      .ID_W   (ID_W)
  ) u_list (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_append       (alloc),
      .i_append_entry (free_slot_r),
      .i_append_id    (i_alloc_id),
      .i_release      (release_now),
      .i_release_entry(pick),
      .i_release_id   (release_id),
      .o_head         (head)
  );

  // Next free slot, found after this cycle's allocation and release
  logic [ B_SLOTS-1:0] free_nxt;
  logic                free_valid_nxt;
  logic [B_SLOT_W-1:0] free_slot_nxt;

  always_comb begin
    free_nxt = ~used_r;
    if (alloc) free_nxt[free_slot_r] = 1'b0;
    if (release_now) free_nxt[pick] = 1'b1;
    free_valid_nxt = (free_nxt != '0);
    free_slot_nxt  = '0;
    for (int s = B_SLOTS - 1; s >= 0; s--) begin
      if (free_nxt[s]) free_slot_nxt = B_SLOT_W'(s);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r       <= '0;
      done_r       <= '0;
      free_valid_r <= 1'b0;
      free_slot_r  <= '0;
    end else begin
      free_valid_r <= free_valid_nxt;
      free_slot_r  <= free_slot_nxt;

      // Completions
      for (int unsigned d = 0; d < NUM_DONE; d++) begin
        if (i_done[d].valid) begin
          done_r[i_done[d].slot] <= 1'b1;
        end
      end

      // Release of the sent slot
      if (release_now) begin
        used_r[pick] <= 1'b0;
        done_r[pick] <= 1'b0;
      end

      // Append at AW
      if (alloc) begin
        used_r[free_slot_r] <= 1'b1;
        done_r[free_slot_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < NUM_DONE; d++) begin
      if (i_done[d].valid) begin
        slot_resp_r[i_done[d].slot] <= i_done[d].resp;
      end
    end
    if (alloc) begin
      slot_id_r[free_slot_r] <= i_alloc_id;
    end
  end

  // B OUTPUT
  logic            bvalid_r;
  logic [ID_W-1:0] bid_r;
  logic [     1:0] bresp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
    end else if (load) begin
      bvalid_r <= pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (release_now) begin
      bid_r   <= release_id;
      bresp_r <= slot_resp_r[pick];
    end
  end

  assign o_bvalid = bvalid_r;
  assign o_bid    = bid_r;
  assign o_bresp  = bresp_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  for (genvar d = 0; d < NUM_DONE; d++) begin : g_done_check
    a_done_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done[d].valid |-> used_r[i_done[d].slot] && !done_r[i_done[d].slot]);
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !used_r[free_slot_r]);

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bid
  ) && $stable(
      o_bresp
  ));

  a_one_head_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_now |-> used_r[pick] && head[pick]);
`endif

endmodule
