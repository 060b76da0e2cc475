Messages and power management
=============================

Each root port has one ``tdy_msg``. It delivers the MSIs that the port's
devices write into the MSI window, drives the port's INTx virtual wires,
keeps the root PME status, sends the few messages that a root port sends
(PME_Turn_Off, PM_Active_State_Nak, Set_Slot_Power_Limit), and writes the
root port's own MSI for hot-plug, PME, error and containment events. MSI
writes and root-port MSIs leave through the write path of the port's
``tdy_inb`` and so through the pair's AXI manager. Messages towards the device
enter ``i_txp`` of the port's ``tdy_ord_tx``.

The unit is split into ``tdy_msg`` (queue, MSI delivery, INTx, PME status),
``tdy_msg_tx`` (messages sent and PM_CTL), ``tdy_msg_irq`` (root-port
interrupt). The merge in front of ``i_txp`` is ``tdy_tx_merge`` in
``tdy_port``.

Input and ordering
------------------

``tdy_ord_rx`` dispatches MSIs and local messages on ``o_msg`` in arrival
order, each with its posted sequence number ``o_msg_seq``, and gives the
retirement pointer on ``o_retire_seq`` (Inbound receive path, Posted
scoreboard). ``tdy_msg`` decodes the first line of each TLP into one entry of
a FIFO of four entries and takes the other lines of a longer TLP without
storing them. ``o_msg`` is not taken while the FIFO is full.

An entry becomes ready once the retirement pointer has passed its sequence,
which is when ``(o_retire_seq - seq - 1) mod 65,536`` is below 32,768. Every
earlier posted write of the port then has its B. The sequence numbers sit in
a second FIFO, and its head is tested every cycle and leaves in the first
cycle it passes, so readiness is recorded once and kept. Writes with RO keep
retiring while an entry waits for an earlier MSI, and the pointer can move 128
past it, so the compare alone would turn false again.

Entries act in order, one per cycle, and only when ready. An entry behind a
device MSI acts only after that MSI's B, so an INTx change or a PM_PME behind
a write takes effect only after the write is in memory, and an INTx change
behind an MSI waits for the MSI.

MSI delivery
------------

A memory write whose address falls in the MSI window (MSI_BASE and MSI_CTL of
the global bank) has route ``ROUTE_MSI``. The window captures MSI and MSI-X
writes alike, and it has no translation, so the AXI address is the TLP
address. Every MSI and MSI-X write is one DW, so ``tdy_msg`` delivers only
writes of Length 1:

========================  ================================================
AXI field                 Value
========================  ================================================
``awaddr``                TLP address with bits 5:0 cleared
``awlen``                 0, one beat
``wstrb``                 First BE, shifted to the lane of the address
``wdata``                 the payload DW in the lanes of its address
``awid``, ``awuser``      the port's AWID, requester ID of the TLP
``awcache``               0011b
========================  ================================================

We settled on AxCACHE 0011b for every interrupt write, No Snoop or not,
because an MSI targets an interrupt controller and ``tdy_msi_wr_t`` carries
no attribute.

When the head is an MSI that may go and no interrupt write is outstanding,
``tdy_msg`` hands it to ``tdy_inb`` on ``i_msi_wr`` and pops it. It reports
the MSI on ``i_msi_issued`` of ``tdy_ord_rx`` in the cycle after
``o_msi_aw_done``, or after ``o_msi_b_done`` when STRICT_ORDER was set at the
hand-over. Until then posted writes without RO of the port wait behind it
(design review S5). MSIs are handed over one at a time and in order, and the
next one waits for the B of the last.

``o_msi_b_done`` carries the BRESP. A response other than OKAY makes
``tdy_msg`` log ``UNC_CA`` with the header of the MSI, and the MSI is lost.

Hand-over to the write path
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``o_msi_wr`` is ``tdy_msi_wr_t`` with valid and ready. ``addr`` is 64-byte
aligned, ``lane`` is the byte lane of ``data[7:0]`` (DW aligned), ``strb`` is
the whole WSTRB and ``requester_id`` goes on AxUSER. Valid stays high and the
write stays stable until ready. ``tdy_inb`` takes and issues the write
whatever the link and containment state, and reports each write it took with
exactly one ``o_msi_aw_done`` pulse and one ``o_msi_b_done`` pulse.
``tdy_msg`` hands over device MSIs only while the port is up and not
contained, and root-port MSIs at any time.

MSI cases
~~~~~~~~~

* An MSI right behind a 4 KB write waits for the B of every burst of that
  write, eight with MAX_BURST 3.
* A write in the window with Length other than 1 is dropped and logs
  ``UNC_UR`` with its header. It is reported on ``i_msi_issued`` when it
  reaches the queue head.
* A write in the window with First BE 0000b writes nothing and is reported
  when it reaches the queue head.
* A read in the window is UR in the check stage, and a poisoned MSI is
  dropped there. A window write that arrives with ``desc.poisoned`` or EP set
  all the same is dropped here without a log, so poisoned data never
  reaches memory.

INTx virtual wires
------------------

Assert_INTx and Deassert_INTx set and clear ``o_intx[port][pin]``, pin A to D
by the message code, one cycle after the message acts. The level does not
count messages, so a second Assert leaves it set and one Deassert clears it.
The root port does not swizzle pins, because the messages it receives are
already mapped by whatever lies below. The wires of the link are cleared on
link down (Secondary Bus Reset and Link Disable take the link down) and on
containment.

Command Interrupt Disable does not gate these wires. Following the base
specification, it controls only the INTx that the port raises for its own
events. That own INTA is ORed into pin A (see Root-port interrupt), so pin A
can be high while the link is down.

Power management
----------------

PM_PME and root PME status
~~~~~~~~~~~~~~~~~~~~~~~~~~

``tdy_msg`` holds the Root Status register of the port's PCI Express
capability, which ``tdy_cfg`` reads on ``i_msg``. A configuration write of 1
to PME Status reaches ``tdy_msg`` as ``pme_status_clear`` in the cycle it is
accepted.

==============  ======  ======  ===============================================
Root Status     Access  Reset   Meaning
==============  ======  ======  ===============================================
15:0            RO      0       PME Requester ID
16              RW1C    0       PME Status
17              RO      0       PME Pending
==============  ======  ======  ===============================================

A PM_PME sets PME Status and records its requester ID. If PME Status is
already set, it sets PME Pending and stores its requester ID, and a further
PM_PME while PME Pending is set is dropped (the device sends it again). When
software clears PME Status while PME Pending is set, PME Status is set again
with the stored ID in the same register update, and PME Pending clears. A
clear and a PM_PME in the same cycle are applied in that order. PME Status
is kept across link down and containment, and only a block reset clears it.

PME_Turn_Off and PME_TO_Ack
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two registers of the port bank control the handshake (see Registers):

=================  =====  ===============  ======  =====  ========================
Register           Bits   Field            Access  Reset  Meaning
=================  =====  ===============  ======  =====  ========================
PM_CTL (0x090)     0      TURN_OFF         W1S     0      send one PME_Turn_Off
PM_CTL             8      TO_ACK           W1C     0      a PME_TO_Ack was received
PM_CTL             9      TURN_OFF_BUSY    RO      0      the message waits for
                                                          ``i_txp``
PM_CTL             10     TO_TIMEOUT       W1C     0      no PME_TO_Ack within
                                                          PM_TO_LIMIT
PM_TO_LIMIT        23:0   US               RW      10000  acknowledge wait in µs,
(0x094)                                                   0 waits for ever
=================  =====  ===============  ======  =====  ========================

PME_Turn_Off is a Msg with broadcast routing, code 19h, no data, Requester ID
{ROOT_BUS, device = port number, function 0} and Tag 0. A write of TURN_OFF
while TURN_OFF_BUSY is set is ignored. Otherwise it starts the acknowledge
wait, which counts ``i_tick_1us``. A received PME_TO_Ack sets TO_ACK and ends
the wait. PME_TO_Ack is code 1Ah with gather routing, as cocotbext-pcie 0.2.16
encodes it (``MsgType.PME_TO_ACK``). The base specification gives 1Bh, which
the block does not decode as PME_TO_Ack, so the wait for a device that sends
1Bh ends in TO_TIMEOUT. When the count reaches PM_TO_LIMIT first, TO_TIMEOUT is set. We
settled on 10 ms, the upper end of the base specification's recommended
range, as the reset value. While the link is down the message is not sent,
and the wait still ends in TO_TIMEOUT, so software always sees one of the two.

PM_Active_State_Nak
~~~~~~~~~~~~~~~~~~~

ASPM is not supported. Each ``o_pm_l1_req`` pulse of ``tdy_dll`` (a
PM_Active_State_Request_L1 DLLP) is answered with a PM_Active_State_Nak, a
Msg with local routing, code 14h, no data. A request that arrives while a Nak
waits for ``i_txp`` is answered by that Nak.

Set_Slot_Power_Limit
~~~~~~~~~~~~~~~~~~~~

In builds with ``HOTPLUG_EN`` the port sends one Set_Slot_Power_Limit each
time ``i_dl_up`` rises, and each time software writes Slot Capabilities with
any byte enable while the link is up. It is a MsgD with local routing, code
50h and Length 1. The payload is a data DW like configuration write data, so
its bits 7:0 are the first byte on the wire. It carries the Slot Power Limit
Value in bits 7:0 (payload byte 0) and the Scale in bits 9:8 (bits 1:0 of
payload byte 1), from the fields of Slot Capabilities. The other bits are zero.
Those fields reset to zero and are written by platform firmware. Without
``HOTPLUG_EN`` no such message is sent.

Messages sent
~~~~~~~~~~~~~

Each message is one line with the header and, for Set_Slot_Power_Limit, the
payload from byte 0. ``tdy_msg`` keeps one owed flag per message and a
registered output. When several are owed, it sends Set_Slot_Power_Limit,
then PM_Active_State_Nak, then PME_Turn_Off. Every owed message is discarded
while the link is down, and the output withdraws its valid then, because
``tdy_ord_tx`` is flushed as well.

``tdy_tx_merge`` in ``tdy_port`` merges the messages with the posted writes
of ``tdy_axi_out`` and ``tdy_p2p`` in front of ``i_txp``. It is round robin
at TLP boundaries: a grant holds from the first line of a TLP to its last,
and the next boundary starts the search after the input that sent last.

Other received messages
-----------------------

=========================================  ========================================
Message                                    Action in ``tdy_msg``
=========================================  ========================================
ERR_COR, ERR_NONFATAL, ERR_FATAL           none, already logged by the check stage
Unlock, PM_Active_State_Nak,               dropped without an error
PME_Turn_Off, Set_Slot_Power_Limit
Vendor-defined Type 0                      never reaches ``tdy_msg`` (UR in the
                                           check stage)
Vendor-defined Type 1, other codes         never reaches ``tdy_msg`` (dropped in
                                           the check stage)
=========================================  ========================================

The downstream-only messages in the second row are dropped because a root
port cannot be their target. Every entry still takes its turn in the queue.

Root-port interrupt
-------------------

The port's interrupt condition is the OR of four sources:

* hot-plug, in builds with ``HOTPLUG_EN``: Hot-Plug Interrupt Enable and
  either Presence Detect Changed with its enable or Data Link Layer State
  Changed with its enable,
* PME: PME Interrupt Enable of Root Control and PME Status,
* errors: the enabled root error interrupt of ``tdy_err`` (``o_irq``, the
  same level that feeds RAS_PENDING),
* containment: the interrupt of ``tdy_dpc`` (TRIGGER_STATUS and INT_EN).

We settled that errors and containment signal through the root port's MSI as
well as through the RAS summary, as AER and DPC do.

With MSI Enable set, one MSI is owed each time the condition ANDed with MSI
Enable rises. This includes setting an enable while its status bit is
already set, and setting MSI Enable while the condition holds. The MSI
capability has one vector with per-vector masking. While the Mask bit is set
an owed MSI is shown in the Pending bit and not sent. Clearing the mask sends
it. Clearing MSI Enable discards it. Rises while one is owed are merged into
it. The write is 4 bytes at the Message Address with data
``{16'h0000, Message Data}``, requester ID {ROOT_BUS, device = port number,
function 0} on AxUSER, and it goes through the port's write path like a
device MSI, after the device MSI that is outstanding if there is one. It does
not wait for the posted scoreboard, and link down and containment do not
stop it, because software must learn of the event. It is not reported on
``i_msi_issued``.

With MSI Enable clear, the port raises its own INTA while the condition
holds and Command Interrupt Disable is clear. The Interrupt Pin register
reads 01h, and Status Interrupt Status follows the condition whatever
Interrupt Disable is. The INTA level is ORed into ``o_intx`` pin A of the
port.

Link down and containment
-------------------------

While the link is down or the port is contained, and after that until the
queue is empty, ``tdy_msg``:

* drops one queue entry per cycle without acting on it, and every message
  owed to ``i_txp`` while the link is down,
* lets an MSI already handed to ``tdy_inb`` finish and reports it as usual,
* pulses ``i_msi_issued`` once for each dropped MSI, so the held count in
  ``tdy_ord_rx`` returns to zero. A report of the MSI in flight can fall in
  the same cycle, so reports wait in a counter and leave one per cycle,
* clears the INTx wires of the link.

Root Status, PM_CTL and root-port MSIs are not affected.

Ports
-----

=================================  =====  ==============================================
Signal                             Dir    Meaning
=================================  =====  ==============================================
``i_msg``, ``i_msg_seq``           in     ``o_msg`` of ``tdy_ord_rx``, with valid and ready
``i_retire_seq``                   in     ``o_retire_seq``
``o_msi_issued``                   out    to ``i_msi_issued``
``o_msi_wr``                       out    to ``i_msi_wr`` of ``tdy_inb``, with valid and
                                          ready
``i_msi_aw_done``,                 in     from ``tdy_inb``, with ``i_msi_bresp``
``i_msi_b_done``
``o_txp``                          out    messages to the merge in front of ``i_txp``
``i_pm_l1_req``                    in     from ``tdy_dll``
``i_dl_up``, ``i_contained``       in     link and containment state
``i_cfg``                          in     ``tdy_cfg_msg_t``: MSI capability, Interrupt
                                          Disable, PME Interrupt Enable, hot-plug event,
                                          slot power, PME Status clear
``o_cfg``                          out    ``tdy_msg_cfg_t``: Root Status, MSI Pending,
                                          Interrupt Status, to ``tdy_cfg``
``i_err_irq``, ``i_dpc_irq``       in     ``o_irq`` of ``tdy_err`` and of ``tdy_dpc``
``i_reg_wr``                       in     PM_CTL writes
``i_port_ctl``                     in     PM_TO_LIMIT
``i_glb_ctl``                      in     ROOT_BUS, STRICT_ORDER
``o_sts``                          out    PM_CTL status for ``tdy_regs``
``o_intx``                         out    4 wires of the port
``o_err_evt``                      out    ``UNC_CA`` and ``UNC_UR`` in slot 7 of ``tdy_err``
=================================  =====  ==============================================

Assertions
----------

* ``o_msi_issued`` never pulses more often than window writes were taken.
* The FIFO never overflows, its ready count never exceeds its fill, and
  outside drop mode an entry leaves only when it is ready.
* At most one interrupt write is outstanding, and ``o_msi_wr`` is stable
  until taken.
* The INTx wires of the link are zero after a cycle with the link down.
* PME Pending is never set without PME Status.
* No message is owed or offered after a cycle with the link down.
* The merge starts a grant only on a first line and never starts a TLP
  inside another.

Verification
------------

``make unit-msg`` runs a testbench of ``tdy_msg`` on three seeds. A model in
the testbench stands in for ``tdy_ord_rx`` (sequence numbers, 64-slot
scoreboard, retirement pointer, writes without RO held behind MSIs) and for
the write path (random ready, AW and B latency, BRESP). It checks every
interrupt write against the MSI it belongs to, that no MSI is written before
every earlier write has its B, the cycle of each ``o_msi_issued`` pulse, the
INTx wires against the order of the messages, Root Status, PM_CTL and every
message sent. The cases are ``slot_power_link_up``, ``msi_basic``,
``msi_order``, ``msi_strict``, ``msi_wrap`` (an MSI behind another while 300
writes with RO retire), ``intx_pins``, ``pme``, ``other_messages``,
``turn_off_ack``, ``turn_off_timeout``, ``nak_slot_power``, ``root_msi``
(masked, pending, unmasked, every source), ``root_intx``,
``msi_not_delivered``, ``msi_slverr``, ``link_down_held``, ``contained_held``
and ``random_mix`` (3,000 TLPs with backpressure).

A second testbench of the same target joins the real ``tdy_ord_rx`` to
``tdy_msg`` and sends 1,500 posted TLPs in each write-ordering mode, 15 % of
them MSIs and 30 % with RO, with B responses after random latencies. It
checks that no MSI is written before every earlier host write has its B, that
no write without RO leaves the ordering stage before every earlier MSI has
been reported on AW (or B in strict mode), and that every MSI is written once
and in order.

At the top level the tests ``msi_4k``, ``msi_multi``, ``intx``, ``pme`` and
``root_irq`` cover the wiring in ``tdy_port`` to ``tdy_inb`` and
``tdy_ord_tx`` (testbench.rst).
