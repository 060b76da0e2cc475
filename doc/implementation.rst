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
port, reset net ideal). The netlist has no
wires, so the delays are those of the cells with pin loads only. A data path
that fails 320 MHz is fixed in the RTL by pipelining or restructuring, never
by easing the SDC.

Gate-level checks
-----------------
``make gate-netlist`` runs the same split and unit jobs on the layout build
(``PNR_PARAMS``: two ports, 4 KB replay and read-return buffers) in
``build/gate/synth``, and counts the cells and flip-flops of the linked
netlist, every unit instance included, in ``stat.txt``. Every check below
takes the unit netlists of that run, with the RAM macro models of
``rtl/macros`` in place of the macros.

Icarus simulates the netlist with the platform's RVT cell models
(``asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_TT``, ``empty.v``). Icarus 13
reports that it does not support ``ifnone`` with an edge-sensitive path in the
flip-flops' specify blocks, which it ignores. Timing checks are off, so the
delayed data and clock nets of the flip-flops follow their inputs.

Verilator does not take the cell models, because one module instance per cell
is too slow to verilate at this size: ``tdy_axi_out_wpack`` alone (67,101
cells, before its split into stages) had not finished after 16 minutes.
Instead, ``dv/gate/logic.tcl`` reads each unit's netlist into Yosys with the
same Liberty files that synthesis mapped to, read with their cell functions
(``read_liberty -ignore_miss_func``), and flattens the cells into the unit.
Each cell becomes the gates of its Liberty function and each flip-flop an
``always`` block. Child units and RAM macros stay instances, so the hierarchy
and the macro models are those of the netlist. The script fails if any ASAP7
cell is left as an instance, for example a cell without a function, and it
removes only unused nets and the unused inverted state of the flip-flops. No
logic is optimised or substituted.

Verilator then needs about 9 KB per cell while it verilates (610 MB and 50
seconds of CPU for the layout build's ``tdy_axi_out_wpack`` before its split,
64,575 cells), so a model of the whole layout netlist needs about 12 GB. Its
hierarchical mode does not lower that figure, because the first run and the
run of every block both read every source file. Every C++ file of the model
includes the class header that declares every net. With half the netlist at
gate level that header is 13 MB and takes 7.7 of the 10.4 seconds of CPU that
one file of the RTL model's split needs, so the gate-level model is split into
files ten times larger (``--output-split 40000``).

``make gate-cells`` checks that these functions are the functions of the
cell models. For every cell type in the netlist, ``dv/gate/cellcheck.py``
writes an Icarus testbench that drives the platform model and the Liberty
function side by side. A combinational cell gets every input value and a
sequential cell 256 cycles of random data, with inputs changed away from the
clock edge, and the outputs are compared after every change, X included.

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

The runs below were made on the release RTL, on a machine of 8 cores and
24 GB shared with the layout runs and with test and proof runs of other
branches (a load average of 10 to 15). The machine was given a 16 GB swap
file for the whole-netlist model, and about 5 GB of it was in use while
Verilator built that model.

Full build
~~~~~~~~~~

``make synth SYNTH_JOBS=2`` found 114 distinct units for 290 unit
instances. 108 units came from the cache of an earlier run of the same
day, whose RTL differed only in the line allocator of ``tdy_tag``, and the
run took 4 minutes from the split to the report. That earlier run had
mapped 76 units itself in 20 minutes, and its longest unit job was
``tdy_axi_out_rd`` (2.5 minutes, 0.30 GB at most in any job).

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Cells, flip-flops, area
     - 2,466,731 cells, 374,971 flip-flops, 477,193 um2
   * - RAM macros
     - 558 (16 ``fakeram7_256x256``, 282 ``fakeregfile_128x64``, 244
       ``fakeregfile_32x46``, 16 ``fakeregfile_64x64``)
   * - Setup at the slow corner, reset net ideal
     - met on all 418,262 endpoints, worst slack +875 ps
       (``u_axi_out.u_rd.u_refq``), WNS 0 ps, TNS 0 ps

No data path fails 320 MHz, so no RTL change was needed. The worst
instances of the report are these, with the same figures in every port:

.. list-table::
   :header-rows: 1

   * - Instance
     - Worst slack
     - Start point and end point
   * - ``u_axi_out.u_rd.u_refq``
     - +875 ps
     - ``u_rd.u_share`` ``class_used_r[4][5]`` to
       ``u_free_fifo.rptr_r[7]`` (share check, split start, record taken)
   * - ``u_axi_out.u_rd``
     - +903 ps
     - the same start point to ``u_free_fifo.count_r[7]``
   * - ``u_axi_out.u_rd.u_share``
     - +922 ps
     - the same start point to ``class_used_r[0][7]``
   * - ``g_port[p].u_port.u_req.u_tag.u_req``
     - +1,025 ps
     - ``g_p2p.u_p2p`` ``g_merge[p].u_np`` ``out_r[637]`` to ``skid_r[9]``
       (peer read through the room check of ``u_room`` and the NP merge)
   * - ``u_axi_out.u_rret``
     - +1,037 ps
     - ``next_valid_r`` to ``desc_lines_r[2]``
   * - ``g_port[p].u_port.u_req.u_tag.u_lines``
     - +1,058 ps
     - the peer read to ``pick_base_r[5]`` (range pick for the request
       behind the head)
   * - ``g_port[p].u_port.u_req.u_tag``
     - +1,060 ps
     - the peer read to ``tag_free_r``
   * - ``g_p2p.u_p2p.g_conv[p].u_np``
     - +1,127 ps
     - a peer read of another port's NP merge to ``out_target_r[1]``
   * - ``g_port[p].u_port.u_room``
     - +1,146 ps
     - the peer read to ``peer_r[8]``
   * - ``g_port[p].u_port.u_inb.u_rd``
     - +1,162 ps
     - to the write address of the read-return buffer macros

The line allocator of ``tdy_tag`` (``tdy_tag_lines``) has 12,357 cells and
77 flip-flops in each port, most of them in the nine range searches that are
made ahead for the request behind the head.

Layout netlist
~~~~~~~~~~~~~~

``make gate-netlist SYNTH_JOBS=3`` split the layout build into 94 distinct
units for 158 unit instances and linked them in 2 minutes, most units from
the cache. The netlist has 1,290,356 cells, among them 205,644 flip-flops and
172 RAM macros (6
``fakeram7_256x256``, 20 ``fakeregfile_128x64``, 122 ``fakeregfile_32x46``,
24 ``fakeregfile_64x64``).

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Run
   * - Cell functions against the ASAP7 cell models
     - the 72 cell types of the netlist match
     - ``make gate-cells``
   * - Reset from X in Icarus, whole netlist (93 unit netlists)
     - passed: the 17 control outputs of the top (AXI valid and ready of
       every port, ``o_apb_pready``, ``o_mac_tx_valid``, the link-control
       outputs, ``o_ras_irq`` and ``o_intx``) are known for the 512 cycles
       after reset; 6.2 minutes, 11.8 GB
     - ``make gate-x``
   * - ``gate_smoke`` with seed 1 on the whole netlist at gate level
     - passed at cycle 2324 with 175 read beats, 20 write responses, 84
       TLPs and 37 DMA bursts checked; the model took 30 minutes to build
       and 13.3 GB at its peak
     - ``make gate-test`` (``GATE_UNITS=all``)
   * - ``gate_smoke`` with seed 1 on the RTL of the layout build
     - passed with the same cycle and counts
     - ``make gate-test GATE_UNITS=``

Earlier runs, on the RTL before this release's last changes, also checked
reset from X on each unit instance of both ports, ``u_axi_out`` and its
parts, ``u_regs``, both managers and ``g_p2p.u_p2p`` one at a time, with
the control outputs inside the block as well. These per-instance runs were
not repeated on the release RTL.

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

The clock is 320 MHz (3,125 ps) at every corner. Every input and output of
a unit has a maximum delay of 900 ps, which leaves 2.2 ns inside as at the top
level, and a minimum delay of 50 ps, a clock-to-output with no route. There is
no false path and no multicycle path.

These budgets hold where the neighbour registers its output or input. Many
boundaries are not registered, so a path can run through two or more units in
one cycle. The next section lists every such boundary. A joined path is timed
whole only by ``make synth`` of the full build, which has no wires. The unit
layouts do not cover it, and neither do they cover the distribution of
``i_rst_n`` to the unit instances, which no layout step builds or times.
Inside a unit the reset input is timed as a data input with the same budget.

The port delays are taken from the clock at one of the unit's own
flip-flops, because its neighbours hang on the same clock tree. Taken from
the clock port, every short input path would miss hold by the whole
insertion delay of the tree, and the hold repair of ``tdy_axi_out_rret`` ran
out of buffers that way.

Unregistered boundaries
~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-bound`` lists every unit output of the layout build that is not
driven straight from a flip-flop. It reads the RTL as ``syn/synth.tcl`` does
(``PNR_PARAMS``, ``rtl/tdy_rc.f``, read_slang) and keeps one module for each
unit of ``syn/pnr_units.txt``. A listed path stands for the same path at every
index of its generate loops, so ``g_port[1]``, ``g_mgr[1]`` and the second
converters and merges of ``g_p2p`` count as units as well. Every other
instance is flattened into the unit above it. ``syn/bound.tcl`` takes each
unit down to single-bit gates and flip-flops, with nothing optimised across a
unit boundary, and ``syn/bound.py`` follows every output bit back through the
gates. The RAM wrappers and macros are black boxes whose read data counts as a
flip-flop. The run takes about 7 minutes on one core and 0.9 GB.

The check decides, for every output bit, whether a flip-flop drives it
through wires alone. Every other bit is listed, grouped by port, with what its
logic reaches: inputs of the unit, its flip-flops, or, for a parent, outputs
of its children. A row without flops is a pure path through the unit from its
inputs. The glue logic of a parent counts as a unit of its own. Its outputs
are listed under the parent, and so are the nets it drives into its children,
by the parent's name for the net. Feeds follows the net through every parent
whose logic there is only wires, to the units that read it and the input port
by which they read it. A parent's glue is given as its own logic. Rows that
differ only in the port are given once, with ``[p]`` for the port. Constant
outputs and the 31 output groups that feed nothing are left out. The target
fails unless ``o_own_ok`` of ``u_room`` comes out combinational and the
registered ``o_irq`` of ``u_dpc`` does not come out at all.

The check finds unregistered boundaries. It does not time them, and it
matches a fed input to the outputs behind it by port name, not by bit.

On the layout build it lists 473 output groups of 148 units, 303 rows with
the ports merged. 86 rows are driven through logic after flip-flops alone,
135 from both flip-flops and inputs, and 82 from inputs alone (for a parent,
the outputs of its children count as inputs). The block's
own ports are crossed at these boundaries:

- the ready outputs of ``g_mgr[0].u_mst`` (``o_aw_ready``, ``o_w_ready``,
  ``o_ar_ready``), combinational from ``i_m_awready``, ``i_m_wready`` and
  ``i_m_arready``
- the AW and W ready and the accept glue of ``u_axi_out``, from
  ``i_s_awvalid``, ``i_s_wvalid`` and ``i_s_arvalid``
- the R channel of ``u_axi_out.u_rret``, read through the FIFO's read
  multiplexer, and ``o_intx[0]`` of ``u_msg``
- ``o_link_retrain``, ``o_link_hot_reset`` and ``o_link_disable`` from the
  glue of ``u_ctl``, which also takes ``i_link_up`` and ``i_slot_present``
  into the link layer
- ``i_mac_tx_ready`` of the odd port, through ``u_dll.u_out`` and the glue
  of ``u_dll``

The joined paths fall into these groups. Slacks are those of the worst WC
path from or to the port in the routed unit, read with OpenSTA
(``report_checks``) from the netlist and parasitics of the units that met
(``build/pnr/<unit>/results``). Against the
900-ps port budgets, every unregistered boundary that a path crosses costs
1,325 ps of the summed slack of its segments: two units joined once meet when
their two slacks add up to at least 1,325 ps, with the wire between them and
the clock skew left out.

.. list-table::
   :header-rows: 1

   * - Joined path
     - WC slack of the laid-out segments
     - Not laid out
   * - NP merge of ``g_p2p`` through the room check of ``u_room`` and the
       glue of ``u_port`` into ``u_req.u_tag`` (``i_np_valid``), into
       ``u_txn_merge`` and the NP queue, and back as ``o_peer_txn_ready``
     - ``g_merge[0].u_np`` ``o_valid`` +1,071 ps; ``u_room``
       ``i_peer_valid`` to ``o_own_ok`` +562 ps, ``i_peer_hdr`` to
       ``o_peer_ok`` +125 ps (+113 ps in port 1); ``u_txn_merge``
       ``i_valid`` to ``o_line`` +602 ps; ``u_np_queue`` ``i_in`` to
       ``o_enq`` +934 ps
     - ``u_tag``, whose path from ``i_np_valid`` needs +1,017 ps with the
       glue of ``u_port`` in it; ``u_order``
   * - Read split of ``u_axi_out.u_rd``: ``u_free``, ``u_share`` and
       ``u_refq`` into ``u_split`` and back into them (``o_entry_take``,
       ``o_go``, ``o_rec_take``), ``u_split`` into ``u_refq`` by
       ``o_query_id``, ``u_hdr`` into ``u_rret`` and ``u_issue``
     - ``u_free`` ``o_avail`` +1,697 ps; ``u_split`` ``i_room_ok`` +911 ps,
       ``o_rec_take`` +774 ps; ``u_hdr`` ``i_p1_end`` to ``o_rinfo`` +412 ps
     - ``u_share`` (met on release 1.0), ``u_refq``, ``u_rret``, ``u_issue``
   * - Read return of ``u_axi_out``: ``u_entry`` ``o_sendable`` into
       ``u_rret`` ``o_pick`` into ``u_entry`` and ``u_answer`` and back;
       ``o_release`` into ``u_refq`` ``o_release_free``
     - none
     - ``u_entry``, ``u_answer``, ``u_rret``, ``u_refq``
   * - Outbound writes: ``u_cmd`` into ``u_beat`` into ``u_wpack`` and
       ``u_npq``, ``u_wpack`` ``o_beat_ready`` back into ``u_beat``,
       ``u_npq`` with ``u_issue`` (``o_wnp_valid``, ``o_wnp_take``,
       ``o_expire``), the B path into ``u_bord``
     - ``u_npq`` ``i_tx_stall_us`` to ``o_expire`` +616 ps,
       ``o_rsp_bslot`` +874 ps
     - ``u_cmd``, ``u_beat``, ``u_wpack``, ``u_bdone``, ``u_issue``
   * - Receive buffer: room check of ``u_rxq.u_wr`` into the descriptor push,
       the RAM write and ``u_fc``; ``u_desc`` ``o_push_ready`` back into
       ``u_wr``; ``u_rd`` into the descriptor pop and the RAM read;
       ``u_head`` into ``u_ord_rx`` and its ready back into ``u_head``
     - ``u_rxq.u_wr`` (port 1) ``o_dq_push`` +576 ps, ``o_ram_we`` +650 ps,
       ``o_ram_wdata`` +595 ps, ``i_dq_push_ready`` +776 ps; ``u_rxq.u_rd``
       (port 1) ``o_dq_pop`` +361 ps
     - ``u_desc``, ``u_head``, ``u_mark``, ``u_ord_rx``, the glue and RAM of
       ``u_rxq``
   * - Transmit merges: sources into ``u_txp_merge``, ``u_txn_merge`` and
       ``u_txc_merge`` into the ordering queues, and their ready back to
       ``u_msg``, ``u_wpack``, ``u_cplgen`` and ``g_p2p``; the arbiter of
       ``u_ord_tx`` from ``u_credit``, ``u_np_drop``, ``u_ser`` and the glue
     - ``u_txp_merge`` ``i_valid`` to ``o_line`` +487 ps, ``o_ready``
       +775 ps; ``u_p_queue`` ``o_enq`` +1,006 ps; ``u_cpl_queue``
       ``o_enq`` +961 ps; ``u_np_drop`` ``o_peer_room`` +978 ps
     - ``u_arb``, ``u_credit``, ``u_ser``, ``u_order``, ``u_timer``
   * - Peer-to-peer: converters, merges and answer units through the glue of
       ``u_p2p``, and ``u_ord_rx`` into the posted skid
     - ``g_merge[0].u_cpl`` ``o_ready`` +811 ps; ``g_conv[0].u_np``
       ``o_ready`` +1,056 ps; ``g_ans`` ``o_refuse_ready`` +1,138 ps;
       ``g_in[0].u_p_skid`` ``o_data`` +1,198 ps
     - the glue of ``u_p2p``
   * - Link layer: ``u_dll.u_rx`` ``o_ack_due`` into ``u_sched`` into
       ``u_dllp_crc`` and back into ``u_sched``; ``u_ctl`` into ``u_tx``;
       ``u_out`` into ``u_tx`` and ``u_sched``; ``u_peer`` with
       ``u_np_drop``, and ``o_busy`` of ``u_peer`` through the glue of
       ``u_p2p`` into ``u_dpc``
     - ``u_dll.u_rx`` ``o_ack_due`` +766 ps (+822 ps in port 1);
       ``u_sched`` ``i_ack_due`` +921 ps, ``o_stage_content`` +875 ps;
       ``u_dll.u_out`` (port 1) ``o_beat_pop`` +994 ps
     - ``u_dllp_crc`` (met on release 1.0), ``u_ctl``, ``u_peer``, the
       glue of ``u_p2p``
   * - Inbound requests: ``g_mgr[0].u_mst`` ready into ``u_inb.u_wr`` and
       ``u_inb.u_rd.u_split``; ``u_req``, ``u_cplgen`` and ``u_split`` among
       each other and into ``u_slot`` and ``u_rbeat``; the idle glue of
       ``u_inb`` into ``u_dpc``
     - none
     - ``u_mst`` (met on release 1.0), ``u_inb.u_wr``, ``u_split``,
       ``u_req``, ``u_cplgen``, ``u_slot``
   * - Port control: ``u_cfg`` and ``u_msg`` configuration handshake,
       ``u_dpc`` ``o_flush_status`` through the glue of ``u_req`` into
       ``u_tag``, the ready of ``u_msg``, ``u_inb.u_wr`` and ``u_cplgen``
       into ``u_ord_rx``
     - ``u_msg`` ``i_cfg`` to ``o_cfg`` +1,181 ps, ``o_msg_ready`` +1,972 ps
     - ``u_cfg`` and ``u_dpc`` (met on release 1.0), ``u_tag``

The slacks were read before ``u_inb.u_rd.u_cplgen``, ``u_rx.u_ord_rx``,
port 1's ``u_cpl_queue`` and the scan and line units of the split
``u_wpack`` were laid out. They have met since, and their port slacks are not
in the table. The slacks of ``u_split`` are of its RTL before the read wait sets
followed the pending marks.

Where every segment of a joined path has met, the sum gives an estimate of
the whole path. It errs on the safe side, because each slack is the worst
through its port:

- ``u_dll.u_tx`` ``o_beat_valid`` through ``u_dll.u_out`` ``o_beat_pop``
  back into ``u_tx`` (port 1): +1,940, +994 and +1,905 ps, +2,189 ps joined
- ``u_dll.u_out`` ``o_staged_taken`` (port 1) into ``u_sched`` as laid out
  for port 0: +1,062 and +2,105 ps, +1,842 ps joined
- ``u_sched`` ``o_ack_sent`` into ``u_dll.u_rx`` (port 0): +1,067 and
  +1,953 ps, +1,695 ps joined
- ``u_free`` ``o_avail`` through ``u_split`` ``o_entry_take`` back into
  ``u_free``: +1,697, +775 and +1,789 ps, +1,611 ps joined

The full table of ``make pnr-bound`` is generated into ``doc/pnr_bound.rst``:

.. include:: pnr_bound.rst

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
- A unit of more than 65,000 cells after synthesis is not laid out. It is
  recorded as failed at the size step and laid out by its submodules, which
  the list names. The 40,000-cell figure of the flow decides only whether
  the whole block is laid out at once. A unit of about 60,000 cells routes
  in about 18 GB when it runs alone, and a unit whose estimate exceeds the
  budget runs only alone and only once that much memory is free.
- An attempt ends met, missed or failed. A failed attempt records its step
  and first error code in ``state.txt`` (or the kill, when the kernel ended
  it for memory) and is not run again until that file is removed. An
  attempt that runs past 180 minutes, or the ``RUN_MINUTES`` of its list
  line, is stopped and recorded as failed.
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

The even port (``g_port[0]``) runs the 512-bit link datapath with 32 KB
replay and receive buffers, and the odd port (``g_port[1]``) the 256-bit one
with 16 KB, a smaller room pool and fewer advertised credits. Both ports are
listed for every unit whose parameters follow the link width, the buffer
sizes, the room pool or the advertised credits. The other units of the second
port are the same modules with the same parameters, apart from ``PORT``,
which sets the port number in the configuration header and selects the own
port's bridge, so only port 0 is listed for them. ``make pnr-list-check``,
which ``make pnr-all`` runs first, reads the parameters that slang elaborates
for both ports of the layout build and fails when a unit listed for port 0
gets others than ``PORT`` on port 1 and is not listed there.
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
- Units bound by their pins: pins on M4 to M7 from the first attempt,
  which cuts the die area by about four. The second
  attempt goes back to M4 and M5 where that die fits in 9 GB, and
  otherwise keeps four layers at a placement density of 0.45.
- The parts of the large units and of the units past 65,000 cells.
- ``tdy_tag`` and ``tdy_cpl`` (about 36,000 cells each), which take hours
  and must run alone. The earlier run of ``tdy_cpl`` at 40 % stopped in
  global route (GRT-0183), so its one attempt here, at 30 % and a placement
  density of 0.45, is its second.
- ``tdy_ord_rx`` and ``tdy_inb_wr``, whose dies need 11 and 16 GB even with
  four pin layers.
- The units of 50,000 to 65,000 cells after synthesis, whole and alone with
  ten hours each: ``tdy_dll`` (51,528 cells), ``tdy_inb_rd`` (54,423),
  ``tdy_ord_tx`` (63,698) and ``tdy_axi_out_wpack`` (63,716).
- Units past 65,000 cells, which are recorded at once: ``tdy_axi_out_wr``
  (85,574), ``tdy_p2p`` (87,075) and ``tdy_port_req`` (72,240).
- The parents, whole where they stay within 65,000 cells.

A parent past 65,000 cells is laid out through its children. These parents
are ``tdy_port``, ``tdy_port_req``, ``tdy_p2p``, ``tdy_axi_out_wr``,
``tdy_axi_out_rd`` (145,682 cells) and ``tdy_rxq`` (87,388) (and,
where they pass the limit when they are reached, ``tdy_port_ctl``,
``tdy_port_tx``, ``tdy_port_rx``, ``tdy_inb`` and ``tdy_axi_out``). The
glue of ``tdy_port_req`` and ``tdy_inb`` is one or two gates. The own logic of
``tdy_axi_out_wr``, ``tdy_axi_out_rd``, ``tdy_axi_out_wpack`` and
``tdy_inb_rd`` has moved into children of their own, so those four parents
are instances, wires and a few cells (see ``doc/outbound.rst`` and
``doc/inbound_dma.rst``), and
``tdy_rxq`` is split along its write side, read side, descriptor and head
queues (see ``doc/inbound.rst``). The split units have not been laid out yet.

``tdy_axi_out_wr`` keeps its stages in children beside ``u_wpack``. Its
layout netlist has 85,574 cells, and its children synthesized alone add up to
85,530:

================  ======================  ======
Instance          Stage                   Cells
================  ======================  ======
``u_cmd``         AW command intake        1,922
``u_beat``        W intake                13,248
``u_npq``         non-posted write queue   6,611
``u_bdone``       write completions           33
``u_wpack``       posted write packer     63,716
================  ======================  ======

The posted write packer is itself split into its scan stage, the two banks of
its beat buffer and its line stage, so that no part passes 30,000 cells. Its
parent keeps no logic of its own. ``make pnr-synth`` of each part gives:

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Cells
   * - ``u_axi_out.u_wr.u_wpack.u_scan``
     - ``tdy_axi_out_wpack_scan``
     - 3,822
   * - ``u_axi_out.u_wr.u_wpack.g_bank[b].u_bank`` (each)
     - ``tdy_axi_out_wpack_bank``
     - 21,562
   * - ``u_axi_out.u_wr.u_wpack.u_line``
     - ``tdy_axi_out_wpack_line``
     - 16,056

The parts come to 63,002 cells with both banks. The whole packer gave 63,749
cells in the same flow just before the split. Each bank is 4,096 bits of
flip-flops, at the RAM wrapper's macro threshold, and one more read register
of 512 bits. The two banks are the same module with the same parameters, so
the layout list has only ``g_bank[0]``.

Most outputs of the parts come straight from flip-flops. These do not,
because each acts in the cycle in which it is decided:

- the bank write enables of ``u_scan``, from the beat handshake and strobes;
- the bank read enable, the read row of bank 0 (the read pointer plus its
  low bit), the beats freed and the descriptor pop of ``u_line``, from the
  head descriptor and the state of the realign stage;
- the head of the descriptor queue in ``u_scan``, through the read
  multiplexer of its four entries.

The ports of ``tdy_axi_out_wpack`` keep their timing, with ``o_beat_ready``,
``o_done_valid`` and ``o_done_slot`` from logic as before.

The own logic of ``tdy_axi_out_rd`` (62,477 cells in the layout netlist) has
moved into five children that follow the stages of a read (see
``doc/outbound.rst``). The parent keeps a few cells, for the class of a
released entry and the strobe of a split answered at once. The cells below are the own logic
of each module in the layout build, mapped with the hierarchy kept and the
FIFO and RAM wrappers taken in, as the split synthesis does.

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Cells
   * - ``u_axi_out.u_rd.u_split``
     - ``tdy_axi_out_rd_split``
     - 6,716
   * - ``u_axi_out.u_rd.u_free``
     - ``tdy_axi_out_rd_free``
     - 10,942
   * - ``u_axi_out.u_rd.u_hdr``
     - ``tdy_axi_out_rd_hdr``
     - 1,044
   * - ``u_axi_out.u_rd.u_entry``
     - ``tdy_axi_out_rd_entry``
     - 17,866
   * - ``u_axi_out.u_rd.u_answer``
     - ``tdy_axi_out_rd_answer``
     - 25,882

The five children come to 62,450 cells. Their per-entry tables stay in
flip-flops, below the macro threshold of the RAM wrappers, so the split adds
no RAM macro and no cycle at the ports of ``tdy_axi_out_rd``.

The stages of ``tdy_inb_rd`` are children of their own, ``u_req`` (13,567
cells with its request queue), ``u_split`` (843), ``u_slot`` (13,571) and
``u_rbeat`` (1,690 and the buffer macros), listed beside ``u_cplgen``
(28,738). Its own logic is the AND of their idle flags (2 cells), so it can
be laid out through its children when its whole run does not finish. These
counts come from one Yosys run of the layout build that keeps the hierarchy,
with each wrapper counted in the unit that holds it.

The own logic of ``tdy_ord_tx`` (5,135 cells in the layout netlist) and of
``tdy_dll`` (2,595) has moved into children along the stages of each unit, so
both can be laid out through their children. The parents keep their wiring
and the few gates that join the flush, stall and hand-over signals. The
children are listed with the units next to the link datapath. We measured the
split by synthesizing each parent on its own at 512 bits with
``syn/synth.tcl`` and the hierarchy kept:

.. list-table::
   :header-rows: 1

   * - Instance
     - Module
     - Cells
   * - ``u_ord_tx`` (own logic, before the split)
     - ``tdy_ord_tx``
     - 4,782
   * - ``u_ord_tx`` (own logic)
     - ``tdy_ord_tx``
     - 21
   * - ``u_ord_tx.u_order``
     - ``tdy_ord_tx_order``
     - 1,397
   * - ``u_ord_tx.u_credit``
     - ``tdy_ord_tx_credit``
     - 1,264
   * - ``u_ord_tx.u_arb``
     - ``tdy_ord_tx_arb``
     - 1,004
   * - ``u_ord_tx.u_timer``
     - ``tdy_ord_tx_timer``
     - 1,392
   * - ``u_dll`` (own logic, before the split)
     - ``tdy_dll``
     - 3,390
   * - ``u_dll`` (own logic)
     - ``tdy_dll``
     - 2
   * - ``u_dll.u_ctl``
     - ``tdy_dll_ctl``
     - 575
   * - ``u_dll.u_sched``
     - ``tdy_dll_sched``
     - 1,195
   * - ``u_dll.u_out``
     - ``tdy_dll_out``
     - 1,695

The figures before the split differ from those of the layout netlist because
the parents were synthesized alone with their default parameters.

Results
~~~~~~~

The figures below come from ``make pnr-all`` runs, read with
``make pnr-report`` while the list went on: the first 23 rows at 00:56 UTC on
2026-12-22, and the rows after ``tdy_ord_tx_drop`` in a later run of the same
RTL (commit 16aa428, whose ``rtl/`` is that of the release), read at
05:02 UTC. The runner ran two to four units at a time on two cores each,
beside CI, synthesis, gate-level, regression and unit test runs on the other
cores. Every figure is of the release RTL. Since then ``tdy_dll_rx``,
``tdy_dll_tx``, ``tdy_ecrc_gen`` and ``tdy_inb_chk`` have changed for the
512-bit datapath, so their rows are of release 1.0 only, and the list has
them again among the units of the link datapath. The room pool of port 0
(``tdy_rxq_room``) was laid out with the odd port's pool size, and the
transmit line has since gained a cut marker that passes through
``tdy_tx_merge``, ``tdy_msg``, ``tdy_ord_tx_drop``, ``tdy_p2p_conv``,
``tdy_p2p_ans`` and ``tdy_p2p_merge``, so their rows are of release 1.0 only
as well, and so is the row of ``tdy_dll_peer``, which has since changed. The units met on the present RTL are listed in the README's results
table. ``tdy_dpc``,
``tdy_axi_out_lcfg``, ``tdy_cfg`` and ``tdy_axi_out_bord`` were laid out
before the changes of this release to other units.

Times are WC and BC worst slack after routing, with extracted parasitics,
in ps. Cells and area are those of the routed unit, buffers and tie cells
included. Every unit in the table has every net routed and no antenna
violation.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Attempt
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
     - 1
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
     - 1
     - 6,756
     - 664.3
     - 6.3 %
     - +806.2
     - +76.0
     - +1,453.7
     - +46.3
     - 0
     - 0.624
     - met
   * - ``u_axi_out.u_lcfg``
     - ``tdy_axi_out_lcfg``
     - 1
     - 847
     - 82.9
     - 43.2 %
     - +1,019.3
     - +76.9
     - +1,177.6
     - +52.1
     - 0
     - 0.145
     - met
   * - ``u_axi_out.u_bord``
     - ``tdy_axi_out_bord``
     - 1
     - 14,435
     - 1,916.8
     - 40.6 %
     - +758.8
     - +94.7
     - +1,489.1
     - +48.0
     - 0
     - 2.425
     - met
   * - ``g_port[0].u_port.u_ctl.u_cfg``
     - ``tdy_cfg``
     - 1
     - 2,692
     - 330.1
     - 45.8 %
     - +792.6
     - +78.8
     - +1,064.4
     - +49.6
     - 0
     - 0.334
     - met
   * - ``g_port[0].u_port.u_dll.u_peer``
     - ``tdy_dll_peer``
     - 1
     - 7,555
     - 1,023.6
     - 41.3 %
     - +1,035.6
     - +81.0
     - +1,254.2
     - +52.0
     - 0
     - 2.087
     - met
   * - ``g_port[0].u_port.u_dll.u_rx``
     - ``tdy_dll_rx``
     - 1
     - 11,454
     - 1,721.5
     - 40.9 %
     - +842.3
     - +49.2
     - +1,099.5
     - +21.4
     - 0
     - 10.312
     - met
   * - ``g_port[0].u_port.u_room``
     - ``tdy_rxq_room``
     - 1
     - 6,501
     - 873.2
     - 41.7 %
     - +347.8
     - +79.3
     - +860.4
     - +52.2
     - 0
     - 1.316
     - met
   * - ``g_port[0].u_port.u_dll.u_dllp_crc``
     - ``tdy_crc16``
     - 1
     - 243
     - 27.7
     - 44.6 %
     - +962.8
     - +211.8
     - +1,152.6
     - +154.5
     - 0
     - 0.000
     - met
   * - ``g_port[0].u_port.u_tx.g_ecrc_gen.u_ecrc_gen``
     - ``tdy_ecrc_gen``
     - 1
     - 20,087
     - 2,842.9
     - 40.5 %
     - +1,291.2
     - +103.1
     - +1,762.8
     - +50.2
     - 0
     - 9.598
     - met
   * - ``g_port[0].u_port.u_tx.u_txn_merge``
     - ``tdy_tx_merge``
     - 1
     - 4,334
     - 344.3
     - 20.6 %
     - +616.8
     - +106.6
     - +931.7
     - +62.8
     - 0
     - 0.428
     - met
   * - ``g_port[0].u_port.u_tx.u_txc_merge``
     - ``tdy_tx_merge``
     - 1
     - 4,334
     - 344.3
     - 20.6 %
     - +616.8
     - +106.6
     - +931.7
     - +62.8
     - 0
     - 0.428
     - met
   * - ``g_port[0].u_port.u_dll.u_tx``
     - ``tdy_dll_tx``
     - 1
     - 26,427
     - 6,515.6
     - 41.1 %
     - +668.0
     - +45.5
     - +1,460.9
     - +8.0
     - 0
     - 6.970
     - met
   * - ``u_axi_out.u_aw_dec``
     - ``tdy_axi_out_dec``
     - 1
     - 9,165
     - 1,020.5
     - 36.6 %
     - +1,062.9
     - +89.6
     - +1,676.9
     - +51.1
     - 0
     - 1.253
     - met
   * - ``u_axi_out.u_ar_dec``
     - ``tdy_axi_out_dec``
     - 1
     - 9,784
     - 1,107.9
     - 38.2 %
     - +1,160.4
     - +95.2
     - +1,705.0
     - +51.0
     - 0
     - 1.457
     - met
   * - ``g_port[0].u_port.u_tx.u_txp_merge``
     - ``tdy_tx_merge``
     - 1
     - 5,901
     - 476.1
     - 16.4 %
     - +457.6
     - +99.3
     - +828.0
     - +68.7
     - 0
     - 0.598
     - met
   * - ``u_regs``
     - ``tdy_regs``
     - 1
     - 16,118
     - 2,053.4
     - 44.6 %
     - +861.8
     - +95.1
     - +1,534.6
     - +48.1
     - 0
     - 2.345
     - met
   * - ``g_mgr[0].u_mst``
     - ``tdy_axi_mst``
     - 1
     - 8,363
     - 1,092.1
     - 21.1 %
     - +1,004.0
     - +58.4
     - +1,163.6
     - +45.5
     - 0
     - 3.171
     - met
   * - ``g_port[0].u_port.u_rx.u_chk``
     - ``tdy_inb_chk``
     - 1
     - 19,941
     - 2,724.2
     - 41.7 %
     - +872.8
     - +61.3
     - +1,543.6
     - +46.4
     - 0
     - 11.198
     - met
   * - ``u_axi_out.u_rret``
     - ``tdy_axi_out_rret``
     - 1
     - 21,643
     - 3,762.5
     - 42.8 %
     - +51.1
     - +68.5
     - +707.2
     - +17.8
     - 0
     - 12.647
     - met
   * - ``g_port[0].u_port.u_ctl.u_msg``
     - ``tdy_msg``
     - 1
     - 8,347
     - 1,032.5
     - 15.8 %
     - +1,185.9
     - +87.6
     - +1,258.1
     - +49.7
     - 0
     - 2.888
     - met
   * - ``u_axi_out.u_rd.u_share``
     - ``tdy_axi_out_share``
     - 1
     - 1,594
     - 176.5
     - 40.6 %
     - +721.0
     - +80.7
     - +1,024.5
     - +54.6
     - 0
     - 0.820
     - met
   * - ``g_port[0].u_port.u_tx.u_ord_tx.u_np_drop``
     - ``tdy_ord_tx_drop``
     - 1
     - 10,688
     - 1,346.5
     - 40.2 %
     - +978.8
     - +87.2
     - +1,163.9
     - +50.4
     - 0
     - 2.752
     - met
   * - ``g_p2p.u_p2p.g_in[0].u_p_skid``
     - ``tdy_p2p_skid``
     - 1
     - 3,677
     - 482.6
     - 47.9 %
     - +1,197.7
     - +68.3
     - +1,265.5
     - +59.0
     - 0
     - 0.761
     - met
   * - ``g_p2p.u_p2p.g_conv[0].u_p``
     - ``tdy_p2p_conv``
     - 1
     - 8,450
     - 1,104.0
     - 42.7 %
     - +1,075.8
     - +100.1
     - +1,208.1
     - +52.2
     - 0
     - 1.620
     - met
   * - ``g_p2p.u_p2p.g_conv[0].u_np``
     - ``tdy_p2p_conv``
     - 1
     - 7,604
     - 1,023.4
     - 43.0 %
     - +1,115.3
     - +73.3
     - +1,223.4
     - +53.9
     - 0
     - 1.706
     - met
   * - ``g_p2p.u_p2p.g_conv[0].u_cpl``
     - ``tdy_p2p_conv``
     - 1
     - 8,114
     - 1,067.2
     - 43.1 %
     - +1,071.4
     - +88.6
     - +1,205.9
     - +52.2
     - 0
     - 1.705
     - met
   * - ``g_p2p.u_p2p.g_ans[0].u_ans``
     - ``tdy_p2p_ans``
     - 1
     - 9,055
     - 1,179.9
     - 42.3 %
     - +1,137.6
     - +99.3
     - +1,236.3
     - +51.2
     - 0
     - 2.462
     - met
   * - ``g_p2p.u_p2p.g_ans[1].u_ans``
     - ``tdy_p2p_ans``
     - 1
     - 9,068
     - 1,176.1
     - 42.2 %
     - +1,139.3
     - +103.6
     - +1,237.1
     - +51.4
     - 0
     - 2.457
     - met
   * - ``g_p2p.u_p2p.g_merge[0].u_np``
     - ``tdy_p2p_merge``
     - 1
     - 3,765
     - 524.7
     - 31.4 %
     - +1,044.2
     - +76.7
     - +1,190.3
     - +54.4
     - 0
     - 0.908
     - met

The DLLP CRC (``g_port[0].u_port.u_dll.u_dllp_crc``, ``tdy_crc16``) has no
clock and no flip-flop. Both of its attempts stopped in the flow's synthesis
step at the SDC (STA-0130), which took its port delays from a flip-flop the
unit does not have. The SDC now times such a unit from a virtual clock of the
same period. With it the unit met, first in a run of its own with pins on
four layers and then in the list's first attempt, whose figures the table
gives.

Every other unit of the list was running, waiting for memory or not started
when the runner was stopped at 05:02 (2 running, 32 not started). The units added to the list with the 512-bit datapath and the splits have not run.
Every unit that finished met its targets, so no miss has a best figure to record.
``u_axi_out.u_rd`` (145,682 cells) and ``g_port[0].u_port.u_rx.u_rxq`` (87,388)
passed 65,000 cells in synthesis and were recorded at once in both attempts,
and their parts were added to the list.

Known limits
~~~~~~~~~~~~

- On this machine, shared with synthesis and simulation runs, the layout
  list does not finish in one working day. A unit of a few thousand cells
  takes 30 to 80 minutes, most of it in detailed routing, and ``tdy_tag``
  and ``tdy_cpl`` are expected to take hours each, alone.
- The runner checks the free memory only before a unit starts. A unit
  killed later, when other runs grow, is recorded as failed with the step
  and the kill, and the kernel may end a process of another run instead.
- A unit waiting for memory holds one of the ``PNR_RUNS`` runs, so a large
  unit can leave a run idle until the units beside it end.
- The own logic of the parents laid out through their children is in no
  laid out unit (see Units above).
- ``tdy_ord_rx`` and ``tdy_inb_wr`` need 11 and 16 GB for their dies even
  with four pin layers, and the parents are larger still. On this machine
  they can run only alone, if at all.
