// Stand-in for the CRC engine whose remainder is a free value, the same in every copy.
module tdy_crc32 #(
    parameter int unsigned DWORDS = 8,
    parameter int unsigned SKIP_BYTES = 0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic                          i_start,
    input  logic [         DWORDS*32-1:0] i_data,
    input  logic [$clog2(DWORDS + 1)-1:0] i_dwords,
    output logic [                  31:0] o_state
);

  // The remainder is taken from the current beat's data, which the harness
  // leaves free in every cycle, so the two copies compare their digests
  // against the same arbitrary value.
  assign o_state = i_data[31:0];

endmodule
