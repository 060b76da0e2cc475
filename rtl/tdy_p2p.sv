// Peer-to-peer router between the root ports.
// verilog_format: off
module tdy_p2p
  import tdy_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic            [           7:0] i_root_bus,        // Completer ID of synthesized completions
    input  tdy_bridge_cfg_t [NUM_PORTS-1:0]  i_bridge,          // secondary/subordinate bus per port
    input  logic            [NUM_PORTS-1:0]  i_port_up,         // DL_Active
    input  logic            [NUM_PORTS-1:0]  i_contained,
    input  logic            [NUM_PORTS-1:0]  i_cpl_ca,          // DPC_CTL CPL_CA per port
    // from each source port (receive side), one tdy_rx_line_t per cycle, desc.route = ROUTE_PEERn names the target
    input  logic            [NUM_PORTS-1:0]  i_peer_p_valid,    // o_peer_p of tdy_ord_rx
    input  tdy_rx_line_t    [NUM_PORTS-1:0]  i_peer_p,
    output logic            [NUM_PORTS-1:0]  o_peer_p_ready,
    input  logic            [NUM_PORTS-1:0]  i_peer_np_valid,   // o_peer_np of tdy_ord_rx
    input  tdy_rx_line_t    [NUM_PORTS-1:0]  i_peer_np,
    output logic            [NUM_PORTS-1:0]  o_peer_np_ready,
    input  logic            [NUM_PORTS-1:0]  i_peer_cpl_valid,  // completions whose requester is behind another port
    input  tdy_rx_line_t    [NUM_PORTS-1:0]  i_peer_cpl,
    output logic            [NUM_PORTS-1:0]  o_peer_cpl_ready,
    // to each target port's transmit queues, tdy_tx_line_t with peer = 1
    output logic            [NUM_PORTS-1:0]  o_txp_valid,
    output tdy_tx_line_t    [NUM_PORTS-1:0]  o_txp,
    input  logic            [NUM_PORTS-1:0]  i_txp_ready,
    output logic            [NUM_PORTS-1:0]  o_txn_valid,
    output tdy_tx_line_t    [NUM_PORTS-1:0]  o_txn,
    input  logic            [NUM_PORTS-1:0]  i_txn_ready,
    output logic            [NUM_PORTS-1:0]  o_txc_valid,       // peer completions and synthesized UR/CA completions
    output tdy_tx_line_t    [NUM_PORTS-1:0]  o_txc,
    input  logic            [NUM_PORTS-1:0]  i_txc_ready,
    // NP entries with peer = 1 that a target's tdy_ord_tx discarded on a flush, one per cycle, no ready
    input  logic            [NUM_PORTS-1:0]  i_np_drop_valid,
    input  tdy_tlp_hdr_t    [NUM_PORTS-1:0]  i_np_drop,
    output logic            [NUM_PORTS-1:0]  o_busy             // per target: synthesized completions still held, to tdy_dpc i_p2p_busy
);
// verilog_format: on

  // verilator lint_off UNUSEDSIGNAL
  // Placeholder body: the router is not built yet, so every input is ignored.
  logic unused;
  assign unused = ^{i_clk, i_rst_n, i_root_bus, i_bridge, i_port_up, i_contained, i_cpl_ca,
                    i_peer_p_valid, i_peer_p, i_peer_np_valid, i_peer_np, i_peer_cpl_valid,
                    i_peer_cpl, i_txp_ready, i_txn_ready, i_txc_ready, i_np_drop_valid, i_np_drop};
  // verilator lint_on UNUSEDSIGNAL

  // Nothing is taken and nothing is sent.
  assign o_peer_p_ready = '0;
  assign o_peer_np_ready = '0;
  assign o_peer_cpl_ready = '0;
  assign o_txp_valid = '0;
  assign o_txp = '0;
  assign o_txn_valid = '0;
  assign o_txn = '0;
  assign o_txc_valid = '0;
  assign o_txc = '0;
  assign o_busy = '0;

endmodule
