Top-level testbench
===================

The top-level testbench drives ``tdy_rc`` from C++ on Verilator. It is written
from the specification documents and the top's port list, without reference to
the RTL bodies. Expected values come from its own models: an endpoint behind
each port with its own data link and transaction layers, a CPU driver on the
AXI subordinate, a memory model on the two managers, and a transaction-level
reference model of the root complex that scores every AXI response and every
TLP that reaches an endpoint.

Structure
---------

One Verilator model is compiled per build, the full build and the reduced
build (``P2P_EN``, ``ECRC_EN`` and ``HOTPLUG_EN`` at 0), and the tests are
chosen at run time with plusargs. Every test starts from a fresh model and a
block reset.

=======================  ====================================================================================================
File                     Contents
=======================  ====================================================================================================
``dv/tb/tb.h``           types and classes shared by the harness and the tests
``dv/tb/tb_sim.cpp``     clock, reset, tick, watchdog, packet trace, access helpers, the standard bring-up (``setup_fabric``)
``dv/tb/tb_mac.cpp``     MAC and link model of one port
``dv/tb/tb_ep.cpp``      endpoint: data link layer and Type 0 function
``dv/tb/tb_switch.cpp``  switch model with three downstream ports
``dv/tb/tb_axi.cpp``     CPU driver, APB driver
``dv/tb/tb_mem.cpp``     host memory model on the two AXI managers
``dv/tb/tb_ref.cpp``     reference model and scoreboard of the outbound path
``dv/tb/tb_dma.cpp``     reference model of the inbound path, DMA setup helpers
``dv/tb/tb_regs.cpp``    register programming through ``include/tdy_rc_regs.h``
``dv/tb/tb_util.cpp``    LCRC, DLLP CRC, TLP packing and framing, forked runs
``dv/tests/*.cpp``       the tests, each registered by name
=======================  ====================================================================================================

Running
-------

The top Makefile includes ``dv/tb.mk``. ``make tb-build`` compiles both
models, and ``make tb-test`` runs every test on both builds from random
initial state and prints one line per test. A single test is run with::

    build/tb/full/Vtb +test=mmio +seed=1 +trace=mmio.trace +verilator+rand+reset+2

=====================  ============================================================
Plusarg                Meaning
=====================  ============================================================
``+test=A,B``          tests to run in order, ``all`` for every test, ``list`` to
                       print the names
``+seed=N``            seed of every random choice in the models (default 1)
``+trace=FILE``        packet trace, one packet per line
``+maxcycles=N``       watchdog per test (default 3,000,000 cycles)
``+updatefc=N``        UPDATEFC_TIMER of every port in ``dma_wr_tput``, to show
                       how far the posted credit loop limits the figure
=====================  ============================================================

Every test ends with ``PASS`` or ``FAIL`` and the reason, and the run ends with
``N passed, N failed``. The exit code is non-zero when a test failed. A failing
concurrent assertion in the RTL fails the test that is running.

``make tb-test`` ends with ``top level: N passed, N failed, N known
failures``. A known failure is a test listed in ``TB_KNOWN_FAIL`` of
``dv/tb.mk``, by name for both builds or as ``full/NAME`` or ``min/NAME``
for one. It is run like every other test, reported with its reason and
counted apart, and it does not fail the run. A known failure that passes
counts as passed and is printed with a request to update the list.

The trace holds one packet per line as ``<cycle> <port> <rx|tx> <tlp|dllp>
<hex bytes>``, with rx meaning into the block. A TLP is given from the STP
token through the LCRC and a DLLP as its six bytes, first byte on the wire
first.

Models
------

MAC and link
~~~~~~~~~~~~

Each port has one MAC model. It paces both directions at 24.6 bytes per cycle
with a byte budget (a beat costs 32 bytes, an end beat ``4 x (end + 1)`` and a
DLLP 8), delays packets by 40 cycles each way, and leaves random idle cycles
inside received packets and random ready-low cycles on transmit. It reports
x4 at 16 GT/s while the link is up.

The model follows ``o_link_disable`` and ``o_link_hot_reset`` in every cycle,
block reset included, because the MAC does not see ``i_rst_n``. While either
is held the link is down, and it comes back 300 cycles after release. A hot
reset also resets the endpoint function. A retrain pulse pauses both
directions for 60 cycles with the link up. A test can drop the link at any
cycle, including after a chosen beat of a received TLP, so no end beat comes.

Error injection is per port and per direction: a bit flip in a TLP at a set
rate (the LCRC then fails at the receiver), DLLP drops at a set rate, and
nullified TLPs sent by the endpoint (end marker with ``err`` and the inverted
LCRC, sequence number not consumed).

Checks on the transmit interface: valid never drops inside a packet, sop only
outside a packet, a DLLP has ``end`` = 1.

Endpoint
~~~~~~~~

The endpoint's data link layer runs DL_Init1, DL_Init2 and DL_Active as the
link layer specification states, numbers and frames its TLPs, keeps them for
replay, purges on Ack, replays on Nak and on its replay timer (600 cycles),
and honours the block's credits. On receive it checks the LCRC and the
sequence number, drops nullified TLPs silently, acknowledges with coalescing
(after 24 cycles or 8 TLPs), acknowledges duplicates at once and sends one Nak
per episode. It checks every DLLP CRC from the block, every Ack and Nak
against its own window, and the credits it advertised (infinite by default).
Modes stop its Acks or its credit returns. A test can also name a TLP at
which the Acks stop: from its arrival until the link goes down, Acks and
Naks carry the sequence number before it, so earlier TLPs are still
acknowledged.

Completion credits have a mode of their own, because the upstream port of a
switch may advertise finite ones. In it the endpoint advertises the header
and data credits that the test gives (0 keeps a field infinite) and returns
them with an UpdateFC once per period that the test sets, and every eighth
period without a change as well. It fails the test on a completion beyond
the credits it has granted, and it counts the completions that leave it no
header credit or fewer than 16 data credits. A test can also queue DLLPs of
its own behind the endpoint's, such as an Ack or Nak outside the block's
window, or a DLLP with a flipped CRC bit or with the error marker.

The function has a Type 0 header with Vendor and Device ID, a 1 MB memory BAR0
backed by a byte array and a 4 KB BAR1, both with the standard sizing
protocol, a command register and a PCI Express capability. Memory reads are
completed in splits that end on 64-byte boundaries and hold up to MPS bytes,
chosen at random. Address ranges of BAR0 can be given a behaviour:

==========================  ==================================================
Behaviour                   Completion
==========================  ==================================================
``UR``, ``CA``              one completion with that status
``POISON``                  every split with EP set
``DROP``                    none
``LATE``, ``DELAY``         the normal splits, held for a set number of cycles
``MALFORMED``               one CplD whose Length exceeds the Byte Count
``SPLIT64``                 a split at every 64-byte boundary, held for a set
                            number of cycles
``POISON_FIRST_LATE_REST``  first 64-byte split poisoned at once, rest held
==========================  ==================================================

Configuration requests can be answered with CRS a set number of times. The
endpoint also flags a tag reused by a requester while a completion for that
requester ID and tag is still queued.

CPU driver and manager memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The CPU driver issues AR and AW from queues with random valid gaps, keeps up
to 64 reads and 64 writes outstanding, applies random R and B backpressure,
and sends the W beats of a burst after its AW. It checks RLAST, that every R
and B names an ID with a transaction outstanding, and that no B comes before
the last W beat.

Host memory
~~~~~~~~~~~

The host memory model sits on both managers and keeps one memory image for
the two. It accepts AW, W and AR with a random ready (per test), holds any
channel off until a set cycle, and answers after a latency drawn per burst
between a minimum and a maximum (fixed at 200 cycles for writes and 300 for
reads in the throughput tests). Responses of different IDs may overtake each
other and R beats of different IDs may interleave, as AXI4 allows, while
each ID keeps its order. B and R valid are held back at random, and a
response stays on the bus until its handshake.

Every port has its own random stream in the memory model, seeded from the
run's seed and the port number. A port's latencies, its ready cycles (drawn
only while a request of that port is presented) and the gaps before its B
and R come from that stream, and only the pick among due responses of both
ports comes from a stream of the manager. The draws of one port therefore
do not depend on another port's traffic. A test can restart every stream,
and the containment acceptance tests do so at the start of the other ports'
workload in both runs, so the healthy ports meet the same latencies in the
baseline and in the failure run.

Forked runs
~~~~~~~~~~~

``run_forked`` runs part of a test in a forked copy of the process. The copy
starts from exactly the state of the model and of every testbench model at
the fork, random streams included, and returns its result through a pipe.
It writes no packet trace and no coverage, and its failed checks, its
exception and its RTL assertion failures count against the test. The
containment acceptance tests run their baseline this way and the failure
run in the simulation itself, both from the state after the setup, so the
two see the same stimulus up to the trigger. The model is built without
``--threads`` and evaluates on the thread that calls it, which fork needs,
because the copy has that thread only.

Write data reaches the memory image at one of three points, chosen per
test:

==================  ==============================================================
Visibility          Writes land
==================  ==============================================================
``AT_W``            with their last W beat (default)
``AT_B``            when their B is presented
``OUT_OF_ORDER``    at a random time before their B, so writes of one AWID to
                    different lines become visible out of order; writes to one
                    line keep their order
==================  ==============================================================

Error injection gives SLVERR or DECERR to the B or R of bursts that touch a
chosen address range, once or always. A failed write leaves memory unchanged
and a failed read returns EEh bytes.

The model checks every burst against the rules that hold whatever TLP it
carries: size 6, INCR, AxPROT 010b, AxCACHE 0011b or 0001b, no lock, an
address on a 64-byte line, no 4 KB crossing, no more bytes than MAX_BURST
allows, one AWID per port (low seven bits zero), WLAST on the last beat, no W
beat without an AW, and valid and payload held until the handshake. While
``i_rst_n`` is low no valid or ready output of the managers may be high.
Every handshake is reported to the inbound reference model.

Inbound DMA at the endpoint
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The endpoint sends MemWr and MemRd upstream with any address, length, byte
enables, Relaxed Ordering, ID-Based Ordering, No Snoop, TC, AT, poison and
requester ID, and can send a TLP exactly as built, malformed ones included.
Its own requests use its captured bus number as requester ID and take their
tags from a range the test sets, 00h to FFh by default, up to the 10-bit tags
100h to 3FFh.
The transmitter honours the block's credits per type: a posted TLP passes
requests and completions that wait for credits, nothing passes a waiting
posted TLP, and each type keeps its order. Every TLP is reported to the
inbound reference model at its first transmission, so replays are not
counted twice. A hook lets a test act when a CPU read reaches the endpoint
(the producer and consumer tests send their data writes there, ahead of the
completion), and the Completer ID and attributes of its completions can be
set.

ECRC
~~~~

The endpoint checks the digest of every TLP it receives with TD set. It
uses a table-driven CRC-32 of its own (``dv/tb/tb_ecrc.cpp``), kept apart
from the bit-serial LCRC of ``tb_util.cpp``, with Type bit 0 and EP taken as
1, and expects the complemented reflected remainder, low byte first. A test
can also require that every TLP from the block has TD set, or that none has.
On transmit the endpoint appends a digest to every TLP in one mode, and to a
single request or completion when the test asks for it, either good or with
one bit flipped.

In the full build the inbound reference model treats a bad digest as the
check stage does: UNC_ECRC with the TLP's header, a posted write dropped and
a request answered with UR. The outbound reference model predicts SLVERR for
a CPU read whose completion carries a bad digest. In the reduced build both
models ignore the digest.

The trace re-check (``dv/scripts/check_trace.py``) computes the ECRC of every
TLP with TD set, with its own CRC and the variant bits set, and fails on a
bad digest. For ``ecrc_rx``, whose endpoints send bad digests and malformed
TLPs on purpose, bad digests into the block and malformed TLPs are counted
instead (``--bad-ecrc-ok``, ``--malformed-ok``), and for ``p2p_ecrc`` bad
digests into the block. A bad digest from the block always fails.

The peer model compares a forwarded TLP without its digest. For
``p2p_ecrc`` the endpoint hands every new TLP it receives to the test with
its digest, and the test keeps the TD and digest of each peer TLP as sent
and compares both at the target. The endpoint can also answer a memory read
with completions that carry a digest exactly when the read did.

Reference model
~~~~~~~~~~~~~~~

The reference model is told every register and bridge setting the test
programs. At each AR and AW handshake it predicts the outcome of the
transaction from the outbound windows (translation included), ECAM decode,
bridge windows, link state, UR modes and the endpoint's behaviour for the
addressed bytes. The outcome is good data, the UR mapping, SLVERR, DECERR,
the CRS Software Visibility value, or, across a link loss, either good data or
the UR mapping. Read data come from a shadow of each endpoint's memory that
is updated when a write is issued. Responses are checked exactly once and in
AXI order per ID, beat by beat on the addressed byte lanes.

Every TLP that reaches an endpoint is checked against the same prediction:
requester ID, tag width for the tag mode (non-posted requests only, because
the tag of a posted request is reserved), byte-enable rules, no 4 KB
crossing, MRRS, and for configuration requests the type, bus, device,
function, register, byte enables and data. MemWr TLPs must match, in order,
the greedy cut of each burst into TLPs at splits of min(MPS, 512) bytes that
the outbound specification gives. I/O requests are predicted from the bridge
I/O windows that the test declares. The endpoint has no I/O space, so an IORd
or IOWr must reach it with its address, byte enables and data and is then
answered with the UR mapping.

With ``check_np_order`` set, the model also counts the MemWr TLPs it predicts
for each port, at the AW handshake, and those that arrive. A memory read,
configuration request or I/O request must find at its endpoint every MemWr
of its port whose AW came in an earlier cycle than its own AR or AW. A read
split is matched to the open reads that cover its address, and the one with
the fewest earlier writes sets the bound. The option is off by default and
set by ``np_write_order``.
Every strobed byte of a write must arrive exactly once and in issue order,
and every byte of a read must be requested exactly once and no other byte.
At the end of a test every prediction must have been answered and every
predicted byte seen.

The rules come from the outbound, completions, link layer, registers and
interface specifications. Tests avoid reading bytes while a write to them is
outstanding, because the interface specification leaves that order free on
AXI.

The inbound reference model takes every TLP an endpoint sends and decides
its route as the receive check stage does: malformed (TC, MPS, MRRS of the
root port for reads, 4 KB, byte enables, size against Length), then UR (AT,
Bus Master Enable, the port's own window, no inbound window), then
poisoned, then host write or host read through the lowest numbered inbound
window that hits. From that it predicts:

* for a host write, the AXI bursts in order (cut at every multiple of
  ``64 << MAX_BURST``, lines touched, AxUSER the requester ID, AxCACHE from
  No Snoop, WSTRB exactly the enabled bytes with their data), and the memory
  image;
* for a host read, the AR bursts with their read slot (a ring of 128 per
  port), and the completions cut at every multiple of MPS with their Byte
  Count, Lower Address, length, attributes, Completer ID and data taken from
  the memory image when the read was sent;
* for a UR request, one completion without data, and for every error the
  UNC_STATUS bit and the header that the first one logs;
* for a failed B, a logged CA and a lost write; for a failed R, a CA
  completion in place of the first completion that holds a byte of the burst,
  and nothing after it.

Bursts must reach AXI exactly once and in order per port, and completions in
address order within a request, while any interleaving between requests is
accepted. At every AR it checks that each earlier host write of the port (of
the same requester with IDO) has had its B, and in strict mode that the
first AW of a write without RO finds no earlier burst of its port waiting
for B. At the end every predicted burst and completion must have been seen,
host memory must equal the image byte by byte, and no other byte may have
changed.

The first error is compared in FIRST_ERR and HDR_LOG0 to 3
(``regs_check_first_error`` in ``dv/tb/tb_regs.cpp``). The pointer must name
the bit of the first error that the model logged (the lowest bit if an event
has several), and the header log must hold the header DWs of its TLP, with
HDR_LOG3 zero for a 3 DW header. The model takes as first error the one
logged while its expected UNC_STATUS is zero. This matches the register rule
because these tests leave every error unmasked and clear the whole status at
once. The inbound model, the peer tests, ``meet_peer_cpu``, ``meet_peer_ack``
and ``ecrc_rx`` all use it whenever UNC_STATUS equals the expected value and
the model holds a header. Where a peer test accepts UR as optional
(``p2p_r8``, ``p2p_source_dpc``) the first error is not compared. Behind a
TLP prefix only HDR_LOG0 to 2 are compared, because the register
specification gives no header size there.

Containment model
~~~~~~~~~~~~~~~~~

The containment tests add three parts of their own (``dv/tb/tb_dpc.cpp``).

* A containment model that mirrors DPC_CTL and the error masks and
  severities the test programs. It decides whether an event triggers and
  with which REASON, and predicts DPC_STATUS, RAS_PENDING and the release.
  When a trigger is predicted, the reference model answers every read
  outstanding on the port with SLVERR, lets posted writes end with OKAY or
  SLVERR, and predicts SLVERR without a TLP for every new request until the
  release.
* An inbound write stream. Each MemWr from an endpoint has its own 256-byte
  slot in one inbound window and its own data, and a monitor on the MAC
  receive interface records the cycle and link-layer order in which the
  block took it.
* A monitor on the W channels of both managers that records every byte
  written into the inbound window. The fence check takes the writes of the
  failing port in stream order: those taken at or after the trigger (the
  triggering TLP, the link loss or the cycle the APB write completes) must
  never reach AXI, those before must reach memory as a prefix with at most
  one write cut at a burst boundary, and those taken more than 1,000 cycles
  before the trigger must have arrived.
  The monitor also counts the bursts of each port from AW to B and from AR
  to the last R, and BUSY must not read 0 while any of them is open.

Hot-plug bench
~~~~~~~~~~~~~~

The hot-plug tests use ``dv/tb/tb_hp.cpp`` together with the inbound write
stream and fence check of the containment tests.

* The MAC model drives ``i_slot_present`` of its port. A removal lowers
  presence and drops the link in the same cycle and holds the link down. An
  insertion puts a new endpoint object behind the MAC, with its own BAR
  sizes and memory, raises presence and leaves the link down until the test
  releases it. The reference model knows only the devices of the setup, so
  the test checks the new device's data itself.
* A slot model in the test holds Presence Detect Changed, Data Link Layer
  State Changed, their enables and Hot-Plug Interrupt Enable, and predicts
  Slot Status, one root port MSI for each rise of the enabled condition while
  MSI Enable is set, and the port's own INTA otherwise. An MSI owed while
  the vector is masked waits in its Pending bit until unmask, and clearing
  MSI Enable discards it. The test tells it
  each event once it has made it happen.
* The root port MSIs on the managers are taken out of the inbound model's
  stream and checked against the Message Address, Message Data and the root
  port's requester ID.
* Every Set_Slot_Power_Limit that reaches an endpoint is recorded with its
  value and scale, and its header fields are checked. The trace re-check
  decodes its payload as cocotbext-pcie reads a payload DW, low byte first
  as for configuration write data, because cocotbext-pcie has no packer for
  the message, and fails when bits 31:10 of that DW are not zero.
* A monitor records, per port, the cycle in which each new AW or AR valid is
  presented on a manager. The inbound specification stops new requests when
  DL_Active falls but gives no cycle count, so the surprise removal test
  allows 8 cycles of register stages after the link loss.
* The enumeration of a new device runs the enum test's enumerator through the
  block from the root bus. The expected bus numbers, windows and BARs are
  computed by the test with the same allocation rules for one endpoint
  behind a root port. For a switch inserted behind a port, the switch and
  its endpoints are those of the enum test's topology file, and the result
  is compared with the same expected file from cocotbext-pcie.
* To place a slot event in the cycle of a W1C, the W1C is sent on an idle
  subordinate without valid gaps, and MSI Enable is clear so that the
  port's own INTA on pin A follows the changed bit. The test measures the
  cycles from the event to pin A and from the W1C to pin A, twice each, and
  fails if they differ. It then places the event from two cycles before to
  two cycles after the W1C's cycle.

Peer-to-peer model
~~~~~~~~~~~~~~~~~~

The peer-to-peer tests add a model of their own (``dv/tb/tb_p2p.cpp``). It
takes part in the routing of the inbound model, so it decides every memory
request an endpoint sends in the order of the receive check stage: an ACS
violation (source validation against the receiving port's secondary to
subordinate range, translation blocking, egress control towards the target
port), then UR (AT, Bus Master Enable, a target port that is down, the
port's own window, no inbound window), then poisoned. A request for another
port's bridge memory or prefetchable window is a peer request unless
Request Redirect sends it on to the inbound windows. In the reduced build
no request is a peer request.

In the reduced build the model still counts the requests that the full build
would send to another port. Each one must be taken by an inbound window or
refused as UR. A refused read must get exactly one UR Cpl from its own root
port, and a peer test that compares UNC_STATUS of a port after such a
refusal must find UR set. At the end the model fails the test if no such
request was sent or if any TLP was forwarded to another port. The counts are
printed in the log.

The model keeps, per source port and target port, the peer writes in send
order, and, per requester ID and tag, the peer reads with the data their
bytes must hold. That data comes from a shadow of each target function's
BAR, updated when a peer write is sent. Where a peer request reaches an
endpoint (the endpoint of a port, or a function below a switch), the model
checks:

* the TLP is the one sent, unchanged, and reached the port its address names;
* a peer write is the oldest outstanding write of its source to that port;
* a peer read comes after every earlier peer write of its source to that
  port;
* a peer write without RO, and a peer read, come after the B of every earlier
  host write of their source port (design review S1, and the stamp rule of
  ``tdy_ord_rx``).

Every completion an endpoint sends for a peer read must reach the
requester's port unchanged and in order, after every earlier peer write of
the completer's port to that port (without RO), and after the B of earlier
host writes of the completer's port. Its data must equal the shadow. A
completion for a requester bus in another port's range and no open read must
be forwarded to that port. Any other completion whose Requester ID is not
the root port's own is an unexpected completion.

A test tells the model when a target goes down (containment or link loss)
and when it is back in DL_Active. A monitor on the MAC transmit interface
marks the peer reads whose first beat has left for the target. At the
event, every read that has neither left nor reached the target must get
exactly one completion from the root complex: Completer ID {ROOT_BUS, target
port, 0}, UR, or CA when the target is contained with CPL_CA set, TC and
the RO and NS attributes of the request, and the Byte Count and Lower
Address of a UR completion. When completions of the read have already
reached the requester, the Byte Count is instead that of the last of them
less the bytes it returned (4 x Length less bits 1:0 of its Lower Address),
and the Lower Address is that of the first byte still owed. A read that had
left may get its completion or none. A read sent less than 200 cycles before
the event may instead get UR from its own root port, and its port may then log UNC_UR. The writes that
reach a target across the event must be a prefix of each source's stream,
and a write from before the event that reaches the returned link is an
error. The tests send no peer request to a target in the 300 cycles around
its return to DL_Active, because that race is not modelled.

With ``answer_unacked`` set, the model also follows the Ack and Nak DLLPs
that the block receives and the sequence number of each peer read it
transmits. A read that had left but whose sequence number the partner had
not acknowledged when the target went down is then owed exactly one
completion from the root complex, like a read that never left, and only an
acknowledged read may go unanswered. An Ack moves ACKD_SEQ only after the
link layer's receive pipeline, and a link that leaves DL_Active clears that
pipeline, so the model accepts either outcome for a read whose Ack reached
the block less than 16 cycles before its target went down. ``meet_peer_ack``,
``p2p_cpl_ack_loss`` and ``p2p_source_dpc`` set it, the other peer tests do
not yet. A read whose completion from the device reaches its requester is
then answered, and a completion from the root complex for it as well is an
error.

A transmit stall flush of a target that stays up is told the same way, but
writes may then be lost from the middle of a stream, the rest in order, and
a queued read gets either one UR from the root complex or, if it was not
yet in the NP queue, its normal completions. When a source port goes down,
its writes that arrive must be a prefix, its reads may go unanswered, and
none of them may arrive after it is back. A test whose source writes wait at
a target that has not drained tells the model that the source is back only
once that target has drained, because the specification does not say whether
a write that had already left the source is delivered. A write sent before
its source went down is not held to the B of earlier host writes, because the
inbound model forgets the port then and counts its posted TLPs afresh.

The switch model on port 3 carries two functions. Their own requests are
sent on the switch's link with their requester IDs, and peer requests for
their BARs are routed to them by the switch. The order of requests below
the switch is judged where they leave the link, because the switch model
delays requests to its functions but not completions. Each source endpoint draws its
tags from its own quarter of the 256.
A test can also let a read that had left for a target going down get the
synthesized completion (``answer_left_reads``), and then judges by itself
which of those reads must get one.

Tests
-----

Every test runs with seed 1 and assertions on, on both builds, from random
initial state. Intervals in microseconds are shortened in some tests by a
tick every 4 cycles instead of every 320, and the table says where.

.. list-table::
   :header-rows: 1
   :widths: 12 38 38 12

   * - Test
     - Stimulus
     - Checks
     - Covers
   * - ``tb_selftest``
     - none through the block
     - LCRC and DLLP CRC against values from zlib and cocotbext-pcie, TLP
       packing, STP token, AXI lane arithmetic
     - the harness
   * - ``ecam_rp``
     - ECAM reads and writes of every root port header: IDs, class code,
       header type, bus numbers, memory window, byte reads, capability walk;
       device 4, function 1, 8-byte and two-beat accesses; UR in both
       configuration modes
     - values against the register header's constants and the written
       values, responses from the reference model, no TLP
     - local configuration decode
   * - ``ecam_ep``
     - bus numbers and windows on all four ports, CfgRd0 of the endpoint ID,
       BAR sizing and programming, device 1 and function 1 on the secondary
       bus, a Type 1 read and write below it, a memory read through the new
       BAR
     - ID and sizing values from the endpoint model, every configuration TLP
       field, B of a configuration write only after its completion can have
       arrived
     - outbound configuration path end to end
   * - ``mmio``
     - 300 writes then 200 reads, then 400 mixed, on all ports with 32 IDs,
       sizes 1 to 64 bytes, 1 to 256 beats up to 4 KB, unaligned starts,
       random strobe density, R and B backpressure 30 %; one ID across all
       four ports
     - every response and TLP as above, the MemWr cut of every burst exactly
       as the outbound specification gives it, endpoint memory byte by byte
       against the shadow, managers idle
     - outbound memory path, write splitting, read splitting, order per ID
   * - ``np_write_order``
     - the endpoints advertise 2 posted headers; on ports 0 and 3 in turn
       the endpoint stops returning credits, the CPU writes a narrow INCR
       burst of 41 one-byte beats with AXI ID 5 (41 MemWr, more than the
       posted queue holds), and 200 cycles later sends with ID 5 a MemRd, a
       CfgRd0, a CfgWr0 to the device below the port or an IOWr through a
       bridge I/O window; the CfgWr0 and IOWr cases again with 48 one-DW
       writes whose AW follows the request's; the credits return 2,000
       cycles later
     - exactly 2 MemWr pass during the hold; the request reaches the
       endpoint once and after all 41 MemWr, and fewer than 16 of the later
       writes reach it first; the order check of the reference model, every
       response and TLP as in ``mmio``
     - non-posted requests behind earlier posted writes (PCIe ordering rule
       C2a)
   * - ``errors``
     - port 0: reads that get UR (both memory modes), CA, poisoned, dropped
       (timeout 500 µs, fast tick), malformed, 64-byte splits; an unexpected
       completion; every port: a read answered CA, an unexpected CplLk,
       a configuration read answered CRS three times; port 1: configuration
       UR in both modes, CRS past its limit, CRS Software Visibility on the
       Vendor ID and on another register; port 3 with its link down; an
       address in no window and one in no bridge window
     - responses from the reference model, UNC_STATUS bits for poisoned,
       malformed, timeout and unexpected completions (the CplLk on every
       port), timeout not before its
       limit, a link-down answer within 200 cycles, retries counted on the
       link
     - error mapping of the interface specification
   * - ``late_cpl``
     - fast tick, timeout 250 µs; on every port, in 8-bit and 10-bit tag
       modes, a read whose completion comes 600 cycles after its timeout,
       followed at once by a read that is in flight when the late completion
       lands; then on port 0 a 128-byte read whose first split is poisoned
       and whose second comes after four further reads and while a fifth is
       in flight
     - no stale data reaches the CPU, timeout, poisoned and unexpected
       completion logged, tag width per mode; the tag reuse seen is printed
     - review finding R2
   * - ``stall_flush_tags``
     - fast tick, TX_STALL 40 µs, containment off, the endpoints of ports 0
       to 2 advertise 2 posted headers; port 0 with 5-bit tags: four one-line
       reads at A answered 2,500 cycles late, from 100 cycles later the
       posted credits held under 24 writes of 256 bytes until the stall
       flushes have discarded every write, then the credits returned and 50
       cycles later four one-line reads at B answered 2,000 cycles late;
       ports 1 and 2 with 8-bit and 10-bit tags: one read at A held 12,000
       cycles, the same stall, then 6 and 14 reads at B one at a time, 300
       cycles late and with address[6:0] of A; the endpoint sends the
       completion of A as soon as a read at B arrives with its tag
     - the reads at A answered with the UR mapping by a flush that leaves
       the link up, while the endpoint still holds them; no read at B
       reaches the endpoint with a tag whose completion the endpoint still
       holds; every read at B answered once, with B's data or an error and
       never with the data of A; nothing logged but the stall and unexpected
       completions
     - tags of reads flushed by a transmit stall
   * - ``link_err``
     - 256-byte writes and 512-byte reads on ports 0 and 1, first
       error-free, then six passes with one TLP in 500 corrupted in each
       direction on every port, 2 % of DLLPs dropped and one TLP in 500
       nullified by the endpoints
     - every byte exactly once and in order, UNC_STATUS zero on every port,
       no bad TLP from the block other than the corrupted ones, goodput at
       least 85 % of the error-free run
     - link-error requirement, review findings R1, R3 and R12 in part
   * - ``link_loss``
     - on every port in turn: 48 delayed reads and 16 writes on the port and
       reads on the others, the link lost after a middle beat of a received
       completion, back after 3,000 cycles; then 16 writes of 256 bytes and 8
       reads, the link lost after a middle beat of a transmitted write, back
       after 1,000 cycles; after each loss a read in the cycle the link comes
       up and one in the cycle the endpoint reaches DL_Active
     - every request answered exactly once with good data or the UR mapping
       within 4,000 cycles, surprise down logged, UR for the access at link
       up, normal service and configuration reads afterwards
     - link loss mid-TLP, link-down flush
   * - ``acknak_outside_window``
     - replay timer 8,000 cycles; on each port in turn the endpoint holds
       its Acks for six 64-byte writes, then sends a Nak and an Ack of
       SENT_SEQ + 1, SENT_SEQ + 2048 and ACKD_SEQ - 1, and then a Nak of
       ACKD_SEQ; afterwards writes and reads on every port
     - nothing replayed for the DLLPs outside the window, UNC_STATUS
       DL_PROTOCOL alone with FIRST_ERR 4 and a zero header log, COR_STATUS
       clear; the Nak of ACKD_SEQ replays exactly the six writes, so
       ACKD_SEQ did not move and nothing was purged; every write once and
       in order by the reference model; no status after the later traffic
     - Ack and Nak outside the replay window
   * - ``nak_during_replay``
     - replay timer 8,000 cycles; on each port in turn the endpoint holds
       its Acks for eight 256-byte writes, sends a Nak of ACKD_SEQ, and a
       second one 24 cycles after the first
     - more replayed TLPs than are held and fewer than twice that (part of
       the first replay, then all of them), no status logged, every write
       once and in order by the reference model after the Acks resume
     - a Nak during a replay (cover point ``c_nak_during_replay``)
   * - ``bad_dllp_dropped``
     - every endpoint advertises 8 posted header and 128 data credits; on
       each port in turn, with Acks held for six writes and the replay timer
       at 8,000 cycles: a Nak of ACKD_SEQ with a CRC bit flipped, the same
       Nak with a good CRC and the error marker, an Ack of SENT_SEQ with a
       CRC bit flipped, then a good Nak of ACKD_SEQ; then posted credit
       returns stopped and 24 writes, and once the block waits for credits
       an UpdateFC P that carries 16 header and 256 data credits more than
       its CRC covers
     - no replay after the bad Naks and exactly six after the good one, so
       the bad Ack purged nothing; COR_STATUS BAD_DLLP alone, UNC_STATUS
       clear; no posted TLP on the credits of the bad UpdateFC, by the
       endpoint's credit count as well; every write once and in order once
       the credits return
     - DLLPs discarded for their CRC or the error marker
   * - ``cpl_credits_finite``
     - MPS 256; the four endpoints advertise completion credits of 2
       headers (data infinite), 24 data credits (headers infinite), 3
       headers and 40 data credits, and 1 header and 16 data credits, and
       return them every 200 cycles; 16 DMA reads of 512 bytes per port,
       and 1,000 cycles later eight CPU writes of 256 bytes to each port
     - no completion beyond the credits granted (the endpoint's count),
       every completion once, in order and with its data by the inbound
       model, the credits used up at least once on every port; the writes
       at their endpoints within 2,000 cycles while completions of every
       port still wait, and by the reference model; no error logged
     - completions under finite completion credits of the link partner
   * - ``updatefc_starved``
     - UPDATEFC_TIMER 4,000 cycles, MPS 512 on the even ports and 256 on the
       odd ports, AWREADY and WREADY held low; on each port in turn the
       endpoint sends posted writes until it has no header credit left
       (4-byte and 128-byte writes), 15 data credits left, one header credit
       left, or 16 data credits left, and again after the UpdateFC for the
       writes that reached the staging buffer; AXI resumes 1,000 cycles
       after a timer expiry
     - starved cases: the first UpdateFC P on the transmit interface within
       32 cycles of the last W beat of the first burst; the other cases: no
       UpdateFC P within 500 cycles of the resume; after each case the
       endpoint's posted credits come back to exactly the advertised values;
       host memory by the inbound model, no error logged
     - immediate UpdateFC of a starved type, CREDITS_RECEIVED on both sides
       of the starved condition
   * - ``block_reset``
     - traffic on all ports, then ``i_rst_n`` for 16 cycles while the
       endpoints keep their links up, with an AR presented in the first cycle
       after reset
     - no ready or valid output high during reset, the first AR answered from
       reset register values (DECERR), every port takes its link down and
       back, endpoint configuration reads work again
     - block reset in mid-traffic, disable-until-link-down rule
   * - ``stall``
     - fast tick, transmit stall limit 200 µs; the endpoint behind port 0
       stops acknowledging while 256-byte writes go to all four ports; then
       64 reads that never complete hold every tag of port 2 and a
       configuration write follows them while writes go to the other ports;
       then the endpoint behind port 3 stops returning posted credits
     - writes to the other ports never pause longer than the limit plus 108
       cycles (two ticks and the posted-write path), transmit stall logged on
       ports 0 and 3, the configuration write answered SLVERR within the same
       bound, every write to a healthy port delivered, writes to a stalled
       port delivered in order or discarded
     - review finding R9, transmit progress timer
   * - ``tb_mem_selftest``
     - a scripted AXI manager drives the manager outputs without the RTL:
       writes on two IDs, read back, out-of-order visibility, SLVERR and
       DECERR injection, a burst across 4 KB, one above MAX_BURST, a wrong
       AWID
     - data, per-ID order, injected responses, the protocol checks fire
     - the memory model
   * - ``tb_dma_selftest``
     - the inbound reference model fed with the examples of the inbound
       specification: a 256-byte write at 1_0050h with MAX_BURST 3 and 2, a
       512-byte read at 1010h with MPS 256
     - bursts of 5 lines, then 3 and 2 lines; completions of 240, 256 and
       16 bytes with Byte Count 512, 272 and 16; a wrong cut and a wrong
       Byte Count are caught
     - the inbound reference model
   * - ``dma_split``
     - every MAX_BURST setting; per port 40 writes with unaligned starts and
       ends up to MPS (128 or 256, MRRS 4 KB), a write ending on 4 KB, one-DW and QW
       writes with holes in the byte enables, a write of no bytes, reads up
       to 4 KB and the read of no bytes
     - every burst, strobe and data byte, completions, memory image, no
       error logged
     - burst and 4 KB splitting, WSTRB, completion cutting at MPS
   * - ``dma_malformed``
     - per port, each followed by a good write: MemWr above MPS, Length
       against payload size, MemWr and MemRd across 4 KB, MemRd above MRRS,
       byte enables with a hole, Last BE on one DW, TC 1; the first one
       differs per port; then per port a MemWr behind a TPH prefix and a
       MemRd behind a PASID prefix (bit 15 clear), each followed by a good
       request, the read first on odd ports
     - nothing malformed reaches AXI, the good writes do, UNC_STATUS is
       MALFORMED only, header log of the first one (for a prefixed TLP
       HDR_LOG0 to 2 only, the prefix and the first two header DWs, because
       the register specification gives no header size for a TLP that starts
       with a prefix)
     - malformed checks of the receive check stage
   * - ``dma_prefix_td``
     - per port a MemRd or MemWr behind a PASID prefix with bit 15 set, where
       DW0 of a header has TD, then a good write and read
     - as ``dma_malformed``; the TLP behind the prefix has no digest, so
       UNC_STATUS is MALFORMED only
     - a prefix taken as malformed before any digest check
   * - ``dma_ur_ca``
     - port 0: write and read in no inbound window; port 1: poisoned write
       and read, read with AT 2, I/O read; port 2: SLVERR and DECERR on read
       bursts; port 3: SLVERR on a write B
     - UR completions (Byte Count and Lower Address), CA completion at the
       first split of the failed burst and nothing after it, lost write,
       UNC_STATUS bits and header logs, later traffic served
     - inbound error table
   * - ``rx_unsupported``
     - every port: FetchAdd, Swap and CAS with 32- and 64-bit operands, each
       with a 3 DW and a 4 DW header; MRdLk with both headers; IORd, IOWr;
       CfgRd0 and CfgWr0 at the root port's own Command register, CfgRd1 and
       CfgWr1 at the secondary bus; vendor-defined Type 0 Msg and Type 1
       MsgD, PM_Active_State_Nak, Unlock, PME_Turn_Off, Set_Slot_Power_Limit
       and LTR; one PM_Active_State_Request_L1 DLLP. Then Assert_INTx and
       Deassert_INTx on all four pins, ERR_COR, ERR_NONFATAL, ERR_FATAL,
       PM_PME and PME_TO_Ack, and a good write and read. The first TLP
       differs per port
     - one Cpl with UR per request (CplLk for MRdLk, with the Byte Count and
       Lower Address of a read), Completer ID of the port; nothing on AXI
       and no request sent down; one PM_Active_State_Nak per port;
       UNC_STATUS is UR only with the header log of the first refused TLP,
       COR_STATUS clear, Command unchanged; o_intx, ROOT_ERR_STATUS and
       ERR_SRC_ID, Root Status and TO_ACK after the second group
     - refused requests and dropped messages of the check stage, ASPM L1
       refusal, received messages on every port
   * - ``dma_wr_tput``
     - 256-byte MemWr on all four ports, MPS 256, 200-cycle write latency, no
       backpressure; 1,500 cycles of warm-up, 4,000 measured
     - AXI write bytes of each port as TLP bytes (280 per 256) at least 90 %
       of 24.6 bytes per cycle
     - throughput requirement, review finding R10
   * - ``dma_rd_tput``
     - 512-byte MemRd on all four ports, up to 64 open per endpoint, MPS 256,
       300-cycle read latency; 2,000 cycles of warm-up, 4,000 measured
     - completion TLP bytes at each endpoint at least 85 % of link capacity
     - throughput requirement
   * - ``dma_wr_pass_rd``
     - AR held for 8,000 cycles; per port 32 reads of 512 bytes, then 64
       writes of 128 bytes
     - every write has its B while AR is still held and no AR was taken,
       then every read completes
     - posted writes pass blocked reads
   * - ``dma_prodcons``, ``dma_prodcons_ro``, ``dma_prodcons_ido``
     - writes land at their B (200 cycles); 12 rounds on every port of a CPU
       read of the endpoint status word, answered only after the endpoint
       has sent 1 KB of data writes; data with RO in the second test; in the
       third the completion carries IDO and the endpoint's own Completer ID,
       and a write of another function sits between
     - the whole buffer is in host memory when the R data reaches the CPU
     - review findings R6 and R7, completion ordering
   * - ``dma_strict``
     - writes land out of order; 24 rounds per port of four data writes
       (RO every other round) and a flag write, first without, then with
       STRICT_ORDER
     - without strict mode a flag write lands ahead of an earlier write at
       least once (the model is able to show the fault), with strict mode
       never; the strict-mode AW rule
     - review finding R6
   * - ``dma_link_err``
     - 256-byte writes and 512-byte reads on all four ports, error-free, then
       six passes with one TLP in 500 corrupted each way, 2 % of DLLPs
       dropped and one TLP in 500 nullified
     - every burst and completion exactly once and in order, no error
       logged, goodput at least 85 % of the error-free run
     - link-error requirement with inbound traffic
   * - ``dma_rx_full``
     - AXI held for 6,000 cycles while every endpoint sends 96 writes and 32
       reads, 20 % of DLLPs dropped so Acks are lost and the endpoints replay
       into full regions; then 8 long writes followed by 200 one-DW writes
       with AXI held again
     - every byte on AXI and in memory, no error logged, replays happened
     - review findings R3, R4 and R11
   * - ``dma_reset``
     - writes and reads on all ports, block reset once bursts are under way,
       an AR in the first cycle after reset, then DMA again after the links
       return
     - nothing valid or ready on the managers in reset, DECERR for the
       first AR, no manager request while the links are down, normal DMA
       afterwards
     - block reset in mid-DMA
   * - ``dma_random``
     - 600 random operations over all ports: DMA writes and reads with random
       RO, IDO and No Snoop, CPU writes and reads of the endpoints; random
       MAX_BURST, latency 20 to 300, ready 60 %, reordering and interleaving
     - both reference models, memory images of host and endpoints
     - mixed inbound and outbound traffic

   * - ``dpc_fatal``
     - port 1 contained by ERR_FATAL from its endpoint while 64 one-line
       reads hold every tag of the port (completions held at the endpoint)
       and a stream of 128-byte MemWr runs through the trigger; ports 0, 2
       and 3 each carry 128 writes of 256 bytes, 64 reads of 512 bytes and
       256 inbound MemWr of 128 bytes, from 250 cycles before the trigger;
       the same run without the failure as the baseline, in a forked copy
       of the simulation from the same state
     - no MemWr accepted after the ERR_FATAL reaches AXI, memory sees a
       prefix of the stream; each of the 64 reads answered once with SLVERR
       within 4,000 cycles of the trigger; the other ports keep 95 % of
       their baseline throughput over that workload; BUSY clears only with
       no manager burst of the port open; DPC_STATUS, RAS_PENDING and
       ``o_ras_irq``, no surprise down for the own disable, SLVERR for new
       requests, configuration reads after release and retrain
     - containment acceptance test
   * - ``dpc_linkdown``
     - as ``dpc_fatal`` with the link of port 1 dropped instead, held down
       by the MAC for 400 cycles
     - as ``dpc_fatal``, with REASON surprise down and the fence at the
       link loss; the link stays down past the MAC's hold until release
     - containment acceptance test
   * - ``dpc_fatal_short``, ``dpc_linkdown_short``
     - as ``dpc_fatal`` and ``dpc_linkdown`` with half the workload on the
       other ports (64 writes, 32 reads, 128 inbound MemWr each), about
       2,200 cycles
     - as ``dpc_fatal`` and ``dpc_linkdown``, with the throughput of the
       other ports taken over the shorter workload
     - containment acceptance test, short window
   * - ``dpc_fatal_long``, ``dpc_linkdown_long``
     - as ``dpc_fatal`` and ``dpc_linkdown`` with 64 reads of 512 bytes held
       on port 1 (eight on the link, filling its completion buffer, and 56 in
       the read tracker) and R backpressure on 30 % of cycles in both runs
     - as ``dpc_fatal`` and ``dpc_linkdown``: all 64 ARs taken before the
       trigger, 512 R beats of error responses within 4,000 cycles
     - containment acceptance test with the R-channel part of the bound
   * - ``dpc_short_self``, ``dpc_long_self``
     - the workload of ``dpc_fatal_short`` and of ``dpc_fatal_long`` without
       a failure, run in a forked copy and again in the simulation, both
       from the state after the setup
     - every other port's rate equal in both runs (tolerance 0), so the
       throughput measure gives 100 % against itself
     - soundness of the containment throughput measure
   * - ``dpc_fence``
     - four MemWr on each port, then ERR_FATAL (port 0, trigger enable 1),
       a MemWr with TC 1 (port 1), a poisoned MemWr (port 2, enable 2) or
       ERR_NONFATAL (port 3, enable 2), each followed in the next cycle by a
       one-beat MemWr
     - the one-beat MemWr and the triggering MemWr never reach AXI, the
       earlier ones do; REASON per trigger; release and retrain
     - review finding R5
   * - ``dpc_sw``
     - port 2: 32 held reads, 16 writes and a MemWr stream, traffic on the
       other ports, then SW_TRIGGER; later SW_TRIGGER in the write that
       clears TRIGGER_EN, with TRIGGER_EN 0, and in the write that sets it
     - reads answered SLVERR within 4,000 cycles, REASON software, BUSY
       clears, interrupt, fence at the APB write, SLVERR for new requests,
       release and retrain; no effect unless the write's own TRIGGER_EN is
       set
     - software trigger and release
   * - ``dpc_reset_edge``
     - block reset with inbound writes in flight; one DPC_CTL write with
       TRIGGER_EN and SW_TRIGGER from the first cycle after it, while the
       reset hold keeps the link down
     - the trigger counts on a link that is already down, the port stays
       down past the reset hold, the other ports come back, release
     - access in the first cycle after reset
   * - ``dpc_misuse``
     - port 3: ERR_FATAL, a release while BUSY, SW_TRIGGER and a new
       TRIGGER_EN while contained, Link Disable and Secondary Bus Reset
       while contained; then a block reset while contained
     - release ignored while BUSY, REASON unchanged by later triggers, link
       stays down; status cleared by the block reset and the port returns
     - special cases of the containment specification
   * - ``dpc_midtlp``
     - port 2: 48 held reads and a MemWr stream, the link lost after a
       middle beat of a MemWr
     - the cut MemWr never reaches AXI, prefix fence, reads answered within
       4,000 cycles, REASON surprise down, link held down, release
     - link loss mid-TLP with containment on
   * - ``dpc_late_cpl``
     - fast tick, timeout 250 µs; a completion 1,600 cycles after its
       request with trigger enable 1, then 2 with the timeout masked, then
       2 with 16 held reads behind the timed-out one
     - no trigger from the timeout at enable 1 nor from the advisory late
       completion; at enable 2 the timeout contains the port (REASON 0) and
       the held reads get SLVERR within 4,000 cycles
     - completion after its timeout with containment on
   * - ``dpc_rollover``
     - every port in turn: the endpoint stops acknowledging while 16 reads
       are held, SW_TRIGGER at the rollover's retrain pulse; then on port 3
       ERR_FATAL timed to arrive at the rollover
     - link disabled and no retrain while contained, every read answered
       once within 4,000 cycles, release and retrain
     - replay rollover during a trigger
   * - ``dpc_crs_switch``
     - switch with two endpoints on every port in turn; a configuration read
       of the first answered CRS every 50 µs while the second sends ERR_FATAL
     - the read in CRS retry ends with SLVERR, UNC_SOURCE names the second
       endpoint, both answer after release
     - CRS retries while ERR_FATAL arrives from below a switch
   * - ``dpc_isolation``
     - fast tick, stall limit 200 µs; port 0 contained by software and the
       endpoint behind port 3 without posted credits, while the CPU writes
       and reads on all four ports
     - responses for ports 1 and 2 never pause longer than the stall limit
       plus 108 cycles, port 3 contained for transmit stall
     - review finding R9 with containment

   * - ``msi_4k``
     - MPS 256, write latency 20 to 300 cycles, ready 50 %, B and R held
       back 30 %; four rounds on every port of 4 KB in 16 MemWr, an MSI and
       a 4-byte flag write, then four rounds in strict mode with writes
       landing out of order before their B
     - the MSI's AW only once every byte written before it has its B, its
       address, AxUSER, AxCACHE, WSTRB and data; the flag's AW after the
       MSI's AW (after its B in strict mode) and the flag visible only after
       the MSI; host memory image
     - MSI directly behind a 4 KB write, review case S5
   * - ``msi_4k_aw_held``
     - MPS 256; on every port 4 KB in 16 MemWr, an MSI and a flag write
       while the other port of the pair writes 4 KB, with AWREADY of both
       managers held low for 2,000 cycles, in three passes: the hold from
       the AW of the last burst of the 4 KB write (write latency 200 to 600
       cycles), the same with 24 RO writes of 128 bytes behind the MSI, and
       the hold from the last B of the 4 KB write with every B 3,000 cycles
       after its W and 40 RO writes of 256 bytes (two bursts each) behind
       the MSI
     - the last B of the 4 KB write inside the hold; in the third pass 64
       bursts of the port on AXI without their B at that B; exactly one MSI
       AW of the port, after the hold and that B, with the checks of
       ``msi_4k``; exactly one MSI of the port in memory with its data;
       every byte of the 4 KB write in memory; host memory image
     - MSI directly behind a 4 KB write with the manager's AW held off
   * - ``msi_multi``
     - a switch with two endpoints on port 0 and three requester IDs on each
       other port; 24 rounds per port of up to three data writes, one MSI or
       MSI-X write (random RO, 16-bit or 32-bit data, First BE 0011b or
       1111b) and a write behind it, with random RO; then the same with the
       window above 4 GB
     - every MSI written exactly once, in order per port, with its requester
       ID on AxUSER and its data and strobes; no write without RO passes an
       earlier MSI; every MSI after all earlier writes of its port have B
     - MSI window capture, MSI ordering
   * - ``intx``
     - two endpoints below a switch on port 1, whose merged wires share a pin
       after the switch's pin mapping, assert and deassert in turn; port 2
       sends each Assert behind a 128-byte write, a second Assert and single
       Deasserts; then port 2 loses its link and port 1 is contained by
       software (Interrupt Disable is not set, the containment interrupt is
       off)
     - every change of ``o_intx`` is a level that the messages sent lead
       to, in order, and comes after the B of every write sent before its
       message; the wires clear at link loss and containment and work again
       after the link returns
     - INTx virtual wires
   * - ``pme``
     - fast tick; PM_PME three times from different functions of port 1, PME
       Status cleared twice; a PM_PME behind a write with a 1,500-cycle B;
       PME_Turn_Off answered by PME_TO_Ack; PME_Turn_Off without an answer,
       PM_TO_LIMIT 500 µs
     - Root Status after each step (ID, Status, Pending); PM_PME acts only
       after the write's B; the PME_Turn_Off fields; TO_ACK and no
       TO_TIMEOUT after the answer; TO_TIMEOUT at the limit within two ticks
       otherwise
     - PME status and power-management handshake
   * - ``root_irq``
     - on port 3 each root port event in turn (PM_PME with PME Interrupt
       Enable, ERR_COR with COR_EN, software containment with INT_EN, and in
       the full build Presence Detect Changed with its enables), first with
       MSI Enable set, unmasked and masked, then with MSI Enable clear and
       Interrupt Disable toggled
     - one MSI per rise at the Message Address with the Message Data and the
       root port's requester ID; none while masked, the Pending bit set, the
       MSI at unmask; none after a clear; pin A of ``o_intx`` and Interrupt
       Status follow the condition with MSI off, pin A gated by Interrupt
       Disable
     - root port interrupt
   * - ``ecrc_rx``
     - port 0 sends posted writes and port 1 reads with good and bad digests,
       port 0 a poisoned write with a good digest, port 1 two writes one DW
       longer than Length, one with a good digest over every DW; port 2
       completes CPU reads with good digests and two with a bad one; port 3
       has GEN_EN set, sends every TLP with a good digest under inbound and
       CPU traffic and answers one CPU read with a poisoned completion
     - full build: UNC_ECRC for a bad digest and no other bit for that TLP,
       with FIRST_ERR and the header of the first bad TLP, bad writes never
       in memory, bad reads answered with UR, SLVERR for a CPU read whose
       completion is bad;
       reduced build: every digest ignored; both builds: UNC_POISONED for the
       poisoned TLPs with good digests, with FIRST_ERR and the header of the
       poisoned completion in port 3, UNC_MALFORMED for the longer writes,
       host memory byte by byte, the ECRC bit of UNC_MASK and UNC_SEVERITY
       read-write
     - ECRC check
   * - ``ecrc_gen``
     - GEN_EN 0, then 1, then 0 on every port, each time CPU memory, Type 0
       and Type 1 configuration and I/O requests (a bridge I/O window on
       every port), inbound reads completed with data and with UR, PME_Turn_Off and,
       in the full build, Set_Slot_Power_Limit; with GEN_EN 1 also the read
       workload of ``dma_rd_tput``; then GEN_EN on ports 1 and 3 only; then
       GEN_EN of a random port flipped every 50 to 400 cycles for 12,000
       cycles under CPU and inbound read traffic
     - GEN_EN resets to 0 and reads as written (0 in the reduced build); TD
       of every TLP at the endpoints as GEN_EN of its port says, every digest
       good; each kind reached an endpoint; read throughput at least 85 % of
       link capacity, digests included; while GEN_EN flips, each TLP whole in
       one form, and both forms seen
     - ECRC generation
   * - ``ecrc_replay``
     - GEN_EN set and a digest on every endpoint TLP; CPU and inbound traffic
       for 15,000 cycles while the links corrupt one TLP in 100 each way,
       drop 2 % of DLLPs and nullify one endpoint TLP in 200
     - GEN_EN reads as written (0 in the reduced build); every TLP at the
       endpoints with TD as GEN_EN says and a good digest, replays included;
       no UNC_STATUS bit; host memory byte by byte; TLPs corrupted both ways
     - digests across replays
   * - ``hp_events``
     - port 2: presence toggled and the link taken down and up with Link
       Disable, each with its event enable and Hot-Plug Interrupt Enable off
       and on, a second event while the bit is set, the missing enable set
       afterwards, W1C clears with and without byte enables, link events
       with the MSI masked, MSI Enable cleared while an MSI is pending and
       set again; then with MSI Enable clear, Interrupt Disable toggled and
       MSI Enable set while the event is pending; Slot Capabilities written
       with all ones, with the power fields, with byte 3 only and while the
       link is down
     - Slot Capabilities, Slot Control and Slot Status against the slot
       model, root port MSIs, the Pending bit and pin A of ``o_intx`` as
       predicted, nothing on RAS_PENDING or ``o_ras_irq``, one
       Set_Slot_Power_Limit per link up and per write on a link that is up
       with the programmed value, the other ports untouched; in the reduced
       build fixed slot registers and no event, MSI, INTA or message
     - slot events and the hot-plug interrupt
   * - ``hp_surprise``
     - port 1 removed (presence and link drop in one cycle) while 32
       one-line reads held at the device, a configuration read waiting for
       its CRS retry, 16 writes, an inbound write stream and 16 inbound
       reads are in flight, with traffic on the other ports before and after
       it; containment enabled for fatal errors on port 1 in the full build;
       then a link loss on port 3 with its slot still present, and a removal
       of port 2 with presence first and the link lost after a middle beat
       of an inbound write
     - every request of port 1 answered once within 4,000 cycles, no new
       manager request of the port 8 cycles after the loss, the inbound
       writes in memory a prefix of the stream, PDC and DLL State Changed
       with one MSI, no error logged for the removal in the full build and
       a surprise down in the reduced build, no containment, UR at once for
       new requests, the other ports complete with their data and take
       inbound writes after the removal; port 3 logs a surprise down in both
       builds; the cut write of port 2 never reaches AXI and its stream
       lands as a prefix
     - surprise removal
   * - ``hp_edges``
     - port 1 with containment for fatal errors: Secondary Bus Reset,
       software containment and release, presence lost one cycle before
       the link, and one cycle after it, the link back after each
     - DLL State Changed at every link loss and return with its MSI, one
       Set_Slot_Power_Limit per link up, no error for the requested losses,
       a removal without error or containment when presence went first (a
       surprise down in the reduced build), a surprise down with containment
       (REASON 3) when presence followed
     - the cycle that tells a removal from a surprise down
   * - ``hp_reinsert``
     - ports 2 and 3 emptied during the block reset; the device behind
       port 1 used and removed (presence first, the link 50 cycles later),
       a device with other BARs (256 KB, 1 MB prefetchable 64-bit, 8 KB)
       inserted, its link released later; the slot power fields written
       beforehand; port 0 carries an inbound write stream and CPU reads and
       writes throughout
     - no PDC for the slots emptied in reset; PDC at removal and insertion
       and DLL State Changed at link loss and link up, each with its MSI;
       UR at once for configuration requests while the link is down and in
       the cycle it comes up; one Set_Slot_Power_Limit with the programmed
       value at link up; bus numbers, windows and BARs from the enumeration
       equal to the test's computation; reads and writes through the new
       BAR0; every request and inbound write of port 0 completes, also
       during the exchange
     - re-insertion and enumeration of a new device
   * - ``hp_w1c_race``
     - port 2, MSI off: Presence Detect Changed (presence toggled) and Data
       Link Layer State Changed (link lost) each placed from two cycles
       before to two cycles after the W1C of the same bit reaches it, once
       with the bit set beforehand and once with it clear
     - the bit reads 1 after the W1C whenever the event came in the W1C's
       cycle or later and 0 otherwise; pin A falls and rises as the bit
       does, so in the same cycle a set bit never falls; with MSI Enable
       set (one cycle before to one after) one MSI per rise of the bit, so
       none for a set bit met in the W1C's cycle; in the reduced build no
       bit, no INTA and no MSI
     - a slot event and its W1C in the same cycle
   * - ``hp_switch_insert``
     - ports 2 and 3 emptied in reset; the endpoint behind port 1 used and
       removed, then the switch with three endpoints of the enum topology
       inserted and its link released; port 0 carries an inbound write
       stream and CPU traffic throughout
     - PDC and DLL State Changed with their MSIs, UR before the link is up,
       one Set_Slot_Power_Limit at link up; every function of the
       enumeration equal to the enum test's expected file from
       cocotbext-pcie (bus numbers, windows, BARs) and BAR0 of each
       endpoint read back; port 0 completes everything
     - a switch inserted behind a running port

   * - ``p2p_model_selftest``
     - faults handed straight to the peer model's hooks: a write nobody
       sent, writes out of order, a read passing a write, wrong completion
       data, a second completion, UR in place of CA, a write from before a
       flush on the returned link, the whole read's Byte Count in a
       completion from the root complex after a delivered split
     - each fault reported once, and no fault for the Byte Count still
       owed (one in the reduced build, where peer addresses are UR)
     - the peer model
   * - ``p2p_wr``
     - MPS 256; the switch on port 3; 40 rounds of one to three peer writes
       of 1 to 256 bytes at any alignment, 30 % with RO and 30 % with IDO,
       in both directions between ports 0 and 1 and between port 2 and both
       functions below the switch
     - order per source and target, unchanged TLPs, S1 hold, target memory,
       no error logged; in the reduced build UR for every peer address
     - peer posted writes
   * - ``p2p_wr64``
     - a 64-bit prefetchable window on every port; 30 rounds of a peer write
       of 1 to 256 bytes and half as many reads of 1 to 512 bytes above 4 GB
       between the pairs of ``p2p_wr``
     - 4-DW headers and payload unchanged at the target, order, the
       endpoints' and the switch's UR completions forwarded unchanged
     - peer requests with 4-DW headers
   * - ``p2p_rd``
     - as ``p2p_wr``, each round writing a 512-byte block and reading it
       back, and reading bytes never written; ports 0 and 1 answer half of
       the reads from each other behind a peer write of their own to the
       requester
     - read data against the shadow, reads after earlier writes of their
       source, completions routed by ID and unchanged, completions after
       the completer's earlier peer writes
     - peer reads, completions
   * - ``p2p_mix``
     - 60 rounds in which every requester sends a random peer write, write
       and read-back, host write or host read, to any other port
     - both models together, host memory image
     - peer traffic with host DMA
   * - ``p2p_tput``
     - MPS 256; port p sends 256-byte peer writes to port p xor 1 with at most
       8 waiting in its endpoint, 1,500 cycles of warm-up, 4,000 measured
     - the TLP rate reaching each target (figure only, no target given),
       order and data
     - peer write throughput
   * - ``p2p_acs``
     - ACS_CTL and ACS_EGRESS written with every field and read back; each
       control on and off: source validation (requester buses 55h and 15h
       on port 0, peer and host), translation blocking (AT 10b), Request
       Redirect with and without an inbound window over the bridge windows,
       egress control with and without its vector and on the completer's
       port; the three stored fields with every egress bit set
     - the route, UNC_ACS or UNC_UR with the first header in the receiving
       port, one UR completion per refused read, dropped writes; reads as 0
       and no effect in the reduced build; the ACS bit of UNC_MASK and
       UNC_SEVERITY read-write in both builds
     - ACS
   * - ``p2p_cpl``
     - peer reads from port 1 to port 2, two answered normally (one with
       Byte Count 51), one CA and one poisoned by the endpoint; then port 2
       sends completions for a
       requester in port 0's range, for bus 77h, for its own range and for
       its root port with an unknown tag
     - no root error status after the normal reads; the CA and poisoned
       completions forwarded unchanged, UNC_POISONED in port 2 with FIRST_ERR
       and the header log of the first poisoned completion; the first
       unsolicited one forwarded unchanged to port 0, the others dropped with
       UNC_UNEXPECTED_CPL, ADVISORY_NF and the header log of the first of
       them in port 2, then each of the three sent alone and logged with its
       own header; in the reduced build all four unexpected, the first one
       checked alone
     - completion routing by ID
   * - ``p2p_source_dpc``
     - the switch on port 3; containment enabled on port 0; port 0 sends peer
       writes and reads to ports 1 and 2, ports 1 and 3 send to port 0, port
       3 runs host DMA; software contains port 0 halfway, then releases it
       and the traffic runs again
     - reads to port 0 answered UR, reads of port 0 may go unanswered, the
       writes of port 0 that arrive are a prefix and none arrives after the
       release, the other ports' traffic and host DMA are checked throughout
     - a contained source
   * - ``p2p_s1``
     - host write latency 1,500 cycles; eight rounds of a 256-byte host write
       and a 64-byte peer write from port 0 to port 1, four without RO and
       four with it; a host write followed by a peer read
     - the peer write without RO and the peer read reach the target after
       the host write's B; the gap is reported for RO
     - review case S1
   * - ``p2p_r8``
     - the switch on port 3; containment enabled on port 1; port 1 stops
       returning credits while port 0 and both functions below the switch
       send 24 peer writes and 24 peer reads each and port 0 runs host DMA;
       a software trigger after 5,000 cycles, release and retrain; then the
       same with CPL_CA
     - one UR (then CA) completion from the root complex for every queued
       read, none for reads that had left, a prefix of the writes and none
       on the new link, host DMA of port 0 and new peer traffic work
     - review case R8
   * - ``p2p_linkdown``
     - as ``p2p_r8`` on port 2, whose endpoint stops returning NP credits
       only, while port 0 streams 128-byte peer writes to it; the link is
       lost for 3,000 cycles
     - as ``p2p_r8``, with UR, and only SURPRISE_DOWN logged in port 2
     - R8 with a link loss
   * - ``p2p_stall``
     - fast tick, stall limit 500 µs on port 1 with containment off; port 1
       stops returning credits while the sources of ``p2p_r8`` send to it;
       credits return 2,000 cycles after the stall is logged
     - queued reads answered UR by the root complex, other reads completed,
       writes lost only from the flushed queues and in order otherwise, the
       link stays up, only TX_STALL logged in port 1, traffic flows again
     - a transmit stall flush with peer reads queued
   * - ``p2p_ecrc``
     - no switch, a 400,000-cycle watchdog; six rounds per phase of peer
       MemWr and peer MemRd between ports 0 and 1 and between
       ports 2 and 3, alternately with a good digest and without, each read
       answered by a CplD with a digest exactly when the read had one;
       GEN_EN on ports 1 and 3, then on ports 0 and 2; CPU reads and writes
       and host DMA on every port; then a peer MemWr from port 0 and a peer
       MemRd from port 2 with a corrupted digest
     - every peer TLP at its target with the TD and the digest it was sent
       with, also where GEN_EN is set; the block's own TLPs with TD equal to
       GEN_EN of their port and a good digest; UNC_ECRC with the header in
       ports 0 and 2, the corrupted write never at its target, one UR
       completion for the corrupted read; in the reduced build GEN_EN reads
       0, no TLP from the block has TD, and every peer address is UR
     - digests on peer traffic
   * - ``meet_cpu_wr_rd``
     - 24 rounds on every port of a CPU write of 1 to 4 beats and a read of
       the same bytes, the read sent once the write's AW is taken
     - the read returns the written bytes (the write leaves first on the
       link), every response and TLP against the reference model
     - meeting point: a write and a read to one address
   * - ``meet_inb_wr_rd``
     - writes land at their B, 300 to 600 cycles after W, reads answered
       after 20; 24 rounds on every port of a MemWr of 4 to 256 bytes and a
       MemRd of the same bytes, plain, with IDO and with RO
     - the read's data as written, AR only after the B of the earlier
       writes, memory image, no error
     - meeting point: an inbound write and a later read of one address
   * - ``meet_inb_two_ports``
     - 32 lines, each written twice by each of two ports (pairs on one
       manager and on two), random latency and ready
     - every byte ends as the last write of one of the two ports; the
       split between the ports is reported
     - meeting point: inbound writes of two ports to one address
   * - ``meet_peer_cpu``
     - 24 lines of port 1's endpoint, each written twice by port 0's
       endpoint as peer writes and twice by the CPU, 0 to 120 cycles apart
     - each line ends as one source's last write, whole; peer and reference
       models; in the reduced build every line holds the CPU's data
     - meeting point: a peer write and a host write to one target
   * - ``meet_dpc_out_burst``
     - sixteen 4 KB CPU writes to port 2, W beats with gaps; software
       trigger once every AW is taken and at least 340 beats are in, inside
       a burst's W beats; writes to port 0
     - one B per burst (OKAY or SLVERR), SLVERR for a burst after the
       trigger, no MemWr of the bursts on the link after the release
     - meeting point: a trigger in the middle of an outbound write burst
   * - ``meet_release``
     - port 1 contained by software, memory UR answered OKAY with all ones;
       a one-line read to the port every 6 cycles through the release until
       600 cycles after DL_Active
     - one answer each; SLVERR before the release, never 8 cycles after it,
       all ones while the link is down, the endpoint's data from 8 cycles
       after DL_Active; the kind never goes back in AR order
     - meeting point: a release while the CPU sends new requests
   * - ``meet_peer_ack``
     - port 0 reads a region of port 2's endpoint that it never answers:
       four reads acknowledged, then Acks stopped and four more read; the
       link of port 2 lost
     - with ``answer_unacked``: one UR completion from the block for each
       unacknowledged read, none for the acknowledged ones, only
       SURPRISE_DOWN in port 2 with FIRST_ERR 5 and a zero header log, no
       status on the other ports; in the reduced build UR from port 0
     - meeting point: a peer read's completion and its target's link loss
   * - ``p2p_cpl_ack_loss``
     - 18 rounds: port 0 sends a 64-byte peer read to port 2, whose endpoint
       completes it at once and holds the Ack of the read (Acks of earlier
       TLPs go out); the link of port 2 is lost 0 to 300 cycles (plus 0 to
       9 drawn per round) after the completion left the endpoint, then
       comes back
     - with ``answer_unacked``: exactly one completion per read, the
       device's or one UR from the block, never both and never none, also
       500 cycles after the link is back; both kinds met; only SURPRISE_DOWN
       in port 2 and nothing logged elsewhere; in the reduced build UR from
       port 0
     - a link lost between a device's completion of a peer read and its Ack
   * - ``p2p_cpl_held_loss``
     - 4 rounds: port 2's endpoint sends a 64-byte host write whose AW is
       held 3,000 cycles, then port 0 sends a 64-byte peer read to port 2,
       whose endpoint completes it at once and holds the Ack of the read;
       the completion has no RO, so it waits behind the write in port 2's
       receive buffer; the link of port 2 is lost 80 to 380 cycles (plus 0
       to 9 drawn per round) after the completion left the endpoint, before
       the replay timer runs out on the held Ack, then comes back
     - with ``answer_unacked``: exactly one UR completion from the block per
       read and none from the device, also 500 cycles after the link is
       back and the AW hold has ended; only SURPRISE_DOWN in port 2 and
       nothing logged elsewhere; every host write by the reference model;
       in the reduced build UR from port 0
     - a link lost while a peer read's completion waits in the target's
       receive buffer
   * - ``p2p_cpl_region``
     - port 1's endpoint returns no posted credits and 40 CPU writes of 256
       bytes fill its P queue; port 2's endpoint sends four host writes whose
       AW is held 6,000 cycles, then answers 64 one-line CPU reads, whose
       completions (128 lines of the 133-line completion region) wait behind
       those writes; port 1's endpoint sends eight 512-byte peer reads to
       port 2; after the AW hold 32 more CPU reads to port 2, and 4,000
       cycles later port 1's credits return
     - no UNC or COR status on any port, receiver overflow included; all
       eight peer reads completed once by the device with its data; every
       CPU read and write by the reference model; in the reduced build UR
       from port 1
     - peer completions into a nearly full completion region
   * - ``p2p_held_contain``, ``p2p_held_linkdown``
     - port 1's endpoint holds its posted credits, TX_STALL of port 1 is 0,
       and 40 CPU writes of 256 bytes fill its P queue; port 0's endpoint
       sends peer writes of 4, 64 and 124 bytes to port 1, and 300 cycles
       later six host writes of 128 bytes (host offset 30000h on); 100 to
       400 cycles later port 0 is contained by software
       (``p2p_held_contain``) or loses its link for 500 cycles
       (``p2p_held_linkdown``), is released and retrains, and its endpoint
       sends four new host writes of 128 bytes; 1,500 cycles after them
       port 1 drains. ``p2p_held_contain`` drains it by returning its
       credits, then in a second round by its stall timer (TX_STALL set to
       1 µs, then credits returned); ``p2p_held_linkdown`` contains it by
       software, then in a second round returns its credits
     - no host write sent before the trigger on the AXI write channel at or
       after it (in the full build none at all, because all six wait behind
       the held peer writes); the four new writes on AW within 1,000
       cycles of leaving the endpoint, so before port 1 drains (a write
       reaches the output of ``tdy_ord_rx`` eight cycles after its end beat
       and is staged whole, and the rest covers the link model and
       AWREADY); the peer writes that reach port 1 whole, unchanged and in
       order; every CPU write and new host write by the reference models;
       nothing logged but SURPRISE_DOWN in port 0 after its link loss and
       TX_STALL in port 1 after its stall flush; in the reduced build the
       peer writes are UR and the old host writes land before the trigger
     - host writes queued behind a peer write that its target does not
       take, at a source that is contained or loses its link
   * - ``dma_cpl_ro_posted``
     - the endpoints advertise two posted headers; on ports 0 and 1 the
       endpoint stops returning credits, the CPU writes eight one-DW MemWr to
       it, and the endpoint reads 64 bytes of host memory with RO and then 64
       bytes without RO
     - two writes reach the endpoint during the hold; the completion with RO
       arrives before the held writes and the one without RO after all eight;
       memory and error status by the reference models
     - an RO completion passing posted writes held by the link
   * - ``own_read_hold``
     - MPS 256 and MRRS 4 KB on every port; port 0 and then port 2 for 60 µs
       each: the endpoints of the other three ports keep six peer reads each
       open to it (inside one 64-byte block or up to 512 bytes, never across
       4 KB), and the CPU keeps 12 reads of up to 2 KB and writes of up to
       256 bytes open to it; the target's endpoint answers each 4 KB page
       100 to 800 cycles late, in 64-byte or random splits; in the reduced
       build the CPU alone
     - no RTL assertion fails (``a_np_hold`` of ``tdy_tag_req`` among them);
       every CPU request by the reference model; every peer read completed
       once by the device with its data; no UNC or COR status on any port
     - own reads and peer reads sharing the room of the completion region
   * - ``updatefc_starved_np_cpl``
     - UPDATEFC_TIMER 4,000 cycles, AXI read latency 600 cycles, ARREADY
       held low; on port 0 (24 NP header and data credits) and port 1 (12
       and 12) in turn the endpoint sends one-line MemRd until it has no NP
       header credit left, or one left, and again after each UpdateFC for
       the reads that the read path took; AXI resumes 1,000 cycles after an
       UpdateFC
     - the type is starved when the partner has no header credit or fewer
       than 16 data credits left, so on port 1 both cases are starved;
       starved cases: the first UpdateFC NP within 64 cycles of the first
       AR handshake after the resume (16 cycles from the return by the link
       layer specification, the rest for the intake queue, the receive
       ordering and the one-line buffer read); the case that is not starved:
       no UpdateFC NP within 500 cycles of the resume; the endpoint's NP
       credits back to the advertised values after each case; InitFC CPL
       infinite in both fields and no UpdateFC CPL on any port; memory and
       errors by the inbound model
     - immediate UpdateFC of a starved NP type, no UpdateFC of an infinite
       type
   * - ``stall_flush_repeat``
     - fast tick, TX_STALL 40 µs, CTO 3,000 µs (12,000 cycles), containment
       off, port 0 with 5-bit tags and 2 posted headers at its endpoint;
       three rounds in a row, the third with CTO DISABLE set: eight one-line
       reads held 5,000 cycles by the endpoint, the posted credits held
       under 24 writes of 256 bytes until the stall flushes, the credits
       returned, six reads answered 300 cycles late; more reads while the
       endpoint sends the late completions; 1,000 cycles after the last
       quarantine has ended, 40 reads held 3,000 cycles
     - the held reads answered with the UR mapping while the endpoint
       still holds them and the link stays up; no read reaches the endpoint
       with the tag of a flushed read that the endpoint still holds; every
       other read OKAY with its own data, never that of a flushed read;
       every read answered once; after the quarantine exactly 32 reads at
       the endpoint at once; nothing logged but the stall and unexpected
       completions
     - three transmit stall flushes in a row and the return of every
       quarantined tag
   * - ``p2p_cut_then_live``
     - port 1's endpoint (8 posted and 4 NP headers) holds its credits,
       TX_STALL of port 1 is 0, 40 CPU writes of 256 bytes and 16 one-line
       CPU reads fill its P and NP queues; port 0's endpoint sends peer
       writes of 4, 64 and 124 bytes and four peer reads of 64 bytes to
       port 1; 300 to 600 cycles later port 0 loses its link for 500 cycles
       (first round) or is contained by software and released (second
       round); once it is back its endpoint sends four sets of a peer
       write, a peer read of it and a second peer write to port 1, eight
       host writes and reads, and the CPU writes and reads port 0's
       endpoint; 1,500 cycles later port 1's credits return. A third round
       leaves port 1's credits flowing and takes port 0's link down 20 to
       200 cycles after the first of 24 peer writes of 256 bytes reaches
       port 1
     - first two rounds: no peer TLP from before the event reaches port 1's
       endpoint, and no completion reaches port 0's endpoint for a read
       from before it (their tags are kept out of use); every round: the
       new peer writes arrive in the order sent and the four new reads once,
       every peer TLP that arrives is whole and in order, by the peer model
       with its data; every CPU request and host access by the reference
       models; nothing logged but SURPRISE_DOWN and UR in port 0; in the
       reduced build the peer requests are UR
     - peer TLPs queued at a source that loses its link, beside new peer
       and own traffic
   * - ``own_peer_room_stress``
     - MPS 256 and MRRS 4 KB; seeds 1 to 4 take port 1, 3, 0 or 2 as the
       target for 100 µs: the endpoints of the other three ports keep four
       peer reads each open to it, a third of them 4 KB, the rest 4 bytes
       to 1 KB, and the CPU keeps eight reads of 1 to 64 lines open to it,
       a quarter of them 4 KB; the target's endpoint answers each 4 KB page
       50 to 600 cycles late, in 64-byte or random splits; in the reduced
       build the CPU alone
     - every CPU read answered once by the reference model; every peer read
       completed once by the device with its data; no UNC or COR status;
       the traffic drains within the settle time and the watchdog
     - own reads and peer reads asking for up to the whole completion-region
       pool
   * - ``np_write_mixed_ids``
     - the endpoints advertise 2 posted headers; on ports 0 and 3: with the
       credits held, a burst of 41 one-byte beats of ID 1, 200 cycles later
       a CfgWr0 of ID 7, eight one-DW writes of IDs 3 to 5 and four to the
       neighbour port of ID 2, an IOWr of ID 8 and eight one-DW writes of
       IDs 1 and 2; then twice with nothing earlier waiting, a CfgWr0 of ID 7
       or an IOWr of ID 8 followed by 40 writes of 64 bytes of IDs 1 to 4;
       the credits return 2,000 cycles later
     - first case: exactly 2 MemWr and no request during the hold, the
       CfgWr0 after all 41 MemWr of ID 1, the IOWr after those and the
       eight of IDs 3 to 5; other cases: the request at the endpoint within
       the hold; the order check of the reference model, every response and
       TLP as in ``mmio``
     - non-posted writes behind posted writes of other AXI IDs, not held by
       later ones
   * - ``rd_later_write``
     - port 1's endpoint grants 2 NP headers and returns none until the long
       read has completed; six rounds: a 256-byte write of ID 21h with its
       W beats held, a 704-byte read of ID 22h behind it and a probe of ID
       23h (64-byte MRd, CfgRd0 or IORd) behind that read; once the first
       write's B has come, in the next cycle, a second write of ID 24h whose
       W beats the manager gives only after the probe's R data
     - every transaction answered within 20,000 cycles of its handshake;
       every response and TLP by the reference model
     - a read never waits for a posted write whose AW came after it
   * - ``p2p_cpl_loss_linkdown``
     - port 2's endpoint sends 12 peer reads of 64 bytes to port 3, whose
       endpoint answers each with one CplD 400 to 800 cycles later and sends
       no Ack; 30 cycles after the last CplD software sets Link Disable in
       port 3's Link Control
     - every read ends exactly once at the requester, with the device's
       CplD or with one UR completion from the block, within its bound; in
       the reduced build every read UR from port 2
     - completions of a completer whose link goes down while they are in
       the block
   * - ``p2p_cpl_loss_contain``
     - port 3's endpoint sends 10 peer reads of 64 to 256 bytes to port 2,
       whose endpoint answers each 100 to 200 cycles later without Ack,
       every 128-byte read and about half the longer ones in 64-byte
       splits; from the first CplD port 3's MAC takes one transmit beat in
       ten; 69 cycles after that CplD software contains port 2 with CPL_CA
     - every read ends exactly once, with all the device's data or with one
       CA completion from the block for the bytes still owed; in the
       reduced build every read UR from port 3
     - completions held by a slow requester port when their completer is
       contained
   * - ``p2p_cpl_loss_split``
     - four rounds: port 2's endpoint sends a 128-byte peer read to port 3,
       whose endpoint answers with a 64-byte CplD, then a host write whose
       AW is held 3,000 cycles, then the second 64-byte CplD without RO,
       which waits behind the write, and holds the read's Ack; port 3's link
       is lost once the first CplD is at the requester
     - the requester gets the first split's data and then one UR
       completion from the block that ends the read, with Byte Count 64 and
       the Lower Address of the second split; in the reduced build the read
       UR from port 2
     - a second split erased with the receive buffer after the first has
       been delivered
   * - ``p2p_cpl_loss_owed``
     - seven rounds of one peer read from port 2 to port 3, whose endpoint
       sends the first splits, a host write whose AW is held 3,000 cycles,
       then the other splits without RO, and holds the read's Ack; once the
       first splits are at the requester and the write's AW is held, port
       3 is contained with CPL_CA after one of four and two of five splits
       (256 bytes at offsets 00h and 20h), its link disabled after a
       128-byte split of 192 bytes, its link lost after a 157-byte split of
       a 472-byte read at 41_0042_93E3h in a 64-bit prefetchable window,
       contained without CPL_CA after an 11-byte split of 200 bytes, and
       lost or contained with CPL_CA with no split delivered
     - the requester gets the delivered splits and then one completion from
       the block: CA 192 bytes at 40h, CA 160 at 00h, UR 64 at 00h, UR 315
       at 00h, UR 189 at 40h, and for the whole read UR 96 at 06h and CA 128
       at 00h; in the reduced build every read UR from port 2 for the whole
       request
     - Byte Count and Lower Address of the block's completion after
       delivered splits, 3 and 4 DW requests, unaligned starts
   * - ``p2p_cpl_loss_stall``
     - port 0's endpoint advertises one completion header and 256 bytes;
       four rounds: its last credit is taken by a host read, then it
       returns none, port 0's stall limit is 2 µs, and it sends a 64-byte
       peer read to port 2, whose endpoint answers at once with one CplD
       and holds the read's Ack; the CplD waits in port 0's completion
       queue until the stall flush discards it, credits return, and port
       2's link is lost 20 to 409 cycles after the stall
     - every read ends exactly once at the requester within 4,000 cycles
       of the loss, here with one UR completion from the block; port 0
       logs TX_STALL alone and keeps its link; in the reduced build no
       credit is held and every read is UR from port 0
     - a peer completion taken whole by its requester's port and then
       flushed there, before the completer's link is lost
   * - ``p2p_cpl_loss_no_credit``
     - port 1's endpoint advertises one completion header and 256 bytes
       and returns none, port 1's stall limit is 0; three rounds, in which
       host reads fill 13, 14 and 15 of the 16 lines of port 1's completion
       queue; port 3's endpoint sends two 64-byte peer reads to port 2,
       whose endpoint holds them, and port 1's endpoint a 256-byte peer
       read, answered at once with one CplD of four lines; port 2's
       endpoint sends no Ack and software contains port 2 with CPL_CA; the
       credits return 4,000 cycles after the trigger, then port 2 is
       released
     - port 1's endpoint receives nothing before the credits return; port
       3's reads end with one CA completion from the block within 4,000
       cycles of the trigger; BUSY clears within the same bound unless port
       1's read ends with a completion from the block, which BUSY waits
       for; the release succeeds and a new read of port 3 gets the device's
       data; in the reduced build the peer reads are UR from their own
       ports
     - a contained completer whose completion waits at a requester port
       that takes nothing

Meeting points
--------------

Each meeting point of the interface specification is reached by these
tests:

=====================================================  ==========================================
Meeting point                                          Tests
=====================================================  ==========================================
Same AXI ID to two ports                               ``mmio``
A completion and a timeout on one tag                  ``late_cpl``, ``dpc_late_cpl``
A completion and a link-down flush on one tag          ``link_loss``
Two ports on one AXI manager                           ``dma_wr_tput``, ``dma_random``
A DPC trigger during a replay                          ``dpc_rollover``
A write and a read to one address                      ``meet_cpu_wr_rd``
A configuration write and reads holding every tag      ``stall``
Reads to a port that stops answering and reads to the  ``rd_tracker_share``, ``imm_behind_held``
other ports
An inbound write, then a read of one address           ``meet_inb_wr_rd``
Inbound writes of two ports to one address             ``meet_inb_two_ports``
A peer write and a host write to one target            ``meet_peer_cpu``
An MSI and the writes before it                        ``msi_4k``, ``msi_multi``,
                                                       ``msi_4k_aw_held``
A DPC trigger in the middle of an inbound burst        ``dpc_fatal``, ``dpc_linkdown``,
                                                       ``dpc_midtlp``, ``dpc_fence``;
                                                       ``p2p_held_contain`` and
                                                       ``p2p_held_linkdown`` for writes queued
                                                       behind a held peer write
A DPC trigger inside an outbound write burst           ``meet_dpc_out_burst``
A release while the CPU sends new requests             ``meet_release``
A peer read and its target's link loss                 ``meet_peer_ack``; ``p2p_linkdown`` for
                                                       reads that never left; ``p2p_cpl_ack_loss``
                                                       for a completion passed on before the Ack;
                                                       ``p2p_cpl_held_loss`` for one still in the
                                                       receive buffer
=====================================================  ==========================================

   * - ``dma_rd_epoch``
     - port 1, MPS 256, host read latency 1,500 to 9,000 cycles; 12 reads of
       up to 508 bytes per link, then a software containment and four link
       losses, each 100 to 400 cycles after the link's reads were sent
       (containment first, because its BUSY waits for every burst of the
       port); each link draws its tags from its own range of 40; 12 reads
       on the last link
     - every completion belongs to a live read of the current link, checked
       against the inbound model, which forgets the port at each event; the
       last link's reads answered exactly once; ARs open at every event, and
       the data of some read arriving on a live link four events after its
       AR; every earlier read's R data returned while the link was up; only
       SURPRISE_DOWN logged
     - link epochs of inbound reads
   * - ``p2p_rd_linkdown``
     - ports 0 and 3 send ten 64-byte peer reads each to port 2, whose
       endpoint advertises 4 NP credits; port 2 then loses its link: once
       with NP credits held (reads queued), eight times 60 to 400 cycles
       after the reads with credits and Acks flowing and completions held
       150 cycles, four times 150 to 1,200 cycles after them with the
       endpoint withholding Acks and completions, and once contained by
       software with CPL_CA; the reduced build runs the first and one
       withholding run
     - a monitor on port 2's MAC takes each read's sequence number and the
       Acks that reach the block: every read queued or sent without an Ack
       at the event gets exactly one completion (the peer model checks the
       UR or CA fields), an acknowledged read its real completion or none
       and never one from the root complex, no read two; each state met at
       least once in the full build; UNC_STATUS of port 2 at most
       SURPRISE_DOWN, of the sources at most UR
     - peer reads at a target that goes down, from queue to wire
   * - ``rd_tracker_share``
     - containment off; the endpoint of port 1 never answers reads of
       40000h to 80000h, completion timeout 30 us; first 96 one-line reads
       to it alone; then 96 reads of 512 bytes to each of ports 0, 2 and 3
       as the baseline; then 256 one-line reads to port 1 followed by the
       same workload
     - port 1 alone has exactly 64 reads at its endpoint (every tag busy);
       each other port keeps at least 95 % of its baseline read throughput
       (bytes over the cycles from the workload's start to its last R);
       every response from the reference model, the held reads SLVERR at
       their timeout
     - read tracker shared between ports
   * - ``imm_behind_held``
     - containment off; the endpoint of port 1 answers no memory read,
       completion timeout 20 us; four IDs with two to five reads of one to
       four lines each to port 1, then with the same ID a DECERR read, a
       configuration read of 64 bytes (bad shape), a master abort and a read
       to port 0 or 2; 48 reads of other IDs to ports 0, 2 and 3 at once and
       48 more 10 us later; then 16 reads to port 3 each followed by a DECERR
       read of its ID, 16 more to port 3, 64 to port 2 and 96 to port 0
       (every read entry but the 32 kept for port 1), all held 16 us by
       their endpoints, stall limit 3 us
     - responses of each ID in AR order; every held read SLVERR, between
       19 and 20 us plus 400 cycles after its AR; every immediate answer after
       the held reads of its ID and within 200 cycles of the response before
       it; every read of another ID done before the first held read ends;
       each held read reaches the endpoint once; the 208 reads of the last
       part answered with data (a split short of an entry is refused at the
       stall limit), no TX_STALL logged
     - immediate answers behind held reads, read entries after them
   * - ``dma_rd_tag10``
     - every endpoint draws its own tags from 100h to 3FFh; 1,000 reads per
       port of up to 256 or 1,024 bytes with random RO, IDO and No Snoop,
       one in 20 outside every inbound window and one in 20 poisoned; MPS
       128 and 256, MRRS 4 KB
     - every completion carries the whole 10-bit tag (Tag[9:8] never 00b)
       and matches its read in the inbound model; each port completed all
       768 tags; UR completions, UNC_STATUS and the header log
     - inbound reads with 10-bit tags
   * - ``dma_rd_tput_tag10``, ``dma_random_tag10``
     - ``dma_rd_tput`` and ``dma_random`` with the endpoints' tags taken
       from 100h to 3FFh
     - as the tests they run
     - 10-bit tags under load
   * - ``dma_cpl_ro_pass``
     - writes land at their B, which comes 3,000 cycles after W; six rounds
       per port of a CPU read of the endpoint status word, answered only
       after a 128-byte host write without RO, first with a completion
       without RO, then with RO
     - without RO the write is in host memory when the R data reaches the
       CPU; with RO the data arrives before the write's B (a completion with
       RO does not wait, as the inbound receive path specification states
       under ordering rules); host memory image
     - Relaxed Ordering completion passing a posted write
   * - ``dma_rd_depth``
     - port 1 alone, AXI read latency 6,000 cycles, AR always ready; 160
       MemRd of 64 bytes, then 160 MemRd of 512 bytes (the largest read
       that is one burst at MAX_BURST 3)
     - ARs of port 1 open at the manager at once, counted from AR to the
       last R: exactly 128 with either size (the read slots; the 64 KB
       read-return buffer holds 128 bursts of 512 bytes); every completion
       checked by the inbound model and arriving in request order
     - inbound read depth

Results
-------

On the RTL of this release every test in the table that is marked as
passing passes with seeds 1 to 8 on both builds (``make regress SEEDS=8``,
1,600 runs), from random initial state with assertions on. The notes give
figures of seed 1 as they were first recorded for each test, some of them on
earlier RTL, so a figure can differ slightly from that of the release run. The README gives the figures
of the acceptance targets from the release runs. The peer-to-peer tests are
described after the table.

============================  =========  ================================================================
Test                          State      Notes
============================  =========  ================================================================
``tb_selftest``               passes
``tb_dll_loopback``           passes     also passes seeds 1 to 40
``ecam_rp``                   passes
``ecam_ep``                   passes
``mmio``                      passes     7,571 R beats and 24,390 TLPs checked, memory compared
``np_write_order``            passes     the CfgWr0 and the IOWr reach the endpoint after all 41 earlier
                                         MemWr on ports 0 and 3, like the MemRd and the CfgRd0, and ahead of
                                         the later writes; 75,597 cycles (reduced build 75,593), seeds 1 and
                                         2; before the non-posted write queue counted the posted bursts ahead
                                         of each write, the CfgWr0 and the IOWr came after 34 of the 41
``errors``                    passes
``late_cpl``                  passes     the timed-out entry is quarantined (tag 0C0h, then 041h with 8-bit
                                         tags), and the poisoned read's entry is reused four times before
                                         its late split is dropped
``link_err``                  passes     14 TLPs corrupted towards the endpoints and 13 towards the block,
                                         53 DLLPs dropped, 19 TLPs nullified, goodput 92.0 % (seeds 2 to 6:
                                         92.0 % to 95.2 %)
``link_loss``                 passes     every request answered 426 to 441 cycles after a loss inside a
                                         received TLP and 75 to 83 cycles after one inside a transmitted
                                         TLP
``acknak_outside_window``     passes     7,125 cycles (reduced build 7,074), about 2 s of CPU
``bad_dllp_dropped``          passes     11,689 cycles (reduced build 11,682), about 3.5 s of CPU; 8 of
                                         the 24 writes of each port passed before the credits ran out
``cpl_credits_finite``        passes     8,957 cycles (reduced build 8,753), about 3 s of CPU; 128
                                         completions, 16 to 32 per port left the credits used up; the
                                         writes took 262 cycles (reduced build 259)
``updatefc_starved``          passes     every starved case gets its UpdateFC P within the 32-cycle bound,
                                         and no case that is not starved gets one early; 161,820 cycles
                                         (reduced build 157,819), seeds 1 and 2; before the receive side
                                         took the credit count from the first beat and starvation was judged
                                         against the last advertised limits, starved cases with writes of
                                         128 bytes or more waited for the timer (2,998 cycles)
``block_reset``               passes
``stall``                     passes     configuration write behind 64 held tags answered SLVERR at the
                                         stall limit
``enum_model``                passes
``enum_link``                 passes
``enum``                      passes     bus numbers and BARs equal to cocotbext-pcie's
``tb_mem_selftest``           passes
``tb_dma_selftest``           passes
``dma_split``                 passes     2,711 bursts and 1,347 completions checked
``dma_malformed``             passes     80 TLPs sent, the 40 malformed ones dropped and logged
``dma_prefix_td``             passes     UNC_MALFORMED alone on every port; before the check stage left
                                         prefixed TLPs out of the ECRC check, the full build logged
                                         UNC_ECRC
``dma_ur_ca``                 passes     10 bursts and 12 completions checked
``dma_wr_tput``               passes     99.9 to 100.2 % of link capacity on every port (the link rate,
                                         counted in whole bursts)
``dma_rd_tput``               passes     97.9 to 98.2 % of link capacity
``dma_wr_pass_rd``            passes     every write had its B 7,280 cycles before AR was released
``dma_prodcons``              passes     48 status reads found their buffer in memory
``dma_prodcons_ro``           passes     likewise
``dma_prodcons_ido``          passes     likewise
``dma_strict``                passes     72 flag writes landed early without strict mode, none with it
``dma_link_err``              passes     9 TLPs corrupted, 39 DLLPs dropped, goodput 94.3 %
``dma_rx_full``               passes     20 endpoint replays into the full regions, no error logged
``dma_reset``                 passes     96 bursts and 64 completions checked after the reset
``dma_random``                passes     628 bursts and 533 completions checked
``dpc_fatal``                 passes     0 of 205 writes after the trigger reach AXI, 64 SLVERR within
                                         80 cycles, other ports at 100.1 % (reduced build 99.2 %), 4 of 4
                                         configuration reads after the release; seeds 1 to 5 on both
                                         builds 99.2 to 100.9 %
``dpc_linkdown``              passes     0 of 209 (reduced build 210), 64 SLVERR within 72 cycles, 100.6 %
                                         (reduced build 100.7 %), 4 of 4; seeds 1 to 5 on both builds 99.9
                                         to 100.7 %
``dpc_fatal_short``           passes     other ports at 98.1 % of baseline (reduced build 97.7 %); seeds 1
                                         to 5 on both builds 97.7 to 101.6 %
``dpc_linkdown_short``        passes     99.4 % (reduced build 98.7 %); seeds 1 to 5 on both builds 97.6 to
                                         100.5 %
``dpc_fatal_long``            passes     64 reads of 512 bytes answered SLVERR, the last 752 cycles after
                                         the trigger (reduced build 747); 0 of 213 writes after the
                                         trigger reach AXI; other ports at 99.9 % (reduced build 96.9 %);
                                         seeds 1 to 5 on both builds 96.9 to 102.3 %, last answer 728 to
                                         783 cycles after the trigger
``dpc_linkdown_long``         passes     last answer 752 cycles after the loss (reduced build 748); 0 of
                                         217; 99.6 % (reduced build 98.8 %); seeds 1 to 5 on both builds
                                         98.8 to 103.3 %, 719 to 773 cycles
``dpc_short_self``            passes     100.000 % on every other port, seeds 1 to 5 on both builds
``dpc_long_self``             passes     100.000 % on every other port, seeds 1 to 5 on both builds
``dpc_fence``                 passes     the MemWr follows each trigger in the next cycle
``dpc_sw``                    passes
``dpc_reset_edge``            passes
``dpc_misuse``                passes
``dpc_midtlp``                passes     109 of 110 writes taken before the loss reach memory
``dpc_late_cpl``              passes
``dpc_rollover``              passes     in the ERR_FATAL pass the rollover's retrain pulse comes just
                                         before the port is contained
``dpc_crs_switch``            passes     the read in CRS retry ends with SLVERR 58 cycles after ERR_FATAL
``dpc_isolation``             passes     ports 1 and 2 paused at most 59 cycles
``msi_4k``                    passes     32 MSIs and 32 flag writes checked; each MSI AW came at most 14
                                         cycles after the last B it waited for
``msi_4k_aw_held``            passes     12 MSIs raised while AW was held; each MSI AW came 1,396 to 1,514
                                         cycles after the last B of its 4 KB write in the first two passes
                                         and 2,001 to 2,006 in the third, at the end of the hold; also
                                         passes seeds 2 to 5 on both builds
``msi_multi``                 passes     192 MSIs (96 per window) and 160 writes behind MSIs checked
``intx``                      passes
``pme``                       passes     Root Status, TO_ACK after the answer, TO_TIMEOUT at the limit
``root_irq``                  passes     8 root port MSIs in the full build, 6 in the reduced build
``ecrc_rx``                   passes     first failed on the full build, where a completion with a bad
                                         digest also set UNC_POISONED; fixed in the RTL
``ecrc_gen``                  passes     197 TLPs with a digest at the endpoints in the full build, none in
                                         the reduced build; read throughput with digests 97.9 to 99.0 %
                                         of link capacity; 51 flips under traffic gave 6,191 TLPs with
                                         a digest and 6,008 without
``hp_events``                 passes     port 2: 12 root port MSIs, 7 INTA rises and 9 Set_Slot_Power_Limit
                                         messages in the full build, none in the reduced build
``hp_surprise``               passes     33 of 49 requests of port 1 open at the removal, the last answered
                                         73 cycles after the loss; 99 of the 101 inbound writes taken
                                         before it reached memory as a prefix; the port's last manager
                                         request 3 cycles before the loss
``hp_edges``                  passes     8 root port MSIs and 5 Set_Slot_Power_Limit messages in the full
                                         build
``hp_reinsert``               passes     the enumeration of the new device equals the computed bus numbers,
                                         windows and BARs in both builds; port 0 took 1,042 of its 1,200
                                         inbound writes between the removal and the end of the enumeration
``ecrc_replay``               passes     96 TLPs corrupted towards the endpoints and 21 towards the block,
                                         20 endpoint replays, 6,774 TLPs from the block with a digest
``hp_w1c_race``               passes     event to pin A 2 cycles (presence) and 3 cycles (link), W1C to
                                         pin A 10 cycles; 32 placements (20 with INTA, 12 with MSI), a set
                                         bit never falls when the event comes in the W1C's cycle
``hp_switch_insert``          passes     10 functions equal to the expected file in both builds; port 0
                                         took 1,473 of its 1,500 inbound writes during the exchange


``p2p_model_selftest``        passes     8 faults reported in the full build, 1 in the reduced build
``p2p_wr``                    passes     516 peer writes checked, 167 of them with IDO (28, 28, 54 and
                                         57 at ports 0 to 3)
``p2p_wr64``                  passes     180 peer writes and 81 peer reads checked
``p2p_rd``                    passes     298 peer reads and 652 completions checked, 41 completions
                                         sent behind a peer write to their requester
``p2p_mix``                   passes     216 peer writes, 91 peer reads, 116 bursts and 91 host
                                         completions checked
``p2p_tput``                  passes     99.3 to 99.9 % of link capacity at each target (figure
                                         only)
``p2p_acs``                   passes
``p2p_cpl``                   passes     FIRST_ERR and header log of five errors in port 2 compared on
                                         each build (full build: one poisoned, four unexpected)
``p2p_source_dpc``            passes     port 0 contained, released and back in service with the
                                         same traffic
``p2p_s1``                    passes     peer writes without RO 67 cycles after the host write's B
``p2p_r8``                    passes     90 refused reads answered (UR, then CA with CPL_CA), none
                                         left without a completion
``p2p_linkdown``              passes     every queued peer read answered once, port 0 keeps working
``p2p_stall``                 passes     16 queued reads answered UR, link stays up
``p2p_ecrc``                  passes     97 peer MemWr, 49 peer MemRd and 89 CplD forwarded, 117 of
                                         them with a digest; the corrupted write and read logged as
                                         UNC_ECRC, one UR completion
``meet_cpu_wr_rd``            passes     the read waits for the write's last TLP and returns the new data
                                         (it failed before the read-after-write hold, D7)
``meet_inb_wr_rd``            passes     96 pairs, 238 bursts and 138 completions checked
``meet_inb_two_ports``        passes     of 32 lines 18 end with the first port's data, 14 with the
                                         second's, none mixed
``meet_peer_cpu``             passes     of 24 lines 10 end with the peer's data and 14 with the CPU's
                                         (reduced build: all 24 the CPU's)
``meet_dpc_out_burst``        passes     trigger 3 beats into the 13th burst; 15 bursts OKAY, 1 SLVERR
``meet_release``              passes     217 reads: 50 SLVERR, 66 UR, 101 with data
``meet_peer_ack``             passes     full build: the four unacknowledged reads get one UR each, the
                                         four acknowledged ones none; SURPRISE_DOWN alone in port 2
``p2p_cpl_ack_loss``          passes     full build, seeds 1 to 5: 11 to 13 of the 18 reads answered by
                                         the device (those lost from about 55 cycles after the completion
                                         left the endpoint), the others by one UR from the block, none
                                         twice or never
``p2p_cpl_held_loss``         passes     full build, seeds 1 to 3: all 4 reads answered by one UR from
                                         the block, none by the device; reduced build seed 1 passes;
                                         trace check of seed 1 passes on both builds
``p2p_cpl_region``            passes     full build, seeds 1 to 5: 8 of 8 peer reads answered once with
                                         data, no status on any port; before peer reads reserved room in
                                         their target's completion region it failed with UNC_RX_OVERFLOW
                                         on port 2 and eight peer reads left without their completions
                                         (it passed with the peer reads left out)
``p2p_held_contain``          passes     seed 1 on both builds (``make tb-test``): no host write sent
                                         before the trigger on AW, the four new writes on AW before
                                         port 1 drains
``p2p_held_linkdown``         passes     seed 1 on both builds (``make tb-test``), as
                                         ``p2p_held_contain``

``dma_rd_epoch``              passes     no completion of an earlier link leaves on a later one (it failed
                                         with the two-bit link epoch, D2)
``p2p_rd_linkdown``           passes     176 reads queued, 80 sent without an Ack and 24 acknowledged
                                         at the 14 events; 256 answered by the root complex, 4 by the
                                         target
``rd_tracker_share``          passes     the other ports keep 98.5 to 100.6 % of their read throughput
                                         while port 1 holds its reads and refuses the rest
``imm_behind_held``           passes     seeds 1 and 2, both builds: from the start of the workload, the
                                         last read of another ID ends after 3,569 to 3,628 cycles, the
                                         held reads after 6,307 to 6,394
``dma_rd_tag10``              passes     1,000 reads per port, all 768 tags completed on every port
``dma_rd_tput_tag10``         passes     97.9 to 98.2 % of link capacity, as with 8-bit tags
``dma_random_tag10``          passes     758 bursts and 477 completions checked
``dma_cpl_ro_pass``           passes     24 reads without RO found the write visible, 24 with RO passed
                                         it, the slowest 145 cycles after the read
``dma_rd_depth``              passes     128 ARs of port 1 open at once with 64-byte and with 512-byte
                                         reads, seeds 1 to 5 on both builds; before the request queue of
                                         the completion builder was sized for 128 it failed with 34 (and
                                         16 of the 16 that the 8 KB buffer then allowed)
``rx_unsupported``            passes     every refused TLP answered with UR, header logs of the first
                                         one on every port, with HDR_LOG3 zero for the 3 DW AtomicOps of
                                         ports 0 and 2
``stall_flush_tags``          passes     no tag that the endpoint still holds goes out again and every read
                                         at B gets its own data or an error in every tag mode; 30,702 cycles
                                         (reduced build 30,656), seeds 1 and 2; before the stall flush
                                         quarantined the tags it answered, reads at B reused tags 000h to
                                         003h, 0C0h and 100h and got OKAY with the data of A
``dma_cpl_ro_posted``         passes     on both ports two writes through in the hold, the RO completion
                                         after those two and the other after all eight; 7,741 cycles
                                         (reduced build 7,673); hits ``c_ro_cpl_passes_posted`` twice
``own_read_hold``             passes     no assertion fires and every request is answered once; 44,870
                                         cycles (seed 2: 45,566, reduced build 46,491); before the room pool
                                         kept an offered own read's room until the tag unit took it,
                                         ``a_np_hold`` of ``tdy_tag_req`` fired in ``g_port[0]`` 7,851 cycles
                                         after the traffic started
``updatefc_starved_np_cpl``   passes     port 0: the starved case's UpdateFC NP 10 cycles after the first
                                         AR, the other case's at the timer (2,999 cycles after the resume);
                                         port 1 advertises 12 NP data credits, so both of its cases are
                                         starved, and both updates come 9 cycles after the first AR; no
                                         UpdateFC CPL; 123,517 cycles (reduced build 123,514), seeds 1 and 2
``stall_flush_repeat``        passes     32 reads at the endpoint at once after the quarantine, tags 00h to
                                         1Fh, no tag reused while the endpoint held a flushed read; 24,341
                                         cycles (reduced build 24,282), seeds 1 and 2
``p2p_cut_then_live``         passes     12 new peer TLPs and none from before the event in the first two
                                         rounds; in the streaming round 11 of 29 arrivals came before the
                                         loss and 6 more from before it came after it, whole and in order;
                                         24,233 cycles (reduced build 23,926), seeds 1 to 4
``own_peer_room_stress``      passes     seeds 1 to 4 (ports 1, 3, 0, 2): 94 to 178 peer reads and 17 to 24
                                         own reads, every one answered once; the slowest own read waited
                                         17,580 to 32,408 cycles for room, against 4,370 in the reduced
                                         build without peer reads; 38,554 to 41,853 cycles
``np_write_mixed_ids``        passes     the CfgWr0 after all 41 earlier MemWr of ID 1, the IOWr after those
                                         and all eight of IDs 3 to 5; with nothing earlier waiting the
                                         request reaches the endpoint 67 to 69 cycles after its write ahead
                                         of 40 later bursts; 33,082 cycles (reduced build 33,079), seeds 1
                                         and 2
``rd_later_write``            passes     the later AW came within two cycles of the first write's B in 6 of 6
                                         rounds, and every probe was answered 103 to 107 cycles after its
                                         TLP left; 7,673 cycles (reduced build 7,602);
                                         before the wait sets followed the pending marks in the decode
                                         stages and the command queue it failed on seeds 1 to 8 of both
                                         builds
``p2p_cpl_loss_linkdown``     passes     10 reads ended by the device's CplD and 2 by a UR completion from
                                         the block; 6,087 cycles (reduced build 5,974, every read UR); seeds
                                         1 to 4 pass; before only the completion that ends a read and is
                                         taken whole answered it, seeds 1 and 3 failed
``p2p_cpl_loss_contain``      passes     1 read ended by the device's data and 9 by a CA completion from the
                                         block, among them a 192-byte read after its first 64-byte split;
                                         5,578 cycles (reduced build 5,271); seeds 1 to 4 pass; before, seeds
                                         1 to 4 failed
``p2p_cpl_loss_split``        passes     4 of 4 reads got their first split and then one UR completion from
                                         the block with Byte Count 64; 16,774 cycles (reduced build 9,537);
                                         seeds 1 to 6 pass; before, seeds 1 to 4 failed
``p2p_cpl_loss_owed``         passes     7 of 7 rounds got the expected completion from the block (CA 192
                                         bytes at 40h, CA 160 at 00h, UR 64 at 00h, UR 315 at 00h, UR 189 at
                                         40h, and for the whole read UR 96 at 06h and CA 128 at 00h); 31,218
                                         cycles (reduced build 14,893, every read UR from port 2); seeds 1
                                         to 6 pass on both builds
``p2p_cpl_loss_stall``        fails      known failure of the full build, seeds 1 to 4: in every round
                                         port 0 stalled 726 to 1,030 cycles after the CplD left port 2's
                                         endpoint, and no completion reached the requester within 4,000
                                         cycles of the loss nor after it; 28,633 cycles; the reduced
                                         build passes (10,308 cycles)
``p2p_cpl_loss_no_credit``    fails      known failure of the full build, seeds 1 to 4: with 13 lines
                                         filled port 3's reads ended 4,147 to 4,151 cycles after the
                                         trigger, 140 to 144 after port 1's credits returned, and BUSY
                                         cleared 4 cycles later; with 14 and 15 lines they ended after 67
                                         cycles and port 1's read got a CA completion from the block,
                                         which held BUSY until the credits returned; 27,362 cycles; the
                                         reduced build passes (14,433 cycles)
============================  =========  ================================================================

``stall_flush_tags`` and ``own_read_hold`` were first run with seeds 1 and 2
on the full build and seed 1 on the reduced build, built at ``TB_OPT=-O1``,
and their packet traces of seed 1 passed the trace re-check. Before the flush,
``stall_flush_tags`` finds its reads at A answered with the UR mapping
while the endpoint holds all of them, the stall logged and the link up. In
a scratch copy in which the reads at B wait until the endpoint has sent
every completion of A, the test passes on the full build, with the same
tags at B and the late completions of A logged as unexpected. In a scratch
copy of ``own_read_hold`` without peer reads the full build passes with
seeds 1 and 2, and in one with port 2 alone as the target the assertion
fails in ``g_port[2]``.

``updatefc_starved_np_cpl``, ``stall_flush_repeat``, ``p2p_cut_then_live``,
``own_peer_room_stress`` and ``np_write_mixed_ids`` were run on the full
build with seeds 1 and 2 (``p2p_cut_then_live`` and ``own_peer_room_stress``
with seeds 1 to 4) and on the reduced build with seed 1, built at
``TB_OPT=-O1``, and every packet trace passed the re-check. Three of their
checks were seen to fail in scratch copies without the condition they guard,
before the second and third rounds of ``p2p_cut_then_live`` and the CTO
DISABLE round of ``stall_flush_repeat`` were added. Without the link loss of
``p2p_cut_then_live`` the held peer writes and reads of port 0
reach port 1 once its credits return. With the capacity reads started at
once after the third flush, ``stall_flush_repeat`` finds at most 24 reads at
the endpoint. With 41 earlier one-byte writes ahead of the request,
``np_write_mixed_ids`` finds the CfgWr0 at the endpoint only after the hold.

``rd_later_write``, ``p2p_cpl_loss_linkdown``, ``p2p_cpl_loss_contain`` and
``p2p_cpl_loss_split`` were run at ``TB_OPT=-O2`` on both builds, the first
with seeds 1 to 8 and the others with seeds 1 to 4, before and after the
repairs they guard, and the packet traces of seed 1 passed the re-check.
``p2p_cpl_loss_owed``, ``p2p_cpl_loss_split`` and ``p2p_cpl_loss_contain``
pass seeds 1 to 6 on the full build, and ``p2p_cpl_loss_contain`` finds up
to three reads per seed (none on seeds 3 and 6) that end with a CA
completion for the bytes still owed.
``p2p_cpl_ack_loss`` failed on seeds 3 and 4 of the full build before the
peer repair (its fixed seed 1 passed) and passes seeds 1 to 4 after it.

``p2p_cpl_loss_stall`` and ``p2p_cpl_loss_no_credit`` were run at
``TB_OPT=-O2`` with seeds 1 to 4 on both builds, and the packet traces of
seed 1 passed the re-check. They show the two peer answer weaknesses of the
README's known issues, so both are known failures of the full build. In
``p2p_cpl_loss_stall`` the peer model finds every read unacknowledged at the
loss, and the device's CplD never reaches port 0. The testbench cannot see
which line of port 1's four-line completion stops in front of the queue, so
``p2p_cpl_loss_no_credit`` fills 13, 14 and 15 lines in turn. The outcome
shows that 13 lines leave the last line in the completion merge of
``tdy_p2p``, and only that round fails on port 3's reads. With 14 and 15
lines the merge cuts the completion, port 1's read is reported, and its CA
completion waits at port 1, which the BUSY rule of the peer unit allows.
The two tests take 7 to 10 s of CPU each on the full build and 2.5 to 4.5 s
on the reduced build.

``acknak_outside_window``, ``bad_dllp_dropped`` and ``cpl_credits_finite``
were run with seeds 1 to 5 on both builds (``make trace-check
TB_TESTS="acknak_outside_window bad_dllp_dropped cpl_credits_finite"
TB_SEED=N``), and every run and every trace check passed. The trace check
counts the twelve DLLPs with a bad CRC of ``bad_dllp_dropped`` instead of
failing on them, as for ``link_err``. The CPU times in the table are the
user time of single ``Vtb`` runs of seeds 1 to 5 under ``/usr/bin/time``,
and the three tests take about 17 s of CPU on both builds together.

``rx_unsupported`` was run with seeds 1 and 2 on both builds, and the
packet trace checker passes on all four traces. On ports 0 and 2 the first
refused TLP is a FetchAdd and a CAS with a 3 DW header. The block logged the
first payload DW in HDR_LOG3 then, against the register map, so the test
failed there. Since the log clears DW 3 of a 3 DW header, the test passes
with seed 1 on both builds.

The peer tests, ``meet_peer_cpu``, ``meet_peer_ack`` and ``ecrc_rx`` now
compare HDR_LOG3 of a 3 DW header against zero. They were run with seeds 1
and 2 on both builds, built at ``TB_OPT=-O1`` without coverage, and pass. In
the full build with these seeds a 3 DW header log is compared in ``ecrc_rx``
(the first completion with a bad digest), ``p2p_acs`` (12 per run) and
``p2p_ecrc`` (2 per run). The other tests logged no header there.

``p2p_cpl`` now compares FIRST_ERR and the header log of the completer's
port against the completion that its endpoint sent. In the full build these
are the first poisoned completion, the first of the three unexpected ones
sent back to back, and each of them sent alone. In the reduced build they are
the completion for port 0's range, the first of the three, and each alone.
Every one of them is a CplD with a 3 DW header, so HDR_LOG3 is compared
against zero. ``meet_peer_cpu`` logs no error in the full build, because every
peer write is routed, so there it checks that UNC_STATUS stays zero on every
port. ``meet_peer_ack`` checks in the full build that port 2 holds
SURPRISE_DOWN alone with FIRST_ERR 5 and a zero header log, and that the other
ports hold no status. In the reduced build both tests compare the header log
of the first UR of the source port, as before. The three tests were run with
seeds 1 to 4 on both builds as ``Vtb +test=NAME +seed=N
+verilator+rand+reset+2 +verilator+seed+N``, once built at ``TB_OPT=-O1``
without coverage and once with the default flags. Every run passes, and so
does the trace check of every packet trace of the default-flag runs. To see
that the comparisons run, one byte of the expected header was changed in a
scratch build of ``p2p_cpl``, which then failed with seed 1 on both builds at
all five of its header log comparisons.

The shared error checks now compare FIRST_ERR wherever they compare the
header log, and ``ecrc_rx`` also compares the pointer and header of the
poisoned completion in port 3. Every top-level test was run with seed 1 on
both builds (``make tb-test``), once built at ``TB_OPT=-O1`` without coverage
and once with the default flags, and every test passes except the known
failure ``imm_behind_held``. To see that the comparison runs, a scratch build
recorded the neighbouring bit (bit number XOR 1) as the model's pointer and
as the expected pointer of port 2 in ``ecrc_rx``. With seed 1 it failed 14
tests on the full build and 23 on the reduced build, each at its FIRST_ERR
comparisons only:

* both builds: ``dma_split``, ``dma_malformed``, ``dma_ur_ca``,
  ``dma_random``, ``ecrc_rx``, ``ecrc_replay``, ``p2p_acs``, ``p2p_cpl``,
  ``p2p_ecrc``, ``dma_rd_tag10``, ``dma_random_tag10``, ``rx_unsupported``,
  ``dma_prefix_td`` and ``msi_4k_aw_held``;
* reduced build only: ``p2p_wr``, ``p2p_wr64``, ``p2p_rd``, ``p2p_mix``,
  ``p2p_tput``, ``p2p_s1``, ``p2p_source_dpc``, ``meet_peer_cpu`` and
  ``meet_peer_ack``, whose peer requests are refused with UR there. In the
  full build these tests reach no FIRST_ERR comparison.

A second scratch build with the wrong bit for port 3 of ``ecrc_rx`` failed
that test on both builds at that comparison alone.

The seven tests from ``dma_rd_epoch`` on were run with seeds 1 to 3 on both
builds as ``Vtb +test=NAME +seed=N +verilator+rand+reset+2
+verilator+seed+N``. ``dma_rd_epoch`` failed with every seed on both builds
before the read path marked its requests dead at a link loss: completions
of reads of the second link left on the sixth, because the two-bit link
epoch had come round again. Its first version placed the containment third and
waited for each link's reads to reach AXI. The containment's BUSY then
drained every older read, no read outlived more than two events, and the
test passed without meeting its case. It now contains first, and checks that
the data of some read arrives on a live link four events after its AR.

``p2p_rd_linkdown`` first failed with every seed on the full build. Two to
four reads per run that had left for port 2 without an Ack got no
completion, and with seed 2 twelve queued reads of the fifth run got none
within 60,000 cycles. The peer path now reports the reads that the link
layer holds unacknowledged at a link loss, and the test passes with seeds 1
to 3 on both builds. ``rd_tracker_share`` first failed with every seed on
both builds at 27.8 to 28.7 % of the baseline, because port 1's reads took
the whole tracker (248 of the 256 were taken on AR). With the per-port
tracker shares it fails with seeds 1 to 3 on both builds at 5.6 to 5.7 %:
104 of the 256 reads are taken on AR, the next waits at the splitter, and AR
waits behind it for every port until port 1's reads time out. Port 1 alone
holds exactly 64 reads in every run. With reads past a port's share refused
at once it still fails at 9.4 %, because the refused reads share IDs with
the held ones and keep their entries until those time out (README known
issues).

``imm_behind_held`` was run with seeds 1 to 4 on both builds as ``Vtb
+test=imm_behind_held +seed=N +verilator+rand+reset+2 +verilator+seed+N``,
3 to 5 s each, and fails with every seed on one check only. The held reads
end 6,306 to 6,395 cycles after they were queued, in AR order with the
DECERR, bad-shape and master-abort answers of their IDs right behind them,
and the 208 reads of the last part all complete with data. With a local
change, not kept, that added one read to port 2 there, the last read to
port 0 was refused with SLVERR, so that part finds a single missing entry.
The packet traces of the eight runs pass the trace re-check.

The failing check is the one on the reads of other IDs. Those issued at once
complete, but in the seed 1 trace, of the 48 issued 10 us later only those
to port 3 reach their endpoint, and the reads to ports 0 and 2 leave 80
cycles after the first held read ends. Reads to port 3 that follow one of
them in their ID wait on R as well. The read of each held ID to port 0 or 2
has had its data in the completion buffer since the start, and keeps its
lines until the reads ahead of it on R have ended. The completions
specification frees lines from the tail of the buffer only, so once the
first wave has taken the lines round to that read, no later read of the
port gets lines. With a local change, not kept, that left out the reads of
the held IDs to ports 0 and 2, seed 1 passed.

The line allocator now takes the first free range of a request's size
anywhere in the buffer (D16), and the test passes with seeds 1 and 2 on both
builds. Counted from the start of the workload, the last read of another ID
ends after 3,569 to 3,628 cycles and the held reads after 6,307 to 6,394.
The packet traces of these runs were not re-checked.

``dma_cpl_ro_pass`` passes with every seed: the 24 completions with RO reach
the CPU 141 to 147 cycles after the read at the latest, long before the B of
the write ahead of them, and the 24 without RO never before it.

Two inbound tests first failed. In ``dma_wr_tput`` the ports reached 79 to
82 % of link capacity, because the endpoints waited for posted credits: 256
data credits (4 KB, 166 cycles of line time) did not cover two link
latencies plus the 128-cycle UpdateFC period, and with ``+updatefc=16`` the
same run carried the full link rate. The receive buffer now advertises 22
posted headers and 336 data credits. In ``dma_malformed`` a MemRd above the
root port's MRRS reached AXI and was completed. The receive check stage now
treats it as malformed, as the inbound receive path specification states
under header checks. After these fixes seeds 2 and 3 of every inbound test
except ``dma_prodcons`` and ``dma_prodcons_ro`` were run on the full build
and pass, and the packet traces of every inbound test pass the trace re-check
on both builds.

``dpc_fatal_short`` later failed in the reduced build with 94.7 %. In its
trace the inbound writes of port 3 ended 32 cycles and its last read request
120 cycles later than in the baseline, because the memory model drew the
healthy ports' latencies and ready cycles from the stream that every port
shared. With a stream per port, restarted at the start of each workload,
the same run gives 97.6 %. Seed 5 of ``dpc_linkdown_short`` in the reduced
build still gives 94.7 %, and that is within the spread of the measure
itself. With a local change, not kept, that repeated the baseline in place
of the failure run, the worst healthy port of ``dpc_fatal_short`` kept 94.7,
94.1, 96.2, 96.6 and 94.8 % for seeds 1 to 5 without any failure, the
second workload always being the slower. The inbound write streams are
paced by the posted-credit loop, and the 128-cycle UpdateFC timer meets the
start of the second workload at another phase, so fewer credits return
early. In the seed 1 trace from before the per-port streams, port 2 got 9
UpdateFC-P DLLPs in the first 1,300 cycles of the failure run against 13 in
the baseline. Random streams of their own for the link model, endpoints
and CPU driver left the same spread and were not kept. ``dpc_fatal`` and
``dpc_linkdown`` (4,500 cycles) give 99.2 % or more.

The fault was in the measure, not in the design. The baseline then ran
first and the failure run after it in the same simulation, so the two
workloads started at different phases of the UpdateFC timer and of every
random stream. The baseline now runs in a forked copy of the simulation
and the failure run in the simulation itself, both from the state after
the setup (Forked runs), so the healthy ports see the same stimulus up to
the trigger. ``dpc_short_self`` and ``dpc_long_self`` run the baseline
twice in this way and require equal rates on every other port, with no
tolerance: seeds 1 to 5 give 100.000 % on both builds. With the new
measure ``dpc_fatal_short`` and ``dpc_linkdown_short`` keep 97.6 to
101.6 % on seeds 1 to 5 of both builds and have left the known failures.
After the trigger the runs still differ in the random draws of the CPU
driver, the MAC models and the endpoints, which share one stream, so a
ratio above 100 % is the spread of that tail.

The containment tests first failed on two faults. After a release, requests
for the port were answered as UR for up to 150 cycles after LINK_STATUS
already showed DL_Active, because the tail of the last link-down walk still
refused them. And BUSY cleared while inbound write bursts of the contained
port still waited for their B, because the inbound path was not yet joined
to the containment unit. Both are fixed. A first throughput measure over a
2,200-cycle workload gave 92 % to 101 % between seeds 1 to 5, spread by the
random tail of each run; over the present 4,500-cycle workload seeds 1 to 5
give 99.5 % or more. The containment tests also pass the trace check.

The message tests (``msi_4k`` to ``root_irq``) were also run with seeds 2
and 3 on the reduced build, and ``msi_4k``, ``intx`` and ``root_irq`` with
seeds 2 to 4 and ``msi_multi`` with seeds 2 to 6 on both builds. They give
the results above.

The ``stall`` test first failed in its second part. The configuration write
behind 64 held tags was handed to the tag unit, where it waited for a tag
past the stall limit and got OKAY about 30,000 cycles later. The outbound
path now hands a non-posted write to the tag unit only when the unit can
allocate an entry at once, so the write waits in its own queue under the
limit and gets SLVERR there, as the interface specification states under
meeting points. In the first part the other ports paused at most 726 cycles
against the limit of 800, and in the third part 695 cycles.

The hot-plug tests first failed on the full build in the checks of the
error log: a link loss with the slot already empty was logged as a surprise
down. The configuration space specification now counts it as a removal,
and the RTL follows it. The packet traces of the hot-plug tests pass the
trace re-check on both builds, and seeds 2 and 3 of the four hot-plug
tests pass on both builds.

In ``link_err`` the traffic runs on ports 0 and 1 only, because four loaded
ports would ask for more than the AXI W and R channels carry and the links
would no longer set the pace. The error-free run moves 16.2 bytes of payload
per cycle and port, about two thirds of the link capacity, so the goodput
figure is measured below saturation.

Assertions are switched off for the first two cycles after power-up, because
every register holds its random initial value until the first reset edge.
From then on they are on, also through the reset in mid-traffic of
``block_reset``.

The peer-to-peer tests pass on the reduced build, where every peer address
is answered as UR by the receiving port and nothing reaches another port.
The figures in the table are from the full build. Seeds 2 to 5 of every
peer-to-peer test were also run on the full build before the last two port
fixes below: each passed except ``p2p_linkdown``, which failed with every
seed, and ``p2p_source_dpc``, which failed with seed 1 only. After the fixes
only seed 1 was run in ``make tb-test``, where both pass on both builds. ``p2p_ecrc`` was run with seeds 2 to 4 instead, on
both builds, and passes. ``p2p_tput`` gives 99.3 to 100.4 %. The packet traces of every peer-to-peer test pass the trace
re-check on both builds.

``p2p_cpl`` first failed on the full build. A peer completion whose Byte
Count ended in 33h was taken by the completer's port as an ERR_FATAL message
from its Completer ID (ROOT_ERR_STATUS 54h), and with containment enabled it
contained that port. The check stage now takes an error code from messages
only. The other tests check only UNC_STATUS, so this had passed them unseen.

``p2p_source_dpc`` first failed on the full build with seed 1: about 250
cycles after port 0 was released, the assertion ``a_first_line_framing`` of
port 0's completion queue fired, because a peer TLP cut by the flush left the
transmit merge locked on the peer input. The merge now ends a cut TLP itself
and drops its grant on a flush.

After the completion-region room for peer reads, ``p2p_source_dpc`` failed on
the full build with seed 3 because of the model. The Ack of port 3's peer
read to port 0 (sequence number 26) reached the block in cycle 4509, and the
software trigger disabled port 0's link in cycle 4510. The disable clears the
link layer's receive pipeline before the Ack moves ACKD_SEQ, so the read was
still unacknowledged when the link left DL_Active, and the block answered it
UR in cycle 4572, as the link layer rules require (Link layer, Peer reads).
The model had counted the Ack at the block's input and expected no answer.
It now accepts either outcome for a read whose Ack arrived less than 16
cycles before its target went down. Neither the model nor the link layer
changed since the release where this seed passed, so the design changes only
moved the traffic until an Ack met the trigger.

The random writes of the tests first reached 260 bytes on the wire when a
256-byte write started at an odd address, so some were malformed and
dropped (logged as such and expected by the inbound model); with
containment enabled that contained the port. Writes now keep their DWs
within MPS. ``p2p_tput`` measures the 256-byte peer writes that reach each
target endpoint over 4,000 cycles (``make tb-test``); the requirements give
no target for it.

``p2p_linkdown`` first failed on the full build. Port 2's link is lost while
port 0 streams peer writes to it and peer reads of ports 0 and 3 wait in its
queues. Twelve reads of port 0 got no completion, and port 0's later peer and
host reads never completed while its posted writes still went. A peer read
held at port 0's NP head while port 2 had no NP credits let more than 128
posted TLPs retire behind it, so its 8-bit ordering stamp wrapped and the read
waited for good. The stamps are now 16 bits wide (a weakness in the README).

``p2p_rd`` and ``p2p_mix`` first failed on the testbench itself. The switch
model delays requests to its functions by eight cycles and completions not
at all, so a completion seemed to pass a write below the switch. The order
below the switch is now judged where a request leaves the link. The first
``p2p_linkdown`` passed without testing its case, because it fed its write
stream only while the endpoint's transmit queue was short, which reads
waiting for credits kept long, so no write was in flight at the link loss.

The switch model (``dv/tb/tb_switch.cpp``) and the enumeration tests are
built into the same models and run with the other tests. The expected bus
numbers and BARs in ``dv/tests/cases/enum_expected.txt`` are generated by
``dv/scripts/gen_enum_expected.py`` with cocotbext-pcie's root complex on the
topology of ``dv/tests/cases/enum_topology.txt``, and ``make test``
regenerates them and fails on any difference.

Coverage
--------

Every Verilator model of ``make test`` is built with line coverage and the
cover points (``--coverage-line --coverage-user``, ``COV_VFLAGS`` in
``dv/coverage.mk``). The unit testbenches get the flags through
``UNIT_VFLAGS``, and the two top-level models also compile the bind files of
``dv/cover``. Each unit run and each top-level test writes its counters into
its build folder, so CI builds every model once and the coverage data comes
from the regular runs. The ``coverage`` step of ``make ci`` (also ``make
coverage``) waits for every unit run and every top-level test, merges the
counters with ``verilator_coverage`` and checks the result with
``scripts/coverage.py``. The step fails when:

* a unit run or a top-level test left no data file,
* a unit is below 90 % of its lines or of its branches,
* a cover point of ``dv/cover`` was not hit and has no exclusion,
* an exclusion names no coverage point, or an excluded line, branch or cover
  point was hit.

A test that fails still writes its counters, so the report is complete after
a failure, and the failure itself fails ``tb-test``. The C++ mains write the
counters before the model is destroyed: ``tb_main.cpp`` at the end of each
test, ``tb_dll.cpp`` once per test and ``tb_ctl.cpp`` once per run. A
``--binary`` unit model that stops on ``$fatal`` writes nothing, and the step
then fails for the missing file. A unit run first deletes the data of the run
before it.

The ``common`` unit test is the one exception and runs without coverage.
Its random stimulus fills the 32-entry FIFO in the plain model, but with the
coverage flags the same seed reaches 24 entries at most, so its fill check
fails. The FIFO and RAM wrappers it tests are covered by the other unit tests
and the top level.

Toggle coverage is left out of CI. ``COV_TOGGLE=1`` adds
``--coverage-toggle`` to every build and a toggle column to the report, but
its build and run time has not been measured in this release, and no target
is set on it.

``build/cov`` holds the merged data and the report:

=====================  ============================================================
File                   Contents
=====================  ============================================================
``files.txt``          the data files merged, one per unit run or top-level test
``merged.dat``         merged database (``verilator_coverage --write``)
``line.info``          lcov lines
``branch.info``        lcov branches
``user.info``          lcov cover points
``report.txt``         lines and branches per unit, the exclusions, every cover
                       point with its count, and the failures
=====================  ============================================================

Lines and branches
~~~~~~~~~~~~~~~~~~

Verilator 5.052 places two kinds of points with ``--coverage-line``. A line
point stands for a block of statements or for one case item, and a branch
point for one arm of an if (the else included, written or not) or of a
conditional operator. An if chain that Verilator turns into a priority list
gets line points marked if, elsif and else instead of branch points. Each
point names the source lines it spans. We count:

* A line is a line of an ``rtl/`` file that lies in the span of at least one
  line or branch point. It is hit when any of those points was hit.
  Continuous assignments, declarations and assertions carry no point, so
  they are not counted.
* A branch is an if, else-if or else arm, a conditional operator arm or a
  case item (default included). It is hit when its point was hit.

The counts of every instance of a module, of both top-level builds and of
every unit run are added, so a point is hit when any of them hit it.

The report groups the files of ``rtl/`` by unit. A file belongs to the
shortest prefix of its name that is a module above it in the hierarchy
(``tdy_axi_out_rd.sv`` to ``tdy_axi_out``, ``tdy_inb_chk_dec.sv`` to
``tdy_inb_chk``), a package to the unit of its name, and the RAM macro
models of ``rtl/macros`` form one unit.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/cover/exclusions.txt``. ``FILE LINES
REASON`` takes the lines (a span such as ``20-31``) out of the line count
and the branches that start on them out of the branch count. A line
exclusion is only written for code that no stimulus can reach, or that runs
but that Verilator cannot count:

* functions evaluated only at elaboration, which build the constant XOR
  matrices of the CRC engines,
* case items that return from a function, which Verilator 5.052 never
  counts (a small example with the same function written with and without
  ``return`` shows it), when the unit test checks the function's results.

Reachable logic that the tests miss is never excluded. The step fails when
an excluded line or branch was hit, so an exclusion cannot hide code that
runs.

A cover point that no stimulus can hit (a TLP the block never sends, for
example) is listed in the same file as ``point NAME REASON``. A ``*`` in the
name stands for any text, such as a port index. The step fails on every
other point that is not hit, and on a listed point that is hit, so a point
the tests miss can never pass the step.

Functional cover points
~~~~~~~~~~~~~~~~~~~~~~~

The cover points are SVA ``cover property`` statements in bind files, which
name internal signals of the RTL and are compiled into both top-level
models. Each point is named ``c_<event>``, and the report gives its instance
path. The port bind takes the port number as a parameter, so every port has
its own points. The points of the units below the port are summed over the
four ports, because Verilator merges the points of identical modules. Both
builds are summed.

=========================  ======================  ===================================================
File                       Bound into              Points
=========================  ======================  ===================================================
``cov_port.sv``            ``tdy_port``            each TLP type received and sent, completion status
                                                   SC, UR, CA and CRS each way, completions that are
                                                   not the last of their read and RCB splits, 5, 8
                                                   and 10-bit tags of requests, RO and IDO attributes,
                                                   each message received and sent (PM, INTx, errors,
                                                   Set_Slot_Power_Limit), completion timeout and an
                                                   unexpected completion after it, ERR_FATAL from
                                                   below a switch with and without an earlier CRS
                                                   completion, containment that starts during a
                                                   replay, link loss in the middle of a received and
                                                   of a sent TLP
``cov_link.sv``            ``tdy_dll_tx``,         Nak inside and outside the replay window, Ack
                           ``tdy_dll_rx``          outside it, replay start, replay timer expiry,
                                                   REPLAY_NUM rollover, Nak during a replay, duplicate,
                                                   bad and nullified TLPs, DLLP discarded for its CRC,
                                                   Nak sent
``cov_order.sv``           ``tdy_ord_rx``,         MSI behind at least 4 KB of unretired host writes,
                           ``tdy_ord_tx``          RO write past a held MSI, RO and IDO completions
                                                   and IDO non-posted requests past unretired writes,
                                                   each credit type exhausted and refilled, RO
                                                   completion queued past posted TLPs, transmit stall
``cov_request.sv``         ``tdy_cpl``,            status of completions that match a request, a
                           ``tdy_tag``             partial completion ending on an RCB boundary,
                                                   unexpected completion, completion timeout, CRS
                                                   wait, visible answer, retry and limit, quarantine
                                                   expiry, answers of a flush
``cov_contain.sv``         ``tdy_dpc``,            every trigger reason, trigger while contained,
                           ``tdy_inb_chk``         release, release written while still busy, ACS
                                                   source validation, translation blocking and egress
                                                   control refusals
``cov_slot.sv``            ``tdy_cfg``,            presence insertion, removal and surprise removal,
                           ``tdy_msg``             data link up and down, hot-plug interrupt, PDC and
                                                   DLLSC clears, INTx assert and deassert per pin, pin
                                                   A and D wire edges, PM_PME to status, to pending
                                                   and dropped, PME_TO_Ack, PM_Active_State_Request_L1,
                                                   PME_Turn_Off timeout
=========================  ======================  ===================================================

Some events cannot be stated exactly from the signals at hand:

* A DLLP lost on the wire never reaches the block. The points cover the DLLP
  discarded for a bad CRC and the replay timer expiry that recovers a lost
  Ack.
* The transmit queues have no ID-Based Ordering rule, so IDO has receive-side
  points only.
* The completion after a timeout is an unexpected completion on a port that
  has seen a timeout before, not necessarily for the same request.
* Credits are judged at the head of each transmit queue, so a type counts as
  exhausted when its head waits for credits and as refilled when the same
  head has them in the next cycle.

Cover point results
~~~~~~~~~~~~~~~~~~~

The table comes from the top-level suite of one CI run (``make ci``, seed 1,
both builds) on this release's RTL, before three tests compared HDR_LOG3 of
3 DW headers, which changes no stimulus. It gives every cover point with its
hits, summed over the ports, both builds and every top-level test. Every
point is hit on every port except four points that no stimulus can hit on
any port, which ``dv/cover/exclusions.txt`` lists with their reason.

================  ======================================  ==========  ============================================
Bind              Point                                         Hits  Not hit
================  ======================================  ==========  ============================================
``u_cov_acs``     ``c_acs_egress_control``                         4
``u_cov_acs``     ``c_acs_source_validation``                      4
``u_cov_acs``     ``c_acs_translation_blocking``                   3
``u_cov_cfg``     ``c_hp_clear_dllsc``                           102
``u_cov_cfg``     ``c_hp_clear_pdc``                              95
``u_cov_cfg``     ``c_hp_dl_down``                               129
``u_cov_cfg``     ``c_hp_dl_up``                                 501
``u_cov_cfg``     ``c_hp_insertion``                              25
``u_cov_cfg``     ``c_hp_interrupt``                              78
``u_cov_cfg``     ``c_hp_removal``                                27
``u_cov_cfg``     ``c_hp_surprise_removal``                       26
``u_cov_cpl``     ``c_cpl_known_ca``                               8
``u_cov_cpl``     ``c_cpl_known_crs``                             62
``u_cov_cpl``     ``c_cpl_known_sc``                           53635
``u_cov_cpl``     ``c_cpl_known_ur``                             246
``u_cov_cpl``     ``c_cpl_partial_at_rcb``                     37672
``u_cov_cpl``     ``c_cpl_unexpected``                            42
``u_cov_dll_rx``  ``c_bad_dllp_discarded``                        32
``u_cov_dll_rx``  ``c_bad_tlp``                                 1136
``u_cov_dll_rx``  ``c_duplicate_tlp``                            899
``u_cov_dll_rx``  ``c_nak_sent``                                  91
``u_cov_dll_rx``  ``c_nullified_tlp``                             68
``u_cov_dll_tx``  ``c_ack_outside_window``                        24
``u_cov_dll_tx``  ``c_nak_during_replay``                          2
``u_cov_dll_tx``  ``c_nak_in_window``                            189
``u_cov_dll_tx``  ``c_nak_outside_window``                        24
``u_cov_dll_tx``  ``c_nak_replay``                               189
``u_cov_dll_tx``  ``c_replay_begin``                             289
``u_cov_dll_tx``  ``c_replay_rollover``                           22
``u_cov_dll_tx``  ``c_replay_timer_expired``                     100
``u_cov_dpc``     ``c_release``                                   80
``u_cov_dpc``     ``c_release_while_busy``                         2
``u_cov_dpc``     ``c_trigger_err_fatal``                         20
``u_cov_dpc``     ``c_trigger_err_nonfatal``                       2
``u_cov_dpc``     ``c_trigger_software``                          41
``u_cov_dpc``     ``c_trigger_surprise_down``                     11
``u_cov_dpc``     ``c_trigger_tx_stall``                           2
``u_cov_dpc``     ``c_trigger_unc_error``                          6
``u_cov_dpc``     ``c_trigger_while_contained``                   28
``u_cov_msg``     ``c_inta_assert``                               14
``u_cov_msg``     ``c_inta_deassert``                             12
``u_cov_msg``     ``c_inta_wire_fall``                            85
``u_cov_msg``     ``c_inta_wire_rise``                            85
``u_cov_msg``     ``c_intb_assert``                               14
``u_cov_msg``     ``c_intb_deassert``                             10
``u_cov_msg``     ``c_intc_assert``                               14
``u_cov_msg``     ``c_intc_deassert``                             12
``u_cov_msg``     ``c_intd_assert``                               12
``u_cov_msg``     ``c_intd_deassert``                             10
``u_cov_msg``     ``c_intd_wire_fall``                            12
``u_cov_msg``     ``c_intd_wire_rise``                            12
``u_cov_msg``     ``c_pm_l1_request``                              8
``u_cov_msg``     ``c_pm_pme_dropped``                             2
``u_cov_msg``     ``c_pm_pme_to_pending``                          2
``u_cov_msg``     ``c_pm_pme_to_status``                          18
``u_cov_msg``     ``c_pme_to_ack``                                10
``u_cov_msg``     ``c_pme_turn_off_timeout``                       2
``u_cov_ord_rx``  ``c_ido_cpl_passes_writes``                     96
``u_cov_ord_rx``  ``c_ido_np_passes_writes``                     134
``u_cov_ord_rx``  ``c_msi_behind_4k_of_writes``                   88
``u_cov_ord_rx``  ``c_ro_cpl_passes_writes``                      40
``u_cov_ord_rx``  ``c_ro_write_passes_held_msi``                 506
``u_cov_ord_tx``  ``c_cpl_credits_exhausted``                  36337
``u_cov_ord_tx``  ``c_cpl_credits_refilled``                     184
``u_cov_ord_tx``  ``c_np_credits_exhausted``                   25120
``u_cov_ord_tx``  ``c_np_credits_refilled``                       66
``u_cov_ord_tx``  ``c_p_credits_exhausted``                    58792
``u_cov_ord_tx``  ``c_p_credits_refilled``                        75
``u_cov_ord_tx``  ``c_ro_cpl_passes_posted``                      14
``u_cov_ord_tx``  ``c_tx_stall``                                  72
``u_cov_port``    ``c_contained_in_replay``                       10
``u_cov_port``    ``c_cpl_timeout``                              538
``u_cov_port``    ``c_err_fatal_below_switch``                     8
``u_cov_port``    ``c_err_fatal_below_switch_after_crs``           8
``u_cov_port``    ``c_link_loss_mid_rx_tlp``                      16
``u_cov_port``    ``c_link_loss_mid_tx_tlp``                      11
``u_cov_port``    ``c_rx_cas``                                    32
``u_cov_port``    ``c_rx_cfgrd0``                                  8
``u_cov_port``    ``c_rx_cfgrd1``                                  8
``u_cov_port``    ``c_rx_cfgwr0``                                  8
``u_cov_port``    ``c_rx_cfgwr1``                                  8
``u_cov_port``    ``c_rx_cpl``                                  2942
``u_cov_port``    ``c_rx_cpl_ca``                                  9
``u_cov_port``    ``c_rx_cpl_crs``                                62
``u_cov_port``    ``c_rx_cpl_sc``                              55193
``u_cov_port``    ``c_rx_cpl_ur``                                339
``u_cov_port``    ``c_rx_cpld``                                52651
``u_cov_port``    ``c_rx_cpld_not_last``                       38332
``u_cov_port``    ``c_rx_cpld_rcb_split``                        216
``u_cov_port``    ``c_rx_cpllk``                                  10
``u_cov_port``    ``c_rx_fetchadd``                               32
``u_cov_port``    ``c_rx_ido``                                  2480
``u_cov_port``    ``c_rx_iord``                                   42
``u_cov_port``    ``c_rx_iowr``                                    8
``u_cov_port``    ``c_rx_mrd32``                                2516
``u_cov_port``    ``c_rx_mrd64``                               23703
``u_cov_port``    ``c_rx_mrdlk``                                  16
``u_cov_port``    ``c_rx_msg``                                   222
``u_cov_port``    ``c_rx_msg_assert_inta``                        14
``u_cov_port``    ``c_rx_msg_assert_intb``                        14
``u_cov_port``    ``c_rx_msg_assert_intc``                        14
``u_cov_port``    ``c_rx_msg_assert_intd``                        12
``u_cov_port``    ``c_rx_msg_deassert_inta``                      12
``u_cov_port``    ``c_rx_msg_deassert_intb``                      10
``u_cov_port``    ``c_rx_msg_deassert_intc``                      12
``u_cov_port``    ``c_rx_msg_deassert_intd``                      10
``u_cov_port``    ``c_rx_msg_err_cor``                            14
``u_cov_port``    ``c_rx_msg_err_fatal``                          28
``u_cov_port``    ``c_rx_msg_err_nonfatal``                       10
``u_cov_port``    ``c_rx_msg_pm_as_nak``                           8
``u_cov_port``    ``c_rx_msg_pm_pme``                             22
``u_cov_port``    ``c_rx_msg_pme_to_ack``                         10
``u_cov_port``    ``c_rx_msg_vendor``                             16
``u_cov_port``    ``c_rx_msgd``                                   16
``u_cov_port``    ``c_rx_mwr32``                               31493
``u_cov_port``    ``c_rx_mwr64``                               29015
``u_cov_port``    ``c_rx_prefix``                                 24
``u_cov_port``    ``c_rx_req_tag10``                           10542
``u_cov_port``    ``c_rx_req_tag5``                             3215
``u_cov_port``    ``c_rx_req_tag8``                            12656
``u_cov_port``    ``c_rx_ro``                                   6405
``u_cov_port``    ``c_rx_swap``                                   32
``u_cov_port``    ``c_tx_cas``                                     0  ports 0, 1, 2, 3, cannot be hit
``u_cov_port``    ``c_tx_cfgrd0``                                388
``u_cov_port``    ``c_tx_cfgrd1``                                804
``u_cov_port``    ``c_tx_cfgwr0``                               1938
``u_cov_port``    ``c_tx_cfgwr1``                                604
``u_cov_port``    ``c_tx_cpl``                                  2833
``u_cov_port``    ``c_tx_cpl_ca``                                 70
``u_cov_port``    ``c_tx_cpl_crs``                                 0  ports 0, 1, 2, 3, cannot be hit
``u_cov_port``    ``c_tx_cpl_sc``                              47603
``u_cov_port``    ``c_tx_cpl_ur``                               2779
``u_cov_port``    ``c_tx_cpld``                                47603
``u_cov_port``    ``c_tx_cpld_not_last``                       24276
``u_cov_port``    ``c_tx_cpld_rcb_split``                       1690
``u_cov_port``    ``c_tx_fetchadd``                                0  ports 0, 1, 2, 3, cannot be hit
``u_cov_port``    ``c_tx_ido``                                   167
``u_cov_port``    ``c_tx_iord``                                   32
``u_cov_port``    ``c_tx_iowr``                                   32
``u_cov_port``    ``c_tx_mrd32``                               15060
``u_cov_port``    ``c_tx_mrd64``                                  93
``u_cov_port``    ``c_tx_msg``                                    44
``u_cov_port``    ``c_tx_msg_pm_as_nak``                           8
``u_cov_port``    ``c_tx_msg_pme_turn_off``                       36
``u_cov_port``    ``c_tx_msg_set_slot_power``                    521
``u_cov_port``    ``c_tx_msgd``                                  521
``u_cov_port``    ``c_tx_mwr32``                              130149
``u_cov_port``    ``c_tx_mwr64``                                 180
``u_cov_port``    ``c_tx_req_tag10``                              28
``u_cov_port``    ``c_tx_req_tag5``                             3543
``u_cov_port``    ``c_tx_req_tag8``                            15380
``u_cov_port``    ``c_tx_ro``                                   5498
``u_cov_port``    ``c_tx_swap``                                    0  ports 0, 1, 2, 3, cannot be hit
``u_cov_port``    ``c_unexpected_cpl_after_timeout``              26
``u_cov_tag``     ``c_cpl_timeout``                              538
``u_cov_tag``     ``c_crs_limit_reached``                          2
``u_cov_tag``     ``c_crs_retry_sent``                            48
``u_cov_tag``     ``c_crs_retry_wait``                            60
``u_cov_tag``     ``c_crs_visible_answer``                         2
``u_cov_tag``     ``c_flush_answer``                            1065
``u_cov_tag``     ``c_quarantine_expired``                       354
================  ======================================  ==========  ============================================

Not covered yet
---------------

* MSIs that fail on B, MSI writes of a length other than one DW, poisoned
  MSIs, and MSIs or INTx messages held at a link loss or a containment
  trigger. PM_PME and PME_Turn_Off across a link loss, and
  PM_Active_State_Nak.
* Hot-plug and ECRC. Peer requests that meet a target in the cycles around
  its return to DL_Active, poisoned peer requests, and peer reads with a
  requester ID outside every port's range (their completions cannot be
  routed back).
* A change of MAX_BURST or of an inbound window under traffic, which the
  specification leaves to software to avoid.
* Hot reset and retrain requested by software through the bridge header, and
  the I/O window.
* Seeds other than 1 in the regular run.
* The rule that a peer read left unacknowledged at its target's link loss
  is owed a completion, in any peer test but ``meet_peer_ack``, and the
  same race with a containment trigger in place of the link loss.
* A slot event and its W1C in the same cycle while the subordinate carries
  other traffic, which would move the W1C's cycle.
