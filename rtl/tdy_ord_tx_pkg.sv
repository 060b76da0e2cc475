// Types shared by the transmit queues, arbiter and serialiser of tdy_ord_tx.
package tdy_ord_tx_pkg;
  import tdy_pkg::*;

  localparam int unsigned LINE_PTR_W = 8;  // queue line pointer with wrap bit, 128 lines at most
  localparam int unsigned TLP_DW_W = 11;  // header, payload and forwarded digest, 1029 DWs at most
  localparam int unsigned BEATS_W = 9;  // beats of one TLP, 129 at most
  localparam int unsigned TLP_LINES_W = 7;  // payload and digest lines of one TLP, 65 at most
  localparam int unsigned QUEUE_W = 2;

  // Queue numbers follow tdy_fc_type_e
  localparam logic [QUEUE_W-1:0] Q_P = 2'd0;
  localparam logic [QUEUE_W-1:0] Q_NP = 2'd1;
  localparam logic [QUEUE_W-1:0] Q_CPL = 2'd2;

  // One queued TLP, built when its first line arrives
  typedef struct packed {
    tdy_tlp_hdr_t           hdr;
    logic                   hdr_4dw;
    logic                   peer;          // forwarded, sent without a new digest
    logic [TLP_DW_W-1:0]    total_dw;      // header, payload and digest DWs, len_dw
    logic [BEATS_W-1:0]     beats;
    logic [TLP_LINES_W-1:0] lines;         // payload and digest lines in the data RAM
    logic [DATA_FC_W-1:0]   data_credits;
    logic [LINE_PTR_W-1:0]  start;         // first data line
    logic [LINE_PTR_W-1:0]  stop;          // first line after the TLP
    logic [31:0]            first_dw;      // payload or digest DW of a queue without data RAM
  } tdy_tx_entry_t;

  // TLP granted by the arbiter and waiting for the serialiser
  typedef struct packed {
    logic [QUEUE_W-1:0] source;
    tdy_tx_entry_t      entry;
  } tdy_tx_job_t;

endpackage
