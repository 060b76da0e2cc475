Root port configuration space
=============================

Each root port has a Type 1 header with a PCI Express capability (Root Port)
and an MSI capability, held by its own ``tdy_cfg``. Software reaches it through
ECAM at bus ROOT_BUS, device equal to the port number, function 0, and
``tdy_axi_out`` passes these accesses to the unit without a TLP. The header
occupies the first 256 bytes. The extended space from 0x100 to 0xFFF reads as
zero, so the extended capability list is empty, and writes there are ignored.
AER, DPC and ACS live in the proprietary port bank instead.

Access
------

``tdy_axi_out`` presents one DW with byte enables on ``i_lcfg`` while
``i_lcfg_valid`` is high. The request is accepted in a cycle with
``o_lcfg_ready`` high, and ``o_lcfg_rsp_valid`` is high for exactly one cycle,
the cycle after acceptance, with the read data on ``o_lcfg_rdata`` (zero for a
write). ``o_lcfg_ready`` is low in reset and in the first cycle after it, and
high otherwise, so one request can be accepted every cycle.

- A byte whose enable is low keeps its old value, and its W1C bits are not
  cleared.
- Reserved and unimplemented registers read as zero and ignore writes.
- A write is visible to the next request and on ``o_bridge`` in the cycle of
  its response.

Header layout
-------------

====== ===================================== ================================
Offset Bits 31:16                            Bits 15:0
====== ===================================== ================================
0x00   Device ID 0x0400                      Vendor ID 0x1D7C
0x04   Status                                Command
0x08   Class code 0x060400 (bits 31:8)       Revision ID 0x00 (bits 7:0)
0x0C   BIST 0, Header Type 0x01              Latency Timer 0, Cache Line Size
0x10   BAR0: 0
0x14   BAR1: 0
0x18   Secondary Latency Timer 0,            Secondary Bus, Primary Bus
       Subordinate Bus
0x1C   Secondary Status 0                    I/O Limit, I/O Base
0x20   Memory Limit                          Memory Base
0x24   Prefetchable Memory Limit             Prefetchable Memory Base
0x28   Prefetchable Base Upper 32 Bits
0x2C   Prefetchable Limit Upper 32 Bits
0x30   I/O Limit Upper 16 Bits               I/O Base Upper 16 Bits
0x34   reserved                              Capabilities Pointer 0x40
0x38   Expansion ROM Base Address: 0
0x3C   Bridge Control                        Interrupt Pin 01h, Interrupt Line
0x40   PCI Express Capabilities              Next 0x80, ID 0x10
0x44   Device Capabilities
0x48   Device Status 0                       Device Control
0x4C   Link Capabilities
0x50   Link Status                           Link Control
0x54   Slot Capabilities
0x58   Slot Status                           Slot Control
0x5C   Root Capabilities                     Root Control
0x60   Root Status
0x64   Device Capabilities 2
0x68   Device Status 2 0                     Device Control 2
0x6C   Link Capabilities 2
0x70   Link Status 2 0                       Link Control 2
0x74   Slot Capabilities 2: 0
0x78   Slot Status 2 0                       Slot Control 2 0
0x80   Message Control                       Next 0x00, ID 0x05
0x84   Message Address
0x88   Message Upper Address
0x8C   reserved                              Message Data
0x90   Mask Bits
0x94   Pending Bits
====== ===================================== ================================

The Vendor ID and Device ID are placeholders kept in ``tdy_regs_pkg`` and in
the C header, and the integrator replaces them with assigned values.

Fields
------

Only implemented fields are listed. Every other bit reads as zero.

========================== ======== ===== ============ =========================
Register                   Bits     Acc.  Reset        Meaning
========================== ======== ===== ============ =========================
Command                    0        RW    0            I/O Space Enable
Command                    1        RW    0            Memory Space Enable
Command                    2        RW    0            Bus Master Enable
Command                    6        RW    0            Parity Error Response
Command                    8        RW    0            SERR# Enable
Command                    10       RW    0            Interrupt Disable
Status                     3        RO    0            Interrupt Status of the
                                                         port's own INTA condition;
                                                         reads 0 while MSI Enable
                                                         is set
Status                     4        RO    1            Capabilities List
Cache Line Size            7:0      RW    0            stored only
Primary, Secondary,        7:0 each RW    0            bus numbers
Subordinate Bus
I/O Base, I/O Limit        7:4      RW    0xF, 0x0     address bits 15:12
I/O Base, I/O Limit        3:0      RO    1            32-bit I/O
I/O Base/Limit Upper       15:0     RW    0            address bits 31:16
Memory Base, Limit         15:4     RW    0xFFF, 0x000 address bits 31:20
Prefetchable Base, Limit   15:4     RW    0xFFF, 0x000 address bits 31:20
Prefetchable Base, Limit   3:0      RO    1            64-bit
Prefetchable Upper 32 Bits 31:0     RW    0            address bits 63:32
Interrupt Line             7:0      RW    0            stored only
Interrupt Pin              7:0      RO    01h          INTA
Bridge Control             0        RW    0            Parity Error Response
Bridge Control             1        RW    0            SERR# Enable
Bridge Control             6        RW    0            Secondary Bus Reset
PCI Express Capabilities   3:0      RO    2            version
PCI Express Capabilities   7:4      RO    4            Root Port
PCI Express Capabilities   8        RO    HOTPLUG_EN   Slot Implemented
Device Capabilities        2:0      RO    2            512 B payload supported
Device Capabilities        5        RO    1            Extended Tag supported
Device Capabilities        15       RO    1            role-based error reporting
Device Control             0 to 3   RW    0            correctable, non-fatal,
                                                         fatal, UR reporting
Device Control             4        RW    1            Enable Relaxed Ordering
Device Control             7:5      RW    0            MPS, values above 2 are
                                                         stored as 2
Device Control             8        RW    1            Extended Tag Field Enable
Device Control             11       RW    1            Enable No Snoop
Device Control             14:12    RW    2            MRRS
Link Capabilities          3:0      RO    4            16 GT/s
Link Capabilities          9:4      RO    4            x4
Link Capabilities          19       RO    1            surprise down reporting
Link Capabilities          20       RO    1            DLL Link Active reporting
Link Capabilities          22       RO    1            ASPM optionality compliance
Link Capabilities          31:24    RO    PORT         port number
Link Control               4        RW    0            Link Disable
Link Control               5        W     0            Retrain Link, reads 0
Link Control               6        RW    0            Common Clock Configuration
Link Control               7        RW    0            Extended Synch
Link Status                3:0      RO    MAC          current speed
Link Status                9:4      RO    MAC          negotiated width
Link Status                13       RO    ``i_dl_up``  Data Link Layer Link Active
Root Control               0 to 2   RW    0            system error enables,
                                                         stored only
Root Control               3        RW    0            PME Interrupt Enable
Root Control               4        RW    0            CRS Software Visibility
                                                         Enable
Root Status                15:0     RO    0            PME Requester ID
Root Status                16       RW1C  0            PME Status
Root Status                17       RO    0            PME Pending
Root Capabilities          0        RO    1            CRS Software Visibility
Device Capabilities 2      5        RO    1            ARI Forwarding supported
Device Capabilities 2      16, 17   RO    1            10-bit tag completer and
                                                         requester
Device Control 2           5        RW    0            ARI Forwarding Enable
Device Control 2           12       RW    0            10-Bit Tag Requester
                                                         Enable
Link Capabilities 2        4:1      RO    0xF          2.5 to 16 GT/s
Link Control 2             3:0      RW    4            Target Link Speed, stored
                                                         only
Message Control            0        RW    0            MSI Enable
Message Control            7        RO    1            64-bit address
Message Control            8        RO    1            per-vector masking
Message Address            31:2     RW    0            MSI address
Message Upper Address      31:0     RW    0            MSI address bits 63:32
Message Data               15:0     RW    0            MSI data
Mask Bits                  0        RW    0            vector masked
Pending Bits               0        RO    0            an MSI is owed while masked
========================== ======== ===== ============ =========================

The completion timeout is not mirrored in Device Control 2. Device
Capabilities 2 advertises no timeout ranges and no disable, and the value and
disable bit of Device Control 2 read as zero. Software sets the timeout in the
CTO register of the port bank.

The memory, prefetchable and I/O windows reset closed (base above limit), so a
port forwards nothing before software programs it. Root Status, the Pending
bit and Interrupt Status are held by the message unit, which also writes the
port's MSI and raises its own INTA (Messages and power management,
Root-port interrupt). Interrupt Disable gates only that own INTA.

Slot registers
--------------

In builds with ``HOTPLUG_EN`` the slot registers report presence and link
changes. Without it, Slot Capabilities and Slot Control read as zero, and Slot
Status reads 0x0040 (Presence Detect State hardwired to 1, as for a port
without a slot).

====================== ===== ===== ===== =====================================
Register               Bits  Acc.  Reset Meaning
====================== ===== ===== ===== =====================================
Slot Capabilities      5     RO    1     Hot-Plug Surprise
Slot Capabilities      6     RO    1     Hot-Plug Capable
Slot Capabilities      14:7  RW    0     Slot Power Limit Value
Slot Capabilities      16:15 RW    0     Slot Power Limit Scale
Slot Capabilities      18    RO    1     No Command Completed Support
Slot Capabilities      31:19 RO    PORT  Physical Slot Number
Slot Control           3     RW    0     Presence Detect Changed Enable
Slot Control           5     RW    0     Hot-Plug Interrupt Enable
Slot Control           12    RW    0     DLL State Changed Enable
Slot Status            3     W1C   0     Presence Detect Changed
Slot Status            6     RO    input Presence Detect State
                                         (``i_slot_present``)
Slot Status            8     W1C   0     Data Link Layer State Changed
====================== ===== ===== ===== =====================================

A change of ``i_slot_present`` or ``i_dl_up`` sets its changed bit. The inputs
are sampled for one cycle after reset before any change counts, so a link that
stayed up through reset does not set Data Link Layer State Changed. A change
wins over a clear in the same cycle. The hot-plug interrupt is raised by the
message unit from these bits and their enables.

The slot power fields are hardware-initialised in the base specification. We
settled that they are written by software (platform firmware), and any write
of Slot Capabilities sends a Set_Slot_Power_Limit with the new values.

Hot-plug events
---------------

The slot has no power controller, attention button, indicators or MRL, so
hot-plug is surprise only and the two events are presence and link state.
``i_slot_present`` is synchronous to ``i_clk`` and already debounced by the
platform. The block samples it without a synchronizer.

Removal:

* When ``i_slot_present`` falls, Presence Detect Changed is set one cycle
  later and Presence Detect State reads 0.
* When the link is lost, the port leaves DL_Active, Data Link Layer State
  Changed is set one cycle after Link Status bit 13 falls, and the link-down
  flush answers every outstanding request (Overview, Link-down sequence).
* A link loss in a cycle in which ``i_slot_present`` is 0, so with presence
  gone first or in the same cycle, is a removal and logs no surprise down.
  It sets no UNC_STATUS bit and triggers no containment. A link loss while
  ``i_slot_present`` is 1 is a surprise down as before (fatal by default).
  Platforms whose presence detect lags the link loss mask SURPRISE_DOWN in
  UNC_MASK for the slot.

Re-insertion:

* When ``i_slot_present`` rises, Presence Detect Changed is set again.
* When the link trains and the port reaches DL_Active, Data Link Layer State
  Changed is set and one Set_Slot_Power_Limit is sent (Messages and power
  management).
* Configuration requests to the new device are sent once the port is in
  DL_Active. Requests before that are answered at once with UR.

Each event raises the root-port interrupt when its enable and Hot-Plug
Interrupt Enable are set (Messages and power management, Root-port
interrupt). The events do not reach ``o_ras_irq``, which carries errors only.
Software clears the changed bits by writing 1, and a further event while a
bit is still set raises no new MSI.

Without ``HOTPLUG_EN`` Slot Implemented is 0, ``i_slot_present`` is ignored,
no changed bit is ever set, no hot-plug interrupt or Set_Slot_Power_Limit
occurs, and every link loss that neither software nor containment requested
is a surprise down.

Exported configuration
----------------------

``o_bridge`` carries the header to the other units as ``tdy_bridge_cfg_t``.
The windows are full inclusive byte addresses. A window whose base is above its
limit is closed, and the users of ``o_bridge`` make that comparison.

================= ============================================================
Field             Value
================= ============================================================
``io_base``       {I/O Base Upper, I/O Base[7:4], 0x000}
``io_limit``      {I/O Limit Upper, I/O Limit[7:4], 0xFFF}
``mem_base``      {Memory Base[15:4], 0x00000}
``mem_limit``     {Memory Limit[15:4], 0xFFFFF}
``pref_base``     {Base Upper 32 Bits, Base[15:4], 0x00000}
``pref_limit``    {Limit Upper 32 Bits, Limit[15:4], 0xFFFFF}
``link_disable``  the Link Disable bit as written, without the hold after reset
================= ============================================================

The other fields copy their register bits. ``o_msg`` (``tdy_cfg_msg_t``)
carries the MSI capability, Interrupt Disable, PME Interrupt Enable, the
enabled hot-plug event, the slot power fields and two pulses, a write of
Slot Capabilities and a write of 1 to PME Status, both in the cycle the write
is accepted. ``i_msg`` brings back Root Status, the Pending bit and Interrupt
Status.

Link requests and the reset hold
--------------------------------

``o_link_retrain`` pulses for one cycle after a write of 1 to Retrain Link.
``o_hot_reset`` follows Secondary Bus Reset. ``o_link_disable`` follows Link
Disable, with one addition at reset.

When the block is reset, the MAC link may stay up with the endpoint still in
DL_Active and holding its old sequence numbers and credits. The port must not
start flow-control initialisation on such a link. ``o_link_disable`` is
therefore high in reset and stays high after it until the MAC reports
``i_link_up`` low, and only then follows Link Disable. The next link up then
starts from DL_Inactive on both sides. A port whose link is already down at
reset releases the hold in the first cycle after it.

The data link layer of the port must treat the link as down while
``o_link_disable`` is high, so that it does not send InitFC1 on a link that
is still up from before the reset.
