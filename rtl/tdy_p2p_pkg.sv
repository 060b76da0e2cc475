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

  // verilator lint_off UNUSEDSIGNAL
  // A read keeps only the fields its completion needs.
  function automatic tdy_p2p_read_t tdy_p2p_read(input tdy_tlp_hdr_t hdr);
    tdy_p2p_read_t read;
    tdy_req_dw1_t  dw1;
    dw1               = tdy_req_dw1_t'(hdr.dw1);
    read.requester_id = dw1.requester_id;
    read.tag          = dw1.tag;
    read.tag9         = hdr.dw0.tag9;
    read.tag8         = hdr.dw0.tag8;
    read.tc           = hdr.dw0.tc;
    read.ro           = hdr.dw0.ro;
    read.ns           = hdr.dw0.ns;
    read.length       = hdr.dw0.length;
    read.last_be      = dw1.last_be;
    read.first_be     = dw1.first_be;
    read.addr         = tdy_fmt_is_4dw(hdr.dw0.fmt) ? hdr.dw3[6:2] : hdr.dw2[6:2];
    return read;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The 3DW MemRd header a record stands for, other fields zero
  function automatic tdy_tlp_hdr_t tdy_p2p_read_hdr(input tdy_p2p_read_t read);
    tdy_tlp_hdr_t hdr;
    tdy_req_dw1_t dw1;
    hdr              = '0;
    hdr.dw0.fmt      = FMT_3DW;
    hdr.dw0.typ      = TYPE_MEM;
    hdr.dw0.tag9     = read.tag9;
    hdr.dw0.tag8     = read.tag8;
    hdr.dw0.tc       = read.tc;
    hdr.dw0.ro       = read.ro;
    hdr.dw0.ns       = read.ns;
    hdr.dw0.length   = read.length;
    dw1.requester_id = read.requester_id;
    dw1.tag          = read.tag;
    dw1.last_be      = read.last_be;
    dw1.first_be     = read.first_be;
    hdr.dw1          = dw1;
    hdr.dw2[6:2]     = read.addr;
    return hdr;
  endfunction

endpackage
