Tody-RC interface
=================

Tody-RC is one synchronous block. Every port is sampled on the rising edge of
``i_clk`` (320 MHz in the reference flow), and ``i_rst_n`` is a synchronous,
active-low reset of the whole block. There is no other clock and no clock
domain crossing inside the block. The MACs, link training and line coding are
outside it.

Parameters
----------

=====================  =======  ==================================================
Parameter              Default  Meaning
=====================  =======  ==================================================
``NUM_PORTS``          4        Root ports (2 in the layout build)
``S_ID_W``             8        AXI ID width of the subordinate
``P2P_EN``             1        Peer-to-peer routing and ACS
``ECRC_EN``            1        ECRC checking and generation
``HOTPLUG_EN``         1        Slot registers with presence and link-state change
``REPLAY_BYTES``       16384    Replay buffer of each odd port
``RXQ_BYTES``          16384    Receive buffer of each odd port
``REPLAY_WIDE_BYTES``  32768    Replay buffer of each even port
``RXQ_WIDE_BYTES``     32768    Receive buffer of each even port
``RDBUF_BYTES``        65536    Inbound read-return buffer per port
``CBUF_BYTES``         4096     Completion buffer per port
``PFIFO_BYTES``        2048     Transmit posted FIFO per port
``STAGE_BYTES``        1024     Inbound write staging buffer per port
=====================  =======  ==================================================

The reduced build sets ``P2P_EN``, ``ECRC_EN`` and ``HOTPLUG_EN`` to 0. The
ports are the same in every build. The layout build sets ``NUM_PORTS`` to 2,
and both replay buffers and the read-return buffer to 4 KB.

The even ports (0 and 2) have a 512-bit link datapath behind their 256-bit
MAC interfaces, sized for a x8 link, and the odd ports a 256-bit one. An even
port joins two MAC beats of a packet into one beat on receive and splits each
beat in two on transmit, which adds one cycle of latency in each direction.
The even ports advertise larger receive credits (see the link layer
specification). The MAC interface and its rules are the same for every port.

Ports
-----

Clock, reset and tick
~~~~~~~~~~~~~~~~~~~~~

==============  =====  =====  ===========================================================
Port            Dir    Width  Meaning
==============  =====  =====  ===========================================================
``i_clk``       in     1      Block clock
``i_rst_n``     in     1      Synchronous reset, active low
``i_tick_1us``  in     1      One-cycle pulse every microsecond, times every interval
                              programmed in microseconds
==============  =====  =====  ===========================================================

AXI4 subordinate
~~~~~~~~~~~~~~~~

The subordinate takes CPU MMIO and ECAM accesses. It follows AXI4 with the
usual signal set, prefixed ``i_s_`` for inputs and ``o_s_`` for outputs.

=============================================  ======  ==========  ==================================================
Signals                                        Dir     Width       Notes
=============================================  ======  ==========  ==================================================
``awid``, ``arid``                             in      ``S_ID_W``
``bid``, ``rid``                               out     ``S_ID_W``
``awaddr``, ``araddr``                         in      64
``awlen``, ``arlen``                           in      8           up to 256 beats, never past 4 KB
``awsize``, ``arsize``                         in      3           1 to 64 bytes
``awburst``, ``arburst``                       in      2           INCR; FIXED of one beat; others get SLVERR
``awlock``, ``arlock``                         in      1           exclusive access is not supported, answered OKAY
``awcache``, ``arcache``                       in      4           ignored
``awprot``, ``arprot``                         in      3           ignored
``awvalid``, ``wvalid``, ``arvalid``           in      1           handshakes
``awready``, ``wready``, ``arready``           out     1           handshakes
``bvalid``, ``rvalid``                         out     1           handshakes
``bready``, ``rready``                         in      1           handshakes
``wdata``                                      in      512
``rdata``                                      out     512
``wstrb``                                      in      64          any pattern, holes included
``wlast``                                      in      1
``rlast``                                      out     1
``bresp``, ``rresp``                           out     2           OKAY, SLVERR or DECERR
=============================================  ======  ==========  ==================================================

AXI4 managers
~~~~~~~~~~~~~

Two managers carry inbound DMA and MSI writes and DMA reads. Manager 0 serves
ports 0 and 1 and manager 1 serves ports 2 and 3. Each signal is a packed
array of two, prefixed ``o_m_`` and ``i_m_``.

==========================  =====  =====  ==============================================================
Port                        Dir    Width  Notes
==========================  =====  =====  ==============================================================
``awid``, ``arid``          out    8      bit 7 is the port within the pair, bits 6:0 the read slot (AR) or 0 (AW)
``awuser``, ``aruser``      out    16     requester ID of the TLP, used as the SMMU stream ID
``awaddr``/``araddr``       out    64     translated by the inbound windows
``awlen``, ``awsize``       out    8, 3   bursts of 64 to 512 bytes, size 6 (64 bytes)
``awburst``                 out    2      INCR
``awcache``                 out    4      0011b, or 0001b for a TLP with No Snoop
``awprot``                  out    3      010b (unprivileged, non-secure, data)
``bid``, ``rid``            in     8
``bresp``, ``rresp``        in     2      anything but OKAY is logged as a completer abort (UNC_CA)
==========================  =====  =====  ==============================================================

The AR fields take the values of their AW counterparts: ``arlen``,
``arsize`` and ``arburst`` as above, ``arcache`` 0011b (0001b with No Snoop)
and ``arprot`` 010b.

A port has up to 128 reads outstanding on its manager, one for each ARID of
its half (bits 6:0 from 0 to 127), with bursts of 64 to 512 bytes and however
its TLPs are split. ``rready`` never falls for them, because the port
reserves the space for the R data of every burst before its AR. The default
``RDBUF_BYTES`` of 64 KB holds 128 bursts of 512 bytes. A smaller buffer (the
layout build uses 4 KB) lowers the number of reads outstanding when the
bursts are long.

Every posted write of a port, with or without Relaxed Ordering, uses the
port's single AWID and is issued in arrival order. The block therefore relies
on the interconnect to make same-ID writes observable in issue order. This
ordered write observation is an integration requirement. Systems without it
must set the strict write-ordering mode, in which the AW of every posted write
without Relaxed Ordering waits for the B of every earlier write of its port.

The inbound path behind the managers, with the field values of every
request, is specified in inbound_dma.rst. ``bready`` and ``rready`` are high
except in reset.

APB4
~~~~

===================  =====  =====  ===================================================
Port                 Dir    Width  Notes
===================  =====  =====  ===================================================
``i_apb_psel``       in     1
``i_apb_penable``    in     1
``i_apb_pwrite``     in     1
``i_apb_paddr``      in     16     byte address, bits 1:0 ignored
``i_apb_pwdata``     in     32
``i_apb_pstrb``      in     4      byte strobes of a write
``i_apb_pprot``      in     3      ignored
``o_apb_prdata``     out    32
``o_apb_pready``     out    1      low during reset, otherwise one wait state
``o_apb_pslverr``    out    1      unmapped address
===================  =====  =====  ===================================================

MAC receive and transmit
~~~~~~~~~~~~~~~~~~~~~~~~

Each port has one receive and one transmit interface. The signals are packed
arrays indexed by port.

=====================  =====  =====  ====================================================
Port                   Dir    Width  Meaning
=====================  =====  =====  ====================================================
``i_mac_rx_valid``     in     1      beat present
``i_mac_rx_sop``       in     1      first beat of a packet
``i_mac_rx_eop``       in     1      last beat of a packet
``i_mac_rx_dllp``      in     1      with sop, the packet is a DLLP
``i_mac_rx_err``       in     1      with eop, nullified packet or framing error
``i_mac_rx_end``       in     3      with eop, index of the last valid DW
``i_mac_rx_data``      in     256    beat
``o_mac_tx_*``         out           the same set for transmit
``i_mac_tx_ready``     in     1      the MAC takes the beat
=====================  =====  =====  ====================================================

Link status, requests, slot and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  =====  ======  ====================================================
Port                   Dir    Width   Meaning
=====================  =====  ======  ====================================================
``i_link_up``          in     1       physical link up (LinkUp)
``i_link_width``       in     6       negotiated width, 4 for x4
``i_link_speed``       in     4       negotiated speed, 4 for 16 GT/s
``o_link_retrain``     out    1       one-cycle retrain request
``o_link_hot_reset``   out    1       level, hot reset requested
``o_link_disable``     out    1       level, link disabled
``i_slot_present``     in     1       presence detect of the slot, synchronous and
                                      debounced
``o_ras_irq``          out    1       level interrupt to the SoC RAS controller
``o_intx``             out    4 x 4   level INTx virtual wires, port by pin (A to D); pin A
                                      also carries the root port's own INTA
=====================  =====  ======  ====================================================

MAC beat format
---------------

A beat is 256 bits, and the first byte on the wire is in bits 7:0. A beat
carries at most one packet start, and a packet always starts in DW0 of a beat.

TLPs
~~~~

A TLP is delivered as transmitted on the link in 128b/130b framing, less the
ordered sets:

* DW0 of the first beat is the STP token. Byte 0 holds TLP length bits 3:0 in
  its upper nibble and 1111b in its lower nibble. Byte 1 holds the frame parity
  in bit 7 and length bits 10:4. Byte 2 holds the frame CRC in its upper
  nibble and sequence number bits 11:8. Byte 3 holds sequence number bits 7:0.
  The length counts every DW from the token to the LCRC.
* The TLP follows from DW1: header, payload and the digest if TD is set.
* The last DW is the LCRC. It covers the 16-bit field made of four zero bits
  and the sequence number, then every TLP byte.

The MAC has already checked the frame CRC and parity. The block ignores both
on receive and sends them as zero on transmit, and the MAC fills them in.

The end beat gives the index of the last valid DW in ``end``. DWs after it are
ignored. ``err`` on the end beat marks a packet that the MAC nullified (EDB) or
one that had a framing error. A TLP with ``err`` and an inverted LCRC is a
nullified TLP and is dropped silently. Any other TLP with ``err`` is a bad TLP.

DLLPs
~~~~~

A DLLP is a one-beat packet with ``sop``, ``eop`` and ``dllp`` set and
``end`` = 1. Its four content bytes are in DW0, and its 16-bit CRC is in bytes
4 and 5 with the low byte first. The encodings are those of the PCI Express
base specification as implemented by cocotbext-pcie: Ack, Nak, InitFC1,
InitFC2 and UpdateFC for P, NP and CPL on VC0, the PM DLLPs and NOP. Scaled
flow control and the Data Link Feature exchange are not supported, so scale
fields are zero.

Timing
~~~~~~

The receive interface has no backpressure. ``i_mac_rx_valid`` may be low
between beats of one packet, and the block accepts a beat in every cycle.
When the link drops in the middle of a packet no end beat comes, and the
block discards the partial packet.

On transmit the block raises ``o_mac_tx_valid`` for the first beat of a
packet only when every further beat can follow without a gap, and then holds
valid until the end beat. The MAC may lower ``i_mac_tx_ready`` in any cycle.
The MAC paces the interface to the line rate (24.6 bytes of TLP capacity per
cycle at x4 and 16 GT/s).

Even ports in x4 mode
~~~~~~~~~~~~~~~~~~~~~

Ports 0 and 2 have a 512-bit link datapath (``tdy_link_beat_t``) behind the
same 256-bit MAC interface. On receive ``tdy_mac_pack`` joins the beats of a
packet in pairs, and on transmit ``tdy_mac_unpack`` splits each link beat
again. The packet rules of the MAC beat format hold on both sides.

Receive packer:

* The first MAC beat of a packet fills DW0 to DW7 of a link beat and the next
  beat of the same packet DW8 to DW15, so every packet starts in DW0. An end
  in the upper half gives ``end_dw`` = 8 + ``end``.
* A DLLP, and a packet whose last MAC beat falls in the lower half, leave a
  link beat with the upper half zero and ``end_dw`` below 8.
* ``sop`` and ``dllp`` come from the lower MAC beat, ``eop``, ``err`` and the
  end from the last.
* Valid may drop inside a packet, and a held lower half waits for its pair.
* A start while a lower half is held (a packet cut without an end) sends the
  held half on alone, without ``eop``.
* While ``i_link_up`` is low the held half and any arriving beat are dropped.
* A link beat leaves one cycle after the MAC beat that completes it, at most
  one per cycle. After a cut, the held half takes that cycle, so a DLLP or
  one-beat packet that caused the cut leaves one cycle later, and so does each
  such beat right behind it until a cycle without a link beat.

Transmit unpacker:

* A link beat leaves as DW0 to DW7 and then DW8 to DW15, or as one MAC beat
  when it is a DLLP or ends below DW8. The lower beat of a pair carries
  ``sop`` and ``dllp`` with ``end`` = 7, and the upper one ``eop``, ``err``
  and the end.
* The first MAC beat of a link beat is valid one cycle after the link beat
  was taken when no earlier MAC beat waits, and the unpacker takes a link
  beat every two cycles while the MAC is ready.
* ``o_ready`` is a register. A link beat is taken only while at most one MAC
  beat waits, so three MAC beats of storage cover a MAC that stops in any
  cycle.
* The MAC beats of a packet follow without a gap, as long as ``tdy_dll`` offers
  each beat of a started TLP whenever ``o_ready`` is high.
* While the link is down the waiting MAC beats are dropped, as ``tdy_dll``
  drops the rest of a TLP cut by link loss, so no part of a cut packet is
  sent after the link comes back.

AXI behaviour
-------------

Responses
~~~~~~~~~

=============================================  =================================================
Case                                           Response
=============================================  =================================================
Address in no outbound window                  DECERR, no TLP
Memory or I/O address in no port's window      as UR (master abort), no TLP
ECAM bus outside the root bus to last bus      as UR, no TLP
ECAM root bus, device above the port count     as UR, no TLP
Configuration or I/O access wider than 1 DW    SLVERR, no TLP
Port whose link is not in DL_Active            as UR at once, no TLP
Port under containment                         SLVERR at once, no TLP
Read burst that would take its port past 96    SLVERR at once, no TLP
outstanding read splits
Completion with UR status                      configuration: OKAY with all-ones data (mode 0)
                                               or SLVERR (mode 1); memory and I/O: SLVERR
                                               (mode 1, the default) or OKAY with all ones
Completion with CA status                      SLVERR
Completion timeout                             SLVERR
Poisoned or malformed completion               SLVERR
CRS on a configuration read covering the       OKAY with 0001h in the Vendor ID and all ones
Vendor ID with CRS Software Visibility on      in the other bytes
CRS otherwise                                  retried by hardware, then as UR after the limit
Posted memory write queued                     OKAY, once the last TLP of the burst is queued
=============================================  =================================================

"As UR" means the UR mode of the request class decides between OKAY with
all-ones read data and SLVERR. A write answered "as UR" in mode 0 gets OKAY.

Ordering
~~~~~~~~

* R data return in order per ARID. Between IDs the order is free.
* B responses return in order per AWID, across early (posted) and late
  (non-posted or error) responses. Between IDs the order is free.
* A read and a write to one address are unordered with each other on AXI, as
  AXI4 allows. A CPU that needs a read to see an earlier write must wait for
  the write's B. On the link every TLP of a posted write leaves before a read
  to the same port whose AR was taken after the write's AW. Such a read waits
  in the block until the write's last W beat has arrived and its last TLP is
  queued, so a manager must not make the W data of a write depend on the R
  data of a read it issues after that write's AW to the same port.
* A configuration or I/O write, like a read, reaches the link after every
  posted write to its port whose AW handshake came in an earlier cycle.
  Posted writes whose AW comes later do not hold it.
* Two requests with the same AXI ID to two different ports complete on the
  link independently, and the block still returns their responses in AXI
  order.

Meeting points
--------------

==================================================  ==============================================
Requests that meet                                  Outcome
==================================================  ==============================================
Same AXI ID to two ports                            responses in AXI order per ID, whichever
                                                    completion arrives first
A completion and a timeout on one tag               exactly one answers the request, whichever
                                                    reaches the tag unit's update port first, and
                                                    the entry is quarantined; a completion that
                                                    reaches the completion checks after the
                                                    timeout has answered is logged as unexpected,
                                                    and one checked before the timeout's answer
                                                    reached the tag unit is dropped without a log
A completion and a link-down flush on one tag       exactly one answers the request, whichever
                                                    reaches the tag unit's update port first; the
                                                    flush answers as UR if it wins and frees the
                                                    entry
A completion and a transmit stall flush on one tag  likewise, but the entry the flush answers is
                                                    quarantined, because the device may still
                                                    answer it
Two ports on one AXI manager                        work-conserving round robin between the two
                                                    ports' complete bursts; their order is free
A DPC trigger during a replay                       the replay stops with the link disable; queued
                                                    and unacknowledged TLPs are discarded, and
                                                    every outstanding request is answered once
A write and a read to one address                   free on AXI (see above); in link order the
                                                    write goes first if its AW came first
A configuration write and reads holding every tag   the write waits outside the W channel and is
                                                    answered SLVERR after the transmit stall limit
Reads to a port that stops answering (containment   the port holds at most 96 read splits; a burst
off) and reads to the other ports                   past that gets SLVERR at once without holding
                                                    AR, and returns after the earlier reads of its
                                                    ID; the other ports keep 32 entries each; up
                                                    to 256 such refused reads wait behind earlier
                                                    reads of their IDs without holding AR, and past
                                                    that AR can wait until the earliest of those
                                                    reads ends, at the latest at the port's
                                                    completion timeout
==================================================  ==============================================

On the inbound side, and where peer traffic or containment is involved, the
meeting points are these:

==================================================  ==============================================
Requests that meet                                  Outcome
==================================================  ==============================================
An inbound write, then a read of one address        the read's AR waits until every earlier host
                                                    write of the port has its B (with IDO, every
                                                    earlier one of its requester), so the read
                                                    returns the written data
Inbound writes of two ports to one address          the order is free, on one manager and between
                                                    the managers; each port's writes keep their
                                                    own order
A peer write and a host write to one target         the order is free in the target's P queue,
                                                    round robin at TLP boundaries; each TLP
                                                    arrives whole and each source keeps its order
An MSI and the writes before it                     the MSI's AW goes only once every earlier
                                                    posted write of the port has its B; later
                                                    writes without RO wait for the MSI's AW (its
                                                    B with STRICT_ORDER)
A DPC trigger in the middle of an inbound burst     a burst already issued on AW finishes with all
                                                    its W beats; staged and queued writes are
                                                    discarded, so memory holds a prefix of the
                                                    device's posted stream, cut at most at one
                                                    burst boundary
A DPC trigger inside an outbound write burst        a burst decoded before the trigger takes all
                                                    its W beats and gets exactly one B, OKAY or
                                                    SLVERR; its TLPs that reach the transmit
                                                    queues from the cycle after the trigger on
                                                    are discarded; a burst decoded later gets
                                                    SLVERR without a TLP
A release while the CPU sends new requests          a request that ``tdy_axi_out`` sees while
                                                    TRIGGER_STATUS is set gets SLVERR, one seen
                                                    after the release and before DL_Active gets
                                                    the UR answer, and later ones go to the link;
                                                    each gets exactly one response
A peer read and its target's link loss              a read the link partner had not acknowledged
                                                    when the link dropped, queued or sent, gets
                                                    exactly one completion from the block (UR, or
                                                    CA when contained with CPL_CA), unless a
                                                    completion of the device for it was already
                                                    passed on; a read it had acknowledged is the
                                                    device's to answer, and the requester's
                                                    completion timeout covers a device that dies
==================================================  ==============================================

The tests that reach each meeting point are listed in the testbench
document.

Resets and link-down
--------------------

The reset is synchronous, so it takes hold at the first rising edge of
``i_clk`` with ``i_rst_n`` low. From that edge until ``i_rst_n`` rises no port
accepts a transfer: ``o_s_awready``, ``o_s_wready`` and ``o_s_arready`` are
low, ``o_apb_pready`` is low, the managers' ``bready`` and ``rready`` are low,
and MAC beats are ignored. Before the first edge after power-up the outputs
are undefined. Every
control register returns to its reset value, and every outstanding request is
forgotten, so a CPU must not have requests in flight across a block reset.
The interconnect and memory behind the two AXI managers must be reset with
``i_rst_n``, or have no burst outstanding when it is asserted. A B or R of a
burst issued before the reset must not reach the block.

After the block reset the MAC link may still be up, with the endpoint in
DL_Active and holding its old sequence numbers. The port therefore holds
``o_link_disable`` after reset until the MAC reports ``i_link_up`` low, then
releases it, and flow control starts fresh on the next link up.

A port whose link leaves DL_Active for any reason runs a link-down flush. It
discards the port's transmit queues, answers every outstanding request with
UR, lets AXI transfers already under way finish, discards queued inbound TLPs
and partial received packets, and clears the port's flow-control state. New
requests for the port are answered as UR at once until DL_Active returns.

Registers
---------

.. include:: registers.rst
