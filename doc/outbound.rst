Outbound path
=============

``tdy_axi_out`` is the AXI4 subordinate that carries CPU MMIO and ECAM
accesses to the four root ports. It takes AW, W and AR independently, decodes
every request against eight outbound windows, turns it into TLPs for one port
or into a local access of a root port header, and returns every response in
AXI order per ID. One instance serves all ports.

The unit is split into the decode pipeline (``tdy_axi_out_dec``, one instance
for AR and one for AW), the read side (``tdy_axi_out_rd``, which only connects
its children, listed under Tracker, and ``tdy_axi_out_rret`` for the R
channel), the write
side (``tdy_axi_out_wr`` and its stages, see Writes), write-response
ordering (``tdy_axi_out_bord``) and
the local configuration engine (``tdy_axi_out_lcfg``). Local types are in
``tdy_axi_out_pkg``.

Ports
-----

Per-port groups are arrays indexed by port (``NUM_PORTS``, default 4). The
parameters are ``NUM_PORTS``, ``S_ID_W`` (AXI ID width, default 8) and
``TRACK_ENTRIES`` (default 256).

===============================================  ======  ===========================  =================================================
Port                                             Dir     Width                        Use
===============================================  ======  ===========================  =================================================
``i_clk``, ``i_rst_n``                           in      1                            clock, synchronous active-low reset
``i_tick_1us``                                   in      1                            one-cycle pulse every microsecond 
``i_s_aw*``, ``i_s_w*``, ``o_s_b*``              in/out  AXI4, 512-bit data           write channels
``i_s_ar*``, ``o_s_r*``                          in/out  AXI4, 512-bit data           read channels
``i_glb_ctl``                                    in      ``tdy_glb_ctl_t``            windows, root bus, ECAM bus range, UR modes
``i_bridge``                                     in      ``tdy_bridge_cfg_t``         bridge windows, bus numbers, MPS, MRRS, ARI (per port)
``i_port_up``, ``i_port_contained``              in      1 per port                   DL_Active, containment
``i_tx_stall_us``                                in      TIMER_US_W per port          wait limit of non-posted writes and reads, 0 off
``o_txp_valid``, ``o_txp``, ``i_txp_ready``      out     ``tdy_tx_line_t`` per port   MemWr lines to the posted queue
``o_np_valid``, ``o_np``, ``i_np_ready``         out     ``tdy_np_req_t`` per port    non-posted requests to ``tdy_tag``
``i_tag_free``                                   in      1 per port                   ``tdy_tag`` has a free entry and no waiting request
``i_rsp_valid``, ``i_rsp``                       in      ``tdy_np_rsp_t`` per port    answers from ``tdy_tag``, no ready
``o_line_free_valid``, ``_base``, ``_count``     out     1, 6, 4 per port             completion-buffer lines handed back
``o_cbuf_rd``, ``o_cbuf_addr``, ``i_cbuf_data``  out/in  1, 6, 512 per port           completion-buffer read, data one cycle later
``o_lcfg_valid``, ``o_lcfg``, ``i_lcfg_ready``   out     ``tdy_lcfg_req_t`` per port  root port header access in ``tdy_cfg``
``i_lcfg_rsp_valid``, ``i_lcfg_rdata``           in      1, 32 per port               local read data
===============================================  ======  ===========================  =================================================

AWCACHE, AWPROT, ARCACHE and ARPROT are ignored. While ``i_rst_n`` is low,
``o_s_awready``, ``o_s_wready`` and ``o_s_arready`` are low, and every output
valid is low.

Decode
------

Every AR and AW goes through the same four-stage decode. The pipeline never
stalls, because a request is only accepted when the stage behind it has room.

#. Window match. Window ``w`` matches when its type is not off and
   ``addr[63:size_log2] == base[63:size_log2]``. The lowest matching window
   wins. No match gives DECERR and no TLP.
#. Translation. ``taddr[63:12] = (addr[63:12] & offset mask) +
   translation[63:12]`` and ``taddr[11:0] = addr[11:0]``. Bits [11:0] of the
   translation are ignored, so a 4 KB page of AXI space is a 4 KB page of PCI
   space and byte lanes are kept.
#. Port compares, all on ``taddr``, described below.
#. Classification and the port checks.

A burst must not cross 4 KB (AXI rule), so every request targets exactly one
port. Burst types are handled as follows:

* INCR is supported with every size from 1 to 64 bytes and any start address.
* FIXED with AxLEN = 0 is treated as INCR. FIXED with more beats gets SLVERR.
* WRAP and the reserved type get SLVERR.
* Exclusive accesses (AxLOCK = 1) are performed as normal accesses and get
  OKAY, never EXOKAY. Exclusive access is not supported.

Memory and I/O routing
~~~~~~~~~~~~~~~~~~~~~~

A memory window routes ``taddr`` to the lowest port ``p`` for which one of
these holds:

* ``mem_en``, ``mem_base <= mem_limit``, ``taddr[63:32] == 0`` and
  ``mem_base <= taddr[31:0] <= mem_limit``;
* ``mem_en``, ``pref_base <= pref_limit`` and
  ``pref_base <= taddr <= pref_limit``.

An I/O window routes to the lowest port with ``io_en``, ``io_base <=
io_limit``, ``taddr[63:32] == 0`` and ``io_base <= taddr[31:0] <= io_limit``.
No port found is a master abort, answered as UR without a TLP.

Configuration decode
~~~~~~~~~~~~~~~~~~~~

A configuration window treats ``taddr`` as an ECAM address: bus =
``taddr[27:20]``, device = ``taddr[19:15]``, function = ``taddr[14:12]`` and
register = ``taddr[11:2]``. The bus number is absolute, so a window whose
offset 0 must be bus ``root_bus`` is programmed with ``translation = root_bus
<< 20``. The rules apply in this order:

#. Bus below ``root_bus`` or above ``ecam_bus_last``: UR.
#. Bus equal to ``root_bus``: device ``d < NUM_PORTS`` with function 0 is the
   header of root port ``d`` in ``tdy_cfg`` (local access, no TLP). Any other
   device or function is UR.
#. Bus equal to ``sec_bus`` of the lowest such port ``p``: device 0 gives a
   Type 0 request to port ``p``. Other devices give UR, unless ``ari_fwd_en``
   is set, in which case every device number is sent as Type 0 with the
   device and function fields unchanged (they form the 8-bit ARI function
   number).
#. Bus in ``(sec_bus, sub_bus]`` of the lowest such port: Type 1 request.
#. Anything else: UR.

Configuration and I/O shape
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A configuration, I/O or local access must be a single beat inside one DW,
that is AxLEN = 0 and AxSIZE <= 2. Anything else gets SLVERR and no TLP. The
bytes addressed are ``addr`` up to the end of the size-aligned block.

Port state
~~~~~~~~~~

For a request that would send a TLP to port ``p``, ``i_port_contained[p]``
gives SLVERR and, failing that, ``!i_port_up[p]`` gives UR, both at once and
without a TLP. Local accesses to a root port header ignore the port state.

Immediate answers
~~~~~~~~~~~~~~~~~

================================  ==========================  =====================
Cause                             Read                        Write
================================  ==========================  =====================
no window                         DECERR, data 0              DECERR
WRAP, reserved, long FIXED        SLVERR, data 0              SLVERR
bad configuration or I/O shape    SLVERR, data 0              SLVERR
port contained                    SLVERR, data 0              SLVERR
UR (master abort, port down)      UR mapping                  UR mapping
================================  ==========================  =====================

The UR mapping uses ``ur_cfg_slverr`` for configuration requests and
``ur_mem_slverr`` for memory and I/O requests. When the bit is 0 a read gets
OKAY with all-ones data and a write gets OKAY. When it is 1 both get SLVERR.
An immediate answer covers every beat of the burst, and the W beats of a
refused write are taken and dropped.

TLP headers
-----------

Every TLP has TC 0, attributes 0, no digest, EP 0, AT 0 and tag 0 (``tdy_tag``
fills in the tag of a non-posted request). The requester ID is ``{root_bus,
device = port, function 0}``.

=========  ==============================  ======  =======================
Request    Fmt and type                    Length  Address
=========  ==============================  ======  =======================
MemRd      3DW if ``taddr[63:32] == 0``,   1-128   ``taddr[63:2]``
           else 4DW, type 00000b
MemWr      as MemRd, with data             1-128   ``taddr[63:2]``
IORd/IOWr  3DW, type 00010b                1       ``taddr[31:2]``
CfgRd0/1   3DW, type 00100b / 00101b       1       bus, device, function,
                                                   register[11:2]
=========  ==============================  ======  =======================

A configuration request carries ``register[11:8]`` in the Extended Register
Number field and ``register[7:2]`` in the Register Number field. A
single-DW request has Last DW BE 0000b.

Writes
------

Write stages
~~~~~~~~~~~~

``tdy_axi_out_wr`` only connects the stages of the write side:

==========================  ===========  ===================================================
Module                      Instance     Contents
==========================  ===========  ===================================================
``tdy_axi_out_wr_cmd``      ``u_cmd``    AW credit, queue of 4 decoded commands
``tdy_axi_out_wr_beat``     ``u_beat``   W queue of 4 beats, strobe masking, beat register,
                                         local writes
``tdy_axi_out_wpack``       ``u_wpack``  posted write packer, in stages of its own (see
                                         Posted memory writes)
``tdy_axi_out_wr_npq``      ``u_npq``    non-posted write slots, per-port queues, their
                                         wait limit and order against posted writes
``tdy_axi_out_wr_bdone``    ``u_bdone``  done events and B responses for ``tdy_axi_out_bord``
==========================  ===========  ===================================================

An AW takes a command credit at its handshake, ahead of its decode, and gives
it back when the last W beat of its burst is taken. AW therefore waits while
4 bursts are in decode or decoded and not yet written.

The burst at the head of the command queue takes W beats in order. A memory
beat goes straight to the packer. Every other beat is held in the beat
register until it is queued, refused, answered or taken by the local engine,
which is one cycle unless the local engine is busy. A configuration, I/O or
local write is a single DW, so the beat register keeps only the addressed DW
and its byte enables. Each slot of the non-posted writes keeps its response
slot and UR class in flip-flops. No table of the write side passes the
4,096-bit RAM threshold (the W queue is the largest at 2,308 bits), so all of
them are flip-flops.

Posted memory writes
~~~~~~~~~~~~~~~~~~~~

The strobes of every W beat are first masked to the bytes that the beat
addresses (strobes outside them are ignored). The posted write packer
(``tdy_axi_out_wpack``) then cuts the bytes of the burst into MemWr TLPs by
one greedy pass over its DWs in address order. A DW with byte enables ``be``
can *extend* a TLP when ``be`` is 1111b, 1110b, 1100b or 1000b, and can *join*
a TLP when ``be`` is 1111b, 0111b, 0011b or 0001b. A DW continues the TLP of
the DW before it exactly when all of these hold:

* the DW before it can extend and this DW can join;
* both DWs are in one beat, or in consecutive beats of a burst with 64-byte
  beats (AxSIZE = 6);
* the address of this DW is not a multiple of the split size ``S = min(128 <<
  mps, 512)`` bytes, where ``mps`` is ``i_bridge[p].mps`` of the target port.

Every other non-empty DW starts a new TLP, and empty DWs are skipped. ``mps``
is sampled at the first beat of each burst. Examples, lowest DW first:

==============================================  ==========================================
Byte enables                                    TLPs
==============================================  ==========================================
1111 1111 1111 1111 ... inside one split        one TLP for all of it, across beats
1100 1111 0011                                  one TLP, First BE 1100b, Last BE 0011b
1111 0110 1111                                  three TLPs, the middle one 1 DW with BE 0110b
0111 1111                                       two TLPs, because 0111b cannot extend
0101                                            one 1-DW TLP with First BE 0101b
DW 15 of a beat 1111, DW 0 of the next 1110     two TLPs, because 1110b cannot join
full strobes from 024h to 0FFh, S = 128         024h to 07Fh (23 DW), 080h to 0FFh (32 DW)
64 full beats from a 4 KB boundary, S = 512     eight TLPs of 128 DW
==============================================  ==========================================

The result always obeys the byte-enable rules: a 1-DW TLP has any First BE
and Last BE 0000b, and a longer one has a First BE that ends at byte 3, a Last
BE that starts at byte 0 and full DWs between. The QW-aligned 2-DW exception
is not used. Splits are aligned to ``S``, so no TLP exceeds MPS and none
crosses 4 KB. ``S`` is capped at 512 bytes, the largest MPS that ``tdy_cfg``
accepts, to bound the packer's buffer.

Narrow bursts (AxSIZE below 6) keep the single-beat rule. Every beat is cut on
its own, even when several beats address one 64-byte line, so a TLP never
spans two narrow beats.

A TLP goes to ``o_txp[p]`` as ``ceil(Length / 16)`` lines. The first line has
``sop`` and the header, the last has ``eop``, and the payload is packed from
byte 0 of the first line, 64 bytes per line, starting with the DW that holds
the first enabled byte. Bytes of the last line past Length are undefined.

The packer is a pipeline:

#. The scan stage takes one beat per cycle. It holds the run that reaches DW
   15 open until the next beat shows whether it continues, and it cuts one TLP
   per cycle into a descriptor queue of 4.
#. Every beat with a strobe set is written into a beat buffer of 16 beats, in
   two banks of 8 (even and odd beats) so that the two beats that feed one
   line are read in the same cycle.
#. The issue stage reads one line per cycle for the TLP at the head of the
   descriptor queue and frees its beats as it goes. The last beat of a TLP is
   kept when the next TLP starts in it.
#. The realign stage builds line ``n`` of a TLP whose first DW sits at lane
   ``f`` from lanes ``f`` to 15 of beat ``n`` and lanes 0 to ``f-1`` of beat
   ``n+1``, a 16-way DW multiplexer per lane, and loads the port's output
   register.

``tdy_axi_out_wpack`` only connects its stages:

============================  ====================  ===============================================
Module                        Instance              Contents
============================  ====================  ===============================================
``tdy_axi_out_wpack_scan``    ``u_scan``            scan stage, descriptor queue, buffer write
                                                    pointer and fill count
``tdy_axi_out_wpack_bank``    ``g_bank[b].u_bank``  one bank of the beat buffer
``tdy_axi_out_wpack_line``    ``u_line``            buffer read pointer, issue and realign stages,
                                                    output registers of every port
============================  ====================  ===============================================

The line stage reports the beats it frees in each cycle, and the scan stage
counts them against its writes to hold the fill count of the buffer.

A TLP is only issued once its last beat has been scanned, because its Length
and Last BE travel on the first line. A TLP of 512 bytes touches at most 9
beats, so the buffer holds one TLP and the start of the next. A TLP never has
more lines than the beats it touches, so bursts with full strobes run at one W
beat per cycle into a ready posted queue. A beat that ends ``k`` TLPs takes
``k`` cycles in the scan stage.

B OKAY is counted as early response. It is given when the last line of the
last TLP of the burst has been accepted by ``o_txp`` of the port. When the
last beat of a burst ends no TLP, the packer passes a marker down the pipeline
instead, and the burst is answered once the port's output register is empty.

Because AXI4 W is in order across IDs, a burst for a port whose posted queue
is full holds W for every port. ``tdy_ord_tx`` bounds that wait with the
transmit stall limit, after which it accepts and discards.

Non-posted writes
~~~~~~~~~~~~~~~~~

A configuration or I/O write is one beat. Its DW goes into the data DW of the
request with First BE from the strobes of the addressed bytes. The write
takes one of 16 non-posted write slots, of which a port may hold at most 4,
and enters its port's queue of 4. A slot is held until the write is answered.
The W channel never waits for a tag:

* no free slot, the port holding 4 slots, or the port's queue full: SLVERR at
  once, no TLP;
* waiting in the queue longer than ``i_tx_stall_us[p]`` microseconds: the
  write leaves the queue with SLVERR and no TLP;
* the write leaves the queue for ``o_np[p]`` only when every posted write to
  its port whose AW handshake came in an earlier cycle has had its last TLP
  taken by ``o_txp[p]`` (see Order against posted writes), the port's request
  register is empty and ``i_tag_free[p]`` shows that ``tdy_tag`` holds no
  waiting request and has a free entry, so the write gets its tag at once and
  never waits for one outside the queue;
* the B response follows the write's ``tdy_np_rsp_t``.

================  ==================================================
Status            B response
================  ==================================================
RSP_OK            OKAY
RSP_UR            UR mapping (configuration or memory class)
other statuses    SLVERR
================  ==================================================

A write to a root port header goes to ``tdy_cfg`` over ``o_lcfg`` and gets
OKAY when ``tdy_cfg`` answers it. ``tdy_cfg`` answers every access, read or
write, with one ``i_lcfg_rsp_valid`` pulse.

Write-response order
~~~~~~~~~~~~~~~~~~~~

Every AW takes one of 32 response slots when it is accepted, and the slot is
appended to the list of its ID in ``tdy_id_list``. A slot is sent on B when it
is done and is the head of its list, with round-robin between such heads.
Early, late and immediate responses therefore keep AW order within each ID,
and different IDs are independent. AW is accepted while a slot is free.

``tdy_id_list`` keeps, per ID, the tail entry and a busy bit, and per entry a
head flag and a link to the next entry. An append goes to the tail of its ID,
or starts a new list when the ID is idle. Only a head is released, and its
successor is the head from the next cycle. When the release empties a list
and an append of the same ID comes in the same cycle, the appended entry is
the new head. The flags and links are flops, so a release takes one cycle
whatever the list length.

Reads
-----

Splitting
~~~~~~~~~

The bytes of a read burst run from its address up to the end of the last
beat's size-aligned block. Memory reads are cut at every multiple of
``S = min(128 << mrrs, 512)`` bytes, with ``mrrs`` sampled when the burst
reaches the splitter, so no split exceeds MRRS or 8 completion
lines, and none crosses 4 KB. A configuration or I/O read is one split of one
DW. A local read and an immediately answered read are one split covering all
beats. Each split is one tracker entry and, for a TLP, one ``tdy_np_req_t``
with:

* ``track`` the entry, ``lines = last[11:6] - first[11:6] + 1`` (0 for a split
  without a TLP), ``lane = first[5:0]``;
* ``is_cfg`` for Type 0 and Type 1 reads, and ``vid_read`` when the register
  is 0 and First BE covers bytes 0 and 1.

Split boundaries are multiples of 64 bytes and a beat never crosses a 64-byte
boundary, so every beat lies in exactly one split.

Tracker
~~~~~~~

The tracker has TRACK_ENTRIES indexes. Indexes 0 to TRACK_ENTRIES-17 are read
entries and the top 16 are the non-posted write slots, so ``track`` on
``i_rsp`` tells reads from writes. Read entries come from a free list (a count
of never-used entries, then a FIFO of returned ones), so no search is needed.
Each entry holds its request in a RAM, its R-side description in a second RAM,
the data of a local read in a third, and its state (done, status, line base,
lines, list links) in flops. All three RAMs are 256 deep and go through
``tdy_ram_1r1w``.

Apart from two small selects, ``tdy_axi_out_rd`` only connects its children,
which follow the stages of a read:

============  =========================  ================================================
Instance      Module                     Contents
============  =========================  ================================================
``u_split``   ``tdy_axi_out_rd_split``   AR credit, command queue of 8, splitter, order
                                         against posted writes, split stage 1 register
``u_free``    ``tdy_axi_out_rd_free``    never-used count and FIFO of returned entries
``u_share``   ``tdy_axi_out_share``      entry shares and the wait limit
``u_hdr``     ``tdy_axi_out_rd_hdr``     split stage 2: request header, R description,
                                         local read queue of 2
``u_entry``   ``tdy_axi_out_rd_entry``   used and done flags and the AXI ID of every
                                         entry, sendable entries
``u_answer``  ``tdy_axi_out_rd_answer``  status, line base and line count of every entry
``u_list``    ``tdy_id_list``            entries of each ID in AR order
``u_refq``    ``tdy_axi_out_refq``       refused reads held outside the tracker
``u_issue``   ``tdy_axi_out_issue``      per-port pending lists and request registers
============  =========================  ================================================

The per-entry tables of ``u_entry`` and ``u_answer`` stay in flip-flops. The
R engine takes the ID, status and lines of the entry it picks in the cycle of
the pick, and the answer table (13 bits by 240 entries, 3,120 bits) and the ID
table (1,920 bits) are both below the 4,096-bit limit at which the RAM
wrappers use a macro. The answer table is also written by every port's
response, by local reads and by refusals in the same cycle, which a RAM with
one write port could not take.

Entries of one ID form a linked list in AR order, kept by ``tdy_id_list``
(the same module keeps the write-response order). A split that sends a TLP is
also linked into its port's pending list and waits there until the port's
``o_np`` register is free. A port whose ``tdy_tag`` has no tag or line holds
only its own pending list, so reads to other ports go on. AR is accepted while
the read command queue has room, and the splitter takes one entry per split.

Order against posted writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read must reach the link after every posted write to its port whose AW
handshake came in an earlier cycle, even when the write's W beats are still
arriving. Every AW marks its response slot as pending from its handshake
until its decode shows no posted memory write or the last line of its last
TLP has been taken by ``o_txp``. Once decoded, the mark names the write's
port. An AR takes the set of pending slots of its handshake cycle with it
through the decode and the command queue, and the splitter does not split a
read that sends a TLP while any of those slots is still pending for the
read's port. A read that waits holds the splitter, and reads behind it wait
too, until the write's W beats have arrived and its TLPs are queued, which
the transmit stall limit bounds.

A slot is given to a new AW once its write has been answered on B, possibly
while a read that carries it is still decoded or queued. In every cycle,
each set in the decode stages, the command queue and the splitter drops the
slots whose mark is clear, and a new AW only takes a slot whose mark is
clear. No set therefore holds a slot that a later AW has taken, and a read
never waits for a write whose AW came after its AR, whatever that write
waits for. The sets of the command queue are kept in flip-flops beside its
FIFO for this reason.

A configuration or I/O write follows the same rule, but it does not need the
marks. W beats are taken in AW order, so when the write's beat enters its
port's queue, every earlier burst has already entered the posted write
packer and no later one has. The packer ends the bursts of one port in the
order they entered. We therefore keep per port:

* a count of its bursts in the packer, raised when the last beat of a burst
  enters and lowered when the burst gets its early response (the last line of
  its last TLP taken by ``o_txp[p]``, or its marker passed);
* per queue entry, that count as it stood when the write was queued, less a
  burst that ends in the same cycle, lowered by one at each burst the port
  ends until it is zero.

The head of the queue is offered to ``tdy_axi_out_issue`` only while its
count is zero. A burst whose AW came after the write is never counted, so
later posted writes cannot hold it, and the wait ends once the earlier bursts
have been taken by the port. The time spent here counts toward the queue's
wait limit.

Entry shares
~~~~~~~~~~~~

The read entries are shared out so that no port can take the entries that the
others need. Each port is a class for its splits that send a TLP, and local
reads, immediate answers and refused reads that take an entry form one more
class.

==========================  ========  =====
Class                       Reserved  Limit
==========================  ========  =====
each port                   32        96
reads without a TLP         16        none
==========================  ========  =====

A class can always use its reserved entries and, beyond them, any free entry
that is not reserved for another class, up to its limit. The limit of 96 is
the port's 64 tags plus 32, the split count of a 4 KB burst at 128-byte
splits, so one port alone keeps all its tags busy with a whole burst split
and waiting behind them. The reservation of 32 lets every port start a burst
of any size while the others hold all they can. With four ports the
reservations take 144 of the 240 read entries and 96 are shared, so a port
whose device stops answering holds at most 96 entries and the other three
keep at least 32 each.

The splitter counts the splits of a burst when it loads the burst and starts
the burst only when every split fits in its class, so a burst never stops
between splits. A burst whose splits do not fit in what is left of its port's
limit is refused: it is answered SLVERR as one split without a TLP (see
Refused reads). The limit of 96 entries
is therefore a limit on outstanding reads: a CPU may keep up to 96 splits
outstanding to one port (96 bursts of one split each), and a burst that would
take the port past 96 gets SLVERR. The check uses the port's own count only,
so one port at its limit never holds AR for the others.

A burst that is within its port's limit but short of shared entries, because
the other classes hold them, waits at the splitter. Because AR is one channel
in AXI order, the command queue behind the burst and then AR wait with it.
The wait is bounded in the way a non-posted write is bounded in its queue:
once more than ``i_tx_stall_us[p]`` microseconds have passed, the burst is
refused in the same way. With the limit at 0 it waits for entries. Such a
wait needs the shared entries to be held by other ports, so a single port
that stops answering never causes it.

Refused reads
~~~~~~~~~~~~~

A refused read needs only its ID and its beat count, and it waits only for
the earlier reads of its ID. When its ID already has an entry in the tracker
it is therefore held as a record in the refusal queue
(``tdy_axi_out_refq``) and takes no tracker entry. The queue has 256 records
(``REFUSALS`` in ``tdy_axi_out_pkg``).

The tables sit behind ``tdy_ram_1r1w``, so each has one read and one write
port. The flags are flip-flops with reset, and a word of a table is read only
while a flag says it was written.

================  ================================  ===================================================
State             Size                              Contents
================  ================================  ===================================================
free list         counter and ``tdy_fifo`` of 256   never-used records, then returned ones
newest entry      256 x 8 bits, flag per ID         newest tracker entry of each ID
newest flag       one per tracker entry             the entry is the newest of its ID
queue tail        256 x 8 bits, flag per ID         last record of each ID's queue
queue head        256 x 17 bits                     first record of each ID's queue and its beat count
link              256 x 25 bits, flag per record    next record of the ID, its anchor and beat count
waiting flag      one per tracker entry             records wait behind the entry
================  ================================  ===================================================

A record is queued behind the newest tracker entry of its ID (its anchor),
and the anchor's waiting flag is set. The newest entry and the queue tail are
read at the command's ID in every cycle, and the splitter holds that ID from
the cycle in which it loads the command, so the words are ready at the split.
An append in the cycle before is taken from a register instead.

An entry whose waiting flag is set stays at the head of its ID after its
last beat. In that cycle the queue head of the ID is read, and in the next
cycle the oldest record of the ID leaves its queue and goes back to the free
list. One cycle later the entry's description is written again as an SLVERR
answer with the record's beat count (data 0, RLAST on the last beat), and the
link word of the record gives the new head of the queue. The anchor in the
link word is compared with the entry, and the entry's waiting flag is cleared
when the next record belongs to a later entry or the queue is empty. The
entry is then streamed once more, so the flag is settled before its next
last beat, and it leaves the tracker at the last beat that finds its flag
clear. It keeps its
port class until then. The entries of one ID leave in order, so the first
records of an ID's queue always belong to the entry at the head of that ID.
The splitter stops for the cycle in which a record is read out, because the
description RAM has one write port. This also keeps a new queue head written
by a push apart from the head written for a record that leaves.

A refused read takes a tracker entry in the class of reads without a TLP
when its ID has no entry in the tracker, when the newest entry of its ID
sends its last beat in that cycle, or when all 256 records are in use. In
the first two cases no read of its ID ahead of it waits for a port, so the
entry is released within a few cycles. AR can therefore wait behind a
refused read only once 256 refused reads are queued behind held reads and
the entries for reads without a TLP are full as well. With that class
otherwise idle, this takes its 16 reserved entries and the shared entries
left (48 in all with one port at its limit and the other ports idle). It then
waits until the earliest held read of those IDs ends, at the latest at that
port's completion timeout.

Responses
~~~~~~~~~

``tdy_tag`` answers each split exactly once on ``i_rsp``. Every response is
taken (there is no ready). A split is complete at its response, at the
``tdy_cfg`` read data for a local read, or at once for an immediate answer.

The R channel streams the head entry of any ID whose split is complete, with
round-robin between entries, one beat per cycle. Beat ``k`` of a split reads
line ``line_base + A[11:6] - first[11:6]`` (modulo 64) of the port's
completion buffer, where ``A`` is the beat address, and the line goes out as
RDATA unchanged, because byte ``A`` sits at lane ``A[5:0]`` on both sides.
After the split's last beat, its lines are returned with ``o_line_free_*``
(``line_base``, ``lines``) whenever ``lines`` is not 0, whatever its status.
Reads of different IDs can interleave at split boundaries. RLAST is set on the
last beat of the last split. A refused read described in place of its entry
is streamed in the same way, as one split with no lines.

========================  =========  ===========================================
Split status              RRESP      RDATA
========================  =========  ===========================================
RSP_OK                    OKAY       completion buffer line
RSP_UR, mapping bit 0     OKAY       all ones
RSP_UR, mapping bit 1     SLVERR     0
RSP_CRS_VISIBLE           OKAY       lane 0 = 01h, lane 1 = 00h, others FFh
RSP_CA, RSP_TIMEOUT,      SLVERR     0
RSP_POISONED,
RSP_MALFORMED,
RSP_CONTAINED
========================  =========  ===========================================

Every beat takes the response of the split that holds it. In a multi-split
read, beats of a good split keep OKAY and data even when another split
failed. A local read returns the DW from ``tdy_cfg`` copied into all 16 DW
lanes with OKAY.

Local configuration accesses
----------------------------

Local reads and writes share one engine with one access in flight. It drives
``o_lcfg[p]`` with ``dw_addr`` = register, ``be`` from the addressed bytes or
the strobes, and ``wdata`` from the addressed DW of the beat.

Interfaces to other units
-------------------------

These rules are assumed of the units around ``tdy_axi_out`` and are checked by
its testbench models.

* ``tdy_tag`` answers every request taken on ``o_np[p]`` exactly once on
  ``i_rsp[p]``, at most one answer per port per cycle. A read answer gives the
  ``line_base`` of its reserved lines and ``lines`` equal to the request's
  ``lines`` (at most 8), and the data is in the buffer when the answer is
  given. Lines are handed back with ``o_line_free_*`` in any order.
* ``o_np[p]`` and ``o_txp[p]`` hold their contents while valid and not ready.
  A non-posted write that has reached ``o_np[p]`` is not withdrawn.
* ``i_tag_free[p]`` high means a request offered on the next cycle is taken
  and given an entry without waiting.
* ``tdy_cfg`` answers each local access with one ``i_lcfg_rsp_valid`` pulse,
  one or more cycles after ``i_lcfg_ready``.
* ``tdy_ord_tx`` always makes ``i_txp_ready`` return, if need be by
  discarding lines after a transmit stall.

Reset
-----

Every queue, list, slot and tracker entry is cleared by ``i_rst_n``. The
ready outputs are low during reset and in the first cycle after it, and an
AR, AW or W presented in that cycle is taken as soon as ready rises. Data RAMs
are not cleared, because no entry is read before it is written.

Latency
-------

Latencies are in cycles on an idle unit, measured by the testbench.

==================================================  =======
Path                                                Cycles
==================================================  =======
AR handshake to ``o_np_valid`` of the first split   11
AR handshake to RVALID of an immediate answer       14
``i_rsp_valid`` to RVALID of the first beat         6
AW handshake (W with it) to ``o_txp_valid``         10
``o_txp`` accepted (last TLP) to BVALID             2
==================================================  =======

Within a split the R channel gives one beat per cycle. The R engine has three
stages: the pick with the read of the description RAMs, the description stage
on the RAM output, and streaming. The next entry is picked and described while
the current one streams, so complete splits of different IDs follow each other
without a gap, single-beat splits included. The successor of a split in its
own ID's list becomes sendable in the cycle after that split's last beat, so
two splits of one ID leave a gap of two cycles when no other ID has a split
ready.

Verification
------------

The unit testbench is ``dv/unit/axi_out/tb_axi_out.sv``. It drives random AR,
AW and W traffic with many IDs, narrow and unaligned bursts, sparse strobes,
every window type, ports down or contained, both UR modes, random MRRS, and
random R, B, posted-queue and tag backpressure. Behavioural models stand in
for ``tdy_tag`` and ``tdy_cpl`` (answers after random delays, with data and
status drawn from functions of the address), the completion buffers,
``tdy_cfg`` and the posted queues. A reference model in the testbench gives
the decode, the split rules and the expected headers, so every request
header, every MemWr line and payload, every local access, every line return
and every R and B response (data, RRESP, RLAST, BRESP and order per ID) is
compared. Directed parts cover a port without tags next to busy ports, the
non-posted write queue with its wait limit, a port that stops answering with
reads piling up past its share while reads to the other ports keep flowing
(280 refused reads behind its held IDs, the last 24 past the refusal queue,
each taken on AR within 40 cycles), immediate answers held behind reads at
a port that stops answering past a port's share (112 DECERR reads, each taken
on AR within 40 cycles, reads to the other ports still ending), a read whose
AR comes while an earlier write to its port still waits for its
W beats, reset in mid-traffic and the latencies above, and 64-beat bursts with
full strobes at three split sizes (TLP count, and one W beat and one posted
line per cycle).

In random traffic the testbench counts, per port, every split that may still
hold an entry: from its AR to its last R beat, and for the last split of a
read also until the refused reads of its ID that may be queued behind it have
ended. A read must be taken when that count plus its own splits is at most
96. Any other read may be refused, and it may be taken only if its splits and
those of earlier taken reads that had not ended by its first request or R
beat come to at most 96. A refused read must send no request and return SLVERR with zero data
on every beat. A non-posted write may be refused only while its port has 4
earlier non-posted writes, or all ports 16, without their B response, or
while its port's wait limit is set. The last random phase sends all traffic
to one port with answers delayed by up to 600 cycles, which takes that port
past its share.

.. code-block:: sh

   dv/unit/axi_out/run.sh

The script builds the testbench with flop RAMs and with the macro models
(random initial state) and runs seeds 1 to 3 of each. Every run ends with a
line of the form ``N passed, N failed`` and exits non-zero on a failure.

Limits
------

* Outbound MemWr TLPs are at most 512 bytes, and a narrow burst gives at
  least one TLP per beat with a strobe set.
* One local configuration access is in flight at a time.
* Write responses of one ID stay in AW order, so a configuration write that
  waits for its completion holds the B of later writes with the same ID, and
  when all 32 response slots are held that way AW stops.
* Reads of different IDs interleave on R at split boundaries.
* A port holds at most 96 read splits. A burst that would take it past 96 is
  answered SLVERR without a TLP.
* A burst within its port's limit that lacks shared entries holds AR for every
  port for up to the port's transmit stall limit before it is answered SLVERR.
* A read that waits for an earlier posted write to its port holds the reads
  behind it. While the read is still in the command queue, a slot whose write
  ends and that a later AW takes again keeps the read waiting for that later
  write too.
* At most 256 refused reads wait outside the tracker behind the earlier
  reads of their IDs. Past that, refused reads take entries of the class of
  reads without a TLP, and once those are full AR waits for every port until
  the earliest held read of their IDs ends (see Refused reads).
* Immediate answers (DECERR, UR, SLVERR for a contained port or a bad shape)
  still take a tracker entry each, and one that shares an ID with reads held
  at a port that stopped answering keeps it until those reads end.
* The refused reads queued behind one entry are streamed one at a time, each
  after the description of the one before has been written again.
