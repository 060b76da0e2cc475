# Tody-RC

Tody-RC is a PCI Express 4.0 root complex IP block in SystemVerilog: four x4
root ports at 16 GT/s behind their MACs, a 512-bit AXI4 subordinate for CPU
MMIO and ECAM, two 512-bit AXI4 managers for device DMA and MSI, and APB
registers. The block runs on one clock (320 MHz in the ASAP7 reference flow)
and ends at each port's MAC.

This release carries the outbound path, the inbound DMA path on both AXI
managers, containment of a failed port with flush and release, and the
message unit (MSI, INTx, power-management messages and the root port's own
interrupt). Peer-to-peer routing with ACS and ECRC generation are specified
but not built, and hot-plug has its slot registers and interrupt only; see
the known issues.

## Block diagram

```
                 AXI4 subordinate (MMIO, ECAM)                    APB
                              |                                    |
                        tdy_axi_out  <-- windows, bridges --   tdy_regs
                              |                                    |
  +---------------------------+------------------------------------+---+
  | tdy_port x4                                                        |
  |  TX  tdy_axi_out -> tdy_tag (NP) -+                                |
  |      tdy_msg (messages) ----------+-> tdy_ord_tx -> tdy_dll -> MAC |
  |      tdy_inb (completions) -------+                                |
  |  RX  MAC -> tdy_dll -> tdy_inb_chk -> tdy_rxq -> tdy_ord_rx        |
  |         -> tdy_cpl -> completion buffer -> tdy_axi_out (R)         |
  |         -> tdy_inb (host writes and reads)                         |
  |         -> tdy_msg (MSI, INTx, PME)                                |
  |  tdy_cfg (Type 1 header)  tdy_err (AER-style)  tdy_dpc (DPC-style) |
  +--------------------------------+-----------------------------------+
                                   | AW, W, AR per port; B, R back
        tdy_axi_mst x2: manager 0 = ports 0, 1   manager 1 = ports 2, 3
```

## Features that work today

- Eight outbound windows to memory, I/O and configuration space, ECAM decode
  with the root ports' own Type 1 headers served locally, CfgRd0/CfgWr0 and
  CfgRd1/CfgWr1 through the ports, master abort and DECERR.
- A 240-entry read tracker with per-ID return order, reads split per tag with
  reserved completion-buffer lines, early B for posted writes and per-ID B
  order across early and late responses. Non-posted writes wait for a tag
  outside the W channel, under the transmit stall limit.
- Per port: 64-entry tag table with 8-bit and 10-bit tags, completion
  timeouts, quarantine of every entry that ended early, CRS retry and CRS
  Software Visibility, and completion checks with reassembly across 64-byte
  RCB splits.
- Per port: data link layer with LCRC, 16 KB replay buffer, ACK/NAK judged
  against the TLPs that have left for the MAC, replay timer and rollover,
  flow-control initialisation and UpdateFC. The replay protocol and the
  transmit pipeline are model-checked with rumur.
- Per port: receive check stage (malformed including MPS and MRRS, poisoned,
  ECRC, UR, error messages, route class) acting only on TLPs the link layer
  accepts, a 16 KB receive buffer that writes only into free lines and
  returns no credit of the old link after a retrain, and receive ordering
  with Relaxed Ordering and ID-Based Ordering.
- Per port: inbound host writes with window translation, WSTRB from the byte
  enables, bursts cut at 4 KB and at MAX_BURST, each burst staged whole in a
  1 KB staging buffer before its AW, one AWID per port, retirement into the
  64-entry posted scoreboard at the last B, and strict write-ordering mode.
- Per port: inbound host reads with 128 outstanding AXI reads into an 8 KB
  read-return buffer, completions cut at MPS in address order, and exactly
  one UR or CA completion for every refused or failed request.
- Two AXI managers (`tdy_axi_mst`), each shared by a port pair with
  work-conserving round robin on AW and AR, W in AW order, and B and R routed
  by ID.
- Per port: containment (`tdy_dpc`) on ERR_FATAL, ERR_NONFATAL, unmasked
  uncorrectable errors at the enabled severity, surprise down, transmit stall
  and software. The fence closes at the first bad TLP, the link is disabled,
  the transmit queues are flushed, inbound TLPs behind the fence are
  discarded, every outstanding request is answered once, and software
  releases the port once the link is down.
- Per port: message unit (`tdy_msg`) with MSI and MSI-X delivery behind the B
  of every earlier posted write, INTx virtual wires, PME status,
  PME_Turn_Off with its acknowledge timeout, PM_Active_State_Nak,
  Set_Slot_Power_Limit, and the root port's own MSI (or INTA) for hot-plug,
  PME, error and containment events.
- Transmit queues with P/NP/CPL ordering, credit gating and a transmit
  progress timer that flushes a port whose head waits too long for any reason.
- AER-style error status, masks, severity, header log, root error reporting
  and `o_ras_irq`. APB register bank with a C header, `include/tdy_rc_regs.h`.
- Full build and reduced build (`P2P_EN`, `ECRC_EN`, `HOTPLUG_EN` at 0).

## Build and test

The tools are those of the machine image: Verilator 5.052, slang, Yosys with
read_slang, SymbiYosys, rumur (from Debian) and Python 3.11 with a virtual
environment for cocotbext-pcie.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | every unit testbench and every top-level test on both builds, fixed seeds, assertions on |
| `make formal` | bounded SymbiYosys proof of tag exclusivity (depth 20) |
| `make mutants` | the mutant table in `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy) against its unit tests |
| `make model` | the rumur models of the replay protocol (outside CI) |
| `make synth` | Yosys synthesis of the full build at full buffer sizes with the ASAP7 cells and RAM macros, then OpenSTA at the slow corner, writing `build/synth/report.txt` (outside CI; see the known issues for its run time) |
| `bash .ci/run` | the CI run: installs what it needs, then `make -j$(nproc) ci` |

The test command is `make ci`, which runs `lint`, `elab`, `test`, `formal`
and `mutants`. It is meant to run under `make -j` with the machine's core
count, as `.ci/run` does:

- Every Verilator model is built once: each unit testbench model, and one
  top-level model per build. The top-level tests and their trace checks are
  make targets of their own, so they run side by side, and the summary lists
  them in order.
- The mutant runs start when the unit tests have passed and run in parallel
  (`--jobs`, the core count by default). A mutant rebuilds only the model of
  its unit test that contains the mutated file, with one variant and one seed.
- When ccache is installed (`.ci/run` installs it), Verilator compiles through
  it, with the cache in the build folder. A mutant then recompiles only the
  C++ files that its one-line change touches, because the unit scripts name
  the sources from the top of the tree.
- One run of `bash .ci/run` on this release is described in the known
  issues (CI time).
- `JOBS` sets the number of jobs make runs at once when `-j` is not given
  (the core count by default). The Verilator builds take their compile jobs
  from make's job server, so `make JOBS=3 test` never runs more than three
  compiles at once.

### Mutants

The mutant table only grows. When a unit's own tests first pass, its share of
rows is drawn into the table and committed before any run:

```
python3 scripts/mutants.py draw --unit inb --test inb --count 4 rtl/tdy_inb.sv rtl/tdy_inb_wr.sv
```

The draw first renumbers the rows whose line has moved. It then takes
`--count` lines of the named files, half of them control lines (conditions,
valid, ready, state), by `shuf` from a fixed seed (`--seed`, 7 by default)
among the lines that an operator of the fixed list can change and that no row
holds yet, gives each line an operator from the list and appends the rows.
`--test` names the unit testbench under `dv/unit` that must catch them. A row
leaves the table only when its line is gone or it does not build, which
`make mutants` reports as `line-gone` or `no-build`.

## Measured results

Figures from the runs named in the last column, seed 1, on this release.
Targets are the customer's acceptance figures. Link TLP capacity is
16 GT/s x 4 x 128/130 / 8 = 7.877 GB/s, 24.6 bytes per 320 MHz cycle.

| Figure | Target | Measured | Run |
|---|---|---|---|
| Containment after ERR_FATAL and after link loss: inbound TLPs sent after the trigger that reach AXI | none | 0 of 205 and 0 of 210 | `make tb-test` (`dpc_fatal`, `dpc_linkdown`) |
| Containment: 64 outstanding outbound reads of the failing port answered | exactly one AXI error response each within 4,000 cycles | 64 of 64, the last 143 and 135 cycles after the trigger | `make tb-test` (`dpc_fatal`, `dpc_linkdown`) |
| Containment: throughput of the other three ports against a run without the failure, worst port | at least 95 % | 99.6 % and 99.8 % over a workload of about 4,500 cycles; 94.1 % and 94.1 % over about 2,200 cycles (missed) | `make tb-test` (`dpc_fatal`, `dpc_linkdown`, `dpc_fatal_short`, `dpc_linkdown_short`) |
| Containment: configuration reads of the endpoint after release and retrain | succeed | 4 of 4 in both tests | `make tb-test` (`dpc_fatal`, `dpc_linkdown`) |
| Inbound 256-byte MemWr on all four ports, 200-cycle AXI write latency | at least 90 % of link TLP capacity per port | 99.9 to 100.2 % (counted in whole bursts over a 4,000-cycle window) | `make tb-test` (`dma_wr_tput`) |
| Inbound 512-byte MemRd (MRRS 512) on all four ports, MPS 256, 300-cycle AXI read latency | at least 85 % of link TLP capacity per port | 97.9 to 98.2 % | `make tb-test` (`dma_rd_tput`) |
| Goodput with 1 TLP in 500 corrupted each way and DLLPs dropped, inbound writes and reads on all four ports | at least 85 % of the error-free rate | 94.3 % | `make tb-test` (`dma_link_err`) |
| Goodput with the same errors, outbound traffic on ports 0 and 1 | at least 85 % of the error-free rate | 92.0 % | `make tb-test` (`link_err`) |
| Every TLP delivered once and in order under link errors, and under replays into full receive regions | exactly once, in order, no error logged | holds | `make tb-test` (`link_err`, `dma_link_err`, `dma_rx_full`), `make unit-dll` |
| Outstanding requests answered after a link loss mid-traffic | exactly one response each | 461 cycles after the loss, 384 as UR | `make tb-test` (`link_loss`) |
| Enumeration of a switch with three endpoints | same bus numbers and BARs as cocotbext-pcie | identical | `make tb-test` (`enum`) |
| Inbound write path, two ports on one manager, 256-byte MemWr offered at 95 % of link capacity, 200-cycle write latency | at least 90 % | 95.1 % on both ports (all offered) | `make unit-inb` |
| Data link layer transmit, back-to-back 256-byte MemWr | no bubbles beyond DLLPs | 99 % of MAC-ready cycles | `make unit-dll_self` |
| Transmit queues, back-to-back 256-byte MemWr | one beat per cycle | 216 beats in 216 cycles | `make unit-ord_tx` |
| Replay protocol model check (window 3, sequence modulus 8) | no error, progress | holds, 2.8 M states | `make model` |
| Tag exclusivity, 4 entries | no tag outstanding twice, one answer per request | holds to depth 20 (bounded) | `make formal` |
| One-line RTL faults (deliberate test bugs) caught by their unit tests | every row killed or proved equivalent, at most 2 waived | 42 rows, 42 killed, none waived | `make mutants` |
| Timing at 320 MHz, ASAP7 slow corner, after synthesis of the full block | no negative setup slack | not measured, the runs did not finish (see the known issues) | `make synth` |
| Whole CI run from a fresh clone (`lint`, `elab`, `test`, `formal`, `mutants`) | 15 minutes on 8 cores | 19.4 minutes (1,164 s) on 8 cores, with one synthesis run beside it (missed) | `bash .ci/run` |

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness
found by a test, a model or by reading the design.

Not built:
- Peer-to-peer routing and ACS: `tdy_p2p` is built and passes its unit test (`make unit-p2p`), but `tdy_rc` does not connect it yet, so peer-routed TLPs are consumed and dropped, and ACS_CTL and ACS_EGRESS have no routing to act on. The holds for peer writes (review case S1) exist in `tdy_ord_rx` without traffic, and queued peer reads of a contained port get no completion (review case R8).
- ECRC generation on transmit (checking on receive is built).
- Hot-plug beyond the slot registers and the root port's interrupt for slot events: surprise removal and re-insertion under traffic are not tested at the top level.
- `make pnr` and `make coverage` targets. The layout build with 4 KB buffers is not defined.
- Formal proofs of the ordering rules and of the containment fence. The fence invariant is written as concurrent SVA (run in every simulation) and in one-expression form, but no SymbiYosys run uses it yet.
Missed or unmeasured targets:
- Containment throughput of the other ports: 94.1 % against 95 % when measured over the 2,200-cycle workload (`dpc_fatal_short`, `dpc_linkdown_short`); over the 4,500-cycle workload of `dpc_fatal` and `dpc_linkdown` it is 99.6 and 99.8 %. Across seeds 1 to 5 the short workload gave 92 to 101 %. One likely cost, found by reading the design: the R engine of the AXI subordinate spends a description cycle on every tracker entry, so the 64 one-beat SLVERR answers of the contained port take about 128 R cycles from the other ports' reads.
- 320 MHz at the ASAP7 slow corner: not measured. Two `make synth` runs of the full block did not finish on a shared 8-core machine (generic synthesis alone took about 65 minutes, Yosys used about 4 GB, and the cell mapping of the flattened design was still running after 2 hours). Synthesized alone with the same scripts, `tdy_cpl` (+1677 ps), `tdy_ord_tx` (+1313 ps), `tdy_dll_rx` (+970 ps) and the read-return pick of `tdy_axi_out` (+304 ps) meet the clock; these unit runs are not a make target.
- The tag proof is bounded (depth 20); the unbounded proof did not finish.
- The CI run takes 19.4 minutes on 8 cores against 15. Most of it is the Verilator builds of the two top-level models and of the unit testbenches; the 96 top-level runs and the 42 mutants run in parallel behind them. A machine with 2 cores will need roughly four times as long, inside the 120-minute limit.
- The containment figures come from seed 1 (seeds 2 to 5 of `dpc_fatal` and `dpc_linkdown` also pass on the full build). The 64 reads of the acceptance tests are one line each, so the R-channel part of the 4,000-cycle bound is exercised with 64 beats, not with the 512 beats of 512-byte reads.
- Link-error goodput of outbound traffic (`link_err`) is measured with two ports loaded, because four loaded ports exceed the AXI subordinate; the inbound test (`dma_link_err`) loads all four ports.

Known failing tests (`TB_KNOWN_FAIL` in `dv/tb.mk`, run by `make tb-test` on both builds, not failing the run):
- `dpc_fatal_short`, `dpc_linkdown_short`: the other ports keep 94.1 % of their baseline throughput against 95 % (see above).
- `p2p_source_dpc` (full build, seed 1): after port 0 is released from software containment, the assertion `a_first_line_framing` of port 0's completion queue (`tdy_ord_tx_queue`) fails at cycle 7017, about 250 cycles after the release. Seeds 2 to 5 pass. It passes on the reduced build.
- `p2p_linkdown` (full build): when a target's link is lost while a source streams peer writes to it and has peer reads queued for it, some of that source's peer reads are never answered, and the source's later peer and host reads never complete (its posted writes still go). It passes on the reduced build.
Weaknesses:
- Outbound reads are split at the smaller of MRRS and 512 bytes, and the read tracker has 240 read entries (16 indexes are non-posted write slots) instead of 256.
- With containment off, reads to a port whose transmit side is stalled, or whose device stops answering, keep taking tracker entries until the stall limit or the completion timeout. When the 240 read entries are all taken, AR stops for every port. With containment on at the stall's severity (the default), the first stall contains the port and its reads drain at once.
- With containment off, a port whose partner stops returning credits stalls again after each stall flush, so writes to the other ports can pause for up to the stall limit once per stall.
- A transmit stall without containment answers the flushed requests as UR (mapped by the UR response mode), not SLVERR.
- Advertised posted credits (22 headers, 336 data) are sized for 256-byte writes at 90 % of the link with 40 cycles of link latency each way and leave no margin at the worst UpdateFC phase; a longer link latency is not measured.
- The receive completion region counts completions of the port's own outbound requests only (at most 4 outstanding configuration or I/O writes per port); completions of peer reads forwarded to the port are outside its bound.
- A peer read that `tdy_dll` has already taken from `tdy_ord_tx` and then loses with the link is not reported on `o_peer_np_drop`, so its requester waits for its own completion timeout.
- A peer write without RO waits at the P head of `tdy_ord_rx` until every earlier posted TLP of the port has retired, earlier peer writes included, so back-to-back peer writes leave a gap of about two cycles; peer write throughput is not measured.
- `tdy_ord_tx` sizes a queued TLP from its Length only, so a forwarded peer TLP with TD set loses its digest DW or breaks the line count of its queue.
- The receive ordering stamps are 16 bits, so a NP or completion head that waits while more than 32,767 posted TLPs pass it is judged against a wrapped retirement pointer and waits until the pointer comes round again.
- `tdy_port` is about 830 lines, past the 600-line split, mostly instances and the transmit merges.
- The inbound read path marks requests with a two-bit link epoch, so a read whose AXI data is still outstanding across four link losses or containments would be answered on the new link.
- With MAX_BURST 0 or 1 (64 or 128-byte bursts) each staging slot holds a short burst, so posted-write throughput falls below the target; the target assumes MAX_BURST 2 or 3.
- When the write and read paths of one port log errors in two cycles running, the header of one event can be lost (its status bits are kept).
- The translation of an inbound window is added to address bits 63:12 only, which relies on the register clamp of SIZE_LOG2 to at least 12.
- A port has one interrupt write outstanding at a time, so MSIs of one port are delivered at about one per AXI write latency; no MSI rate is specified or measured.
- The root port's own INTA (MSI off) shares pin A of `o_intx` with the INTA wire of the link, so pin A can be high while the link is down.
- `tdy_p2p` holds a peer read or completion until every earlier peer posted write of its source has left, whatever the write's target, and a waiting read holds the later reads of its source to every target. A posted write queue that drains slowly therefore slows the source's peer reads to the other ports too.
- `tdy_p2p` holds sixteen reported peer reads per target, sized for `tdy_ord_tx` reporting at most eleven per flush (eight queued, three granted) plus two reads handed before the first report arrives. A larger report count would overflow it (`a_held_no_overflow`); the unit test reports at most eleven.
- The payload of Set_Slot_Power_Limit puts the Slot Power Limit Value in the last byte on the wire; this byte order is not checked against cocotbext-pcie.
- The testbench endpoint uses 8-bit tags for its own requests and never sends a completion with Relaxed Ordering ahead of a waiting posted TLP, so those cases of the inbound path are not exercised at the top level. The rule that a completion to the CPU waits for the B of earlier inbound writes is checked through host memory contents in the producer and consumer tests only.
- At most 255 TLPs are unacknowledged with the 16 KB replay buffer.
- The write mask of the ASAP7 register-file macros is assumed active high; the Liberty files do not say.
- The Vendor ID and Device ID of the root port headers (1D7Ch, 0400h) are placeholders. The link-layer timer defaults come from the usual latency formula, not from the base specification's tables.
- The stock flow's synthesis script calls `renames -wire`, which the installed Yosys does not have (it has `rename -wire`), so `make pnr` will need its own synthesis step; `make synth` uses `syn/synth.tcl`.
- Paths still likely long, not yet timed: the 64-to-1 tag table lookup in `tdy_cpl`, the transmit-ready decision in `tdy_dll_tx`, and the description cycle per entry in the read return of `tdy_axi_out`. The CRC engines and the round robins of `tdy_axi_out` were bit-serial chains and are now trees of logarithmic depth.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, MAC beat format, AXI responses and ordering, meeting points, resets, registers |
| `doc/overview.rst` | units, build options, link-down and containment sequences |
| `doc/outbound.rst`, `doc/completions.rst` | outbound path, tags and completions |
| `doc/link_layer.rst`, `doc/replay_model.rst` | data link layer and its model check |
| `doc/inbound.rst`, `doc/transmit.rst` | receive path and transmit queues |
| `doc/inbound_dma.rst` | inbound DMA writes and reads, AXI managers |
| `doc/containment.rst` | containment unit |
| `doc/messages.rst` | message unit |
| `doc/errors.rst`, `doc/config_space.rst`, `doc/registers.rst` | errors, root port header, register map |
| `doc/memories.rst` | RAM wrappers and their ASAP7 macros |
| `doc/peer.rst` | peer-to-peer unit |
| `doc/testbench.rst` | test plan and test states |
| `doc/design_review.rst` | design review findings and the tests that cover them |
