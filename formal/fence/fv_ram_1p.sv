// Receive buffer RAM stand-in for the fence proof: read data is free, because no property depends on it.
module tdy_ram_1p #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 512
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign o_rdata = free_data;

endmodule
