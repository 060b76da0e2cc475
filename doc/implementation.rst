Implementation
==============

Synthesis
---------

We synthesize the block one unit at a time. A unit is one module instance
with its parameters, and the FIFO and RAM wrappers it contains. Identical
units are mapped once, each distinct unit is a Yosys job of its own, and the
jobs run side by side under ``make -j``. OpenSTA then times the linked
netlist of the whole block at the slow corner. The same flow gives the
netlist of the layout build, on which the gate-level checks run.

Mapping the whole block in one Yosys process did not finish: ABC time grows
much faster than the size of the logic it is given, and even with the
hierarchy kept, one process maps every instance of every port in turn.

Flow
~~~~

.. list-table::
   :header-rows: 1

   * - Step
     - Script
     - Output in ``build/synth``
   * - Elaborate the build with read_slang, hierarchy kept
     - ``syn/synth.tcl`` with ``SYNTH_SPLIT=1``
     - ``design.il``
   * - Find the distinct units and write one RTLIL file per unit
     - ``syn/units.py``
     - ``units/<unit>.il``, ``units.json``, ``units.mk``
   * - Map each unit to ASAP7 RVT cells and RAM macros
     - ``syn/synth.tcl`` with the unit file, from ``syn/synth.mk``
     - ``units/<unit>/netlist.v``, ``stat.txt``
   * - Link the unit netlists
     - ``syn/synth.mk``
     - ``netlist.v``
   * - Time the block at the slow corner
     - ``syn/sta.tcl`` with ``syn/tdy_rc.sdc``
     - ``endpoints.txt``, ``summary.txt``, ``check_setup.txt``
   * - Write the table per unit instance
     - ``syn/report.py``
     - ``report.txt``

read_slang names every module after its instance path, so the elaborated
design has one module per instance. ``syn/units.py`` hashes the modules from
the leaves up. Source locations are left out, Yosys's auto-numbered names are
renumbered within the module, and a submodule counts by the hash of its own
class. Instances with the same hash form one unit, named after the module, with
the first six digits of the hash added when a module has several different
units (``tdy_crc32_2bcacb``). The name of a unit then does not depend on the
other units, which keeps unit files and their cache entries the same across
runs. The four ports of the full build differ in a few constants,
so most port units come in one class per port and the rest in one class for
all four.

A unit file holds the unit's module, the wrappers below it (``tdy_fifo``,
``tdy_fifo_ram``, ``tdy_ram_1p``, ``tdy_ram_1r1w``) and its child units as
black boxes with their ports only. The job flattens the wrappers into the
unit and maps it. Child units stay as cells, so the unit's netlist names them
by unit and the linker only has to concatenate the netlists. Nothing is
optimised across a unit boundary, which costs a little area at the
boundaries and keeps each job small.

Jobs are started largest first. ``make synth`` runs ``SYNTH_JOBS`` (default 3)
at a time, and Yosys needs about 0.25 GB per job. A unit file is the same in
every run and build where the unit's logic is the same, so mapped units are
kept in ``build/synth_cache`` by the hash of the unit file and of
``syn/synth.tcl``. A second run after an RTL change maps only the units that
changed, and the layout build takes the units it shares with the full build.

``make pnr`` still calls ``syn/synth.tcl`` with ``SYNTH_UNIT`` and
``SYNTH_PARAMS``, which flattens one instance with everything below it. That
interface is unchanged.

Report
~~~~~~

``build/synth/report.txt`` has one line per unit instance, with the cells,
flip-flops, area and RAM macros of the instance's own logic (child units left
out), its endpoint count and the worst setup slack among its endpoints with
the start and end point of that path. Endpoints at block outputs count for the
top. The last line is the total, and the header gives WNS, TNS, the number of
distinct units, how many came from the cache, the wall time from the split to
the report and the longest and largest unit jobs.

The report fails when a file is missing, when a line of the endpoint or
summary report is not understood, when a cell count of a unit does not add
up, when an endpoint lies in an instance that is not a unit instance, and
when ``check_setup`` finds a problem such as an unconstrained endpoint.

Timing
~~~~~~

The SDC is ``syn/tdy_rc.sdc`` (320 MHz, 900 ps outside the block on every
port, reset net ideal until the layout builds its tree). The netlist has no
wires, so the delays are those of the cells with pin loads only. A data path
that fails 320 MHz is fixed in the RTL by pipelining or restructuring, never
by easing the SDC.

Gate-level checks
-----------------
``make gate-netlist`` runs the same split and unit jobs on the layout build
(``PNR_PARAMS``: two ports, 4 KB replay and read-return buffers) in
``build/gate/synth``. The netlist's top is renamed ``tdy_rc_gate`` and is
simulated with the platform's RVT cell models
(``asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_TT``, ``empty.v``) and the RAM
macro models of ``rtl/macros``.

- Verilator 5.052 accepts the cell models as they are, including the UDP
  tables of the flip-flops, and ignores their specify blocks
  (``-Wno-SPECIFYIGN``). A small testbench of ``DFFHQx4``, ``DFFHQNx1`` and
  ``AO21x1`` against their functions passed in Verilator and in Icarus.
- Icarus 13 reads the same files and reports that it does not support
  ``ifnone`` with an edge-sensitive path in the flip-flops' specify blocks,
  which it ignores. Timing checks are off, so the delayed data and clock nets
  of the flip-flops follow their inputs.

``make gate-test`` builds the top-level testbench around the netlist and runs
``gate_smoke`` (``dv/tests/test_gate.cpp``). The testbench is written for four
ports, so ``dv/gate/tdy_rc.sv`` wraps the two-port netlist in a four-port shell
whose ports 2 and 3 never bring their link up. The test sets up ports 0 and 1
alone, checks the BUILD register for two ports, reads the root port and
endpoint IDs through ECAM, makes outbound writes and then reads to both
endpoints, which the reference model checks beat by beat, and sends inbound
DMA writes from both endpoints, which the DMA model checks against host
memory.

``GATE_UNITS`` selects how much of the design is at gate level. ``all`` (the
default) takes the whole netlist. A list of units takes the netlists of those
units from the layout build and keeps the RTL of the others, top included,
with the shell passing the layout build's parameters to the RTL top. A listed
unit must be the only unit of its module in the layout build, and every unit
below it must be listed too, because a unit's netlist instantiates its
children without parameters.

``make gate-x`` checks reset from an unknown state in Icarus.
``dv/gate/xcheck.py`` takes the unit instance ``GATE_X_UNIT`` of the run in
``GATE_X_DIR`` (by default the whole layout build), collects its netlist and
those of every unit below it and writes a testbench for its ports. Every net,
flip-flop and RAM word starts unknown, as nothing has an initial value. The
testbench holds reset for 64 cycles with every input at zero, releases it and
checks for 512 cycles that no control output is X or Z. Control outputs are
the outputs named for a valid, ready, interrupt, INTx or link request
(retrain, hot reset, disable), and the fence, containment, link-up and
free-tag flags of a port. Any X or Z fails the check. We ran it once with
reset never asserted, on ``tdy_msg``, to see it fail.

Runs of this release
--------------------

Every run below was made on a machine shared with the layout, mutant and
test runs of other branches, with a load average near 30 on 8 cores, so the
wall times are several times the CPU times.

``make synth SYNTH_JOBS=3`` ran on the RTL at the start of this release's
synthesis work, before the inbound read depth and receive queue split were
merged. It found 103 distinct units for 255 unit instances. Elaborating and
splitting took 36 seconds, the unit jobs 78 minutes, and the longest job was
``tdy_axi_out_rd`` (21 minutes wall, 0.37 GB). No unit job needed more than
0.37 GB. OpenSTA took 18 minutes and was seen at 6.7 GB on the linked
netlist, and the whole run took 96 minutes from the split to the report.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Cells, flip-flops, area
     - 2,335,358 cells, 369,677 flip-flops, 398,531 um2
   * - RAM macros
     - 334 (16 ``fakeram7_256x256``, 42 ``fakeregfile_128x64``, 260
       ``fakeregfile_32x46``, 16 ``fakeregfile_64x64``)
   * - Setup at the slow corner, reset net ideal
     - met on all 395,158 endpoints, worst slack +1,082 ps
       (``u_axi_out.u_rret``), WNS 0 ps, TNS 0 ps

No data path fails 320 MHz, so no RTL change was needed.

Reset X checks (``make gate-x``) on instances of that full-build run, every
one passed:

.. list-table::
   :header-rows: 1

   * - Instance (unit)
     - Control outputs checked
     - Run time
   * - ``u_regs`` (``tdy_regs``)
     - ``o_apb_pready``, ``o_ras_irq``
     - 26 s
   * - ``g_mgr[0].u_mst`` (``tdy_axi_mst``)
     - the five valid and ready outputs of each side
     - 7 s
   * - ``g_port[0].u_port.u_ctl`` (``tdy_port_ctl``)
     - link retrain, hot reset and disable, INTx, the port interrupt, the
       fences and nine others
     - 13 s
   * - ``g_port[0].u_port.u_dll`` (``tdy_dll``)
     - ``o_mac_tx_valid`` and five others
     - 1.5 min
   * - ``u_axi_out`` (``tdy_axi_out``, 285,165 cells)
     - the five AXI subordinate valid and ready outputs and four others
     - 6.8 min
   * - ``g_port[0].u_port`` (``tdy_port``, 45 units, 449,536 cells)
     - 25, among them MAC transmit valid, the link requests, INTx, the port
       interrupt, the fence and the AXI manager and peer valid and ready
       outputs
     - 7.6 min
   * - ``g_p2p.u_p2p`` (``tdy_p2p``)
     - its three transmit valid and three peer ready outputs
     - 1.3 min

Together these cover the units behind every control output of the block,
for one port of four. The top itself holds no logic of its own (it has no
cells), but the whole block was not checked in one run, and ports 1 to 3
were not checked.

``make gate-test GATE_UNITS="tdy_ord_rx tdy_inb_wr tdy_inb_wr_ret"`` ran on
the netlists of those three units from the layout build, in both ports,
with the RTL of every other unit. They are the receive ordering and the
inbound write path, about 45,000 cells per port (15,846, 26,034 and about
3,600), and all of them lie on the path of the inbound DMA writes and of the
completions of outbound reads. Netlists and RTL were those before the merge
of the inbound read depth. Verilator took 73 minutes wall time for the
model (3.5 minutes of CPU to verilate, 1.7 GB), and ``gate_smoke`` passed
with seeds 1, 2 and 3 at the same cycle counts as the RTL model of the
layout build, with 175 to 239 read beats, 20 write responses and 82 to 119
TLPs checked (and 37 DMA bursts with seed 1).

The layout build's netlist (``make gate-netlist``) was started but not
finished in this release: it was given one Yosys job beside the full-build
run, and it was stopped with 6 of its 90 units mapped, to leave the machine
to the other runs. So ``make gate-x`` and ``make gate-test`` have not run on
the whole layout netlist. We measured Verilator on one large unit:
``tdy_axi_out_wpack`` alone (67,101 cells) had not finished verilating after
16 minutes wall time (2.6 minutes of CPU, 1.6 GB). The layout netlist has
well over ten times as many cells, so a whole-netlist model needs hours on this
machine, and Icarus (54 seconds and 0.64 GB to compile the same unit) is the
better tool for the whole netlist.

Layout
------

The block is laid out unit by unit with the stock OpenROAD flow on ASAP7, in
the layout build: two ports, 4 KB replay and read-return buffers, every
other parameter at its default. The receive buffer keeps 16 KB, because its
completion region is sized by the outstanding reads of the completion buffer.
A unit is one instance of the layout build, named by its path below
``tdy_rc`` (for example ``g_port[0].u_port.u_req.u_cpl``). Every unit is
taken through the flow with one configuration (``syn/pnr.mk``) and one SDC
(``syn/pnr.sdc``).

Flow
~~~~

``syn/synth.tcl`` reads the whole layout build, keeps the one instance with
the parameters it has there, flattens and maps it. The flow takes that
netlist through ``SYNTH_NETLIST_FILES``, because its own synthesis script
calls a Yosys command that the installed Yosys does not have. The RAM
macros have no layout of their own in the platform and are placed as
blocks from their LEF.

``syn/pnr_size.py`` sizes a square die for 40 % utilisation of standard
cells and macros, or for the unit's pins, whichever is larger. Most small
units are pin-bound, so their utilisation is far below 40 %. After the flow,
``syn/pnr_sta.tcl`` loads the routed unit with its extracted parasitics,
reports the worst setup and hold slack at the slow (WC) and fast (BC)
corners and counts the nets of two or more pins that have no wire.
``syn/pnr_report.py`` writes the unit's line. It fails on a missing report
or an unparsed line.

A unit is met when all of the following hold:

- every net of two or more pins has a wire
- the detailed router ends with no DRC violation and no antenna violation
- setup and hold slack are not negative at WC and at BC
- the flow logs no error

Constraints
~~~~~~~~~~~

The clock is 320 MHz (3,125 ps) at every corner. A unit's neighbours
register their outputs, so every input and output has a maximum delay of
900 ps, which leaves 2.2 ns inside as at the top level, and a minimum delay of
50 ps, a clock-to-output with no route. There is no false path and no
multicycle path.

The port delays are taken from the clock at one of the unit's own
flip-flops, because its neighbours hang on the same clock tree. Taken from
the clock port, every short input path would miss hold by the whole
insertion delay of the tree, and the hold repair of ``tdy_axi_out_rret`` ran
out of buffers that way.

Running the list
~~~~~~~~~~~~~~~~

``syn/pnr_units.txt`` lists the units in the order they are laid out, each
with the flow settings of a first attempt and, after a bar, of a second.
``make pnr-all`` starts ``syn/pnr_all.py`` in the background, which lays
out ``PNR_RUNS`` units at a time (two by default) on ``PNR_RUN_CORES``
cores each (two by default). Progress goes to ``build/pnr/all.log``.

- A unit starts only when its memory estimate fits beside the units already
  running within ``PNR_MEMORY_GB`` (12 GB), counting the measured memory of
  a running unit where it is larger than its estimate. A unit that has
  synthesized and waits for memory holds none of it. A unit that does not
  fit waits until it can run alone. The detailed router takes the most
  memory, about 1 GB per 2,000 um2 of die on two cores, so the estimate is
  1 GB and the larger of 1 GB per 2,000 um2 of die and 1 GB per 3,000 cells.
- A unit of more than 40,000 cells after synthesis is not laid out. It is
  recorded as failed at the size step and laid out by its submodules, which
  the list names.
- An attempt ends met, missed or failed. A failed attempt records its step
  and first error code in ``state.txt`` (or the kill, when the kernel ended
  it for memory) and is not run again until that file is removed. An
  attempt that runs past 180 minutes is stopped and recorded as failed.
- The second attempt of a unit runs when its first has missed or failed,
  in the unit's place in the list, so it goes ahead of the first attempts
  of the units below it.
- ``make pnr-all-stop`` stops the runner and its units. The next
  ``make pnr-all`` takes every unfinished attempt up at the flow step where it
  stopped, and skips every attempt that has ended.
- ``make pnr-report`` prints a line for every attempt of the list: its
  figures, or its state when it has none.

``make pnr PNR_UNIT=PATH`` still lays out one unit from scratch, and
``make pnr-resume PNR_UNIT=PATH`` takes it up where it stopped.

Units
~~~~~

Only the first port is listed. The second port's instances are the same
modules with the same parameters, apart from ``PORT``, which sets the port
number in the configuration header and selects the own port's bridge.
Of the two manager bridges only ``g_mgr[0].u_mst`` is listed, because
``g_mgr[1].u_mst`` is the same module with the same parameters. Where a
parent has several instances of one module with the same parameters (the
peer router's skid buffers, converters and merges), one of them is listed.

Almost every unit is bound by its pins. With pins on M4 and M5 only, a
unit of more than about 2,500 port bits gets a die over 100 um, whose
detailed routing needs more memory than the shared machine has free beside
the other runs. Some of the estimates, from the port bits of the layout
build, are:

.. list-table::
   :header-rows: 1

   * - Unit
     - Port bits
     - Die, M4 and M5
     - Estimate
     - Die, M4 to M7
     - Estimate
   * - ``g_mgr[0].u_mst``
     - 3,756
     - 160 um
     - 13.9 GB
     - 82 um
     - 4.4 GB
   * - ``u_axi_out.u_rd``
     - 5,554
     - 235 um
     - 28.7 GB
     - 120 um
     - 8.2 GB
   * - ``g_port[0].u_port.u_rx.u_ord_rx``
     - 6,717
     - 284 um
     - 41.3 GB
     - 144 um
     - 11.4 GB
   * - ``g_port[0].u_port.u_inb.u_wr``
     - 8,171
     - 344 um
     - 60.3 GB
     - 174 um
     - 16.2 GB
   * - ``g_port[0].u_port.u_ctl``
     - 12,874
     - 540 um
     - 147 GB
     - 272 um
     - 38.0 GB

The list is therefore ordered to finish the most units, in these groups:

- Units with fewer than about 1,000 port bits: pins on M4 and M5 first, on
  four layers second.
- Units past 40,000 cells after synthesis, which are recorded at once:
  ``tdy_inb_rd`` (54,423 cells), ``tdy_ord_tx`` (63,698), ``tdy_axi_out_wr``
  (88,909), ``tdy_p2p`` (87,075), ``tdy_port_req`` (72,240),
  ``tdy_axi_out_wpack`` (63,716) and ``tdy_dll`` (51,528).
- Units bound by their pins: pins on M4 to M7 from the first attempt,
  which cuts the die area by about four. The second
  attempt goes back to M4 and M5 where that die fits in 9 GB, and
  otherwise keeps four layers at a placement density of 0.45.
- The parts of the units past 40,000 cells. ``tdy_inb_rd`` has only
  ``u_cplgen`` as a part, so most of its logic is in no listed unit.
  The only part of ``tdy_axi_out_wr`` is ``u_wpack``, which is itself past
  40,000 cells, so the outbound write path has no unit that can be laid out.
- ``tdy_tag`` and ``tdy_cpl`` (about 36,000 cells each), which take hours
  and must run alone. The earlier run of ``tdy_cpl`` at 40 % stopped in
  global route (GRT-0183), so its one attempt here, at 30 % and a placement
  density of 0.45, is its second.
- ``tdy_ord_rx`` and ``tdy_inb_wr``, whose dies need 11 and 16 GB even with
  four pin layers.
- The parents, whole where they stay within 40,000 cells.

Results
~~~~~~~

The figures below come from ``make pnr-all`` on the RTL at the start of
this release, before the split of the read tracker, the inbound files and
the receive queue was merged, read with ``make pnr-report``. Units that
start after that merge are synthesized from the merged RTL. Times are WC
and BC worst slack after routing, with extracted parasitics, in ps. Cells and area are those of the
routed unit, buffers and tie cells included.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Cells
     - Area (um2)
     - Util.
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Power (mW)
     - Result
   * - ``g_port[0].u_port.u_ctl.u_dpc``
     - ``tdy_dpc``
     - 234
     - 17.9
     - 9.3 %
     - +1,911.0
     - +73.8
     - +2,078.3
     - +48.5
     - 0
     - 0.017
     - met
   * - ``g_port[0].u_port.u_ctl.u_err``
     - ``tdy_err``
     - 6,656
     - 654.4
     - 6.2 %
     - +946.6
     - +65.8
     - +1,588.7
     - +43.4
     - 0
     - 0.641
     - met

Both units have every net routed and no antenna violation. Their
utilisation is low because their dies are sized for their pins (332 and
2,468 port bits).

Units not laid out yet, with the reason:

- ``g_mgr[0].u_mst`` (``tdy_axi_mst``, 4,342 cells, 3,437 port bits) was
  killed by the kernel for memory in its second detailed routing pass, at
  10.2 GB after 46 minutes, with 1,973 violations left by the first pass.
  Its die of 148 um is sized for its pins. Its second attempt is queued
  behind the first attempts of the other units.
- ``g_port[0].u_port.u_req.u_tag`` (``tdy_tag``, 35,692 cells) went
  through global route on its first run. The detailed router was then
  killed by the kernel for memory at 8.3 GB, 20 % into its first pass, on a
  machine shared with simulation builds. The list takes it up from
  detailed routing when it can run alone.
- ``g_port[0].u_port.u_req.u_cpl`` (``tdy_cpl``, 36,239 cells, 24
  ``fakeregfile_32x46``) stopped in global route on its first run at 40 %
  (GRT-0183, heap underflow during 3D maze routing, after CTS had left 91
  hold endpoints to repair). Its second and last attempt, at 30 %
  utilisation and a placement density of 0.45, waits in the list for the
  memory to run alone.
- Every other unit of ``syn/pnr_units.txt`` has not been started. The
  parents at the end of the list are laid out whole only where they stay
  within 40,000 cells, and otherwise by the parts listed above them.

A trial of ``PNR_PIN_LAYERS=2`` on ``u_axi_out.u_lcfg``
(``tdy_axi_out_lcfg``, merged RTL, ``make pnr`` into ``build/pnr_try``)
placed its 330 pins on all four layers and met every target: 839 cells,
82.2 um2, 50.2 % utilisation on a 17 um die, setup +981.1 ps and hold
+77.8 ps at WC, setup +1,152.3 ps and hold +52.2 ps at BC, no DRC or
antenna violation, every net routed, 0.141 mW. It is not a figure of the
list, whose first attempt of that unit keeps the pins on M4 and M5.

Known limits
~~~~~~~~~~~~

- Most units have far more pins than logic. With pins on M4 and M5 only,
  their dies are sized at 6 pins per um of edge, so the detailed router
  spends its time and memory on empty area (about 1 GB per 2,000 um2).
  Only their second attempts place pins on M6 and M7 as well.
- On a machine shared with simulation builds, the detailed router of one
  large unit can take most of the free memory. The runner checks the free
  memory only before a unit starts, and a unit killed later is recorded
  as failed with the step and the kill.
