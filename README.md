# Tody-RC

Tody-RC is a PCI Express 4.0 root complex IP block in SystemVerilog: four x4
root ports at 16 GT/s behind their MACs, a 512-bit AXI4 subordinate for CPU
MMIO and ECAM, two 512-bit AXI4 managers for device DMA and MSI, and APB
registers. The block runs on one clock (320 MHz in the ASAP7 reference flow)
and ends at each port's MAC. A failed port is fenced and flushed by hardware
containment while the other three keep running.

## Release

Release 1.0 is the RTL of commit f2b1287 with the tests and documents of
its release commit. Every feature of the specification is built and runs at
the top level on both builds.

Since then this tree has gained the first part of the x8 bifurcation of port
pairs: ports 0 and 2 have a 512-bit link datapath behind their x4 MACs, and
the large parents of the layout list keep their logic in children of their
own. The x8 mode of a pair (strap, lane mux, absent odd port, x8 tests) is
not built yet. The measured results below give each figure with the make
target and the RTL that measured it, and the known issues list every missed
or unmeasured target.

## Block diagram

```
                 AXI4 subordinate (MMIO, ECAM)                    APB
                              |                                    |
                        tdy_axi_out  <-- windows, bridges --   tdy_regs
                              |                                    |
  +---------------------------+------------------------------------+---+
  | tdy_port x4                                                        |
  |  TX  tdy_axi_out -> tdy_tag (NP) -+                                |
  |      tdy_msg (messages) ----------+-> tdy_ord_tx -> tdy_ecrc_gen   |
  |      tdy_inb (completions) -------+      -> tdy_dll -> MAC         |
  |      tdy_p2p (peer P, NP, CPL) ---+                                |
  |  RX  MAC -> tdy_dll -> tdy_inb_chk -> tdy_rxq -> tdy_ord_rx        |
  |         -> tdy_cpl -> completion buffer -> tdy_axi_out (R)         |
  |         -> tdy_inb (host writes and reads)                         |
  |         -> tdy_msg (MSI, INTx, PME)                                |
  |         -> tdy_p2p (peer requests, completions routed by ID)       |
  |  tdy_cfg (Type 1 header)  tdy_err (AER-style)  tdy_dpc (DPC-style) |
  +--------------------------------+-----------------------------------+
                                   | AW, W, AR per port; B, R back
        tdy_axi_mst x2: manager 0 = ports 0, 1   manager 1 = ports 2, 3
        tdy_p2p x1: between the four ports (full build)
```

## Features

- Eight outbound windows to memory, I/O and configuration space, ECAM decode
  with the root ports' own Type 1 headers served locally, CfgRd0/CfgWr0 and
  CfgRd1/CfgWr1 through the ports, master abort and DECERR.
- A 240-entry read tracker with per-ID return order and per-port shares (at
  most 96 entries per port, 32 kept for each). A burst past its port's 96 is
  refused with SLVERR and waits outside the tracker, in a queue of 256
  records behind the earlier reads of its ID. Reads are split per tag with
  reserved completion-buffer lines, posted writes get an early B, and B
  keeps AXI order per ID across early and late responses. Non-posted writes wait for a tag
  outside the W channel, under the transmit stall limit.
- Per port: 64-entry tag table with 8-bit and 10-bit tags, completion
  timeouts, quarantine of every entry that ended early, CRS retry and CRS
  Software Visibility, and completion checks with reassembly across 64-byte
  RCB splits.
- Per port: data link layer with LCRC, a replay buffer of 32 KB (even ports)
  or 16 KB (odd ports), ACK/NAK judged
  against the TLPs that have left for the MAC, replay timer and rollover,
  flow-control initialisation and UpdateFC. The replay protocol and the
  transmit pipeline are model-checked with rumur.
- Per port: receive check stage (malformed including MPS and MRRS, poisoned,
  ECRC, UR, error messages, route class) acting only on TLPs the link layer
  accepts, a receive buffer of 32 KB (even ports) or 16 KB (odd ports) that
  writes only into free lines and
  returns no credit of the old link after a retrain, with room in its
  completion region reserved by the port's own reads and by the peer reads it
  carries, and receive ordering
  with Relaxed Ordering and ID-Based Ordering.
- Per port: inbound host writes with window translation, WSTRB from the byte
  enables, bursts cut at 4 KB and at MAX_BURST, each burst staged whole in a
  1 KB staging buffer before its AW, one AWID per port, retirement into the
  64-entry posted scoreboard at the last B, and strict write-ordering mode.
- Per port: inbound host reads with 128 outstanding AXI reads of any burst
  size up to 512 bytes into a 64 KB read-return buffer, completions cut at
  MPS in address order, and exactly one UR or CA completion for every
  refused or failed request.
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
- Peer-to-peer routing (`tdy_p2p`, full build): peer posted writes and reads
  by the other ports' memory, prefetchable and I/O windows, completions back
  to the requester's port by bus range, round-robin merges into the target
  queues at TLP boundaries, and the ordering a switch keeps between one source
  and one target. A peer write without RO waits for the B of every earlier
  host write of its port. Reads that cannot reach a port that is down,
  contained or flushed get exactly one UR or CA completion, also when the
  target's link is lost after its link layer took them and before the link
  partner acknowledged them. A peer read goes to its target only while the
  target's completion region has room for all of its completions.
- ACS per port (ACS_CTL, ACS_EGRESS): source validation, translation
  blocking, request redirect to the inbound windows and egress control, with
  UNC_ACS logged, refused posted writes dropped and refused reads answered
  with one UR completion.
- Per port: ECRC generation (`tdy_ecrc_gen`, full build) between the transmit
  queues and the link layer. With GEN_EN of ECRC_CTL set, every TLP the port
  originates leaves with TD set and its digest, at one beat per cycle.
- Per port: hot-plug slot events (full build). Presence Detect Changed and
  Data Link Layer State Changed raise the root port's MSI or INTA, a link
  lost while the slot reads empty is a removal rather than a surprise down,
  and Set_Slot_Power_Limit follows every link up.
- A 512-bit link datapath on ports 0 and 2, one RTL with the 256-bit one of
  ports 1 and 3 (parameter `BEAT_W`): the link layer, the receive check stage
  and both sides of the receive buffer (one 512-bit line written and one read
  in a cycle) and the transmit serialiser and ECRC stage take a 512-bit beat
  in every cycle, with the end of a packet at any DW. In x4 mode a receive
  packer joins two MAC beats into one and a transmit unpacker splits them
  again, one cycle each. The even ports advertise receive credits for a x8
  link (42 posted headers, 672 posted data, 24 and 24 non-posted).
- AER-style error status, masks, severity, header log, root error reporting
  and `o_ras_irq`. APB register bank with a C header, `include/tdy_rc_regs.h`.
- Full build and reduced build (`P2P_EN`, `ECRC_EN`, `HOTPLUG_EN` at 0).


## Build and test

The tools are those of the machine image: Verilator 5.052, slang, Yosys with
read_slang, SymbiYosys, eqy, Icarus Verilog, OpenROAD flow scripts with the
ASAP7 platform, rumur (from Debian) and Python 3.11 with a virtual
environment for cocotbext-pcie. `bash .ci/run` installs what it needs and
runs the test command, `make ci`.

| Command | What it does |
|---|---|
| `make ci` | `lint`, `elab`, `test`, `formal`, `mutants` and `coverage` side by side under `make -j` (the CI run) |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds; fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | every unit testbench and every top-level test on both builds, fixed seeds, assertions and coverage counters on, and the Python re-check of every packet trace |
| `make formal` | SymbiYosys proofs of tag exclusivity, the containment fence, the ordering rules, the interrupt write handshake and the refusal queue's input timing (bounded) |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy) against their tests |
| `make coverage` | merges the counters of the test runs and checks lines, branches and cover points per unit against `dv/cover/exclusions.txt` |
| `make regress SEEDS=N` | every top-level test on seeds 1 to N (or `SEED_FIRST` to N) on both builds, with a command that repeats each failing run (outside CI) |
| `make mutants-top` | the first mutant row of every unit against the top-level suite (outside CI) |
| `make model` | the rumur models of the replay protocol (outside CI) |
| `make flops` | flop bits of the full build per module and instance (outside CI) |
| `make synth` | synthesis of the full build unit by unit with the ASAP7 cells and RAM macros, timed with OpenSTA at the slow corner (outside CI) |
| `make pnr-all`, `make pnr-report` | every unit of the two-port layout build through the stock OpenROAD flow in the background, resuming where it stopped, and the table of results (outside CI) |
| `make pnr-bound` | every unit output of the two-port layout build that no flip-flop drives, what drives it and the units it feeds, in `build/pnr_bound/report.txt` and `doc/pnr_bound.rst` (outside CI) |
| `make gate-netlist`, `make gate-cells` | the layout build's netlist from the same per-unit synthesis, and a check of the cell functions used for simulation against the ASAP7 cell models (outside CI) |
| `make gate-x`, `make gate-test` | reset X check of a synthesized unit instance, or of the whole netlist, in Icarus, and the top-level smoke test with listed units (or all) at gate level (outside CI) |

`doc/verification.rst` describes the CI run, the mutants and the proofs,
`doc/testbench.rst` the test plan, the cover points and the coverage rules,
and `doc/implementation.rst` the synthesis, gate-level and layout flows.

## Measured results

Targets are the customer's acceptance figures. Link TLP capacity is
16 GT/s x 4 x 128/130 / 8 = 7.877 GB/s, 24.6 bytes per 320 MHz cycle. Each
figure names the run that measured it. Top-level figures are seed 1 of
`make tb-test` on the RTL of release 1.0 unless the row names more seeds or
this tree.

| Figure | Target | Measured | Run |
|---|---|---|---|
| Containment after ERR_FATAL and after link loss: inbound TLPs sent after the trigger that reach AXI | none | none, with 64 one-line reads and with 64 reads of 512 bytes outstanding | `make tb-test` (`dpc_fatal`, `dpc_linkdown`, `dpc_fatal_long`, `dpc_linkdown_long`) |
| Containment: outstanding outbound reads of the failing port answered | exactly one AXI error response each within 4,000 cycles | 64 of 64 with one-line reads; 64 of 64 SLVERR with 512-byte reads and R backpressure on 30 % of cycles, the last 717 to 779 cycles after the trigger | as above, seeds 1 and 5 to 8, both builds |
| Containment: throughput of the other three ports against the same workload without the failure, started from the same state | at least 95 % | 99.1 to 101.5 % (4,500 cycles), 95.3 to 101.6 % (2,200 cycles), 98.0 to 103.7 % (512-byte reads); the baseline against itself gives 100.000 % | `make tb-test` (`dpc_*`, `dpc_short_self`, `dpc_long_self`), seeds 1 and 5 to 8 (`make regress SEEDS=8`), both builds |
| Containment: configuration reads of the endpoint after release and retrain | succeed | 4 of 4 in every containment test | `make tb-test` (`dpc_*`) |
| Inbound 256-byte MemWr on all four ports, 200-cycle AXI write latency | at least 90 % of link TLP capacity per port | 99.9 to 100.2 % | `make tb-test` (`dma_wr_tput`) |
| Inbound 512-byte MemRd (MRRS 512) on all four ports, MPS 256, 300-cycle AXI read latency | at least 85 % of link TLP capacity per port | 97.9 % (reduced build 97.9 to 98.2 %) | `make tb-test` (`dma_rd_tput`) |
| Goodput with 1 TLP in 500 corrupted each way and DLLPs dropped, inbound writes and reads on all four ports | at least 85 % of the error-free rate | 96.3 % (reduced build 96.3 %) | `make tb-test` (`dma_link_err`) |
| Goodput with the same errors, outbound traffic on ports 0 and 1 | at least 85 % of the error-free rate | 96.4 % (reduced build 95.7 %) | `make tb-test` (`link_err`) |
| Every TLP delivered once and in order under link errors and under replays into full receive regions | exactly once, in order, no error logged | holds | `make tb-test` (`link_err`, `dma_link_err`, `dma_rx_full`), `make unit-dll` |
| Enumeration of a switch with three endpoints | same bus numbers and BARs as cocotbext-pcie | identical | `make tb-test` (`enum`) |
| Inbound reads outstanding on one port, one AXI burst per MemRd (64 and 512 bytes), 6,000-cycle read latency | 128 | 128 and 128, data and order as the reference model | `make tb-test` (`dma_rd_depth`), seeds 1 and 5 to 8, both builds |
| Outbound reads of the other ports while port 1 stops answering and 352 reads to it are refused or held, containment off | at least 95 % of their baseline | 98.1 to 100.6 % | `make tb-test` (`rd_tracker_share`), seeds 1 and 5 to 8, both builds |
| Peer reads of 512 bytes into a target whose completion region is nearly full, requester transmit held | no overflow, every read answered once | 8 of 8 answered once with data, nothing logged | `make tb-test` (`p2p_cpl_region`), seeds 1 and 5 to 8 |
| Target link lost 0 to 309 cycles after the device's completion of a peer read, before its Ack | exactly one completion per read | 18 of 18 (12 to 13 by the device, 5 to 6 by the block) | `make tb-test` (`p2p_cpl_ack_loss`), seeds 1 and 5 to 8 |
| Peer posted writes, 256 bytes, between ports | none given | 99.3 to 99.9 % of link TLP capacity at each target | `make tb-test` (`p2p_tput`) |
| The same acceptance figures on the RTL of the 512-bit datapath (ports 0 and 2 in x4 mode), seed 1 of the CI run, both builds | as above | all 100 top-level tests of that run pass on both builds (with the repairs of the configuration write order, UpdateFC, stall-flush tags, held own reads and cut peer TLPs, a run of `bash .ci/run` on commit 1559597 passed all 113 tests on both builds; on this tree, with the read wait sets and the peer answers repaired as well, runs on commits 982a449 and 0e2a6b5 passed all 117 tests on both builds, 234 runs, and the run on 0e2a6b5 also ran `p2p_cpl_loss_stall` and `p2p_cpl_loss_no_credit`, which pass on the reduced build and are known failures of the full build; the figures below were not re-read on this tree); 256-byte MemWr 99.9 to 100.2 % of link TLP capacity on every port; 512-byte MemRd 97.9 to 99.3 %; goodput under link errors 91.0 % (inbound, reduced build 94.5 %) and 92.5 % (outbound, reduced build 93.7 %); containment: the other ports at 97.8 to 101.1 % of their baseline, 64 of 64 outstanding 512-byte reads answered with an error, the last 775 cycles after the trigger (`dpc_fatal_long`), 4 of 4 configuration reads after release and retrain; enumeration identical | `bash .ci/run` (`make tb-test`) |
| 512-bit link datapath of the even ports, unit testbenches at `BEAT_W` 512 with the consumer always ready | one 512-bit beat or line per cycle, no periodic bubble | transmit queues and serialiser: 120 beats in 120 cycles for 24 MemWr of 256 bytes, 108 in 108 for 12 CplD of 512 bytes, 647 in 647 for 400 mixed TLPs; ECRC stage 582 in 582 with digests; link layer transmit: no idle cycle on the wire, one input cycle lost only after a TLP whose token and LCRC need one more beat; receive buffer: a line written in every cycle and the heads read within 10 cycles of an ideal one-line-per-cycle reader over 3,000 mixed TLPs; receive ordering dispatch: 1.00 cycles per line at the P, NP and CPL heads; completion builder: at its bound of one cycle per buffer line read; inbound write path: 1.00 for aligned writes, 1.2 to 1.8 for unaligned ones (known issue) | `make unit-ord_tx`, `make unit-ecrc`, `make unit-dll`, `make unit-rxq`, `make unit-rx`, `make unit-inb_rd`, `make unit-inb` |
| LCRC and ECRC engines against a bit-serial CRC-32 | equal at every length and end position | equal for 1 to 1,032 DWs at every end position, at 8 and 16 DWs a beat, back to back and with idle cycles; ECRC digests of `tdy_ecrc_gen` at 256 and 512 bits equal | `make unit-crc` |
| Receive packer and transmit unpacker against their models | equal, one cycle of latency, no gap inside a packet | equal on 5,200 to 6,200 packets per seed, ends at every DW of both halves, ready toggled | `make unit-mac_pack`, `make unit-mac` |
| Replay protocol model check (window 3, sequence modulus 8) | no error, progress | holds, 2.8 M states | `make model` |
| Tag exclusivity (4 entries), containment fence (8 buffer lines, check stage and receive buffer both at 256 bits and both at 512 bits), 7 ordering properties | proved | proved, k-induction and `abc pdr`; the fence at 256 bits in 20 s and at 512 bits in 18 s on one core each | `make formal` (`fence/prove`, `fence/prove_wide`, `fence/cover`, `fence/cover_wide` for the fence) |
| Refusal queue input timing rules met by the read splitter and R engine (1 port, 2 IDs, 48 read entries) | none given | holds to depth 36 (bounded), 7 of 7 covers reached by step 23 | `make formal` (`refq/bmc`, `refq/cover`) |
| Interrupt write handshake of a port (`tdy_msg` and `tdy_inb_wr`, assume-guarantee) | none given | proved, `abc pdr` and k-induction, 2.6 s and 52 s on one core | `make build/formal/msi/msg.result`, `make build/formal/msi/wr.result` (tasks of `make formal`) |
| Lines and branches per unit, unit tests and top-level tests merged (`doc/testbench.rst`) | 90 % of lines and of branches in every unit, exclusions with reasons | on the RTL of release 1.0: every unit at 95.7 % or more of both; 99.3 % of 5,726 lines and 98.7 % of 2,437 branches in all; 3 exclusions; 397 of 413 cover points hit, the other 16 (four points on each port) unreachable with their reason, none missed; on this tree (a run of `bash .ci/run` on commit 3d974b0): 99.6 % of 6,097 lines and 99.1 % of 2,575 branches, every unit at 96.5 % or more of both, 397 of 413 cover points hit, the other 16 unreachable with their reason, none missed | `make coverage` (the CI step) |
| One-line RTL faults (deliberate test bugs) | every row killed or proved equivalent, at most 2 waived | on the RTL of release 1.0: 122 rows, half on control lines (12 more retired: 9 not building, 3 whose line is gone): 110 killed, 11 proved equivalent (9 with eqy, 2 with sby proofs under stated assumptions), 1 waived (row 80); on this tree 173 rows (rows drawn for the new and split units included, row 171 retired as its line was reindented, row 122 retired as the peer answer repair removed its line): a run of `bash .ci/run` on commit 982a449 gave 158 killed, 14 equivalent and 1 survived under its waiver (row 80) | `make mutants` (the CI step) |
| Mutant rows of each unit against the top-level suite | none given | on the release RTL and tests, 19 of 19 rows run in 27 minutes: 16 killed (by `ecam_ep`, `ecam_rp`, `mmio`, `errors`, `late_cpl`, `dma_split`, `dpc_fence`, `ecrc_rx`, `p2p_wr` and `dma_ur_ca`); rows 89 and 97, proved equivalent with eqy, survived; row 41 survived, because it cannot show at the ports (`formal/msi`) | `make mutants-top` |
| Seeded regression, every top-level test on both builds | every run passes | seeds 1 to 8 on this release's RTL and tests (100 tests a build): 1,600 runs, all passed; seeds 9 to 16 on the RTL before the line allocator change, with the tests before `imm_behind_held` and the FIRST_ERR and header log comparisons: 1,584 runs, all passed; seeds 17 to 20 only on older RTL and tests | `make regress SEEDS=8`; `make regress SEED_FIRST=9 SEEDS=20` (stopped in seed 17) |
| Timing at 320 MHz, ASAP7 slow corner, full build after synthesis (no wires) | no negative setup slack | on the RTL of release 1.0: met: worst +875 ps (`u_axi_out.u_rd.u_refq`, share check to the record FIFO), 0 of 418,262 endpoints failing; 2,466,731 cells, 374,971 flops, 477,193 um2, 558 RAM macros (16 `fakeram7_256x256`, 282 `fakeregfile_128x64`, 244 `fakeregfile_32x46`, 16 `fakeregfile_64x64`); 4 minutes from split to report, 108 of 114 units from the cache of a run 30 minutes earlier on the RTL before the line allocator change (20 minutes, met at the same +875 ps) | `make synth SYNTH_JOBS=2` |
| Reset X check in Icarus of the layout build's netlist (1,290,356 cells, 205,644 flops, 172 RAM macros), started from X | every control output known after reset | on the RTL of release 1.0: holds in one run of the whole netlist: the 17 control outputs of the top known for 512 cycles after reset (6.2 minutes, 11.8 GB) | `make gate-x` |
| Top-level smoke test (ECAM read, outbound reads, inbound DMA writes) on the layout build's whole netlist at gate level | passes | on the RTL of release 1.0: passes at cycle 2324 with 175 read beats, 20 write responses, 84 TLPs and 37 DMA bursts checked, the same cycle and counts as the RTL model of the layout build (model built in 30 minutes, 13.3 GB) | `make gate-test` (`GATE_UNITS=all`), `make gate-test GATE_UNITS=` |
| Cell functions used by the gate-level smoke test against the ASAP7 cell models | equal | on the RTL of release 1.0: 72 of 72 cell types of the layout netlist equal | `make gate-cells` |
| Layout, two-port build, unit by unit | every net routed, no DRC, no negative setup or hold slack at WC and BC | 30 units met, each on the release RTL, with all nets routed, no DRC and positive setup and hold slack at WC and BC (setup / hold at WC in ps): `tdy_dpc` (234 cells, +1,911.0 / +73.8), `tdy_err` (6,756 cells, +806.2 / +76.0), `tdy_axi_out_lcfg` (847 cells, +1,019.3 / +76.9), `tdy_axi_out_bord` (14,435 cells, +758.8 / +94.7), `tdy_cfg` (2,692 cells, +792.6 / +78.8), `tdy_dll_peer` (7,555 cells, +1,035.6 / +81.0), `tdy_dll_rx` (11,454 cells, +842.3 / +49.2), `tdy_rxq_room` (6,501 cells, +347.8 / +79.3), `tdy_crc16` (243 cells, +962.8 / +211.8), `tdy_ecrc_gen` (20,087 cells, +1,291.2 / +103.1), `tdy_tx_merge` (`u_txn_merge`, 4,334 cells, +616.8 / +106.6), `tdy_tx_merge` (`u_txc_merge`, 4,334 cells, +616.8 / +106.6), `tdy_dll_tx` (26,427 cells, +668.0 / +45.5), `tdy_axi_out_dec` (`u_aw_dec`, 9,165 cells, +1,062.9 / +89.6), `tdy_axi_out_dec` (`u_ar_dec`, 9,784 cells, +1,160.4 / +95.2), `tdy_tx_merge` (`u_txp_merge`, 5,901 cells, +457.6 / +99.3), `tdy_regs` (16,118 cells, +861.8 / +95.1), `tdy_axi_mst` (8,363 cells, +1,004.0 / +58.4), `tdy_inb_chk` (19,941 cells, +872.8 / +61.3), `tdy_axi_out_rret` (21,643 cells, +51.1 / +68.5), `tdy_msg` (8,347 cells, +1,185.9 / +87.6), `tdy_axi_out_share` (1,594 cells, +721.0 / +80.7), `tdy_ord_tx_drop` (10,688 cells, +978.8 / +87.2), `tdy_p2p_skid` (`g_p2p.u_p2p.g_in[0].u_p_skid`, 3,677 cells, +1,197.7 / +68.3), `tdy_p2p_conv` (`g_p2p.u_p2p.g_conv[0].u_p`, 8,450 cells, +1,075.8 / +100.1), `tdy_p2p_conv` (`g_p2p.u_p2p.g_conv[0].u_np`, 7,604 cells, +1,115.3 / +73.3), `tdy_p2p_conv` (`g_p2p.u_p2p.g_conv[0].u_cpl`, 8,114 cells, +1,071.4 / +88.6), `tdy_p2p_ans` (`g_p2p.u_p2p.g_ans[0].u_ans`, 9,055 cells, +1,137.6 / +99.3), `tdy_p2p_ans` (`g_p2p.u_p2p.g_ans[1].u_ans`, 9,068 cells, +1,139.3 / +103.6), `tdy_p2p_merge` (`g_p2p.u_p2p.g_merge[0].u_np`, 3,765 cells, +1,044.2 / +76.7); no unit missed; 2 units were running when the runner was stopped at 05:02 to leave the cores to CI (`doc/implementation.rst`). Four of these units changed for the 512-bit datapath (`tdy_dll_rx`, `tdy_dll_tx`, `tdy_ecrc_gen`, `tdy_inb_chk`), and `tdy_rxq_room` of port 0 was laid out with the odd port's pool; the transmit line gained a cut marker that passes through `tdy_tx_merge`, `tdy_msg`, `tdy_ord_tx_drop`, `tdy_p2p_conv`, `tdy_p2p_ans` and `tdy_p2p_merge`, so the figures of all these are of release 1.0 only. On the RTL of this tree (runs of 2026-12-22 and 2026-12-23, read at 09:07 UTC on 2026-12-23, two or three units at a time on two cores each): 42 more units met with all nets routed, no DRC and positive setup and hold at WC and BC (cells, setup / hold at WC in ps): `g_port[0].u_port.u_tx.u_txc_merge` (4,336, +602.0 / +98.6), `g_port[0].u_port.u_tx.u_txp_merge` (5,901, +487.2 / +95.1), `g_port[0].u_port.u_ctl.u_msg` (8,349, +1,181.3 / +85.7), `g_port[0].u_port.u_tx.u_ord_tx.u_np_drop` (10,684, +977.7 / +88.6), `g_port[1].u_port.u_dll.u_tx` (29,421, +723.7 / +50.3), `g_p2p.u_p2p.g_conv[0].u_p` (7,509, +1,080.0 / +94.6), `g_p2p.u_p2p.g_conv[0].u_np` (8,134, +1,056.5 / +99.2), `g_p2p.u_p2p.g_conv[0].u_cpl` (8,114, +1,071.4 / +88.6), `g_p2p.u_p2p.g_ans[0].u_ans` (9,058, +1,137.9 / +100.8), `g_p2p.u_p2p.g_ans[1].u_ans` (9,080, +1,143.9 / +102.6), `g_p2p.u_p2p.g_merge[0].u_np` (4,458, +990.6 / +99.2), `g_p2p.u_p2p.g_merge[0].u_cpl` (8,349, +810.9 / +103.0), `g_port[0].u_port.u_tx.u_ord_tx.u_np_queue` (11,131, +933.9 / +77.7), `g_port[1].u_port.u_tx.u_ord_tx.u_np_queue` (11,199, +965.9 / +93.5), `g_port[0].u_port.u_tx.u_ord_tx.u_p_queue` (19,906, +985.0 / +53.0), `g_port[1].u_port.u_tx.u_ord_tx.u_p_queue` (19,590, +948.4 / +60.2), `u_axi_out.u_rd.u_hdr` (1,788, +412.0 / +80.6), `g_port[1].u_port.u_dll.u_out` (1,588, +993.9 / +78.1), `u_axi_out.u_rd.u_split` (7,269, +774.4 / +74.9), `g_port[1].u_port.u_rx.u_rxq.u_wr` (4,853, +576.1 / +73.9), `u_axi_out.u_rd.u_free` (11,006, +1,107.2 / +104.0), `g_port[1].u_port.u_rx.u_rxq.u_rd` (2,141, +361.3 / +103.9), `u_axi_out.u_wr.u_npq` (7,728, +616.3 / +85.3), `g_port[0].u_port.u_dll.u_rx` (20,699, +765.8 / +53.1), `g_port[0].u_port.u_dll.u_sched` (1,630, +874.5 / +71.2), `g_port[1].u_port.u_dll.u_rx` (11,445, +821.9 / +59.1), `g_port[1].u_port.u_room` (6,653, +112.7 / +92.9), `g_port[0].u_port.u_room` (6,863, +125.2 / +83.9), `g_port[0].u_port.u_tx.u_txn_merge` (4,336, +602.0 / +98.6), `g_port[0].u_port.u_tx.u_ord_tx.u_cpl_queue` (11,646, +961.3 / +61.2), `g_port[1].u_port.u_tx.u_ord_tx.u_cpl_queue` (11,734, +771.8 / +45.1), `g_port[0].u_port.u_inb.u_rd.u_cplgen` (34,579, +601.3 / +51.0), `g_port[0].u_port.u_rx.u_ord_rx` (24,401, +454.1 / +67.2), `u_axi_out.u_wr.u_wpack.u_scan` (4,254, +876.1 / +94.4), `u_axi_out.u_wr.u_wpack.u_line` (17,983, +915.6 / +85.0), `g_port[0].u_port.u_inb.u_rd.u_split` (1,240, +428.7 / +77.4), `g_port[0].u_port.u_tx.u_ord_tx.u_order` (1,517, +1,403.8 / +67.5), `g_port[0].u_port.u_tx.u_ord_tx.u_credit` (1,374, +599.4 / +60.7), `g_port[0].u_port.u_tx.u_ord_tx.u_arb` (1,946, +642.8 / +72.1), `g_port[0].u_port.u_tx.u_ord_tx.u_timer` (2,043, +1,553.1 / +104.5), `g_port[0].u_port.u_dll.u_ctl` (936, +1,024.6 / +71.6), `g_port[0].u_port.u_dll.u_out` (2,489, +1,025.2 / +70.8). `g_port[1].u_port.u_dll.u_tx` missed hold at BC by 2.2 ps in its first attempt (pins on M4 to M7) and met in its second (pins on M4 and M5, hold at BC +12.6 ps). `g_port[1].u_port.u_tx.u_ord_tx.u_cpl_queue` missed hold at BC by 17.2 ps in its first attempt (12,240 cells, pins on M4 to M7) and met in its second (placement density 0.45, hold at BC +2.1 ps). `u_axi_out.u_wr.u_wpack.g_bank[0].u_bank` and the odd port's `u_rx.u_chk` were stopped in their first attempts at 08:19 to leave the cores to CI, and seven small units ran after the CI run. On the RTL of this tree (runs of 2026-12-23 from 16:27 to 19:00 UTC, three units at a time on two cores each, beside CI and test runs): 14 more units met with all nets routed, no DRC and positive setup and hold at WC and BC (cells, setup / hold at WC in ps): `g_port[1].u_port.u_dll.u_sched` (1,537, +713.0 / +69.5), `g_port[0].u_port.u_rx.u_rxq.u_rd` (2,174, +446.2 / +103.9), `g_port[0].u_port.u_rx.u_rxq.u_fc` (664, +1,510.3 / +109.4), `g_port[1].u_port.u_rx.u_rxq.u_fc` (664, +1,510.3 / +109.4), `u_axi_out.u_wr.u_cmd` (2,256, +1,625.3 / +88.2), `u_axi_out.u_wr.u_bdone` (126, +1,159.4 / +77.2), `g_port[0].u_port.u_inb.u_rd.u_slot` (13,535, +209.8 / +102.9), `g_port[0].u_port.u_inb.u_rd.u_req` (14,218, +1,084.2 / +91.2), `u_axi_out.u_rd.u_issue` (17,889, +1,071.7 / +64.6), and, changed by the read wait-set and peer answer repairs and replacing their earlier figures above, `u_axi_out.u_rd.u_split` (7,737, +840.6 / +73.0), `g_port[0].u_port.u_room` (6,863, +125.2 / +83.9), `g_port[1].u_port.u_room` (6,653, +112.7 / +92.9), `u_axi_out.u_ar_dec` (9,704, +1,071.8 / +92.3), `u_axi_out.u_aw_dec` (9,007, +1,138.1 / +93.4). `g_port[0].u_port.u_inb.u_rd.u_rbeat` missed hold at BC in both attempts (-0.8 ps with 3,939 cells, pins on M4 to M7; -4.7 ps with 4,325 cells, pins on M4 and M5). `u_axi_out.u_rd.u_list` was stopped in its first attempt and `g_port[0].u_port.u_tx.u_ord_tx.u_ser` had not started when the runner stopped at 19:00. On the RTL of this tree (runs of 2026-12-23 from 20:19 UTC, the tag table alone on four cores beside one or two units on two cores each): 6 more units met with all nets routed, no DRC and positive setup and hold at WC and BC (cells, setup / hold at WC in ps): `g_port[0].u_port.u_req.u_tag` (46,172, +390.8 / +56.7, hold at BC +12.1), which the tag, room and stall-flush repairs changed, in its second attempt, whose hold repair kept 20 ps of margin (the first, at the same size, met setup with no DRC and missed hold at BC by 10.0 ps), `g_port[1].u_port.u_tx.u_ord_tx.u_ser` (14,426, +1,350.7 / +96.2), `g_port[0].u_port.g_wide.u_pack` (3,621, +1,303.1 / +70.5), `g_port[0].u_port.g_wide.u_unpack` (5,035, +1,441.8 / +88.5), `g_port[0].u_port.u_rx.u_rxq.u_wr` (2,609, +450.2 / +70.6). `u_axi_out.u_rd.u_entry` was stopped in its first attempt at 22:39 to leave memory to CI. The beat-buffer bank of the posted write packer, `u_axi_out.u_wr.u_wpack.g_bank[0].u_bank`, which the packer split changed, met in its first attempt (23,100 cells, +1,247.3 / +94.8, hold at BC +45.5). The odd port's `u_ecrc_gen` and `u_rx.u_rxq.u_mark` were stopped in their first attempts, in detailed routing, when the runners were stopped at 23:40 because the session's runs end with it. On the RTL of this tree (run of 2026-12-24 from 01:32 UTC, on two cores beside other layout and test runs): the peer read ring `g_port[0].u_port.u_dll.u_peer`, which keeps the bytes still owed of a read with delivered splits, met in its first attempt with all nets routed and no DRC (10,608 cells, setup / hold +1,062.6 / +76.3 ps at WC and +1,200.2 / +50.3 ps at BC, 28 minutes) | `make pnr-all`, `make pnr-report` |
| Flop bits of the full build after `proc` and memory mapping | none given | 391,738 (`tdy_axi_out_refq` 7,545 of them, the four `tdy_dll_peer` 4,640) | `make flops` |
| Whole CI run from a fresh clone, empty HOME | 30 minutes on 8 cores; on 2 cores within the CI limit of 120, 100 for margin | 59.0 minutes on 2 cores (`taskset -c 0,1`, nproc 2, `env -i`) with every other process moved to cores 2 to 7, where layout, synthesis, gate-level and regression runs went on (tree of 2026-12-22, commit 303a76b, the release RTL); 15.4 minutes on 8 otherwise idle cores (commit 00390d0, before this release's last changes), and 15.2 minutes in the landing run of commit ce14be7; 23.9 minutes on 8 otherwise idle cores before the read wait-set and peer answer repairs (commit 42d9a49, `env -i`, empty HOME, 11,029 CPU seconds in all); 27.8 minutes on 8 otherwise idle cores (commit 982a449, `env -i`, empty HOME, 12,812 CPU seconds in all); on this tree 36.3 minutes on 8 cores shared with layout runs on four and then two of them (commit 0e2a6b5, `env -i`, empty HOME, 13,335 CPU seconds in all), and 36.3 minutes on 8 cores shared with layout runs on two of them (commit 3d974b0, `env -i`, empty HOME, 13,759 CPU seconds in all), so neither measures the 8-core time; all passed | `bash .ci/run` |

### Coverage by unit

Lines and branches of each unit, from the unit tests and the top-level tests of one run of `bash .ci/run` on this tree merged (`make coverage`, commit 3d974b0). Three spans are excluded with their reasons in `dv/cover/exclusions.txt`.

| Unit | Lines | Lines hit | Branches | Branches hit |
|---|---|---|---|---|
| macro models | 18 | 100.0% | 12 | 100.0% |
| `tdy_axi_mst` | 50 | 100.0% | 21 | 100.0% |
| `tdy_axi_out` | 1,186 | 99.3% | 486 | 99.2% |
| `tdy_cfg` | 236 | 100.0% | 82 | 100.0% |
| `tdy_cpl` | 217 | 100.0% | 79 | 100.0% |
| `tdy_crc16` | 3 | 100.0% | 0 | none |
| `tdy_crc32` | 35 | 100.0% | 15 | 100.0% |
| `tdy_dll` | 601 | 100.0% | 232 | 99.1% |
| `tdy_dpc` | 58 | 100.0% | 22 | 100.0% |
| `tdy_ecrc_gen` | 94 | 100.0% | 43 | 100.0% |
| `tdy_err` | 140 | 100.0% | 51 | 100.0% |
| `tdy_fifo` | 17 | 100.0% | 15 | 100.0% |
| `tdy_fifo_pair` | 14 | 100.0% | 6 | 100.0% |
| `tdy_fifo_ram` | 21 | 100.0% | 16 | 100.0% |
| `tdy_id_list` | 24 | 100.0% | 15 | 100.0% |
| `tdy_inb` | 640 | 99.5% | 274 | 98.9% |
| `tdy_inb_chk` | 318 | 99.1% | 149 | 97.3% |
| `tdy_mac_pack` | 70 | 100.0% | 21 | 100.0% |
| `tdy_mac_unpack` | 55 | 100.0% | 18 | 100.0% |
| `tdy_msg` | 253 | 100.0% | 112 | 100.0% |
| `tdy_ord_rx` | 191 | 99.5% | 113 | 99.1% |
| `tdy_ord_tx` | 364 | 100.0% | 160 | 99.4% |
| `tdy_p2p` | 352 | 99.7% | 110 | 98.2% |
| `tdy_pkg` | 0 | none | 0 | none |
| `tdy_port` | 10 | 100.0% | 4 | 100.0% |
| `tdy_ram_1p` | 5 | 100.0% | 4 | 100.0% |
| `tdy_ram_1r1w` | 8 | 100.0% | 6 | 100.0% |
| `tdy_rc` | 1 | 100.0% | 0 | none |
| `tdy_regs` | 229 | 96.5% | 126 | 97.6% |
| `tdy_rxq` | 318 | 100.0% | 156 | 99.4% |
| `tdy_rxq_room` | 95 | 100.0% | 48 | 100.0% |
| `tdy_tag` | 441 | 99.5% | 164 | 98.8% |
| `tdy_tx_merge` | 33 | 100.0% | 15 | 100.0% |
| all | 6,097 | 99.6% | 2,575 | 99.1% |

## Known issues

One line and its reason each: missing or unrun steps, missed or unmeasured
targets, and weaknesses found by a test, a model or by reading the design.

Not done or not run:
- The x8 mode of a port pair is not built: no strap, lane mux, absent odd port, x8 MAC model or x8 acceptance test, and the link-layer timer defaults have no x8 values. Design review rows X1 to X3 have no test yet.
- The 512-bit datapath is tested at 512 bits in its unit testbenches and at the top level through the x4 packer and unpacker only, so the even ports' 512-bit units run at half their beat rate in every top-level test.
- `make synth` of the full build has not finished on the RTL of the 512-bit datapath (the run was stopped with 94 of its 160 units mapped, to leave the cores to CI), so the 320 MHz figure of the results table is of release 1.0. The 512-bit units were synthesized alone at the slow corner by the same script without wires, and met: `tdy_crc32` at 16 DWs +1,546 ps, `tdy_dll_tx` +1,301 ps, `tdy_dll_rx` +899 ps, `tdy_inb_chk` +1,214 ps, `tdy_ord_tx_ser` +1,745 ps, `tdy_ecrc_gen` +1,451 ps. The receive buffer and the split units were not synthesized alone.
- `make regress` and `make mutants-top` have not run on the RTL of the 512-bit datapath, and the CI time on 2 cores has not been measured on it.
- `make regress SEEDS=20`: only seeds 1 to 8 have run on this release's RTL and tests. Seeds 9 to 16 passed on the RTL before the line allocator change, with fewer checks, and seeds 17 to 20 on older RTL.
- Layout: 71 of the 112 units of `syn/pnr_units.txt` are laid out and met on RTL that this tree still has: 11 from release 1.0 (`tdy_dpc`, `tdy_err`, `tdy_axi_out_lcfg`, `tdy_axi_out_bord`, `tdy_cfg`, `tdy_crc16`, `tdy_regs`, `tdy_axi_mst`, `tdy_axi_out_rret`, `tdy_axi_out_share`, `tdy_p2p_skid`), 39 of the 42 of this tree in the results table, the 14 of 2026-12-23 from 16:27 UTC, the 6 from 20:19 UTC and the peer read ring of 2026-12-24. Every unit that the ordering, credit, tag, room and peer repairs changed is among them, the tag table and the packer's beat-buffer bank included, but the glue of the parents that the changed units sit in is in no laid-out unit (`tdy_p2p`, `tdy_port`, `tdy_port_req`, `tdy_port_rx`, `tdy_dll`, `tdy_axi_out`, `tdy_axi_out_rd`, `tdy_axi_out_wr`, `tdy_inb_rd`, `tdy_ord_tx`). `g_port[0].u_port.u_inb.u_rd.u_rbeat` missed hold at BC in both of its attempts, by 0.8 ps at best (first attempt, pins on M4 to M7; 4.7 ps in the second, pins on M4 and M5), with setup met and no DRC. The other units have not run on this RTL, because a unit of up to 35,000 cells took 8 to 110 minutes on two cores and the 46,172-cell tag table 67 minutes on four, most of it in detailed routing, and the machine's memory lets two or three run at once. Each session runs the list again because its runs end with it.
- Layout: the units of 50,000 to 65,000 cells (`tdy_dll`, `tdy_inb_rd`, `tdy_ord_tx`, `tdy_axi_out_wpack`) are listed whole, to run alone, but need about 20 GB free and more time than a working session gives, so they are laid out through their parts. The parents past 65,000 cells (`tdy_port`, `tdy_port_req`, `tdy_p2p`, `tdy_axi_out_wr`, `tdy_axi_out_rd` and `tdy_rxq`) are laid out through their children. The own logic of `tdy_rxq`, `tdy_axi_out_rd` (62,477 cells in release 1.0), `tdy_axi_out_wr` (24,745), `tdy_inb_rd` (29,175), `tdy_ord_tx` and `tdy_dll` has moved into children of their own, so each of these parents is instances, wires and a few cells (`doc/implementation.rst`); the glue of the other parents is 1,159 cells in `tdy_axi_out`, 752 in `tdy_inb`, 184 in `tdy_p2p` and 13 or fewer in each `tdy_port` part, measured on release 1.0. The own logic of `tdy_axi_out_wpack` (63,749 cells whole) has moved into children as well: the scan stage (3,822 cells), two beat-buffer banks (21,562 each, one listed for layout) and the line stage (16,056), counted by `make pnr-synth`.
- Toggle coverage is not in CI and its cost is not measured.
- The `common` unit test runs without coverage, because with the coverage flags its seed fills the 32-entry FIFO to 24 entries only and its fill check fails.

Missed or unmeasured targets:
- CI time on 2 cores was not measured on this tree. The unit mutant rows now reuse the unit step's compiled C++ files: run two at a time on the same loaded machine, the 62 rows of `rx` and `axi_out` took 2,920 row-seconds instead of 4,546, with the same verdicts. The whole run on 8 cores took 13,759 CPU seconds on this tree (`/usr/bin/time`, commit 3d974b0), so on 2 cores it needs at least 115 minutes, past the 100-minute margin and under the CI limit of 120 only if the two cores are kept busy. The CI run has not been cut to fit, so a 2-core machine may stop it.
- Link-error goodput of outbound traffic (`link_err`) is measured with two ports loaded, because four loaded ports exceed the AXI subordinate.
- The healthy-port figures of containment still vary by a few percent after the trigger, because the CPU driver, the MAC models and the endpoints share one random stream (95.3 % is the lowest seen, in `dpc_fatal_short` on the reduced build).
- The functional cover points state only what the signals show: a DLLP lost on the wire is seen through the replay timer, and the transmit queues have no IDO rule, so there is no transmit IDO point.

Weaknesses:
- The inbound write path still loses cycles on writes that do not start on a 64-byte line: 1.2 to 1.8 cycles per input line for 256 and 512-byte writes at unaligned offsets against one line per cycle (`dv/unit/inb`, tests `line_rate_*`, listed as known failures). A rebuilt write path with a line ring took one line per cycle, but the interrupt-write proof (`formal/msi`, task `wr`) did not close on it within the 15-minute limit, so the release's two-slot staging stays. At x4 rate the write throughput target holds (`dma_wr_tput`).
- The write path issues at most one AW every two cycles, so streams of 64 and 128-byte bursts are limited by AW; only 256 and 512-byte bursts are measured at the line rate.
- The receive buffer is a 1R1W RAM at both widths, 32 `fakeregfile_128x64` macros on an even port and 16 on an odd port, where the single-port buffer of release 1.0 used two `fakeram7_256x256` macros.
- The layout build keeps the receive buffers at 16 KB (odd port) and 32 KB (even port), because the credits of either width do not fit 4 KB, and its 4 KB replay buffers (128 lines of 256 bits, 64 of 512) are smaller than the largest TLP, which such a build could never send.
- The transmit unpacker drops the MAC beats it holds when the link goes down; its unit tests keep the link up, so only the top-level `link_loss`, `intx`, `meet_dpc_out_burst` and `p2p_source_dpc` cover that drop.
- The `rxq` unit test does not check `o_cpl_old` or the retired and issued marks.
- `tdy_dll_tx` (658 lines) and `tdy_inb_cplgen` (626 lines) are past the 600-line guide.
- `tb_ord_tx` fails its peer-read count check in the link-full phase on seed 4 ("link layer holds 15 peer reads, not 16"), also on the RTL of release 1.0; its script runs seeds 1 to 3.
- Retired mutant row 143 survived in `tdy_axi_out_rd_answer` and its line was then removed when the answer table got a single gated write strobe, so it is retired as line-gone, not killed or proved equivalent.
- Mutant row 41 (`tdy_msg.sv`, an MSI write request dropped without its handshake) is killed by its unit test but survives the whole top-level suite, `msi_4k_aw_held` included, because it cannot show at the ports. The fault drops a request only when the write path is not ready in the cycle it is raised. `formal/msi` proves without a depth bound that `tdy_msg` raises an interrupt write only while none is held (`msi/msg`) and that `tdy_inb_wr` is ready whenever none is held, under the AXI handshake rules and with every host input free (`msi/wr`). The row stays killed by the `msg` unit test in the table, because the fault is not equivalent in `tdy_msg` alone. The proof covers `tdy_inb_wr` as the port sees it. The rule that a B comes only after its write's AW and last W beat is assumed of `tdy_axi_mst` and the interconnect, not proved. `a_msi_taken_at_once` of `tdy_port` still checks the premise in every top-level run.
- The inbound reference model classifies memory requests only and takes every message for malformed, so a top-level test that sends messages and checks error registers must set its own expectations (`rx_unsupported` does).
- A TLP whose STP length is two DWs longer than the DWs received, with its end on a full beat, is checked against the ECRC digest left from the TLP before it, so it is logged as an ECRC error or as malformed depending on that TLP (mutant row 101 is proved equivalent only for beat streams whose length agrees).
- Outbound reads are split at the smaller of MRRS and 512 bytes, and the read tracker has 240 read entries (16 indexes are non-posted write slots) instead of 256.
- A read burst within its port's share that lacks shared tracker entries waits at the splitter, and AR waits behind it for every port for up to the port's transmit stall limit (then SLVERR); with the limit at 0 it waits for entries.
- At most 256 refused reads wait outside the tracker; past that they take entries of the class of reads without a TLP, and once those are full AR waits until the earliest held read of their IDs ends, at the latest at that port's completion timeout.
- Immediate answers (DECERR, UR, SLVERR for a contained port or a bad shape) still take a tracker entry each, and one that shares an ID with reads held at a port that stopped answering keeps it until those reads end. `imm_behind_held` covers a DECERR, a bad shape and a master abort behind reads held to their completion timeout, and every read entry but the 32 kept for the stopped port taken after them; the SLVERR of a contained port is not covered there.
- A read to a healthy port that shares its ID with reads held at a port that stopped answering keeps its completion-buffer lines (up to 8) until those reads end. Other reads of the healthy port take the remaining lines wherever they lie (`imm_behind_held` passes), but eight such reads of 8 lines would fill its buffer, and its reads would then wait until the held reads end, which with completion timeout disabled (bit 31 of `PORT_CTO`) is never. This is found by reading the design, and no test holds that many. With completion timeout disabled, the CPU's own reads to the silent endpoint never end either. The 95 % target of the other ports is measured by `rd_tracker_share`, whose reads share no ID between the ports.
- In random traffic the `axi_out` unit test can only bound the share count, because the splitter decides a refusal some cycles after the AR. A read near its port's limit of 96 entries may be refused or taken there, so a limit one above 96 is caught only by the directed share phase (a limit one below is caught by both).
- Refused reads behind one tracker entry are streamed one at a time, about 5 to 6 cycles each, and the splitter pauses a cycle for each; neither cost is measured.
- The refusal queue relies on the timing of the read splitter around it (pushes at least two cycles apart, the query ID held from the load cycle, the split stage idle in the cycle after a pop, no second last beat of an entry within two cycles of its pop), and none of these rules has a fallback in logic. The read splitter and R engine meet them in a bounded proof only (`make formal`, `refq/bmc`, depth 36, one port, 2 IDs, 48 read entries), and there every refusal comes from the wait limit: a refusal at a port's share limit and one with no free record (`REFUSALS` is a package constant, 256) are out of reach at that size. The rules' assertions in `tdy_axi_out_refq` sit in its simulation section, which sby does not read (`read_slang` defines `SYNTHESIS`), so the harness restates them.
- The per-ID newest-entry and queue-tail tables and the free-record FIFO of the refusal queue (2,048 bits each) stay in flip-flops, because the RAM wrappers keep every array of 4,096 bits or less in flip-flops.
- The read-return buffer is 64 KB per port (64 `fakeregfile_128x64` macros each), because 128 outstanding reads of one 512-byte burst need it; the layout build keeps 4 KB, which bounds the outstanding bursts by its lines.
- Own reads and peer reads reserve the worst case of their completions (two lines per 64-byte block) from one pool of 129 completion-region lines per port, with at most 16 peer reads per target; a 512-byte peer read holds 16 to 18 lines however its device splits it, and no peer read rate is specified or measured.
- A peer read waiting for completion-region room holds its target's NP merge in `tdy_p2p`, so peer reads from other ports to that target and its own port's later peer reads to every target wait too.
- A device that answers a peer read later than two completion-timeout periods of its target loses the read's room, so its late completions are unexpected and can raise receiver overflow; with completion timeout disabled, peer reads keep their room until the next link loss.
- With containment off, a port whose partner stops returning credits stalls again after each stall flush, so writes to the other ports can pause for up to the stall limit once per stall.
- A transmit stall without containment answers the flushed requests as UR (mapped by the UR response mode), not SLVERR.
- `hp_w1c_race` places the event relative to the W1C with paths measured on an idle subordinate, so a W1C under traffic is not placed to the cycle.
- The odd ports' advertised posted credits (22 headers, 336 data) are sized for 256-byte writes at 90 % of the link with 40 cycles of link latency each way, and leave no margin at the worst UpdateFC phase; a longer link latency is not measured.
- A peer write without RO waits at the P head of `tdy_ord_rx` until every earlier posted TLP of its port has retired, so back-to-back peer writes can leave a gap of about two cycles (`p2p_tput` still reaches 99.3 %).
- With MAX_BURST 0 or 1 (64 or 128-byte bursts) posted-write throughput falls below the target, which assumes MAX_BURST 2 or 3.
- The translation of an inbound window is added to address bits 63:12 only, which relies on the register clamp of SIZE_LOG2 to at least 12.
- A port has one interrupt write outstanding at a time, so its MSIs are delivered at about one per AXI write latency; no MSI rate is specified or measured.
- A removal whose link loss comes before the presence detect change logs a surprise down (fatal by default), and `i_slot_present` is taken without a synchronizer, so it must be synchronous and debounced.
- The ECRC stage adds 4 cycles to the transmit latency of every TLP in the full build, with or without GEN_EN.
- The root port's own INTA (MSI off) shares pin A of `o_intx` with the link's INTA wire, so pin A can be high while the link is down.
- `tdy_p2p` holds a peer read or completion until every earlier peer posted write of its source has left, whatever its target, so a slow posted queue also slows that source's peer reads to the other ports.
- `tdy_p2p` holds 26 reported peer reads per target, sized for eight queued, sixteen held by `tdy_dll` and two in flight; a larger report count would overflow it (`a_held_no_overflow`).
- `tdy_dll` holds at most sixteen unacknowledged peer reads per port, so a slowly acknowledging partner holds further peer reads and the host NP requests behind them.
- The rule that a completion to the CPU waits for the B of earlier inbound writes is checked through host memory contents only (producer and consumer tests, `dma_cpl_ro_pass`).
- At most 511 TLPs are unacknowledged, one fewer than the start table has lines.
- The write mask of the ASAP7 register-file macros is assumed active high, because the Liberty files do not say.
- The register specification gives no header size for a TLP that starts with a prefix, so `dma_malformed` compares HDR_LOG0 to 2 of such a TLP only. The block logs four DWs there, the fourth being header DW 2 of the TLP behind the prefix.
- The shared error checks of the testbench (`check_errors` of the inbound and peer models, `regs_check_first_error`) compare FIRST_ERR and HDR_LOG0 to 3 only while UNC_STATUS equals the expected value and the inbound model holds the first error's header, so neither is compared where a peer test accepts UR as optional (`p2p_r8`, `p2p_source_dpc`). The model takes the first error logged while its expected status is zero, which follows the register rule only because these tests leave every error unmasked and clear the whole status at once.
- The stamp rings of `tdy_rxq` repeat stamps that its descriptor queues hold.
- PME_TO_Ack is decoded as message code 1Ah, the code of cocotbext-pcie 0.2.16 (`MsgType.PME_TO_ACK`), because the requirements fix the message encodings to that package's. The PCI Express base specification gives 1Bh, so a device that follows it answers PME_Turn_Off with a message the block does not take for PME_TO_Ack, the wait ends in TO_TIMEOUT after PM_TO_LIMIT, and a 1Bh message with another routing is not logged as malformed. Every other message code of `tdy_pkg` equals both sources. Changing the code needs the customer's word, because the two sources disagree.
- After a transmit stall flush without containment, the tags of the answered requests stay quarantined for one completion-timeout interval (50 ms by default), also with completion timeout disabled, so requests behind the stall can find the port's tags taken. A completion later than that interval is then caught only by the generation check, which 5-bit tags do not have.
- A peer write or peer completion of a lost or contained source port is cut, not finished: a TLP its target has not started is dropped, and one already started is ended with a cut line that the target's transmit queue discards. A device completion dropped or cut this way answers nothing, so its read gets one synthesized completion when the source's link goes down, unless the device had acknowledged the read, whose requester then relies on its own completion timeout.
- A peer read counts as answered once the requester's port has taken the last line of its final completion into its transmit queue. A transmit stall flush of that port can still discard the completion, and if the completer's link is lost later, before the device's Ack, the read is not reported, so its requester relies on its own completion timeout. `p2p_cpl_loss_stall` shows it and is a known failure of the full build: with port 0's stall flush 726 to 1,030 cycles after the device's CplD left port 2's endpoint, and port 2's link lost 20 to 409 cycles after the stall with the Ack held, none of the four reads got a completion (seeds 1 to 4).
- After a port's link is lost or contained, its link layer reports its open peer reads only once no completion merge of `tdy_p2p` holds a completion of that port other than a cut line. A requester port that never takes such a last line (TX_STALL 0 and no completion credits from its partner) keeps the lost port's containment BUSY and its peer reads ungranted for as long. `p2p_cpl_loss_no_credit` shows it and is a known failure of the full build: with the last line of port 2's completion waiting in front of port 1's full completion queue, port 3's two peer reads to the contained port 2 were answered and BUSY cleared only 140 to 144 cycles after port 1's credits returned, 4,147 to 4,151 cycles after the trigger (seeds 1 to 4). When the completion is cut instead, the block's CA completion owed to port 1 holds BUSY just as long, as the BUSY rule of `doc/peer.rst` says, while the other ports' reads are answered within 67 cycles.
- A merge of `tdy_p2p` (`tdy_p2p_merge`) that holds the first line of a TLP of several lines when its target is not live and the TLP's source is lost in the same cycle drops the line but keeps its discard flag (`dropping_r`), so it later discards the next TLP it loads, with both ports live. A peer posted write is then lost without an error, or a peer completion or synthesized answer is lost and its requester falls back on its completion timeout. The `p2p` unit test `target_down` fails on seeds 7, 10, 17, 34, 35, 36 and 37 (its script runs seeds 1 to 3). Seed 1 also loses a completion this way and passes, because the testbench excuses a TLP whose source or target goes down at any later time. Not repaired; the top-level tests have not shown it.
- A merge that hands on or discards a middle line of a TLP in the only cycle its source is lost stays locked to that source without a cut line, so its target queue waits for ever. This needs `i_port_up` or `i_contained` to fall for exactly one cycle, which has not been checked against the link layer and containment. It was seen with the earlier `p2p` testbench at seed 35.
- The hold assertions of the merges (`a_out_hold`) and of `tdy_p2p` (`a_txp_hold`, `a_txn_hold`, `a_txc_hold`) fail when a held line turns into a cut line for a source lost for one cycle, which the specification allows (earlier `p2p` testbench, seed 10).
- After a link loss the receive heads discard the old link's lines within about 12 cycles. A line still at a head when DL_Active returns would leave as traffic of the new link, which needs a link down for fewer cycles than that; `tdy_inb` and `tdy_msg` finish a TLP they hold when the link goes down (the `rx` unit test `retrain_1` accepts old TLPs after a one-cycle drop).
- Peer reads into a port can keep its own reads waiting for completion-region room for as long as peer traffic lasts: in `own_peer_room_stress` (seeds 1 to 4) the slowest own read of up to 4 KB waited 17,580 to 32,408 cycles, the whole traffic window, against 4,370 without peer reads. No bound is specified.
- The odd ports advertise 12 non-posted data credits, fewer than the 16 of the starvation rule, so their non-posted type always counts as starved and every returned non-posted credit sends an UpdateFC at once (`updatefc_starved_np_cpl` measured 9 to 10 cycles after the AR that frees it).
- The Vendor ID and Device ID of the root port headers (1D7Ch, 0400h) are placeholders, and the link-layer timer defaults come from the usual latency formula, not the base specification's tables.
- The layout list (`syn/pnr_units.txt`) holds both ports' instances of every unit whose parameters follow the link width, the buffer sizes or the room pool, and port 0 alone for the units that differ only in `PORT`. Both room pools and, of the odd port's units, `u_dll.u_rx`, `u_dll.u_tx`, `u_dll.u_out`, `u_dll.u_sched`, `u_rxq.u_wr`, `u_rxq.u_rd`, `u_rxq.u_fc` and the `u_np_queue`, `u_p_queue` and `u_cpl_queue` of its transmit ordering have been laid out and met on this RTL; its `u_ord_tx.u_ser` has met as well. Its `u_rx.u_chk`, `u_ecrc_gen` and `u_rx.u_rxq.u_mark` were stopped in their first attempts, and the descriptor and head units of its receive buffer have not been laid out. `make pnr-list-check`, which `make pnr-all` runs first, compares every parameter of both ports' instances other than `PORT` and fails on a unit listed for port 0 alone whose parameters differ.
- The unit layouts give every unit port 900 ps outside, which holds only at registered boundaries. `make pnr-bound` lists every unit output of the layout build that no flip-flop drives: 303 rows with the ports merged, 82 of them pure paths from inputs to outputs (`doc/pnr_bound.rst`). The paths joined through them are timed whole only by `make synth`, without wires, and the unit layouts do not cover them. They run through:
  - the NP merge of `g_p2p`, the room check of `u_room` and the glue of `u_port` into `u_req.u_tag`, `u_txn_merge` and the NP queue;
  - the read split of `u_axi_out.u_rd` (`u_free`, `u_share` and `u_refq` into `u_split` and back, `u_hdr` into `u_rret` and `u_issue`) and its read return (`u_entry`, `u_rret`, `u_answer`, `u_refq`);
  - the outbound write units (`u_cmd`, `u_beat`, the parts of `u_wpack`, `u_npq`, `u_issue`, `u_bdone`, `u_bord`);
  - the receive buffer (`u_rxq.u_wr` into the descriptor push, the RAM write and `u_fc`, `u_rd` into the pop and RAM read, `u_head` with `u_ord_rx`);
  - the transmit merges into the ordering queues and the arbiter of `u_ord_tx`, and the converters, merges and answer units of `g_p2p` through its glue;
  - the link layer (`u_dll.u_rx` into `u_sched` and `u_dllp_crc`, and `u_ctl`, `u_out` and `u_peer` into `u_tx`, `u_sched` and `u_np_drop`, and the busy output of `u_peer` through the glue of `g_p2p` into `u_dpc`);
  - the inbound request units with the AXI managers, and port control (`u_cfg` with `u_msg`, `u_dpc` into `u_tag`);
  - at the block's ports, the managers' ready outputs, the accept logic and R channel of the AXI subordinate, and the link-control outputs.
  Where every segment of a joined path has been laid out and met, `doc/implementation.rst` adds up the segments' slacks as an estimate (for example +1,611 ps for `u_free` through `u_split` back into `u_free`); no joined path is timed with its wires. The glue of the parents that are laid out only through their parts lies on several of these paths and is in no laid-out unit. No layout step builds or times the distribution of `i_rst_n` to the units.
- Several port units (`tdy_inb_rd`, `tdy_inb_chk`, `tdy_inb_cplgen`, `tdy_cfg`, `tdy_msg`, the `tdy_port` parts, `tdy_p2p_ans`) differ per port in a constant, so `make synth` maps them once per port.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, MAC beat format, AXI responses and ordering, meeting points, resets, registers |
| `doc/overview.rst` | units, build options, link-down and containment sequences |
| `doc/outbound.rst`, `doc/completions.rst` | outbound path, read tracker and refused reads, tags and completions |
| `doc/link_layer.rst`, `doc/replay_model.rst` | data link layer and its model check |
| `doc/inbound.rst`, `doc/transmit.rst` | receive path, receive buffer and completion-region room, transmit queues |
| `doc/inbound_dma.rst` | inbound DMA writes and reads, AXI managers |
| `doc/containment.rst` | containment unit |
| `doc/messages.rst` | message unit |
| `doc/errors.rst`, `doc/config_space.rst`, `doc/registers.rst` | errors, root port header, register map |
| `doc/memories.rst` | RAM wrappers and their ASAP7 macros |
| `doc/peer.rst` | peer-to-peer unit |
| `doc/testbench.rst` | test plan, test states, cover points and coverage rules |
| `doc/verification.rst` | CI run, mutants, formal proofs |
| `doc/implementation.rst` | synthesis, gate-level checks, layout |
| `doc/design_review.rst` | design review findings and the tests that cover them |
