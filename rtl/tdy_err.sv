// AER-style error status, masking, severity, header log and root error reporting of one port.
module tdy_err
  import tdy_pkg::*;
  import tdy_regs_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    input tdy_err_evt_t [NUM_SOURCES-1:0] i_evt,
    input logic i_err_msg_valid,
    input tdy_err_msg_t i_err_msg,
    input logic [15:0] i_requester_id,  // the root port's own ID, source of its own errors

    // verilator lint_off UNUSEDSIGNAL
    // Only the masks, severities, root error command and DPC enable are used here.
    input  tdy_port_ctl_t   i_port_ctl,
    // Only the four Device Control reporting enables are used here.
    input  tdy_bridge_cfg_t i_bridge,
    // verilator lint_on UNUSEDSIGNAL
    input  tdy_reg_wr_t     i_reg_wr,       // W1C writes of software
    output tdy_err_sts_t    o_sts,
    output logic            o_irq,          // level, enabled root error pending
    output logic            o_dpc_trigger,  // pulse, uncorrectable error at the DPC severity
    output tdy_dpc_reason_e o_dpc_reason
);

  localparam int unsigned PTR_W = 5;
  localparam int unsigned SOURCE_W = (NUM_SOURCES > 1) ? $clog2(NUM_SOURCES) : 1;

  // Root error status bits
  localparam int unsigned ROOT_COR_RCVD = 0;
  localparam int unsigned ROOT_MULTI_COR_RCVD = 1;
  localparam int unsigned ROOT_UNC_RCVD = 2;
  localparam int unsigned ROOT_MULTI_UNC_RCVD = 3;
  localparam int unsigned ROOT_FIRST_UNC_FATAL = 4;
  localparam int unsigned ROOT_NONFATAL_RCVD = 5;
  localparam int unsigned ROOT_FATAL_RCVD = 6;

  function automatic logic [PTR_W-1:0] lowest_bit(input logic [31:0] bits);
    logic [PTR_W-1:0] index;
    index = '0;
    for (int b = 31; b >= 0; b--) begin
      if (bits[b]) begin
        index = PTR_W'(b);
      end
    end
    return index;
  endfunction

  // STAGE 1: MERGE THE SOURCES
  // A later source in the same cycle only adds status bits. The lowest source
  // index with an unmasked uncorrectable error is the one that may log.
  logic [        31:0] merge_unc;
  logic [        31:0] merge_advisory;
  logic [        15:0] merge_cor;
  logic                log_valid;
  logic [SOURCE_W-1:0] log_source;
  logic [        31:0] log_bits;

  always_comb begin
    merge_unc      = '0;
    merge_advisory = '0;
    merge_cor      = '0;
    log_valid      = 1'b0;
    log_source     = '0;
    log_bits       = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      merge_unc = merge_unc | i_evt[s].unc;
      merge_cor = merge_cor | i_evt[s].cor;
      // An advisory error whose severity was raised to fatal is handled as fatal
      if (i_evt[s].advisory) begin
        merge_advisory = merge_advisory | (i_evt[s].unc & ~i_port_ctl.unc_severity);
      end
    end
    for (int s = NUM_SOURCES - 1; s >= 0; s--) begin
      if ((i_evt[s].unc & ~i_port_ctl.unc_mask & UNC_IMPLEMENTED) != '0) begin
        log_valid  = 1'b1;
        log_source = SOURCE_W'(s);
        log_bits   = i_evt[s].unc & ~i_port_ctl.unc_mask & UNC_IMPLEMENTED;
      end
    end
  end

  // A 3 DW header logs zero in DW 3, because the receive and completion paths
  // carry the first data DW (or the digest) there
  tdy_tlp_hdr_t log_hdr;
  logic         log_hdr_3dw;

  assign log_hdr_3dw = (i_evt[log_source].hdr.dw0.fmt == FMT_3DW)
                    || (i_evt[log_source].hdr.dw0.fmt == FMT_3DW_DATA);

  always_comb begin
    log_hdr = '0;
    if (i_evt[log_source].hdr_valid) begin
      log_hdr = i_evt[log_source].hdr;
      if (log_hdr_3dw) begin
        log_hdr.dw3 = '0;
      end
    end
  end

  logic         [     31:0] evt_unc_r;
  logic         [     31:0] evt_advisory_r;
  logic         [     15:0] evt_cor_r;
  logic                     cand_valid_r;
  logic         [PTR_W-1:0] cand_ptr_r;
  tdy_tlp_hdr_t             cand_hdr_r;
  logic                     msg_valid_r;
  tdy_err_msg_t             msg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_unc_r      <= '0;
      evt_advisory_r <= '0;
      evt_cor_r      <= '0;
      cand_valid_r   <= 1'b0;
      cand_ptr_r     <= '0;
      cand_hdr_r     <= '0;
      msg_valid_r    <= 1'b0;
      msg_r          <= '0;
    end else begin
      evt_unc_r      <= merge_unc & UNC_IMPLEMENTED;
      evt_advisory_r <= merge_advisory & UNC_IMPLEMENTED;
      evt_cor_r      <= merge_cor & COR_IMPLEMENTED;
      cand_valid_r   <= log_valid;
      cand_ptr_r     <= lowest_bit(log_bits);
      cand_hdr_r     <= log_hdr;
      msg_valid_r    <= i_err_msg_valid && (i_err_msg.severity != SEV_NONE);
      msg_r          <= i_err_msg;
    end
  end

  // STAGE 2: CLASSIFY
  logic [31:0] unmasked;
  logic [31:0] normal;
  logic [31:0] reportable;
  logic        advisory_hit;
  logic [15:0] cor_event;
  logic        err_fatal;
  logic        err_nonfatal;
  logic        own_cor;
  logic        own_fatal;
  logic        own_nonfatal;
  logic        msg_cor;
  logic        msg_fatal;
  logic        msg_nonfatal;

  assign unmasked     = evt_unc_r & ~i_port_ctl.unc_mask;
  assign normal       = unmasked & ~evt_advisory_r;
  assign advisory_hit = |(unmasked & evt_advisory_r);
  assign cor_event    = evt_cor_r | (advisory_hit ? 16'(1 << COR_ADVISORY_NF) : 16'd0);

  assign err_fatal    = |(normal & i_port_ctl.unc_severity);
  assign err_nonfatal = |(normal & ~i_port_ctl.unc_severity);

  // An Unsupported Request also needs its own reporting enable
  assign reportable   = normal & ~(i_bridge.ur_report_en ? 32'd0 : 32'(1 << UNC_UR));

  assign own_cor      = |(cor_event & ~i_port_ctl.cor_mask) && i_bridge.cor_report_en;
  assign own_fatal    = |(reportable & i_port_ctl.unc_severity) && i_bridge.fatal_report_en;
  assign own_nonfatal = |(reportable & ~i_port_ctl.unc_severity) && i_bridge.nonfatal_report_en;

  assign msg_cor      = msg_valid_r && (msg_r.severity == SEV_COR);
  assign msg_fatal    = msg_valid_r && (msg_r.severity == SEV_FATAL);
  assign msg_nonfatal = msg_valid_r && (msg_r.severity == SEV_NONFATAL);

  // SOFTWARE CLEARS
  logic [31:0] unc_clear;
  logic [15:0] cor_clear;
  logic [ 6:0] root_clear;

  always_comb begin
    unc_clear  = '0;
    cor_clear  = '0;
    root_clear = '0;
    if (i_reg_wr.valid) begin
      unique case (i_reg_wr.offset)
        PORT_UNC_STATUS:      unc_clear = i_reg_wr.data;
        PORT_COR_STATUS:      cor_clear = i_reg_wr.data[15:0];
        PORT_ROOT_ERR_STATUS: root_clear = i_reg_wr.data[6:0];
        default:              ;
      endcase
    end
  end

  // STATUS AND FIRST ERROR
  logic         [     31:0] unc_status_r;
  logic         [     31:0] unc_status_nxt;
  logic         [     15:0] cor_status_r;
  logic         [     15:0] cor_status_nxt;
  logic         [PTR_W-1:0] first_ptr_r;
  logic         [PTR_W-1:0] first_ptr_nxt;
  tdy_tlp_hdr_t             hdr_log_r;
  tdy_tlp_hdr_t             hdr_log_nxt;
  logic                     first_held_r;
  logic                     first_valid;

  // The log is held from the error it records until software clears that
  // error's status bit. A flag is kept rather than reading the status bit,
  // because a masked error with the same bit would otherwise hold a stale log.
  // A clear in the same cycle as a new error frees the log for it.
  assign first_valid = first_held_r && !unc_clear[first_ptr_r];

  always_comb begin
    unc_status_nxt = (unc_status_r & ~unc_clear) | evt_unc_r;
    cor_status_nxt = (cor_status_r & ~cor_clear) | cor_event;
    first_ptr_nxt  = first_ptr_r;
    hdr_log_nxt    = hdr_log_r;
    if (!first_valid && cand_valid_r) begin
      first_ptr_nxt = cand_ptr_r;
      hdr_log_nxt   = cand_hdr_r;
    end
  end

  // ROOT ERROR STATUS
  logic [ 6:0] root_status_r;
  logic [ 6:0] root_status_nxt;
  logic [ 6:0] root_base;
  logic [15:0] cor_source_r;
  logic [15:0] cor_source_nxt;
  logic [15:0] unc_source_r;
  logic [15:0] unc_source_nxt;
  logic        own_unc;
  logic        msg_unc;

  assign own_unc   = own_fatal || own_nonfatal;
  assign msg_unc   = msg_fatal || msg_nonfatal;
  assign root_base = root_status_r & ~root_clear;

  // When the port's own error and a received message arrive together, the
  // port's own one is taken as the first and the message as the second.
  always_comb begin
    root_status_nxt = root_base;
    cor_source_nxt  = cor_source_r;
    unc_source_nxt  = unc_source_r;

    if (own_cor || msg_cor) begin
      if (!root_base[ROOT_COR_RCVD]) begin
        root_status_nxt[ROOT_COR_RCVD] = 1'b1;
        cor_source_nxt                 = own_cor ? i_requester_id : msg_r.source_id;
        if (own_cor && msg_cor) begin
          root_status_nxt[ROOT_MULTI_COR_RCVD] = 1'b1;
        end
      end else begin
        root_status_nxt[ROOT_MULTI_COR_RCVD] = 1'b1;
      end
    end

    if (own_unc || msg_unc) begin
      if (!root_base[ROOT_UNC_RCVD]) begin
        root_status_nxt[ROOT_UNC_RCVD] = 1'b1;
        unc_source_nxt                 = own_unc ? i_requester_id : msg_r.source_id;
        if (own_unc ? own_fatal : msg_fatal) begin
          root_status_nxt[ROOT_FIRST_UNC_FATAL] = 1'b1;
        end
        if ((own_unc && msg_unc) || (own_fatal && own_nonfatal)) begin
          root_status_nxt[ROOT_MULTI_UNC_RCVD] = 1'b1;
        end
      end else begin
        root_status_nxt[ROOT_MULTI_UNC_RCVD] = 1'b1;
      end
    end

    if (own_nonfatal || msg_nonfatal) begin
      root_status_nxt[ROOT_NONFATAL_RCVD] = 1'b1;
    end
    if (own_fatal || msg_fatal) begin
      root_status_nxt[ROOT_FATAL_RCVD] = 1'b1;
    end
  end

  // INTERRUPT AND CONTAINMENT TRIGGER
  logic irq_nxt;
  logic dpc_nxt;

  assign irq_nxt = (root_status_nxt[ROOT_COR_RCVD] && i_port_ctl.root_err_cmd[0])
                || (root_status_nxt[ROOT_NONFATAL_RCVD] && i_port_ctl.root_err_cmd[1])
                || (root_status_nxt[ROOT_FATAL_RCVD] && i_port_ctl.root_err_cmd[2]);

  // Encoding 3 of the trigger enable behaves as 2
  assign dpc_nxt = (i_port_ctl.dpc_trigger_en != 2'd0 && (err_fatal || msg_fatal))
                || (i_port_ctl.dpc_trigger_en[1] && (err_nonfatal || msg_nonfatal));

  // Reason of the trigger, messages first, then the errors named in DPC_STATUS
  logic [31:0] dpc_errors;
  tdy_dpc_reason_e dpc_reason_nxt;

  assign dpc_errors = (i_port_ctl.dpc_trigger_en == 2'd0) ? 32'd0
      : normal & (i_port_ctl.unc_severity | {32{i_port_ctl.dpc_trigger_en[1]}});

  always_comb begin
    if (i_port_ctl.dpc_trigger_en != 2'd0 && msg_fatal) begin
      dpc_reason_nxt = DPC_ERR_FATAL;
    end else if (i_port_ctl.dpc_trigger_en[1] && msg_nonfatal) begin
      dpc_reason_nxt = DPC_ERR_NONFATAL;
    end else if (dpc_errors[UNC_SURPRISE_DOWN]) begin
      dpc_reason_nxt = DPC_SURPRISE_DOWN;
    end else if (dpc_errors[UNC_TX_STALL]) begin
      dpc_reason_nxt = DPC_TX_STALL;
    end else begin
      dpc_reason_nxt = DPC_UNC_ERROR;
    end
  end

  logic            irq_r;
  logic            dpc_trigger_r;
  tdy_dpc_reason_e dpc_reason_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unc_status_r  <= '0;
      cor_status_r  <= '0;
      first_held_r  <= 1'b0;
      first_ptr_r   <= '0;
      hdr_log_r     <= '0;
      root_status_r <= '0;
      cor_source_r  <= '0;
      unc_source_r  <= '0;
      irq_r         <= 1'b0;
      dpc_trigger_r <= 1'b0;
      dpc_reason_r  <= DPC_UNC_ERROR;
    end else begin
      unc_status_r  <= unc_status_nxt;
      cor_status_r  <= cor_status_nxt;
      first_held_r  <= first_valid || cand_valid_r;
      first_ptr_r   <= first_ptr_nxt;
      hdr_log_r     <= hdr_log_nxt;
      root_status_r <= root_status_nxt;
      cor_source_r  <= cor_source_nxt;
      unc_source_r  <= unc_source_nxt;
      irq_r         <= irq_nxt;
      dpc_trigger_r <= dpc_nxt;
      dpc_reason_r  <= dpc_reason_nxt;
    end
  end

  // OUTPUTS
  always_comb begin
    o_sts               = '0;
    o_sts.cor_status    = cor_status_r;
    o_sts.unc_status    = unc_status_r;
    o_sts.first_err_ptr = first_ptr_r;
    o_sts.hdr_log       = hdr_log_r;
    o_sts.root_status   = root_status_r;
    o_sts.cor_source_id = cor_source_r;
    o_sts.unc_source_id = unc_source_r;
  end

  assign o_irq         = irq_r;
  assign o_dpc_trigger = dpc_trigger_r;
  assign o_dpc_reason  = dpc_reason_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_unc_implemented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (unc_status_r & ~UNC_IMPLEMENTED) == '0);

  a_cor_implemented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (cor_status_r & ~COR_IMPLEMENTED) == '0);

  // A valid first error keeps its pointer and header until its bit is cleared
  a_first_error_held :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
      (first_valid && !unc_clear[first_ptr_r])
      |=> ($stable(
      first_ptr_r
  ) && $stable(
      hdr_log_r
  ) && unc_status_r[first_ptr_r]));

  a_held_log_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    first_held_r |-> unc_status_r[first_ptr_r]);

  a_first_error_status :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
      (!first_valid && cand_valid_r) |=> unc_status_r[first_ptr_r]
  );

  a_multi_needs_first :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
      (!root_status_r[ROOT_MULTI_COR_RCVD] && root_status_nxt[ROOT_MULTI_COR_RCVD])
      |-> root_status_nxt[ROOT_COR_RCVD]
  );

  a_irq_has_cause :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
      o_irq |-> (root_status_r[ROOT_COR_RCVD] || root_status_r[ROOT_NONFATAL_RCVD]
                 || root_status_r[ROOT_FATAL_RCVD])
  );

  a_reg_wr_aligned :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
      i_reg_wr.valid |-> (i_reg_wr.offset[1:0] == 2'd0)
  );
`endif

endmodule
