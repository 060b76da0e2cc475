Implementation
==============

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
  a running unit where it is larger than its estimate. A unit that does not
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
- The second attempt of a unit runs only when its first missed or failed,
  after the first attempts of every other unit.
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
``g_mgr[1].u_mst`` is the same module with the same parameters.

The list puts first the units that were not changed in this release,
with ``tdy_tag`` and ``tdy_cpl`` early among them because each takes hours
and must run alone. The units that were changed are laid out on the merged
RTL at the end, and the parents after their parts.

- ``tdy_tag`` goes on from a run of ``make pnr`` at the default settings,
  copied into ``build/pnr`` after it stopped in detailed routing.
- ``tdy_cpl`` has one attempt in the list, at 30 % utilisation and a
  placement density of 0.45. With its first run at 40 % it makes two.
- ``tdy_tag`` has a second attempt at 30 % utilisation and 0.45.
- Every other unit has a second attempt with ``PNR_PIN_LAYERS=2``, which
  places pins on M6 and M7 as well as M4 and M5 and sizes the die for
  twice the pins per um of edge. Most units are bound by their pins, so this
  halves the die side and the router's memory falls with the die area.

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
