// Four-stage decode of one AXI address channel into a routed outbound request.
module tdy_axi_out_dec
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned ID_W = 8,
    parameter int unsigned SIDE_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_valid,      // AXI address handshake
    input logic [      ID_W-1:0] i_id,
    input logic [    SIDE_W-1:0] i_side,
    input logic [    SIDE_W-1:0] i_side_keep,  // side bits kept at each stage
    input logic [AXI_ADDR_W-1:0] i_addr,
    input logic [           7:0] i_len,
    input logic [           2:0] i_size,
    input logic [           1:0] i_burst,

    input tdy_glb_ctl_t                    i_glb_ctl,
    input tdy_bridge_cfg_t [NUM_PORTS-1:0] i_bridge,
    input logic            [NUM_PORTS-1:0] i_port_up,
    input logic            [NUM_PORTS-1:0] i_port_contained,

    output logic                      o_valid,
    output logic         [  ID_W-1:0] o_id,
    output logic         [SIDE_W-1:0] o_side,
    output tdy_out_cmd_t              o_cmd
);

  localparam int unsigned WIN_W = $clog2(NUM_OUT_WINDOWS);

  // STAGE 0: CAPTURE
  logic                  valid0_r;
  logic [      ID_W-1:0] id0_r;
  logic [    SIDE_W-1:0] side0_r;
  logic [AXI_ADDR_W-1:0] addr0_r;
  logic [           7:0] len0_r;
  logic [           2:0] size0_r;
  logic [           1:0] burst0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid0_r <= 1'b0;
    end else begin
      valid0_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      id0_r    <= i_id;
      side0_r  <= i_side;
      addr0_r  <= i_addr;
      len0_r   <= i_len;
      size0_r  <= i_size;
      burst0_r <= i_burst;
    end
  end

  // STAGE 1: WINDOW MATCH
  logic [NUM_OUT_WINDOWS-1:0] hit_nxt;
  logic                       bad_burst_nxt;
  logic                       one_dw_nxt;

  function automatic logic [AXI_ADDR_W-1:0] high_mask(input logic [5:0] size_log2);
    logic [AXI_ADDR_W-1:0] mask;
    for (int unsigned i = 0; i < AXI_ADDR_W; i++) begin
      mask[i] = (7'(i) >= {1'b0, size_log2});
    end
    return mask;
  endfunction

  always_comb begin
    for (int unsigned w = 0; w < NUM_OUT_WINDOWS; w++) begin
      hit_nxt[w] = (i_glb_ctl.out_win[w].win_type != WIN_OFF) &&
        (((addr0_r ^ i_glb_ctl.out_win[w].base) & high_mask(i_glb_ctl.out_win[w].size_log2)) == '0);
    end
    bad_burst_nxt = (burst0_r != BURST_INCR) && !((burst0_r == BURST_FIXED) && (len0_r == '0));
    one_dw_nxt = (len0_r == '0) && (size0_r <= 3'd2);
  end

  logic                       valid1_r;
  logic [           ID_W-1:0] id1_r;
  logic [         SIDE_W-1:0] side1_r;
  logic [     AXI_ADDR_W-1:0] addr1_r;
  logic [                7:0] len1_r;
  logic [                2:0] size1_r;
  logic [NUM_OUT_WINDOWS-1:0] hit1_r;
  logic                       bad_burst1_r;
  logic                       one_dw1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= valid0_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid0_r) begin
      id1_r        <= id0_r;
      side1_r      <= side0_r & i_side_keep;
      addr1_r      <= addr0_r;
      len1_r       <= len0_r;
      size1_r      <= size0_r;
      hit1_r       <= hit_nxt;
      bad_burst1_r <= bad_burst_nxt;
      one_dw1_r    <= one_dw_nxt;
    end
  end

  // STAGE 2: TRANSLATION
  logic [     WIN_W-1:0] win_sel;
  logic [AXI_ADDR_W-1:0] win_mask;
  logic [AXI_ADDR_W-1:0] taddr_nxt;

  always_comb begin
    win_sel = '0;
    for (int w = NUM_OUT_WINDOWS - 1; w >= 0; w--) begin
      if (hit1_r[w]) begin
        win_sel = WIN_W'(w);
      end
    end
    win_mask = high_mask(i_glb_ctl.out_win[win_sel].size_log2);
    taddr_nxt[PAGE_W-1:0] = addr1_r[PAGE_W-1:0];
    taddr_nxt[AXI_ADDR_W-1:PAGE_W] =
        (addr1_r[AXI_ADDR_W-1:PAGE_W] & ~win_mask[AXI_ADDR_W-1:PAGE_W]) +
        i_glb_ctl.out_win[win_sel].translation[AXI_ADDR_W-1:PAGE_W];
  end

  logic                           valid2_r;
  logic          [      ID_W-1:0] id2_r;
  logic          [    SIDE_W-1:0] side2_r;
  logic          [AXI_ADDR_W-1:0] taddr2_r;
  logic          [           7:0] len2_r;
  logic          [           2:0] size2_r;
  logic                           miss2_r;
  tdy_win_type_e                  wtype2_r;
  logic                           bad_burst2_r;
  logic                           one_dw2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      id2_r        <= id1_r;
      side2_r      <= side1_r & i_side_keep;
      taddr2_r     <= taddr_nxt;
      len2_r       <= len1_r;
      size2_r      <= size1_r;
      miss2_r      <= (hit1_r == '0);
      wtype2_r     <= i_glb_ctl.out_win[win_sel].win_type;
      bad_burst2_r <= bad_burst1_r;
      one_dw2_r    <= one_dw1_r;
    end
  end

  // STAGE 3: PORT COMPARES
  logic [7:0] bus;
  logic [4:0] dev;
  logic [2:0] func;
  logic       low_4g;

  assign bus    = taddr2_r[27:20];
  assign dev    = taddr2_r[19:15];
  assign func   = taddr2_r[14:12];
  assign low_4g = (taddr2_r[63:32] == '0);

  logic [NUM_PORTS-1:0] mem_hit_nxt;
  logic [NUM_PORTS-1:0] io_hit_nxt;
  logic [NUM_PORTS-1:0] sec_hit_nxt;
  logic [NUM_PORTS-1:0] sub_hit_nxt;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      mem_hit_nxt[p] = i_bridge[p].mem_en && (
        (low_4g && (i_bridge[p].mem_base <= i_bridge[p].mem_limit) &&
         (taddr2_r[31:0] >= i_bridge[p].mem_base) && (taddr2_r[31:0] <= i_bridge[p].mem_limit)) ||
        ((i_bridge[p].pref_base <= i_bridge[p].pref_limit) &&
         (taddr2_r >= i_bridge[p].pref_base) && (taddr2_r <= i_bridge[p].pref_limit)));
      io_hit_nxt[p] = i_bridge[p].io_en && low_4g &&
        (i_bridge[p].io_base <= i_bridge[p].io_limit) &&
        (taddr2_r[31:0] >= i_bridge[p].io_base) && (taddr2_r[31:0] <= i_bridge[p].io_limit);
      sec_hit_nxt[p] = (bus == i_bridge[p].sec_bus);
      sub_hit_nxt[p] = (bus > i_bridge[p].sec_bus) && (bus <= i_bridge[p].sub_bus);
    end
  end

  logic                           valid3_r;
  logic          [      ID_W-1:0] id3_r;
  logic          [    SIDE_W-1:0] side3_r;
  logic          [AXI_ADDR_W-1:0] taddr3_r;
  logic          [           7:0] len3_r;
  logic          [           2:0] size3_r;
  logic                           miss3_r;
  tdy_win_type_e                  wtype3_r;
  logic                           bad_burst3_r;
  logic                           one_dw3_r;
  logic          [ NUM_PORTS-1:0] mem_hit3_r;
  logic          [ NUM_PORTS-1:0] io_hit3_r;
  logic          [ NUM_PORTS-1:0] sec_hit3_r;
  logic          [ NUM_PORTS-1:0] sub_hit3_r;
  logic                           bus_out3_r;  // outside the ECAM bus range
  logic                           bus_root3_r;
  logic                           root_dev3_r;  // a root port header
  logic                           dev_zero3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid3_r <= 1'b0;
    end else begin
      valid3_r <= valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      id3_r        <= id2_r;
      side3_r      <= side2_r & i_side_keep;
      taddr3_r     <= taddr2_r;
      len3_r       <= len2_r;
      size3_r      <= size2_r;
      miss3_r      <= miss2_r;
      wtype3_r     <= wtype2_r;
      bad_burst3_r <= bad_burst2_r;
      one_dw3_r    <= one_dw2_r;
      mem_hit3_r   <= mem_hit_nxt;
      io_hit3_r    <= io_hit_nxt;
      sec_hit3_r   <= sec_hit_nxt;
      sub_hit3_r   <= sub_hit_nxt;
      bus_out3_r   <= (bus < i_glb_ctl.root_bus) || (bus > i_glb_ctl.ecam_bus_last);
      bus_root3_r  <= (bus == i_glb_ctl.root_bus);
      root_dev3_r  <= (32'(dev) < NUM_PORTS) && (func == '0);
      dev_zero3_r  <= (dev == '0);
    end
  end

  // STAGE 4: CLASSIFY
  tdy_out_cmd_t              cmd_nxt;
  logic         [PORT_W-1:0] mem_port;
  logic         [PORT_W-1:0] io_port;
  logic         [PORT_W-1:0] sec_port;
  logic         [PORT_W-1:0] sub_port;
  logic                      ur;
  logic                      slverr;
  logic                      sends_tlp;
  logic                      ur_slverr;

  always_comb begin
    mem_port = '0;
    io_port  = '0;
    sec_port = '0;
    sub_port = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (mem_hit3_r[p]) mem_port = PORT_W'(p);
      if (io_hit3_r[p]) io_port = PORT_W'(p);
      if (sec_hit3_r[p]) sec_port = PORT_W'(p);
      if (sub_hit3_r[p]) sub_port = PORT_W'(p);
    end

    cmd_nxt           = '0;
    cmd_nxt.addr      = taddr3_r;
    cmd_nxt.len       = len3_r;
    cmd_nxt.size      = size3_r;
    cmd_nxt.cfg_class = (wtype3_r == WIN_CFG);
    ur                = 1'b0;
    slverr            = 1'b0;

    // Routing
    case (wtype3_r)
      WIN_MEM: begin
        cmd_nxt.kind = KIND_MEM;
        cmd_nxt.port = mem_port;
        ur = (mem_hit3_r == '0);
      end
      WIN_IO: begin
        cmd_nxt.kind = KIND_IO;
        cmd_nxt.port = io_port;
        ur = (io_hit3_r == '0);
        slverr = !one_dw3_r;
      end
      default: begin
        slverr = !one_dw3_r;
        if (bus_out3_r) begin
          ur = 1'b1;
        end else if (bus_root3_r) begin
          cmd_nxt.kind = KIND_LOCAL;
          cmd_nxt.port = PORT_W'(taddr3_r[19:15]);
          ur = !root_dev3_r;
        end else if (sec_hit3_r != '0) begin
          cmd_nxt.kind = KIND_CFG0;
          cmd_nxt.port = sec_port;
          ur = !dev_zero3_r && !i_bridge[sec_port].ari_fwd_en;
        end else if (sub_hit3_r != '0) begin
          cmd_nxt.kind = KIND_CFG1;
          cmd_nxt.port = sub_port;
        end else begin
          ur = 1'b1;
        end
      end
    endcase

    // Port state
    sends_tlp = !ur && !slverr && (cmd_nxt.kind != KIND_LOCAL);
    if (sends_tlp && i_port_contained[cmd_nxt.port]) begin
      slverr = 1'b1;
    end else if (sends_tlp && !i_port_up[cmd_nxt.port]) begin
      ur = 1'b1;
    end

    // Immediate answers, worst first
    ur_slverr = cmd_nxt.cfg_class ? i_glb_ctl.ur_cfg_slverr : i_glb_ctl.ur_mem_slverr;
    if (miss3_r) begin
      cmd_nxt.kind = KIND_ANSWER;
      cmd_nxt.resp = AXI_DECERR;
    end else if (bad_burst3_r || slverr) begin
      cmd_nxt.kind = KIND_ANSWER;
      cmd_nxt.resp = AXI_SLVERR;
    end else if (ur) begin
      cmd_nxt.kind = KIND_ANSWER;
      cmd_nxt.resp = ur_slverr ? AXI_SLVERR : AXI_OKAY;
      cmd_nxt.ones = !ur_slverr;
    end
  end

  logic                      valid4_r;
  logic         [  ID_W-1:0] id4_r;
  logic         [SIDE_W-1:0] side4_r;
  tdy_out_cmd_t              cmd4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid4_r <= 1'b0;
    end else begin
      valid4_r <= valid3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid3_r) begin
      id4_r   <= id3_r;
      side4_r <= side3_r & i_side_keep;
      cmd4_r  <= cmd_nxt;
    end
  end

  assign o_valid = valid4_r;
  assign o_id    = id4_r;
  assign o_side  = side4_r;
  assign o_cmd   = cmd4_r;

  // Only the window, bus and UR fields of the control struct are decoded here
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{i_glb_ctl, win_mask[PAGE_W-1:0]};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // ASSERTIONS
  a_answer_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && (o_cmd.kind != KIND_ANSWER) |-> (o_cmd.resp == AXI_OKAY) && !o_cmd.ones);

  a_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && (o_cmd.kind inside {KIND_IO, KIND_CFG0, KIND_CFG1, KIND_LOCAL}) |->
      (o_cmd.len == '0) && (o_cmd.size <= 3'd2));

  a_local_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && (o_cmd.kind == KIND_LOCAL) |-> 32'(o_cmd.port) < NUM_PORTS);
`endif

endmodule
