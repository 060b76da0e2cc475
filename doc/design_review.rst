Design review
=============

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan, and who worked concrete cases through it. A second
reading of the plan added the cases S1 to S6, a review of the design added
D1 to D8, a review of the later design added D9 to D11, and a review of
the coverage and sign-off work added D12 to D15, a top-level test of
reads behind a port that stopped answering added D16, and a review of the
plan for x8 port pairs added X1 to X3. Each finding
below was accepted, and the plan and this specification carry its fix. The last column names the test or run that
covers the finding, or says that none does yet.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - ACKD_SEQ is 99 and TLPs 100 to 103 are unacknowledged when TLP 100 is
       corrupted. The endpoint sends NAK 99, which lay outside the window as
       first drawn, so one bit error was logged as a fatal data link protocol
       error and contained a healthy port. A repeated ACK after a replay hit
       the same rule.
     - high
     - An ACK or NAK is valid from ACKD_SEQ to NEXT_TRANSMIT_SEQ - 1 modulo
       4096. An ACK at ACKD_SEQ does nothing, and a NAK at ACKD_SEQ replays
       everything unacknowledged.
     - rumur ``dll_msg.m`` (variant OLD_RULE must fail); ``tdy_dll`` tests
       ``r1_at_ackd``, ``r1_outside``, ``nak_outside``; top-level
       ``link_err``
   * - R2
     - Without 10-bit tags an entry times out and is reused four times, so its
       tag is live again. The late completion of the timed-out read matches
       and returns stale data with OKAY. With 10-bit tags, generations 0 to 3
       gave the forbidden Tag[9:8] = 00b.
     - high
     - A timed-out entry is quarantined for a further timeout interval or until
       a flush. Generations run 4 to 15 with 10-bit tags. The generation check
       stays as a second guard.
     - ``tag_cpl`` unit test (late completion after a timeout, both tag
       modes, entry reused at once); top-level ``late_cpl``; bounded tag
       proof in ``formal/tag`` (depth 20)
   * - R3
     - A dropped ACK makes the endpoint replay TLPs into a full P region. The
       check stage tested the duplicate for overflow before the link layer's
       verdict and logged a fatal receiver overflow. A corrupted header that
       looked malformed was logged likewise before its LCRC failed.
     - high
     - The check stage holds its results to the end beat and acts only on TLPs
       the link layer accepts. The link layer rejects duplicates and
       out-of-sequence TLPs on the first beat.
     - ``tdy_dll`` test ``duplicate``; ``rx`` unit test ``lcrc_bad`` (nothing
       logged for ok = 0); top-level ``link_err`` and ``dma_rx_full``
       (replays into full receive regions, no error logged)
   * - R4
     - With the P region full, a replayed duplicate was written at the write
       pointer over the oldest committed TLP and then rewound. The victim went
       to AXI with the duplicate's bytes.
     - high
     - The receive buffer writes only into free lines. A TLP without room is
       not written, and is a receiver overflow only if the link layer accepts
       it.
     - ``rx`` unit tests ``overflow`` and ``overflow_fence``, and
       ``retrain_1`` and ``retrain_40``, which refill the regions right after
       the erase at link loss; receive-buffer assertion that committed lines
       are never written; top-level ``dma_rx_full`` (every byte checked in
       memory)
   * - R5
     - An error at containment severity in the check stage reached the fence
       through two register stages, so a one-beat MemWr right behind the bad
       TLP committed and reached memory.
     - high
     - The check stage closes its own fence on the cycle it accepts the
       triggering TLP, from local copies of the enables, mask and severity.
       Errors found in the completion unit fence at detection.
     - ``rx`` unit tests ``fence_0`` to ``fence_2`` (ERR_FATAL, malformed and
       poisoned TLP, each followed at once by a one-beat MemWr); the fence
       invariant assertions of the check stage, on in every test; ``dpc``
       unit test (fence close at T + 1, release only when the flush is
       over). The formal fence proof is not written
   * - R6
     - A drive writes data with RO on one AWID, then a queue entry without RO
       on another. The entry became visible first. AXI4 orders same-ID writes
       to different addresses only in their B responses.
     - high
     - Every posted write of a port uses one AWID. Ordered write observation
       is an integration requirement, and a strict mode makes each write
       without RO wait for earlier B responses.
     - ``inb`` unit test ``strict`` (no first burst of a write without RO
       leaves before every earlier B) and the one-AWID check of every
       ``inb`` test; top-level ``dma_prodcons_ro`` and ``dma_strict``
   * - R7
     - A NIC with IDO writes a packet, then returns an IDO completion. The
       completion was compared on the root port's ID, matched no write and
       passed the NIC's own write.
     - high
     - An IDO completion waits for earlier scoreboard writes whose requester
       ID equals its Completer ID.
     - ``rx`` unit tests ``ido_completion`` and ``ido_read``; ``inb`` unit test
       ``tb_ord_ido``; top-level ``dma_prodcons_ido``
   * - R8
     - Peer reads from port 0 were queued in port 1's transmit NP queue when
       port 1 was contained. The flush discarded them without a completion.
       The same holds for a read that port 1's link layer has taken and the
       link partner has not acknowledged when the link is lost.
     - high
     - The flush answers each queued or granted peer request with a UR
       completion, or the containment completion status, through the peer
       router. The link layer keeps the header of every peer read until its
       Ack and reports the unacknowledged ones when the link leaves
       DL_Active. A read the partner has acknowledged is the device's to
       answer.
     - ``p2p`` unit test; ``ord_tx`` unit test; ``tdy_dll`` tests
       ``peer_loss``, ``peer_partial_ack``, ``peer_replay`` and
       ``peer_full``; top-level ``p2p_r8``, ``p2p_stall`` and
       ``p2p_linkdown``
   * - R9
     - Port 0 stops returning credits with its link up. Its posted FIFO fills,
       the next write burst for it cannot drain, and the in-order W channel
       stalls CPU writes to ports 1 to 3 without a time bound. Reads holding
       AR for a tag did the same.
     - high
     - A per-port transmit progress timer with a programmable limit logs a
       fatal transmit-stall error and flushes the port. Reads waiting for a
       tag wait in the tracker, not on AR. When containment is enabled the
       stall triggers it, and the contained port empties its queues and
       answers every request at once, so it holds no W beat, tracker entry
       or B slot. Its inbound path finishes the bursts already issued and
       takes every R beat, so it holds no AXI manager either. With
       containment off a port holds at most 96 read tracker entries and
       every port keeps 32 of its own, and a read past its port's share is
       answered SLVERR at once without holding AR.
     - ``ord_tx`` unit test (stall timer and flush); top-level ``stall``
       (other ports resume within the limit); ``dpc`` unit test (stall
       flush with and without containment); ``axi_out`` unit test of the
       port share (a port that stops answering, reads past its share
       refused in ID order, reads to the others keep flowing); top-level
       ``rd_tracker_share``
   * - R10
     - At 90 % a port read its 256-byte write from the single-port receive
       buffer at half rate, so two ports on one manager needed 14 of every
       12.6 W cycles.
     - high
     - Each write burst is staged whole and AW is granted only for a staged
       burst, so W beats run back to back.
     - ``inb`` unit tests ``throughput_burst256`` and ``throughput_burst512``
       (two ports on one manager, 200-cycle latency); top-level
       ``dma_wr_tput`` (all four ports)
   * - R11
     - A stream of one-beat TLPs needs nearly one buffer write per cycle,
       which a rule of one write every other cycle did not allow.
     - medium
     - Writes always win the receive buffer, reads take the remaining cycles,
       and small-TLP rate is bounded by credits.
     - ``rx`` unit test ``small_stream`` (one-beat TLPs at one per cycle);
       top-level ``dma_rx_full`` (200 one-DW writes into full regions)
   * - R12
     - A TLP nullified by a cut-through switch drew a NAK and a Bad TLP error.
     - medium
     - The link layer drops a nullified TLP silently.
     - ``tdy_dll`` test ``nullified``; ``dll_self`` loopback with nullified
       TLPs
   * - S1
     - A device writes a buffer to host memory, then a doorbell to a peer on
       another port. The host write waits 500 cycles for its B while the
       doorbell goes at once, and the peer reads the buffer through the other
       manager before the write lands.
     - high
     - A peer posted write without RO waits until every earlier host write of
       its port has its B response, as an MSI does.
     - ``rx`` unit test ``peer_write``; top-level ``p2p_s1``
   * - S2
     - An endpoint keeps its link up but stops sending ACKs. The replay buffer
       fills with credits left, replays roll over and retrain, and the stall
       timer, which timed only credit and MAC waits, never fires. CPU writes
       to the other ports hang.
     - high
     - The transmit progress timer times every P, NP and CPL head whatever the
       cause of its wait, and restarts only when a TLP leaves the queue.
     - top-level ``stall`` (an endpoint that stops acknowledging); ``ord_tx``
       unit test
   * - S3
     - A 512-byte read ends with SLVERR on a poisoned first split. Its entry is
       free at once and reused four times with 8-bit tags, and the late second
       split matches the fourth reuse and returns another device's data with
       OKAY.
     - high
     - Every entry whose request ends before its last byte arrived is
       quarantined, whatever the reason.
     - ``tag_cpl`` unit test (late split after a poisoned first split, entry
       reused four times); top-level ``late_cpl``
   * - S4
     - Reads hold all 64 tags of a port whose device stopped completing. A
       configuration write for that port needs a tag and holds the AXI write
       path, so writes to the other ports stall for up to two timeout
       intervals.
     - high
     - Non-posted writes wait for a tag in a per-port queue outside the W
       path, under the transmit stall limit, and are answered SLVERR when it
       expires.
     - top-level ``stall`` (configuration write behind 64 held tags);
       ``axi_out`` unit test of the wait limit
   * - S5
     - A device writes data, sends its last MSI, then writes a stopped flag.
       The MSI is held for the data write's B while the flag write goes
       ahead, and the driver frees the vector before the old MSI arrives.
     - high
     - A posted write without RO does not pass a held MSI. It waits until the
       MSI has been issued on the port's AWID, or for its B in strict mode.
     - ``msg`` unit tests ``msi_order``, ``msi_strict`` and ``msi_wrap``, and
       ``tb_msg_ord`` (``tdy_ord_rx`` with ``tdy_msg``: no write without RO
       passes an MSI before its AW, or its B in strict mode); ``rx`` unit test
       ``msi_hold``; top-level ``msi_4k`` (flag write behind an MSI behind
       4 KB, both write-ordering modes) and ``msi_multi``
   * - S6
     - The block alone is reset while the MAC keeps the link up. The port
       starts flow-control initialisation against an endpoint still in
       DL_Active, which sends no InitFC, and the port never comes up.
     - high
     - After reset the port holds the link disable request until the MAC
       reports the link down, then starts afresh on the next link up.
     - top-level ``block_reset``; ``ctl`` unit test (disable held after reset
       until link down)
   * - D1
     - Software clears the logged error in the cycle in which a new unmasked
       error reaches ``tdy_err``. The log was judged taken in that cycle and
       free after it, so the new error's header was lost. A masked error that
       set the bit of an earlier, cleared log likewise made the stale log look
       held, and the next unmasked error lost its header.
     - medium
     - ``tdy_err`` keeps a flag for the held log, set by the error it records
       and cleared only by software clearing that error's bit, with the clear
       applied before a new error of the same cycle.
     - ``ctl`` unit test (two slots in one cycle and in two cycles running,
       both orders; clear in the cycle of a new error; masked repeat)
   * - D2
     - Host reads of a port wait for AXI data with a latency longer than a
       retrain, and the link is lost four times in a row. A two-bit link epoch
       on each request comes round to the value the reads were marked with,
       so their completions leave on the fifth link.
     - high
     - Every request queued in the read path is marked dead in the cycle the
       port goes down or is contained: each request queue counts its oldest
       dead entries, and the plan stages of the completion builder carry a
       dead bit. Nothing compares a counter that can wrap.
     - ``inb_rd`` unit test, phase lost-link reads (2,200-cycle AXI latency,
       four link losses and one containment, reads outstanding at each);
       assertions ``a_no_ar_when_dead`` and ``a_dead_no_cpl``
   * - D3
     - A peer read waits at a port whose target has no credits while 100,000
       posted TLPs pass it. The 16-bit stamp comparison of the read behind it
       wraps after 32,767 of them, so when the target frees the read is judged
       against a wrapped retirement pointer and waits until the pointer comes
       round again, or for ever if no more posted TLPs arrive.
     - medium
     - A waiting NP or CPL head latches "every earlier posted TLP retired" and
       "issued" while the stamp is in range and keeps them until it leaves.
       Entries still queued in ``tdy_rxq`` behind such a head are covered by
       D8.
     - ``rx`` unit test ``held_read_many_posted``; assertions
       ``a_np_retired_exact`` and ``a_cpl_retired_exact`` against posted
       counts that never wrap
   * - D4
     - A device sends the completion of a peer read before its Ack, and the
       link is lost in between. ``tdy_dll`` reports the read and ``tdy_p2p``
       answers it too, so the requester gets a second completion (UR or CA)
       for the tag and may match it to a later request that reuses the tag.
     - high
     - ``tdy_port_rx`` flags a peer-routed completion when the receive
       ordering takes its first line in DL_Active, after which it is always
       delivered. ``tdy_dll_peer`` marks the read with that requester ID and
       tag answered and does not report it. A completion handed over in the
       last DL_Active cycle is seen by the first walk step.
     - ``tdy_dll`` tests ``peer_answered`` and ``peer_answered_random``,
       assertion ``a_answered_not_reported``; top-level ``p2p_cpl_ack_loss``
       (the endpoint holds its Ack, link lost 0 to 300 cycles after the
       completion left it)
   * - D5
     - A configuration request gets CRS and its retry is scheduled, but the
       transmit register is busy. The request times out and is answered, and
       the entry goes to quarantine with its retry still pending. The retry
       is sent afterwards, and its completion can come back when the tag
       belongs to a new request.
     - high
     - An end, a timeout or a new CRS event of an entry drops its pending
       retry in ``tdy_tag``.
     - ``make formal`` task ``tag/retry`` (bounded, depth 16; it failed at
       step 14 before the fix); assertions ``a_retry_pending`` and
       ``a_retry_send_pending``
   * - D6
     - The inbound write and read paths of a port both log an error in one
       cycle and again in the next. ``tdy_inb`` passed one event per cycle
       and added the later read event's bits to a held event without its
       header, so the header log could hold another TLP's header for the
       port's first error.
     - medium
     - The two paths are separate ``tdy_err`` sources (slots 6 and 8), each
       with its own registered event.
     - ``ctl`` unit test (two slots in one cycle and in two cycles running,
       both orders)
   * - D7
     - A CPU write to a port is split into several MemWr TLPs, and a read of
       the same bytes has its AR taken while the write's W beats still
       arrive. The read left on the link between the write's TLPs and
       returned partly old data.
     - medium
     - A read to a port waits at the splitter while an earlier write to that
       port has TLPs still to queue. The interface specification states the
       rule and what a manager must not do because of it.
     - top-level ``meet_cpu_wr_rd``; ``axi_out`` unit test
       ``test_read_after_write``
   * - D8
     - Reads and completions wait at targets without credits, with more of
       each queued in ``tdy_rxq`` behind them, while 70,016 posted writes
       pass. The queued ones reach the head with 16-bit stamps that read as
       ahead of the retirement pointer, and wait until it comes round again,
       or for ever if no posted TLP follows.
     - medium
     - ``tdy_rxq`` counts per NP and CPL queue the TLPs from the head that
       the retirement and the issue pointer have passed, one stamp
       comparison per cycle on the first TLP not yet counted, and hands the
       head to ``tdy_ord_rx`` with both marks. Nothing compares a stamp that
       can have aged.
     - ``rx`` unit test ``held_many_posted`` (8-bit stamps, three reads and
       three completions, released with no posted TLP after them);
       assertions ``a_retired_in_range``, ``a_retired_sound`` and
       ``a_retired_prompt`` against posted counts that never wrap
   * - D9
     - One endpoint sends MemRd of 64 bytes, each one AXI burst, behind a
       long AXI read latency. The port stopped at 34 ARs outstanding against
       the 128 of the requirements, because the completion builder's request
       queue held 32 requests and its plan stages two more. With 512-byte
       reads of one burst the 8 KB read-return buffer stopped it at 16.
     - medium
     - The request queue has one entry per read slot (128, in a RAM) and the
       read-return buffer holds 128 bursts of 512 bytes (64 KB), so the
       slots, ARIDs, buffer lines and queue entries each hold 128 bursts
       whatever the split (Inbound writes and reads, Outstanding reads).
     - ``inb_rd`` unit test, outstanding phases (64-byte and 512-byte reads
       of one burst, 512-byte reads in 64-byte bursts, 3,000-cycle
       latency: 128 ARs outstanding at once, completions in request order)
   * - D10
     - Port 1's transmit side is held by withheld credits while its device
       sends 512-byte peer reads to port 2, whose completion region is
       nearly full of completions of the port's own reads. The peer
       completions have no room reserved, wait in port 2's region for port 1
       and overflow it, so a healthy port logs a receiver overflow and the
       peer reads lose completions.
     - high
     - Own reads and peer reads reserve the worst case of their completions
       (two lines per 64-byte block) from one pool of 129 completion-region
       lines. A peer read goes to its target only while the pool has room and
       one of 16 slots is free, and waits in ``tdy_p2p`` otherwise. Its room
       comes back when its final completion leaves the buffer, at its drop
       report, at a link loss, or after two completion-timeout periods
       counted while no peer completion is held.
     - ``rx`` unit test ``tb_room``; assertions ``a_pool_bound`` and
       ``a_peer_sum``; top-level ``p2p_cpl_region``
   * - D11
     - With containment off, port 1 stops answering reads. It holds its 96
       read splits, and 160 more reads with the IDs of the held ones are
       refused. Each refused read took a tracker entry and kept it until the
       held reads of its ID ended, so after about 48 of them the entries for
       reads without a TLP were full and AR stopped for every port until the
       completion timeout. The other ports kept 9.4 % of their baseline read
       throughput.
     - high
     - A refused read whose ID has an entry in the tracker is a record of
       ID and beat count in a refusal queue of 256, queued behind the newest
       entry of its ID. That entry is streamed again for each record behind
       it before it leaves. The outbound path specification states the
       bound.
     - top-level ``rd_tracker_share`` (both builds, seeds 1 to 5);
       ``axi_out`` unit test ``test_port_share`` (280 refused reads behind
       held IDs); refusal queue assertions ``a_records_kept``,
       ``a_pop_owner`` and ``a_push_free``
   * - D12
     - A port stops answering with 96 reads held, and refused reads queue
       behind them. The refusal queue kept its per-ID head, tail and newest
       entry tables and its record links in flip-flops read by index, and a
       9-bit count for each of the 240 tracker entries, updated every cycle.
       In the layout build that was 102,858 cells and 15,307 flip-flops for a
       structure used only while a port is stuck, and the unit took 136
       minutes of ABC in synthesis.
     - medium
     - The tables and links sit behind ``tdy_ram_1r1w``, each read a cycle
       ahead of its use. The counts are replaced by one waiting flag per
       tracker entry, set by a push and cleared when the next record at the
       head of the ID's queue belongs to a later entry. Behaviour and bound
       are unchanged. The unit now has 47,003 cells and 7,545 flip-flops
       (``make pnr-synth PNR_UNIT=u_axi_out.u_rd.u_refq``).
     - ``axi_out`` unit test (cycle-identical output); top-level
       ``rd_tracker_share`` (both builds, seeds 1 to 5); assertions
       ``a_waiting``, ``a_queue_order`` and the RAM ``a_*_written`` checks
   * - D13
     - An AtomicOp (3 DW header with data) is refused as UR and is the first
       error. HDR_LOG3 held its first data DW, while the register map gives
       HDR_LOGi as header DW i.
     - low
     - ``tdy_err`` clears DW 3 of the log for Fmt 000b and 010b, so every
       source of a header log follows one rule.
     - top-level ``rx_unsupported`` (both builds); ``ctl`` unit test
   * - D14
     - A MemWr behind an End-End prefix whose bit 15 is set, where DW0 of a
       header has TD. The check stage took that bit as TD, checked a digest
       the TLP does not have and logged UNC_ECRC instead of UNC_MALFORMED.
     - low
     - The ECRC check leaves out a TLP that starts with a prefix, so it is
       logged as malformed.
     - top-level ``dma_prefix_td``, ``dma_malformed`` (every port)
   * - D15
     - Each port's link layer kept the whole 128-bit header of every
       unacknowledged peer read, about 4,700 flip-flop bits over four ports,
       of which the synthesized completion uses a few fields.
     - low
     - ``tdy_dll_peer`` keeps the 54-bit peer read record of ``tdy_p2p_pkg``
       and rebuilds the header from it, as the transmit queue already does.
     - ``dll`` and ``dll_self`` unit tests; top-level ``p2p_cpl_ack_loss``,
       ``p2p_cpl_held_loss``, ``p2p_rd_linkdown``, ``meet_peer_ack``
   * - D16
     - Port 1's endpoint drops every memory read. A read to port 0 with the
       same AXI ID as reads held at port 1 has its data but waits on R behind
       them, so it keeps its completion-buffer lines. The buffer freed lines
       from its tail only, so once its head came round to those lines, port 0
       allocated nothing for any ID until port 1's reads timed out, and with
       completion timeout disabled it hung.
     - high
     - ``tdy_tag_lines`` keeps the busy bit of every line and picks the first
       free range of the request's size at or after a start pointer, wherever
       the busy lines are. The pick is registered and made one cycle ahead,
       so one request can still be allocated every cycle.
     - top-level ``imm_behind_held``; ``tag_cpl`` unit test (three reads held
       while 200 pass them, against the testbench's own busy bits); assertion
       ``a_pick_when_room``
   * - X1
     - Pair 0 runs as one x8 link and a device reads a 16-byte descriptor.
       The 9-DW completion ends in the upper half of the 512-bit beat, so its
       end must be marked on port 1's transmit eop and end, but port 1 was
       held in reset with its markers at their reset values. The device never
       got the packet, replays rolled over and the transmit stall timer
       contained a healthy port. On receive, DW8 to DW15 came in through port
       1's logic in reset as zero, so every TLP longer than 8 DWs failed its
       LCRC.
     - high
     - The lane mux of a pair sits in ``tdy_rc``, outside the odd port's
       reset. In x8 mode it drives the odd port's transmit data, eop, end,
       valid and err from the even port's beat and takes the odd port's
       receive data, eop and end into it. Only the odd port's link request
       outputs keep their reset values.
     - none yet: the x8 mode of a pair is not built. The 512-bit datapath
       it needs is built, and the ``mac`` and ``mac_pack`` unit tests cover
       ends in both halves of its beat.
   * - X2
     - MRRS 512 reads at 85 % of a x8 link need 13.2 KB in flight. With
       64-byte AXI bursts that is 206 AXI reads in flight, against 128 per
       port, which caps a x8 port at about 24 bytes per cycle of payload.
     - high
     - The 64 KB read-return buffer covers the bytes in flight. The x8 read
       target holds with a maximum AXI burst of 128 bytes or more (103 reads
       in flight), and the interface specification states the bound at
       64-byte bursts.
     - none yet: the x8 mode and its read throughput test are not built.
   * - X3
     - A CPU reads 4 KB from a device behind a x8 port that splits
       completions at the 64-byte RCB. Each 84-byte completion takes two
       512-bit beats but 1.71 cycles of wire, so 64 completions need 128
       beats in 109 cycles, and the receive interface has no backpressure.
       Back-to-back 64-byte writes do the same. The replay figure also left
       out the padding of 512-bit lines (about 580 cycles of Ack round trip
       at 32 KB, not 660).
     - medium
     - A beat keeps one packet start. The x8 MAC holds a receive FIFO, and
       the interface specification states the rule, the packet sizes that
       outrun it and the FIFO depth the worst case needs.
     - none yet: the x8 MAC model and its FIFO are not built.
