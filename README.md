# Tody-RC

Tody-RC is a PCI Express 4.0 root complex IP block in SystemVerilog: four x4
root ports at 16 GT/s behind their MACs, a 512-bit AXI4 subordinate for CPU
MMIO and ECAM, two 512-bit AXI4 managers for device DMA and MSI, and APB
registers. The block runs on one clock (320 MHz in the ASAP7 reference flow)
and ends at each port's MAC.

This release carries the outbound path, the inbound DMA path on both AXI
managers, containment of a failed port with flush and release, and the
message unit (MSI, INTx, power-management messages and the root port's own
interrupt), peer-to-peer routing between the ports with ACS, ECRC generation
on transmit, and the hot-plug slot events. The known issues list what is
still missing or failing.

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

## Features that work today

- Eight outbound windows to memory, I/O and configuration space, ECAM decode
  with the root ports' own Type 1 headers served locally, CfgRd0/CfgWr0 and
  CfgRd1/CfgWr1 through the ports, master abort and DECERR.
- A 240-entry read tracker with per-ID return order and per-port shares (at
  most 96 entries per port, 32 kept for each, and a burst past its port's 96
  answered SLVERR at once), reads split per tag with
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
- Peer-to-peer routing (`tdy_p2p`, full build): peer posted writes and reads
  by the other ports' memory, prefetchable and I/O windows, completions back
  to the requester's port by bus range, round-robin merges into the target
  queues at TLP boundaries, and the ordering a switch keeps between one source
  and one target. A peer write without RO waits for the B of every earlier
  host write of its port. Reads that cannot reach a port that is down,
  contained or flushed get exactly one UR or CA completion, also when the
  target's link is lost after its link layer took them and before the link
  partner acknowledged them.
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
| `make flops` | flop bits of the full build after Yosys `proc` and memory mapping, before any optimisation, per module type and per instance, with every memory left in flops (`build/flops/report.txt`, outside CI) |
| `make formal` | SymbiYosys proofs of tag exclusivity, the containment fence and the receive and transmit ordering rules, their cover runs and the bounded CRS retry check, side by side (see Formal proofs) |
| `make mutants` | the mutant table in `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy) against its unit tests |
| `make mutants-top` | the first mutant row of every unit (or the rows in `MUTANTS_TOP_IDS`) against the full build's top-level suite, one top-level model per row (outside CI) |
| `make regress SEEDS=N` | every top-level test on seeds 1 to N on both builds, in parallel, with a command that repeats each failing run (outside CI) |
| `make model` | the rumur models of the replay protocol (outside CI) |
| `make synth` | Yosys synthesis of the full build at full buffer sizes with the ASAP7 cells and RAM macros, then OpenSTA at the slow corner, writing `build/synth/report.txt` (outside CI, see Synthesis and timing) |
| `make pnr PNR_UNIT=PATH` | one unit of the two-port layout build through the stock OpenROAD flow, named by its instance path, and its report; `make pnr-report` tabulates every unit laid out (outside CI, see Layout) |
| `make coverage` | every unit test and every top-level test on both builds rebuilt with line, toggle and functional coverage, merged, with the per-unit table and the cover points in `build/cov/report.txt` (outside CI, see Coverage) |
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

### Formal proofs

`make formal` runs SymbiYosys on the four harnesses under `formal/`, every
task as a make target of its own. The tag and fence proofs are k-induction
(smtbmc with yices), so a pass holds for every trace
from reset and not only up to the induction depth. The invariants that close
the induction are assertions. Those on a unit's own state sit in the unit's
assertion section, one expression each, and run in every simulation as well;
the files include them in sby when `FORMAL` is defined. Those that tie the
harness's reference state to the design sit in the harness.

| Property | Unit | Size | Engine | Result | Run time |
|---|---|---|---|---|---|
| No tag is handed out while its entry is open or in quarantine, every answer closes exactly one open request (or refuses the oldest request not yet allocated during a flush), and a flush held for 12 cycles without completion events leaves nothing open | `tdy_tag` (`formal/tag`, task `kind4`) | 4 entries, 4-bit timers, request numbers modulo 8 | smtbmc yices, k-induction depth 14 | proved | 163 s |
| No TLP is committed into the receive buffer from the triggering TLP (or receiver overflow at trigger severity, or two cycles after any other trigger) until `tdy_dpc` accepts the release | `tdy_inb_chk`, `tdy_rxq`, `tdy_dpc` (`formal/fence`, task `prove`) | 8 buffer lines, descriptor queues of 2, 2 ports, no ECRC | smtbmc yices, k-induction depth 6 | proved | 46 s |
| The fence is closed over the same window and opens only two cycles after an accepted release | as above | as above | as above | proved | same run |
| The read side of `tdy_rxq` starts only committed TLPs and its heads pass on only started ones, so no TLP from behind the fence reaches `tdy_ord_rx` | as above | as above | as above | proved | same run |
| Reachability: timeout, containment and CRS answers, refusal, reuse after a timeout, configuration request sent | `tdy_tag` (task `cover`) | 2 entries | smtbmc yices, cover depth 24 | all reached | 34 s |
| Reachability: commit, trigger, release while contained, head output behind a closed fence, overflow trigger, fence opening | fence (task `cover`) | as the fence proof | smtbmc yices, cover depth 24 | all reached | 66 s |
| A CRS retry leaves only for a request that is still open | `tdy_tag` (task `retry`) | 2 entries | smtbmc yices, bounded, depth 16 | holds to depth 16 (bounded) | 10 s |

The run times are those of one `make formal` (362 s in all), taken on the
shared 8-core machine at a load average of about 35, so they overstate the
time on 2 free cores. At a lower load, the tag proof took 86 s and the fence
proof 25 s.

The tag harness numbers requests in order and, like `tdy_axi_out`, does not
reuse a number while its request is open. It takes flush statuses UR and
containment only, completion events for real entries with the statuses
`tdy_cpl` produces, and requests without completion-buffer lines. The fence
harness wires the three units as `tdy_port` does and leaves every other input
free (beats, control registers, `tdy_cpl` fence pulses, `tdy_err` triggers,
register writes and head readies); only the RAM read data is cut. The fence
proof ends at the heads of `tdy_rxq`, because every TLP reaches a host or peer
target through `tdy_ord_rx`, which is not in the proof.

The ordering rules are proved without a depth bound with `abc pdr` (`make formal`, one task per property, files in `formal/ord_rx`
and `formal/ord_tx`). The receive unit is built with 4-bit stamps and four
scoreboard slots, and every NP or CPL head is offered with the stamp of the
posted TLPs received before it. The transmit unit is built with two headers
per queue and 16-line data queues, and carries one-line TLPs of at most
16 payload DWs. Each property is also a concurrent assertion in the unit,
run in every simulation. Times are wall clock and CPU from one
`make JOBS=3 formal` run on a shared 8-core machine with a load average of
about 33 (the transmit `np` task from a run of its own, after its helper
invariants were added). The whole run took 907 s, most of it the bounded tag
proof (714 s) and the first form of the transmit `np` task (691 s).

| Property | Unit, task | Result | Time |
|---|---|---|---|
| A NP request without IDO leaves only after every earlier posted TLP of the port has retired, and as soon as they have once its output is free | `tdy_ord_rx`, `np` | proved | 114 s (12 s CPU) |
| A completion without RO or IDO likewise | `tdy_ord_rx`, `cpl` | proved | 120 s (12 s CPU) |
| The retirement pointer, which releases an MSI in `tdy_msg`, passes it only after the B of every host write before it | `tdy_ord_rx`, `msi` | proved | 320 s (63 s CPU) |
| Two copies with the same posted stream and any NP and CPL heads keep the same P ready, posted outputs, sequence numbers and retirement pointer | `tdy_ord_rx`, `p` | proved | 36 s (3 s CPU) |
| A NP head is granted only after every P TLP queued before it (with two helper invariants on the queue counts, proved in the same run) | `tdy_ord_tx`, `np` | proved | 16 s (14 s CPU) |
| A completion without RO likewise (with two helper invariants on the queue counts, proved in the same run) | `tdy_ord_tx`, `cpl` | proved | 143 s (40 s CPU) |
| A P head with its credits and room in the job FIFO is never held by a NP or CPL head: a queue is granted, and at most two others while it waits | `tdy_ord_tx`, `p` | proved | 20 s (8 s CPU) |

The `np` property fails on the receive unit as it was before the head
judgement was latched (bounded run, counterexample at step 12), because a
read that waits at a full output while eight posted TLPs pass it is then
held back. The cover tasks (`ord_rx` and `ord_tx`, `cover`) reach a head
released on its latched judgement, an MSI passed by the pointer, a posted
TLP taken while NP and CPL heads wait, a P TLP granted while NP and CPL TLPs
are queued, and NP and CPL grants with P TLPs still queued behind them.

### Synthesis and timing

`make synth` reads the full build with read_slang and keeps its hierarchy
through synthesis and cell mapping (`syn/synth.tcl`). Every unit instance
becomes a module of its own, named after its instance path, and ABC maps one
instance at a time. We keep the hierarchy because ABC time grows much faster
than the size of the logic it is given: the flattened block did not finish
mapping in two hours on a shared machine.

OpenSTA links the hierarchical netlist and times it at the slow corner against
`syn/tdy_rc.sdc` (`syn/sta.tcl`). `syn/report.py` then writes
`build/synth/report.txt` with WNS, TNS, the cell count and area, and for every
unit instance its worst setup slack, its failing endpoints and the start and
end point of its worst path. FIFO and RAM wrappers count for the unit that
contains them. The report step fails when a report file or section is missing,
when a line of it is not understood, and when `check_setup` finds a problem
such as an unconstrained endpoint.

- The netlist has no wires, so the delays are those of the cells with pin
  loads only. Routing will add to every path.
- Every block port has 900 ps of delay outside the block (`syn/tdy_rc.sdc`).
- The reset net has no buffer tree before layout, so the SDC times it as an
  ideal net with a 20 ps slew. The logic behind it is timed.
- `make synth-sta` times the netlist of the last run again and rewrites the
  report, for a change of the SDC or of the report alone.
- Constants and unused outputs are not carried across unit boundaries, so
  the cell count is somewhat higher than a flattened run would give.
- `make synth SYNTH_TOP=tdy_cpl SYNTH_DIR=build/synth_cpl` synthesizes and
  times one unit alone at its default parameters. Its ports then carry the
  block's port delays, which is pessimistic for ports driven by registers.

The figures below come from one `make synth` run of the full build (four
ports, full buffer sizes) on an earlier RTL, before the peer router, the ECRC
stage, the hot-plug removal rule, the three-stage read return and every
change of this release, so those are not timed yet. A second run, on the RTL
at the start of this release, was stopped after three hours still in Yosys
on a machine shared with the layout and test runs, and gave no figures. The
first run was followed by `make synth-sta` on the
same netlist once the reset net was made ideal in `syn/tdy_rc.sdc`. The run
took 2 h 05 min on a loaded 8-core machine (about 100 minutes of one core,
most of it in ABC), and Yosys peaked at 4.0 GB.

| Figure | Result |
|---|---|
| Cells, area | 2,023,740 cells, 358,669 um2, 318 RAM macros |
| Setup, `i_rst_n` driven by a BUFx2 like every other input (`make synth`, earlier SDC) | WNS -181 ps, TNS -1,051 ps, 8 of 361,390 endpoints failing |
| Setup, reset net ideal (`make synth-sta`, current SDC) | WNS 0 ps, TNS 0 ps, worst slack +1,149 ps, no endpoint failing |

The eight failing endpoints are all reset paths into `tdy_ord_rx`
(`np_ido_ok_r` and `cpl_ido_ok_r` of every port, worst -181 ps). The
unbuffered `i_rst_n` net drives 803 loads at the top level and 1,355 ps of
its delay is the net itself, so they will be timed again with the reset tree
built in layout. No data path fails to meet 320 MHz.

Worst setup slack per unit with the reset net ideal, ten worst units (the
worst of their instances):

| Unit | Slack (ps) | Worst instance | Start point | End point |
|---|---|---|---|---|
| `tdy_axi_out_rret` | +1,149 | `u_axi_out.u_rret` | `entry_r[0]` | `id_r[7]` |
| `tdy_inb_cplgen` | +1,245 | `g_port[1].u_port.u_inb.u_rd.u_cplgen` | `i_m_arready[0]` | `u_req_fifo` entry |
| `tdy_inb_rd` | +1,303 | `g_port[1].u_port.u_inb.u_rd` | `i_m_arready[0]` | `u_rq_fifo` count |
| `tdy_axi_out_wr` | +1,408 | `u_axi_out.u_wr` | `i_tick_1us` | `now_us_r[22]` |
| `tdy_ord_tx` | +1,464 | `g_port[0].u_port.u_ord_tx` | `i_tick_1us` | `wait_us_r[43]` |
| `tdy_axi_out_wpack` | +1,477 | `u_axi_out.u_wr.u_wpack` | `u_cmd_fifo` output | `g_bank[1]` line |
| `tdy_tag_req` | +1,499 | `g_port[1].u_port.u_tag.u_req` | `u_cpl/upd_valid_r` | `skid_r[664]` |
| `tdy_tag_scan` | +1,524 | `g_port[1].u_port.u_tag.u_scan` | `i_tick_1us` | `now_r[23]` |
| `tdy_id_list` | +1,547 | `u_axi_out.u_bord.u_list` | `i_s_awid[1]` | `next_r[7][3]` |
| `tdy_regs` | +1,570 | `u_regs` | `i_apb_paddr[6]` | `glb_r[720]` |

Every other unit has at least +1,575 ps, among them `tdy_dll_tx` +1,709,
`tdy_ord_tx_queue` +1,743, `tdy_ord_tx_ser` +1,876, `tdy_dll_rx` +1,941,
`tdy_cpl` +1,962 and `tdy_axi_out_rd` +1,946. The full list is in
`build/synth/report.txt`.

### Layout

`make pnr PNR_UNIT=PATH` lays out one unit of the layout build (two ports,
4 KB replay and read-return buffers) through the stock OpenROAD flow, with
one config (`syn/pnr.mk`) and one SDC (`syn/pnr.sdc`) for every unit. The
unit is named by its instance path below `tdy_rc`, for example
`g_port[0].u_port.u_req.u_cpl`. `syn/synth.tcl` elaborates the whole layout
build, keeps only that instance with the parameters it has there, flattens
and maps it, and the flow takes the netlist through `SYNTH_NETLIST_FILES`,
because the flow's own synthesis script calls `renames -wire`, which the
installed Yosys does not have. `syn/pnr_size.py` sizes the die for 40 %
utilisation or for the unit's pins, whichever is larger. After the flow,
`syn/pnr_sta.tcl` times the routed unit with its extracted parasitics at the
slow (WC) and fast (BC) corners, and `syn/pnr_report.py` writes the unit's
line of figures, failing on a missing report or an unparsed line and
returning an error when the unit misses a target. `make pnr-report` lists
every unit laid out so far.

- The receive buffer keeps 16 KB in the layout build, because its completion
  region is sized by the outstanding reads of the 4 KB completion buffer
  (132 lines) and does not fit in 4 KB.
- The port delays of a unit are taken from the clock at one of its own
  flip-flops, since its neighbours hang on the same clock tree. Taken from
  the clock port, the hold repair of `tdy_axi_out_rret` ran out of buffers.

Layouts of this release (`make pnr`, RTL of this release for both units):

| Unit | Cells after synthesis | Die | Result |
|---|---|---|---|
| `g_port[0].u_port.u_req.u_cpl` (`tdy_cpl`) | 36,239 and 24 `fakeregfile_32x46` | 134 x 134 um | first attempt stopped in global route (GRT-0183, heap underflow during 3D maze routing) after CTS had left 91 hold endpoints to repair, worst -46 ps at a completion-buffer macro input; no second attempt yet |
| `u_axi_out.u_rret` (`tdy_axi_out_rret`) | 19,114 and its RAM macros | 158 x 158 um | CTS met setup (worst +0.09 ps before routing); detailed routing had not finished when this release was cut, so no routed figures |

A trial of the flow on `tdy_dpc`, on the RTL and SDC before this release's
changes, went through routing with no DRC violation and met setup and hold
at both corners (234 cells, worst setup +1,967 ps and hold +7.9 ps at WC).
Every other unit of the layout build is not laid out yet.

### Coverage

`make coverage` rebuilds the unit testbenches and both top-level models in
`build/cov` with Verilator line, toggle and functional coverage, runs every
unit test and every top-level test (seed 1), merges the data with
`verilator_coverage` and writes lcov files per type and `report.txt`.
`make coverage-report` merges and reports the data already in `build/cov`,
taking the top-level tests that have finished. The functional cover points
are SVA cover statements in the bind files of `dv/cover`, compiled into the
coverage builds only; `doc/testbench.rst` lists them and says how units and
branches are counted.

One `make coverage JOBS=4` run was made on the RTL and tests before this
release's review fixes. Every unit test wrote its data, but the two
top-level coverage models were not finished compiling for this release, so
the table comes from the unit tests alone (`make coverage-report`) and no
functional cover point has been counted yet, because the bind files are
compiled into the top-level models only. Verilator places line points on
part of the statements only (17 lines in `tdy_dpc`), so the line counts are
those of its points, not of the source lines.

| Unit | Lines | Hit | Line % | Branch arms | Hit | Branch % |
|---|---|---|---|---|---|---|
| macro models | 9 | 9 | 100.0 % | 0 | 0 | - |
| `tdy_axi_mst` | 13 | 13 | 100.0 % | 3 | 3 | 100.0 % |
| `tdy_axi_out` | 474 | 468 | 98.7 % | 58 | 58 | 100.0 % |
| `tdy_cfg` | 184 | 177 | 96.2 % | 448 | 287 | 64.1 % |
| `tdy_cpl` | 79 | 76 | 96.2 % | 13 | 11 | 84.6 % |
| `tdy_crc16` | 17 | 3 | 17.6 % | 0 | 0 | - |
| `tdy_crc32` | 45 | 17 | 37.8 % | 5 | 5 | 100.0 % |
| `tdy_dll` | 179 | 179 | 100.0 % | 74 | 74 | 100.0 % |
| `tdy_dpc` | 17 | 11 | 64.7 % | 6 | 0 | 0.0 % |
| `tdy_ecrc_gen` | 30 | 30 | 100.0 % | 3 | 3 | 100.0 % |
| `tdy_err` | 55 | 52 | 94.5 % | 9 | 7 | 77.8 % |
| `tdy_fifo` | 4 | 4 | 100.0 % | 41 | 41 | 100.0 % |
| `tdy_id_list` | 4 | 4 | 100.0 % | 2 | 2 | 100.0 % |
| `tdy_inb` | 256 | 246 | 96.1 % | 43 | 39 | 90.7 % |
| `tdy_inb_chk` | 157 | 139 | 88.5 % | 59 | 45 | 76.3 % |
| `tdy_msg` | 136 | 136 | 100.0 % | 66 | 44 | 66.7 % |
| `tdy_ord_rx` | 75 | 73 | 97.3 % | 108 | 75 | 69.4 % |
| `tdy_ord_tx` | 147 | 147 | 100.0 % | 21 | 20 | 95.2 % |
| `tdy_p2p` | 212 | 212 | 100.0 % | 41 | 39 | 95.1 % |
| `tdy_ram_1p` | 2 | 2 | 100.0 % | 0 | 0 | - |
| `tdy_ram_1r1w` | 2 | 2 | 100.0 % | 0 | 0 | - |
| `tdy_regs` | 179 | 171 | 95.5 % | 180 | 174 | 96.7 % |
| `tdy_rxq` | 99 | 91 | 91.9 % | 9 | 9 | 100.0 % |
| `tdy_tag` | 198 | 197 | 99.5 % | 28 | 27 | 96.4 % |
| `tdy_tx_merge` | 23 | 23 | 100.0 % | 3 | 3 | 100.0 % |
| all units | 2,596 | 2,482 | 95.6 % | 1,220 | 966 | 79.2 % |

Units with no row (`tdy_port`, `tdy_rc`) are exercised by the top-level
tests only, and `tdy_pkg` has no points. The RAM macro models are the
behavioural models of the ASAP7 macros. Units below 90 % of lines, from the unit data:

- `tdy_crc16` (17.6 %) and `tdy_crc32` (37.8 %): the unhit lines are the
  functions that build the XOR matrices and the seed (`remainder`,
  `data_matrix`, `zero_advance`, `zero_retreat`, `shift_matrix`), which
  Verilator evaluates at elaboration, never in simulation.
- `tdy_dpc` (64.7 %): the six case arms of `reason_rank` (lines 45 to 50)
  show no hits although the function runs (its first line has 98). Verilator
  appears to replace the case by a table; not analysed further.
- `tdy_inb_chk` (88.5 %): the rx unit test sets one MPS and one MRRS, so the
  other decode arms of `tdy_inb_chk_dec` (lines 108 to 124) stay unhit, and
  it sends no PM_PME, PME_TO_Ack, PME_Turn_Off, Unlock or error messages
  (lines 166 to 186) and no peer request to a port that is down
  (`tdy_inb_chk` line 465). The top-level tests send all of these.

## Measured results

Figures from the runs named in the last column, seed 1, on this release.
Targets are the customer's acceptance figures. Link TLP capacity is
16 GT/s x 4 x 128/130 / 8 = 7.877 GB/s, 24.6 bytes per 320 MHz cycle.

| Figure | Target | Measured | Run |
|---|---|---|---|
| Containment after ERR_FATAL and after link loss: inbound TLPs sent after the trigger that reach AXI | none | 0 of 205 and 0 of 210 | `make tb-test` (`dpc_fatal`, `dpc_linkdown`) |
| Containment: 64 outstanding outbound reads of the failing port answered | exactly one AXI error response each within 4,000 cycles | 64 of 64, the last 80 and 72 cycles after the trigger | `make tb-test` (`dpc_fatal`, `dpc_linkdown`) |
| Containment: throughput of the other three ports against a run without the failure, worst port | at least 95 % | 100.4 % and 100.5 % over a workload of about 4,500 cycles (reduced build 99.2 and 99.2 %); 97.7 % and 96.9 % over about 2,200 cycles (reduced build 97.6 % and 95.5 %); seeds 1 to 5 of the short tests 94.7 % to 100.3 %, missed once (reduced build, `dpc_linkdown_short`, seed 5) | `make tb-test` (`dpc_fatal`, `dpc_linkdown`, `dpc_fatal_short`, `dpc_linkdown_short`), seeds 2 to 5 with `+seed=N` |
| Containment: configuration reads of the endpoint after release and retrain | succeed | 4 of 4 in both tests | `make tb-test` (`dpc_fatal`, `dpc_linkdown`) |
| Inbound 256-byte MemWr on all four ports, 200-cycle AXI write latency | at least 90 % of link TLP capacity per port | 99.9 to 100.2 % (counted in whole bursts over a 4,000-cycle window) | `make tb-test` (`dma_wr_tput`) |
| Inbound 512-byte MemRd (MRRS 512) on all four ports, MPS 256, 300-cycle AXI read latency | at least 85 % of link TLP capacity per port | 97.9 to 98.2 % | `make tb-test` (`dma_rd_tput`) |
| Goodput with 1 TLP in 500 corrupted each way and DLLPs dropped, inbound writes and reads on all four ports | at least 85 % of the error-free rate | 93.8 % (reduced build 94.3 %) | `make tb-test` (`dma_link_err`) |
| Goodput with the same errors, outbound traffic on ports 0 and 1 | at least 85 % of the error-free rate | 95.8 % (reduced build 93.7 %) | `make tb-test` (`link_err`) |
| Every TLP delivered once and in order under link errors, and under replays into full receive regions | exactly once, in order, no error logged | holds | `make tb-test` (`link_err`, `dma_link_err`, `dma_rx_full`), `make unit-dll` |
| Outstanding requests answered after a link loss mid-traffic | exactly one response each | 425 cycles after the loss, 384 as UR | `make tb-test` (`link_loss`) |
| Enumeration of a switch with three endpoints | same bus numbers and BARs as cocotbext-pcie | identical | `make tb-test` (`enum`) |
| Peer posted writes, 256 bytes, between ports | none given | 99.3 to 99.9 % of link TLP capacity at each target | `make tb-test` (`p2p_tput`) |
| Peer write without RO behind a host write whose B is delayed (review S1) | not seen at the target before that B | arrives 67 cycles after the B; with RO it may pass and does | `make tb-test` (`p2p_s1`) |
| Peer reads queued at a port that is then contained (review R8) | exactly one completion each | 90 of 90 refused reads answered (UR, and CA with CPL_CA set), none left without a completion | `make tb-test` (`p2p_r8`) |
| Inbound write path, two ports on one manager, 256-byte MemWr offered at 95 % of link capacity, 200-cycle write latency | at least 90 % | 95.1 % on both ports (all offered) | `make unit-inb` |
| Data link layer transmit, back-to-back 256-byte MemWr | no bubbles beyond DLLPs | 99 % of MAC-ready cycles | `make unit-dll_self` |
| Transmit queues, back-to-back 256-byte MemWr | one beat per cycle | 216 beats in 216 cycles | `make unit-ord_tx` |
| ECRC generation, 200 back-to-back TLPs of random length with GEN_EN set | one beat per cycle, no bubble beyond the digest beats | 1,014 beats in 1,014 cycles (957 beats in, 57 digest beats) | `make unit-ecrc` |
| Replay protocol model check (window 3, sequence modulus 8) | no error, progress | holds, 2.8 M states | `make model` |
| Tag exclusivity, 4 entries | no tag outstanding twice, one answer per request | proved (k-induction) | `make formal` |
| Containment fence, 8 buffer lines | no TLP committed or passed to `tdy_ord_rx` from the trigger until release | proved (k-induction) | `make formal` |
| Receive and transmit ordering rules, 4-bit stamps and 4 scoreboard slots, 2 headers per transmit queue | no NP or CPL without RO or IDO before every earlier posted TLP retired (receive) or granted (transmit), posted never held, MSI after the B of every earlier write | proved (`abc pdr`), 7 properties | `make formal` |
| Completions of inbound reads across link losses (AXI read latency 1,500 to 9,000 cycles, four link losses and one containment) | none of an earlier link leaves on a later one, every new read answered once | holds, seeds 1 to 3, both builds | `make tb-test` (`dma_rd_epoch`) |
| Peer reads at a target whose link drops, queued, on the wire or unacknowledged (14 events) | exactly one completion for every read the partner had not acknowledged | 256 answered by the block, 4 by the target, none twice | `make tb-test` (`p2p_rd_linkdown`, `meet_peer_ack`) |
| Outbound reads of the other ports while port 1 stops answering, containment off | at least 95 % of their baseline | 9.4 to 9.5 % (missed, see known issues); port 1 alone keeps 64 tags busy | `make tb-test` (`rd_tracker_share`) |
| Inbound reads with 10-bit tags, MRRS 512 on all four ports | as with 8-bit tags | all 768 tags 100h to 3FFh completed, 97.9 to 98.2 % of link capacity | `make tb-test` (`dma_rd_tag10`, `dma_rd_tput_tag10`) |
| Flop bits of the full build after `proc` and memory mapping | none given | 386,714 (421,143 before this release's area changes) | `make flops` |
| One-line RTL faults (deliberate test bugs) caught by their unit tests | every row killed or proved equivalent, at most 2 waived | 48 rows, 48 killed, none waived (rows whose lines moved in this release followed by their text) | `make mutants` |
| Timing at 320 MHz, ASAP7 slow corner, after synthesis of the full block (no wires), RTL before the peer router and ECRC stage | no negative setup slack | WNS -181 ps on 8 reset endpoints through the unbuffered reset net (missed); with the reset net ideal, no failing endpoint and worst slack +1,149 ps | `make synth`, then `make synth-sta` |
| Whole CI run from a fresh clone (`lint`, `elab`, `test`, `formal`, `mutants`) | 20 minutes on 8 cores | 30.6 minutes (1,838 s) on 8 cores with two layout runs beside it (missed) | `bash .ci/run` |

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness
found by a test, a model or by reading the design.

Not built or not run:
- The mutant table has 48 rows, not one row per 100 lines of RTL (about 210), and rows have not been drawn for the files added in this release (`tdy_port_*`, `tdy_dll_peer`, `tdy_fifo_ram`, `tdy_p2p_skid`). `make mutants-top` exists but has not been run.
- `make regress SEEDS=20` exists but has not been run; every top-level test runs with seed 1 in `make test`, and only the tests named in `doc/testbench.rst` were run with more seeds.
- `make synth` has not been run on this release's RTL (see Synthesis and timing).
- `make pnr` has laid out only the units in the Layout table; the other units of the layout build are not laid out yet.
- The synthesized netlist is not simulated: no top-level test runs on it, and its leaving reset with known control outputs from X in Icarus is not checked.
Missed or unmeasured targets:
- Containment throughput of the other ports over the 2,200-cycle workload: seed 5 of `dpc_linkdown_short` in the reduced build gives 94.7 % against 95 %. The other 19 runs of seeds 1 to 5 of `dpc_fatal_short` and `dpc_linkdown_short` on both builds give 95.3 % to 100.3 %, and `dpc_fatal` and `dpc_linkdown` (4,500 cycles) at least 99.2 % on both builds. The 94.7 % that `dpc_fatal_short` gave with seed 1 in the reduced build came from the testbench: the host memory model drew every port's latencies and ready cycles from one random stream, so the healthy ports met other latencies in the failure run than in the baseline. In the trace of that run the inbound writes of port 3 ended 32 cycles and its last read request 120 cycles later than in the baseline; with a random stream per port, restarted at the start of each workload, the same run gives 97.6 %. The 2,200-cycle measure cannot show the 95 % target on its own: with a local change, not kept, that ran the baseline a second time in place of the failure run, the worst healthy port of `dpc_fatal_short` in the reduced build kept 94.7, 94.1, 96.2, 96.6 and 94.8 % (seeds 1 to 5) without any failure. In those runs the second workload is the slower one, and the trace shows why: the inbound write streams are paced by the posted-credit loop, and the 128-cycle UpdateFC timer meets the start of the second workload at another phase, so fewer credits come back early (in the seed 1 trace of `dpc_fatal_short` before the per-port streams, port 2 got 9 UpdateFC-P DLLPs in the first 1,300 cycles of the failure run against 13 in the baseline). Giving the link model, endpoints and CPU driver random streams of their own as well left the same spread (94.2 to 96.7 % for `dpc_linkdown_short`, seeds 1 and 5) and was not kept. The 4,500-cycle tests give 99.2 % or more.
- 320 MHz at the ASAP7 slow corner: the peer router, the ECRC stage and the new read-return stages are not yet timed, because the one full run took about two hours and started before they existed. On the earlier RTL, `make synth` of the full block meets the clock on every data path (worst slack +1,149 ps), but eight synchronous-reset endpoints in `tdy_ord_rx` fail by up to 181 ps because the reset net has no buffer tree before layout. The SDC now times that net as ideal, and the layout must time the built tree. The timing has no wire delays.
- The CI run took 30.6 minutes (1,838 s) on 8 cores against the 20-minute target, measured with `bash .ci/run` on a fresh clone while two layout runs took six of the cores. Most of it is the Verilator builds of the two top-level models (17 minutes each under that load); the 170 top-level runs, their trace checks, the 14 formal tasks and the 48 mutants run in parallel behind them. A machine with 2 cores will need roughly three to four times as long, inside the 120-minute limit.
- The containment figures come from seed 1 (seeds 2 to 5 of `dpc_fatal` and `dpc_linkdown` also pass on the full build). The 64 reads of the acceptance tests are one line each, so the R-channel part of the 4,000-cycle bound is exercised with 64 beats, not with the 512 beats of 512-byte reads.
- Link-error goodput of outbound traffic (`link_err`) is measured with two ports loaded, because four loaded ports exceed the AXI subordinate; the inbound test (`dma_link_err`) loads all four ports.

- Coverage of the top-level suite is not measured: the one `make coverage` run lost both top-level model compiles to SIGTERM from outside the run, and the coverage models (about 290 C++ files each, the largest taking about 3 minutes to compile) could not be finished in time, so the line figures come from the unit tests only and no functional cover point of `dv/cover` has been counted, hit or unhit. Units below 90 % of lines in that data: `tdy_crc16`, `tdy_crc32`, `tdy_dpc` and `tdy_inb_chk` (reasons under Coverage).
- The functional cover points state only what the signals show: a DLLP lost on the wire is covered through the DLLPs discarded for their CRC and the replay timer, the transmit queues have no IDO rule and so no transmit IDO point, and the completion after a timeout is any unexpected completion on a port that has had a timeout.

Known failing tests (`TB_KNOWN_FAIL` in `dv/tb.mk`, run by `make tb-test` on both builds, not failing the run):
- `dpc_fatal_short` and `dpc_linkdown_short`: both pass with seed 1 on both builds, but `dpc_linkdown_short` with seed 5 in the reduced build keeps 94.7 % of the baseline throughput against 95 %, so the pair stays listed until seeds 1 to 5 pass on both builds.
- `rd_tracker_share` (both builds, seed 1): with containment off, a port whose device stops answering reads fills its 64 tags and its limit of 96 read splits, and the reads past the limit are answered SLVERR without holding AR. They share IDs 41h to 44h with the held reads, so they keep their entries until those reads time out, and after about 48 of them the entries for reads without a TLP are full. 152 of the 256 reads to the port are then taken on AR, AR waits for every port until the port's completion timeout, and the other ports keep 9.4 to 9.5 % of their baseline read throughput against 95 %.
Weaknesses:
- Outbound reads are split at the smaller of MRRS and 512 bytes, and the read tracker has 240 read entries (16 indexes are non-posted write slots) instead of 256.
- A port holds at most 96 read tracker entries (one per split), and each port keeps 32 that no other port can take. A read burst that would take its port past 96 is answered SLVERR at once without a TLP. A burst within its limit that lacks shared entries waits at the splitter, and AR waits behind it for every port, for up to the port's transmit stall limit (then SLVERR); with the limit at 0 it waits for entries. Refused reads that share an ID with reads held by a port that stopped answering keep their entries until those reads end, and once they fill the entries left for reads without a TLP (16 reserved plus the shared ones left, 32 with one port at its limit), AR waits for every port until the earliest of those held reads ends, at the latest at that port's completion timeout.
- With containment off, a port whose partner stops returning credits stalls again after each stall flush, so writes to the other ports can pause for up to the stall limit once per stall.
- A transmit stall without containment answers the flushed requests as UR (mapped by the UR response mode), not SLVERR.
- Hot-plug at the top level (`hp_events`, `hp_surprise`, `hp_edges`, `hp_reinsert`, `hp_w1c_race`, `hp_switch_insert`) runs with seed 1 in the regular run. `hp_w1c_race` places the event relative to the W1C with paths it measures on an idle subordinate, so a W1C under traffic is not placed to the cycle.
- Advertised posted credits (22 headers, 336 data) are sized for 256-byte writes at 90 % of the link with 40 cycles of link latency each way and leave no margin at the worst UpdateFC phase; a longer link latency is not measured.
- The receive completion region counts completions of the port's own outbound requests only (at most 4 outstanding configuration or I/O writes per port); completions of peer reads forwarded to the port are outside its bound.
- A peer write without RO waits at the P head of `tdy_ord_rx` until every earlier posted TLP of the port has retired, earlier peer writes included, so back-to-back peer writes could leave a gap of about two cycles. Measured with 256-byte peer writes (`p2p_tput`) the targets still reach 99.3 to 99.9 % of link capacity.
- With MAX_BURST 0 or 1 (64 or 128-byte bursts) each staging slot holds a short burst, so posted-write throughput falls below the target; the target assumes MAX_BURST 2 or 3.
- The translation of an inbound window is added to address bits 63:12 only, which relies on the register clamp of SIZE_LOG2 to at least 12.
- A port has one interrupt write outstanding at a time, so MSIs of one port are delivered at about one per AXI write latency; no MSI rate is specified or measured.
- A removal whose link loss comes before the presence detect change logs a surprise down (fatal by default, so it can trigger containment). The platform then masks SURPRISE_DOWN for that slot. `i_slot_present` is taken without a synchronizer and must be synchronous and debounced.
- The ECRC stage adds 4 cycles to the transmit latency of every TLP in the full build, with or without GEN_EN.
- The root port's own INTA (MSI off) shares pin A of `o_intx` with the INTA wire of the link, so pin A can be high while the link is down.
- `tdy_p2p` holds a peer read or completion until every earlier peer posted write of its source has left, whatever the write's target, and a waiting read holds the later reads of its source to every target. A posted write queue that drains slowly therefore slows the source's peer reads to the other ports too.
- `tdy_p2p` holds 26 reported peer reads per target, sized for eight queued reads, sixteen granted or held unacknowledged by `tdy_dll` (`PEER_READS`) and two handed before the first report arrives. A larger report count would overflow it (`a_held_no_overflow`); the unit test reports 24 in one burst, so the two reads handed late are not combined with a full link layer there.
- A peer read whose completion goes on to its requester before its Ack is kept out of the link-loss report (`tdy_dll` unit tests `peer_answered` and `peer_answered_random`, in which the testbench stands in for `tdy_port_rx`). No top-level test loses the link between a device's completion and its Ack, so the flag from `tdy_port_rx` rests on reading the receive ordering.
- `tdy_dll` holds at most sixteen unacknowledged peer reads per port, so a target whose partner acknowledges slowly holds further peer reads at its NP queue head, and the host's NP requests behind them wait too. No peer read rate is specified or measured.
- The rule that a completion to the CPU waits for the B of earlier inbound writes is checked through host memory contents in the producer and consumer tests and in `dma_cpl_ro_pass` only.
- At most 255 TLPs are unacknowledged with the 16 KB replay buffer.
- The write mask of the ASAP7 register-file macros is assumed active high; the Liberty files do not say.
- The request queue of the completion builder of the inbound read path is 32 deep, so a port keeps 128 AXI reads outstanding only when its requests are split into several bursts; requests of one burst each stop at about 34 outstanding. `dma_rd_tput` (512-byte requests at MPS 256) is not limited by it.
- `tdy_dll_peer` keeps the whole 128-bit header of each of its sixteen unacknowledged peer reads, although the report needs only the fields of a peer read record (about 4,700 flop bits over four ports). The stamp rings of `tdy_rxq` repeat stamps that its descriptor queues already hold.
- The Vendor ID and Device ID of the root port headers (1D7Ch, 0400h) are placeholders. The link-layer timer defaults come from the usual latency formula, not from the base specification's tables.
- The 64-to-1 tag table lookup in `tdy_cpl`, the transmit-ready decision in `tdy_dll_tx` and the read-return pick of `tdy_axi_out` are timed in the full run with at least +1,149 ps before wires (see Synthesis and timing). The worst of them, from the current entry of the read return through the round-robin pick and the tracker lookup of `tdy_axi_out_rd` back to `id_r`, has about 38 cell levels, so it is the first to need a register stage if the wires of the layout take that margin.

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
