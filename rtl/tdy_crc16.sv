// DLLP CRC-16 over the four content bytes, combinational.
module tdy_crc16 (
    input  logic [31:0] i_data,  // content bytes, first byte in [7:0]
    output logic [15:0] o_crc    // CRC bytes as sent, first byte in [7:0]
);

  localparam logic [15:0] POLY = 16'hD008;  // 100Bh, reflected

  typedef logic [15:0][31:0] data_matrix_t;  // one row per remainder bit

  function automatic logic [15:0] remainder(input logic [31:0] data);
    logic [15:0] value;
    value = 16'hFFFF;
    for (int unsigned i = 0; i < 32; i++) begin
      value = (value[0] ^ data[i]) ? ((value >> 1) ^ POLY) : (value >> 1);
    end
    return value;
  endfunction

  // The remainder is affine in the data, so each bit is a constant XOR the
  // parity of a fixed set of data bits. Building the sets at elaboration gives
  // synthesis balanced trees instead of a bit-serial chain.
  function automatic data_matrix_t data_matrix();
    data_matrix_t rows;
    logic [15:0] column;
    for (int i = 0; i < 32; i++) begin
      column = remainder(32'd1 << i) ^ remainder('0);
      for (int j = 0; j < 16; j++) begin
        rows[j][i] = column[j];
      end
    end
    return rows;
  endfunction

  localparam data_matrix_t DATA_ROWS = data_matrix();
  localparam logic [15:0] ZERO_REMAINDER = remainder('0);

  always_comb begin
    for (int j = 0; j < 16; j++) begin
      o_crc[j] = ~(ZERO_REMAINDER[j] ^ (^(i_data & DATA_ROWS[j])));
    end
  end

endmodule
