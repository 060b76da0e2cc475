Downstream port containment
===========================

Each root port has one ``tdy_dpc``. When the port's device fails, it stops
everything that comes from the device, takes the link down and answers
everything that was waiting on the device, without touching the other three
ports. It holds the port in that state until software releases it. The
behaviour follows DPC, with the registers in the port bank (DPC_CTL and
DPC_STATUS in the register map).

The fence in the receive check stage is already built and closes by itself on
a triggering TLP (Inbound receive path, Containment fence). ``tdy_dpc`` adds
the link disable, the flush with the containment status, the status
registers and the release.

Triggers
--------

Containment is enabled by TRIGGER_EN (1 fatal errors, 2 or 3 non-fatal and
fatal errors). With TRIGGER_EN 0 nothing triggers, including software.

========================================  ====================  ======
Trigger                                   Source                REASON
========================================  ====================  ======
Unmasked uncorrectable error of the       check stage, or
enabled severity, not advisory            ``tdy_err`` for the   0
                                          other units
ERR_NONFATAL at TRIGGER_EN 2 or 3         check stage           1
ERR_FATAL                                 check stage           2
Surprise down, unmasked at that severity  ``tdy_err``           3
Transmit stall, unmasked at that          ``tdy_err``           4
severity
SW_TRIGGER written as 1                   ``tdy_regs``          5
========================================  ====================  ======

Surprise down and transmit stall are ordinary uncorrectable errors (U5 and
U22, fatal after reset), and they reach ``tdy_dpc`` through the trigger of
``tdy_err`` like any other. We settled that REASON names them separately, so
``tdy_err`` gives a reason with each ``o_dpc_trigger`` pulse, and the check
stage gives one with its own pulse. When one event cycle holds several
triggers, REASON takes the first of ERR_FATAL, ERR_NONFATAL, surprise down,
transmit stall, other error, software.

The check stage pulses a few cycles before ``tdy_err`` pulses for the same
TLP, because the event still passes the two stages of ``tdy_err``.
``tdy_dpc`` acts on the first pulse it sees, and every trigger is ignored
while TRIGGER_STATUS is set.

An error that ``tdy_cpl`` finds at the trigger severity closes the fence at
detection (``o_fence_close``), and that pulse is a trigger of its own with
REASON 0. The pulses of the check stage and of ``tdy_cpl`` are taken whatever
TRIGGER_EN reads in that cycle, because those units have already closed the
fence from their own copies of the enable. A closed fence therefore always
comes with TRIGGER_STATUS, and only a release opens it. Only the software
trigger is gated by TRIGGER_EN inside ``tdy_dpc``.

A write of SW_TRIGGER reaches ``tdy_dpc`` in the cycle in which its APB
transfer completes (PREADY high), so that cycle is T. In the same cycle
``tdy_dpc`` already sees the DPC_CTL value of that write, so one write that
sets TRIGGER_EN to a non-zero value and SW_TRIGGER triggers, and one that
clears TRIGGER_EN and sets SW_TRIGGER does not. For a software trigger the
fence closes at T + 1 for every TLP that reaches cycle 3 of the check stage
from then on, and the link layer drops whatever it still holds when the link
goes down at T + 2. Every TLP whose end beat arrives from the MAC in cycle T
or later is therefore discarded.

Sequence
--------

Let T be the cycle in which ``tdy_dpc`` sees its trigger.

======  ================================================================
Cycle   Effect
======  ================================================================
T       the check stage fence is already closed if it made the trigger
T + 1   TRIGGER_STATUS, BUSY and REASON set; ``o_contained`` high;
        ``o_link_disable`` high; ``i_fence_close`` of the check stage
        pulsed; ``o_flush`` high with the flush status ``RSP_CONTAINED``;
        the transmit queues are emptied and discard what arrives
T + 2   the walk of ``tdy_tag`` starts with ``RSP_CONTAINED``; the link
        layer treats the link as down, so DL_Active falls and the rest of
        the link-down flush of the port starts
======  ================================================================

Fence
~~~~~

For a trigger made by the check stage, the fence sits exactly at the
triggering TLP. For any other trigger it closes at T + 1, so every TLP that
reaches cycle 3 of the check stage from T + 1 on is discarded. Errors found
in ``tdy_cpl`` close the fence themselves at detection (design review R5).
Memory sees a prefix of the device's posted stream: what ``tdy_inb`` had
already issued on AW finishes, and what it had staged or queued is discarded
(Inbound writes and reads, Link down and containment).

Link disable
~~~~~~~~~~~~

``o_link_disable`` of the port is the OR of the Link Disable bit, the reset
hold and ``tdy_dpc``. Disable wins over retrain and hot reset, so a replay
rollover that requests a retrain during the trigger changes nothing. The
disable is also an expected link-down for ``tdy_dll``, so the link loss that
it causes logs no surprise down. Queued and unacknowledged TLPs of the
replay buffer are discarded with the link.

Flush
~~~~~

The flush is the link-down flush of the port (Tody-RC design overview,
Link-down sequence) with ``RSP_CONTAINED``, which maps to SLVERR, in place of
UR:

* ``tdy_tag`` answers every Pending and CRS-wait entry with
  ``RSP_CONTAINED``, so a configuration request in CRS retry is ended too.
* ``tdy_axi_out`` answers every new request for the port with SLVERR at
  once and without a TLP, for as long as TRIGGER_STATUS is set.
* ``tdy_ord_tx`` discards its queues. Peer reads in its NP queue are answered
  by ``tdy_p2p`` with UR, or CA when CPL_CA is set (design review R8).
* ``tdy_inb`` issues nothing new and lets issued bursts finish.
* ``tdy_msg`` drops held MSIs and deasserts the port's INTx wires.

Note that the CPL_CA field sets only the status of the completions that the
root port sends to requesters on the link (peer reads). Outbound requests of
the CPU always end with SLVERR.

When the trigger follows a surprise down, the link-down flush started at the
link loss with UR, before T. We settled that a walk already running keeps the
status it sampled, so requests outstanding at the link loss, and requests that
``tdy_tag`` refuses while that walk still runs, are answered "as UR". The
walks after it, and every new request that ``tdy_axi_out`` answers itself,
give SLVERR.

Transmit stall
~~~~~~~~~~~~~~

A transmit stall empties the queues of ``tdy_ord_tx`` at once and asks for a
walk of ``tdy_tag`` through ``o_flush``, whether or not it triggers
containment. ``tdy_dpc`` delays that request by the two stages of
``tdy_err``, so ``o_flush`` pulses three cycles after ``o_stall``. If the
stall is a trigger, TRIGGER_STATUS is set in that same cycle and the walk
answers with ``RSP_CONTAINED`` and frees every entry, as for any containment.
If it is not (TRIGGER_EN 0, the error masked, or non-fatal at TRIGGER_EN 1),
the walk answers with ``RSP_UR`` and the link stays up.

A device behind a link that stays up keeps the requests it has received, so
it may still answer them after the walk. The walk of a stall without
containment therefore quarantines the entries it answers instead of freeing
them. Their tags stay out of use for one completion-timeout interval (CTO
US), also while CTO DISABLE is set, and a completion that still arrives for
one of them is logged as unexpected and dropped (Outstanding requests and
completions, Flush). A link loss or a containment that follows within that
interval frees them with its own walk.

Busy and release
~~~~~~~~~~~~~~~~

BUSY is set at T + 1 and clears in the cycle after all of these hold:

* ``o_flush_active`` of ``tdy_tag`` has been low in some cycle from T + 2 on.
  ``tdy_tag`` sees the flush request from T + 1 and allocates nothing while a
  walk runs, so by then every request outstanding at T has been answered,
  whether by a walk started at T + 2 or by one that was already running,
* ``tdy_inb`` reports ``o_idle`` (no AXI burst of the port outstanding),
* ``tdy_p2p`` holds no synthesized completion from this port's queues,
* the MAC reports ``i_link_up`` low.

The last condition makes the endpoint see the link go down, for the same
reason as the hold after a block reset (Tody-RC interface, Resets and
link-down). BUSY does not wait for the CPU to take its AXI responses. While
the link is held disabled, ``tdy_tag`` sees its flush request the whole time
and answers every request that reaches it.

With ``P2P_EN``, ``i_p2p_busy`` is ``o_busy`` of ``tdy_p2p`` for this port, high
while completions it synthesizes for peer reads aimed at the port are still
held (Peer-to-peer routing, Target down or contained). Without ``P2P_EN`` it
is tied low.

Software releases the port by writing 1 to TRIGGER_STATUS while BUSY reads
0. In the cycle after the APB transfer completes, TRIGGER_STATUS, REASON and
``o_contained`` clear, ``o_link_disable`` falls unless another source holds
it, and ``i_fence_release`` of the check stage pulses. A write of 1 while
BUSY is set is ignored. The link then trains, flow control initialises, and
from DL_Active on configuration requests work again. Between the release and
DL_Active, requests for the port are answered as UR, as for any port that is
down.

While the link is down, ``tdy_tag`` sees its flush request all the time, but
it walks once for the request and again only while some entry is taken, so
only the walk that starts at the trigger or at the link loss runs. A walk that
still runs when the flush request falls holds the first request at the input
of ``tdy_tag`` until it ends (Outstanding requests and completions, Flush), so
no request of the returned link is refused.

Timing
------

Every outbound request outstanding at the trigger must get exactly one AXI
error response within 4,000 cycles.

====================================================  =========================
Step                                                  Cycles
====================================================  =========================
trigger to walk start                                 2
walk over 64 entries, plus one per completion event   64 + E, E at most 3
that ``tdy_cpl`` delivers during it
answer to ``tdy_axi_out`` and into its tracker        8 at most
R beats of the port's reads, one per beat of each     the AXI length of those
AXI read, round robin with the other IDs              reads
====================================================  =========================

Inside the block every request is answered within about 80 cycles. The rest
is the R channel. The figure holds while ``rready`` stays high and the AXI
reads open towards the port total at most about 3,900 beats. The acceptance
case of 64 reads of 512 bytes has 512 beats. Requests that wait in the
tracker for a tag of the port are answered as the walk frees the port, at one
per cycle. CPU writes already queued have had their early B, and
configuration and I/O writes get SLVERR on B within the same bound.

The other ports share no queue, buffer, tag or timer with the contained
port. The managers keep serving the partner port of the pair, since their
arbitration is work-conserving.

Registers
---------

``tdy_dpc`` holds DPC_STATUS. DPC_CTL is held in ``tdy_regs`` and reaches the
unit in ``tdy_port_ctl_t``. SW_TRIGGER and the W1C of TRIGGER_STATUS arrive
on ``o_reg_wr``. The fields are those of the register map.

We settled that INT_EN routes the containment interrupt to the RAS summary.
While TRIGGER_STATUS and INT_EN are both set, the port's RAS_PENDING bit is
set as well, and it falls when TRIGGER_STATUS is cleared. ``o_irq`` is ORed
with the interrupt of ``tdy_err`` in the port, and it follows TRIGGER_STATUS
and INT_EN with one cycle of delay.

LINK_STATUS FENCE shows the fence of the check stage, which can be closed
while TRIGGER_STATUS is still 0 (in the two cycles before T + 1, or when
TRIGGER_EN was changed under traffic).

Special cases
-------------

* A trigger while the link is already down sets the status and holds the
  disable. The flush has already run, and BUSY clears once the conditions
  above hold.
* A trigger in the same cycle as the release write is ignored, because the
  status is still set. Any later trigger counts.
* Changing TRIGGER_EN while TRIGGER_STATUS is set has no effect on the
  contained port.
* Secondary Bus Reset or Link Disable while contained changes nothing
  visible, because the link is already disabled.
* A block reset clears TRIGGER_STATUS, REASON and BUSY, and the reset hold
  of ``o_link_disable`` in ``tdy_cfg`` takes over, so the link goes down and
  trains again as after any block reset. The fence of the check stage is
  reset open.
* A write of 1 to TRIGGER_STATUS while it is 0 does nothing.
* The MAC may drop the link on its own while the port is contained (as it
  should, under the disable). That link loss is expected and logs no surprise
  down.

Ports
-----

=================================  =====  =================================================
Signal                             Dir    Meaning
=================================  =====  =================================================
``i_chk_trigger``,                 in     pulse of the check stage, or ``o_fence_close`` of
``i_chk_reason``                          ``tdy_cpl`` with REASON 0, and its REASON
``i_err_trigger``,                 in     pulse of ``tdy_err`` and its REASON
``i_err_reason``
``i_stall``                        in     ``o_stall`` of ``tdy_ord_tx``
``i_port_ctl``                     in     TRIGGER_EN, CPL_CA, INT_EN
``i_reg_wr``                       in     SW_TRIGGER, TRIGGER_STATUS write
``i_link_up``                      in     from the MAC
``i_walk_busy``                    in     ``o_flush_active`` of ``tdy_tag``, a walk running
``i_inb_idle``                     in     ``o_idle`` of ``tdy_inb``
``i_p2p_busy``                     in     ``tdy_p2p`` holds answers for this port
``o_contained``                    out    TRIGGER_STATUS, to ``tdy_axi_out``, ``tdy_ord_tx``,
                                          ``tdy_inb``, ``tdy_msg``, ``tdy_p2p``
``o_flush``                        out    flush request of ``tdy_tag``: high while contained,
                                          and a pulse three cycles after a transmit stall
``o_flush_status``                 out    ``RSP_CONTAINED`` from T + 1 while contained,
                                          otherwise ``RSP_UR``
``o_link_disable``                 out    merged into the port's disable request
``o_fence_close``                  out    pulse at T + 1
``o_fence_release``                out    pulse at release
``o_status``                       out    DPC_STATUS for ``tdy_regs``
``o_irq``                          out    TRIGGER_STATUS and INT_EN
=================================  =====  =================================================

Assertions
----------

* ``o_link_disable`` is high whenever TRIGGER_STATUS is set.
* ``o_fence_release`` never pulses while BUSY is set.
* REASON is stable while TRIGGER_STATUS is set.
* No trigger changes the state while TRIGGER_STATUS is set.
* BUSY is set only with TRIGGER_STATUS, and ``o_fence_close`` pulses only
  with a new trigger.
* ``o_flush`` is high with ``RSP_CONTAINED`` whenever TRIGGER_STATUS is set.

The check stage carries the fence invariant: in the cycle after the fence was
closed, or after a triggering TLP, no TLP is committed into the receive
buffer. It is written both as an implication and as a single expression over
registers (``a_fence_invariant``), so that a formal proof can reuse it.

Verification
------------

``make unit-dpc`` runs the unit testbench (``dv/unit/dpc``) on three seeds.
It compares every output in every cycle with a model of this specification,
with a MAC model that drops the link under the disable and trains after the
release, and a model of the ``tdy_tag`` walk. Directed cases check the cycle
table above, a trigger while contained, a release while BUSY, the reason
order, the transmit stall flush with and without containment, a trigger in
the cycle of the release write, BUSY held by ``tdy_inb`` and ``tdy_p2p``, and
a block reset while contained. A random phase of 200,000 cycles follows, with
random triggers, register writes, stalls, link losses and resets, and it must
reach every one of these cases.
