// Proof harness of the refusal queue's input timing: AR decode, read splitter and R engine of tdy_axi_out.
module tdy_refq_fv
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned NUM_PORTS_FV = 1,
    parameter int unsigned ID_W_FV = 1,
    parameter int unsigned TRACK_ENTRIES_FV = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,

    // AXI4 AR AND R
    input logic [   ID_W_FV-1:0] i_s_arid,
    input logic [AXI_ADDR_W-1:0] i_s_araddr,
    input logic [           7:0] i_s_arlen,
    input logic [           2:0] i_s_arsize,
    input logic [           1:0] i_s_arburst,
    input logic                  i_s_arvalid,
    input logic                  i_s_rready,

    // CONFIGURATION
    input tdy_glb_ctl_t                                    i_glb_ctl,
    input tdy_bridge_cfg_t [NUM_PORTS_FV-1:0]              i_bridge,
    input logic            [NUM_PORTS_FV-1:0]              i_port_up,
    input logic            [NUM_PORTS_FV-1:0]              i_port_contained,
    input logic            [NUM_PORTS_FV-1:0][TIMER_US_W-1:0] i_tx_stall_us,

    // POSTED WRITES AHEAD OF READS
    input logic [                 B_SLOTS-1:0] i_wpend,
    input logic [NUM_PORTS_FV-1:0][B_SLOTS-1:0] i_wpend_port,

    // tdy_tag
    input logic        [NUM_PORTS_FV-1:0]             i_np_ready,
    input logic        [NUM_PORTS_FV-1:0]             i_tag_free,
    input logic        [NUM_PORTS_FV-1:0]             i_wnp_valid,
    input tdy_np_req_t [NUM_PORTS_FV-1:0]             i_wnp,
    input logic        [NUM_PORTS_FV-1:0]             i_rsp_valid,
    input tdy_np_rsp_t [NUM_PORTS_FV-1:0]             i_rsp,
    input logic        [NUM_PORTS_FV-1:0][LINE_W-1:0] i_cbuf_data,

    // tdy_axi_out_lcfg
    input logic                        i_lrd_ready,
    input logic                        i_lrd_done,
    input logic          [TRACK_W-1:0] i_lrd_done_entry,
    input logic          [       31:0] i_lrd_data
);

  localparam int unsigned READ_ENTRIES = TRACK_ENTRIES_FV - NPW_SLOTS;

  // AR DECODE
  logic                       ar_ready;
  logic                       ar_accept;
  logic                       cmd_valid;
  logic         [ID_W_FV-1:0] cmd_id;
  tdy_out_cmd_t               cmd;
  logic         [B_SLOTS-1:0] cmd_wait;

  assign ar_accept = i_s_arvalid && ar_ready;

  tdy_axi_out_dec #(
      .NUM_PORTS(NUM_PORTS_FV),
      .ID_W     (ID_W_FV),
      .SIDE_W   (B_SLOTS)
  ) u_ar_dec (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (ar_accept),
      .i_id            (i_s_arid),
      .i_side          (i_wpend),
      .i_side_keep     (i_wpend),
      .i_addr          (i_s_araddr),
      .i_len           (i_s_arlen),
      .i_size          (i_s_arsize),
      .i_burst         (i_s_arburst),
      .i_glb_ctl       (i_glb_ctl),
      .i_bridge        (i_bridge),
      .i_port_up       (i_port_up),
      .i_port_contained(i_port_contained),
      .o_valid         (cmd_valid),
      .o_id            (cmd_id),
      .o_side          (cmd_wait),
      .o_cmd           (cmd)
  );

  // READ SPLITTER
  logic            [NUM_PORTS_FV-1:0] np_valid;
  tdy_np_req_t     [NUM_PORTS_FV-1:0] np;
  logic                               lrd_valid;
  logic            [     TRACK_W-1:0] lrd_entry;
  logic                               rinfo_we;
  logic            [     TRACK_W-1:0] rinfo_entry;
  tdy_out_rinfo_t                     rinfo;
  logic            [READ_ENTRIES-1:0] sendable;
  logic            [     TRACK_W-1:0] pick;
  logic            [     ID_W_FV-1:0] pick_id;
  tdy_rsp_status_e                    pick_status;
  logic            [             5:0] pick_line_base;
  logic            [             3:0] pick_lines;
  logic                               release_valid;
  logic            [     TRACK_W-1:0] release_entry;
  logic            [      PORT_W-1:0] release_port;
  logic                               release_tlp;

  // Outputs that no property reads are left open
  // verilator lint_off PINCONNECTEMPTY
  tdy_axi_out_rd #(
      .NUM_PORTS    (NUM_PORTS_FV),
      .ID_W         (ID_W_FV),
      .TRACK_ENTRIES(TRACK_ENTRIES_FV)
  ) u_rd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_ar_ready      (ar_ready),
      .i_ar_accept     (ar_accept),
      .i_cmd_valid     (cmd_valid),
      .i_cmd_id        (cmd_id),
      .i_cmd           (cmd),
      .i_cmd_wait      (cmd_wait),
      .i_wpend         (i_wpend_port),
      .i_wpend_all     (i_wpend),
      .i_glb_ctl       (i_glb_ctl),
      .i_bridge        (i_bridge),
      .o_np_valid      (np_valid),
      .o_np            (np),
      .i_np_ready      (i_np_ready),
      .i_tag_free      (i_tag_free),
      .i_wnp_valid     (i_wnp_valid),
      .i_wnp           (i_wnp),
      .o_wnp_take      (),
      .i_rsp_valid     (i_rsp_valid),
      .i_rsp           (i_rsp),
      .o_lrd_valid     (lrd_valid),
      .o_lrd_entry     (lrd_entry),
      .o_lrd           (),
      .o_lrd_port      (),
      .i_lrd_ready     (i_lrd_ready),
      .i_lrd_done      (i_lrd_done),
      .i_lrd_done_entry(i_lrd_done_entry),
      .o_rinfo_we      (rinfo_we),
      .o_rinfo_entry   (rinfo_entry),
      .o_rinfo         (rinfo),
      .o_sendable      (sendable),
      .i_pick          (pick),
      .o_pick_id       (pick_id),
      .o_pick_status   (pick_status),
      .o_pick_line_base(pick_line_base),
      .o_pick_lines    (pick_lines),
      .i_release       (release_valid),
      .i_release_entry (release_entry),
      .i_release_port  (release_port),
      .i_release_tlp   (release_tlp),
      .i_tick_1us      (i_tick_1us),
      .i_tx_stall_us   (i_tx_stall_us)
  );

  // R ENGINE
  tdy_axi_out_rret #(
      .NUM_PORTS    (NUM_PORTS_FV),
      .ID_W         (ID_W_FV),
      .TRACK_ENTRIES(TRACK_ENTRIES_FV)
  ) u_rret (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_glb_ctl        (i_glb_ctl),
      .i_rinfo_we       (rinfo_we),
      .i_rinfo_entry    (rinfo_entry),
      .i_rinfo          (rinfo),
      .i_ldata_we       (i_lrd_done),
      .i_ldata_entry    (i_lrd_done_entry),
      .i_ldata          (i_lrd_data),
      .i_sendable       (sendable),
      .o_pick           (pick),
      .i_pick_id        (pick_id),
      .i_pick_status    (pick_status),
      .i_pick_line_base (pick_line_base),
      .i_pick_lines     (pick_lines),
      .o_release        (release_valid),
      .o_release_entry  (release_entry),
      .o_release_port   (release_port),
      .o_release_tlp    (release_tlp),
      .o_cbuf_rd        (),
      .o_cbuf_addr      (),
      .i_cbuf_data      (i_cbuf_data),
      .o_line_free_valid(),
      .o_line_free_base (),
      .o_line_free_count(),
      .o_rid            (),
      .o_rdata          (),
      .o_rresp          (),
      .o_rlast          (),
      .o_rvalid         (),
      .i_rready         (i_s_rready)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ENVIRONMENT
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    assume (i_rst_n == !init_r);
  end

  // AR holds its valid and payload until it is taken
  logic                  ar_wait_r;
  logic [   ID_W_FV-1:0] arid_r;
  logic [AXI_ADDR_W-1:0] araddr_r;
  logic [           7:0] arlen_r;
  logic [           2:0] arsize_r;
  logic [           1:0] arburst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_wait_r <= 1'b0;
    end else begin
      ar_wait_r <= i_s_arvalid && !ar_ready;
    end
    arid_r    <= i_s_arid;
    araddr_r  <= i_s_araddr;
    arlen_r   <= i_s_arlen;
    arsize_r  <= i_s_arsize;
    arburst_r <= i_s_arburst;
  end

  always_comb begin
    if (i_rst_n && ar_wait_r) begin
      assume (i_s_arvalid && (i_s_arid == arid_r) && (i_s_araddr == araddr_r) &&
              (i_s_arlen == arlen_r) && (i_s_arsize == arsize_r) && (i_s_arburst == arburst_r));
    end
  end

  // tdy_tag answers a read entry once, after it has taken its request.
  // tdy_axi_out_lcfg answers a local read once, after it has taken it.
  logic [READ_ENTRIES-1:0] np_out_r;
  logic [READ_ENTRIES-1:0] lrd_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      np_out_r  <= '0;
      lrd_out_r <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS_FV; p++) begin
        if (i_rsp_valid[p] && (32'(i_rsp[p].track) < READ_ENTRIES)) begin
          np_out_r[i_rsp[p].track] <= 1'b0;
        end
        if (np_valid[p] && i_np_ready[p] && (32'(np[p].track) < READ_ENTRIES)) begin
          np_out_r[np[p].track] <= 1'b1;
        end
      end
      if (i_lrd_done) begin
        lrd_out_r[i_lrd_done_entry] <= 1'b0;
      end
      if (lrd_valid && i_lrd_ready) begin
        lrd_out_r[lrd_entry] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      for (int unsigned p = 0; p < NUM_PORTS_FV; p++) begin
        if (i_rsp_valid[p] && (32'(i_rsp[p].track) < READ_ENTRIES)) begin
          assume (np_out_r[i_rsp[p].track]);
        end
      end
      if (i_lrd_done) begin
        assume ((32'(i_lrd_done_entry) < READ_ENTRIES) && lrd_out_r[i_lrd_done_entry]);
      end
    end
  end

  // PROPERTIES
  // The input rules of tdy_axi_out_refq, restated from its assertion section
  // as single expressions, because read_slang defines SYNTHESIS and does not
  // take the implication form.
  logic push_r;
  logic taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r  <= 1'b0;
      taken_r <= 1'b0;
    end else begin
      push_r  <= u_rd.u_refq.i_push;
      taken_r <= u_rd.u_refq.i_rec_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      // a_push_gap
      assert (!u_rd.u_refq.i_push || !push_r);

      // a_query_take, a_query_append and a_query_push
      assert (!u_rd.u_refq.i_rec_take || (u_rd.u_refq.query_id_r == u_rd.u_refq.i_query_id));
      assert (!u_rd.u_refq.i_entry_append ||
              (u_rd.u_refq.query_id_r == u_rd.u_refq.i_entry_append_id));
      assert (!u_rd.u_refq.i_push || (u_rd.u_refq.query_id_r == u_rd.u_refq.i_push_id));

      // a_head_write_once
      assert (!(u_rd.u_refq.advance_r && u_rd.u_refq.i_push && u_rd.u_refq.push_to_head));

      // a_redo_once
      assert (!u_rd.u_refq.i_release ||
              (!(u_rd.u_refq.pop_r && (u_rd.u_refq.pop_anchor_r == u_rd.u_refq.i_release_entry)) &&
               !(u_rd.u_refq.redo_r && (u_rd.u_refq.redo_entry_r == u_rd.u_refq.i_release_entry))));

      // The split stage is idle in the cycle after a pop (o_hold), which
      // a_redo_write of tdy_axi_out_rd_hdr relies on as well
      assert (!u_rd.u_refq.redo_r || !(u_rd.p1_valid || u_rd.p1_record));

      // a_take_avail, a_push_after_take and a_push_anchor
      assert (!u_rd.u_refq.i_rec_take || u_rd.u_refq.o_rec_avail);
      assert (u_rd.u_refq.i_push == taken_r);
      assert (!u_rd.u_refq.i_push || (32'(u_rd.u_refq.i_push_anchor) < READ_ENTRIES));
    end
  end

  // REACHABILITY
  logic               pushed_r;
  logic               popped_r;
  logic [TRACK_W-1:0] popped_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r <= 1'b0;
      popped_r <= 1'b0;
    end else begin
      if (u_rd.u_refq.i_push) begin
        pushed_r <= 1'b1;
      end
      if (u_rd.u_refq.pop_r) begin
        popped_r <= 1'b1;
      end
    end
    if (u_rd.u_refq.pop_r) begin
      popped_entry_r <= u_rd.u_refq.pop_anchor_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      cover (u_rd.u_refq.i_push);
      cover (u_rd.u_refq.i_push && pushed_r);
      cover (u_rd.u_refq.pop_r);
      cover (u_rd.u_refq.pop_r && u_rd.split_busy && u_rd.refuse);
      cover (u_rd.u_refq.advance_r);
      cover (release_valid && popped_r && (release_entry == popped_entry_r));
      cover (u_rd.u_refq.pop_r && popped_r && (u_rd.u_refq.pop_anchor_r == popped_entry_r));
    end
  end

endmodule
