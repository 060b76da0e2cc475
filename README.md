# Tody-RC

Tody-RC is a PCI Express 4.0 root complex IP block in SystemVerilog: four x4
root ports at 16 GT/s behind their MACs, a 512-bit AXI4 subordinate for CPU
MMIO and ECAM, two 512-bit AXI4 managers for device DMA and MSI, and APB
registers. The block runs on one clock (320 MHz in the ASAP7 reference flow)
and ends at each port's MAC.

This release carries the outbound path end to end (CPU access, TLP through a
This release carries the outbound path end to end (CPU access, TLP through a
port and its data link layer, completion back on AXI), the receive path up to
the completion unit, the inbound DMA path from the receive ordering stage to
the two AXI managers, and the message unit. Peer-to-peer and containment
release are specified but not built; see the known issues.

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
  |         -> tdy_inb (host writes, reads) -> completions to tdy_ord_tx|
  |  tdy_cfg (Type 1 header)  tdy_err (AER-style logging)              |
  |  tdy_msg (MSI capture, INTx, PME, messages sent, root-port MSI)    |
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
- Per port: inbound host writes with window translation, WSTRB from the byte
  enables, bursts cut at 4 KB and at MAX_BURST, each burst staged whole in a
  1 KB staging buffer before its AW, one AWID per port, a 64-entry FIFO of
  issued bursts that retires each posted write into the receive ordering
  scoreboard at its last B, strict write-ordering mode, completer-abort and
  window-miss logging with the TLP header, and discarding at link down.
- Per port: inbound host reads into an 8 KB read-return buffer with 128 read
  slots, completions at MPS and RCB, UR completions.
- Two AXI managers (`tdy_axi_mst`), each shared by a port pair with
  work-conserving round robin on AW and AR, W in AW order, and B and R routed
  by ID bit 7.
- AER-style error status, masks, severity, header log, root error reporting
  and `o_ras_irq`. APB register bank with a C header, `include/tdy_rc_regs.h`.
- Per port: message unit with MSI and MSI-X capture from the MSI window,
  ordered behind the B of every earlier posted write and reported to the
  receive ordering on AW (or B in strict mode), INTx virtual wires, root PME
  status with PME Pending, PME_Turn_Off with acknowledge timeout,
  PM_Active_State_Nak, Set_Slot_Power_Limit, and the root port's own MSI
  (mask and pending bit) or INTA for hot-plug, PME, error and containment
  events. Tested by its unit testbench (`make unit-msg`).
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
| Inbound write path, two ports on one manager, 256-byte MemWr offered at 95 % of link TLP capacity, 200-cycle write latency, MAX_BURST 256 and 512 bytes | at least 90 % | 95.1 % on both ports (all offered) | `make unit-inb` (`throughput_burst256`, `throughput_burst512`) |
| Replay protocol model check (window 3, sequence modulus 8) | no error, progress | holds, 2.8 M states | `make model` |
| Tag exclusivity, 4 entries | no tag outstanding twice, one answer per request | holds to depth 20 (bounded) | `make formal` |
| One-line RTL faults (deliberate test bugs) caught by their unit tests | 30 of 30, at most 2 waived | 42 rows, 42 killed, none waived | `make mutants` |

Not measured in this release: posted-write throughput (90 %) and read
throughput (85 %) at the ports of the whole block, the containment acceptance
test, and timing at 320 MHz. The posted-write figure above comes from the
write path's unit testbench, not from traffic over the links; see the known
issues.

The mutant figure joins two runs. Rows 31 to 42 (the inbound, AXI manager,
containment and message units) were run on this release, and rows 1 to 30
were last run before those units were merged.

## Known issues

Each line is a missing feature, a missed or unmeasured target, or a weakness
found by a test, a model or by reading the design.

Not built:
- The containment inputs of `tdy_inb` and `tdy_msg` (and the containment interrupt of `tdy_msg`) are tied low in `tdy_port` until `tdy_dpc` drives them.
- Peer-to-peer routing and ACS (`tdy_p2p`): peer-routed TLPs are consumed and dropped. The holds for peer writes (review case S1) exist in `tdy_ord_rx` but have no traffic.
- Containment (`tdy_dpc`): the inbound fence closes at the first triggering TLP (when the DPC trigger is enabled; it resets to off), and new requests for a fenced port get SLVERR, but the link is not disabled, outstanding requests are not flushed with SLVERR, and nothing releases the fence short of a block reset. DPC status reads zero.
- No top-level test sends MSIs, INTx or PM messages yet, and none reads Root Status or PM_CTL; `tdy_msg` is tested by its unit testbench and the wiring in `tdy_port` only by lint, elaboration and the existing top-level tests.
- ECRC generation on transmit (checking on receive is built).
- `make synth`, `make pnr` and `make coverage` targets. The layout build with 4 KB buffers is not defined and stops in `tdy_rxq`'s elaboration check, because the default credits do not fit 64 lines.

Missed or unmeasured targets:
- Posted-write and read throughput at the ports of the whole block: not measured over the links yet. The containment acceptance test: not measured (containment not built).
- 320 MHz at the ASAP7 slow corner: not measured; no synthesis of the whole block was run.
- Link-error goodput is measured with two ports loaded, below link saturation, because four loaded ports exceed the AXI channels.
- The tag proof is bounded (depth 20); the unbounded proof did not finish. Ordering and fence proofs are not written.
- The CI run takes longer than the ten-minute aim: 26 minutes on 8 cores, mostly Verilator builds of the unit and top-level models and the mutant runs.

Known failing tests (`TB_KNOWN_FAIL` in `dv/tb.mk`, run by `make tb-test` on both builds):
- `dma_split`, `dma_malformed`, `dma_ur_ca`, `dma_wr_tput`, `dma_rd_tput`, `dma_wr_pass_rd`, `dma_prodcons`, `dma_prodcons_ro`, `dma_prodcons_ido`, `dma_strict`, `dma_link_err`, `dma_rx_full`, `dma_reset`, `dma_random`: the inbound path is not connected to the AXI managers in this release, so no inbound request reaches AXI, no completion returns to an endpoint and the transaction-layer errors of inbound requests are not all logged.

Weaknesses:
- Outbound reads are split at the smaller of MRRS and 512 bytes, and the read tracker has 240 read entries (16 indexes are non-posted write slots) instead of 256.
- The receive completion region (128 lines) can be exceeded in a worst case of one 4 KB read completed in 64-byte pieces plus 63 outstanding configuration writes (191 lines), which would log a receiver overflow.
- Advertised posted credits (32 headers, 256 data) may limit inbound write throughput near 90 % of the link; not measured.
- After a link loss the receive buffer drains committed TLPs without returning credits. A retrain shorter than the drain (up to about 256 cycles) would return credits for old TLPs to the new link.
- The data link layer advances NEXT_TRANSMIT_SEQ when a TLP is accepted, a few cycles before it leaves, so a forged ACK for a TLP still in the pipeline counts as valid. At most 255 TLPs are unacknowledged with the 16 KB replay buffer.
- The write mask of the ASAP7 register-file macros is assumed active high; the Liberty files do not say.
- The Vendor ID and Device ID of the root port headers (1D7Ch, 0400h) are placeholders. The link-layer timer defaults come from the usual latency formula, not from the base specification's tables.
- The receive regions are not filled from the top level (review findings R3 and R4 are covered by unit tests only).
- With MAX_BURST 0 or 1 (64 or 128-byte bursts) each staging slot holds a short burst and a port offers at most one AW every two cycles, so posted-write throughput falls below the target; the target assumes MAX_BURST 2 or 3.
- When the write and read paths of one port log errors in two cycles running, the header of one event can be lost (its status bits are kept). Only the first error of a port logs its header.
- The translation of an inbound window is added to the address bits 63:12 only, which relies on the register clamp of SIZE_LOG2 to at least 12.
- Many paths are untimed and some are likely long: the 240-entry round robin in the read return, the 64-to-1 tag table lookup in `tdy_cpl`, the transmit-ready decision in `tdy_dll_tx`.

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
| `doc/inbound_dma.rst` | inbound DMA writes and reads, AXI managers |
| `doc/messages.rst` | message unit |
| `doc/peer.rst`, `doc/containment.rst` | units specified and not built yet |
| `doc/testbench.rst` | test plan and test states |
| `doc/design_review.rst` | design review findings and the tests that cover them |
