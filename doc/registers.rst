Registers
---------

The implementation registers sit behind one APB4 port with a 16-bit byte
address and 32-bit data. The global bank occupies 0x0000 to 0x0FFF, and the
bank of port n starts at 0x1000 * (n + 1). Software reaches the same layout
through ``include/tdy_rc_regs.h``, which defines every offset, field shift,
field mask and reset value given here.

APB behaviour
~~~~~~~~~~~~~

- Every transfer takes one wait state. ``PREADY`` is registered and rises in
  the second cycle of the access phase.
- ``PREADY`` stays low while ``i_rst_n`` is low.
- Writes honour ``PSTRB``. A byte whose strobe is low keeps its old value,
  and in a W1C or W1S field it clears or sets nothing.
- An address with no register (including holes inside a bank, offsets 0x400
  and above in a port bank, and the banks of ports that are not built) gives
  ``PSLVERR`` and reads as zero. A write there changes nothing.
- ``PPROT`` is ignored.
- A block reset returns every register to its reset value, including the
  status held in ``tdy_err``.
- Writes to RO fields are ignored without an error. Reserved bits read as
  zero.
- Offsets are byte addresses, and every register is DW aligned. The low two
  address bits are ignored.

Access types:

===== ===========================================================
RW    read and write
RO    read only, set by hardware
W1C   read, and each bit written as 1 is cleared
W1S   write 1 to start an action, reads as zero
===== ===========================================================

Global bank
~~~~~~~~~~~

====== ================ ==========================================
Offset Name             Contents
====== ================ ==========================================
0x000  ID               fixed identifier
0x004  VERSION          register map version
0x008  BUILD            build options
0x010  ECAM             root bus and ECAM bus range
0x014  ERR_RSP          UR response modes
0x018  AXI_CTL          maximum AXI burst, strict write ordering
0x020  RAS_PENDING      per-port pending root errors
0x024  RAS_ENABLE       per-port enables of ``o_ras_irq``
0x030  MSI_BASE_LO      MSI window base, bits 31:12
0x034  MSI_BASE_HI      MSI window base, bits 63:32
0x038  MSI_CTL          MSI window enable and size
0x100  OWIN0 to OWIN7   outbound windows, 0x20 apart
0x200  IWIN0 to IWIN3   inbound windows, 0x20 apart
====== ================ ==========================================

Identification and build
~~~~~~~~~~~~~~~~~~~~~~~~

======== ======= ========== ====== ==========================================
Register Bits    Field      Access Reset and meaning
======== ======= ========== ====== ==========================================
ID       31:0    ID         RO     0x54445243 (ASCII "TDRC")
VERSION  7:0     MINOR      RO     0x00
VERSION  15:8    MAJOR      RO     0x01
BUILD    3:0     NUM_PORTS  RO     number of root ports built (1 to 4)
BUILD    8       P2P_EN     RO     peer-to-peer and ACS built
BUILD    9       ECRC_EN    RO     ECRC built
BUILD    10      HOTPLUG_EN RO     hot-plug slot registers built
======== ======= ========== ====== ==========================================

BUILD reads 0x00000704 in the full build and 0x00000004 in the four-port build
without options.

ECAM, responses and AXI
~~~~~~~~~~~~~~~~~~~~~~~

======== ====== ============= ====== ===== ===================================
Register Bits   Field         Access Reset Meaning
======== ====== ============= ====== ===== ===================================
ECAM     7:0    ROOT_BUS      RW     0x00  bus number of the root ports
ECAM     15:8   BUS_LAST      RW     0xFF  last bus decoded in a CFG window
ERR_RSP  0      UR_CFG_SLVERR RW     0     UR on a configuration request: 0
                                             OKAY with all-ones data, 1
                                             SLVERR
ERR_RSP  1      UR_MEM_SLVERR RW     1     UR on a memory or I/O request:
                                             same encoding
AXI_CTL  1:0    MAX_BURST     RW     3     largest manager burst, 64 << n
                                             bytes (64 to 512)
AXI_CTL  8      STRICT_ORDER  RW     0     1: a posted write without RO waits
                                             for the B of every earlier write
                                             of its port
======== ====== ============= ====== ===== ===================================

A configuration window adds its translation like the other windows, and the
result is an absolute ECAM address. A window whose offset 0 is bus ROOT_BUS is
programmed with translation ROOT_BUS << 20. Bus numbers below ROOT_BUS or above
BUS_LAST are master aborts.

RAS summary
~~~~~~~~~~~

=========== ==== ====== ====== ===== ======================================
Register    Bits Field  Access Reset Meaning
=========== ==== ====== ====== ===== ======================================
RAS_PENDING n    PORTn  RO     0     port n has an enabled root error
                                       pending (its ``tdy_err`` interrupt)
RAS_ENABLE  n    PORTn  RW     0     port n may raise ``o_ras_irq``
=========== ==== ====== ====== ===== ======================================

``o_ras_irq`` is the OR over the ports of RAS_PENDING and RAS_ENABLE, one
register stage after the pending bit. The pending bit of a port falls when
software clears the root error status bits that caused it.

Windows
~~~~~~~

The MSI window, the eight outbound windows and the four inbound windows share
one layout. An outbound window i sits at 0x100 + 0x20 * i and an inbound window
i at 0x200 + 0x20 * i. Offsets 0x0C, 0x18 and 0x1C of each window are holes.

====== ======== ===== ========= ====== ====== ===============================
Offset Register Bits  Field     Access Reset  Meaning
====== ======== ===== ========= ====== ====== ===============================
+0x00  BASE_LO  31:12 ADDR      RW     0      base address bits 31:12
+0x04  BASE_HI  31:0  ADDR      RW     0      base address bits 63:32
+0x08  CTL      1:0   TYPE      RW     0      outbound only: 0 off, 1 memory,
                                                2 I/O, 3 configuration (ECAM)
+0x08  CTL      0     ENABLE    RW     0      inbound and MSI window
+0x08  CTL      13:8  SIZE_LOG2 RW     12     window size is 2^n bytes
+0x10  XLAT_LO  31:12 ADDR      RW     0      translation bits 31:12, not in
                                                the MSI window
+0x14  XLAT_HI  31:0  ADDR      RW     0      translation bits 63:32, not in
                                                the MSI window
====== ======== ===== ========= ====== ====== ===============================

Bits 11:0 of BASE_LO and XLAT_LO read as zero. A SIZE_LOG2 write below 12 is
stored as 12. An address A hits a window when A and the base agree in every
bit from SIZE_LOG2 up, so base bits below SIZE_LOG2 are ignored. The
translated address is the translation plus the offset of A inside the window
(the bits of A below SIZE_LOG2), modulo 2^64. For an outbound window A is the
AXI address and the result the PCI Express address. For an inbound window A
is the PCI Express address and the result the AXI address. For a
configuration window the result is an absolute ECAM address. When two windows
hit the same address, the lowest numbered one is used.

Port bank
~~~~~~~~~

Offsets are relative to the port bank base. The error status, first error
pointer, header log, root error status and source IDs are held in the port's
``tdy_err``. Every write into a port bank is also passed to the units of that
port on ``o_reg_wr`` (offset and data, with the bytes whose strobe is low
zeroed), and the W1C and W1S fields act on it. A W1C write has taken effect
when its APB transfer completes, so the next read sees the result. DPC_STATUS
is held by the port's containment unit, and SW_TRIGGER and the release write
reach it on ``o_reg_wr``.

====== ================ ====================================================
Offset Name             Contents
====== ================ ====================================================
0x000  UNC_STATUS       uncorrectable error status
0x004  UNC_MASK         uncorrectable error mask
0x008  UNC_SEVERITY     uncorrectable error severity, 1 fatal
0x00C  COR_STATUS       correctable error status
0x010  COR_MASK         correctable error mask
0x014  FIRST_ERR        first error pointer
0x018  HDR_LOG0 to 3    header log, DW0 to DW3 at 0x018, 0x01C, 0x020, 0x024
0x028  ROOT_ERR_CMD     root error reporting enables
0x02C  ROOT_ERR_STATUS  root error status
0x030  ERR_SRC_ID       error source IDs
0x034  ECRC_CTL         ECRC generation
0x040  DPC_CTL          containment control
0x044  DPC_STATUS       containment status
0x050  ACS_CTL          access control
0x054  ACS_EGRESS       egress control vector
0x060  CTO              completion timeout
0x064  CRS_INTERVAL     CRS retry interval
0x068  CRS_LIMIT        CRS retry total limit
0x06C  TX_STALL         transmit stall limit
0x070  REPLAY_TIMER     replay timer limit
0x074  ACKNAK_TIMER     AckNak latency limit
0x078  UPDATEFC_TIMER   UpdateFC period
0x080  LINK_STATUS      link and data link state
0x090  PM_CTL           PME_Turn_Off request and acknowledge status
0x094  PM_TO_LIMIT      PME_TO_Ack wait limit
====== ================ ====================================================

Error status, mask and severity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

UNC_STATUS (W1C), UNC_MASK (RW) and UNC_SEVERITY (RW) use the same bit for
each error. Bits not listed are reserved, read as zero and ignore writes.

=== ================= ============= ========== =============
Bit Field             Status reset  Mask reset Severity reset
=== ================= ============= ========== =============
4   DL_PROTOCOL       0             0          1
5   SURPRISE_DOWN     0             0          1
12  POISONED          0             0          0
13  FC_PROTOCOL       0             0          1
14  CPL_TIMEOUT       0             0          0
15  CA                0             0          0
16  UNEXPECTED_CPL    0             0          0
17  RX_OVERFLOW       0             0          1
18  MALFORMED         0             0          1
19  ECRC              0             0          0
20  UR                0             0          0
21  ACS               0             0          0
22  TX_STALL          0             0          1
=== ================= ============= ========== =============

UNC_SEVERITY resets to 0x00462030. Bit 22 is the transmit stall error and,
unlike the internal error of AER that shares its position, is unmasked after
reset.

COR_STATUS (W1C) and COR_MASK (RW) share their bits likewise.

=== ================= ========== ===========================================
Bit Field             Mask reset Meaning
=== ================= ========== ===========================================
0   RECEIVER          0          receiver error reported by the MAC path
6   BAD_TLP           0          LCRC or sequence error
7   BAD_DLLP          0          DLLP CRC error
8   REPLAY_ROLLOVER   0          REPLAY_NUM rolled over
12  REPLAY_TIMEOUT    0          replay timer expired
13  ADVISORY_NF       1          uncorrectable error reported as advisory
=== ================= ========== ===========================================

COR_MASK resets to 0x00002000, as in AER. Header log overflow (bit 15) is not
implemented and reads as zero, because the header log holds one header.

First error and header log
~~~~~~~~~~~~~~~~~~~~~~~~~~

========= ==== ===== ====== ===== ===========================================
Register  Bits Field Access Reset Meaning
========= ==== ===== ====== ===== ===========================================
FIRST_ERR 4:0  PTR   RO     0     bit number of the first unmasked
                                    uncorrectable error
HDR_LOGi  31:0 DW    RO     0     header DW i of that error, first byte on
                                    the wire in bits 31:24
========= ==== ===== ====== ===== ===========================================

PTR and the header log are valid while the UNC_STATUS bit that PTR names is
set. Clearing that bit lets the next unmasked uncorrectable error record
itself. An error without a header (surprise down, for example) records PTR
and a header log of zero. A 3 DW header (Fmt 000b or 010b) leaves HDR_LOG3 at
zero, so the first data DW of a write, an AtomicOp or a completion is never
logged.

Root error reporting
~~~~~~~~~~~~~~~~~~~~

=============== ===== ================ ====== ===== ==========================
Register        Bits  Field            Access Reset Meaning
=============== ===== ================ ====== ===== ==========================
ROOT_ERR_CMD    0     COR_EN           RW     0     interrupt on COR_RCVD
ROOT_ERR_CMD    1     NONFATAL_EN      RW     0     interrupt on NONFATAL_RCVD
ROOT_ERR_CMD    2     FATAL_EN         RW     0     interrupt on FATAL_RCVD
ROOT_ERR_STATUS 0     COR_RCVD         W1C    0     ERR_COR received or
                                                      signalled by the port
ROOT_ERR_STATUS 1     MULTI_COR_RCVD   W1C    0     ERR_COR while COR_RCVD
                                                      was set
ROOT_ERR_STATUS 2     UNC_RCVD         W1C    0     ERR_FATAL or ERR_NONFATAL
                                                      received or signalled
ROOT_ERR_STATUS 3     MULTI_UNC_RCVD   W1C    0     same while UNC_RCVD was set
ROOT_ERR_STATUS 4     FIRST_UNC_FATAL  W1C    0     the one that set UNC_RCVD
                                                      was fatal
ROOT_ERR_STATUS 5     NONFATAL_RCVD    W1C    0     an ERR_NONFATAL seen
ROOT_ERR_STATUS 6     FATAL_RCVD       W1C    0     an ERR_FATAL seen
ERR_SRC_ID      15:0  COR_SOURCE       RO     0     requester ID that set
                                                      COR_RCVD
ERR_SRC_ID      31:16 UNC_SOURCE       RO     0     requester ID that set
                                                      UNC_RCVD
=============== ===== ================ ====== ===== ==========================

ECRC generation
~~~~~~~~~~~~~~~

======== ==== ====== ====== ===== ==========================================
Register Bits Field  Access Reset Meaning
======== ==== ====== ====== ===== ==========================================
ECRC_CTL 0    GEN_EN RW     0     append a digest to every TLP the port
                                    originates (Transmit queues and
                                    arbitration, ECRC generation)
======== ==== ====== ====== ===== ==========================================

GEN_EN reads as zero and ignores writes when ``ECRC_EN`` is 0. Received
digests are checked whenever ``ECRC_EN`` is 1, whatever GEN_EN says.

Containment
~~~~~~~~~~~

========== ==== ============== ====== ===== ================================
Register   Bits Field          Access Reset Meaning
========== ==== ============== ====== ===== ================================
DPC_CTL    1:0  TRIGGER_EN     RW     0     0 off, 1 on fatal errors, 2 on
                                              non-fatal and fatal errors, 3
                                              as 2
DPC_CTL    2    CPL_CA         RW     0     status of synthesized
                                              completions: 0 UR, 1 CA
DPC_CTL    3    INT_EN         RW     0     interrupt on trigger
DPC_CTL    8    SW_TRIGGER     W1S    0     software trigger, reads 0,
                                              ignored at TRIGGER_EN 0
DPC_STATUS 0    TRIGGER_STATUS W1C    0     port contained, write 1 to
                                              release once BUSY is clear
DPC_STATUS 3:1  REASON         RO     0     0 unmasked uncorrectable error,
                                              1 ERR_NONFATAL, 2 ERR_FATAL,
                                              3 surprise down, 4 transmit
                                              stall, 5 software
DPC_STATUS 4    BUSY           RO     0     flush in progress
========== ==== ============== ====== ===== ================================

Access control
~~~~~~~~~~~~~~

Both registers read as zero and ignore writes when ``P2P_EN`` is 0.

========== ==== ===================== ====== ===== =========================
Register   Bits Field                 Access Reset Meaning
========== ==== ===================== ====== ===== =========================
ACS_CTL    0    SOURCE_VALIDATION     RW     0     ACS Source Validation
ACS_CTL    1    TRANSLATION_BLOCKING  RW     0     ACS Translation Blocking
ACS_CTL    2    REQ_REDIRECT          RW     0     P2P Request Redirect
ACS_CTL    3    CPL_REDIRECT          RW     0     P2P Completion Redirect
ACS_CTL    4    UPSTREAM_FORWARDING   RW     0     Upstream Forwarding
ACS_CTL    5    DIRECT_TRANSLATED     RW     0     Direct Translated P2P
ACS_CTL    6    EGRESS_CONTROL        RW     0     P2P Egress Control
ACS_EGRESS n    PORTn                 RW     0     1 blocks requests from
                                                     this port to port n
========== ==== ===================== ====== ===== =========================

Note that bits 5 and 6 of ACS_CTL are swapped against the ACS capability.

Timers
~~~~~~

============== ===== ======= ====== ========= ==================================
Register       Bits  Field   Access Reset     Meaning
============== ===== ======= ====== ========= ==================================
CTO            23:0  US      RW     0         completion timeout in µs, 0
                                                selects 50 ms
CTO            31    DISABLE RW     0         no completion timeout
CRS_INTERVAL   15:0  US      RW     1000      wait before a CRS retry, µs
CRS_LIMIT      23:0  US      RW     1000000   total CRS retry time of one
                                                request, µs, 0 fails at the
                                                first CRS
TX_STALL       23:0  US      RW     1000      transmit stall limit, µs, 0
                                                disables
REPLAY_TIMER   15:0  CYCLES  RW     512       replay timer limit, clock cycles
ACKNAK_TIMER   15:0  CYCLES  RW     64        AckNak latency limit, cycles
UPDATEFC_TIMER 15:0  CYCLES  RW     128       UpdateFC period, cycles
============== ===== ======= ====== ========= ==================================

The CRS limit covers the one second that a device may answer CRS after its
reset. The transmit stall limit is the longest time that a stalled port can
hold AXI writes to the other ports.

The link-layer defaults suit a x4 link at 16 GT/s with a maximum payload of
512 bytes, where one symbol time is 0.5 ns and a cycle is 6.25 symbol times.
The AckNak latency follows the usual rule of (512 + 28) x 1.4 / 4 lanes, about
190 symbol times or 30 cycles, plus the receive pipeline, and is rounded to 64
cycles (200 ns). The replay timer is three AckNak latencies plus the ACK
round trip through the partner and is set to 512 cycles (1.6 µs), which is
still inside the 660 cycles of traffic that the replay buffer holds at full
rate. UpdateFC goes out every 128 cycles while credits are returned, in
addition to the immediate update when a type regains credit. These values are
derived from the rule, not taken from the tables of the base specification.

Link state
~~~~~~~~~~

=========== ===== ======== ====== ===========================================
Register    Bits  Field    Access Meaning
=========== ===== ======== ====== ===========================================
LINK_STATUS 0     LINK_UP  RO     link up from the MAC
LINK_STATUS 2:1   DL_STATE RO     0 inactive, 1 FC_INIT1, 2 FC_INIT2,
                                    3 DL_Active
LINK_STATUS 3     FENCE    RO     inbound fence closed
LINK_STATUS 13:8  WIDTH    RO     negotiated width from the MAC
LINK_STATUS 19:16 SPEED    RO     current speed from the MAC, 4 is 16 GT/s
=========== ===== ======== ====== ===========================================

Power management
~~~~~~~~~~~~~~~~

PM_CTL is held in the port's message unit, and its W1S and W1C fields act on
``o_reg_wr``. The handshake is described in Messages and power management.

=========== ===== ============= ====== ===== ======================================
Register    Bits  Field         Access Reset Meaning
=========== ===== ============= ====== ===== ======================================
PM_CTL      0     TURN_OFF      W1S    0     send one PME_Turn_Off, ignored while
                                               TURN_OFF_BUSY is set
PM_CTL      8     TO_ACK        W1C    0     a PME_TO_Ack was received
PM_CTL      9     TURN_OFF_BUSY RO     0     PME_Turn_Off waits for the transmit
                                               queue
PM_CTL      10    TO_TIMEOUT    W1C    0     no PME_TO_Ack within PM_TO_LIMIT of
                                               the TURN_OFF write
PM_TO_LIMIT 23:0  US            RW     10000 acknowledge wait in µs, 0 waits for
                                               ever
=========== ===== ============= ====== ===== ======================================
