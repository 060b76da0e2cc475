// CRC engines against a bit-serial reference in the non-reflected form.
module tb_crc #(
    parameter int unsigned DWORDS = 8
);

  localparam int unsigned PACKETS = 400;
  localparam int unsigned COUNT_W = $clog2(DWORDS + 1);
  localparam int unsigned MAX_DWORDS = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   passed = 0;
  int   failed = 0;

  always #1 clk = ~clk;

  // REFERENCE
  // Shift-left register on the plain polynomial, fed bit 0 of each byte
  // first; the sent value is the complement of the bit-reversed register.
  function automatic logic [31:0] ref_crc32_reg(input logic [7:0] bytes[$]);
    logic [31:0] value;
    logic        feedback;
    value = 32'hFFFF_FFFF;
    foreach (bytes[k]) begin
      for (int i = 0; i < 8; i++) begin
        feedback = value[31] ^ bytes[k][i];
        value = {value[30:0], 1'b0};
        if (feedback) value = value ^ 32'h04C1_1DB7;
      end
    end
    return value;
  endfunction

  function automatic logic [31:0] reverse32(input logic [31:0] value);
    logic [31:0] result;
    for (int i = 0; i < 32; i++) result[i] = value[31-i];
    return result;
  endfunction

  function automatic logic [15:0] ref_crc16(input logic [31:0] content);
    logic [15:0] value;
    logic        feedback;
    logic [15:0] reversed;
    value = 16'hFFFF;
    for (int i = 0; i < 32; i++) begin
      feedback = value[15] ^ content[i];
      value = {value[14:0], 1'b0};
      if (feedback) value = value ^ 16'h100B;
    end
    for (int i = 0; i < 16; i++) reversed[i] = value[15-i];
    return ~reversed;
  endfunction

  task automatic check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  // DUT
  logic                 valid;
  logic                 start;
  logic [DWORDS*32-1:0] data;
  logic [  COUNT_W-1:0] dwords;
  logic [         31:0] state;
  logic [         31:0] dllp_content;
  logic [         15:0] dllp_crc;

  tdy_crc32 #(
      .DWORDS    (DWORDS),
      .SKIP_BYTES(2)
  ) u_crc32 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (valid),
      .i_start (start),
      .i_data  (data),
      .i_dwords(dwords),
      .o_state (state)
  );

  tdy_crc16 u_crc16 (
      .i_data(dllp_content),
      .o_crc (dllp_crc)
  );

  // Feed packet DWs, the first holding the token; covered counts the DWs
  // under the CRC, the rest of a beat carries noise.
  task automatic feed(input logic [31:0] dws[$], input int covered, input bit empty_tail);
    int beats;
    int left;
    beats = (dws.size() + DWORDS - 1) / DWORDS;
    for (int b = 0; b < beats; b++) begin
      while ($urandom_range(
          3
      ) == 0) begin
        valid <= 1'b0;
        data  <= {DWORDS{$urandom()}};
        @(posedge clk);
      end
      valid <= 1'b1;
      start <= (b == 0);
      for (int d = 0; d < int'(DWORDS); d++) begin
        data[d*32+:32] <= (b * DWORDS + d < dws.size()) ? dws[b*DWORDS+d] : $urandom();
      end
      left = covered - b * int'(DWORDS);
      dwords <= COUNT_W'((left > int'(DWORDS)) ? DWORDS : ((left < 0) ? 0 : left));
      @(posedge clk);
    end
    if (empty_tail) begin
      valid  <= 1'b1;
      start  <= 1'b0;
      data   <= {DWORDS{$urandom()}};
      dwords <= '0;
      @(posedge clk);
    end
    valid <= 1'b0;
    start <= 1'b0;
    @(posedge clk);
    @(posedge clk);
  endtask

  initial begin
    logic [7:0] bytes[$];
    logic [31:0] dws[$];
    logic [31:0] reg_value;
    logic [31:0] lcrc;
    int length;

    valid  = 1'b0;
    start  = 1'b0;
    data   = '0;
    dwords = '0;
    void'($urandom(32'd1234));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Known answers of both references
    bytes = {"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    check(~reverse32(ref_crc32_reg(bytes)) == 32'hCBF4_3926, "CRC-32 reference check value");
    check(ref_crc16(32'h2301_0000) == 16'h85E2, "CRC-16 reference on Ack 123h");

    // DLLP CRC
    dllp_content = 32'h2301_0000;
    #0.5;
    check(dllp_crc == 16'h85E2, "DLLP CRC of Ack 123h");
    for (int i = 0; i < 2000; i++) begin
      dllp_content = $urandom();
      #0.5;
      check(dllp_crc == ref_crc16(dllp_content), $sformatf("DLLP CRC of %h", dllp_content));
    end

    // LCRC over random TLPs
    for (int p = 0; p < PACKETS; p++) begin
      length = (p < int'(2 * DWORDS)) ? 3 + p : $urandom_range(3, MAX_DWORDS);
      dws.delete();
      bytes.delete();
      dws.push_back({8'($urandom_range(255)), 4'h0, 4'($urandom()), 16'($urandom())});
      bytes.push_back(dws[0][23:16]);
      bytes.push_back(dws[0][31:24]);
      for (int d = 0; d < length; d++) begin
        dws.push_back($urandom());
        for (int k = 0; k < 4; k++) bytes.push_back(dws[d+1][k*8+:8]);
      end
      reg_value = ref_crc32_reg(bytes);
      lcrc = ~reverse32(reg_value);

      // transmit use: DWs up to the last TLP DW, LCRC taken from the state
      feed(dws, dws.size(), ($urandom_range(3) == 0));
      check(~state == lcrc, $sformatf("LCRC of packet %0d (%0d DWs) %h %h", p, length, ~state, lcrc
            ));

      // receive use: the LCRC DW is covered too and leaves a fixed remainder
      dws.push_back(lcrc);
      for (int k = 0; k < 4; k++) bytes.push_back(lcrc[k*8+:8]);
      feed(dws, dws.size(), 1'b0);
      check(state == reverse32(ref_crc32_reg(bytes)), $sformatf("remainder of packet %0d", p));
      check(state == 32'hDEBB_20E3, $sformatf("good remainder constant, packet %0d", p));

      // nullified: inverted LCRC
      dws[dws.size()-1] = ~lcrc;
      for (int k = 0; k < 4; k++) bytes[bytes.size()-4+k] = ~lcrc[k*8+:8];
      feed(dws, dws.size(), 1'b0);
      check(state == reverse32(ref_crc32_reg(bytes)), $sformatf(
            "nullified remainder of packet %0d", p));
      check(state == 32'h0, $sformatf("nullified remainder constant, packet %0d", p));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_crc failed");
    $finish;
  end

  // CYCLE WATCHDOG
  tb_watchdog u_watchdog (.clk(clk));

endmodule
