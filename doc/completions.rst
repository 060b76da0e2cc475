Outstanding requests and completions
====================================

Every root port has one ``tdy_tag`` and one ``tdy_cpl``. ``tdy_tag`` owns the
port's outstanding non-posted requests. It hands out tags and completion-buffer
lines, times every request, retries configuration requests that get CRS, and
gives each request exactly one answer. ``tdy_cpl`` checks every received
completion against the request it names, writes the payload into the 4 KB
completion buffer at the byte lane the AXI read expects, and reports the
request's end to ``tdy_tag``. ``tdy_axi_out`` reads the data back once the
answer has arrived.

Both units run on ``i_clk`` and reset with ``i_rst_n`` (synchronous, active
low). Every output is driven from a register. ``o_np_ready`` and
``o_cpl_ready`` are low while ``i_rst_n`` is low and rise at the first clock
edge that samples ``i_rst_n`` high. A reset of the two units empties the tag
table, the line allocator and the completion pipeline, so ``tdy_axi_out`` must
be reset with them. The completion buffer contents are not cleared.

Tags and entries
----------------

The tag table has 64 entries. A tag is ``{generation, entry}``, with the 6-bit
entry in Tag[5:0] and the 4-bit generation in Tag[9:6]. On the wire, Tag[7:0]
goes in bits 15:8 of header DW1 and Tag[9] and Tag[8] in the T9 and T8 bits of
DW0. The generation of an entry advances each time the entry is allocated.

.. list-table:: Tag modes
   :header-rows: 1

   * - Bridge enables
     - Entries used
     - Generation sequence
     - Tag width on the wire
   * - ``tag10_req_en``
     - 0 to 63
     - 4, 5, ... 15, 4, ...
     - 10 bits, Tag[9:8] never 00b
   * - ``ext_tag_en`` only
     - 0 to 63
     - 0, 1, 2, 3, 0, ...
     - 8 bits
   * - neither
     - 0 to 31
     - always 0
     - 5 bits

Without Extended Tag Field Enable a requester may use only Tag[4:0], so the
table then allocates only entries 0 to 31 and has no generation guard. The
quarantine below still protects reused entries. An entry whose stored
generation does not belong to the current mode starts the mode's sequence at
its next allocation.

An entry is in one of four states.

.. list-table:: Entry states
   :header-rows: 1

   * - State
     - Meaning
     - Left by
   * - Free
     - can be allocated
     - allocation
   * - Pending
     - request accepted, waiting to be sent or for its completion
     - completion, timeout, CRS, flush
   * - CRS wait
     - configuration request answered with CRS, waiting to be sent again
     - retry interval, retry limit, flush
   * - Quarantine
     - request answered before its last byte arrived, or answered by a
       flush that left the link up, so completions may still arrive
     - one completion-timeout interval, flush for link loss or containment

A Pending entry is live for ``tdy_cpl`` unless a CRS retry of it is still
waiting to be sent. A completion for an entry that is not live is unexpected.

Accepting requests
------------------

``tdy_axi_out`` offers one ``tdy_np_req_t`` at a time on ``i_np_valid`` and
``i_np``. It carries the header and, for a write, one data DW, not a
transmit line. The request passes through a two-deep input register, so
``o_np_ready`` is a register and the unit accepts one request per cycle.
A request offered on ``i_np_valid`` must stay offered with the same ``i_np``
until ``o_np_ready`` takes it (``a_np_hold``). In ``tdy_port`` the valid
passes through the room check of ``tdy_rxq_room``, which keeps an offered
request's room until it is taken (Inbound receive path, Completion-region
room).
``o_tag_free`` is high when a free entry exists, neither input register
holds a request and no flush walk runs, so a request offered on the next cycle is allocated without
waiting. ``tdy_axi_out`` hands over a non-posted write only on it, which keeps
writes from waiting for a tag outside their wait limit. The request at the
head is allocated when all of the following hold:

- a free entry exists in the current tag mode;
- a range of ``lines`` free completion-buffer lines has been picked for it;
- the outgoing register towards ``tdy_ord_tx`` is empty or being emptied,
  and no CRS retry uses it in that cycle;
- no flush is running and ``i_flush`` is low.

The free entry with the lowest index is taken. The tag is written into the
header, the entry records the tracker number, the line range, the timer start
and what ``tdy_cpl`` must expect, and the TLP appears on ``o_txn`` two cycles
after its handshake on ``i_np``. A request waits at the head while the table is
full or the buffer has no free range of its size, and never overtakes an
earlier one.

``tdy_axi_out`` must fill the request as follows:

- ``lane`` is address[5:0] of the first enabled byte for memory reads, and
  the byte lane of the configuration or I/O register byte otherwise;
- ``lines`` is ``ceil((lane + bytes) / 64)`` for reads (1 to 64) and 0 for
  configuration and I/O writes;
- the TLP is a MRd, IORd, IOWr, CfgRd0/1 or CfgWr0/1 with the tag field zero.

Completion-buffer lines
-----------------------

The buffer has 64 lines of 64 bytes. A read gets ``lines`` consecutive lines
(modulo 64, so a range may wrap from line 63 to line 0), and its data is placed
from ``line_base`` on. Each line has a busy bit that is set at allocation and
cleared when ``tdy_axi_out`` frees it with ``i_line_free_valid``,
``i_line_free_base`` and ``i_line_free_count`` (up to 15 lines per cycle,
wrapping). Frees may come in any order, and a freed line can be allocated
again two cycles later wherever it lies.

The allocator (``tdy_tag_lines``) searches the busy bits for the first free
range of the head request's size at or after a start pointer, which moves to
the line after each range taken. A range is found whenever one exists
anywhere in the buffer, so lines held by one request (for example a read of an
ID whose earlier reads wait at another port) stop no other request while
enough free lines lie elsewhere. A request still needs its lines in one piece,
so a request of 64 lines waits for the whole buffer to drain.

The search result is registered and is ready for the head in the cycle the head
arrives, so one request can be allocated every cycle. Two searches run in each
cycle:

- for a head that stays, over the busy bits, for any size from 0 to 64;
- for the request behind it (the skid register, or ``i_np`` when the skid is
  empty), over the busy bits with the head's own range added, for every size
  from 0 to 8 at once, so that the late size on ``i_np`` only selects a
  result.

A request of more than 8 lines that comes directly behind the head therefore
waits one cycle longer. ``tdy_axi_out`` never sends more than 8 lines.

``tdy_axi_out`` must free every reserved line exactly once, whatever the
answer's status, and only after the answer has arrived. Freeing a line that is
not busy is an assertion failure.

Answers
-------

An answer is one ``tdy_np_rsp_t`` on ``o_rsp_valid`` and ``o_rsp``. There is
no ready, so ``tdy_axi_out`` takes an answer every cycle. ``line_base`` and
``lines`` repeat the reservation (both are 0 for a request refused during a
flush), and the data of a read that ends with ``RSP_OK`` is in those lines at
the lanes given below.

All changes that end a request go through one update port, one per cycle, in
this priority: an event from ``tdy_cpl``, the flush walk, the timer scan. Each
change names the entry, its generation and the state it expects, and it is
dropped if the entry has moved on. A request is therefore answered exactly
once, and a completion that loses against a timeout or a flush is discarded.

.. list-table:: Answers and what follows them
   :header-rows: 1

   * - Cause
     - ``status``
     - Entry afterwards
     - Error event
   * - last successful completion
     - ``RSP_OK``
     - Free
     - none
   * - UR or reserved status
     - ``RSP_UR``
     - Free for configuration, I/O and writes, otherwise Quarantine
     - none
   * - CA status
     - ``RSP_CA``
     - as for UR
     - none
   * - poisoned completion
     - ``RSP_POISONED``
     - Quarantine
     - ``UNC_POISONED`` with header (from ``tdy_cpl``) when EP is set,
       none when only the digest was bad (the check stage logs ``UNC_ECRC``)
   * - malformed completion
     - ``RSP_MALFORMED``
     - Quarantine
     - ``UNC_MALFORMED`` with header (from ``tdy_cpl``)
   * - completion timeout
     - ``RSP_TIMEOUT``
     - Quarantine
     - ``UNC_CPL_TIMEOUT`` without header (from ``tdy_tag``)
   * - CRS with CRS Software Visibility
     - ``RSP_CRS_VISIBLE``
     - Free
     - none
   * - CRS retry limit reached
     - ``RSP_UR``
     - Free
     - none
   * - flush for link loss or containment
     - ``i_flush_status``
     - Free
     - none
   * - flush with the link up (transmit stall)
     - ``i_flush_status``
     - Quarantine
     - none

Configuration, I/O and write requests are answered by a single completion, so a
UR or CA there leaves nothing on the link and the entry is freed at once. This
matters during enumeration, where many configuration reads end in UR. Any other
request that ends before its last byte has arrived is quarantined.

Completion timeout
------------------

A free-running microsecond counter advances on ``i_tick_1us``. Each entry keeps
the counter value of its last start, and a scan reads one entry per cycle, so
every entry is checked every 64 cycles. A Pending entry times out once at least
``L`` ticks have passed since acceptance (or since its CRS retry was
scheduled), where ``L`` is ``i_cto_us``, or 50,000 when ``i_cto_us`` is zero.
The answer follows within 70 cycles of the ``L``-th tick, unless completion
events hold the update port. ``i_cto_disable`` stops timeouts but not the
quarantine timer. The timer starts at acceptance, so requests still waiting in
the transmit queue are timed as well.

A quarantined entry becomes free once ``L`` ticks have passed since it entered
quarantine, where ``L`` is the value in force when the scan looks at the entry.
Lowering ``i_cto_us`` therefore shortens quarantines already running. Timer
values are 24 bits (parameter ``STAMP_W``), and the comparison is modular, so a
limit must stay below 2^24 µs. With ``i_cto_disable`` set, an entry that has
waited more than 2^24 µs may time out at a random point once timeouts are
enabled again.

CRS retry
---------

A CRS completion for a configuration request is handled in ``tdy_tag``. With
``i_bridge.crs_sv_en`` set and ``vid_read`` set in the request, the request is
answered at once with ``RSP_CRS_VISIBLE``. Otherwise the entry enters CRS wait.
Once ``i_crs_interval_us`` ticks have passed, the stored header and data DW are
sent again with the same tag, and the entry is Pending with a fresh timeout.
A retry that is still waiting for ``o_txn`` when its request is answered, for
example by a timeout, is dropped.
When ``i_crs_limit_us`` ticks have passed since the first CRS of the request,
the request is answered with ``RSP_UR`` instead, so software sees a device that
never became ready as absent. A CRS completion for any other request is
malformed.

The header and data DW of every configuration request are kept in a 64 x 128
``tdy_ram_1r1w`` indexed by entry. Retries take precedence over new requests on
``o_txn``, at most one every two cycles.

Flush
-----

A rise of ``i_flush`` starts a walk over the entries as soon as no walk
runs, unless ``i_flush`` has fallen again by then. The walk visits one entry
per cycle whenever the update port is not taken by ``tdy_cpl``. Every
Pending and CRS-wait entry is answered with the ``i_flush_status`` sampled
when the walk starts. ``i_flush_quarantine``, sampled at the same time,
decides what the walk leaves behind:

- Low, for a link loss or containment: every entry becomes free,
  quarantined ones included. The device lost its requests with the link, so
  no completion for them can arrive.
- High, for a transmit stall without containment: every entry the walk
  answers enters quarantine, and free and quarantined entries are left
  alone. The link stays up, so the device may still answer a request that
  left before the stall, and a request still held in the transmit register
  can leave after its answer.

``tdy_port_req`` drives ``i_flush_quarantine`` high while DL_Active holds
and ``tdy_dpc`` gives a flush status other than ``RSP_CONTAINED``.

A completion that arrives for a quarantined entry is unexpected (Completion
checks). It is dropped and logged, writes no buffer line and does not end the
quarantine. The quarantine ends ``L`` ticks after the answer, as after a
timeout. This also holds with ``i_cto_disable`` set, because a request that
never reached the device would otherwise hold its tag until the next link
loss. With the timeout disabled, a completion that comes later than ``L``
can therefore meet a reused entry, where only the generation check (none in
5-bit mode) can reject it. Note that the entries of a stalled port stay in
quarantine for up to ``L`` (50 ms by default), so requests behind the stall
can find the table full and wait at the head, and ``tdy_axi_out`` answers a
non-posted write that waits past its limit with SLVERR.

A walk takes 64 cycles plus one per completion event that arrives during it.
While ``i_flush`` stays high, a further walk starts only if the previous one
has left work for a walk of the current kind: an open entry when
``i_flush_quarantine`` is high, any entry that is not free when it is low.
Nothing is allocated while ``i_flush`` is high, so a flush held through a
long link-down walks once. ``o_flush_active`` is high while a walk runs, and
the containment unit waits for it to fall before it clears its busy bit.

No request is allocated while ``i_flush`` is high or a walk runs, and
``o_tag_free`` is low while a walk runs. A request that reaches the head of
the input register while ``i_flush`` is high is answered at once, in the next
cycle in which the update port gives no answer, with the flush status,
``line_base`` 0 and ``lines`` 0. It never gets a tag or lines, so nothing is
to be freed for it. We answer rather than hold, because the port may be held
in flush for as long as its link is down, and a held request would hang its
AXI read. Requests keep being accepted during a flush and are answered this
way, at most one per cycle.

A walk can outlast its flush request, for example after the one-cycle flush
of a transmit stall or a link that returns within a walk. A request that
reaches the head while such a walk runs with ``i_flush`` low waits at the
head and is allocated when the walk ends, so at most one walk.

Completion checks
-----------------

``tdy_cpl`` takes one receive line per cycle on ``i_cpl_valid`` and ``i_cpl``
and never deasserts ``o_cpl_ready`` after reset. The entry is Tag[5:0] of the
completion, read directly. These checks decide the outcome, in this order:

1. Unexpected, dropped with ``UNC_UNEXPECTED_CPL`` and the header: the entry is
   not live, an earlier completion already ended the request, the generation
   Tag[9:6] differs from the entry's, the Requester ID differs from
   ``i_requester_id``, or the type is CplLk/CplDLk.
2. CRS status: passed to ``tdy_tag`` for a configuration request, malformed
   otherwise.
3. Malformed for a successful completion when any of these holds:

   - it carries data for a write, or no data for a read;
   - Byte Count (0 meaning 4096) differs from the bytes still expected;
   - Lower Address differs from address[6:0] of the next expected byte;
   - it completes the request (Byte Count not above ``4 x Length -
     LowerAddress[1:0]``) and Length is not exactly the DWs needed;
   - it does not complete the request and its last byte does not end on a
     64-byte boundary.

4. Poisoned (EP set) ends the request with ``RSP_POISONED``.
5. UR (and the reserved status values) and CA end the request with ``RSP_UR``
   or ``RSP_CA``.

For configuration and I/O requests the expected Byte Count is 4 and the
expected Lower Address is 0, and for writes they are the same. For memory
reads the expected values come from the request's Length, byte enables and
address, and they advance with every good split. A zero-length read expects a
Byte Count of 1.

Uncorrectable errors are logged through ``o_err_evt`` with ``hdr_valid`` and
the completion's header. An unexpected completion is reported as advisory
unless its severity is fatal. When the error is unmasked and its severity is
enabled for DPC by ``i_port_ctl.dpc_trigger_en``, ``o_fence_close`` pulses in
the same cycle as the event. For these errors the fence position is the point
of detection, not the completion, because the completion has already left the
receive buffer.

Completion buffer
-----------------

A byte at offset ``n`` from the start of a read, with ``lane`` the first byte's
lane, is placed in line ``line_base + (lane + n) / 64`` (modulo 64) at byte
``(lane + n) mod 64``. For configuration and I/O reads the DW is placed in the
DW of ``lane``. Bytes outside the requested range in the first and last line
are undefined. Only successful, non-poisoned completions write the buffer, and
every write lies inside the request's reservation.

Because each split other than the last ends on a 64-byte boundary, no line
holds bytes of two completions, so lines are written whole without a merge.
The payload is rotated by ``(d - 16) mod 64`` bytes, where ``d`` is the lane of
the DW that holds the first payload byte, because the payload starts at DW4 of
the first receive line. The buffer is split into an even-line
and an odd-line ``tdy_ram_1r1w`` of 32 x 512. A receive line writes at most one
line of each bank, which lets the end of a completion write its final partial
line in the same cycle as the one before it.

``tdy_axi_out`` reads with ``i_cbuf_rd`` and ``i_cbuf_addr`` and gets the line
on ``o_cbuf_data`` in the next cycle. A line's last write happens before the
answer for its request is issued.

Latencies
---------

.. list-table:: Cycle counts (from the cycle of the input handshake)
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ``i_np`` handshake
     - ``o_txn_valid`` with the tag
     - 2 (when not blocked)
   * - ``i_np`` handshake
     - entry live for ``tdy_cpl``
     - 2
   * - ``i_cpl`` first line
     - ``o_err_evt``, ``o_fence_close``
     - 3
   * - ``i_cpl`` last line
     - buffer write done
     - 4
   * - ``i_cpl`` last line
     - ``o_rsp_valid``
     - 5
   * - ``i_cbuf_rd``
     - ``o_cbuf_data``
     - 1

Ports between the two units
---------------------------

.. list-table:: ``tdy_tag`` to ``tdy_cpl``
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``o_live``
     - 64
     - entry is Pending with no CRS retry waiting to be sent
   * - ``o_live_gen``
     - 64 x 4
     - generation of each entry
   * - ``o_alloc_valid``
     - 1
     - an entry was allocated, the fields below are valid
   * - ``o_alloc_entry``
     - 6
     - entry
   * - ``o_alloc_bytes``
     - 13
     - Byte Count expected in the first completion (1 to 4096)
   * - ``o_alloc_lower_addr``
     - 7
     - Lower Address expected in the first completion
   * - ``o_alloc_lane``
     - 6
     - lane of the first byte in the first line
   * - ``o_alloc_line_base``
     - 6
     - first reserved line
   * - ``o_alloc_read``
     - 1
     - completions carry data
   * - ``o_alloc_cfg``
     - 1
     - configuration request, CRS allowed

.. list-table:: ``tdy_cpl`` to ``tdy_tag``
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``o_upd_valid``
     - 1
     - the request of this entry ends, or got CRS
   * - ``o_upd_entry``
     - 6
     - entry
   * - ``o_upd_gen``
     - 4
     - generation from the completion's tag
   * - ``o_upd_crs``
     - 1
     - CRS received (status ignored)
   * - ``o_upd_status``
     - 3
     - answer for the request

Structure
---------

``tdy_tag`` is split into these modules, connected by name:

.. list-table:: Parts of ``tdy_tag``
   :header-rows: 1

   * - Module
     - Contents
   * - ``tdy_tag``
     - entry table, free-entry pick, generations, flush walk, allocation,
       entry update and answers
   * - ``tdy_tag_lines``
     - busy bits of the completion-buffer lines and the registered range
       search
   * - ``tdy_tag_req``
     - head and skid registers on ``i_np``, Byte Count and Lower Address of
       the head request
   * - ``tdy_tag_scan``
     - microsecond time base and the timer scan, one entry per cycle
   * - ``tdy_tag_upd``
     - update port: picks a completion event, the flush walk or a scan event
       and decides what it does to its entry
   * - ``tdy_tag_fwd``
     - transmit register towards ``tdy_ord_tx``, which holds the header and
       data DW and builds the line at its output, and the CRS retry sender
       with its header RAM
   * - ``tdy_tag_pkg``
     - entry states and event kinds

Verification
------------

The unit testbench in ``dv/unit/tag_cpl`` drives both units together. It has a
requester in place of ``tdy_axi_out``, a completer that splits read data at
64-byte boundaries in address order from a memory model, and a checker that
reads every requested byte back through ``i_cbuf_rd``. It runs these phases on
a fixed seed, with random backpressure on ``o_txn``, gaps between completion
lines, interleaved completions of different requests and line frees in random
order:

- random reads of 1 to 4096 bytes and configuration reads and writes, in each
  tag mode;
- every bad completion of the table above, on memory reads and on
  configuration reads and writes, in 10-bit and 8-bit mode;
- CRS with two retries, CRS until the limit, and CRS with Software Visibility;
- timeouts, with the answer time checked against the tick count;
- a completion after its timeout, with four new requests behind it at the same
  low address bits, in both tag modes;
- a poisoned first split whose later splits arrive after four more requests;
- two flushes during traffic, with answers checked (requests refused without
  a tag included) and traffic resumed after;
- a transmit stall flush with the link up over four sent and held reads, in
  5-bit mode and in 8-bit mode with the timeout disabled. Four reads of the
  same size and low address bits follow at once and must get other entries,
  the late completions of the flushed reads must be unexpected and write no
  line, and the lowest flushed entry must be allocated again after one
  interval;
- short first splits followed at once by the next split of the same read,
  which exercises the forwarding of request progress in ``tdy_cpl``;
- every request type repeated once more right behind the completion that ended
  it, which must be unexpected;
- three reads held without completions while 200 reads of up to 8 lines
  pass them, which must all be answered before the held ones;
- a reset of both units in mid-traffic, with a request and a stray completion
  presented in the first cycle after reset.

The testbench keeps its own record of open and quarantined entries and fails
if an entry is handed out while open, or while quarantined for less than
``L - 1`` tick periods. It also keeps its own busy bit per buffer line, set
from ``o_alloc_line_base`` and the request's own line count and cleared at
each free, and fails if a reservation takes a line that is still busy, an
answer names another base than its reservation, or any line is left busy at
the end of a phase. Error events, fence pulses and buffer writes of dropped
completions are counted and checked.

The SymbiYosys proof in ``formal/tag`` runs ``tdy_tag`` at four entries with
4-bit timers, arbitrary completion events, ticks, flushes and backpressure. It
checks these properties, which ``tdy_tag`` also carries as concurrent
assertions:

- an entry is never allocated while its request is open, nor within ``L``
  ticks of a quarantining answer unless a walk with ``i_flush_quarantine``
  low ran. Every answer of a walk with ``i_flush_quarantine`` high counts as
  quarantining;
- in 10-bit mode the generation is never below 4;
- every answer closes exactly one open request, or refuses the oldest request
  not yet allocated while a flush runs;
- a flush held for twelve cycles without completion events leaves no request
  open.

Requests in the proof reserve no lines and are never freed, so the line
allocator is covered by simulation only.

Results
-------

.. list-table:: Runs of the unit checks
   :header-rows: 1

   * - Check
     - Command
     - Result
   * - unit testbench, flop and macro RAM models, seeds 1 to 3
     - ``make unit-tag_cpl``
     - about 41,000 checks per seed, 0 failed
   * - proof, four entries, k-induction at depth 14
     - ``sby -f formal/tag/tag.sby kind4``
     - proved in 44 s
   * - reachability of the proof's cover points, two entries
     - ``sby -f formal/tag/tag.sby cover``
     - all seven reached by step 13
   * - CRS retry sent only for an open request, two entries
     - ``sby -f formal/tag/tag.sby retry``
     - holds to depth 16

The cover run reallocates a timed-out entry by step 13 and an entry
quarantined by a walk by step 12, so one quarantine at the proof's 2-tick
limit fits within the induction depth. Longer CRS retry sequences and the
line allocator are covered by simulation only.
