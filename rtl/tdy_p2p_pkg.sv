// Types of the peer-to-peer router.
package tdy_p2p_pkg;
  import tdy_pkg::*;

  // Fields of a peer read that its synthesized completion needs. After a
  // split has been delivered they stand for the bytes still owed.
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

  // Bytes of a read still owed after a split completion
  typedef struct packed {
    logic [LEN_W-1:0] length;
    logic [3:0]       last_be;
    logic [3:0]       first_be;
    logic [6:2]       addr;
  } tdy_p2p_owed_t;

  // verilator lint_off UNUSEDSIGNAL
  // The split's Byte Count less the bytes it carried, from the DW after its
  // last one. The next byte is DW aligned, so only the last DW has a byte
  // enable other than all ones.
  function automatic tdy_p2p_owed_t tdy_p2p_owed(input tdy_tlp_hdr_t cpl);
    tdy_p2p_owed_t            owed;
    tdy_cpl_dw2_t             dw2;
    logic          [BCNT_W:0] left;
    logic          [BCNT_W:0] dws;
    logic          [     3:0] tail_be;
    dw2  = cpl.dw2;
    left = tdy_cpl_remaining(cpl) - tdy_cpl_carried(cpl);
    dws  = (left + (BCNT_W + 1)'(3)) >> 2;
    case (left[1:0])
      2'd1:    tail_be = 4'b0001;
      2'd2:    tail_be = 4'b0011;
      2'd3:    tail_be = 4'b0111;
      default: tail_be = 4'b1111;
    endcase
    owed.length   = LEN_W'(dws);
    owed.first_be = (dws == (BCNT_W + 1)'(1)) ? tail_be : 4'b1111;
    owed.last_be  = (dws == (BCNT_W + 1)'(1)) ? 4'b0000 : tail_be;
    owed.addr     = dw2.lower_addr[6:2] + cpl.dw0.length[4:0];
    return owed;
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
