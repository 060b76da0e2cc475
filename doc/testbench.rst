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
``dv/tb/tb_axi.cpp``     CPU driver, manager memory model, APB driver
``dv/tb/tb_ref.cpp``     reference model and scoreboard
``dv/tb/tb_regs.cpp``    register programming through ``include/tdy_rc_regs.h``
``dv/tb/tb_util.cpp``    LCRC, DLLP CRC, TLP packing and framing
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
=====================  ============================================================

Every test ends with ``PASS`` or ``FAIL`` and the reason, and the run ends with
``N passed, N failed``. The exit code is non-zero when a test failed. A failing
concurrent assertion in the RTL fails the test that is running.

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
Modes stop its Acks or its credit returns.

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
``SPLIT64``                 a split at every 64-byte boundary
``POISON_FIRST_LATE_REST``  first 64-byte split poisoned at once, rest held
==========================  ==================================================

Configuration requests can be answered with CRS a set number of times. The
endpoint also flags a tag reused while a completion for it is still queued.

CPU driver and manager memory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The CPU driver issues AR and AW from queues with random valid gaps, keeps up
to 64 reads and 64 writes outstanding, applies random R and B backpressure,
and sends the W beats of a burst after its AW. It checks RLAST, that every R
and B names an ID with a transaction outstanding, and that no B comes before
the last W beat.

The manager memory model takes bursts on both managers with random ready and
a latency of 20 to 200 cycles. The current build drives the managers idle, and
the tests check that they stay idle, because no endpoint sends a request.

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
requester ID, tag width for the tag mode, byte-enable rules, no 4 KB
crossing, MRRS, and for configuration requests the type, bus, device,
function, register, byte enables and data. MemWr TLPs must match, in order,
the greedy cut of each burst into TLPs at splits of min(MPS, 512) bytes that
the outbound specification gives.
Every strobed byte of a write must arrive exactly once and in issue order,
and every byte of a read must be requested exactly once and no other byte.
At the end of a test every prediction must have been answered and every
predicted byte seen.

The rules come from the outbound, completions, link layer, registers and
interface specifications. Tests avoid reading bytes while a write to them is
outstanding, because the interface specification leaves that order free on
AXI.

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
       bus, a Type 1 request below it, a memory read through the new BAR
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
   * - ``errors``
     - port 0: reads that get UR (both memory modes), CA, poisoned, dropped
       (timeout 500 µs, fast tick), malformed, 64-byte splits; an unexpected
       completion; port 1: configuration UR in both modes, CRS three times,
       CRS past its limit, CRS Software Visibility on the Vendor ID and on
       another register; port 3 with its link down; an address in no window
       and one in no bridge window
     - responses from the reference model, UNC_STATUS bits for poisoned,
       malformed, timeout and unexpected completions, timeout not before its
       limit, a link-down answer within 200 cycles, retries counted on the
       link
     - error mapping of the interface specification
   * - ``late_cpl``
     - fast tick, timeout 250 µs; in 8-bit and 10-bit tag modes a read whose
       completion comes 600 cycles after its timeout, followed at once by a
       read that is in flight when the late completion lands; then a
       128-byte read whose first split is poisoned and whose second comes
       after four further reads and while a fifth is in flight
     - no stale data reaches the CPU, timeout, poisoned and unexpected
       completion logged, tag width per mode; the tag reuse seen is printed
     - review finding R2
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
     - 48 delayed reads and 16 writes on port 1 and reads on the others, the
       link lost after a middle beat of a received completion, back after
       3,000 cycles; a read in the cycle the link comes up and one in the
       cycle the endpoint reaches DL_Active
     - every request answered exactly once with good data or the UR mapping
       within 4,000 cycles, surprise down logged, UR for the access at link
       up, normal service and configuration reads afterwards
     - link loss mid-TLP, link-down flush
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
   * - ``dpc_fatal``
     - port 1 contained by ERR_FATAL from its endpoint while 64 one-line
       reads hold every tag of the port (completions held at the endpoint)
       and a stream of 128-byte MemWr runs through the trigger; ports 0, 2
       and 3 carry 256-byte writes, 512-byte reads and 128 inbound MemWr
       each; the same run without the failure first, as the baseline
     - no MemWr accepted after the ERR_FATAL reaches AXI, memory sees a
       prefix of the stream; each of the 64 reads answered once with SLVERR
       within 4,000 cycles of the trigger; the other ports keep 95 % of
       their baseline throughput; DPC_STATUS, RAS_PENDING and
       ``o_ras_irq``, no surprise down for the own disable, SLVERR for new
       requests, configuration reads after release and retrain
     - containment acceptance test
   * - ``dpc_linkdown``
     - as ``dpc_fatal`` with the link of port 1 dropped instead, held down
       by the MAC for 400 cycles
     - as ``dpc_fatal``, with REASON surprise down and the fence at the
       link loss; the link stays down past the MAC's hold until release
     - containment acceptance test
   * - ``dpc_fence``
     - ports 0 to 2: four MemWr, then ERR_FATAL (trigger enable 1), a
       MemWr with TC 1 (1) or a poisoned MemWr (2) followed in the next
       cycle by a one-beat MemWr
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
     - port 3: the endpoint stops acknowledging while 16 reads are held;
       SW_TRIGGER at the rollover's retrain pulse, then ERR_FATAL timed to
       arrive at the rollover
     - link disabled and no retrain while contained, every read answered
       once within 4,000 cycles, release and retrain
     - replay rollover during a trigger
   * - ``dpc_crs_switch``
     - switch with two endpoints on port 0; a configuration read of the
       first answered CRS every 50 µs while the second sends ERR_FATAL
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

Results
-------

The table gives the state of each test with seed 1 on the RTL of this
release, run with ``make tb-test`` from random initial state with assertions
on. Both builds give the same result. Seeds 2 to 6 of every test except
``stall`` and the enumeration tests were also run on the full build and pass.

==========================  =========  ================================================================
Test                        State      Notes
==========================  =========  ================================================================
``tb_selftest``             passes
``tb_dll_loopback``         passes     also passes seeds 1 to 40
``ecam_rp``                 passes
``ecam_ep``                 passes
``mmio``                    passes     7,571 R beats and 24,390 TLPs checked, memory compared
``errors``                  passes
``late_cpl``                passes     the timed-out entry is quarantined (tag 0C0h, then 041h with 8-bit
                                       tags), and the poisoned read's entry is reused four times before
                                       its late split is dropped
``link_err``                passes     14 TLPs corrupted towards the endpoints and 13 towards the block,
                                       53 DLLPs dropped, 19 TLPs nullified, goodput 92.0 % (seeds 2 to 6:
                                       92.0 % to 95.2 %)
``link_loss``               passes     every request answered 461 cycles after the loss
``block_reset``             passes
``stall``                   passes     configuration write behind 64 held tags answered SLVERR at the
                                       stall limit
``enum_model``              passes
``enum_link``               passes
``enum``                    passes     bus numbers and BARs equal to cocotbext-pcie's
==========================  =========  ================================================================

The ``stall`` test first failed in its second part. The configuration write
behind 64 held tags was handed to the tag unit, where it waited for a tag
past the stall limit and got OKAY about 30,000 cycles later. The outbound
path now hands a non-posted write to the tag unit only when the unit can
allocate an entry at once, so the write waits in its own queue under the
limit and gets SLVERR there, as the interface specification states under
meeting points. In the first part the other ports paused at most 726 cycles
against the limit of 800, and in the third part 695 cycles.

In ``link_err`` the traffic runs on ports 0 and 1 only, because four loaded
ports would ask for more than the AXI W and R channels carry and the links
would no longer set the pace. The error-free run moves 16.2 bytes of payload
per cycle and port, about two thirds of the link capacity, so the goodput
figure is measured below saturation.

Assertions are switched off for the first two cycles after power-up, because
every register holds its random initial value until the first reset edge.
From then on they are on, also through the reset in mid-traffic of
``block_reset``.

The switch model (``dv/tb/tb_switch.cpp``) and the enumeration tests are
built into the same models and run with the other tests. The expected bus
numbers and BARs in ``dv/tests/cases/enum_expected.txt`` are generated by
``dv/scripts/gen_enum_expected.py`` with cocotbext-pcie's root complex on the
topology of ``dv/tests/cases/enum_topology.txt``, and ``make test``
regenerates them and fails on any difference.

Not covered yet
---------------

* The inbound path: no endpoint sends memory requests or messages, so the
  managers are only checked to stay idle, and the link-error test cannot
  fill the receive regions of review findings R3 and R4.
* Containment (DPC), peer-to-peer, hot-plug, ECRC and messages.
* Throughput targets; ``link_err`` measures goodput only against its own
  error-free run.
* Hot reset and retrain requested by software through the bridge header, and
  the I/O window.
* Seeds other than 1 in the regular run.
