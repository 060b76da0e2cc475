// RAM stand-in for the tag, MSI and fence proofs: read data is free, because no property depends on it.
module tdy_ram_1r1w #(
    parameter int unsigned WIDTH = 512,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign o_rdata = free_data;

endmodule
