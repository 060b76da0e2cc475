// Round-robin pick of one request bit, pointer advanced past each taken pick.
module tdy_axi_out_rr #(
    parameter int unsigned N = 32,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_take,   // the pick is used this cycle
    output logic             o_valid,
    output logic [IDX_W-1:0] o_index
);

  // A request at or above the pointer wins over the others, and the lowest
  // index wins within each group. Prefix ORs and OR trees keep the pick
  // logarithmic in N.
  function automatic logic [N-1:0] prefix_or(input logic [N-1:0] value);
    logic [N-1:0] result;
    result = value;
    for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // Bit b of every index, as a mask over the request vector
  function automatic logic [IDX_W-1:0][N-1:0] index_bits();
    logic [IDX_W-1:0][N-1:0] masks;
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned b = 0; b < IDX_W; b++) begin
        masks[b][i] = 1'(i >> b);
      end
    end
    return masks;
  endfunction

  localparam logic [IDX_W-1:0][N-1:0] INDEX_BITS = index_bits();

  logic [N-1:0] upper_mask_r;  // requests at or above the pointer
  logic [N-1:0] upper;
  logic [N-1:0] seen;  // at or above the winning request
  logic [N-1:0] grant;

  // PICK
  assign upper = i_req & upper_mask_r;
  assign seen  = (upper != '0) ? prefix_or(upper) : prefix_or(i_req);
  assign grant = seen & ~(seen << 1);

  always_comb begin
    for (int unsigned b = 0; b < IDX_W; b++) begin
      o_index[b] = |(grant & INDEX_BITS[b]);
    end
  end

  assign o_valid = (i_req != '0);

  // POINTER
  // The mask keeps the requests above the one taken. Past the last index it
  // is empty, which picks from index 0 as a full mask would.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_mask_r <= '1;
    end else if (i_take && o_valid) begin
      upper_mask_r <= seen << 1;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_pick_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_req[o_index]);
`endif

endmodule
