// Types shared by the stages of the receive buffer.
package tdy_rxq_pkg;
  import tdy_pkg::*;

  localparam int unsigned RXQ_REGIONS = NUM_FC_TYPES;
  localparam int unsigned RXQ_CREDIT_W = 9;  // up to 256 data credits per TLP
  localparam int unsigned RXQ_LINES_W = 8;  // lines of one TLP, as in tdy_rx_desc_t
  localparam int unsigned RXQ_HEAD_DEPTH = 3;
  localparam int unsigned RXQ_HEAD_COUNT_W = $clog2(RXQ_HEAD_DEPTH + 1);

  // Descriptor of a committed TLP, kept with its stamp from commit to the head
  typedef struct packed {
    tdy_route_e              route;
    logic                    poisoned;
    logic [RXQ_LINES_W-1:0]  lines;
    logic [RXQ_CREDIT_W-1:0] credits;
  } tdy_rxq_entry_t;

  // First line of each region: P from line 0, then NP, then CPL
  function automatic int unsigned tdy_rxq_base(
      input int unsigned region, input int unsigned p_lines, input int unsigned np_lines);
    return (region == 0) ? 0 : (region == 1) ? p_lines : p_lines + np_lines;
  endfunction

  function automatic int unsigned tdy_rxq_size(input int unsigned region, input int unsigned lines,
                                               input int unsigned p_lines,
                                               input int unsigned np_lines);
    return (region == 0) ? p_lines : (region == 1) ? np_lines : lines - p_lines - np_lines;
  endfunction

endpackage
