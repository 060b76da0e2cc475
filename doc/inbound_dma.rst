Inbound writes and reads
========================

Behind the receive check stage, host writes and host reads of a port become
AXI transactions on the manager of its port pair. ``tdy_inb`` has one
instance per port. It takes ``o_host_wr``, ``o_host_rd`` and ``o_ur`` from
``tdy_ord_rx``, stages write bursts, issues reads into its read-return buffer
and builds the completions. ``tdy_axi_mst`` has one instance per manager
(manager 0 serves ports 0 and 1, manager 1 ports 2 and 3) and arbitrates the
two ports onto the AXI channels. ``tdy_inb`` is a thin top over the write path
and the read path:

* ``tdy_inb_wr`` takes the lines, rotates them into the staging buffer and
  offers AW. ``tdy_inb_wr_xlat`` looks up and translates the window of each
  TLP, ``tdy_inb_wr_w`` reads the staged lines onto W in AW order, and
  ``tdy_inb_wr_ret`` handles B responses, retirement and the error log.
* ``tdy_inb_rd`` splits the reads, issues AR and writes R into the
  read-return buffer, and its completion builder ``tdy_inb_cplgen`` builds
  every completion of the port. Its other stages are ``tdy_inb_rd_req``,
  ``tdy_inb_rd_split``, ``tdy_inb_rd_slot`` and ``tdy_inb_rd_rbeat``.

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

The read path is ``tdy_inb_rd``, one per port, instantiated by ``tdy_inb``.
``tdy_inb_rd`` takes the requests, issues the AXI reads and writes the R data
into the read-return buffer. ``tdy_inb_cplgen`` builds every completion of
the port, read completions and UR completions alike. Reads run pipelined:
while one completion is built, later requests are split and their AXI reads
are outstanding.

``tdy_inb_rd`` itself is only wiring and the AND of the idle flags. Its
logic sits in one child per stage, each a layout unit:

==============  ======================  ===================================================
Instance        Module                  Contains
==============  ======================  ===================================================
``u_req``       ``tdy_inb_rd_req``      link state register, the three intake stages, the
                                        queue of 8 and its lost-link count
``u_split``     ``tdy_inb_rd_split``    burst split, slot and line ring heads, AR register,
                                        requests towards the builder
``u_slot``      ``tdy_inb_rd_slot``     slot table, beat counts and the scan of done bursts
``u_rbeat``     ``tdy_inb_rd_rbeat``    R register and the read-return buffer
``u_cplgen``    ``tdy_inb_cplgen``      completion builder
==============  ======================  ===================================================

The slot table stays in flip-flops. At 128 x 20 bits it is below the
4,096-bit limit of the RAM wrappers, and every cycle it is read for the R
beat and for the scan while a new burst is written. The buffer line of an R
beat is looked up in ``u_slot`` from the beat register in ``u_rbeat`` and goes
back to the buffer write in the same cycle, so that path crosses two units.

Request intake
~~~~~~~~~~~~~~

A request from ``o_host_rd`` is one line. Three register stages follow it:
the header is captured, then the four window compares run together with the
byte range, then the translation is added. The request then waits in a queue
of 8. ``o_host_rd_ready`` is low while the queue and the three stages together
hold 8 requests.

The byte range ``[S, E)`` of a read is computed from its address, Length and
byte enables. ``S`` is the first enabled byte and ``E - S`` is the Byte Count
of the first completion, as the base specification computes it (a Length 1
read with First BE 1001b has Byte Count 4). A read with Length 1 and First BE
0000b has ``S`` at its DW address and ``E = S + 1``.

Read slots and the read-return buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The head request is split into bursts by the rule above, applied to
``[S, E)``, one burst per cycle. Every burst needs one of ``READ_SLOTS``
(128) read slots and as many lines of the read-return buffer
(``RDBUF_BYTES``, one ``tdy_ram_1r1w`` of 64-byte lines) as it has beats.
The buffer holds ``RDBUF_BYTES`` = 64 KB, 1,024 lines, by default.
Both are allocated as rings in AR order, so the slot of the n-th burst of a
port is n mod 128, and the lines of one request are consecutive in the ring.
A burst whose slot or lines are still in use waits, and so do the bursts
behind it. AR goes out from a register, one per cycle at most, with the slot
in ``o_ar.slot``; ``tdy_axi_mst`` adds the port-within-pair bit.

R beats are registered and written into the reserved lines, beat k of a
burst into its first line plus k, so R is never back-pressured. A burst is
done with its last beat, and it failed when any of its beats carried SLVERR
or DECERR. A scan passes the done bursts in slot order, one per cycle, and
moves a done-line pointer to the end of the last burst it passed. The slot is
free again once the scan has passed it. The first failed burst the scan
passes is held for the completion builder with its first line, and the scan
stops at a second failed burst until the first has been consumed.

Lines are freed in ring order by the completion builder, when the completion
that uses their last byte has been built, or when a discarded request no
longer waits for R data.

A read with Length 1 and First BE 0000b issues no AXI read. It is answered
with one CplD of one DW of zero data, Byte Count 1 and Lower Address
``{A[6:2], 00b}``.

Completions
~~~~~~~~~~~

A read covering ``[S, E)`` is answered with completions cut at every address
that is a multiple of the port's MPS. Every completion but the last therefore
ends on an MPS boundary, which is also an RCB boundary (RCB is 64 bytes), and
none is larger than MPS. A completion is built once the done-line pointer has
passed every line it carries. MPS is sampled when a request's first
completion is planned, and values above 512 bytes count as 512.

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
Length                 DWs from the DW of the first byte to the DW of the
                       last byte of the completion
Byte Count             bytes left in the request, this completion included
Lower Address          address bits 6:0 of the first byte returned
Payload                from the DW that holds the first byte
=====================  ===================================================

The builder plans each completion in two register stages (MPS cut and Byte
Count, then DW count and buffer lines) and then reads one buffer line per
cycle. The first completion of a request that does not start on a 64-byte
boundary is rotated by the DW offset, so output line k takes DWs from buffer
lines k and k + 1 and the first read gives no line. When the last output
line starts in the last buffer line, it is cut from that line in the same
cycle as the line before it. A completion therefore takes one cycle for each
buffer line it reads, or for each of its own lines when it has more of
those, and completions follow each other without a gap.

Completions leave through an output queue of 4 lines towards ``i_txc``, whose
lines are held stable until taken. The queue takes two lines in the cycle of
a cut line. A line is counted from its buffer read, one cycle before it
enters the queue, so the queue keeps one line per cycle.

The completions of one request go out in address order. The builder in this
release serves read requests in the order they arrived, but the order between
the completions of different requests is free, and a reference model must
accept any interleaving. Completions enter ``i_txc`` of the port's
``tdy_ord_tx`` as ``tdy_tx_line_t`` lines, payload from byte 0. ``tdy_inb``
shares ``i_txc`` with the peer completions of ``tdy_p2p`` and merges the two at
TLP boundaries, round robin.

A request queue of ``READ_SLOTS`` (128) entries lies between the splitter and
the builder, and 8 more requests wait in front of the splitter. A request
enters the queue with its last AR and leaves it when its last completion is
planned. An entry holds the request header for the completions and the error
log, 163 bits in all, so the queue is kept in a ``tdy_ram_1r1w`` through
``tdy_fifo_ram`` (see Memories and FIFOs).

Outstanding reads
~~~~~~~~~~~~~~~~~

A port can have 128 AXI reads outstanding at once, whatever the burst size
and however its requests split into bursts. R is never back-pressured, so
every structure between the splitter and the completion that a burst holds
from its AR until its data is consumed is sized for 128 bursts:

===============================  ===========================  ==========================================
Structure                        Size                         Holds
===============================  ===========================  ==========================================
Read slots, ARID bits 6:0        128                          one burst each, from AR to the scan
Slot table (flip-flops)          128 x 20 bits                first line, length, beat count, done, error
Read-return buffer               1,024 lines (64 KB)          128 bursts of 8 lines (512 bytes)
Request queue of the builder     128 x 163 bits (RAM)         one request per slot
Plan stages of the builder       2                            the completions being planned
AR path of ``tdy_axi_mst``       one register per channel     no count, R routed by RID bit 7
===============================  ===========================  ==========================================

The worst cases are these:

* Requests of one burst each (64 bytes, or up to 512 bytes aligned to the
  burst size with MAX_BURST 3). Each outstanding AR belongs to a request in
  the request queue or in the plan stages. A request with several
  completions stays in the queue until its last completion is planned, so
  128 outstanding requests can need all 128 entries. With 512-byte bursts
  they also take all 1,024 lines.
* Requests of several bursts (up to 64 bursts of 64 bytes for a 4 KB read).
  They take fewer queue entries than slots, and the slots and lines bound
  them as above.

The bound holds while the completions keep up with the returned data.
Requests whose data is back but whose completions wait for ``i_txc`` keep
their queue entry and their lines. The link is then the limit, not the AXI
latency. A buffer below ``READ_SLOTS`` x 512 bytes (the 4 KB of the layout
build) bounds the outstanding bursts by its lines instead.

UR completions
~~~~~~~~~~~~~~

Each request on ``o_ur`` gets exactly one completion without data, built from
its header as it arrives and kept in a queue of 4 in arrival order:

=====================  ===================================================
Field                  Value
=====================  ===================================================
Type                   Cpl, or CplLk for MRdLk
Status                 UR
Completer ID, Attr     as above
Byte Count             memory read: the whole request, as for its first
                       completion. Any other request: 4
Lower Address          memory read: as for its first completion. Any other
                       request: 0
=====================  ===================================================

UR requests do not wait for the retirement pointer (Inbound receive path,
Rules). Between two completions of the read path the builder takes a waiting
UR completion, alternating with the read completions when both wait, so a
read waiting for its data never holds a UR completion. The check stage has
already logged the error of every request on ``o_ur``, so nothing is logged
again. A read whose inbound window disappeared (see Address and attributes)
is answered in its turn among the reads with the same UR completion, and logs
``UNC_UR``.

Errors
------

=============================  ============  ====================================
Case                           Bit           Outcome
=============================  ============  ====================================
B with SLVERR or DECERR        ``UNC_CA``    the write is lost, its slot retires
                                             with its last B, header logged
R with SLVERR or DECERR        ``UNC_CA``    the first completion that holds a
                                             byte of the failed burst becomes a
                                             Cpl with status CA, the Byte
                                             Count left and its Lower Address;
                                             nothing after it is sent, later R
                                             data of the request is discarded
No inbound window hits         ``UNC_UR``    write dropped, read answered with
                                             a UR completion
=============================  ============  ====================================

One error event is logged per TLP, with the TLP header, as a one-cycle pulse
on ``o_err_evt``. The read path raises it in the cycle after the CA or UR
completion is built. The events take a new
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
  built, and frees the lines and slots as their R beats arrive.

The write path stays in this discarding state until it is empty again, even
when the link comes back earlier, so a later TLP never reaches memory ahead
of an earlier one that was discarded. Memory therefore sees a prefix of the
posted stream, cut at a burst boundary. Interrupt writes on ``i_msi_wr`` are
not affected. ``o_idle`` is high while no AXI burst of the port is
outstanding and nothing is staged. Containment waits for it before its busy
bit clears.

In the read path the rules take this form:

* An AR already offered stays offered until it is accepted, as AXI requires.
  No AR is offered while the port is down or contained.
* A completion whose first line has been built is finished, so no truncated
  TLP reaches ``i_txc``. The lines already in the output queue (at most 3)
  are still handed over. ``tdy_ord_tx`` flushes them while the link is down.
* Every request held when the port goes down or is contained is marked dead
  in that cycle. The queue in front of the splitter and the request queue of
  the builder each count their oldest entries that are dead, and the count is
  set to the queue's fill level in every cycle the port is down. The two plan
  stages of the builder carry a dead bit that is set the same way. A dead
  request issues no AR and starts no completion, and its lines are freed in
  ring order once its R data has arrived. The mark does not depend on how
  many times the link is lost before the data comes back, so no completion of
  a request received on an earlier link leaves on a later one.
* A request cut in the middle of its bursts keeps the lines of the bursts
  already issued, and they are freed when their R data has arrived.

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
  AW and AR are two instances of one arbiter, ``tdy_axi_mst_arb``, which
  also holds the channel's output register.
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

``tdy_inb_rd`` has the parameters ``PORT``, ``RDBUF_BYTES`` (a power of two
of lines, 64 KB by default) and ``READ_SLOTS`` (a power of two, at most 128,
also the depth of the request queue), and these ports:

====================================  =====  ============================================
Signal (``tdy_inb_rd``)               Dir    Meaning
====================================  =====  ============================================
``i_host_rd``, ``i_ur``               in     ``tdy_rx_line_t`` with valid and ready
``o_ar``                              out    ``tdy_axi_req_t`` with valid and ready
``i_r``                               in     ``tdy_axi_rbeat_t`` with valid, always taken
``o_txc``                             out    ``tdy_tx_line_t`` with valid and ready
``i_glb_ctl``, ``i_bridge``           in     windows, MAX_BURST, ROOT_BUS, MPS
``i_dl_up``, ``i_contained``          in     link state and containment
``o_idle``                            out    no AR outstanding, nothing queued or buffered
``o_err_evt``                         out    ``UNC_CA`` and ``UNC_UR`` with the header
====================================  =====  ============================================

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
Reads in flight, MRRS 512 at 300 cycles        about 6.6 KB of the 64 KB buffer
Read completion payload, one port, MRRS 512,   target 19.4 B/cycle (85 % of the link);
MPS 256, 300-cycle R latency, ``i_txc``        62.7 to 62.9 B/cycle measured by
always ready                                   ``make unit-inb_rd`` (seeds 1 to 4)
Completion builder, data in the buffer,        one cycle per completion line, or per
``i_txc`` always ready                         buffer line read when a completion has
                                               more of those (``make unit-inb_rd``)
Write path, 256-byte writes at any offset,     one input line per cycle, measured by
MAX_BURST 2 or 3, AXI always ready             ``make unit-inb``
ARs outstanding with 64-byte bursts            about 100 of 128 slots
ARs outstanding, 64-byte and 512-byte reads    target 128; 128 measured by
of one burst and 512-byte reads in 64-byte     ``make unit-inb_rd`` (seeds 1 to 4)
bursts, 3,000-cycle R latency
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
* In the read path: an R beat names an outstanding slot and stays inside its
  burst, the last beat ends it, no burst crosses 4 KB, the line and slot
  counts stay within the rings, the done-line pointer lies between the freed
  and the reserved lines, ``o_ar`` and ``o_txc`` hold until taken, no
  completion carries more than 512 bytes, and the builder starts at most one
  action per cycle.
