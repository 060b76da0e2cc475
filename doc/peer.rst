Peer-to-peer routing
====================

``tdy_p2p`` moves TLPs from one root port to another, as a switch would
between its downstream ports. It exists only with ``P2P_EN`` and has one
instance for the block. Each port is a source of peer posted writes and peer
reads (from its ``tdy_ord_rx``) and of completions whose requester sits behind
another port, and each port is a target whose three transmit queues take the
peer lines. ``tdy_p2p`` also answers the peer reads that can no longer reach
their target.

The check stage makes every routing decision that depends on the request
address and the ACS controls (Inbound receive path, Route class), and routes
completions by Requester ID. ``tdy_p2p`` keeps the PCI Express ordering rules
between one source and one target, and watches the link state of the target.

Structure
---------

The unit is split into four modules:

- ``tdy_p2p`` holds the input skid buffers (``tdy_p2p_skid``), the
  posted-write counts and the assertions, and connects the parts below,
- ``tdy_p2p_conv``, one per source and stream (P, NP, CPL), turns
  receive-buffer lines into transmit-queue lines and holds reads and
  completions behind earlier posted writes,
- ``tdy_p2p_merge``, one per target and queue, serves the sources round robin
  at TLP boundaries and discards lines for a target that is down,
- ``tdy_p2p_ans``, one per target, builds the completions for refused and
  reported reads.

``tdy_p2p_pkg`` holds the record of a held read and its cut from a header.

Every input stream passes a skid buffer of one line, so the ready outputs
are registered and the ready chain of the merges and converters ends there. A
line passes the buffer in the same cycle while the buffer is empty, and is
kept there when the converter does not take it. The inputs come from the
output registers of ``tdy_ord_rx``, so a second line of buffer would cover no
latency. A line then passes the converter register and the merge register,
which is the output register of the unit: a line taken on an input in cycle n
is offered on the output from cycle n + 2. Each source stream takes, and each
target queue receives, one line per cycle.

Line formats
------------

An input line is a receive-buffer line (``tdy_rx_line_t``): STP token in DW0
of the first line, header from DW1, payload after the header, the digest DW
after the payload when TD is set, and the LCRC last. ``desc`` is valid on
every line, and ``desc.route`` = ``ROUTE_PEERn`` names the target port n.

A forwarded TLP leaves as transmit-queue lines (``tdy_tx_line_t``) with
``peer`` set. ``hdr`` carries the received header on every line of the TLP.
The payload starts at byte 0 of the first line, and when TD is set the
received digest DW follows the last payload DW unchanged, so the digest is
forwarded end to end as a switch does. DWs after the last payload or digest DW are zero. A TLP
without payload or digest is one line of zeros.

Output line k takes the top 12 (3 DW header) or 11 (4 DW header) DWs of input
line k and the bottom DWs of input line k + 1, so the converter selects
between two fixed arrangements and needs no shifter. The first input line of a
TLP longer than one line gives no output. When the last input line holds the
start of the last two output lines, the converter sends the last one in the
following cycle and takes no input in that cycle.

A completion that the check stage marked poisoned (``desc.poisoned``) leaves
with EP set. EP is an ECRC variant bit, so a forwarded digest stays valid. The
header otherwise keeps every field, the requester's ID and tag included.

Normal operation
----------------

Requests
~~~~~~~~

A posted write with route ``ROUTE_PEERn`` arrives on ``o_peer_p`` of the
receiving port and goes to ``i_txp`` of port n. A memory read with that route
arrives on ``o_peer_np`` and goes to ``i_txn`` of port n. A peer read is
always one line. I/O, configuration, locked and AtomicOp requests never reach
``tdy_p2p``, because the check stage answers them with UR.

The receive ordering rules still apply at the source. In particular a peer
posted write without RO leaves ``tdy_ord_rx`` only when every earlier host
write of its port has its B (design review S1), and its scoreboard slot
retires when ``tdy_p2p`` takes its last line, or when the write is cut at a
link loss of its port.

Completions
~~~~~~~~~~~

The check stage routes a completion by its Requester ID. When the requester
bus lies in the secondary to subordinate range of another port, it gives the
completion ``ROUTE_PEERn``, and a split in ``tdy_port`` in front of
``tdy_cpl`` hands it to ``o_peer_cpl``. ``tdy_cpl`` itself sees only
completions whose Requester ID is the root port's own. A completion that
matches neither is an unexpected completion, as before
(``UNC_UNEXPECTED_CPL``, advisory, dropped). ``tdy_p2p`` sends the completion
on to ``i_txc`` of port n.

Merging into the target queues
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Within ``tdy_p2p`` the sources of one target queue are served round robin at
TLP boundaries. The completion merge of a port also serves the four answer
units, whose completions are one line each. In front of the target's queues,
``tdy_port`` merges ``tdy_p2p`` with the other writers:

==========  ==================================================================
Queue       Writers, merged round robin at TLP boundaries
==========  ==================================================================
``i_txp``   ``tdy_axi_out``, ``tdy_msg``, ``tdy_p2p``
``i_txn``   ``tdy_tag``, ``tdy_p2p``
``i_txc``   ``tdy_inb``, ``tdy_p2p``
==========  ==================================================================

Ordering
--------

Between one source port and one target port ``tdy_p2p`` keeps the rules that
a switch keeps:

* Peer posted writes reach the target P queue in the order the source sent
  them.
* A peer read is not handed to the target NP queue until every peer posted
  write that the same source handed to ``tdy_p2p`` before it has been taken
  by its target P queue, or discarded because that target is down. This holds
  for the writes to every target, not only to the read's own. A peer
  completion without RO waits in the same way. ``tdy_ord_tx`` then keeps P
  ahead of NP and CPL on the link.
* A peer posted write may pass a peer read or completion that waits.

Reads and completions of one source and one target stay in order, and so do
the streams of one source, because each passes one converter.

We count, per source and target, the peer posted writes from the first line
taken to the last line handed on or discarded. When the first line of a read
or of a completion without RO enters its converter, the converter copies the
four counts of its source, and from then on counts each of them down as the
writes leave. Writes of one source leave one target in order, so the oldest
leave first, and the first line waits until every copy is zero. The copy may
include writes that arrived after the read while it sat in its input buffer,
which only lengthens the wait. The rule needs no search and no stamp compare.
The order between different source ports, and between peer traffic and the
other writers of a queue, is free.

A target P queue that stops draining holds the source's peer posted writes,
and through them the P head of the source port, and the reads and
completions of the source that wait behind those writes. The target's
transmit stall timer bounds this wait (Transmit queues and arbitration, Stall
timer). The wait ends at once when the source port is lost or contained
(Source lost or contained).

Room at the target
------------------

The completions of a peer read land in the completion region of the target's
receive buffer and leave it only as fast as the requester's port sends them.
A peer read is therefore handed to its target only while the target's
completion region has room for every completion it can bring, two lines per
64-byte block of the read. ``tdy_rxq_room`` in the target's ``tdy_port`` keeps
that room in one pool with the port's own reads (Inbound receive path,
Completion-region room). ``tdy_port`` gates the NP line of ``tdy_p2p`` with the
room and a free slot, so the read waits in the NP merge register with its
valid held, and the merge in ``tdy_port`` serves ``tdy_tag`` meanwhile. Posted
writes and completions of the same source pass the waiting read on their own
merges. A target that goes down while a read waits discards it there and the
answer unit answers it, as for any read refused by a dead target.

The read's room comes back when its final completion leaves the target's
buffer, when ``tdy_ord_tx`` reports it on ``i_np_drop``, at a link loss of the
target or after two completion-timeout periods of the target.

Source lost or contained
------------------------

A source is lost while ``i_port_up`` is clear or ``i_contained`` is set. Its
TLPs come from a link that is gone, so nothing of them may reach a target
afterwards, and the source must not wait on a target that takes nothing.
``tdy_ord_rx`` of the source cuts the peer TLP it is sending when its link
goes down (Inbound receive path, Link down), so the rest of that TLP never
arrives. While the source is lost:

* its three converters are flushed and take every line from their skid
  buffers, so the source is never held,
* a merge holding a first line of the source that the target has not taken
  drops it without an answer, also for a read,
* a merge inside a TLP of the source that has already started at the target
  ends it with a cut line, a last line with ``cut`` set. The target queue then
  discards the TLP with the lines it holds (Transmit queues and arbitration,
  Queues), so no truncated TLP is ever sent on the target's link,
* a merge whose register holds the last line of such a TLP still hands it
  over, as the TLP is then complete,
* no merge starts a TLP of the source.

The cut line waits in the merge register for the target like any line. It
holds only the target's own queue, and a source that is back in service
waits on it only with a new TLP for the same target. Dropped reads get no
synthesized completion, because their requester is behind the lost link.
A completion that the source's device sent before the loss may be dropped or
cut too. It then answers nothing, and the source's link layer reports its
read when the link is lost, unless the device had acknowledged the read
(Target down or contained).

The posted-write counts of a lost source are reloaded every cycle from the
merges, one for each merge that still holds a TLP of the source other than a
cut line, so they are right when the source returns.

Access control
--------------

======================  ===================================================
ACS_CTL field           Effect
======================  ===================================================
SOURCE_VALIDATION       check stage, requester bus outside the receiving
                        port's range is an ACS violation
TRANSLATION_BLOCKING    check stage, AT other than 0 is an ACS violation
REQ_REDIRECT            check stage, peer requests go to the inbound
                        windows instead
EGRESS_CONTROL          check stage, with ACS_EGRESS bit n a request for
                        port n is an ACS violation
CPL_REDIRECT            stored, no effect
UPSTREAM_FORWARDING     stored, no effect
DIRECT_TRANSLATED       stored, no effect
======================  ===================================================

We settled the last three as having no effect. Redirected requests are
answered by the host, so their completions never travel peer to peer, and
translated requests are refused before routing. Egress control applies to
requests only, and completions routed by ID are never blocked. An ACS
violation logs ``UNC_ACS`` in the receiving port, drops a posted write and
answers a read with UR (Inbound receive path, Errors and outcome).

Target down or contained
------------------------

A target is live while ``i_port_up`` is set and ``i_contained`` is clear.
The valid outputs towards a port are gated with its live state, so no line is
ever handed to a port that is down or contained. While a target is not live,
its merges take lines as usual and discard them instead of offering them:

* Peer posted writes and peer completions are discarded without an error. A
  TLP that was cut by the target going down loses the rest of its lines, even
  if the target is live again before they arrive, so a target queue never
  sees a TLP without its first line.
* A peer read is refused and gets a synthesized completion.

A valid output can therefore fall in the middle of a TLP. The merges in
``tdy_port`` in front of the target queues must release a TLP of ``tdy_p2p``
when the port is flushed, as ``tdy_ord_tx`` drops the partial TLP itself.

Every peer read that the target accepted and that has not reached the
device gets exactly one synthesized completion, wherever the flush finds it.
``tdy_ord_tx`` of the target reports the header of each such read on
``i_np_drop``, one per cycle:

* reads still queued, on a link-down, containment or transmit stall flush,
* reads granted and not yet taken by ``tdy_dll`` (in the serialiser or the
  ECRC stage), on a link-down or containment flush,
* reads that ``tdy_dll`` has taken, that the link partner has not
  acknowledged and whose completion has not gone on to the requester (in the
  link layer's pipeline, its output FIFO or its replay buffer, also during a
  replay), when the link leaves DL_Active.

A containment flush disables the link, so the reads held by ``tdy_dll`` are
reported when the link goes down, unless the partner acknowledges them first.
A read that the partner has acknowledged has reached the device, which owns
its answer. If the device dies before it answers, the requester's own
completion timeout covers the read, as behind any switch. No read is
reported after its Ack, and none is reported twice (Transmit queues and
arbitration, Discarded peer reads).

A device may send its completion before its Ack, as Ack coalescing makes
common. A read is also answered, and then not reported, once the completion
that ends it has been taken whole by the requester's port, that is when its
last line leaves the completion merge towards that port without ``cut``. A
completion ends its read when it reports an error, carries no data or holds
every byte still owed (``tdy_cpl_ends`` in ``tdy_pkg``, which the room of
the target uses too). ``tdy_p2p`` passes every completion taken whole on
``o_cpl_taken`` to the link layer of the target, with its header, and
several requester ports can take one of the same target in one cycle. An
earlier split taken whole answers nothing, but the link layer then keeps
its read as the bytes still owed (Link layer, Peer reads). A completion that
is erased in the receive buffer, cut or withdrawn by the receive ordering,
flushed in its converter, dropped or cut in a merge, or discarded because
the requester's port is down counts for nothing. Its read is reported with
the bytes still owed, so the requester gets the device's data up to that
point and one synthesized completion that ends the read.

After the loss a merge can still hold the last line of a completion of the
target and hand it to a slow requester port much later. ``o_cpl_held`` is
set per source while any merge holds a completion of it other than a cut
line, and the link layer walks its lost reads only once it has seen that
flag low (Link layer, Peer reads). A lost source loads no line into a merge,
so the flag stays low from then on. A read that the device acknowledged is
no longer held by the link layer, so a completion of it cut at the loss
leaves its requester to its own completion timeout.

Each refused or reported read gets exactly one completion, built by the
answer unit of its target and sent to ``o_txc`` of the port whose secondary
to subordinate range holds its requester bus:

=====================  ===================================================
Field                  Value
=====================  ===================================================
Type                   Cpl, 3 DW header, no data
Status                 CA when the target is contained and its CPL_CA is
                       set, otherwise UR, sampled when the completion is
                       built
Completer ID           {``i_root_bus``, device = target port number,
                       function 0}
Requester ID, Tag      from the request, including Tag bits 9:8
TC, Attr               TC, RO and NS from the request, IDO 0
Byte Count,            the bytes still owed and the address of the first
Lower Address          of them, that is the Byte Count of the last
                       completion taken whole less the bytes it carried,
                       and the DW after its last one, or the whole request
                       as for a UR completion of a memory read when none
                       was taken (Inbound writes and reads, UR completions)
=====================  ===================================================

The completion leaves with ``peer`` clear, because it is the root port's
own TLP and gets a digest where ECRC generation is on.

When the ranges of several ports hold the bus, the lowest port is taken. A
requester on the root bus belongs to no port, as in the check stage, so
bridges whose bus numbers are still zero claim nothing. When no port holds the
bus, the completion is dropped. When the requester's port is down or
contained, its completion merge discards the completion. A completion that
reaches the merge while the requester's port is live is forwarded, whichever
link its read was sent on.

Reports go into a FIFO of 26 reads per target (``HELD``), which keeps only
the fields a completion needs. The NP merge of a target starts no new read
while that FIFO holds one, and the source's reads back up into its input
buffer. One burst of reports therefore holds at most:

* the target's queued peer reads, eight at most,
* the peer reads granted but not yet taken by ``tdy_dll`` together with those
  ``tdy_dll`` holds unacknowledged, sixteen at most, because ``tdy_ord_tx``
  grants no peer read beyond that count (``PEER_READS``),
* two reads handed in the cycles before the target is seen down or the first
  report blocks the NP merge.

A stall flush that leaves reads in the link layer can be followed by a link
loss before its reports drain. Its burst is at most ten, and no read starts
while they are held, so the sum stays within 26. A refused read waits in the
NP merge register until the answer unit takes it, after the held reads.

``o_busy[t]`` is set while the FIFO holds a read, while a refused read waits
for the answer unit, while a completion for target t waits in the answer
unit or in the completion merge of the requester's port, and while the link
layer of port t may still report reads (``i_link_busy``). This keeps
containment of port t BUSY until every answer has left.

Errors
------

``tdy_p2p`` logs no error itself. The check stage logs ``UNC_UR`` when the
target is down at classification. A target that leaves DL_Active while a
request is between the check stage and the target queue makes a race:
the request may log ``UNC_UR`` in the receiving port or nothing. Either way
a read gets exactly one completion and a posted write never reaches the
target link. A reference model must accept both.

Without ``P2P_EN``
------------------

``tdy_p2p`` is not built, no TLP gets a peer route, ACS_CTL and ACS_EGRESS
read as zero, and a completion whose Requester ID is not the root port's own
is an unexpected completion.

Ports
-----

Arrays are packed and indexed by port number.

====================================  =====  ============================================
Signal                                Dir    Meaning
====================================  =====  ============================================
``i_root_bus``                        in     bus of the Completer ID of answers
``i_bridge``                          in     secondary and subordinate bus per port
``i_port_up``, ``i_contained``        in     DL_Active and containment state
``i_cpl_ca``                          in     DPC_CTL CPL_CA
``i_peer_p``                          in     ``o_peer_p`` of ``tdy_ord_rx``
``i_peer_np``                         in     ``o_peer_np`` of ``tdy_ord_rx``
``i_peer_cpl``                        in     completions split off in ``tdy_port``
``o_txp``, ``o_txn``, ``o_txc``       out    to the merges in front of ``i_txp``,
                                             ``i_txn`` and ``i_txc``
``i_np_drop``                         in     ``o_peer_np_drop`` of ``tdy_ord_tx``, no
                                             ready
``i_link_busy``                       in     ``o_peer_busy`` of each port's ``tdy_dll``
``o_busy``                            out    answers owed per target, to ``tdy_dpc``
                                             ``i_p2p_busy``
``o_cpl_taken``                       out    per source and requester port, a
                                             completion taken whole, registered
``o_cpl_taken_hdr``                   out    its header, per requester port
``o_cpl_held``                        out    per source, a merge holds a completion of
                                             it other than a cut line, registered
====================================  =====  ============================================

Every line stream has its own valid and ready. The ready outputs are
registered. A valid output is held with its line until it is taken, except
that it falls when its port stops being live, and that it falls or turns into
a cut line when the source of its TLP is lost. An input may withdraw a line
only while its port is lost.

Assertions
----------

* A peer read, or a peer completion without RO, never reaches a target queue
  while an earlier peer posted write of its source is still in ``tdy_p2p``
  (``a_read_after_posted``, ``a_cpl_after_posted``, checked against wide
  counts of writes in and out per source and target).
* A synthesized completion leaves only for a read that was refused or
  reported, one per read (``a_answer_owed``), and while any is owed the
  target's ``o_busy`` is set (``a_owed_held``).
* No line is handed to a port that is down or contained
  (``a_no_line_to_dead_port``).
* Valid and line hold on every output until taken or until the port goes down
  (``a_txp_hold``, ``a_txn_hold``, ``a_txc_hold``, and in each part).
* A report never meets a full held FIFO (``a_held_no_overflow``), which
  checks the reporting bound above.
* A lost source has every input ready from the next cycle
  (``a_lost_source_taken``), and no merge starts a TLP of it
  (``a_lost_no_start`` in each merge).
* A completion taken is passed on only while ``o_cpl_held`` of its source
  is set (``a_cpl_taken_held``), a lost source's converter offers nothing
  (``a_lost_cpl_not_converted``), and once the flag of a lost source is low
  it stays low (``a_lost_cpl_not_held_again``).

Verification
------------

The testbench in ``dv/unit/p2p`` drives the three streams of every source with
its own TLP model and checks every output against it. It builds receive-buffer
lines from a header and payload, and expects each TLP header for header and DW
for DW, with zeros after the end. It checks the order per source, target and
stream, the posted-write rule against its own counts of writes taken and
handed, and each synthesized completion field by field from its own Byte Count
and Lower Address rules. A TLP may be missing only when its target was down at
some time while it was inside, and an answer only when its requester's port
was down too. A TLP may also be missing when its source was lost while it was
inside, and then needs no answer. The drivers cut the TLP they are sending
when their port is lost, as ``tdy_ord_rx`` does, and a cut line is accepted
only for a TLP whose source was lost. Each seed must end at least one TLP with
a cut line at its target (5 to 10 on seeds 1 to 3). Every completion handed
whole must appear on ``o_cpl_taken`` one cycle later with its source, port
and header, and no other may. The testbench counts the splits among them,
the successful completions whose Byte Count is more than they carry, and the
``random`` test must see at least 200 on each seed (354 to 390 on seeds 1
to 3). At the end of every test the model must be empty.

==========================  ====================================================
Test                        Stimulus
==========================  ====================================================
``first_cycle``             a line of each stream offered in the first cycle
                            after reset
``lengths_and_alignments``  writes of 1 to 48 DWs and up to 256 DWs, 3 and 4 DW
                            headers, with and without digest; completions of 0
                            to 128 DWs; reads of 1 to 1024 DWs in steps of 37
``throughput``              180 reads from three sources to one target in at
                            most 192 cycles; 30 writes of 256 bytes in at most
                            162 cycles
``all_to_one``              three sources to one target, every stream, random
                            backpressure; no source starves
``ordering``                slow P queues; at least one write passes a waiting
                            read and one RO completion passes a write
``target_down``             random traffic while targets go down and back, with
                            queued reads reported
``containment``             two targets contained with and without CPL_CA, a
                            third down; released when ``o_busy`` falls
``stall_flush_reports``     reports from live targets
``answer_fields``           every byte enable pattern, lengths up to 1024 DWs,
                            requesters behind another port, behind none and on
                            the root bus; 249 answers
``held_full``               24 reports from a link-down flush (eight queued,
                            sixteen granted or held by the link layer) with
                            the requester's completion queue stopped; reads
                            stop and resume
``final_completions``       three splits of one read taken before its final
                            split is taken or discarded, with exact counts of
                            the completions and splits taken, a completion cut
                            after its source is lost, a final completion and a
                            split whose held last lines still go with
                            ``o_cpl_held`` set until then, two ports taking
                            completions of one source in one cycle, and
                            ``i_link_busy`` in ``o_busy``
``reset_mid_traffic``       reset during random traffic, then fresh traffic
``random``                  twenty rounds of random traffic, backpressure, down
                            targets and reports
==========================  ====================================================

.. code-block:: sh

   make unit-p2p

The run builds one model and prints ``N passed, N failed`` for seeds 1 to 3.

Not covered
-----------

- ``tdy_p2p`` is tested on its own. The port side (the completion split, the
  queue merges, the drop reports and the room gate) belongs to ``tdy_port``.
  The room is tested by the ``rx`` unit test ``tb_room`` and at the top level
  by ``p2p_cpl_region``.
- The testbench's target queue reports at most 24 reads per flush, so the
  bound of 26 is not reached.
