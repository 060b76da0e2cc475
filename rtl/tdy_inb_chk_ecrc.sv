// ECRC check of the receive check stage: digest of every received TLP against its own.
module tdy_inb_chk_ecrc
  import tdy_pkg::*;
#(
    parameter int unsigned BEAT_W    = MAC_W,
    parameter int unsigned DW_CNT_W  = 12,
    parameter int unsigned STP_LEN_W = 11
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_valid,    // beat of a TLP
    input logic                 i_sop,
    input logic [   BEAT_W-1:0] i_data,
    input logic [STP_LEN_W-1:0] i_stp_len,  // with sop
    input logic                 i_end,      // end beat one stage later

    output logic o_bad  // valid one stage after i_end
);

  localparam int unsigned BEAT_DWORDS = BEAT_W / 32;
  localparam int unsigned END_W = $clog2(BEAT_DWORDS);
  localparam int unsigned COV_W = DW_CNT_W + 1;  // signed DWs left to cover
  localparam int unsigned CRC_CNT_W = $clog2(BEAT_DWORDS + 1);

  logic signed [    COV_W-1:0] cov_r;
  logic signed [    COV_W-1:0] cov_now;
  logic        [CRC_CNT_W-1:0] crc_dwords;
  logic        [   BEAT_W-1:0] crc_data;
  logic        [         31:0] crc_state;
  logic        [         31:0] digest1_r;
  logic        [         31:0] digest2_r;
  logic        [         31:0] ecrc_wire;
  logic        [    END_W-1:0] digest_index;

  assign cov_now = i_sop ? $signed(COV_W'(i_stp_len)) - COV_W'(2) : cov_r;
  assign digest_index = cov_now[END_W-1:0];

  always_comb begin
    if (cov_now <= 0) begin
      crc_dwords = '0;
    end else if (cov_now >= COV_W'(BEAT_DWORDS)) begin
      crc_dwords = CRC_CNT_W'(BEAT_DWORDS);
    end else begin
      crc_dwords = CRC_CNT_W'(cov_now);
    end
  end

  // Type bit 0 and EP are variant bits and enter the ECRC as ones.
  always_comb begin
    crc_data = i_data;
    if (i_sop) begin
      crc_data[32] = 1'b1;
      crc_data[54] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cov_r <= '0;
    end else if (i_valid) begin
      cov_r <= cov_now - COV_W'(BEAT_DWORDS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && cov_now >= 0 && cov_now < COV_W'(BEAT_DWORDS)) begin
      digest1_r <= i_data[32*digest_index+:32];
    end
    if (i_end) begin
      digest2_r <= digest1_r;
    end
  end

  tdy_crc32 #(
      .DWORDS    (BEAT_DWORDS),
      .SKIP_BYTES(4)
  ) u_ecrc (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_start (i_sop),
      .i_data  (crc_data),
      .i_dwords(crc_dwords),
      .o_state (crc_state)
  );

  // The digest is sent like the LCRC, the complemented reflected remainder
  // with its low byte first.
  assign ecrc_wire = ~crc_state;
  assign o_bad = (ecrc_wire != digest2_r);

endmodule
