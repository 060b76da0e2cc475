// APB4 register decode: global bank, per-port banks and RAS summary.
module tdy_regs
  import tdy_pkg::*;
  import tdy_regs_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter bit P2P_EN = 1'b1,
    parameter bit ECRC_EN = 1'b1,
    parameter bit HOTPLUG_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Protection type does not restrict any register.
    input  logic [           2:0] i_apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    output tdy_glb_ctl_t                       o_glb_ctl,
    output tdy_port_ctl_t [NUM_PORTS-1:0]      o_port_ctl,
    output tdy_reg_wr_t   [NUM_PORTS-1:0]      o_reg_wr,
    input  tdy_err_sts_t  [NUM_PORTS-1:0]      i_err_sts,
    input  tdy_dl_state_e [NUM_PORTS-1:0]      i_dl_state,
    input  logic          [NUM_PORTS-1:0]      i_link_up,
    input  logic          [NUM_PORTS-1:0][5:0] i_link_width,
    input  logic          [NUM_PORTS-1:0][3:0] i_link_speed,
    input  logic          [NUM_PORTS-1:0]      i_fence,
    input  tdy_dpc_sts_t  [NUM_PORTS-1:0]      i_dpc_sts,
    input  logic          [NUM_PORTS-1:0]      i_port_irq,
    input  tdy_msg_sts_t  [NUM_PORTS-1:0]      i_msg_sts,
    output logic                               o_ras_irq
);

  localparam int unsigned BANK_W = APB_ADDR_W - BANK_OFFSET_W;
  localparam logic [31:0] BUILD_VALUE = {21'd0, HOTPLUG_EN, ECRC_EN, P2P_EN, 4'd0, 4'(NUM_PORTS)};
  localparam logic [MAX_PORTS-1:0] PORT_BITS = MAX_PORTS'((1 << NUM_PORTS) - 1);

  // APB ACCESS PHASE
  logic                     access;
  logic                     write;
  logic [       BANK_W-1:0] bank;
  logic [BANK_OFFSET_W-1:0] offset;
  logic [             31:0] byte_mask;

  logic                     pready_r;
  logic                     pslverr_r;
  logic [   APB_DATA_W-1:0] prdata_r;

  assign access    = i_apb_psel && i_apb_penable && !pready_r;
  assign write     = access && i_apb_pwrite;
  assign bank      = i_apb_paddr[APB_ADDR_W-1:BANK_OFFSET_W];
  assign offset    = {i_apb_paddr[BANK_OFFSET_W-1:2], 2'b00};
  assign byte_mask = strb_mask(i_apb_pstrb);

  // CONTROL STATE
  tdy_glb_ctl_t                  glb_r;
  tdy_glb_ctl_t                  glb_nxt;
  tdy_port_ctl_t [NUM_PORTS-1:0] port_r;
  tdy_port_ctl_t [NUM_PORTS-1:0] port_nxt;

  // READ DECODE
  logic                          glb_hit;
  logic          [         31:0] glb_rdata;
  logic          [NUM_PORTS-1:0] port_hit;
  logic          [         31:0] port_rdata;
  logic                          hit;
  logic          [         31:0] rdata;
  logic          [         31:0] wdata;
  logic          [          2:0] win_index;
  logic          [          4:0] win_reg;

  assign win_index = offset[7:5];
  assign win_reg   = offset[4:0];

  always_comb begin
    glb_hit   = 1'b0;
    glb_rdata = '0;
    if (bank == '0) begin
      glb_hit = 1'b1;
      unique case (offset)
        GLB_ID:          glb_rdata = ID_VALUE;
        GLB_VERSION:     glb_rdata = VERSION_VALUE;
        GLB_BUILD:       glb_rdata = BUILD_VALUE;
        GLB_ECAM:        glb_rdata = {16'd0, glb_r.ecam_bus_last, glb_r.root_bus};
        GLB_ERR_RSP:     glb_rdata = {30'd0, glb_r.ur_mem_slverr, glb_r.ur_cfg_slverr};
        GLB_AXI_CTL:     glb_rdata = {23'd0, glb_r.strict_order, 6'd0, glb_r.max_burst};
        GLB_RAS_PENDING: glb_rdata = {28'd0, MAX_PORTS'(i_port_irq)};
        GLB_RAS_ENABLE:  glb_rdata = {28'd0, glb_r.ras_irq_en};
        GLB_MSI_BASE_LO: glb_rdata = {glb_r.msi_base[31:12], 12'd0};
        GLB_MSI_BASE_HI: glb_rdata = glb_r.msi_base[63:32];
        GLB_MSI_CTL:     glb_rdata = {18'd0, glb_r.msi_size_log2, 7'd0, glb_r.msi_enable};
        default: begin
          glb_hit = 1'b0;

          // Outbound windows
          if (offset[11:8] == GLB_OWIN_PAGE) begin
            glb_hit = 1'b1;
            unique case (win_reg)
              WIN_BASE_LO: glb_rdata = {glb_r.out_win[win_index].base[31:12], 12'd0};
              WIN_BASE_HI: glb_rdata = glb_r.out_win[win_index].base[63:32];
              WIN_CTL: begin
                glb_rdata = {
                  18'd0, glb_r.out_win[win_index].size_log2, 6'd0, glb_r.out_win[win_index].win_type
                };
              end
              WIN_XLAT_LO: glb_rdata = {glb_r.out_win[win_index].translation[31:12], 12'd0};
              WIN_XLAT_HI: glb_rdata = glb_r.out_win[win_index].translation[63:32];
              default:     glb_hit = 1'b0;
            endcase
          end

          // Inbound windows
          if (offset[11:8] == GLB_IWIN_PAGE && !win_index[2]) begin
            glb_hit = 1'b1;
            unique case (win_reg)
              WIN_BASE_LO: glb_rdata = {glb_r.in_win[win_index[1:0]].base[31:12], 12'd0};
              WIN_BASE_HI: glb_rdata = glb_r.in_win[win_index[1:0]].base[63:32];
              WIN_CTL: begin
                glb_rdata = {
                  18'd0,
                  glb_r.in_win[win_index[1:0]].size_log2,
                  7'd0,
                  glb_r.in_win[win_index[1:0]].enable
                };
              end
              WIN_XLAT_LO: glb_rdata = {glb_r.in_win[win_index[1:0]].translation[31:12], 12'd0};
              WIN_XLAT_HI: glb_rdata = glb_r.in_win[win_index[1:0]].translation[63:32];
              default:     glb_hit = 1'b0;
            endcase
          end
        end
      endcase
    end
  end

  always_comb begin
    port_hit   = '0;
    port_rdata = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (bank == BANK_W'(p + 1) && offset[11:10] == 2'd0) begin
        port_hit[p] = 1'b1;
        unique case (offset[PORT_OFFSET_W-1:0])
          PORT_UNC_STATUS:      port_rdata = i_err_sts[p].unc_status;
          PORT_UNC_MASK:        port_rdata = port_r[p].unc_mask;
          PORT_UNC_SEVERITY:    port_rdata = port_r[p].unc_severity;
          PORT_COR_STATUS:      port_rdata = {16'd0, i_err_sts[p].cor_status};
          PORT_COR_MASK:        port_rdata = {16'd0, port_r[p].cor_mask};
          PORT_FIRST_ERR:       port_rdata = {27'd0, i_err_sts[p].first_err_ptr};
          PORT_HDR_LOG0:        port_rdata = i_err_sts[p].hdr_log[127:96];
          PORT_HDR_LOG1:        port_rdata = i_err_sts[p].hdr_log[95:64];
          PORT_HDR_LOG2:        port_rdata = i_err_sts[p].hdr_log[63:32];
          PORT_HDR_LOG3:        port_rdata = i_err_sts[p].hdr_log[31:0];
          PORT_ROOT_ERR_CMD:    port_rdata = {29'd0, port_r[p].root_err_cmd};
          PORT_ROOT_ERR_STATUS: port_rdata = {25'd0, i_err_sts[p].root_status};
          PORT_ERR_SRC_ID: begin
            port_rdata = {i_err_sts[p].unc_source_id, i_err_sts[p].cor_source_id};
          end
          PORT_ECRC_CTL:        port_rdata = {31'd0, port_r[p].ecrc_gen_en};
          PORT_DPC_CTL: begin
            port_rdata = {
              28'd0, port_r[p].dpc_int_en, port_r[p].dpc_cpl_ca, port_r[p].dpc_trigger_en
            };
          end
          PORT_DPC_STATUS:      port_rdata = 32'(i_dpc_sts[p]);
          PORT_ACS_CTL:         port_rdata = {25'd0, port_r[p].acs_ctl};
          PORT_ACS_EGRESS:      port_rdata = {28'd0, port_r[p].acs_egress};
          PORT_CTO:             port_rdata = {port_r[p].cto_disable, 7'd0, port_r[p].cto_us};
          PORT_CRS_INTERVAL:    port_rdata = {16'd0, port_r[p].crs_interval_us};
          PORT_CRS_LIMIT:       port_rdata = {8'd0, port_r[p].crs_limit_us};
          PORT_TX_STALL:        port_rdata = {8'd0, port_r[p].tx_stall_us};
          PORT_REPLAY_TIMER:    port_rdata = {16'd0, port_r[p].replay_timer_cycles};
          PORT_ACKNAK_TIMER:    port_rdata = {16'd0, port_r[p].acknak_timer_cycles};
          PORT_UPDATEFC_TIMER:  port_rdata = {16'd0, port_r[p].updatefc_timer_cycles};
          PORT_LINK_STATUS: begin
            port_rdata = {
              12'd0,
              i_link_speed[p],
              2'd0,
              i_link_width[p],
              4'd0,
              i_fence[p],
              i_dl_state[p],
              i_link_up[p]
            };
          end
          PORT_PM_CTL: begin
            port_rdata = {
              21'd0, i_msg_sts[p].to_timeout, i_msg_sts[p].turn_off_busy, i_msg_sts[p].to_ack, 8'd0
            };
          end
          PORT_PM_TO_LIMIT:     port_rdata = {8'd0, port_r[p].pme_to_us};
          default:              port_hit[p] = 1'b0;
        endcase
      end
    end
  end

  assign hit   = glb_hit || (|port_hit);
  assign rdata = glb_rdata | port_rdata;

  // Bytes without a strobe keep the value read back
  assign wdata = (rdata & ~byte_mask) | (i_apb_pwdata & byte_mask);

  // GLOBAL WRITES
  always_comb begin
    glb_nxt = glb_r;
    if (write && glb_hit) begin
      unique case (offset)
        GLB_ECAM: begin
          glb_nxt.root_bus      = wdata[7:0];
          glb_nxt.ecam_bus_last = wdata[15:8];
        end
        GLB_ERR_RSP: begin
          glb_nxt.ur_cfg_slverr = wdata[0];
          glb_nxt.ur_mem_slverr = wdata[1];
        end
        GLB_AXI_CTL: begin
          glb_nxt.max_burst    = wdata[1:0];
          glb_nxt.strict_order = wdata[8];
        end
        GLB_RAS_ENABLE:  glb_nxt.ras_irq_en = wdata[MAX_PORTS-1:0] & PORT_BITS;
        GLB_MSI_BASE_LO: glb_nxt.msi_base[31:12] = wdata[31:12];
        GLB_MSI_BASE_HI: glb_nxt.msi_base[63:32] = wdata;
        GLB_MSI_CTL: begin
          glb_nxt.msi_enable    = wdata[0];
          glb_nxt.msi_size_log2 = win_size_clamp(wdata[13:8]);
        end
        default: begin
          if (offset[11:8] == GLB_OWIN_PAGE) begin
            unique case (win_reg)
              WIN_BASE_LO: glb_nxt.out_win[win_index].base[31:12] = wdata[31:12];
              WIN_BASE_HI: glb_nxt.out_win[win_index].base[63:32] = wdata;
              WIN_CTL: begin
                glb_nxt.out_win[win_index].win_type  = tdy_win_type_e'(wdata[1:0]);
                glb_nxt.out_win[win_index].size_log2 = win_size_clamp(wdata[13:8]);
              end
              WIN_XLAT_LO: glb_nxt.out_win[win_index].translation[31:12] = wdata[31:12];
              WIN_XLAT_HI: glb_nxt.out_win[win_index].translation[63:32] = wdata;
              default:     ;
            endcase
          end
          if (offset[11:8] == GLB_IWIN_PAGE && !win_index[2]) begin
            unique case (win_reg)
              WIN_BASE_LO: glb_nxt.in_win[win_index[1:0]].base[31:12] = wdata[31:12];
              WIN_BASE_HI: glb_nxt.in_win[win_index[1:0]].base[63:32] = wdata;
              WIN_CTL: begin
                glb_nxt.in_win[win_index[1:0]].enable    = wdata[0];
                glb_nxt.in_win[win_index[1:0]].size_log2 = win_size_clamp(wdata[13:8]);
              end
              WIN_XLAT_LO: glb_nxt.in_win[win_index[1:0]].translation[31:12] = wdata[31:12];
              WIN_XLAT_HI: glb_nxt.in_win[win_index[1:0]].translation[63:32] = wdata;
              default:     ;
            endcase
          end
        end
      endcase
    end
  end

  // PORT WRITES
  always_comb begin
    port_nxt = port_r;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (write && port_hit[p]) begin
        unique case (offset[PORT_OFFSET_W-1:0])
          PORT_UNC_MASK:       port_nxt[p].unc_mask = wdata & UNC_IMPLEMENTED;
          PORT_UNC_SEVERITY:   port_nxt[p].unc_severity = wdata & UNC_IMPLEMENTED;
          PORT_COR_MASK:       port_nxt[p].cor_mask = wdata[15:0] & COR_IMPLEMENTED;
          PORT_ROOT_ERR_CMD:   port_nxt[p].root_err_cmd = wdata[2:0];
          PORT_ECRC_CTL: begin
            if (ECRC_EN) begin
              port_nxt[p].ecrc_gen_en = wdata[0];
            end
          end
          PORT_DPC_CTL: begin
            port_nxt[p].dpc_trigger_en = wdata[1:0];
            port_nxt[p].dpc_cpl_ca     = wdata[2];
            port_nxt[p].dpc_int_en     = wdata[3];
          end
          PORT_ACS_CTL: begin
            if (P2P_EN) begin
              port_nxt[p].acs_ctl = wdata[6:0];
            end
          end
          PORT_ACS_EGRESS: begin
            if (P2P_EN) begin
              port_nxt[p].acs_egress = wdata[MAX_PORTS-1:0] & PORT_BITS;
            end
          end
          PORT_CTO: begin
            port_nxt[p].cto_us      = wdata[TIMER_US_W-1:0];
            port_nxt[p].cto_disable = wdata[31];
          end
          PORT_CRS_INTERVAL:   port_nxt[p].crs_interval_us = wdata[15:0];
          PORT_CRS_LIMIT:      port_nxt[p].crs_limit_us = wdata[TIMER_US_W-1:0];
          PORT_TX_STALL:       port_nxt[p].tx_stall_us = wdata[TIMER_US_W-1:0];
          PORT_REPLAY_TIMER:   port_nxt[p].replay_timer_cycles = wdata[15:0];
          PORT_ACKNAK_TIMER:   port_nxt[p].acknak_timer_cycles = wdata[15:0];
          PORT_UPDATEFC_TIMER: port_nxt[p].updatefc_timer_cycles = wdata[15:0];
          PORT_PM_TO_LIMIT:    port_nxt[p].pme_to_us = wdata[TIMER_US_W-1:0];
          default:             ;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      glb_r <= glb_ctl_reset();
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_r[p] <= port_ctl_reset();
      end
    end else begin
      glb_r  <= glb_nxt;
      port_r <= port_nxt;
    end
  end

  // APB RESPONSE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
    end else begin
      pready_r  <= access;
      pslverr_r <= access && !hit;
      if (access) begin
        prdata_r <= (hit && !i_apb_pwrite) ? rdata : '0;
      end
    end
  end

  // STATUS WRITES TO THE PORT UNITS
  // Every write into a port bank is passed on with unstrobed bytes zeroed, so
  // W1C and W1S fields see only the bytes that software wrote.
  tdy_reg_wr_t [NUM_PORTS-1:0] reg_wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_wr_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        reg_wr_r[p].valid <= write && port_hit[p];
        if (write && port_hit[p]) begin
          reg_wr_r[p].offset <= offset[PORT_OFFSET_W-1:0];
          reg_wr_r[p].data   <= i_apb_pwdata & byte_mask;
        end
      end
    end
  end

  // RAS SUMMARY
  logic ras_irq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ras_irq_r <= 1'b0;
    end else begin
      ras_irq_r <= |(i_port_irq & glb_r.ras_irq_en[NUM_PORTS-1:0]);
    end
  end

  // OUTPUTS
  assign o_apb_pready  = pready_r;
  assign o_apb_pslverr = pslverr_r;
  assign o_apb_prdata  = prdata_r;
  assign o_glb_ctl     = glb_r;
  assign o_port_ctl    = port_r;
  assign o_reg_wr      = reg_wr_r;
  assign o_ras_irq     = ras_irq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The requester holds the access phase until PREADY
  property p_apb_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_apb_psel && i_apb_penable && !o_apb_pready)
      |=> (i_apb_psel && i_apb_penable && $stable(
        i_apb_paddr
    ) && $stable(
        i_apb_pwrite
    ));
  endproperty
  a_apb_hold :
  assert property (p_apb_hold);

  a_pready_in_access :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
      o_apb_pready |-> (i_apb_psel && i_apb_penable)
  );

  a_pready_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pready |=> !o_apb_pready);

  a_pslverr_with_pready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr |-> o_apb_pready);

  a_pready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_apb_pready);

  a_reg_wr_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_reg_wr_valid_bits()));

  if (!P2P_EN) begin : g_acs_check
    a_acs_zero_without_p2p :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_port_ctl_acs_any());
  end

  if (!ECRC_EN) begin : g_ecrc_check
    a_ecrc_gen_off_without_ecrc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_port_ctl_ecrc_any());
  end

  a_window_size_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) glb_sizes_legal());

  function automatic logic [NUM_PORTS-1:0] o_reg_wr_valid_bits();
    logic [NUM_PORTS-1:0] bits;
    for (int p = 0; p < NUM_PORTS; p++) begin
      bits[p] = reg_wr_r[p].valid;
    end
    return bits;
  endfunction

  function automatic logic o_port_ctl_acs_any();
    logic any;
    any = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      any = any || (port_r[p].acs_ctl != '0) || (port_r[p].acs_egress != '0);
    end
    return any;
  endfunction

  function automatic logic o_port_ctl_ecrc_any();
    logic any;
    any = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      any = any || port_r[p].ecrc_gen_en;
    end
    return any;
  endfunction

  function automatic logic glb_sizes_legal();
    logic legal;
    legal = glb_r.msi_size_log2 >= WIN_SIZE_LOG2_MIN;
    for (int w = 0; w < NUM_OUT_WINDOWS; w++) begin
      legal = legal && (glb_r.out_win[w].size_log2 >= WIN_SIZE_LOG2_MIN);
    end
    for (int w = 0; w < NUM_IN_WINDOWS; w++) begin
      legal = legal && (glb_r.in_win[w].size_log2 >= WIN_SIZE_LOG2_MIN);
    end
    return legal;
  endfunction
`endif

endmodule
