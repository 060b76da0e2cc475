Error logging and reporting
===========================

Each root port has one ``tdy_err``. It collects error events from the units of
its port and the ERR_COR, ERR_NONFATAL and ERR_FATAL messages received from
below, and it keeps the AER-style registers of the port bank (see the register
map). It raises a level interrupt towards ``tdy_regs`` for the RAS summary and
a trigger pulse towards the containment unit. The registers follow AER
behaviour but sit in the proprietary port bank, not in an AER capability.

Operation
---------

Every unit of the port drives one ``tdy_err_evt_t`` slot of ``i_evt``. An
event carries correctable bits, uncorrectable bits, an advisory flag and, when
the error belongs to a TLP, its header. Any number of slots may be active in
one cycle and their bits are OR-ed.

The unit has two register stages. The first merges the slots and picks the
header that may be logged. It clears DW 3 of a 3 DW header (Fmt 000b or 010b),
because the sources pass four DWs whatever the header size, and the receive
path's DW 3 is then the first data DW or the digest. The second updates the
status, the log and the root error registers. With an event in cycle t, the
status bit reads back through APB from cycle t + 2 on, and ``o_irq`` and
``o_dpc_trigger`` change in the same cycle. ``o_ras_irq`` follows one cycle
later.

- A status bit is set for every error, masked or not. Software clears it by
  writing 1.
- An error is logged in the first error pointer and the header log only when
  it is unmasked and the log is free. The log is taken by the error it
  records and freed when software clears that error's status bit. A masked
  error that sets the same bit again does not take the log, and a clear in
  the same cycle as a new error frees the log for that error.
- An unmasked error is signalled to the root error status as if the port had
  sent the matching message to itself, with the port's own requester ID as
  source. This needs the Correctable, Non-Fatal or Fatal Error Reporting Enable
  of the port's Device Control register, and a UR also needs the Unsupported
  Request Reporting Enable.
- Severity selects fatal or non-fatal for every uncorrectable error that is
  not advisory.

When two slots hold unmasked uncorrectable errors in the same cycle, the slot
with the lower index logs its header, and the pointer names the lowest
unmasked bit of that slot. An error in a later cycle never replaces a logged
one, so of two errors in consecutive cycles the first keeps the log. The top
level connects the slots in this order:

===== =====================================================
Slot  Source
===== =====================================================
0     ``tdy_dll`` (link errors, surprise down)
1     receive check stage ``tdy_inb_chk``
2     ``tdy_rxq``
3     ``tdy_cpl``
4     ``tdy_tag``
5     ``tdy_ord_tx``
6     ``tdy_inb`` write path
7     ``tdy_msg``
8     ``tdy_inb`` read path and completion builder
===== =====================================================

The write and read paths of ``tdy_inb`` are slots of their own, so two of
their events in one cycle or in two cycles running each keep their header.

Error table
-----------

=================== ============ === ========= ======================================
Error               Found by     Bit Severity  What happens to the TLP
=================== ============ === ========= ======================================
Receiver error      no source    C0  cor       none
Bad TLP             ``tdy_dll``  C6  cor       dropped, NAK
Bad DLLP            ``tdy_dll``  C7  cor       dropped
Replay rollover     ``tdy_dll``  C8  cor       retrain requested
Replay timeout      ``tdy_dll``  C12 cor       replay
Data link protocol  ``tdy_dll``  U4  fatal     DLLP dropped
Surprise down       ``tdy_dll``  U5  fatal     link-down flush
Poisoned TLP        check stage  U12 non-fatal posted dropped, NP answered with UR,
                                               completion ends its request with an
                                               error
FC protocol         ``tdy_dll``  U13 fatal     DLLP dropped
Completion timeout  ``tdy_tag``  U14 non-fatal request answered with an error
Completer abort     ``tdy_inb``  U15 non-fatal CA completion sent
Unexpected          ``tdy_cpl``  U16 non-fatal dropped, reported as advisory
completion
Receiver overflow   ``tdy_rxq``  U17 fatal     dropped
Malformed TLP       check stage  U18 fatal     dropped
ECRC error          check stage  U19 non-fatal as poisoned, logged as ECRC
                                               only
Unsupported request check stage  U20 non-fatal posted dropped, NP answered with UR
ACS violation       check stage  U21 non-fatal as unsupported request
Transmit stall      ``tdy_ord``  U22 fatal     transmit queues flushed
=================== ============ === ========= ======================================

Cn is bit n of COR_STATUS and Un bit n of UNC_STATUS. No unit reports
receiver errors in this release, because the MAC folds framing errors into
its error marker, which the link layer treats as a bad TLP. In builds with
``HOTPLUG_EN`` a link loss while the slot reads empty is a removal, not a
surprise down (Root port configuration space, Hot-plug events). Headers are logged for
the errors that belong to a received or transmitted TLP (U12, U14 to U21).
Surprise down, the link protocol errors and the transmit stall log the pointer
with a zero header. ECRC errors occur only in builds with ``ECRC_EN`` and ACS
violations only with ``P2P_EN``, but their bits stay writable in every build.

Advisory non-fatal errors
-------------------------

A unit sets the advisory flag for an error that the requester or completer can
handle itself, such as an unexpected completion. When the error's severity is
non-fatal and it is unmasked:

- its UNC_STATUS bit is set and it may log its header,
- ADVISORY_NF (C13) is set in COR_STATUS,
- it is signalled as a correctable error if C13 is unmasked, which it is not
  after reset,
- it never triggers containment.

If software raises the severity of that error to fatal, the flag is ignored and
the error is handled as an ordinary fatal error.

Root error status
-----------------

Own errors and received messages update ROOT_ERR_STATUS in the same way.

- ERR_COR sets COR_RCVD and records its source in COR_SOURCE. If COR_RCVD was
  already set, only MULTI_COR_RCVD is set and the source is kept.
- ERR_NONFATAL or ERR_FATAL sets UNC_RCVD and records UNC_SOURCE. If UNC_RCVD
  was already set, only MULTI_UNC_RCVD is set. FIRST_UNC_FATAL is set when the
  message that set UNC_RCVD was fatal.
- Every ERR_NONFATAL sets NONFATAL_RCVD and every ERR_FATAL sets FATAL_RCVD.

When the port's own error and a received message arrive in the same cycle,
the own error counts as the first one and the message as the second. A write
that clears a bit in the same cycle as a new event is applied first, so the
event is not lost.

``o_irq`` is high while COR_RCVD, NONFATAL_RCVD or FATAL_RCVD is set together
with its enable in ROOT_ERR_CMD. ``tdy_regs`` shows it in RAS_PENDING and
drives ``o_ras_irq`` while any port has both RAS_PENDING and RAS_ENABLE set.
The interrupt is cleared by clearing the root error status bits that caused
it.

Containment trigger
-------------------

``o_dpc_trigger`` pulses for one cycle per event cycle in which:

- TRIGGER_EN is 1 and an unmasked, non-advisory fatal error or an ERR_FATAL
  arrives, or
- TRIGGER_EN is 2 or 3 and an unmasked, non-advisory uncorrectable error of
  either severity, an ERR_FATAL or an ERR_NONFATAL arrives.

The trigger does not depend on the reporting enables. ``o_dpc_reason`` gives
the containment REASON with each pulse: ERR_FATAL, then ERR_NONFATAL, then
surprise down, then transmit stall, and otherwise 0 (another uncorrectable
error). Note that the receive
check stage closes the inbound fence itself, on the cycle it accepts a
triggering TLP, using its own copies of the masks, severities and trigger
enable. This pulse arrives two cycles after the event and starts the rest of
containment.

Verification
------------

The ``ctl`` unit test (``make unit-ctl``) joins ``tdy_regs`` with four
``tdy_err`` and four ``tdy_cfg``. Besides the status, root error and trigger
rules above, it drives two unmasked errors from two slots in one cycle and in
two cycles running, in both orders and with either slot lower, a clear of the
logged bit in the cycle of a new error, and a masked repeat of a cleared
error. It checks the first error pointer and all four header log DWs against
the rule that the earlier error, or in one cycle the lower slot, keeps the
log, with DW 3 at zero for a 3 DW header.

Limits of this release
----------------------

- The header log holds one header, so header log overflow (C15) is not
  implemented and reads as zero.
- The Detected bits of the Device Status register and the Secondary Status
  error bits in the bridge header read as zero.
- The Root Control system error enables are stored but have no effect.
- Received messages are logged whatever the Bridge Control SERR# Enable.
- There is no ECRC check enable. A build with ``ECRC_EN`` always checks, and
  ECRC generation has its own enable, GEN_EN of ECRC_CTL.
