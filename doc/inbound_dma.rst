Inbound writes and reads
========================

Behind the receive check stage, host writes and host reads of a port become
AXI transactions on the manager of its port pair. ``tdy_inb`` has one
instance per port. It takes ``o_host_wr``, ``o_host_rd`` and ``o_ur`` from
``tdy_ord_rx``, stages write bursts, issues reads into its read-return buffer
and builds the completions. ``tdy_axi_mst`` has one instance per manager
(manager 0 serves ports 0 and 1, manager 1 ports 2 and 3) and arbitrates the
two ports onto the AXI channels. ``tdy_inb`` is a thin top over the write path
(``tdy_inb_wr``, with ``tdy_inb_wr_ret`` for B responses, retirement and the
error log) and the read path (``tdy_inb_rd``, with the completion builder
``tdy_inb_cplgen``).

The receive ordering rules decide when a TLP reaches ``tdy_inb``
(Inbound receive path, Ordering and dispatch). ``tdy_inb`` never reorders the
posted writes of a port and never makes a posted write wait for a read.

Address and attributes
----------------------

``tdy_inb`` compares the TLP address with the four inbound windows again and
adds the translation of the lowest numbered hit, as the register map defines
for windows. The check stage has already chosen the route, so a miss here only
happens when software moved a window under traffic. Such a write is dropped
and such a read is answered with a UR completion, and both log ``UNC_UR``.
Software must not change an enabled inbound window while its port has traffic.

Translation offsets are 4 KB aligned, so a TLP that does not cross 4 KB on the
link does not cross it on AXI either.

========================  ================================================
AXI field                 Value
========================  ================================================
``awaddr``, ``araddr``    translated address with bits 5:0 cleared
``awsize``, ``arsize``    6 (64 bytes)
``awburst``, ``arburst``  INCR
``awlen``, ``arlen``      number of 64-byte lines of the burst, minus 1
``awid``                  {port within the pair, 7'd0}
``arid``                  {port within the pair, read slot}
``awuser``, ``aruser``    requester ID of the TLP
``awcache``, ``arcache``  0011b, or 0001b when the TLP has No Snoop set
``awprot``, ``arprot``    010b
========================  ================================================

The ``ar*`` fields that the interface table lists only for AW take the same
values as their AW counterparts.

Burst splitting
---------------

Let ``B = 64 << MAX_BURST`` (AXI_CTL, 64 to 512 bytes). A TLP covering the
bytes ``[A, A + L)`` after translation is cut at every address that is a
multiple of ``B``. Each piece becomes one burst over the 64-byte lines it
touches. Since ``B`` divides 4 KB, no burst crosses 4 KB.

For a 256-byte write at address 0x1_0050 with ``B`` = 512 this gives one
burst of 5 lines at 0x1_0040. With ``B`` = 256 it gives two bursts, 3 lines at
0x1_0040 and 2 lines at 0x1_0100.

MAX_BURST is sampled when a TLP starts to be split, so a write to AXI_CTL
never changes a TLP half way.

Host writes
-----------

Write strobes
~~~~~~~~~~~~~

WSTRB is set for exactly the bytes that the TLP writes. The first DW takes
First BE, the last DW takes Last BE (First BE alone for Length 1), the DWs in
between are written whole, and every byte outside ``[A, A + L)`` has its
strobe clear. Bytes sit in the lane of their address, so the payload is
rotated from its place in the receive line (after the token and header DWs)
to ``address mod 64``.

A write with Length 1 and First BE 0000b writes nothing. It issues no AXI
transaction and ``tdy_inb`` retires its slot as it arrives.

Staging buffer
~~~~~~~~~~~~~~

Each burst is assembled whole in the staging buffer (``STAGE_BYTES``, 1 KB,
16 lines of one ``tdy_ram_1r1w``, data and strobes) before it is offered for
AW. The buffer has two burst slots of 8 lines each, whatever ``B`` is, used
in turn. One slot fills from ``o_host_wr`` while the other drains onto W. A
burst is offered to ``tdy_axi_mst`` only once its last line is written, and
it keeps its slot until its last line has been read towards W. ``tdy_inb``
stops taking ``o_host_wr`` while the slot that the next line needs is in use.
This is the fix of design review R10.

Each output line is cut from two consecutive input lines. When the last
output line of a TLP starts inside its last input line, it is written one
cycle after that line, and ``o_host_wr_ready`` is low for that cycle.

A port offers at most one AW every two cycles and prefetches up to three W
beats, so a staged burst leaves on W without a gap once ``tdy_axi_mst``
starts it.

With ``B`` of 64 or 128 bytes each slot holds a short burst, and posted-write
throughput falls below the target. The posted-write throughput target
assumes MAX_BURST 2 or 3.

Write order and retirement
~~~~~~~~~~~~~~~~~~~~~~~~~~

Bursts are offered in arrival order, and every burst of a port uses the
port's one AWID, with or without RO (design review R6). Ordered write
observation by the interconnect is an integration requirement (Tody-RC
interface, AXI4 managers). The B responses of one AWID arrive in
issue order, so ``tdy_inb`` keeps a FIFO of issued bursts (64 entries) with
the scoreboard slot of each TLP and a flag on its last burst. AW is not
offered while the FIFO is full.

When the B of the last burst of a TLP arrives, ``tdy_inb`` pulses
``i_p_retire_valid`` with ``i_p_retire_slot`` = sequence mod 64, two cycles
after the B handshake on AXI (one register in ``tdy_axi_mst`` and one in
``tdy_inb``). B responses of one port come at most one per cycle.
The retirement port carries one slot per cycle, and slots that retire
without a B (a write of no bytes, writes discarded on link down) take the
cycles in which no B retires one. ``tdy_port`` builds ``tdy_ord_rx`` with
``HOST_RETIRE_EXT`` set, and ``MSI_ISSUE_EXT`` is set once ``tdy_msg``
exists.

Strict write-ordering mode
~~~~~~~~~~~~~~~~~~~~~~~~~~

With STRICT_ORDER set, the first burst of a TLP without RO is not offered
until every burst issued before it has its B. Later bursts of the same TLP do
not wait for each other. A TLP with RO does not wait, but it is still offered
in arrival order, so an RO write behind a waiting write waits with it.
STRICT_ORDER is sampled per TLP. The throughput targets are for strict mode
off.

MSI writes
~~~~~~~~~~

``tdy_msg`` hands each MSI and each root-port MSI to the write path of its
port as a one-line write on ``i_msi_wr`` (64-byte aligned address, data lane,
strobes and requester ID). Byte 0 of the data goes to byte lane ``lane`` and
WSTRB is ``strb`` as given. AWLEN is 0, AWCACHE 0011b and AWUSER the
requester ID. The write path holds one MSI at a time. It is taken between two
host bursts, ahead of the next staged host burst, because host writes without
RO may already wait on it. It uses the same AWID and the same strict-mode
rule. It takes an entry of the burst FIFO, marked as an MSI, and no
scoreboard slot. MSIs are taken and issued whatever the link state and
containment, because root-port MSIs report exactly those events.

``tdy_inb`` pulses ``o_msi_aw_done`` in the cycle after the AW handshake with
``tdy_axi_mst``, whose AW register then holds it ahead of every later AW of
the port. It pulses ``o_msi_b_done`` with ``o_msi_bresp`` when its B arrives,
with the same timing as a retirement (see Messages and power management). A
B error on an MSI is not logged by ``tdy_inb``, because ``tdy_msg`` receives
the response.

Host reads
----------

Read slots and the read-return buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read is split into bursts by the rule above. Every burst needs one of 128
read slots and as many lines of the read-return buffer (``RDBUF_BYTES``, 8 KB,
128 lines of one ``tdy_ram_1r1w``) as it has beats. Both are allocated as
rings in AR order, so the slot of the n-th burst of a port is n mod 128. A
burst whose slot or lines are still in use waits, and so do the bursts
behind it. AR goes out one per cycle at most, with ARID = {port within the
pair, slot}.

R beats are written into the reserved lines, beat k of a burst into its
first line plus k, so ``rready`` never needs to fall. Lines are freed when
the completion that uses their last byte has been handed to the transmit
queue. Freed lines and slots return to the rings in allocation order, one
burst per cycle, which is the same prefix rule as the posted scoreboard.

A read with Length 1 and First BE 0000b issues no AXI read. It is answered
with one CplD of one DW of zero data and Byte Count 1.

Completions
~~~~~~~~~~~

A read covering ``[A, A + L)`` on the link is answered with completions cut
at every address that is a multiple of the port's MPS. Every completion but
the last therefore ends on an MPS boundary, which is also an RCB boundary
(RCB is 64 bytes), and none is larger than MPS. A completion is sent once
every byte it carries is in the buffer.

For a 512-byte read at 0x1010 with MPS 256 the completions carry 240, 256 and
16 bytes, with Byte Count 512, 272 and 16 and Lower Address 10h, 00h and 00h.

=====================  ===================================================
Field                  Value
=====================  ===================================================
Type                   CplD, status SC
Completer ID           {ROOT_BUS, device = port number, function 0}
Requester ID, Tag      from the request, including Tag bits 9:8
TC                     0
Attr                   RO and NS copied from the request, IDO 0
Byte Count             bytes left in the request, this completion included,
                       as the base specification computes them from the
                       byte enables
Lower Address          address bits 6:0 of the first byte returned
=====================  ===================================================

The completions of one request go out in address order. The builder in this
release serves requests in the order they arrived, but the order between the
completions of different requests is free, and a reference model must accept
any interleaving. Completions enter ``i_txc`` of the port's ``tdy_ord_tx`` as
``tdy_tx_line_t`` lines, payload from byte 0. ``tdy_inb`` shares ``i_txc``
with the peer completions of ``tdy_p2p`` and merges the two at TLP
boundaries, round robin.

UR completions
~~~~~~~~~~~~~~

Each request on ``o_ur`` gets one completion without data:

=====================  ===================================================
Field                  Value
=====================  ===================================================
Type                   Cpl, or CplLk for MRdLk
Status                 UR
Completer ID           as above
Byte Count             memory read: the whole request, as for its first
                       completion. Any other request: 4
Lower Address          memory read: as for its first completion. Any other
                       request: 0
=====================  ===================================================

UR requests do not wait for the retirement pointer (Inbound receive path,
Rules), and ``tdy_inb`` keeps them in arrival order among themselves.

Errors
------

=============================  ============  ====================================
Case                           Bit           Outcome
=============================  ============  ====================================
B with SLVERR or DECERR        ``UNC_CA``    the write is lost, its slot retires
                                             with its last B, header logged
R with SLVERR or DECERR        ``UNC_CA``    the first completion that holds a
                                             byte of the failed burst becomes a
                                             Cpl with status CA and the Byte
                                             Count left; nothing after it is
                                             sent, later R data is discarded
No inbound window hits         ``UNC_UR``    write dropped, read answered with
                                             a UR completion
=============================  ============  ====================================

One error event is logged per TLP, with the TLP header. The events take a new
slot 6 of ``tdy_err``, because the check stage can log in slot 1 in the same
cycle. Completions sent before a failed burst carry good data and stand.
``tdy_inb`` keeps the header of every outstanding write TLP (64 x 128 bits, by
scoreboard slot, in a ``tdy_ram_1r1w``) for the log. A write whose window
misses is dropped whole before its first AW, so it is never partly written.
Poisoned, malformed and window-less TLPs never reach ``tdy_inb`` because the
check stage has dealt with them.

The write and read paths each give at most one event per cycle, and
``tdy_inb`` passes one per cycle to ``tdy_err``. When both log in the same
cycle the read event waits one cycle in a register. If that register is still
taken when both log again, the status bits of the read event leave with the
held event and its header is not logged. Only the first error of a port logs
its header, so this can lose a header only when two errors of one port come
within two cycles.

Link down and containment
-------------------------

When ``i_dl_up`` falls or the port is contained, ``tdy_inb``:

* issues no new AW or AR,
* lets every burst whose AW or AR was issued finish, so W data follows each
  issued AW and every R beat is taken,
* discards every burst without an AW, including a staged burst offered to
  ``tdy_axi_mst`` and not yet granted. A TLP with bursts already issued is
  cut after them and retires once every burst issued before the cut has its
  B, and a TLP with nothing issued retires at once,
* discards R data and every completion, UR completions included, not yet
  handed to ``i_txc``, and frees the lines and slots as their R beats
  arrive.

The write path stays in this discarding state until it is empty again, even
when the link comes back earlier, so a later TLP never reaches memory ahead
of an earlier one that was discarded. Memory therefore sees a prefix of the
posted stream, cut at a burst boundary. Interrupt writes on ``i_msi_wr`` are
not affected. ``o_idle`` is high while no AXI burst of the port is
outstanding and nothing is staged. Containment waits for it before its busy
bit clears.

Arbitration in tdy_axi_mst
--------------------------

Channels
~~~~~~~~

* AW: work-conserving round robin between the two ports' fully staged
  bursts. When only one port offers, it is granted every cycle it offers.
  After a grant the pointer passes to the other port.
* W: bursts follow in AW grant order, kept in an order FIFO of four bursts.
  AW is not granted while that FIFO is full. The beats of a burst go back to
  back, because the burst was staged whole.
* AR: work-conserving round robin between the two ports, one AR per cycle.
* B and R: routed to the port named by bit 7 of BID or RID. ``bready`` and
  ``rready`` are high except in reset.

A burst enters the W order FIFO at its AW handshake on AXI, so W data never
leads its AW. Every AXI output of ``tdy_axi_mst`` is registered, and B and R
reach the ports through one register. The order of the two ports'
transactions on one manager is free, as is the order between the managers.

Ports
~~~~~

====================================  =====  ============================================
Signal (``tdy_inb``)                  Dir    Meaning
====================================  =====  ============================================
``i_host_wr``, ``i_host_wr_seq``      in     from ``o_host_wr``, lines with valid and ready
``i_host_rd``, ``i_ur``               in     from ``o_host_rd`` and ``o_ur``
``o_p_retire_valid``,                 out    to ``i_p_retire_valid`` and
``o_p_retire_slot``                          ``i_p_retire_slot``
``i_msi_wr``                          in     MSI and root-port MSI writes from ``tdy_msg``
``o_msi_aw_done``, ``o_msi_b_done``,  out    AW handshake and B of an MSI write
``o_msi_bresp``
``o_txc``                             out    completions to ``i_txc`` of ``tdy_ord_tx``
``o_aw``, ``o_w``, ``i_b``            out,   write bursts towards ``tdy_axi_mst``
                                      in     (``tdy_axi_req_t``, ``tdy_axi_wbeat_t``,
                                             ``tdy_axi_bresp_t``)
``o_ar``, ``i_r``                     out,   read bursts (``tdy_axi_req_t``,
                                      in     ``tdy_axi_rbeat_t``)
``i_glb_ctl``, ``i_bridge``           in     windows, MAX_BURST, STRICT_ORDER, MPS
``i_dl_up``, ``i_contained``          in     link state and containment
``o_idle``                            out    no burst outstanding or staged
``o_err_evt``                         out    ``tdy_err_evt_t`` in slot 6 of ``tdy_err``
====================================  =====  ============================================

B and R carry no ready towards the port. Peer completions from ``tdy_p2p``
join ``i_txc`` when that unit is built.

Budgets
-------

The link TLP capacity of a port is 16 GT/s x 4 lanes x 128/130 / 8 =
7.877 GB/s, which is 24.6 bytes per 320 MHz cycle.

=============================================  ==========================================
Figure                                         Value
=============================================  ==========================================
Writes in flight, 256 B at 200-cycle latency   about 16 TLPs per port, inside the 64-entry
                                               scoreboard and B FIFO
W channel use, two ports at 90 %               8 of every 12.6 cycles
Reads in flight, MRRS 512 at 300 cycles        about 6.6 KB of the 8 KB buffer, 80 cycles
                                               of margin
ARs outstanding with 64-byte bursts            about 100 of 128 slots
=============================================  ==========================================

Assertions
----------

* W beats of a burst are contiguous, and AW is granted only for a fully
  staged burst.
* B responses of a port arrive in issue order, and a retirement names an
  occupied slot.
* R beats never write a line that is not reserved for their slot, and a slot
  is never allocated twice.
* No AW or AR is issued while the port is down or contained.
