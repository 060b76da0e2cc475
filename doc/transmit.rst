Transmit queues and arbitration
===============================

``tdy_ord_tx`` sits between the units that build outbound TLPs and
``tdy_dll``. Each port has one instance. It holds three queues (posted,
non-posted and completion), picks the next TLP under the ordering rules and the
link partner's flow-control credits, and turns it into beats of ``BEAT_W``
bits, header first. A progress timer flushes the port when a queue stops
draining.

``BEAT_W`` is 512 on the even ports and 256 on the odd ports
(``tdy_port_beat_w``). ``tdy_ord_tx``, its serialiser and ``tdy_ecrc_gen``
take it as a parameter, and any other value stops elaboration. Beats leave
as ``tdy_tx_beat_t``, which is always 512 bits wide. A 256-bit instance keeps
its registers and FIFOs at 256 bits and drives the upper half of the data and
``end_dw`` values above 7 to zero.

``tdy_ord_tx`` itself only connects its parts, so that it can be laid out
through them:

- ``tdy_ord_tx_queue`` holds one queue (input framing, entry FIFO, head
  register and data RAM),
- ``tdy_ord_tx_order`` keeps the ordering barriers,
- ``tdy_ord_tx_credit`` registers the partner's limits and counts the
  consumed credits,
- ``tdy_ord_tx_arb`` grants one head per cycle and hands it to the
  serialiser,
- ``tdy_ord_tx_ser`` turns granted TLPs into beats,
- ``tdy_ord_tx_timer`` runs the stall timer and raises ``UNC_TX_STALL``,
- ``tdy_ord_tx_drop`` reports the peer reads that a flush discards, with two
  ``tdy_ord_tx_owe`` records.

Beside the instances, ``tdy_ord_tx`` has the two gates that form the flush
and stall clears and the reference checks of the ordering rule, which exist
in simulation only.

Each queue input has more than one writer. ``tdy_port`` merges them in front
of ``tdy_ord_tx`` with ``tdy_tx_merge``, round robin at TLP boundaries at one
line per cycle: ``tdy_axi_out``, ``tdy_msg`` and ``tdy_p2p`` for P,
``tdy_tag`` and ``tdy_p2p`` for NP, ``tdy_inb`` and ``tdy_p2p`` for CPL. A
grant holds from the first line of a TLP to its last. ``tdy_p2p`` gives up
the rest of a TLP when the port goes down or is contained, so a flush ends a
grant that ``tdy_p2p`` holds, and the merge sends one bare end line in its
place. The queue discards that line with the flush, and its input framing
stays whole. The other writers always finish their TLPs.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_txp_valid``, ``i_txp``, ``o_txp_ready``
     - in, in, out
     - posted TLPs (``tdy_axi_out``, messages and peer posted writes)
   * - ``i_txn_valid``, ``i_txn``, ``o_txn_ready``
     - in, in, out
     - non-posted requests from ``tdy_tag`` with the tag in the header, and
       peer reads
   * - ``i_txc_valid``, ``i_txc``, ``o_txc_ready``
     - in, in, out
     - completions (inbound reads, UR completions, peer completions)
   * - ``o_tx_valid``, ``o_tx``, ``i_tx_ready``
     - out, out, in
     - ``tdy_tx_beat_t`` stream to ``tdy_dll`` (through the ECRC stage in
       builds with ``ECRC_EN``)
   * - ``o_tx_peer``
     - out
     - with ``o_tx``, the beat belongs to a TLP queued from a ``peer`` line
   * - ``i_fc_limit``
     - in
     - CREDIT_LIMIT of P, NP and CPL from ``tdy_dll``, with infinite flags
   * - ``i_dl_up``
     - in
     - DL_Active. While low, every queue is empty and the credit counts are
       cleared
   * - ``i_flush``
     - in
     - link down or containment, discards every queued TLP
   * - ``i_tick_1us``, ``i_tx_stall_us``
     - in
     - timer tick and the stall limit in microseconds (0 disables the timer)
   * - ``o_stall``
     - out
     - one-cycle pulse when a queue has waited past the limit
   * - ``o_err_evt``
     - out
     - ``UNC_TX_STALL`` with the header of the stalled head
   * - ``o_peer_np_drop_valid``, ``o_peer_np_drop``
     - out, out
     - header of a discarded NP request with ``peer`` set, one per cycle, no
       ready

Every output is a register. The ready outputs are computed from the state of
the next cycle, so they never depend on the valid inputs in the same cycle.

Queues
------

A TLP arrives as ``tdy_tx_line_t`` lines, with the header on the first line
and the payload from byte 0 of the first line onwards. The queue builds an
entry from the header when the first line is accepted. The entry carries the
header, the header size, the TLP length in DWs (``len_dw``), its beat count,
its data credits and the first and next free data line. It enters the entry
FIFO with the last line, so a TLP only becomes eligible once every line is in
the queue. This is what lets the serialiser send a TLP without a gap.

.. list-table::
   :header-rows: 1

   * - Queue
     - Entries (parameter)
     - Data (parameter)
     - Data storage
   * - P
     - 16 (``P_HDRS``)
     - 32 lines of 64 B, 2 KB (``PFIFO_LINES``)
     - ``tdy_ram_1r1w``
   * - NP
     - 8 (``NP_HDRS``)
     - one DW in the entry
     - flip-flops
   * - CPL
     - 8 (``CPL_HDRS``)
     - 16 lines of 64 B, 1 KB (``CPL_LINES``)
     - ``tdy_ram_1r1w``

The line counts must be powers of two, at most 128, and at least 16 lines, so
that the largest TLP (512-byte MPS) fits with a forwarded digest (9 lines). An NP request carries at most one
DW of data and is always a single line.

A last line with ``cut`` set ends a forwarded TLP whose source port was lost.
The queue gives back the data lines of that TLP and frees its entry, and the
TLP is never entered in the FIFO. Because no TLP becomes eligible before its
last line, nothing of it reaches the link.

A line is accepted while the data RAM has a free line. A first line also needs
a free entry, counted from the first line to the grant, so the entry FIFO
never overflows. Payload lines are written as they arrive. Each line is
released to the writer when the serialiser issues its read, and the write side
sees the room from the next cycle on. Lines are read in queue order, because
the TLPs of one queue are granted in order. Lines without payload (a MemRd, a
Msg) take no data line.

Releasing a line at its read rather than at the end of its TLP matters at
512 bits. A 16-line completion queue that held every line of a 512-byte
completion until its last beat could not hold the next TLP in full as well,
and a stream of such completions would leave about one idle cycle per TLP.

The oldest entry of each queue waits in a head register, in front of the
entry FIFO. The arbiter works only on the three head registers.

Ordering
--------

A P head may always go. A NP head goes only when every P TLP whose first line
was accepted before the NP's line has been granted. A completion head follows
the same rule unless its RO attribute is set. Because the three queues feed
one beat stream in grant order, a TLP that is granted later also appears later
on ``o_tx``. A NP or CPL that is accepted in the same cycle as the first line
of a P TLP does not wait for that P.

A forwarded TLP (``peer`` set) counts from its last line instead, because it
may still be cut before then. Only reads and completions of its own source
port must stay behind a forwarded write, and ``tdy_p2p`` hands those over
only after the write's last line.

We implement the rule with counts rather than stamps compared against a wrap
counter. Every P TLP in the queue owns a slot from its first line until its
grant, and slots are granted in order. A NP that arrives while P TLPs are
queued is counted on the newest slot. Otherwise it is free at once. When a
slot is granted, the NP TLPs counted on it become free. Free NP TLPs always
form the front of the NP queue, so the head may go exactly when the free count
is not zero. Completions use a second set of counts in the same way. An RO
completion may pass P TLPs but not the completions queued ahead of it, so it is
counted on the slot of the newest waiting completion, or is free if none
waits. This keeps the free completions at the front of the queue as well.

The counts cost one small counter per P slot and queue, and no compare grows
with the time a TLP waits.

The rule is proved with SymbiYosys (``make formal``, ``formal/ord_tx``) with
two headers per queue, 16-line data queues and one-line TLPs of at most 16
payload DWs. A NP head is granted only after every P TLP queued before it,
and a completion without RO likewise. A P head that has its credits while the
job FIFO has room is never left waiting for a NP or CPL head: some queue is
granted in that cycle, and at most two grants of the other queues come before
its own. The assertions ``a_np_after_p``, ``a_cpl_after_p``, ``a_p_not_held``
and ``a_p_passed_bound`` check the same in simulation.

Credits
-------

We keep CREDITS_CONSUMED per type, 8 bits for headers and 12 bits for data.
A TLP needs one header credit and ceil(payload bytes / 16) data credits, which
the queue works out when the first line arrives. A head may go when, for each
field that is not infinite,

    (CREDIT_LIMIT - (CREDITS_CONSUMED + needed)) mod 2^width <= 2^(width-1)

A TLP without payload needs no data credit. The counts advance at the grant.
The limits from ``tdy_dll`` are registered once. Both the counts and the
registered limits are cleared while ``i_dl_up`` is low, so the first cycle of
a new link never grants on the limits of the old one.

Arbitration
-----------

The three heads that are valid, have their credits and meet the ordering rule
are served round robin, one grant per cycle. A grant pops the head, advances
the credit counts and the P slot pointer, and pushes the entry into a job
FIFO of two entries in front of the serialiser. Nothing is granted while the
job FIFO is full, during a flush or while the link is down.

Serialisation
-------------

A TLP leaves as ``len_dw`` = header DWs + payload DWs on its first beat, plus
one for the digest DW of a forwarded TLP with TD set. The header DWs are
converted from the ``tdy_tlp_hdr_t`` bit order with ``tdy_dw_swap``. Every
beat after the first joins the top three or four DWs of one payload chunk to
the bottom DWs of the next, so the serialiser selects between two fixed
arrangements by header size and needs no shifter.

- At 512 bits a chunk is a whole line. Every beat that still has a line to
  read reads one, and only DWs 12 to 15 of a line are kept for the next beat.
  A beat can therefore hold a whole short TLP, and the last beat of a longer
  one may need no new line.
- At 256 bits a chunk is half a line, and lines are read one per two beats.

DWs after ``end_dw`` on the last beat are zero, and ``end_dw`` is the last DW
of the beat (7 or 15) on every other beat.

The beats pass through a FIFO of four beats and an output register. A beat is
only started when the FIFO has room for it and for the beat in flight, so the
pipeline never stalls inside and ``o_tx_valid`` never falls inside a TLP while
``i_tx_ready`` toggles. The first beat of a TLP appears on ``o_tx`` 7 cycles
after its last line is accepted, when every queue is empty and credits are
available.

Throughput
----------

With ``i_tx_ready`` held high the unit sends one beat per cycle at both
widths and starts the next TLP in the cycle after an end beat, also for TLPs
of the same queue and after a TLP of one beat. The testbench measures, with
infinite credits and ``i_tx_ready`` always high:

.. list-table::
   :header-rows: 1

   * - Stream
     - TLPs
     - Beats and cycles at 256 bits
     - Beats and cycles at 512 bits
   * - 256-byte MemWr, 4 DW header (68 DWs)
     - 24
     - 216, 216
     - 120, 120
   * - 512-byte MemWr, 4 DW header (132 DWs)
     - 12
     - 204, 204
     - 108, 108
   * - 512-byte CplD, 3 DW header (131 DWs)
     - 12
     - 204, 204
     - 108, 108
   * - MemRd, 3 DW header (one beat each)
     - 24
     - 24, 24
     - 24, 24

The mixed streams (random sizes, a quarter of them up to 128 payload DWs and
the rest up to 16) are queued while the MAC is stopped, with every input kept
busy, and then sent with the MAC always ready. They must leave without an idle
cycle from the first beat to the last. With seed 1:

.. list-table::
   :header-rows: 1

   * - Stream
     - TLPs
     - Beats and cycles at 256 bits
     - Beats and cycles at 512 bits
   * - P, NP and CPL mixed
     - 400
     - 1063, 1063
     - 647, 647
   * - P only
     - 300
     - 1173, 1173
     - 692, 692
   * - CPL only
     - 300
     - 849, 849
     - 553, 553

Stall timer
-----------

Each queue has its own timer. It counts ``i_tick_1us`` pulses while the queue
has a head that has not been granted, or while a line waits on its input for
room, whatever the cause (credits, ``tdy_dll`` or the MAC not ready, a replay,
a full replay buffer, the ordering rule). Only a TLP leaving the queue restarts
the count. When a count exceeds ``i_tx_stall_us`` (so the wait is more than
the limit and at most one microsecond longer), the unit:

- pulses ``o_stall`` for one cycle,
- raises ``UNC_TX_STALL`` in ``o_err_evt`` in the same cycle, with
  ``hdr_valid`` and the header of the stalled head (P before NP before CPL
  when several expire together, and ``hdr_valid`` low when only an input was
  waiting),
- empties all three queues, including a TLP still being received, whose
  remaining lines are then discarded.

TLPs already granted are not touched by a stall flush, because ``tdy_dll`` may
have part of one already. They leave when ``tdy_dll`` takes them, and their
data lines stay reserved until then. Note that a NP head behind a long run of
P TLPs also counts as waiting, so the limit must cover the longest P backlog
(16 TLPs of 512 bytes take about 270 cycles at full rate at 256 bits and
about 145 at 512 bits).

Flush, link down and reset
--------------------------

``i_flush`` or a low ``i_dl_up`` empties every queue at once, including the
TLPs already granted and a TLP in the middle of ``o_tx``, whose end beat then
never comes. ``tdy_dll`` drops a partial TLP on link down in the same way. The
credit counts are cleared only by a low ``i_dl_up``. Any upstream unit keeps
running, because from the cycle after ``i_flush`` or a low ``i_dl_up`` is first
seen, and for as long as it lasts, every input ready is high and every line is
discarded. A TLP whose first line arrived before the flush loses its remaining
lines too, so no partial TLP is ever queued. No upstream unit ever waits on a
dead port.

In reset every ready output and ``o_tx_valid`` are low from the first clock
edge with ``i_rst_n`` low. The data RAMs are not reset, and every control
register is.

Discarded peer reads
--------------------

``tdy_p2p`` answers a peer read that never reaches the device, so
``o_peer_np_drop`` reports the header of every NP TLP with ``peer`` set that
the port takes and then loses instead of delivering. A peer read counts as
delivered when the link partner acknowledges it. The reported TLPs are:

- NP entries emptied by a link-down, containment or transmit stall flush,
- peer reads already granted but not yet taken by ``tdy_dll`` when a
  link-down or containment flush empties the serialiser and the ECRC stage
  (a stall flush leaves them),
- NP lines that the input takes and drops during a flush and in the cycle
  after it,
- peer reads that ``tdy_dll`` took and holds unacknowledged when the link
  leaves DL_Active, except those whose completion from the device was already
  passed on, which ``tdy_dll`` reports through this unit (Link layer, Peer
  reads).

Each of them is reported exactly once, one header per cycle from the cycle
after the flush, in arrival order within each of the three records.

The first record follows the NP queue. It takes an entry with every first
line the NP input takes, marked owed when ``peer`` is set, and gives the
entry up at the grant. The second record takes the granted peer reads and
gives each up when ``tdy_dll`` takes its first beat (``i_link_take``), at
which point ``o_link_owe`` and ``o_link_owe_hdr`` hand the read and its header
to ``tdy_dll``. Which taken TLP is a peer read is kept in a FIFO of one bit
per grant (32 places, for the eight granted TLPs inside this unit and the
beats the ECRC stage holds, each at most one TLP), so neither the serialiser
nor the ECRC stage is touched. A flush turns the live entries of a record into a walked region, and
a walk pointer steps through it one entry per cycle and reports the owed
ones. The records are rings of flip-flops of 8 and 16 entries.

The records keep only the fields of a read that its completion needs
(``tdy_p2p_read_t``). ``o_link_owe_hdr`` and ``o_peer_np_drop`` carry them as
a 3DW MemRd header with every other field zero, and a report from ``tdy_dll``
is cut to the same fields before the report register. The requester ID in
bits 31:16 of DW1 names the read as before.

The third record sits in ``tdy_dll``. The reports leave in the order queued
record, granted record, ``tdy_dll``, and ``o_link_hold`` stops the walk of
``tdy_dll`` in a cycle when one of the first two reports.

A peer read is granted only while the granted record, counted with its walked
region, holds fewer reads than ``tdy_dll`` has room for (``i_link_free``).
``tdy_dll`` has room for ``PEER_READS`` (16) unacknowledged peer reads and
reports none while it walks. A peer read at the NP head that finds no room
waits like a head without credits, and the NP TLPs behind it wait too. Other
queues are not held.

=====================  =====  ===========================================
Port                   Dir    Meaning
=====================  =====  ===========================================
``i_link_take``        in     ``tdy_dll`` takes the first beat of a TLP
``o_link_owe``         out    with ``i_link_take``, that TLP is a peer read
``o_link_owe_hdr``     out    its header
``i_link_free``        in     peer reads ``tdy_dll`` can still take
``i_link_drop_valid``  in     peer read lost by ``tdy_dll``, with
                              ``i_link_drop``
``o_link_hold``        out    ``tdy_dll`` must not report in this cycle
=====================  =====  ===========================================

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Where
   * - valid held and beat stable while ``i_tx_ready`` is low
     - ``tdy_ord_tx_ser``
   * - ``o_tx_valid`` never falls inside a TLP, except on a flush
     - ``tdy_ord_tx_ser``
   * - NP never granted before an earlier P (against wide reference stamps)
     - ``tdy_ord_tx``
   * - a completion without RO never granted before an earlier P
     - ``tdy_ord_tx``
   * - consumed credits never pass the limit of a finite type, and a grant
       always has its credits
     - ``tdy_ord_tx_credit``
   * - one grant per cycle, only of a valid head and with job FIFO room
     - ``tdy_ord_tx_arb``, ``tdy_ord_tx``
   * - free and waiting counts within the queue sizes, at most ``P_HDRS``
       slots open
     - ``tdy_ord_tx_order``
   * - ``o_stall`` is a one-cycle pulse with ``UNC_TX_STALL``
     - ``tdy_ord_tx_timer``
   * - entry FIFO, beat FIFO and data RAM never overflow
     - ``tdy_ord_tx_queue``, ``tdy_ord_tx_ser``, ``tdy_fifo``
   * - line framing on every input, line count equals the header Length
     - ``tdy_ord_tx_queue``
   * - data lines are released one at a time, in queue order
     - ``tdy_ord_tx_queue``
   * - discard records never overflow, a TLP taken by ``tdy_dll`` always
       has a grant, a peer read is granted only with room in ``tdy_dll``, one
       report per cycle
     - ``tdy_ord_tx_owe``, ``tdy_ord_tx_drop``
   * - ``tdy_tx_merge`` starts a grant only on a first line and never inside
       a TLP
     - ``tdy_tx_merge``

Verification
------------

The testbench in ``dv/unit/ord_tx`` drives random P, NP and CPL TLPs (MemWr,
Msg and MsgD, MemRd, CfgRd and CfgWr, IOWr, Cpl and CplD with random RO, 1 to
128 DW payloads, 3 and 4 DW headers) with random gaps on every input and
random ``i_tx_ready``. A quarter of the TLPs are peer lines, half of those
with a digest DW (on the NP queue only without payload). A model of the link
partner grants credits and returns them after a random delay. The phases run
finite, infinite, mixed and scarce
credits, short TLPs, flushes, link downs and resets in mid-traffic, the
streams above, a stall on frozen NP credits and a stall with the MAC stopped.
Every phase runs at both widths.

The reference model computes the wire DWs of every TLP from its header,
payload and forwarded digest, and checks each TLP on ``o_tx`` byte for byte,
together with ``len_dw``, ``end_dw``, the beat count, zero DWs after the end
and ``o_tx_peer`` on every beat, and that nothing is driven above the beat
width. It checks
order within each queue, the P-before-NP and P-before-CPL rule against its own
stamps, the credits against the partner's limits, the stall time and error
event, and that a TLP flushed by the stall timer is never sent. It also counts
how many NP and CPL TLPs had P TLPs queued ahead of them and how many RO
completions passed one, and fails if either count, or the number of
forwarded digests sent, is too small.

Every NP TLP carries a random ``peer`` flag. The testbench stands in for
``tdy_dll``: it takes each peer read handed over with its first beat, checks
the header of the hand-over, holds the read until it acknowledges it (a fifth
of the cycles) and reports the reads it holds one per cycle after a link
down, respecting ``o_link_hold``. It keeps each peer read that the unit took
until the link acknowledges it or it is reported on ``o_peer_np_drop``, and
fails on a report of a TLP that was not owed, a report with a wrong header,
a second report, a TLP sent or handed over after its report, a peer read sent
without its hand-over, more than 16 reads held by the link, or an owed peer
read left after draining. It fails as well when fewer than 50 reports, fewer
than 5 reports of granted reads or fewer than 20 reports from the link were
seen. One phase stops the acknowledgements, so the link fills with 16 reads,
checks that peer reads then wait at the NP head, and takes the link down.

.. code-block:: sh

   verilator --binary --assert -j 2 --top-module tb_ord_tx -GBEAT_W=512 -Mdir build/ordtx \
     rtl/tdy_pkg.sv rtl/tdy_ord_tx_pkg.sv rtl/tdy_fifo.sv rtl/tdy_ram_1r1w.sv \
     rtl/tdy_ord_tx_owe.sv rtl/tdy_ord_tx_drop.sv rtl/tdy_ord_tx_queue.sv \
     rtl/tdy_ord_tx_ser.sv rtl/tdy_ord_tx.sv \
     dv/unit/ord_tx/tb_ord_tx.sv && build/ordtx/Vtb_ord_tx +verilator+seed+1

``dv/unit/ord_tx/tb_tx_merge.sv`` drives ``tdy_tx_merge`` from three writers
with random TLPs of one to four lines, random gaps, random ``i_ready`` and
random flushes, during which the writer marked in ``CUT`` drops the rest of
its TLP. It checks that every line leaves unchanged and in order, that TLPs
never interleave, that every cut TLP is ended by one bare end line, and that a
boundary with every writer waiting goes to the writer after the last one
served. It also checks that the line of the writer that may send leaves in
every cycle the queue is ready, inside a TLP and at a boundary, and that
with every writer busy and the queue always ready 2000 lines pass in 2000
cycles. ``make unit-ord_tx`` runs both testbenches, the queue testbench with
flip-flop and macro RAMs at 256 and at 512 bits.

The run prints ``N passed, N failed`` and exits non-zero on a failure. Adding
``-DTDY_RAM_MACROS rtl/macros/*.sv`` runs the same test on the macro models,
and ``--x-assign unique --x-initial unique`` with ``+verilator+rand+reset+2``
starts every register from a random value.

ECRC generation
---------------

In builds with ``ECRC_EN`` a generation stage (``tdy_ecrc_gen``) sits between
``tdy_ord_tx`` and ``tdy_dll`` and appends the TLP digest. Without
``ECRC_EN`` the stage is not built, ``o_tx`` of ``tdy_ord_tx`` goes straight
to ``tdy_dll``, and no TLP leaves with TD set unless it is a peer TLP that
arrived with it.

Which TLPs get a digest
~~~~~~~~~~~~~~~~~~~~~~~

Generation is switched per port by GEN_EN in ECRC_CTL of the port bank
(Registers), which resets to 0 and reads as 0 without ``ECRC_EN``. It plays
the part of the ECRC Generation Enable of AER. The stage samples it on the
first beat of each TLP, so a TLP is always sent whole in one form, and a
write takes effect from the next TLP that reaches the stage.

With GEN_EN set, every TLP that the block originates leaves with TD = 1 and
a digest DW after its last header or payload DW. These are the requests of
``tdy_axi_out`` and ``tdy_tag``, the messages of ``tdy_msg``, the completions
of ``tdy_inb`` (data, UR and CA) and the completions that ``tdy_p2p``
synthesizes for peer requests it cannot deliver.

Peer-forwarded TLPs pass unchanged, as through a switch. A peer TLP with
TD = 1 carries the digest it was received with, after its payload, and a peer
TLP with TD = 0 gets none. ``tdy_ord_tx`` marks every beat of a TLP that came
from a line with ``peer`` = 1 on ``o_tx_peer``. A completion that ``tdy_p2p``
synthesizes is queued with ``peer`` = 0, because the block originates it. A
TLP that reaches the stage with TD already set carries its digest and also
passes unchanged, so no TLP ever gets a second digest.

The digest
~~~~~~~~~~

The digest is the CRC-32 of the LCRC polynomial, preset to all ones, over
every header and payload byte of the TLP as sent (with TD = 1), in wire order
and each byte from bit 0 up, with Type bit 0 and EP taken as 1. The value
placed in the digest DW is the complement of the reflected remainder, with
its low byte first on the wire, the same form as the LCRC. ``zlib.crc32``
over the TLP bytes with those two bits set, packed little-endian, therefore
gives the digest DW. The check stage computes the same value on receive
(Inbound receive path, ECRC).

The digest is not counted in data credits, which ``tdy_ord_tx`` takes from
the Length field. The ``len_dw`` that ``tdy_dll`` sees includes it, and so do
the STP length and the replay buffer.

Queued digests
~~~~~~~~~~~~~~

A line with ``peer`` = 1 and TD = 1 carries the received digest DW right
after its last payload DW (in DW 0 of its first line for a TLP without
payload). The queue counts that DW in ``len_dw``, in the beat count and in the
data lines, and not in the data credits. The P and CPL queues store it in
the data RAM like payload, also for a TLP without payload, and the NP queue
keeps it in the entry in place of the payload DW, so a forwarded
non-posted request with a digest must have no payload (a memory read). The
entry keeps the ``peer`` flag of the first line, and the serialiser gives it
on ``o_tx_peer`` with every beat of the TLP. Every other queued header has
TD = 0.

Pipeline
~~~~~~~~

The stage takes ``tdy_tx_beat_t`` beats with valid and ready and gives the
same stream to ``tdy_dll``. It uses ``tdy_crc32``, the two-stage engine of
the check stage, over ``BEAT_W`` / 32 DWs, and runs at one beat per cycle:

#. Accept. TD is set in the header of a TLP that gets a digest, ``len_dw``
   grows by one, and the beat enters the CRC engine with the variant bits
   set.
#. CRC stage 1 (data term).
#. CRC stage 2 (remainder). The digest goes into the DW after ``end_dw`` of
   the end beat, and the beat enters the output FIFO.

The digest can follow the last DW anywhere in the end beat. When the end beat
is full (``end_dw`` = 7 at 256 bits, 15 at 512 bits), the digest needs a beat
of its own (``end_dw`` = 0). The stage takes no input in the cycle after that end
beat and sends the digest beat in its place, so a TLP costs exactly the beats
of its digest and no more. The first beat of a TLP leaves on ``o_tx`` 4
cycles after it is accepted, with or without a digest.

``o_ready`` is a register. It is high when the output FIFO (6 beats) has
room for every beat still in the pipeline, the beat that may be accepted and
its digest beat. Because ``tdy_ord_tx`` never drops valid inside a TLP, the
FIFO covers the refill latency and ``o_tx`` never has a gap inside a TLP,
which ``tdy_dll`` requires. The stage is flushed with ``tdy_ord_tx`` (link
down or containment) and drops a TLP in its pipeline as ``tdy_ord_tx`` does.

Assertions at the end of the stage check that valid and the beat are held
while ``i_ready`` is low, that ``o_tx`` has no gap inside a TLP, that the
output FIFO never overflows, that the input framing is consistent, and that
a TLP with TD set never gets a second digest.

Verification of the stage
~~~~~~~~~~~~~~~~~~~~~~~~~

``make unit-ecrc`` drives random TLPs (3 and 4 DW headers, 0 to 128 payload
DWs, every ``end_dw``, random peer flag, TD on half the peer TLPs and on a
few others, GEN_EN toggled between TLPs) with random gaps between TLPs and
random ``i_ready``, and a flush in mid-traffic, at 256 and at 512 bits. The
input beats carry noise above the beat width and in the unused ``end_dw``
bit. The testbench has its own bit-serial CRC-32 and checks every output TLP
DW for DW, ``len_dw``, ``end_dw`` and the framing, that peer TLPs are
unchanged, that no gap occurs inside a TLP, that nothing is driven above the
beat width, that digests followed every end DW of a beat, and the throughput
of back-to-back TLPs. The 512-bit build needs ``--replication-limit 16384``
for the CRC matrix of a 16-DW beat.

Not covered
-----------

- A queued header has ``td`` = 0, except on a peer line, whose digest DW
  follows its payload (ECRC generation, Queued digests).
