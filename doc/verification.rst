Verification
============

We verify the block at three levels. Unit testbenches under ``dv/unit`` check
the hardest units against their own models, the top-level C++ testbench
(``doc/testbench.rst``) drives ``tdy_rc`` with endpoint, switch and memory
models and scores it against a transaction-level reference model, and
SymbiYosys proves the properties that simulation reaches least easily. The
ACK/NAK replay protocol is model-checked with rumur (``doc/replay_model.rst``).
Mutants measure whether the unit tests see one-line faults.

The CI run
----------

``make ci`` runs ``lint``, ``elab``, ``test``, ``formal``, ``mutants`` and the
coverage step under ``make -j`` with the machine's core count, as ``.ci/run``
does.

* Every Verilator model is built once: each unit testbench model, and one
  top-level model per build. The top-level tests and their trace checks are
  make targets of their own, so they run side by side, and the summary lists
  them in order.
* The unit testbench models are compiled at ``-O0`` (``UNIT_OPT`` in
  ``dv/unit.mk``), which halves their compile. The ``msg`` test is bound by
  its runs and takes Verilator's default optimisation (``UNIT_OPT_RUN``),
  which cut its step from 258 to 132 CPU seconds. The top-level models keep
  ``-O2``, because their runs are long.
* The mutant runs start when the unit tests have passed, and run in
  parallel. A unit row rebuilds only the models of its unit test that contain
  the mutated file, with one variant and one seed and with the unit step's
  own flags. It compiles one file at a time and outside make's job server,
  because a row stopped at its first failure is killed with its process group,
  and a compile killed that way would never give its job token back. Like the
  unit step, it gives Verilator no ``-j``, because ``-j N`` also joins the
  model's C++ files into N files, and the one file of a row built with
  ``-j 1`` misses the cache as a whole (the ``tb_rx`` model of row 15 then
  compiled in 76 seconds instead of 10). A fault that adds or removes a
  variable changes a class header of the model, which every file includes
  through the precompiled header, so such a row still recompiles every file
  (row 159 of ``axi_out``, 65 seconds).
* The top-level models are written in C++ files of 40,000 statements
  (``TB_SPLIT`` in ``dv/tb.mk``). Every file first loads the root class's
  precompiled header (about 100 MB), so ten times fewer files than at 4,000
  cut the full model's compile from 694 to 548 CPU seconds, and the compile of
  row 121's mutant model from 359 to 252 (``make build/tb/full/Vtb``, and in
  the row's copy ``make TB_OPT=-O0 TB_COV_VFLAGS= build/tb/full/Vtb``, both
  without the cache). The test runs took the same time on either model.
* A top-level row waits for its test's run on the tree's own full model, then
  rebuilds the full model at ``-O0`` and without coverage, with its compile
  jobs from make's job server. A one-line change reorders the model's root
  class, which every C++ file of the model includes, so the cache can rarely
  serve such a model. The row's cycle limit is four times the cycles of the
  passing run, and its run stops at the first ``ERROR`` or ``FAIL`` line,
  because after a failed check the test can only end in ``FAIL`` (row 121
  then stops 1.5 seconds into ``mmio`` instead of after 48 CPU seconds). A
  test whose passing run prints such lines runs to its end.
* When ccache is installed (``.ci/run`` installs it), Verilator compiles
  through it, with the cache in the build folder. The unit step fills it, so
  a unit row recompiles only the few C++ files that its one-line change
  touches, because the scripts name the sources from the top of the tree.
* A unit row's run stops at the first line that reports a failed check (a
  line that starts with ``FAIL`` or ``ERROR``). Its cycle watchdog is lowered
  to four times the most cycles that any passing run of the unit counted (the
  ``watchdog:`` lines of the unit step's output), so a mutant that hangs its
  test is caught within minutes at ``-O0``. A unit whose passing output holds such a line runs its mutants to
  the end, and ``make mutants`` says which units do.
* ``JOBS`` sets the number of jobs make runs at once when ``-j`` is not given
  (the core count by default). The Verilator builds take their compile jobs
  from make's job server, so ``make JOBS=3 test`` never runs more than three
  compiles at once.

We measure the run in CPU time, because the machine is shared. On two cores
its length is close to the total CPU time over two, since the steps run side
by side up to the last mutant rows. One run of ``make -j4 JOBS=4 ci`` on the
tree before the cuts above, every recipe timed, gave these CPU minutes up to
the mutant step:

==================================================  ===========
Step                                                CPU minutes
==================================================  ===========
Top-level models (full 11.6, min 9.7)               21.3
Unit testbenches, 14 of 16 tests                    26.1
Lint, elaboration and the common and ord_tx tests   5.0
Top-level tests, both builds (188 runs)             16.1
Formal (14 runs)                                    4.8
Trace checks (174 runs)                             1.3
==================================================  ===========

That is 75 CPU minutes, or about 38 minutes on two cores, before the mutant
step. The mutant step and the coverage merge are not in the table.

A whole ``bash .ci/run`` from a fresh clone, with an empty HOME and on two
cores (``taskset -c 0,1``, so ``nproc`` gives 2), took 81 minutes on the
tree after these cuts and after the tests of that time were added. The
other six cores ran layout and regression jobs at the time. Its steps ended
at these times from the start:

=================================================  ==========
Step                                               Ended at
=================================================  ==========
Unit testbenches and top-level models              31 min
Formal (14 runs)                                   31.5 min
Top-level tests, trace checks and coverage         32 min
Mutant rows (123, two at a time)                   81.5 min
=================================================  ==========

The 123 mutant rows took 5,984 row-seconds in all. The six top-level rows
took 70 to 257 seconds each, and the longest row was the sby proof of row 6
(296 seconds).

The same run on eight otherwise idle cores, on a tree a few commits
later (three tests compare one more header log word), took 15.4
minutes: formal ended at 3.8 minutes, the top-level tests and the coverage
step at 6.1, and the mutant step at 15.4.

On the release tree (commit 303a76b, 19 formal runs, 122 mutant rows and the
line allocator of ``tdy_tag``), the two-core run took 59.0 minutes and
passed. Every other process of the machine was moved to cores 2 to 7 for it,
but shared its memory, part of the time in swap. Its step times were not
recorded, and the eight-core run was not repeated on this tree.

Top-level tests that fail for a known reason are listed in ``TB_KNOWN_FAIL``
of ``dv/tb.mk``. They run in every CI run and are reported as known failures,
and each has a line in the README's known issues.

Mutants
-------

The mutant table in ``dv/mutants/mutants.tsv`` holds one-line RTL faults. They
are deliberate test bugs: ``scripts/mutants.py`` applies each to a copy of the
RTL, never to the product, and runs the named unit test on the copy. A row is
killed when the test fails, by a check or by its cycle watchdog. A build error
or a wall-clock time-out is no kill.

The table only grows. When a unit's own tests first pass, its share of rows
is drawn into the table and committed before any run:

.. code-block:: sh

   python3 scripts/mutants.py draw --unit inb --test inb --count 4 rtl/tdy_inb.sv rtl/tdy_inb_wr.sv

The draw first renumbers the rows whose line has moved. It then takes
``--count`` lines of the named files, half of them control lines (conditions,
valid, ready, state), by ``shuf`` from a fixed seed (``--seed``, 7 by default)
among the lines that an operator of the fixed list can change and that no row
holds yet, gives each line an operator from the list and appends the rows.
``--test`` names the unit testbench under ``dv/unit`` that must catch them. A
row leaves the table only when its line is gone or it does not build, which
``make mutants`` reports as ``line-gone`` or ``no-build``. A survivor gets a
new check, or is shown equivalent with its reason in the waiver column, and at
most two rows of the table are waived.

Every mutant must first elaborate with slang, as the lint does, and a row
that does not is reported as ``no-build``. ``python3 scripts/mutants.py
retire`` then moves it to ``dv/mutants/retired.tsv``, and later draws never
take its line again. A row whose test is ``top:NAME`` is run against that
top-level test on a full top-level model of the mutated copy, for files that
no unit testbench contains (the port parts, ``tdy_inb`` and ``tdy_rc``). A
survivor of the first seed is run again on every variant and seed of its unit
test.

A row whose waiver column starts with ``equivalent:`` names an eqy script
(``dv/mutants/mNN.eqy``), and the row passes only when eqy proves the mutated
copy equivalent. A fault that is equivalent only for the inputs its unit can
receive names an sby script (``dv/mutants/mNN.sby``) instead. The script puts
the original and the mutated module side by side in a harness that states
those input assumptions, and the row passes only when the proof holds. Such
rows do not count as waivers.

``make mutants-top`` runs the first row of every unit (or the rows in
``MUTANTS_TOP_IDS``) against the full build's top-level suite, one top-level
model per row. It runs outside CI.

State of the table
~~~~~~~~~~~~~~~~~~

The table holds 173 rows, and 18 more are retired, 11 that do not build and
7 whose line is gone. The verdicts are those of the run of ``bash .ci/run`` on
commit 982a449.

==========  =====  ============================================================
Verdict     Count  Rows
==========  =====  ============================================================
killed      158    all others
equivalent  14     59, 86 to 89, 94, 97, 98, 131, 163, 177 and 190 with eqy, 6
                   and 101 with sby
waived      1      80
==========  =====  ============================================================

Only rows 119 to 124 name top-level tests, because no unit testbench contains
the port parts or ``tdy_inb``. Row 124 runs ``dma_ur_ca``, the test that
reaches its line (inbound error events). Row 122 ran ``p2p_cpl_held_loss`` on
a peer completion taken from the receive buffer, and is retired because that
line is gone. Rows 97 and 98 name ``dma_random`` but run eqy only, so five
rows build a top-level model.

Row 55 is killed by the check in the ``axi_out`` testbench that all sixteen
non-posted write slots are free again after the expiry test. Row 101 is
equivalent only for beat streams in which the end beat holds the LCRC where
the STP length puts it, as the MAC delivers them. The proof also lets a start
beat cut a TLP short, as after a link loss, and it replaces the CRC engine,
which the fault leaves alone, with a value common to both copies. A digest
taken from a beat with eight DWs still to cover is then always overwritten by
the next beat before the TLP ends.

Row 6 survives the ``ctl`` test, because the fault updates the offset and
data of a port's register-write bus only in cycles where its valid is low.
Its receivers (``tdy_err``, ``tdy_dpc`` and ``tdy_msg_tx``) read offset and
data only while valid is high. ``dv/mutants/m6.sby`` runs the original and
the faulty ``tdy_regs`` side by side from reset on any APB and status input,
and proves by k-induction that every output is equal, the write bus taken as
a receiver sees it (valid, and offset and data while valid is high). Every
register of the block drives an output, so these equalities are the whole
induction invariant.

Row 41 is killed by the ``msg`` unit test, whose testbench holds ready low
under a valid request, but it survives the top-level suite. The fault drops a
write request of ``tdy_msg`` when the write path is not ready in the cycle
the request is raised, and ``formal/msi`` proves that in a port the write
path is ready in every cycle the request is valid, so the fault cannot show at
the ports. The row keeps its unit test as its verdict, because the fault is
not equivalent in ``tdy_msg`` alone.

Every row was run for this state by ``make mutants`` in one dry run of the CI
on six cores.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the six harnesses under ``formal/``, every
task as a make target of its own. The tag and fence proofs are k-induction
(smtbmc with yices), so a pass holds for every trace from reset and not only
up to the induction depth. The invariants that close the induction are
assertions. Those on a unit's own state sit in the unit's assertion section,
one expression each, and run in every simulation as well. The files include
them in sby when ``FORMAL`` is defined. Those that tie the harness's reference
state to the design sit in the harness.

==========================================================  ==========================  ==============================  =============================  ===================
Property                                                    Unit, harness and task      Size                            Engine                         Result
==========================================================  ==========================  ==============================  =============================  ===================
No tag is handed out while its entry is open or in          ``tdy_tag``, ``tag/kind4``  4 entries, 4-bit timers,        smtbmc yices, k-induction      proved
quarantine, every answer closes exactly one open request                                request numbers modulo 8        depth 14
(or refuses the oldest request not yet allocated during a
flush), and a flush held for 12 cycles without completion
events leaves nothing open
No TLP is committed into the receive buffer from the        ``tdy_inb_chk``,            8 buffer lines, descriptor      smtbmc yices, k-induction      proved at both
triggering TLP (or receiver overflow at trigger severity,   ``tdy_rxq``, ``tdy_dpc``,   queues of 2, 2 ports, no ECRC,  depth 6                        widths
or two cycles after any other trigger) until ``tdy_dpc``    ``fence/prove`` (256-bit    check stage and buffer both at
accepts the release                                         beats) and                  256 or both at 512 bits
                                                            ``fence/prove_wide``
                                                            (512-bit beats)
The fence is closed over the same window and opens only     as above                    as above                        as above                       proved
two cycles after an accepted release
The read side of ``tdy_rxq`` starts only committed TLPs     as above                    as above                        as above                       proved
and its heads pass on only started ones, so no TLP from
behind the fence reaches ``tdy_ord_rx``
Reachability: timeout, containment and CRS answers,         ``tdy_tag``, ``tag/cover``  2 entries                       smtbmc yices, cover depth 24   all reached
refusal, reuse after a timeout and after a quarantining
walk, configuration request sent
Reachability: commit, trigger, release while contained,     ``fence/cover``,            as the fence proof              smtbmc yices, cover depth 24   all reached at
head output behind a closed fence, overflow trigger, fence  ``fence/cover_wide``                                                                       both widths
opening
A CRS retry leaves only for a request that is still open    ``tdy_tag``, ``tag/retry``  2 entries                       smtbmc yices, bounded          holds to depth 16
                                                                                                                        depth 16                       (bounded)
The read splitter and R engine meet the input timing        ``tdy_axi_out_rd``,         1 port, 1-bit IDs, 48 read      abc bmc3, bounded depth 36     holds to depth 36
rules of the refusal queue: push spacing, query ID held,    ``tdy_axi_out_rret``,       entries, 256 records                                           (bounded), 3.1 min
split stage idle after a pop, no second last beat within    ``refq/bmc``
two cycles of a pop
Reachability: refusal queued, second refusal, pop, pop      ``refq/cover``              as the refusal queue proof      smtbmc yices, cover depth 28   all reached by
while a refusal waits at the splitter, advance to a later                                                                                              step 23
record, re-released entry, second pop behind one entry
``tdy_msg`` raises an interrupt write only while none is    ``tdy_msg``, ``msi/msg``    port parameters (16-bit         abc pdr                        proved
held (handed over, without its B), holds at most one, and                               stamps, 4 entries)
keeps a request valid and unchanged until it is taken
``tdy_inb_wr`` is ready for an interrupt write in every     ``tdy_inb_wr``,             1 KB staging buffer, RAM        smtbmc bitwuzla, k-induction   proved
cycle where none is held, and raises ``o_msi_b_done`` only  ``msi/wr``                  read data cut                   depth 2
while one is held
Reachability: an interrupt write answered behind the B of   ``msi/wr_cover``            as ``msi/wr``                   smtbmc yices, cover depth 20   all reached
a host write, a second one taken after the B of the first
==========================================================  ==========================  ==============================  =============================  ===================

The refusal queue proof (``formal/refq``) wires the AR decoder, the read
splitter and the R engine as ``tdy_axi_out`` does, with ``tdy_axi_out_refq``
inside the splitter. Every timing rule that the queue takes from the splitter
around it is an assertion of ``tdy_axi_out_refq``, but those assertions sit in
its simulation section, which ``read_slang`` leaves out because it defines
``SYNTHESIS``, and they use the implication form that it does not take. The
harness therefore restates them as single expressions on the queue's own
signals:

* pushes are at least two cycles apart (``a_push_gap``), and a push follows its
  record's take by one cycle at a valid anchor (``a_push_after_take``,
  ``a_take_avail``, ``a_push_anchor``)
* the query ID read in the cycle before a take, an append or a push is that
  one's ID (``a_query_take``, ``a_query_append``, ``a_query_push``)
* the split stage is idle in the cycle after a pop, so a push never writes a
  queue head in the cycle of an advance (``a_head_write_once``)
* no entry has a second last beat in the cycle of its pop or the cycle after
  (``a_redo_once``)

The harness assumes reset in the first cycle only, an AR whose valid and
payload are held until it is taken, answers of ``tdy_tag`` only for read
entries whose request it has taken and not yet answered, and local read
answers likewise for ``tdy_axi_out_lcfg``. Everything else is free: R ready,
the configuration (windows, bridges, link and containment state, wait limits),
the microsecond tick in any cycle, the posted-write marks, non-posted writes,
tag readiness, and the status and lines of every answer.

The sizes are the smallest the units take: one port, 1-bit IDs (two queues)
and 64 tracker entries (48 read entries, the least that covers the reserved
shares of ``tdy_axi_out_share``). ``REFUSALS`` is a package constant, so the
queue keeps its 256 records. Induction at depth 8 failed from an unreachable
state in the first step, because the queue's reference invariants are not
readable in sby either, so the proof is bounded. Its depth of 36 is 13 cycles
past the deepest cover (step 23): the first push of a refusal is reached at
step 16, its pop at 17, the re-released entry at 20, a second push at 21, a
second pop behind the same entry at 22 and an advance to a later record at
23, and every rule looks at most two cycles back.

Two paths are not within reach at this size. A burst refused at once at its
port's share limit needs more than 64 entries of one port in use (the limit is
96), so every refusal in the proof comes from the wait limit, which takes two
cycles longer from the load. A refusal with no free record needs all 256
records in use.

On the shared machine (load about 15 on 8 cores) ``refq/bmc`` took 3.1
minutes (2.1 CPU minutes) and ``refq/cover`` 2.6 minutes (1.7 CPU minutes),
both through ``make formal``'s own result targets. A copy of
``tdy_axi_out_rd`` whose splitter ignores the queue's hold fails the split
stage rule at step 18.

The tag harness numbers requests in order and, like ``tdy_axi_out``, does not
reuse a number while its request is open. It takes flush statuses UR and
containment only, completion events for real entries with the statuses
``tdy_cpl`` produces, and requests without completion-buffer lines. The fence
harness wires the three units as ``tdy_port`` does and leaves every other
input free (beats, control registers, ``tdy_cpl`` fence pulses, ``tdy_err``
triggers, register writes and head readies). Only the RAM read data is cut.
The fence proof ends at the heads of ``tdy_rxq``, because every TLP reaches a
host or peer target through ``tdy_ord_rx``, which is not in the proof.

The ordering rules are proved without a depth bound with ``abc pdr``, one task
per property (``formal/ord_rx`` and ``formal/ord_tx``). The receive unit is
built with 4-bit stamps and four scoreboard slots, and every NP or CPL head is
offered with the stamp of the posted TLPs received before it. The transmit
unit is built with two headers per queue and 16-line data queues, and carries
one-line TLPs of at most 16 payload DWs. Each property is also a concurrent
assertion in the unit, run in every simulation.

=================================================================  ========================  ======
Property                                                           Unit, task                Result
=================================================================  ========================  ======
A NP request without IDO leaves only after every earlier posted    ``tdy_ord_rx``, ``np``    proved
TLP of the port has retired, and as soon as they have once its
output is free
A completion without RO or IDO likewise                            ``tdy_ord_rx``, ``cpl``   proved
The retirement pointer, which releases an MSI in ``tdy_msg``,      ``tdy_ord_rx``, ``msi``   proved
passes it only after the B of every host write before it
Two copies with the same posted stream and any NP and CPL heads    ``tdy_ord_rx``, ``p``     proved
keep the same P ready, posted outputs, sequence numbers and
retirement pointer
A NP head is granted only after every P TLP queued before it       ``tdy_ord_tx``, ``np``    proved
(with two helper invariants on the queue counts, proved in the
same run)
A completion without RO likewise                                   ``tdy_ord_tx``, ``cpl``   proved
A P head with its credits and room in the job FIFO is never held   ``tdy_ord_tx``, ``p``     proved
by a NP or CPL head: a queue is granted, and at most two others
while it waits
=================================================================  ========================  ======

The ``np`` property fails on the receive unit as it was before the head
judgement was latched (bounded run, counterexample at step 12), because a
read that waits at a full output while eight posted TLPs pass it is then held
back. The cover tasks (``ord_rx`` and ``ord_tx``, ``cover``) reach a head
released on its latched judgement, an MSI passed by the pointer, a posted TLP
taken while NP and CPL heads wait, a P TLP granted while NP and CPL TLPs are
queued, and NP and CPL grants with P TLPs still queued behind them.

Interrupt write handshake
~~~~~~~~~~~~~~~~~~~~~~~~~

``formal/msi`` checks the handshake between ``tdy_msg`` and the write path of
its port, which mutant row 41 depends on (see Mutants). ``tdy_port`` and
``tdy_inb`` connect ``o_msi_wr_valid``, ``i_msi_wr_ready`` and
``i_msi_b_done`` of ``tdy_msg`` straight to ``tdy_inb_wr``, so these two units
decide it alone. The proof is split between them, assume-guarantee style. Both
harnesses count the interrupt writes held, from the handshake to
``msi_b_done``, in the same way.

* The ``msg`` task builds ``tdy_msg`` with the port's parameters and leaves
  every input free, except that a B comes only while a write is held. It
  proves that the write valid is high only while no write is held, that at
  most one is held, and that a request not taken stays valid and unchanged.
* The ``wr`` task builds ``tdy_inb_wr`` with its 1 KB staging buffer and the
  RAM read data cut. The host writes, the link and containment inputs, the
  control registers, AWREADY, WREADY and the B fields are free. It checks that
  the write path is ready in every cycle where no interrupt write is held, and
  that it raises ``o_msi_b_done`` only while one is held.

The ``wr`` task makes these assumptions, and no others:

* a B comes only for a write whose AW has been taken and that has no B yet,
  because every write of a port uses its one AWID, so B answers the writes in
  AW order
* a B comes only after the last W beat of the write it answers has been taken
* the message unit raises a write only while none is held, which the ``msg``
  task proves

Each guarantee is a function of the state in its cycle, so the two tasks can
use each other's guarantee. Together they give the premise of row 41: the
write valid is high only in cycles where the write path is ready, so a request
is taken in the cycle it rises and is never held longer.

The ``msg`` task is proved with ``abc pdr``. The ``wr`` task is proved by
k-induction, with invariants in the harness that place the interrupt write in
flight. They tie the FIFO pointers and the harness counters to the contents of
the W order FIFO, the W skid FIFO and the 64-entry burst FIFO, bound the host
bursts in the W order FIFO by the issued staging slots, and give the position
of the MSI entry in the burst FIFO as the writes whose last beat has been
taken plus the last beats still ahead of its own. Skid beats carry no MSI
flag, so the harness keeps one beside each skid entry. Without the second AXI
assumption the invariants fail within 5 cycles. ``wr_cover`` reaches an
interrupt write answered behind the B of a host write (step 13) and a second
write taken after the B of the first (step 9).

On one core of the shared machine the three tasks took 2.6, 52 and 5.0
seconds (``make build/formal/msi/msg.result``, ``.../wr.result`` and
``.../wr_cover.result``).

The run times of each task are printed by ``make formal`` (the ``DONE`` line
of each run). On the shared 8-core machine the whole target has taken 6 to
15 minutes, most of it the tag proof and the transmit ``np`` task.
