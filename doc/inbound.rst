Inbound receive path
====================

Every root port has its own receive path behind the data link layer. TLPs
that ``tdy_dll`` accepted for sequence flow through three units:

* ``tdy_inb_chk`` decodes the header in the first beat, runs every check that
  needs only the header and the length, classifies the route and owns the
  containment fence.
* ``tdy_rxq`` stores the TLP in the port's receive buffer, in the region
  of its flow-control type, commits or rewinds it at the end beat, and returns
  credits when the TLP leaves.
* ``tdy_ord_rx`` takes the P, NP and CPL queue heads and dispatches them to
  their targets under the PCI Express ordering rules.

::

   tdy_dll --beats--> tdy_inb_chk --beats, desc, commit--> tdy_rxq
                          |  fence, errors                   |  P, NP, CPL heads
                          v                                  v
                       tdy_err, tdy_dpc                  tdy_ord_rx --> tdy_cpl,
                                                                        host, msg,
                                                                        peer, UR

The receive side has no backpressure. Every unit takes one beat per cycle for
as long as ``tdy_dll`` sends, and nothing on the write side ever waits.

Receive check stage
-------------------

Input and pipeline
~~~~~~~~~~~~~~~~~~

The stage receives ``tdy_rx_beat_t`` beats: STP token in DW0 of the first
beat, header from DW1, LCRC in the last DW, and the LCRC verdict ``ok`` on the
end beat. Valid may drop between beats of one TLP. When ``i_dl_up`` falls
before the end beat, every stage discards the partial TLP.

The stage is a four-cycle pipeline, and the beats travel through it unchanged:

======  ==============================================================
Cycle   Work
======  ==============================================================
0       the beat arrives; header DWs of a start beat and the received DW
        count of an end beat are registered
1       field decode, format, length, MPS, 4 KB, byte-enable, TC, AT and
        message checks, expected DW count, address
2       64-bit window compares, length compare
3       route priority, error priority, commit decision, fence
======  ==============================================================

The beats, the descriptor and the commit flag reach ``tdy_rxq`` four cycles
after the beat entered. A one-beat TLP has its end beat in its first beat, so
the header results and the end-beat result meet in cycle 3 in every case.

The stage is built for the beat width ``BEAT_W`` of its port, 256 or 512 bits
(``tdy_port_beat_w``). The header is always in the first beat, and at 512 bits
a TLP of up to 16 DWs, token to LCRC, is one beat, so its decision, trigger and
commit fall on that beat. A 512-bit instance reads all of ``tdy_rx_beat_t``, a
256-bit one reads the low half and ``end`` values below 8 and drives the upper
half of ``o_beat`` to zero. The pipeline is the same at both widths.

``tdy_inb_chk`` holds the pipeline registers, the window compares and the
route. Three submodules carry the rest:

=======================  =====  ====================================================
Module                   Cycle  Work
=======================  =====  ====================================================
``tdy_inb_chk_dec``      1      decode and every header check, combinational
``tdy_inb_chk_ecrc``     0, 1   ECRC over the beats and the received digest (full
                                build only)
``tdy_inb_chk_fence``    3      outcome by error and flow-control type, containment
                                trigger, fence, commit flag and error log
=======================  =====  ====================================================

The error class of a TLP (the first of the list under Errors and outcome) is
found in ``tdy_inb_chk`` and passed to ``tdy_inb_chk_fence`` as one bit of the
uncorrectable status.

Header checks
~~~~~~~~~~~~~

The received DW count of a TLP is ``BEAT_W / 32 x (beats - 1) + end + 1``. Its expected
count is ``2 + header DWs + payload DWs + TD``, with Length 0 meaning 1024 DWs.
A TLP is malformed when any of these holds:

* the received count differs from the expected count or from the STP length;
* the Fmt and Type pair is not one of MRd, MRdLk, MWr, IORd, IOWr, CfgRd0/1,
  CfgWr0/1, Msg, MsgD, Cpl, CplD, CplLk, CplDLk, FetchAdd, Swap or CAS (a TLP
  that starts with a prefix is malformed as well, and is not checked for
  ECRC, because a prefix has no TD bit);
* TC is not 0;
* a TLP with data has a payload above the port's MPS (``128 << mps`` bytes);
* a memory read (MRd or MRdLk) has a Length above the port's own
  Max_Read_Request_Size (``128 << mrrs`` bytes, from Device Control of the
  root port's header, values above 5 counting as 4 KB);
* a memory request crosses a 4 KB boundary;
* the byte enables break the rules for its Length: Last BE must be 0 for
  Length 1, both must be non-zero above Length 1, and both must be contiguous
  from the inner edge for Length 3 or more and for Length 2 that is not
  QW-aligned;
* an I/O or configuration request has Length other than 1;
* an INTx, PM, ERR, Unlock or PME_Turn_Off message carries data, a
  Set_Slot_Power_Limit message has no data or Length other than 1, or a
  message code uses a routing other than its own (local for INTx, PM_AS_Nak
  and Set_Slot_Power_Limit, to root for PM_PME and ERR, gather for PME_TO_Ack,
  broadcast for Unlock and PME_Turn_Off).

A read above MPS but within MRRS is legal and is completed in pieces of MPS.
A read's Length cannot exceed 4 KB (Length 0 is 1024 DWs), and a read that
crosses a 4 KB boundary is malformed like a write. The count check covers
both directions of a Length and payload mismatch, so a TLP with more or fewer
payload DWs than its Length is malformed. Every rule is decided before the
TLP is committed, so a malformed TLP never reaches a target or AXI.

A TLP with TD set carries a digest. With ``ECRC_EN`` the stage computes the
ECRC over the TLP with Type bit 0 and EP taken as 1, and compares it with the
digest, which is sent in the same form as the LCRC (the complemented
reflected remainder, low byte first). The ECRC engine (``tdy_crc32``) takes a
whole beat per cycle, 32 or 64 bytes, with the digest anywhere in the end beat
or in the beat before it. Without ``ECRC_EN`` the digest is only
counted.

Route class
~~~~~~~~~~~

A memory request is classified by its first-byte address, in this order:

#. MSI window (``msi_enable``, base and size of the global control): a MWr is
   ``ROUTE_MSI``, a read is UR.
#. The other ports' bridge memory and prefetchable windows, only with
   ``P2P_EN`` and Memory Space Enable of that bridge. ACS P2P Request
   Redirect of the receiving port sends the request on to the rules below,
   and ACS Egress Control with the target's egress bit set makes it an ACS
   violation. A target port whose link is down makes it UR. Otherwise it is
   ``ROUTE_PEER0`` to ``ROUTE_PEER3``.
#. The receiving port's own memory or prefetchable window: UR, because the
   request targets its own secondary side.
#. The four inbound windows: ``ROUTE_HOST_WRITE`` or ``ROUTE_HOST_READ``.
#. Otherwise UR.

The other classes do not depend on the address:

=================================================  ====================
TLP                                                Route
=================================================  ====================
Cpl, CplD, CplLk, CplDLk                           ``ROUTE_CPL``, or
                                                   ``ROUTE_PEER0`` to
                                                   ``ROUTE_PEER3`` by
                                                   requester bus
INTx, PM_PME, PME_TO_Ack, ERR_COR/NONFATAL/FATAL,  ``ROUTE_LOCAL_MSG``
Set_Slot_Power_Limit, Unlock, PM_AS_Nak,
PME_Turn_Off
Vendor-defined Type 0                              UR
Vendor-defined Type 1, any other message code      ``ROUTE_DROP``, silent
MRdLk, I/O, configuration, AtomicOp requests       UR
Memory request with AT other than 0                UR
Memory request with Bus Master Enable clear        UR
=================================================  ====================

A completion is routed by the bus of its Requester ID (DW2). With ``P2P_EN``,
a bus that lies in the secondary to subordinate range of another port gives
``ROUTE_PEERn`` for the lowest such port n, and ``tdy_port`` hands the
completion to ``tdy_p2p`` instead of ``tdy_cpl``. The root bus itself never
lies below a port, so a completion for the root port's own ID, or for any ID
on the root bus, stays ``ROUTE_CPL``. This also keeps a bridge that still
has bus numbers 0 from claiming completions at root bus 0. Every other
completion stays ``ROUTE_CPL``, and ``tdy_cpl`` treats one that matches no
request as an unexpected completion. ACS does not apply to completions.

With ACS Source Validation, a request whose requester bus lies outside the
port's secondary to subordinate range is an ACS violation. With ACS
Translation Blocking, AT other than 0 is an ACS violation instead of UR.

Errors and outcome
~~~~~~~~~~~~~~~~~~

Each TLP logs at most one error, the first in this order: ECRC, malformed,
ACS violation, UR, poisoned. Receiver overflow comes from ``tdy_rxq`` and is
only possible for a TLP that the stage would commit.

==================  ====================  =============================================
Error               Bit                   TLP
==================  ====================  =============================================
Malformed           ``UNC_MALFORMED``     dropped
ECRC                ``UNC_ECRC``          posted dropped, NP as UR, CPL poisoned
ACS violation       ``UNC_ACS``           posted dropped, NP as UR
Unsupported         ``UNC_UR``            posted dropped, NP as UR
Poisoned (EP)       ``UNC_POISONED``      posted dropped, NP as UR, CPL poisoned
Receiver overflow   ``UNC_RX_OVERFLOW``   dropped (reported by ``tdy_rxq``)
==================  ====================  =============================================

"NP as UR" means the request is stored with ``ROUTE_UR`` so that a UR
completion can be sent for it. "CPL poisoned" means the completion keeps its
route with ``desc.poisoned`` set. ``tdy_cpl`` ends its request with an error
without logging it again, and ``tdy_p2p`` sends a peer completion on with EP
set. Every event carries ``hdr_valid`` and the
header in ``o_err_evt``, one cycle after the end beat left cycle 3.

An ERR_COR, ERR_NONFATAL or ERR_FATAL message also raises ``o_err_msg_valid``
with its severity and the requester ID as source.

Nothing of the above happens unless ``ok`` is set on the end beat. A TLP that
``tdy_dll`` rejects logs nothing and is rewound. A TLP that arrives while the
fence is closed is discarded and logs nothing.

Containment fence
~~~~~~~~~~~~~~~~~

The stage keeps registered copies of ``dpc_trigger_en``, ``unc_mask`` and
``unc_severity``. A TLP triggers containment when it is accepted, the fence is
open, and either its error is unmasked at the trigger severity or it is an
ERR_FATAL or ERR_NONFATAL message at that severity. Trigger enable 1 takes
fatal errors only, 2 and 3 take non-fatal and fatal ones.

The fence closes in the cycle that the triggering TLP leaves cycle 3, so that
TLP is not committed, and the next TLP, which reaches cycle 3 one cycle later
at the earliest, sees the fence closed. ``o_dpc_trigger`` pulses once for
each trigger of the stage and for each overflow at the trigger severity, with
``o_dpc_reason`` (ERR_FATAL or ERR_NONFATAL for a message, otherwise 0). The
fence also closes on ``i_fence_close`` (errors found later by ``tdy_cpl``, or
``tdy_dpc`` at its trigger) in the same cycle, and on a receiver overflow at
the trigger severity reported by ``tdy_rxq``. Only ``i_fence_release`` from
``tdy_dpc`` opens it. Assertions at the end of ``tdy_inb_chk_fence`` check
that no TLP is committed in the cycle after the fence closed or a TLP
triggered, the second form written as one expression over registers for a
formal proof.

A receiver overflow is detected by ``tdy_rxq`` at the end beat. The buffer
refuses the commit of the TLP right behind it by itself, and the stage folds
the overflow into its fence and its commit decision in the next cycle, so no
TLP after the overflow commits.

Receive buffer
--------------

``tdy_rxq`` holds the RAM and connects its stages, each a module of its own:

======================  ==========================================================
Module                  Work
======================  ==========================================================
``tdy_rxq_wr``          room check at the start beat, line assembly, RAM writes,
                        commit or rewind, commit pointers, free counts, overflow
``tdy_rxq_desc``        one descriptor queue per region, from commit to read start
``tdy_rxq_rd``          region arbiter, read pointers, RAM reads, lines and
                        credits given back, link loss bookkeeping
``tdy_rxq_head``        header capture and the three head queues
``tdy_rxq_mark``        stamp rings and passed marks of the NP and CPL heads
                        (Head judgement)
``tdy_rxq_fc``          credit return to ``tdy_dll``
======================  ==========================================================

The write and read sides meet only through the descriptor queues and the
free counts. The read side reports a TLP that left, the lines of the TLP it
is reading and the end of that TLP from registers, so the free counts run one
cycle behind the reads. The room of the completion region is kept by
``tdy_rxq_room`` in ``tdy_port``, because it follows requests on the
transmit side.

Regions
~~~~~~~

The buffer is one ``tdy_ram_1r1w`` of ``LINES`` x 512 bits, with one line
written and one line read in every cycle. ``LINES`` is 512 (32 KB) on the
even ports and 256 (16 KB) on the odd ports. A TLP is kept as received, STP
token in DW0 of its first line and LCRC in its last DW. At ``BEAT_W`` = 512
every beat is one line. At 256 two beats make one line, and a TLP always
starts a new line. The lines of a TLP are the same at both widths. The region of each type is the
worst case of its advertised credits. A TLP with ``k`` data credits takes at
most ``ceil((7 + 4k) / 16)`` lines (token, four header DWs, digest, LCRC), so
a second line costs three data credits and every further line four. The
buffer fills each header credit to that bound and checks at elaboration that
the regions fit.

The odd ports (256 lines) and the even ports (512 lines) have these regions:

==========  ============  ==============  =====  ======================================
Region      Headers       Data            Lines  Bound
==========  ============  ==============  =====  ======================================
P, odd      22            336 (5.25 KB)   111    ``2 x 22 + (336 - 66) / 4``
P, even     42            672 (10.5 KB)   220    ``2 x 42 + (672 - 126) / 4``
NP, odd     12            12              12     one line per request (AtomicOp at
                                                 most 8 DWs of data)
NP, even    24            24              24     as above
CPL, odd    infinite      infinite        133    ``2 x CPL_BUF_LINES + NP_WRITE_SLOTS``
                                                 = 132, and the spare line
CPL, even   infinite      infinite        268    the same 132, and 136 spare lines
==========  ============  ==============  =====  ======================================

The completion region holds what the port can have outstanding. Reads
reserve completion-buffer lines (``CPL_BUF_LINES`` = 64, 4 KB) before they
are sent, every completion of a read covers at least one reserved 64-byte
block, and a completion of ``b`` blocks takes at most ``b + 1`` lines, so read
completions never need more than twice the completion buffer. A configuration
or I/O write holds one of at most ``NP_WRITE_SLOTS`` (4) non-posted write slots
of its port until it is answered (Outbound path, Non-posted writes), and its
completion takes one line. Outstanding reads of 4 KB completed in 64-byte
pieces (128 lines) plus four outstanding configuration writes therefore fit.
Peer reads that ``tdy_p2p`` forwards to the port bring their completions into
the same region, and they share its lines with the port's own reads under the
rule of Completion-region room below. Completions that the port did not ask
for (a device that sends them unprompted, or late) are not bounded, and
overflowing the region with them is a receiver overflow.

The same credits must be advertised by ``tdy_dll``. A region whose credits do
not fit stops elaboration with ``$fatal``. Infinite P or NP credits are
refused in the same way. The check counts lines, so it is the same at both
widths. ``tdy_rxq`` also derives the even-port credits of Posted credits
below from the link rate and the loop at elaboration, and stops if its
constants fall short of them or their regions do not fit 512 lines.

The descriptor queue of a region has one entry per header credit. The
completion queue has one entry per line of its region, up to the depth at
which its entries or its stamp ring would pass 4,096 bits (141 entries at
``STAMP_W`` = 16). A completion of a read covers at least one reserved block
of two lines, so the reads of the room pool bring at most half its lines in
completions, and each non-posted write slot adds one. Elaboration checks that
the queue holds that many (136 of 141 on the even ports). A completion that
finds the queue full is handled as one without room.

Posted credits
~~~~~~~~~~~~~~

The posted credits are sized for 256-byte MemWr at 90 % of the link. Such a
TLP is 280 bytes on the wire, and 90 % of 24.6 bytes per cycle is 22.2, so
one TLP arrives every 12.6 cycles and the partner spends 1.27 data credits
and 0.079 header credits per cycle. A credit comes back to the partner after
this loop:

==========================================================  ======
Step                                                        Cycles
==========================================================  ======
partner MAC to the root port (testbench MAC model)          40
``tdy_dll`` receive and LCRC                                5
check stage and commit                                      5
buffer residence: five lines read in 8 of every 12.6        20
cycles, head queue and ``tdy_ord_rx``
credit return to ``tdy_dll``                                2
UpdateFC behind the TLP being sent (512-byte CplD)          17
root port MAC to the partner, and the partner's update      44
**loop**                                                    **133**
UpdateFC period (UPDATEFC_TIMER reset value)                128
==========================================================  ======

A credit returned just after an UpdateFC waits a whole period, so the
advertised credit must cover 133 + 128 = 261 cycles of traffic: 1.27 x 261 =
332 data credits and 0.079 x 261 = 21 header credits. We advertise 336 and
22 on the odd ports. The immediate UpdateFC of a starved type only helps. The residence assumes
that the write path drains the P region at the arrival rate. With these
credits and the reset UpdateFC period, the top-level test ``dma_wr_tput``
(``make tb-test``) measures 99.9 to 100.2 % of link capacity on all four ports
with 256-byte MemWr, where 256 data credits gave about 80 %.

Non-posted credits cover MRRS 512 reads at 85 % of the link, 19.4 payload
bytes per cycle or one read every 26 cycles, about 10 reads over the same
loop. We advertise 12 on the odd ports.

The even ports are sized for a x8 link at ``BEAT_W`` = 512. 90 % of 15.754
GB/s is 44.3 bytes per cycle, so a 280-byte MemWr of 256 bytes (five lines)
arrives every 6.32 cycles, and the partner spends 2.53 data credits and 0.158
header credits per cycle. The loop is counted from ``tdy_dll`` as it
schedules UpdateFC:

==========================================================  ======
Step                                                        Cycles
==========================================================  ======
partner MAC to the root port                                40
``tdy_dll`` receive and LCRC, receive packer                6
check stage and commit                                      5
buffer residence: descriptor queue, the five lines of the   12
TLP ahead and its own five lines, one per cycle
credit return: read side, gather and output registers       3
UpdateFC due after the timer expires                        1
an ACK staged just before waits behind a 9-beat TLP         9
(512-byte CplD at 512 bits)
the UpdateFC is staged a cycle after the ACK leaves, and a  12
9-beat TLP that starts in that cycle goes first, then the
output register and the transmit unpacker
root port MAC to the partner, and the partner's update      44
**loop**                                                    **132**
UpdateFC period (the timer counts 0 to 128)                 129
==========================================================  ======

A credit returned just after a P UpdateFC was staged waits a whole period.
Only one DLLP is staged at a time, and ACK and NAK go first. An ACK owed
again needs the ACK timer to run out, so at most one ACK comes first. A NAK
is left out, because the link replays then anyway. The advertised credit
must cover 132 + 129 = 261 cycles of traffic: 2.53 x 261 = 661 data credits
and 0.158 x 261 = 41.3 header credits. We advertise 42 headers and 672 data
credits (42 TLPs of 256 bytes). MRRS 512 reads at 85 % of the x8 link are
one read every 13.2 cycles, about 20 over the same time, and we advertise 24
for the same margin as the odd ports. The regions then take 220 + 24 + 132
of the 512 lines.

Writes
~~~~~~

At the start beat the TLP reserves ``desc.lines`` lines (from the STP length)
in its region. It is written only if that many lines are free and its region's
descriptor queue has room. The write port is the write side's own. A line is
written in the cycle it is complete (every beat at 512 bits, the second beat
or the end beat at 256 bits), and a TLP never writes more lines than it
reserved. The read side starts a TLP at the earliest one cycle after its
commit, so a line is never read in the cycle it is written.

At the end beat the TLP is committed when the commit flag from the check
stage is set. A committed TLP moves the region's commit pointer and pushes
its descriptor. Otherwise the write pointer rewinds to the commit pointer.
Committed lines are never written again until they have been read.

A TLP that found no room is not written. When its end beat then has the
commit flag set, ``tdy_rxq`` reports ``UNC_RX_OVERFLOW`` with the header.
Otherwise nothing is logged.

Completion-region room
~~~~~~~~~~~~~~~~~~~~~~

Completions carry no flow control, so the room for every completion that can
arrive must be reserved before its request leaves. ``tdy_rxq_room``, one per
port in ``tdy_port``, keeps one pool of completion-region lines for the
port's own reads and for the peer reads the port carries. The pool is the
region less one line per non-posted write slot, 133 - 4 = 129 lines, and each
read reserves the worst case of its completions:

==============  ==========================================  =====================================
Request         Reserved when                               Lines
==============  ==========================================  =====================================
own read        ``tdy_tag`` takes it from ``tdy_axi_out``   2 x its completion-buffer lines
peer read       the transmit NP merge takes it from         2 x the 64-byte blocks it touches,
                ``tdy_p2p``                                 ``2 x (((A[5:2] + Length - 1) >> 4) + 1)``
NP write        always                                      1 per slot, outside the pool
==============  ==========================================  =====================================

A completer splits a read at 64-byte boundaries at the finest (RCB 64), and a
completion of ``b`` blocks takes at most ``b + 1`` lines, so the completions of
a read never take more than two lines per block. A 4 KB peer read needs 128
lines and fits an empty pool. Own reads reach at most 128 lines, so without
peer reads they never wait for room.

An own read is first offered to ``tdy_tag`` only while the pool has room for
it and for a peer read offered to the port in the same cycle, so a stream of
own reads cannot starve a waiting peer read. Once offered, the own read keeps
its room until ``tdy_tag`` takes it, because the ``tdy_tag`` handshake requires
valid and payload to be held (Outstanding requests and completions, Accepting
requests). A peer read goes to the port only while the pool has room for it,
for an own read already offered and not yet taken, and one of the 16 peer-read
slots is free. Until then it waits in the NP merge of ``tdy_p2p`` for its
target, the port's own NP requests pass it in the transmit NP merge, and
posted writes pass it on their own streams (Peer-to-peer routing, Room at the
target).

The room of an offered own read is kept in two registers of ``tdy_rxq_room``:

=================  ============================================================
Register           Content
=================  ============================================================
``own_offer_r``    an own request was offered at the last edge and not taken
``own_hold_r``     2 x its completion-buffer lines, counted against peer reads
=================  ============================================================

While ``own_offer_r`` is set, ``o_own_ok`` stays high whatever peer read is
offered. The sum of the reserved room and ``own_hold_r`` never exceeds the
pool (``a_pool_bound``). ``a_own_offer_held`` of ``tdy_rxq_room`` and
``a_own_np_held`` of ``tdy_port`` check that an offered own read stays
offered with the same payload.

Room comes back at these events:

=================================================  =========================================
Event                                              Given back
=================================================  =========================================
``tdy_axi_out`` frees completion-buffer lines      2 lines per freed line
``tdy_tag`` refuses an own read during a flush     its reservation, one cycle after the
                                                   answer
last line of the final completion of a peer read   the read's reservation, two cycles after
read from the buffer                               the lines are free
a peer read reported on ``o_peer_np_drop``         the read's reservation, two cycles later
link loss                                          every peer read, one slot per cycle once a
                                                   completion of the old link still being read
                                                   has left
completion timeout                                 a peer read live at two successive ends
                                                   of the timeout period, one slot per cycle
=================================================  =========================================

A completion is final when its status is not SC, when it has no data, or
when its Byte Count is at most the bytes it carries (``Length x 4 - Lower
Address[1:0]``). Completions of one read reach the region in address order
and leave it in order, so the final one leaves last. It is matched with its
slot by requester ID and 10-bit tag, and so is a report. Containment disables
the link, so its reads come back with the link loss.

The timeout period is the port's completion timeout (``CTO``, 50 ms when 0).
It advances only while no peer completion is held in the buffer, because a
completion that waits for its requester's transmit side still needs the room
of its read. A read that its device never answers therefore gives its room
back within two periods counted while no peer completion waits. With
``CTO`` DISABLE set, peer reads do not time out, as own reads do not, and
their room comes back at the next link loss.

A completion whose read has given its room back (after a timeout or a link
loss), and a completion that matches no request, is unexpected for the
region. It is stored when the region has room, and otherwise it is a receiver
overflow as before. A device that answers later than two timeout periods can
therefore overflow the region. Two live peer reads with the same requester ID
and tag (a requester that reused a tag after its own timeout) give back the
lower slot first.

The ``rx`` unit test ``tb_room`` (``make unit-rx``) drives ``tdy_rxq_room``
with own requests that ``tdy_tag`` takes, allocates or refuses, with peer
reads of 1 byte to 4 KB at any offset, and with their completions split at
64 and 128 bytes, errors and reports. Its model holds each read's worst case,
counted from its own walk over the 64-byte blocks, until its final completion
is handed over, and checks at every take that the held reads fit 129 lines. It
checks that own reads alone never wait, that an own read offered to a full
``tdy_tag`` stays offered until taken, that a peer read which fits the pool
alone but not beside such an own read waits for it (100 lines held, 18
offered, 24 asked), that a 4 KB read fits again after each phase (nothing
leaks), that unanswered reads come back after two timeout periods but not
while a peer completion is held, that a link loss gives every read back only
after the old completion has been read, and that a late completion gives
nothing back twice.

Reads and heads
~~~~~~~~~~~~~~~

The read side can read a line in every cycle, because the write side has its
own RAM port. A round-robin arbiter picks between
the three regions that have a committed TLP and room in their head queue (three
lines each). Read data is captured in the cycle after the read, the header
is copied from the first line into the descriptor, and the line goes into the
head queue. ``o_p``, ``o_np`` and ``o_cpl`` carry ``tdy_rx_line_t`` with the
descriptor on every line. NP and CPL heads also carry their stamp, the number
of posted TLPs committed before them (modulo 65,536, ``STAMP_W`` = 16 in
``tdy_port``). A NP or CPL head can wait while posted TLPs pass it, for
instance a peer read whose target has no NP credits, and its stamp is compared
with the retirement pointer by the sign of the difference, so the stamp must
not fall more than 32,767 posted TLPs behind. Eight bits were not enough for a
peer read held behind a stopped target while posted writes flowed.

Credit return
~~~~~~~~~~~~~

A TLP leaves the buffer when its last line is read, and only then are its
lines free again. It returns one header credit and ``ceil(Length / 4)`` data credits for a TLP with data. A TLP that
``tdy_dll`` accepted but the port dropped (errors, fence, silently dropped
messages) returns its credits at its end beat. An overflowed TLP returns
nothing. Types with infinite credits return nothing, and a type with infinite
data credits returns data credits of zero. The descriptor queue of such a type
does not store the data credits of its TLPs.

The read side registers a TLP that left, so its credits reach
``tdy_rxq_fc`` one cycle after its last line was read, and its lines reach
the free count in the same cycle. A drop and a leave can happen in one cycle,
so returns collect in per-type counters and ``o_fc_return`` hands out one
header credit per cycle together with all collected data credits of its
type. Nothing is returned while ``i_dl_up`` is
low, and the counters are cleared then.

Link loss
~~~~~~~~~

While ``i_dl_up`` is low, ``tdy_rxq`` erases every committed TLP that has not
started to be read. Its descriptor queues are flushed, the free count of each
region goes back to the region size less the lines of the TLP being read, the
commit pointer goes back to the end of that TLP, and the posted count used
for the stamps goes back to the number of posted TLPs handed to the heads, so
the stamps stay equal to the counts of ``tdy_ord_rx``. No new TLP starts to be
read while the link is down. A TLP being read when the link went down is read
out to its end and returns no credit, even if the link is back by then.

The new link therefore starts with empty regions (apart from at most one TLP
per region still being read out), and none of the old TLPs returns a credit to
it. A retrain can be as short as the link layer allows. Only a TLP still being
read can meet the new link's traffic, and it frees its lines within a few
cycles unless its target is stalled.

Ordering and dispatch
---------------------

Targets
~~~~~~~

=========================  ============================  ==================
Head and route             Output                        Target
=========================  ============================  ==================
P, host write              ``o_host_wr``                 ``tdy_inb``
P, MSI or local message    ``o_msg``                     ``tdy_msg``
P, peer                    ``o_peer_p``                  ``tdy_p2p``
NP, host read              ``o_host_rd``                 ``tdy_inb``
NP, peer                   ``o_peer_np``                 ``tdy_p2p``
NP, UR                     ``o_ur``                      ``tdy_inb``
CPL                        ``o_cpl``                     ``tdy_cpl``
=========================  ============================  ==================

Every output is registered, and a TLP that has started on an output finishes
there, except a peer TLP cut at a link loss (Link down). Posted outputs carry ``o_*_seq``, the posted sequence number of the
TLP. ``tdy_port`` builds ``tdy_ord_rx`` with ``HOST_RETIRE_EXT`` and
``MSI_ISSUE_EXT`` set, so host writes retire at their last B and held MSIs
end when ``tdy_msg`` reports them issued. The peer outputs go to
``tdy_p2p``, and without ``P2P_EN`` ``tdy_rc`` ties their ready high (no TLP
gets a peer route then). ``o_cpl`` carries every completion, and a split in
``tdy_port`` sends those with a peer route to ``tdy_p2p`` and the rest to
``tdy_cpl``.

Units
~~~~~

``tdy_ord_rx`` is wiring around five units:

=========================  ==================================================
Module                     Work
=========================  ==================================================
``tdy_ord_rx_sb``          posted scoreboard, retirement pointer, held MSIs,
                           IDO matches of the NP and CPL heads
``tdy_ord_rx_p``           P head: route, ordering gate, output register,
                           scoreboard events
``tdy_ord_rx_np``          NP head: route, ordering gate, output register
``tdy_ord_rx_cpl``         CPL head: ordering gate, output register
``tdy_ord_rx_judge``       judgement of a NP or CPL head against the
                           pointers, one instance in each of the two heads
=========================  ==================================================

Each head takes one line per cycle while its gate is open and its output
register is free or emptied in the same cycle, also across TLP boundaries and
between targets. The ``rx`` unit test ``tb_ord_rx`` offers each queue, and all
three at once, a stream of 400 TLPs of one to five lines with changing targets,
and checks that every line is taken in the cycle after the one before.

Posted scoreboard
~~~~~~~~~~~~~~~~~

Every posted TLP takes the next sequence number when it starts to leave the P
head, and sequence ``s`` owns scoreboard slot ``s mod 64``. The scoreboard
holds from the retirement pointer to the issue pointer, at most 64 TLPs, and
the P head waits while it is full. A slot is done:

* for a host write, when ``tdy_inb`` reports its B on ``i_p_retire`` (with
  ``HOST_RETIRE_EXT``), otherwise when it leaves;
* for a peer write, when ``tdy_p2p`` takes its last line from ``o_peer_p``;
* for every other posted TLP (MSI, message, dropped), when it leaves.

The retirement pointer advances by one slot per cycle while the slot at the
pointer is done. ``o_retire_seq`` gives the pointer to ``tdy_msg``.

Rules
~~~~~

* A posted TLP leaves the P head in arrival order and never waits for NP or
  CPL.
* A posted write without RO waits while an MSI is held (dispatched to
  ``tdy_msg`` and not yet reported on ``i_msi_issued``). ``tdy_msg`` reports
  an MSI when its AW has gone out on the port's AWID, or its B in strict
  write-ordering mode. Reads and completions do not wait for held MSIs.
* A peer posted write without RO waits at the P head until the retirement
  pointer reaches its own sequence, so every earlier host write of the port
  has its B. A peer may read the written data through another port and
  manager, so issue order alone would not be enough.
* An MSI is dispatched in order, and ``tdy_msg`` delivers it once
  ``o_retire_seq`` has passed its sequence. INTx messages are handled the same
  way by ``tdy_msg``.
* An NP request goes when the retirement pointer has reached its stamp. With
  IDO it goes once the issue pointer has reached its stamp and no slot before
  the stamp still holds a host write with its requester ID. The ID match is
  registered, so an IDO request or completion waits one cycle at the head
  unless the retirement pointer has already reached its stamp. NP requests
  with UR do not wait.
* A completion goes when the retirement pointer has reached its stamp. With
  RO it does not wait. With IDO it goes once the issue pointer has reached its
  stamp and no slot before the stamp still holds a host write whose requester
  ID equals the completion's Completer ID.
* NP and CPL heads never wait for each other.

Head judgement
~~~~~~~~~~~~~~

Stamps and sequence numbers are ``STAMP_W`` bits wide (16 in ``tdy_port``)
and are compared modulo that width, so a comparison is right only while the
two values are less than half the range apart. A TLP can wait in ``tdy_rxq``
behind a held head while any number of posted TLPs pass, so its stamp alone
cannot judge it when it reaches the head.

``tdy_rxq`` therefore keeps the stamp of every NP and CPL TLP in a ring per
region, from its commit until its first line leaves the head queue, and
counts for each ring the TLPs from its head that the retirement pointer has
passed, and likewise for the issue pointer. Stamps in a ring never decrease,
so the passed TLPs are always a prefix of the ring. Each cycle one
comparator per ring and pointer tests the first stamp after the prefix and
extends the prefix by one. The pointers move by at most one posted TLP a
cycle, so the prefix keeps up, and the stamp it tests has not been passed and
is never more than the posted TLPs in flight ahead of the pointer. The count
drops by one when a first line leaves. The head goes to ``tdy_ord_rx`` with
two marks, set while the count is not zero:

.. list-table::
   :header-rows: 1

   * - Port of ``tdy_rxq``
     - Meaning for the NP or CPL head
   * - ``o_np_retired``, ``o_cpl_retired``
     - every earlier posted TLP has retired
   * - ``o_np_issued``, ``o_cpl_issued``
     - every earlier posted TLP has been issued

``tdy_ord_rx`` judges a head as passed when its mark is set or when the stamp
comparison says so, which covers the cycle in which the pointer reaches a
head the ring has not yet counted. While a head waits at its first line,
``tdy_ord_rx`` also latches both results until it leaves. A stamp that has
aged past half the range always comes with the retired mark set, because
the ring counts a TLP within one cycle per TLP ahead of it once the pointer
passes it. The IDO match is used only while the retired result is clear,
when the stamp is at most 64 ahead of the retirement pointer.

The rings hold 15 NP and ``CPL_DEPTH`` + 3 CPL stamps beside the descriptor
queues, with pointers for commit, read start and head. At link loss the
commit pointer goes back to the read start, as the descriptor queues are
erased, and the counts are clipped to the TLPs left. The proofs below hold
both marks clear, so they cover the stamp path only, and the marks are
checked in simulation by the assertions at the end of ``tdy_rxq`` against
posted counts that never wrap.

The rules are proved with SymbiYosys (``make formal``, ``formal/ord_rx``) at
four scoreboard slots and 4-bit stamps, with every head offered with the
stamp of the posted TLPs received before it. The proofs cover four points:
a NP request or completion without RO or IDO leaves only after every earlier
posted TLP has retired, and as soon as they have once its output is free;
the retirement pointer passes an MSI only after the B of every host write
before it; and two copies that see the same posted stream but any NP and CPL
heads keep the same posted side. The same points are concurrent assertions
at the end of ``tdy_ord_rx``.

Link down
~~~~~~~~~

While ``i_dl_up`` is low, ``tdy_ord_rx`` discards every head that has not
started on an output, without waiting for ordering, and a posted TLP still
takes and retires its scoreboard slot. ``tdy_inb_chk`` and ``tdy_rxq`` drop a
partial TLP. Committed TLPs that have not reached a head are erased by
``tdy_rxq`` (Receive buffer, Link loss), and the lines already in the head
queues are discarded here.

Nothing queued before a link loss or a containment leaves the port after it.
Containment disables the link, so both cases end with ``i_dl_up`` low. The
host, message and own completion outputs always drain, because their units
take every line within a bounded time. A peer output is different, as the
target port may take nothing for as long as its stall timer allows (or
forever with the timer off). We therefore cut peer TLPs at the loss instead of
finishing them:

* In the first cycle with ``i_dl_up`` low, a peer line in the P, NP or CPL
  output register is withdrawn, and the peer valid outputs stay low while the
  link is down.
* A peer write or peer completion that has started at the head loses its
  remaining lines, which the head takes and discards at one line per cycle.
* The scoreboard slot of a cut peer write retires in the cycle of the cut,
  not at its last line.

The head thus never waits on ``tdy_p2p`` while the link is down, also behind
a peer write whose target takes nothing. ``tdy_p2p`` drops or aborts what it
already holds of the cut TLP (Peer-to-peer routing, Source lost or
contained). A TLP that started on a host or message output before the loss
still finishes there.

The lines of the old link at a head are the three of the head queue and at
most nine more of the TLP that ``tdy_rxq`` was reading, so the head discards
them within 12 cycles of the loss when the host and message outputs take
their lines. Note that a line still at a head when ``i_dl_up`` returns is
dispatched as a TLP of the new link. This can only happen when the link is
down for fewer cycles than that, or when ``tdy_inb`` or ``tdy_msg`` holds a
TLP of the old link for longer than the link is down.

The ``rx`` unit tests ``peer_cut_40_0`` and ``peer_cut_300_1`` hold peer
writes of 4, 64 and 124 bytes at the P head with six host writes behind them,
take the link down for 40 or 300 cycles, and check that nothing of the old
link appears afterwards and that four new host writes pass within 200 cycles
while the peer target still takes nothing.

Latency
-------

From the end beat at the input of ``tdy_inb_chk`` to the first line at an
output of ``tdy_ord_rx`` takes eight cycles when the read side is free and the
ordering rules let the TLP go: four in the check stage, one to commit and
push the descriptor, one RAM read, one head queue, one output register. Later
lines follow one per read cycle.

Ports
-----

Group-internal ports between the three units:

============================  ===================  ==========================================
Signal                        Type                 Meaning
============================  ===================  ==========================================
``beat_valid``, ``beat``      ``tdy_rx_beat_t``    delayed receive beats
``desc``                      ``tdy_rx_desc_t``    descriptor on every beat, route and
                                                   poisoned final on the end beat
``commit``                    1                    with the end beat, store the TLP
``ovf_trigger_en``            1                    an overflow now triggers containment
``ovf_fence``                 1                    overflow at trigger severity, pulse
``p``, ``np``, ``cpl``        ``tdy_rx_line_t``    heads with valid and ready
``np_stamp``, ``cpl_stamp``   ``STAMP_W``          posted TLPs committed before the head
============================  ===================  ==========================================

Ports of ``tdy_ord_rx`` towards later units (each line stream has its own
valid and ready):

===========================================  =====  ==========================================
Signal                                       Dir    Meaning
===========================================  =====  ==========================================
``o_host_wr``, ``o_host_wr_seq``             out    host posted writes and their sequence
``o_msg``, ``o_msg_seq``                     out    MSIs and local messages
``o_peer_p``, ``o_peer_p_seq``               out    peer posted writes
``o_host_rd``, ``o_peer_np``, ``o_ur``       out    NP requests
``i_p_retire_valid``, ``i_p_retire_slot``    in     B of a host write, by scoreboard slot
``i_msi_issued``                             in     one held MSI issued
``o_retire_seq``                             out    retirement pointer
===========================================  =====  ==========================================

Open points
-----------

* The CPL bound relies on the outbound side holding at most four non-posted
  writes per port. Peer reads reserve the worst case of 64-byte splits, so a
  port that carries many small peer reads runs out of its 16 slots, and a
  512-byte read holds 16 to 18 lines even when its device answers in two
  completions. No peer read rate is specified or measured.
* A peer read that waits for room holds the NP merge of its target in
  ``tdy_p2p``, so the peer reads of other sources to that target wait too,
  and its own source's later reads to every target wait in its converter.
* A peer write without RO waits until every earlier posted TLP of the port
  has retired, peer writes included, so back-to-back peer writes leave a gap
  of about two cycles between them at the P head.
* The stamp rings of ``tdy_rxq`` repeat the stamps that the descriptor
  queues also carry. Reading the stamp from the ring at the read start would
  remove the copy in the descriptor and head queues.
* A 4 KB buffer (64 lines) cannot hold the credits above, so a build with
  4 KB buffers needs smaller advertised credits and completion buffer, or the
  elaboration check stops it.
