// Two-stage CRC-32 engine (LCRC and ECRC polynomial) over a beat of whole DWs.
module tdy_crc32 #(
    parameter int unsigned DWORDS = 8,
    parameter int unsigned SKIP_BYTES = 0  // leading bytes of a start beat left out
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic                          i_start,   // first beat of a packet
    input  logic [         DWORDS*32-1:0] i_data,    // first byte in [7:0]
    input  logic [$clog2(DWORDS + 1)-1:0] i_dwords,  // leading DWs covered, 0 to DWORDS
    output logic [                  31:0] o_state    // remainder after the beat two cycles back
);

  localparam int unsigned DATA_W = DWORDS * 32;
  localparam int unsigned COUNT_W = $clog2(DWORDS + 1);
  localparam logic [31:0] POLY = 32'hEDB8_8320;  // 04C11DB7h, reflected

  typedef logic [31:0][DATA_W-1:0] data_matrix_t;  // one row per remainder bit
  typedef logic [31:0][31:0] state_matrix_t;

  // FUNCTIONS
  function automatic logic [31:0] zero_advance(input logic [31:0] state, input int unsigned bits);
    logic [31:0] value;
    value = state;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if (i < bits) begin
        value = value[0] ? ((value >> 1) ^ POLY) : (value >> 1);
      end
    end
    return value;
  endfunction

  // Inverse of zero_advance: bit 31 after a step equals the bit shifted out.
  function automatic logic [31:0] zero_retreat(input logic [31:0] state, input int unsigned bits);
    logic [31:0] value;
    value = state;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if (i < bits) begin
        value = value[31] ? {value[30:0] ^ POLY[30:0], 1'b1} : {value[30:0], 1'b0};
      end
    end
    return value;
  endfunction

  // The CRC is linear, so every remainder bit is the parity of a fixed set of
  // input bits. The sets are built at elaboration so that synthesis gets
  // balanced XOR trees instead of a bit-serial chain.
  function automatic data_matrix_t data_matrix();
    data_matrix_t rows;
    logic [31:0] column;
    // Cleared row by row, because one fill of the whole matrix at 16 DWs is
    // past the replication limit of the lint.
    for (int j = 0; j < 32; j++) begin
      rows[j] = '0;
    end
    column = POLY;
    for (int i = DATA_W - 1; i >= 0; i--) begin
      for (int j = 0; j < 32; j++) begin
        rows[j][i] = column[j];
      end
      column = column[0] ? ((column >> 1) ^ POLY) : (column >> 1);
    end
    return rows;
  endfunction

  function automatic state_matrix_t shift_matrix(input int unsigned bits, input logic forward);
    state_matrix_t rows;
    logic [31:0] column;
    for (int i = 0; i < 32; i++) begin
      column = forward ? zero_advance(32'd1 << i, bits) : zero_retreat(32'd1 << i, bits);
      for (int j = 0; j < 32; j++) begin
        rows[j][i] = column[j];
      end
    end
    return rows;
  endfunction

  // Seed that reaches all ones after the skipped zero bytes
  localparam logic [31:0] INIT = zero_retreat(32'hFFFF_FFFF, SKIP_BYTES * 8);

  // STAGE 1: DATA TERM
  logic [ DATA_W-1:0] masked;
  logic               valid_r;
  logic               start_r;
  logic [COUNT_W-1:0] dwords_r;
  logic [       31:0] data_term;
  logic [       31:0] data_term_r;

  always_comb begin
    masked = i_data;
    for (int unsigned dw = 0; dw < DWORDS; dw++) begin
      if (dw >= i_dwords) begin
        masked[dw*32+:32] = '0;
      end
    end
    if (i_start) begin
      for (int b = 0; b < int'(DWORDS * 4); b++) begin
        if (b < int'(SKIP_BYTES)) begin
          masked[b*8+:8] = '0;
        end
      end
    end
  end

  localparam data_matrix_t DATA_ROWS = data_matrix();

  always_comb begin
    for (int j = 0; j < 32; j++) begin
      data_term[j] = ^(masked & DATA_ROWS[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= 1'b0;
      start_r  <= 1'b0;
      dwords_r <= '0;
    end else begin
      valid_r  <= i_valid;
      start_r  <= i_start;
      dwords_r <= i_dwords;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      data_term_r <= data_term;
    end
  end

  // STAGE 2: STATE
  // The data term covers the whole beat with trailing zero DWs, so it is
  // walked back over them instead of aligning the data.
  logic [31:0] base;
  logic [31:0] state_r;
  logic [31:0] state_term[DWORDS+1];
  logic [31:0] data_back [DWORDS+1];

  assign base = start_r ? INIT : state_r;

  for (genvar n = 0; n <= DWORDS; n++) begin : g_term
    localparam state_matrix_t ADVANCE = shift_matrix(n * 32, 1'b1);
    localparam state_matrix_t RETREAT = shift_matrix((DWORDS - n) * 32, 1'b0);

    always_comb begin
      for (int j = 0; j < 32; j++) begin
        state_term[n][j] = ^(base & ADVANCE[j]);
        data_back[n][j]  = ^(data_term_r & RETREAT[j]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= 32'hFFFF_FFFF;
    end else if (valid_r) begin
      state_r <= state_term[dwords_r] ^ data_back[dwords_r];
    end
  end

  assign o_state = state_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_dwords_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_dwords <= COUNT_W'(DWORDS));
`endif

endmodule
