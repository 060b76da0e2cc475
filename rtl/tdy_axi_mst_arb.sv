// Address channel arbiter of tdy_axi_mst: round robin between the two ports of a pair, registered output.
module tdy_axi_mst_arb
  import tdy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // PORT SIDE
    input  logic         [1:0] i_valid,
    input  tdy_axi_req_t [1:0] i_req,
    output logic         [1:0] o_ready,
    input  logic               i_room,   // the output may take one more request

    // ADDRESS CHANNEL
    output logic [  MGR_ID_W-1:0] o_id,
    output logic [AXI_ADDR_W-1:0] o_addr,
    output logic [           7:0] o_len,
    output logic [           3:0] o_cache,
    output logic [AXI_USER_W-1:0] o_user,
    output logic                  o_valid,
    input  logic                  i_ready
);

  // The pointer names the port preferred next and passes to the other port
  // after every grant.
  logic prio_r;
  logic load;
  logic pick;

  assign load = (!o_valid || i_ready) && i_room && (i_valid != 2'b00);
  assign pick = i_valid[prio_r] ? prio_r : !prio_r;
  assign o_ready[0] = load && !pick;
  assign o_ready[1] = load && pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      prio_r  <= 1'b0;
    end else begin
      if (load) begin
        o_valid <= 1'b1;
        prio_r  <= !pick;
      end else if (i_ready) begin
        o_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      o_id    <= {pick, i_req[pick].slot};
      o_addr  <= i_req[pick].addr;
      o_len   <= i_req[pick].len;
      o_cache <= i_req[pick].cache;
      o_user  <= i_req[pick].user;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      {o_id, o_addr, o_len, o_cache, o_user}
  ));

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_ready[0] && o_ready[1]));

  a_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ready & ~i_valid) == 2'b00);
`endif

endmodule
