Link layer
==========

``tdy_dll`` is the data link layer of one root port. It sits between the MAC
and the transaction layer: ``tdy_ord_tx`` hands it TLPs to send, and it passes
received TLPs beat by beat to the receive check stage. It numbers and protects
every TLP it sends, keeps a copy in the replay buffer until the partner
acknowledges it, checks every TLP and DLLP it receives, and runs flow-control
initialisation and the UpdateFC traffic. One instance serves each port.

The unit has four parts:

* the transmit pipeline (``tdy_dll_tx``), which inserts the STP token,
  computes the LCRC, writes the replay buffer, processes Ack and Nak and
  replays,
* the receive pipeline (``tdy_dll_rx``), which checks LCRC, sequence number
  and DLLP CRC, forwards accepted TLPs and schedules ACK and NAK,
* the DL state machine with flow-control initialisation, the partner's
  credit limits and the error events (``tdy_dll_ctl``),
* the DLLP scheduler (``tdy_dll_sched``), which keeps the advertised credits
  and the UpdateFC timer and stages one DLLP at a time,
* the output arbiter in front of the MAC (``tdy_dll_out``).

``tdy_dll`` connects these parts with ``tdy_dll_peer``, which keeps the
unanswered peer reads, and ``tdy_crc16``, which computes the CRC of the
staged DLLP between the scheduler and its staging register. Its own logic is
two gates, so the unit can be laid out through its children.

The CRC engines are separate modules. ``tdy_crc32`` computes the LCRC (and
can serve ECRC) in two stages over a beat of 8 or 16 DWs, and ``tdy_crc16``
computes the DLLP CRC in one combinational step.

One RTL serves both link datapath widths. The odd ports build the unit with
``BEAT_W`` = 256 and the even ports with 512. Beats on every port of the unit
are LINK_W wide, and an instance reads only ``data[BEAT_W-1:0]`` and
``end_dw`` values below ``BEAT_W / 32`` of ``i_mac_rx`` and ``i_tx``. It
drives the bits above ``BEAT_W`` of ``o_mac_tx`` and ``o_rx`` to zero. In
what follows ``N`` is the number of DWs in a beat (``BEAT_W / 32``, 8 or 16).

Parameters
----------

================  =======  ====================================================
Parameter         Default  Meaning
================  =======  ====================================================
``BEAT_W``        256      link datapath beat, 256 or 512 bits
``REPLAY_BYTES``  16384    replay buffer size, ``BEAT_W / 8`` bytes a line
``ADV_P_HDR``     64       advertised posted header credits, 0 is infinite
``ADV_P_DATA``    512      advertised posted data credits, 0 is infinite
``ADV_NP_HDR``    32       advertised non-posted header credits
``ADV_NP_DATA``   32       advertised non-posted data credits
``ADV_CPL_HDR``   0        advertised completion header credits
``ADV_CPL_DATA``  0        advertised completion data credits
``PEER_READS``    16       unacknowledged peer reads held, power of 2
================  =======  ====================================================

Advertised values must fit the field (at most 127 header and 2047 data
credits). A header and data field are infinite independently.

The replay buffer has ``REPLAY_LINES = REPLAY_BYTES / (BEAT_W / 8)`` lines,
which must be a power of 2 from 8 to 2048. The start table has one entry per
line, because the shortest TLP (a 3 DW header with token and LCRC) takes one
line at either width. At most ``REPLAY_LINES - 1`` TLPs are unacknowledged at
once. The even ports use a 32 KB buffer, so both builds have 512 lines:

==========  ================  ============  ===========  =============  ===========
``BEAT_W``  ``REPLAY_BYTES``  Replay lines  Start table  TLPs held      Output FIFO
==========  ================  ============  ===========  =============  ===========
256         16384             512 x 256     512          511            8 beats
512         32768             512 x 512     512          511            7 beats
==========  ================  ============  ===========  =============  ===========

The output FIFO is one beat shorter at 512 bits so that it stays within the
flip-flop limit of ``tdy_fifo``. It still covers the refill latency.

Ports
-----

=============================  =====  ===============================================
Port                           Dir    Use
=============================  =====  ===============================================
``i_mac_rx_valid``             in     received beat present
``i_mac_rx``                   in     received beat (``tdy_link_beat_t``)
``o_mac_tx_valid``             out    transmit beat present
``o_mac_tx``                   out    transmit beat (``tdy_link_beat_t``)
``i_mac_tx_ready``             in     the MAC takes the transmit beat
``i_link_up``                  in     physical link up
``i_link_down_expected``       in     disable or hot reset requested, so a link loss is
                                      not a surprise down
``o_retrain_req``              out    one-cycle pulse on REPLAY_NUM rollover
``o_rx_valid``, ``o_rx``       out    accepted-sequence TLP beats to the check stage
``i_tx_valid``, ``i_tx``       in     TLP beats from ``tdy_ord_tx``
``o_tx_ready``                 out    ``tdy_dll`` takes the beat on ``i_tx``
``o_fc_limit``                 out    partner's CREDIT_LIMIT per type (P, NP, CPL)
``i_fc_return``                in     credits freed in the receive buffer, one TLP
                                      per cycle
``o_dl_state``                 out    DL_Inactive, DL_Init1, DL_Init2 or DL_Active
``o_dl_up``                    out    DL_Active
``o_pm_l1_req``                out    one-cycle pulse per PM_Active_State_Request_L1
``i_replay_timer_cycles``      in     replay timer limit in cycles
``i_acknak_timer_cycles``      in     AckNak latency limit in cycles
``i_updatefc_timer_cycles``    in     UpdateFC period in cycles
``o_err_evt``                  out    error events, one-cycle pulses
``i_tx_owe``,                  in     with a first beat on ``i_tx``, the TLP is a peer
``i_tx_owe_hdr``                      read owed a report, and its header
``o_peer_free``                out    peer reads that may still be handed over
``i_peer_drop_hold``           in     the report path of ``tdy_ord_tx`` is taken in
                                      this cycle
``o_peer_drop_valid``,         out    a peer read lost with the link, and its header
``o_peer_drop``
``i_peer_cpl_taken``,          in     per requester port, a completion of a peer
``i_peer_cpl_taken_hdr``              read of this link was taken whole by that
                                      port, and its header
``i_peer_cpl_held``            in     a completion of this link may still be taken
``o_peer_busy``                out    reads of a lost link not yet judged, or
                                      reported in the last two cycles
=============================  =====  ===============================================

Every output is registered, except ``o_peer_drop_valid``, ``o_peer_drop`` and
``o_peer_busy``, which come from registers through the hold gate and a few
gates. The three timer inputs are compared with free
running 16-bit counters and must be at least 1. While ``i_rst_n`` is low or
``i_link_up`` is low, ``o_tx_ready``, ``o_rx_valid`` and ``o_mac_tx_valid``
are low and received beats are ignored.

MAC format
----------

Beats follow the MAC beat format of the interface specification. The points
below fix what the link layer computes.

TLP framing
~~~~~~~~~~~

DW0 of the first beat is the STP token. With ``L`` the number of DWs from the
token through the LCRC (TLP DWs plus 2) and ``S`` the sequence number:

======  =========================  ===========================
Byte    Transmit                   Receive
======  =========================  ===========================
0       ``{L[3:0], 4'hF}``         ignored
1       ``{1'b0, L[10:4]}``        ignored
2       ``{4'h0, S[11:8]}``        ``S[11:8]``, upper nibble ignored
3       ``S[7:0]``                 ``S[7:0]``
======  =========================  ===========================

The frame CRC nibble and the parity bit are sent as zero and filled in by the
MAC. On receive the MAC has checked them, and the length field is not used:
the end beat marks the end of the packet.

LCRC
~~~~

The LCRC is the CRC-32 of polynomial 04C11DB7h, register preset to all ones,
over the byte ``{4'h0, S[11:8]}``, the byte ``S[7:0]`` and then every TLP byte
in wire order, each byte taken from bit 0 up. The value sent is the
complement of the final register, bit-reversed, and the least significant
byte of that value goes first on the wire (bits 7:0 of the LCRC DW in the
beat). This is the same value and byte order as the Ethernet frame check
sequence, so ``zlib.crc32`` over the same bytes, packed little-endian, gives
the LCRC DW.

The receiver runs the same CRC over the sequence bytes, the TLP and the LCRC
DW. In the reflected register (the form ``tdy_crc32`` reports) the remainder
is DEBB20E3h for a good TLP and 00000000h for a TLP whose LCRC was inverted.

DLLPs
~~~~~

A DLLP is one beat with ``sop``, ``eop`` and ``dllp`` set and ``end_dw`` = 1.
The content is the 32-bit word ``{type, field[23:0]}`` sent most significant
byte first, so the type is in beat bits 7:0. The CRC is the CRC-16 of
polynomial 100Bh in reflected form (D008h), preset to FFFFh, over the four
content bytes, each from bit 0 up. Its complement is placed in bytes 4 and 5,
low byte first. The bytes after byte 5 are sent as zero and ignored on
receive.

==================  =========  ==============================================
DLLP                Type       Field bits 23:0
==================  =========  ==============================================
Ack                 00h        ``[11:0]`` sequence number, rest zero
Nak                 10h        ``[11:0]`` sequence number, rest zero
PM_Active_State     23h        zero
_Request_L1
InitFC1 P, NP, CPL  40h, 50h,  ``[23:22]`` header scale, ``[21:14]`` header
                    60h        credits, ``[13:12]`` data scale, ``[11:0]``
                               data credits
InitFC2 P, NP, CPL  C0h, D0h,  as InitFC1
                    E0h
UpdateFC P, NP,     80h, 90h,  as InitFC1
CPL                 A0h
==================  =========  ==============================================

The low three bits of an FC type byte carry the virtual channel. Only VC0 is
used, and FC DLLPs for another VC are ignored. Scale fields are sent as zero
and ignored on receive. Any other DLLP with a good CRC (NOP, vendor, the other
PM DLLPs, Data Link Feature) is dropped without an event.

DL states and flow-control initialisation
-----------------------------------------

============  ==================================================  ========================================
State         Sends                                               Leaves when
============  ==================================================  ========================================
DL_Inactive   nothing                                             ``i_link_up`` rises (to DL_Init1)
DL_Init1      InitFC1 P, NP and CPL in that order, one every      an InitFC1 or InitFC2 of each of P, NP
              second cycle, a round every 32 cycles               and CPL has been received (to DL_Init2)
DL_Init2      InitFC2 P, NP and CPL in that order, one every      an InitFC2 or UpdateFC of any type, or
              second cycle, a round every 32 cycles               the first beat of a TLP, is received
                                                                  (to DL_Active)
DL_Active     TLPs, Ack, Nak, UpdateFC                            ``i_link_up`` falls
============  ==================================================  ========================================

Every state goes to DL_Inactive in the cycle after ``i_link_up`` falls.

The partner's credits are recorded from the first InitFC1 or InitFC2 of each
type received in DL_Init1. A field of zero means infinite and sets
``hdr_inf`` or ``data_inf`` in ``o_fc_limit``. InitFC DLLPs received in
DL_Init2 or DL_Active are ignored. In DL_Inactive and DL_Init the limits are
zero and not infinite.

In DL_Init1 and DL_Init2 received TLPs are neither forwarded nor
acknowledged, and received Ack and Nak are ignored. A TLP whose first beat
moves the state from DL_Init2 to DL_Active is handled as in DL_Active.

Transmit path
-------------

Sequence numbers and framing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A TLP takes NEXT_TRANSMIT_SEQ when its first beat is accepted from
``tdy_ord_tx``, and NEXT_TRANSMIT_SEQ then advances modulo 4096. Both start
at 0 when the link comes up, and ACKD_SEQ starts at 4095.

The pipeline shifts the TLP by one DW to make room for the token:

#. Accept. Output beat = ``{i_tx DWs 0 to N - 2, carry}``, where carry is
   the token on the first beat and DW ``N - 1`` of the previous beat
   otherwise.
#. LCRC stage 1 (data term of the beat).
#. LCRC stage 2 (running remainder). The LCRC is inserted in the DW after the
   last TLP DW, and the beat is written to the replay buffer and the output
   FIFO in the same cycle.

When the last input beat has ``end_dw`` of ``N - 2`` or ``N - 1`` (6 or 7 at
256 bits, 14 or 15 at 512), the TLP needs one more output beat than input
beats. The pipeline makes that beat in the following cycle and takes no input
in it. A TLP of up to ``N - 2`` DWs has a single output beat, so at 512 bits
every TLP without data, and a 3 DW write of up to 44 bytes, leaves in one beat.

The output FIFO decouples the pipeline from ``i_mac_tx_ready``. The first
beat of a TLP reaches ``o_mac_tx`` 5 cycles after it is accepted on ``i_tx``
when the FIFO is empty and no DLLP is waiting. The latency is the same at
both widths.

When ``o_tx_ready`` is high
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``o_tx_ready`` is a register. It is high only in DL_Active, and only when the
output FIFO has room for every beat already in the pipeline, the beat that
may be accepted and one more (count + beats in flight + 2 at most the FIFO
depth, 8 at 256 bits and 7 at 512). The spare place is for the extra end
beat, which follows an accepted end beat whatever ``o_tx_ready`` says. Inside
a TLP nothing else lowers it, apart from the single cycle of the extra end
beat. Because ``tdy_ord_tx`` never drops valid inside a TLP and the FIFO
covers the 4-cycle refill latency, the MAC side never sees a gap inside a
TLP. When the rule lets ``o_tx_ready`` rise again, at least ``depth - 2``
beats are held or in flight, and five of them cover the five cycles until the
next accepted beat can leave the FIFO. A depth of 7 is therefore the least
that keeps the MAC side free of gaps.

Between TLPs ``o_tx_ready`` is also low while:

* a replay is requested or running, from the cycle after the Nak or timer
  expiry that requests it,
* ``REPLAY_LINES - 1`` TLPs are unacknowledged (the start table is full),
* the replay buffer has fewer free lines than the largest TLP (1029 DWs plus
  token and LCRC) needs, 129 lines at 256 bits and 65 at 512. When a TLP head
  is waiting on ``i_tx``, the test uses its own ``len_dw`` instead, at the
  cost of a one-cycle bubble.

Output arbitration
~~~~~~~~~~~~~~~~~~

``o_mac_tx`` is a register that loads when it is empty or the MAC takes it.
Inside a TLP it always loads the next FIFO beat. At a packet boundary it
loads, in order of priority:

#. the staged DLLP, if there is one,
#. the first beat of the next TLP from the output FIFO.

One DLLP is staged at a time, and its CRC is computed when it is staged. The
staging order is Nak, then Ack, then InitFC or UpdateFC in type order (P, NP,
CPL). A DLLP is staged only when it is due: a Nak at once, an Ack when the
AckNak timer has expired, an UpdateFC under the rules of the flow-control
section. Each DLLP costs exactly one beat between two TLPs.

Replay buffer
-------------

The replay buffer is one ``tdy_ram_1p`` of ``REPLAY_LINES`` lines of
``BEAT_W`` bits. Every line holds one beat exactly as sent to the MAC, token
and LCRC included, so a replay reads lines and sends them unchanged. A TLP
occupies ``ceil(L / N)`` consecutive lines, wrapping at the end of the RAM. The RAM is
written only while new TLPs leave the pipeline and read only while a replay
runs. The two never overlap, because new TLPs are held during a replay and a
replay starts only when the pipeline is empty.

==================  ============================================================
State               Meaning
==================  ============================================================
allocation pointer  line after the last line reserved, with a wrap bit
start table         first line of each TLP, indexed by its sequence number
                    modulo ``REPLAY_LINES`` (``tdy_ram_1r1w``)
oldest pointer      first line of TLP ACKD_SEQ + 1, or the allocation pointer
                    when nothing is unacknowledged
==================  ============================================================

A TLP reserves all of its lines when its first beat is accepted: its start
line goes into the start table and the allocation pointer moves past its last
line. Free space is always measured from the allocation pointer, never from
the line being written, so lines of a TLP still in the pipeline are never
handed out twice.

The oldest pointer is a registered lookup of the start table at ACKD_SEQ + 1,
so an ACK frees its lines one cycle after it moves ACKD_SEQ. When nothing was
unacknowledged, the lookup is bypassed with the allocation pointer, because
the table entry may be written in the same cycle.

A replay reads from the oldest pointer up to the allocation pointer as it was
when the replay started. The reader knows the TLP boundaries from the length
field of each token it reads back, so the start table only serves the oldest
pointer.

ACK and NAK processing
----------------------

A received Ack or Nak with sequence number ``A`` is valid when
``(A - ACKD_SEQ) mod 4096 <= (SENT_SEQ - ACKD_SEQ) mod 4096``. SENT_SEQ is
the sequence number of the last new TLP whose end beat the MAC has taken from
``o_mac_tx``. It starts at 4095 with ACKD_SEQ and is reset with it. A TLP
that has been accepted from ``tdy_ord_tx`` but is still in the pipeline, the
output FIFO or the output register has not been sent, so an Ack or Nak that
names it is outside the range and cannot purge it. Replayed TLPs do not move
SENT_SEQ, because each was counted when it was first sent.

======================================  =========================================
Case                                    Action
======================================  =========================================
Ack, ``A`` = ACKD_SEQ                   nothing
Ack, ``A`` inside the range, beyond     ACKD_SEQ := ``A``, REPLAY_NUM := 0,
ACKD_SEQ                                replay timer restarts
Nak, ``A`` = ACKD_SEQ                   replay of every unacknowledged TLP
Nak, ``A`` beyond ACKD_SEQ              as the Ack, then replay of the TLPs left
                                        (up to NEXT_TRANSMIT_SEQ - 1), if any
Ack or Nak outside the range            ``UNC_DL_PROTOCOL``, the DLLP is otherwise
                                        ignored
======================================  =========================================

A replay starts when one is requested and the transmit pipeline is empty at a
TLP boundary. It starts at the oldest pointer and ends at the allocation
pointer of that cycle. A request is dropped if nothing is unacknowledged by
then.

* Every replay start increments REPLAY_NUM (2 bits). A start with REPLAY_NUM
  at 3 instead sets it to 0, pulses ``o_retrain_req`` and logs
  ``COR_REPLAY_ROLLOVER``. The replay still runs.
* An Ack during a replay frees lines as usual. The replay does not skip the
  acknowledged TLPs. It runs on to its end, and the partner discards them as
  duplicates and acknowledges them again.
* A Nak during a replay ends the replay after the TLP being read and then
  starts a new one from the oldest pointer. The replay never stops inside a
  TLP.

Replay timer
~~~~~~~~~~~~

The replay timer counts cycles while at least one TLP is unacknowledged and
no replay is requested or running. It restarts from 0 when an Ack or Nak
acknowledges at least one TLP and when a replay ends, and it is held at 0
while nothing is unacknowledged. When it reaches ``i_replay_timer_cycles`` it
logs ``COR_REPLAY_TIMEOUT`` and requests a replay.

Receive path
------------

Received beats run through three register stages (R0 to R2) into ``o_rx``,
so the forwarded beat of a packet leaves 4 cycles after it is presented on
``i_mac_rx``. The delay matches the LCRC engine, so the verdict is known when
the end beat reaches R2. ``o_rx`` carries the beats unchanged: STP token in
DW0, LCRC in the last DW. The latency is the same at both widths, and a beat
is taken in every cycle.

The end DW can be anywhere in a beat, so a whole TLP from token to LCRC can
sit in one beat (up to 16 DWs at 512 bits). Its first beat is then its end
beat, and the sequence compare and the verdict below fall in the same cycle.

TLPs
~~~~

The LCRC runs from R0 with the token's bytes 0 and 1 and the frame CRC nibble
masked off. The sequence number from the token is compared with
NEXT_RCV_SEQ when the first beat reaches R2. At that point every earlier TLP
has had its verdict, so the compare never uses a stale NEXT_RCV_SEQ, even for
back-to-back one-beat TLPs. With ``D = (NEXT_RCV_SEQ - S) mod 4096``:

* ``D`` = 0: expected. Beats are forwarded on ``o_rx``.
* 1 <= ``D`` <= 2048: duplicate. Nothing is forwarded.
* otherwise: out of sequence. Nothing is forwarded.

At the end beat the TLP is classified. ``good`` is a remainder of DEBB20E3h,
``inverted`` a remainder of 0:

==================================  ============================================
End beat                            Action
==================================  ============================================
``err`` and inverted                nullified: dropped, no NAK, no event
``err`` otherwise                   bad TLP
no ``err``, not good                bad TLP
good, expected                      ``ok`` = 1 on ``o_rx``, NEXT_RCV_SEQ
                                    advances, NAK_SCHEDULED clears, an ACK is owed
good, duplicate                     dropped, an ACK is owed at once
good, out of sequence               bad TLP
==================================  ============================================

A bad TLP logs ``COR_BAD_TLP``, and if NAK_SCHEDULED is clear it sets it and
owes a NAK. An expected TLP that ends bad or nullified was forwarded, so it
ends on ``o_rx`` with ``ok`` = 0 and the receivers discard it.

ACK and NAK scheduling
~~~~~~~~~~~~~~~~~~~~~~

Both carry NEXT_RCV_SEQ - 1 at the time they are staged.

* A NAK is staged as soon as it is owed. Staging it clears both the NAK and
  the ACK owed.
* An owed ACK starts the AckNak timer. The ACK is staged when the timer
  reaches ``i_acknak_timer_cycles``, or at once after a duplicate. Staging it
  clears the ACK owed and the timer, so every TLP accepted within one timer
  period shares one ACK.

DLLPs
~~~~~

A DLLP beat is checked in R0: its CRC must match bytes 4 and 5, ``err`` must
be clear and the beat must carry ``eop``. A failing DLLP logs
``COR_BAD_DLLP`` and is dropped. A good DLLP is acted on in R1.
PM_Active_State_Request_L1 pulses ``o_pm_l1_req``, and ``tdy_msg`` answers it.

Flow control
------------

Received credits
~~~~~~~~~~~~~~~~

``o_fc_limit`` gives ``tdy_ord_tx`` the partner's CREDIT_LIMIT of each type.
An UpdateFC in DL_Active updates a field only if the field is finite and the
new value is ahead of the old one by less than half the field range
(``(new - old) mod 256 < 128`` for headers, ``mod 4096 < 2048`` for data).
Any other value would make the credit counts of ``tdy_ord_tx`` inconsistent,
so it is ignored without an event. An UpdateFC of an infinite type is ignored.

Advertised credits
~~~~~~~~~~~~~~~~~~

For every finite field we keep CREDITS_ALLOCATED, starting at the ADV value
and advancing by 1 header and ``data_credits`` data credits per return on
``i_fc_return``. We also keep CREDITS_RECEIVED, advanced for every TLP that
ends with ``ok`` = 1, using the type and length in the header of its first
beat:

============================================  =====  ==============================
Header fmt and type                           Type   Data credits
============================================  =====  ==============================
MWr, Msg, MsgD                                P      ``ceil(Length / 4)`` with data
MRd, MRdLk, IO, Cfg, AtomicOp                 NP     ``ceil(Length / 4)`` with data
Cpl, CplD, CplLk, CplDLk                      CPL    ``ceil(Length / 4)`` with data
============================================  =====  ==============================

Length 0 with data counts as 1024 DWs. The partner can use only the limits
it has been sent, so starvation is judged against the last advertised limits
(those of InitFC until the first UpdateFC), not against CREDITS_ALLOCATED. A
type is starved when the partner has no header credit left (the last
advertised header limit equals CREDITS_RECEIVED) or fewer than 16 data credits
left (the last advertised data limit less CREDITS_RECEIVED, modulo 4096, is
below 16).

UpdateFC carries CREDITS_ALLOCATED of a type (0 in an infinite field). Types
whose two fields are infinite never get an UpdateFC. A finite type gets one:

* at once, when a credit is returned while the type is starved,
* when the UpdateFC timer expires, if credits of the type were returned since
  its last UpdateFC,
* at every fourth expiry of the timer regardless, so a lost UpdateFC is
  repaired without further returns.

A return is judged on the counts of its own cycle, which include every TLP
whose last beat left on ``o_rx`` in an earlier cycle. The immediate UpdateFC
reaches ``o_mac_tx`` within 16 cycles of the return while no Ack, Nak or TLP
holds the output.

The ``fc_starved`` test of ``make unit-dll`` starves P with writes of 1, 41
and 64 DWs (once with payload DWs that read as a MemWr header) and NP with
reads. In some cases a few credits come back before the type starves, which
must not draw an UpdateFC before the timer. The next return must then draw
one in that time, carrying CREDITS_ALLOCATED.

Receive buffer overflow is not checked here, because ``tdy_rxq`` reports it.

Link down
---------

When ``i_link_up`` falls the unit goes to DL_Inactive in the next cycle and
resets NEXT_TRANSMIT_SEQ, ACKD_SEQ, NEXT_RCV_SEQ, REPLAY_NUM, NAK_SCHEDULED,
the replay buffer pointers, the output FIFO, the timers and
all credit counters and limits. Beats in the receive and transmit pipelines
are dropped, so a partial TLP on ``o_rx`` gets no end beat, and ``o_dl_up``
falls. A TLP partly accepted from ``tdy_ord_tx`` is lost with the rest. When
the link comes back, the next beat on ``i_tx`` must be a first beat.

A fall of ``i_link_up`` in DL_Active with ``i_link_down_expected`` low logs
``UNC_SURPRISE_DOWN``.

Peer reads
----------

A peer read that ``tdy_dll`` takes is owed a completion by ``tdy_p2p`` until
the link partner acknowledges it. ``tdy_ord_tx`` marks its first beat with
``i_tx_owe`` and gives its header, and ``tdy_dll_peer`` keeps the read with
its sequence number in a ring of ``PEER_READS`` flip-flop entries, in
sequence order. An entry holds only the fields that the synthesized
completion needs (``tdy_p2p_read_t``: requester ID, 10-bit tag, TC, RO, NS,
Length, byte enables and address bits 6:2), 54 bits instead of the 128-bit
header. The entry is written when the first beat is accepted, so a read in
the LCRC stages, in the output FIFO, in the replay buffer or being replayed
is held alike.

While the link is in DL_Active the entries leave one per cycle from the head
once ACKD_SEQ covers them, that is when ``(S - ACKD_SEQ - 1) mod 4096`` is no
longer less than ``(NEXT_TRANSMIT_SEQ - ACKD_SEQ - 1) mod 4096``. A Nak that acknowledges
part of the reads purges the same way, and the replay that follows changes
nothing in the ring.

In the first cycle out of DL_Active the ring records ACKD_SEQ and the size of
the unacknowledged window, including a TLP accepted in that cycle, and marks
every entry for a walk. The walk starts once no answer for the lost link can
still come (below), takes one entry per cycle, compares it with
the recorded window and reports it on ``o_peer_drop`` if it was still
unacknowledged. A report is the 3 DW MemRd header of the entry's fields
(``tdy_p2p_read_hdr``), with every other header bit zero. An entry whose Ack
arrived before the loss and which had not left yet is passed over.
``i_peer_drop_hold`` stops the walk at an entry to report. ``tdy_ord_tx``
forwards the reports to ``tdy_p2p`` on ``o_peer_np_drop`` (Transmit queues
and arbitration, Discarded peer reads).

``tdy_p2p`` raises ``i_peer_cpl_taken`` with the header in the slot of a
requester port whenever that port has taken a completion of this link
whole, so up to ``PEER_CPLS`` (the port count) arrive in one cycle.
``tdy_dll_peer`` registers each header and compares its requester ID and
10-bit tag with every entry in the next cycle:

* A completion that ends its read (``tdy_cpl_ends``) answers it. The hit is
  marked one cycle later, and a read whose final completion has been taken
  is not reported (Peer-to-peer routing, Target down or contained).
* An earlier split rewrites the entry in the compare cycle, so that it stands
  for the bytes still owed. Byte Count less the bytes the split carried
  (``4 * Length - Lower Address[1:0]``) gives the bytes owed, and the DW after
  the split's last one gives address bits 6:2. Length becomes the DWs owed,
  and the byte enables are all ones except in the last DW, which holds the
  bytes owed modulo 4 (``tdy_p2p_owed``). The answer unit therefore builds
  the Byte Count and Lower Address that the next completion of the read
  would carry.

The walk passes over an answered entry, and it also reads the hits of the
compare stage. A push clears the answered mark and the pending hit of its
slot and wins over a split in the same cycle, so a completion of a read that
has left never changes the read that takes its slot. Because the requester
reuses a tag only after the last completion, a completion never matches a
later read with the same tag.

Completions can still arrive after the loss, because a completion merge of
``tdy_p2p`` may hold the last line of a completion of the lost link until a
slow requester port takes it. ``i_peer_cpl_held`` is set while any merge
holds a completion of this link other than a cut line, and in every cycle
with a completion taken, and a lost link loads no new lines into the merges.
The walk therefore judges no entry until it has seen ``i_peer_cpl_held`` low
in a cycle after the loss cycle. The completion of that flag's last high
cycle is compared in the low cycle and read by the first walk step one cycle
later.
Both inputs come from registers of ``tdy_p2p`` that sample the merges in the
same cycle, so the first sample after the loss reflects merges that already
see the source lost. Without ``P2P_EN`` both are tied low and the ring never
takes a read.

The ring decides only whether a read is answered by ``tdy_p2p``. The room
that a peer read holds in the completion region of its target is kept by
``tdy_rxq_room`` and comes back with every link loss, reported or not, once the
buffer has read out the completion of the old link it was reading (Inbound
receive path, Completion-region room).

``o_peer_free`` is ``PEER_READS`` less the entries held, and 0 from the loss
until the walk ends, so no new peer read joins the ring until every lost one
is reported. ``o_peer_busy`` is set from the loss cycle, while the walk waits
or runs, and two cycles after it, which is when its last report reaches the
held FIFO of ``tdy_p2p``. ``tdy_p2p`` adds it to ``o_busy`` of the port, so
containment stays BUSY until every report has reached the answer unit.
``tdy_ord_tx`` counts the peer reads it has granted but not yet handed over
against it, so the ring never overflows. Other TLPs are never held by it.

The ``tdy_dll`` testbench (``make unit-dll``) marks a third of its TLPs as
peer reads with a random 3 DW or 4 DW MemRd header and tracks each Ack it
drives. A read whose Ack had reached the unit 8 cycles before the loss must
not be reported, a read that no Ack covers must be reported exactly once
with the report header that the testbench builds from its fields, and the
hold input is driven at random. Every read taken has a report of its own, so
a report names its read. Its tests are ``peer_loss`` (thirty link losses in
random traffic), ``peer_partial_ack`` (one Ack for part of the reads, then
the loss), ``peer_replay`` (the loss during the replay after a Nak) and
``peer_full`` (no Acks, so exactly ``PEER_READS`` reads are taken and
the next ones wait for ``o_peer_free``). The testbench also stands in for
``tdy_p2p`` on ``i_peer_cpl_taken``, in a random slot. A read for whose
requester ID and tag it has handed over a completion that ends the read must
not be reported. After a split the testbench computes the owed report from
the split's Length, Byte Count and Lower Address, and the latest split
counts. No report may come before ``i_peer_cpl_held`` has been low in a
cycle after the loss.
``peer_answered`` takes five reads without Acks in six rounds, receives
completions from the partner (the last of two splits and a UR for two of the
reads, one with another tag and one for another requester) and hands them
over in the last four cycles before ``i_link_up`` falls, the matching one 0
to 5 cycles before. Exactly the three unanswered reads must be reported.
``peer_answered_random`` repeats ``peer_loss`` with random hand-overs in
DL_Active. Half of them are for one of the last eight reads taken, and half
are splits, so a few reads are lost after a split. ``peer_answered_late``
takes eight reads without Acks in six rounds and holds ``i_peer_cpl_held``
for 20 to 205 cycles after ``i_link_up`` falls, with two answers in the
first of those cycles, one halfway and one in the last. No read may be reported and
``o_peer_free`` must stay 0 and ``o_peer_busy`` set while the flag is held,
then exactly the four unanswered reads must be reported, with
``o_peer_busy`` set up to two cycles after the last report. In every test
``o_peer_busy`` must be set while DL_Active is down and a read that no Ack
covers has not been reported. ``peer_take_at_loss`` lets the transmitter
start a TLP up to three cycles after ``i_link_up`` falls and moves a single
read over twelve rounds until one of them is taken in the first cycle out of
DL_Active, with the record empty, and that read must be reported.

``peer_split`` takes twelve reads without Acks in six rounds and gives each
read one of these cases, moved to another read every round:

* no completion, or a split for another tag or another requester,
* one split, with Lower Address bits 1:0 of 0 to 3,
* one split that leaves 1 to 4 bytes, so a single DW is owed,
* two splits, or three in consecutive cycles,
* a split of a 4 KB read (Byte Count 0) after 64 to 384 bytes, or after 4
  or 2048 bytes, which leaves 1023 or 512 DWs,
* a split followed by its final completion or by a UR, or a single final
  completion.

The reads carry 3 DW and 4 DW headers with various TC, RO and NS values.
The completions are handed over well before the loss, in its last cycles,
or partly while ``i_peer_cpl_held`` is held after it. The three answered
reads must not be reported, and the other nine must be reported exactly
once. The six reads left owed by a split must be reported with the header
that the read's own byte range gives, which checks the testbench's model
as well. The test first checks that model against worked cases.

Error events
------------

``o_err_evt`` carries one-cycle pulses in the ``tdy_pkg`` bit positions, with
``hdr_valid`` and ``advisory`` at 0. Two events of one kind in one cycle
give one pulse.

=========================  =================================================
Bit                        Cause
=========================  =================================================
``COR_BAD_TLP``            LCRC error, ``err`` without inverted LCRC, or out of
                           sequence
``COR_BAD_DLLP``           DLLP CRC error, ``err`` or missing ``eop``
``COR_REPLAY_TIMEOUT``     replay timer expiry
``COR_REPLAY_ROLLOVER``    replay started with REPLAY_NUM at 3
``UNC_DL_PROTOCOL``        Ack or Nak outside the valid range
``UNC_SURPRISE_DOWN``      link loss in DL_Active, not expected
=========================  =================================================

Throughput
----------

Both directions move one beat per cycle at either width. On transmit the
only bubbles the link layer adds are the extra end beat of a TLP whose last
input beat has ``end_dw`` of ``N - 2`` or ``N - 1`` (which costs an input
cycle, not an output cycle), one beat per DLLP, and one input cycle per TLP
while the replay buffer has less room than the largest TLP. A 256-byte MemWr
with a 3-DW header is 67 DWs, 9 input beats and 9 output beats at 256 bits,
and 5 input and 5 output beats at 512. The receive side takes a beat in every
cycle.

CRC engines
-----------

``tdy_crc32`` keeps the running CRC-32 remainder of a packet fed as beats.

================  =====  ======================================================
Port              Dir    Use
================  =====  ======================================================
``i_valid``       in     beat present
``i_start``       in     first beat of a packet, the remainder restarts
``i_data``        in     beat, first byte in bits 7:0
``i_dwords``      in     leading DWs of the beat covered, 0 to ``DWORDS``
``o_state``       out    reflected remainder after the beat of two cycles back
================  =====  ======================================================

``SKIP_BYTES`` leading bytes of a start beat are left out of the CRC, which
is how the link layer skips bytes 0 and 1 of the STP token. A beat with
``i_dwords`` = 0 leaves the remainder unchanged. The LCRC to send is
``~o_state``. ``tdy_crc16`` maps the four DLLP content bytes to the two CRC
bytes as sent, in one combinational step.

The first stage reduces the masked beat to a 32-bit data term, and the second
moves the running remainder over the covered DWs and adds the data term
walked back over the uncovered ones. At ``DWORDS`` = 16 the first stage is the
longer one, and both stages close at 320 MHz at the slow corner with more
than half the period to spare, so the engine has two stages at both widths.

Relation to the replay models
-----------------------------

The replay rules above follow the rules of the replay protocol models (the
message model and the pipeline model, described in the replay protocol
models note). Every receive and transmit rule there is implemented as
stated, with these points of detail:

* The start table has ``REPLAY_LINES`` entries (512), so at most 511 TLPs
  are unacknowledged, one fewer than the table has entries as in the models.
  The window stays far below half of the sequence space, which is the
  condition the models rely on.
* The valid range of an Ack or Nak ends at SENT_SEQ, the last new TLP the
  MAC has taken, rather than at NEXT_TRANSMIT_SEQ - 1. In the models a TLP
  leaves in the step that numbers it, so the two agree there. The
  ``ack_unsent`` test sends an Ack for a TLP held in the pipeline by the MAC
  and expects ``UNC_DL_PROTOCOL`` with nothing purged.
* ACK and NAK take NEXT_RCV_SEQ - 1 when they are staged, at most one DLLP
  and one TLP beat before they leave. A TLP accepted in between owes a new
  ACK, so nothing is lost.
* An out-of-sequence TLP with a good LCRC logs ``COR_BAD_TLP`` as well as
  drawing the NAK. The models only name the error for a bad LCRC.
* The Nak or timer expiry that requests a replay is part of the ready
  decision of the same cycle, so no first beat is accepted in the cycle
  after the request (transmit rule 5), even though ``o_tx_ready`` is a
  register.
* A Nak during a replay stops the reads after the end beat of the TLP being
  read. The reader sees that end beat one cycle after issuing its read, so
  no line of the next TLP has been read yet (transmit rule 9).

Each counterexample of the models is a case for the ``tdy_dll`` testbench.
Link down, flow control and the DLLP priority are outside the models and are
covered by simulation only.

Assertions
----------

The RTL checks:

* the replay buffer is never written while a replay runs,
* ACKD_SEQ only moves within the valid range,
* SENT_SEQ never passes the last accepted TLP (NEXT_TRANSMIT_SEQ - 1),
* ``o_mac_tx_valid`` never drops inside a packet while the link is up,
* a beat on ``o_rx`` always belongs to a TLP whose sequence number was
  NEXT_RCV_SEQ when its first beat was checked,
* the output FIFO never overflows, and holds the next beat whenever a TLP is
  being sent,
* an end beat on ``i_mac_rx`` and ``i_tx`` has ``end_dw`` below ``N``, and
  the bits above the beat on ``o_mac_tx`` and ``o_rx`` are zero,
* a DLLP is loaded only at a packet boundary, and a nullified TLP neither
  is accepted nor counts as bad,
* one DLLP is staged at a time, and DL_Init2 is held only with an InitFC of
  every type received,
* a replayed TLP reads back a line count of 1 to 129 (65 at 512 bits),
* the peer read ring never overflows, takes a read only with room, only in
  DL_Active or the cycle after, and never during a walk,
* every completion taken comes with ``i_peer_cpl_held`` set
  (``a_cpl_held``), ``o_peer_free`` is 0 during a walk
  (``a_free_closed_in_walk``), and no entry is reported that an unpipelined
  compare of every completion marks answered, while every entry in the lost
  window that it leaves unanswered is reported (``a_answered_not_reported``,
  ``a_unanswered_judged_owed``), with the bytes that the same compare leaves
  owed (``a_report_owed``).

Self-check
----------

``dv/unit/dll_self`` holds two small testbenches of our own. The full
``tdy_dll`` testbench is written separately from this specification. Both
are built at each width (``DWORDS`` 8 and 16, ``BEAT_W`` 256 and 512), and
``tb_loop`` also with a 4 KB replay buffer.

* ``tb_crc`` compares ``tdy_crc32`` and ``tdy_crc16`` with bit-serial
  references in the non-reflected form, for random TLPs of 3 to 300 DWs fed
  as beats with random gaps, both as transmitter (LCRC from the state) and
  as receiver (remainders DEBB20E3h and 0).
* ``tb_loop`` connects two ``tdy_dll`` instances MAC to MAC and sends a
  random stream of MWr, MRd and CplD TLPs each way under the partner's
  credits. Every TLP must arrive exactly once and in order, and every TLP
  must go on the wire once as a new TLP. Plusargs set the MAC ready rate and
  inject corrupted TLPs and DLLPs, nullified TLPs and lost TLPs and DLLPs.
  The DWs above the beat on ``i_tx`` and ``i_mac_rx`` carry random data, and
  the bits above the beat on ``o_mac_tx`` and ``o_rx`` must be zero.
* ``+blackout`` drops every Ack and Nak from one side for that many cycles,
  so the other side fills its replay buffer and its timer replays it. The
  longest run of replayed TLPs on the wire must leave less room than the
  largest TLP of the run. ``+tlps=4500`` runs the sequence numbers past 4095.
* A run ends with two link losses, one unexpected and one requested.

