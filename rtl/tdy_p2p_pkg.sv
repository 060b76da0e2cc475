// Types of the peer-to-peer router.
package tdy_p2p_pkg;
  import tdy_pkg::*;

  // Fields of a peer read that its synthesized completion needs
  typedef struct packed {
    logic [15:0]      requester_id;
    logic [7:0]       tag;
    logic             tag9;
    logic             tag8;
    logic [2:0]       tc;
    logic             ro;
    logic             ns;
    logic [LEN_W-1:0] length;
    logic [3:0]       last_be;
    logic [3:0]       first_be;
    logic [6:2]       addr;          // address bits of the Lower Address
  } tdy_p2p_read_t;

endpackage
