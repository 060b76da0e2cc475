// Message unit of one root port: MSI delivery, INTx wires, PME status and root-port interrupts.
module tdy_msg
  import tdy_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter bit HOTPLUG_EN = 1'b1,
    parameter int unsigned STAMP_W = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tick_1us,

    // MSIS AND LOCAL MESSAGES FROM tdy_ord_rx
    input  logic                       i_msg_valid,
    input  tdy_rx_line_t               i_msg,
    input  logic         [STAMP_W-1:0] i_msg_seq,
    output logic                       o_msg_ready,
    input  logic         [STAMP_W-1:0] i_retire_seq,
    output logic                       o_msi_issued,  // one held MSI issued or dropped

    // INTERRUPT WRITES TO THE WRITE PATH
    output logic              o_msi_wr_valid,
    output tdy_msi_wr_t       o_msi_wr,
    input  logic              i_msi_wr_ready,
    input  logic              i_msi_aw_done,
    input  logic              i_msi_b_done,
    input  logic        [1:0] i_msi_bresp,

    // MESSAGES TOWARDS THE LINK
    output logic         o_txp_valid,
    output tdy_tx_line_t o_txp,
    input  logic         i_txp_ready,

    // LINK, CONFIGURATION AND CONTROL
    input  logic                i_pm_l1_req,
    input  logic                i_dl_up,
    input  logic                i_contained,
    // verilator lint_off UNUSEDSIGNAL
    // Only the root bus, STRICT_ORDER and the PME_TO_Ack limit are used here
    input  tdy_glb_ctl_t        i_glb_ctl,
    input  tdy_port_ctl_t       i_port_ctl,
    // verilator lint_on UNUSEDSIGNAL
    input  tdy_reg_wr_t         i_reg_wr,
    input  tdy_cfg_msg_t        i_cfg,
    output tdy_msg_cfg_t        o_cfg,
    input  logic                i_err_irq,    // enabled root error pending in tdy_err
    input  logic                i_dpc_irq,    // containment interrupt
    output tdy_msg_sts_t        o_sts,
    output logic          [3:0] o_intx,
    output tdy_err_evt_t        o_err_evt
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef enum logic [2:0] {
    KIND_NONE,        // message with no action here
    KIND_MSI,         // MSI to deliver
    KIND_MSI_EMPTY,   // MSI window write without bytes, poisoned or too long
    KIND_INTX_SET,
    KIND_INTX_CLEAR,
    KIND_PME,
    KIND_TO_ACK
  } kind_e;

  typedef struct packed {
    kind_e        kind;
    logic         log_ur;  // window write of more than one DW
    logic [31:0]  data;    // first payload DW, first byte in bits 7:0
    tdy_tlp_hdr_t hdr;
  } entry_t;

  logic [15:0] requester_id;
  assign requester_id = {i_glb_ctl.root_bus, 5'(PORT), 3'd0};

  // DROP MODE
  // Entries are dropped while the port is down or contained, and until the
  // queue has drained after that, so no stale entry acts on a new link.
  logic drop;
  logic drop_hold_r;
  logic queue_valid;

  assign drop = !i_dl_up || i_contained || (drop_hold_r && queue_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_hold_r <= 1'b0;
    end else begin
      drop_hold_r <= drop;
    end
  end

  // INPUT DECODE
  logic   in_tlp_r;  // inside a TLP whose first line was taken
  logic   take;
  logic   push;
  logic   push_ready;
  entry_t in_entry;

  assign o_msg_ready = in_tlp_r || push_ready;
  assign take = i_msg_valid && o_msg_ready;
  assign push = take && !in_tlp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_tlp_r <= 1'b0;
    end else if (take) begin
      in_tlp_r <= !i_msg.eop;
    end
  end

  always_comb begin
    tdy_tlp_hdr_t hdr;
    logic [7:0] code;
    logic [3:0] payload_dw;
    hdr             = i_msg.desc.hdr;
    code            = hdr.dw1[7:0];
    payload_dw      = tdy_fmt_is_4dw(hdr.dw0.fmt) ? 4'd5 : 4'd4;

    in_entry        = '0;
    in_entry.hdr    = hdr;
    in_entry.data   = i_msg.data[32*payload_dw+:32];
    in_entry.kind   = KIND_NONE;
    in_entry.log_ur = 1'b0;
    if (i_msg.desc.route == ROUTE_MSI) begin
      in_entry.kind = KIND_MSI;
      if (i_msg.desc.poisoned || hdr.dw0.ep) begin
        in_entry.kind = KIND_MSI_EMPTY;
      end else if (hdr.dw0.length != LEN_W'(1)) begin
        in_entry.kind   = KIND_MSI_EMPTY;
        in_entry.log_ur = 1'b1;
      end else if (hdr.dw1[3:0] == 4'b0000) begin
        in_entry.kind = KIND_MSI_EMPTY;
      end
    end else begin
      unique case (code)
        MSG_ASSERT_INTA, MSG_ASSERT_INTB, MSG_ASSERT_INTC, MSG_ASSERT_INTD: begin
          in_entry.kind = KIND_INTX_SET;
        end
        MSG_DEASSERT_INTA, MSG_DEASSERT_INTB, MSG_DEASSERT_INTC, MSG_DEASSERT_INTD: begin
          in_entry.kind = KIND_INTX_CLEAR;
        end
        MSG_PM_PME:     in_entry.kind = KIND_PME;
        MSG_PME_TO_ACK: in_entry.kind = KIND_TO_ACK;
        default:        in_entry.kind = KIND_NONE;
      endcase
    end
  end

  // ENTRY QUEUE
  // The entries and their sequence numbers sit in two FIFOs. An entry leaves
  // the sequence FIFO in the first cycle its sequence has retired, which
  // makes it ready for good. Testing only the head would fail once writes
  // with RO retire 128 past an entry that waits behind an MSI.
  logic                 head_valid;
  entry_t               head;
  logic                 pop;
  logic   [COUNT_W-1:0] count;
  logic   [COUNT_W-1:0] ready_count_r;
  logic                 seq_valid;
  logic   [STAMP_W-1:0] seq_head;
  logic                 seq_pass;
  logic   [STAMP_W-1:0] seq_distance;
  logic                 head_ready;

  tdy_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(DEPTH)
  ) u_entries (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(push),
      .i_push_data (in_entry),
      .o_push_ready(push_ready),
      .o_pop_valid (head_valid),
      .o_pop_data  (head),
      .i_pop_ready (pop),
      .o_count     (count)
  );

  // verilator lint_off PINCONNECTEMPTY
  // The sequence FIFO never holds more than the entry FIFO
  tdy_fifo #(
      .WIDTH(STAMP_W),
      .DEPTH(DEPTH)
  ) u_seqs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (drop),
      .i_push_valid(push && !drop),
      .i_push_data (i_msg_seq),
      .o_push_ready(),
      .o_pop_valid (seq_valid),
      .o_pop_data  (seq_head),
      .i_pop_ready (seq_pass),
      .o_count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign queue_valid = head_valid;
  assign seq_distance = i_retire_seq - seq_head - STAMP_W'(1);
  assign seq_pass = seq_valid && !drop && !seq_distance[STAMP_W-1];
  assign head_ready = head_valid && (ready_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_count_r <= '0;
    end else if (drop) begin
      ready_count_r <= count + COUNT_W'(push) - COUNT_W'(pop);
    end else begin
      ready_count_r <= ready_count_r + COUNT_W'(seq_pass) - COUNT_W'(pop);
    end
  end

  // INTERRUPT WRITE PORT
  // One write is outstanding at a time. Entries behind a device MSI act only
  // after its B, so they wait until the write is in memory.
  logic         wr_valid_r;
  tdy_msi_wr_t  wr_r;
  logic         busy_r;  // handed over, B not yet seen
  logic         device_r;  // the outstanding write is a device MSI
  logic         strict_r;
  tdy_tlp_hdr_t device_hdr_r;  // for the log of an error response
  logic         device_busy;
  logic         root_req;
  logic         root_take;
  logic         device_start;
  tdy_msi_wr_t  device_wr;
  tdy_msi_wr_t  root_wr;

  always_comb begin
    logic [63:2] address;
    address = tdy_fmt_is_4dw(head.hdr.dw0.fmt) ?
        {head.hdr.dw2, head.hdr.dw3[31:2]} : {32'd0, head.hdr.dw2[31:2]};
    device_wr = '0;
    device_wr.addr = {address[63:6], 6'd0};
    device_wr.lane = {address[5:2], 2'd0};
    device_wr.strb = AXI_STRB_W'(head.hdr.dw1[3:0]) << {address[5:2], 2'd0};
    device_wr.data = head.data;
    device_wr.requester_id = head.hdr.dw1[31:16];
  end

  assign device_busy = busy_r && device_r;
  assign device_start = head_ready && !drop && head.kind == KIND_MSI && !busy_r;
  assign root_take = root_req && !busy_r && !device_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      busy_r     <= 1'b0;
      device_r   <= 1'b0;
      strict_r   <= 1'b0;
    end else if (device_start || root_take) begin
      wr_valid_r <= 1'b1;
      busy_r     <= 1'b1;
      device_r   <= device_start;
      strict_r   <= i_glb_ctl.strict_order;
    end else begin
      if (wr_valid_r && i_msi_wr_ready) begin
        wr_valid_r <= 1'b0;
      end
      if (i_msi_b_done) begin
        busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (device_start) begin
      wr_r         <= device_wr;
      device_hdr_r <= head.hdr;
    end else if (root_take) begin
      wr_r <= root_wr;
    end
  end

  assign o_msi_wr_valid = wr_valid_r;
  assign o_msi_wr = wr_r;

  // HEAD ACTIONS
  logic act;
  logic to_ack;

  assign act = head_ready && !drop && !device_busy && head.kind != KIND_MSI;
  assign to_ack = act && head.kind == KIND_TO_ACK;
  assign pop = device_start || act || (drop && head_valid);

  // MSI REPORTS
  // A device MSI is reported once its AW has gone, or its B in strict mode.
  // Every other window write is reported as it leaves the queue. In drop
  // mode both can fall in one cycle, so reports wait in a counter.
  localparam int unsigned OWED_W = $clog2(DEPTH + 3);
  logic [OWED_W-1:0] owed_r;
  logic [OWED_W-1:0] owed_total;
  logic              written_event;
  logic              dropped_event;
  logic              issued_r;

  assign written_event = device_busy && (strict_r ? i_msi_b_done : i_msi_aw_done);
  assign dropped_event = pop && !device_start
      && (head.kind == KIND_MSI || head.kind == KIND_MSI_EMPTY);
  assign owed_total = owed_r + OWED_W'(written_event) + OWED_W'(dropped_event);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r   <= '0;
      issued_r <= 1'b0;
    end else begin
      owed_r   <= owed_total - OWED_W'(owed_total != '0);
      issued_r <= owed_total != '0;
    end
  end

  assign o_msi_issued = issued_r;

  // INTX VIRTUAL WIRES
  logic [3:0] intx_r;
  logic       root_intx;
  logic [1:0] pin;

  assign pin = head.hdr.dw1[1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intx_r <= '0;
    end else if (drop) begin
      intx_r <= '0;
    end else if (act && head.kind == KIND_INTX_SET) begin
      intx_r[pin] <= 1'b1;
    end else if (act && head.kind == KIND_INTX_CLEAR) begin
      intx_r[pin] <= 1'b0;
    end
  end

  // The port's own INTA shares pin A with the wire of the link
  assign o_intx = intx_r | {3'd0, root_intx};

  // ROOT PME STATUS
  // A PM_PME that finds PME Status set is kept as pending, and a further one
  // is dropped. Clearing PME Status promotes the pending request.
  logic        pme_status_r;
  logic        pme_pending_r;
  logic [15:0] pme_id_r;
  logic [15:0] pme_pending_id_r;
  logic        pme_status_nxt;
  logic        pme_pending_nxt;
  logic [15:0] pme_id_nxt;
  logic [15:0] pme_pending_id_nxt;

  always_comb begin
    pme_status_nxt     = pme_status_r;
    pme_pending_nxt    = pme_pending_r;
    pme_id_nxt         = pme_id_r;
    pme_pending_id_nxt = pme_pending_id_r;
    if (i_cfg.pme_status_clear) begin
      pme_status_nxt  = pme_pending_r;
      pme_id_nxt      = pme_pending_r ? pme_pending_id_r : pme_id_r;
      pme_pending_nxt = 1'b0;
    end
    if (act && head.kind == KIND_PME) begin
      if (!pme_status_nxt) begin
        pme_status_nxt = 1'b1;
        pme_id_nxt     = head.hdr.dw1[31:16];
      end else if (!pme_pending_nxt) begin
        pme_pending_nxt    = 1'b1;
        pme_pending_id_nxt = head.hdr.dw1[31:16];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pme_status_r     <= 1'b0;
      pme_pending_r    <= 1'b0;
      pme_id_r         <= '0;
      pme_pending_id_r <= '0;
    end else begin
      pme_status_r     <= pme_status_nxt;
      pme_pending_r    <= pme_pending_nxt;
      pme_id_r         <= pme_id_nxt;
      pme_pending_id_r <= pme_pending_id_nxt;
    end
  end

  assign o_cfg.root_status = {14'd0, pme_pending_r, pme_status_r, pme_id_r};

  // ROOT-PORT INTERRUPT
  logic msi_pending;
  logic intx_status;

  tdy_msg_irq #(
      .PORT(PORT)
  ) u_irq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_requester_id(requester_id),
      .i_pme_status  (pme_status_r),
      .i_err_irq     (i_err_irq),
      .i_dpc_irq     (i_dpc_irq),
      .o_req_valid   (root_req),
      .o_req         (root_wr),
      .i_req_take    (root_take),
      .o_msi_pending (msi_pending),
      .o_intx        (root_intx),
      .o_intx_status (intx_status)
  );

  assign o_cfg.msi_pending = msi_pending;
  assign o_cfg.intx_status = intx_status;

  // MESSAGES SENT
  tdy_msg_tx #(
      .PORT      (PORT),
      .HOTPLUG_EN(HOTPLUG_EN)
  ) u_tx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tick_1us    (i_tick_1us),
      .i_dl_up       (i_dl_up),
      .i_requester_id(requester_id),
      .i_pm_l1_req   (i_pm_l1_req),
      .i_to_ack      (to_ack),
      .i_reg_wr      (i_reg_wr),
      .i_pme_to_us   (i_port_ctl.pme_to_us),
      .i_cfg         (i_cfg),
      .o_txp_valid   (o_txp_valid),
      .o_txp         (o_txp),
      .i_txp_ready   (i_txp_ready),
      .o_sts         (o_sts)
  );

  // ERROR EVENTS
  tdy_err_evt_t err_nxt;
  tdy_err_evt_t err_r;

  always_comb begin
    err_nxt = '0;
    if (act && head.kind == KIND_MSI_EMPTY && head.log_ur) begin
      err_nxt.unc[UNC_UR] = 1'b1;
      err_nxt.hdr_valid   = 1'b1;
      err_nxt.hdr         = head.hdr;
    end
    if (busy_r && i_msi_b_done && i_msi_bresp != RESP_OKAY) begin
      err_nxt.unc[UNC_CA] = 1'b1;
      err_nxt.hdr_valid   = device_r;
      err_nxt.hdr         = device_r ? device_hdr_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else begin
      err_r <= err_nxt;
    end
  end

  assign o_err_evt = err_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [7:0] msi_taken_r;  // window writes taken and not yet reported

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msi_taken_r <= '0;
    end else begin
      msi_taken_r <= msi_taken_r + 8'(push && i_msg.desc.route == ROUTE_MSI) - 8'(o_msi_issued);
    end
  end

  a_issued_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_msi_issued |-> msi_taken_r != '0);

  a_first_line_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> i_msg.sop);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> push_ready);

  a_ready_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_count_r <= count);

  // Outside drop mode the head acts only once its sequence has retired
  a_head_after_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pop && !drop) |-> head_ready);

  a_one_write_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (device_start || root_take) |-> !busy_r);

  a_write_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_msi_wr_valid && !i_msi_wr_ready) |=> (o_msi_wr_valid && $stable(
      o_msi_wr
  )));

  a_b_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_msi_b_done |-> busy_r);

  a_intx_clear_when_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_dl_up |=> intx_r == '0);

  a_pending_needs_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pme_pending_r |-> pme_status_r);
`endif

endmodule
