# Tody-RC

Tody-RC is a PCI Express 4.0 root complex IP block in SystemVerilog: four x4
root ports at 16 GT/s behind their MACs, a 512-bit AXI4 subordinate for CPU
MMIO and ECAM, two 512-bit AXI4 managers for device DMA and MSI, and APB
registers. The block runs on one clock (320 MHz in the ASAP7 reference flow)
and ends at each port's MAC.

This release carries the outbound path end to end (CPU access, TLP through a
port and its data link layer, completion back on AXI) and the receive path up
to the completion unit. The inbound DMA path, peer-to-peer, containment
release and messages are specified but not built; see the known issues.

## Block diagram

```
                 AXI4 subordinate (MMIO, ECAM)                    APB
                              |                                    |
                        tdy_axi_out  <-- windows, bridges --   tdy_regs
                              |                                    |
  +---------------------------+------------------------------------+---+
  | tdy_port x4                                                        |
  |  TX  tdy_axi_out -> tdy_tag (NP) -> tdy_ord_tx -> tdy_dll -> MAC    |
  |  RX  MAC -> tdy_dll -> tdy_inb_chk -> tdy_rxq -> tdy_ord_rx         |
  |         -> tdy_cpl -> completion buffer -> tdy_axi_out (R)         |
  |  tdy_cfg (Type 1 header)  tdy_err (AER-style logging)              |
  +--------------------------------------------------------------------+
        AXI4 managers 0 and 1 (held idle in this release)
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
- Per port: data link layer with LCRC, 16 KB replay buffer, ACK/NAK with the
  window rule from ACKD_SEQ, replay timer and rollover, flow-control
  initialisation and UpdateFC. The replay protocol and the transmit pipeline
  are model-checked with rumur.
- Per port: receive check stage (malformed, poisoned, ECRC, UR, error
  messages, route class) acting only on TLPs the link layer accepts, a 16 KB
  receive buffer that writes only into free lines, receive ordering, and the
  containment fence with its local trigger.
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
| `make synth` | Yosys synthesis of the full build at full buffer sizes with the ASAP7 cells and RAM macros, then OpenSTA at the slow corner, writing `build/synth/report.txt` (outside CI, see the known issues for its run time) |
| `bash .ci/run` | the CI run: installs what it needs, then `make ci` |

The test command is `make ci`, which runs `lint`, `elab`, `test`, `formal`
and `mutants`.

## Measured results

Figures from the runs named in the last column, seed 1, on this release.
Targets are the customer's acceptance figures.

| Figure | Target | Measured | Run |
|---|---|---|---|
| Goodput with 1 TLP in 500 corrupted each way and DLLPs dropped, ports 0 and 1 loaded | at least 85 % of the error-free rate | 92.0 % | `make tb-test` (`link_err`) |
| Every TLP delivered once and in order under link errors | exactly once, in order | holds | `make tb-test` (`link_err`), `make unit-dll` |
| Outstanding requests answered after a link loss mid-traffic | exactly one response each | 461 cycles after the loss, 384 as UR | `make tb-test` (`link_loss`) |
| Enumeration of a switch with three endpoints | same bus numbers and BARs as cocotbext-pcie | identical | `make tb-test` (`enum`) |
| Data link layer transmit, back-to-back 256-byte MemWr | no bubbles beyond DLLPs | 99 % of MAC-ready cycles | `make unit-dll_self` |
| Transmit queues, back-to-back 256-byte MemWr | one beat per cycle | 216 beats in 216 cycles | `make unit-ord_tx` |
| Replay protocol model check (window 3, sequence modulus 8) | no error, progress | holds, 2.8 M states | `make model` |
| Tag exclusivity, 4 entries | no tag outstanding twice, one answer per request | holds to depth 20 (bounded) | `make formal` |
| One-line RTL faults (deliberate test bugs) caught by their unit tests | 30 of 30, at most 2 waived | 30 killed, none waived | `make mutants` |
| Timing at 320 MHz, ASAP7 slow corner, after synthesis | no negative setup slack | not measured, the first run did not finish | `make synth` |

Not measured in this release: posted-write throughput (90 %) and read
throughput (85 %) at the ports, the containment acceptance test, and timing at
320 MHz. The first three need units that are not built, and the first
`make synth` run did not finish; see the known issues.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness
found by a test, a model or by reading the design.

Not built:
- Inbound DMA path (`tdy_inb` host writes and reads, `tdy_axi_mst`): both AXI managers are held idle from registers, and inbound memory requests from devices are consumed and dropped at the receive ordering stage.
- Inbound non-posted requests that need a UR completion (or any completion) get none, because the completion source is part of the inbound path.
- Peer-to-peer routing and ACS (`tdy_p2p`): peer-routed TLPs are consumed and dropped. The holds for peer writes (review case S1) exist in `tdy_ord_rx` but have no traffic.
- Containment (`tdy_dpc`): the inbound fence closes at the first triggering TLP (when the DPC trigger is enabled; it resets to off), and new requests for a fenced port get SLVERR, but the link is not disabled, outstanding requests are not flushed with SLVERR, and nothing releases the fence short of a block reset. DPC status reads zero.
- Messages (`tdy_msg`): MSI delivery, INTx (`o_intx` is driven 0 from a register), PME, PM_Active_State_Nak and Set_Slot_Power_Limit. The MSI hold rule (review case S5) exists in `tdy_ord_rx` without traffic.
- ECRC generation on transmit (checking on receive is built). The hot-plug interrupt (slot status bits are built).
- `make pnr` and `make coverage` targets. The layout build with 4 KB buffers is not defined and stops in `tdy_rxq`'s elaboration check, because the default credits do not fit 64 lines.

Missed or unmeasured targets:
- Posted-write and read throughput at the ports, and the containment acceptance test: not measured (inbound path and containment not built).
- 320 MHz at the ASAP7 slow corner: not measured. The first `make synth` run of the full block had not finished after two hours on a shared 8-core machine, with Yosys at about 4 GB. Nearly all of that time goes into the generic optimisation and the ABC cell mapping of the flattened design.
- Link-error goodput is measured with two ports loaded, below link saturation, because four loaded ports exceed the AXI channels.
- The tag proof is bounded (depth 20); the unbounded proof did not finish. Ordering and fence proofs are not written.
- The CI run takes longer than the ten-minute aim: 26 minutes on 8 cores, mostly Verilator builds of the unit and top-level models and the mutant runs.

Weaknesses:
- Outbound reads are split at the smaller of MRRS and 512 bytes, and the read tracker has 240 read entries (16 indexes are non-posted write slots) instead of 256.
- The receive completion region (128 lines) can be exceeded in a worst case of one 4 KB read completed in 64-byte pieces plus 63 outstanding configuration writes (191 lines), which would log a receiver overflow.
- Advertised posted credits (32 headers, 256 data) may limit inbound write throughput near 90 % of the link; not measured.
- After a link loss the receive buffer drains committed TLPs without returning credits. A retrain shorter than the drain (up to about 256 cycles) would return credits for old TLPs to the new link.
- The data link layer advances NEXT_TRANSMIT_SEQ when a TLP is accepted, a few cycles before it leaves, so a forged ACK for a TLP still in the pipeline counts as valid. At most 255 TLPs are unacknowledged with the 16 KB replay buffer.
- The write mask of the ASAP7 register-file macros is assumed active high; the Liberty files do not say.
- The Vendor ID and Device ID of the root port headers (1D7Ch, 0400h) are placeholders. The link-layer timer defaults come from the usual latency formula, not from the base specification's tables.
- The receive regions are not filled from the top level (review findings R3 and R4 are covered by unit tests only), because no inbound traffic exists yet.
- Paths of the full block are untimed until `make synth` completes, and some are likely long: the 64-to-1 tag table lookup in `tdy_cpl`, the transmit-ready decision in `tdy_dll_tx`. The CRC engines and the round robins of `tdy_axi_out` were bit-serial chains and are now trees of logarithmic depth.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, MAC beat format, AXI responses and ordering, meeting points, resets, registers |
| `doc/overview.rst` | units, build options, link-down and containment sequences |
| `doc/outbound.rst`, `doc/completions.rst` | outbound path, tags and completions |
| `doc/link_layer.rst`, `doc/replay_model.rst` | data link layer and its model check |
| `doc/inbound.rst`, `doc/transmit.rst` | receive path and transmit queues |
| `doc/errors.rst`, `doc/config_space.rst`, `doc/registers.rst` | errors, root port header, register map |
| `doc/memories.rst` | RAM wrappers and their ASAP7 macros |
| `doc/inbound_dma.rst`, `doc/peer.rst`, `doc/containment.rst`, `doc/messages.rst` | units specified and not built yet |
| `doc/testbench.rst` | test plan and test states |
| `doc/design_review.rst` | design review findings and the tests that cover them |
