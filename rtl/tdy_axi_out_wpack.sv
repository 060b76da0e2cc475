// Posted write packer: MemWr TLPs cut from W beats and realigned into queue lines.
module tdy_axi_out_wpack
  import tdy_pkg::*;
  import tdy_axi_out_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [7:0] i_root_bus,

    // MASKED BEATS
    input  logic                  i_beat_valid,
    output logic                  o_beat_ready,
    input  logic [    LINE_W-1:0] i_beat_data,
    input  logic [LINE_BYTES-1:0] i_beat_strb,   // masked to the bytes of the beat
    input  logic [AXI_ADDR_W-1:6] i_beat_addr,   // line of the beat
    input  logic [    PORT_W-1:0] i_beat_port,
    input  logic [  B_SLOT_W-1:0] i_beat_slot,
    input  logic [           2:0] i_beat_mps,
    input  logic                  i_beat_wide,   // 64-byte beats, a TLP may run on
    input  logic                  i_beat_last,

    // POSTED QUEUES
    output logic         [NUM_PORTS-1:0] o_txp_valid,
    output tdy_tx_line_t [NUM_PORTS-1:0] o_txp,
    input  logic         [NUM_PORTS-1:0] i_txp_ready,

    // BURSTS QUEUED
    output logic [NUM_PORTS-1:0]               o_done_valid,
    output logic [NUM_PORTS-1:0][B_SLOT_W-1:0] o_done_slot
);

  localparam int unsigned BANK_ADDR_W = $clog2(WPACK_BEATS / 2);

  // SCAN AND DESCRIPTORS
  logic           [            1:0] bank_write;
  logic           [BANK_ADDR_W-1:0] write_row;
  logic           [            1:0] buf_free;
  logic                             desc_valid;
  tdy_out_wdesc_t                   desc;
  logic                             desc_pop;

  tdy_axi_out_wpack_scan u_scan (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(i_beat_valid),
      .o_beat_ready(o_beat_ready),
      .i_beat_strb (i_beat_strb),
      .i_beat_addr (i_beat_addr),
      .i_beat_port (i_beat_port),
      .i_beat_slot (i_beat_slot),
      .i_beat_mps  (i_beat_mps),
      .i_beat_wide (i_beat_wide),
      .i_beat_last (i_beat_last),
      .o_bank_write(bank_write),
      .o_write_row (write_row),
      .i_free      (buf_free),
      .o_desc_valid(desc_valid),
      .o_desc      (desc),
      .i_desc_pop  (desc_pop)
  );

  // BEAT BUFFER
  // Even and odd beats sit in separate banks, so the two beats that feed
  // one line are read in the same cycle.
  logic                        bank_read;
  logic [1:0][BANK_ADDR_W-1:0] read_row;
  logic [1:0][     LINE_W-1:0] bank_data;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    tdy_axi_out_wpack_bank u_bank (
        .i_clk       (i_clk),
        .i_write     (bank_write[b]),
        .i_write_row (write_row),
        .i_write_data(i_beat_data),
        .i_read      (bank_read),
        .i_read_row  (read_row[b]),
        .o_read_data (bank_data[b])
    );
  end

  // LINES TO THE POSTED QUEUES
  tdy_axi_out_wpack_line #(
      .NUM_PORTS(NUM_PORTS)
  ) u_line (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_root_bus  (i_root_bus),
      .i_desc_valid(desc_valid),
      .i_desc      (desc),
      .o_desc_pop  (desc_pop),
      .o_bank_read (bank_read),
      .o_read_row  (read_row),
      .i_bank_data (bank_data),
      .o_free      (buf_free),
      .o_txp_valid (o_txp_valid),
      .o_txp       (o_txp),
      .i_txp_ready (i_txp_ready),
      .o_done_valid(o_done_valid),
      .o_done_slot (o_done_slot)
  );

endmodule
