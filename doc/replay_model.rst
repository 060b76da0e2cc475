Replay protocol models
======================

The ACK/NAK replay protocol of ``tdy_dll`` is checked with two rumur models
before its RTL is written. ``model/dll_msg.m`` checks the protocol at the
level of messages: one transmitter with its replay buffer, one receiver, and
a channel each way. ``model/dll_pipe.m`` checks the transmit pipeline of
``tdy_dll`` cycle by cycle, where sequence assignment, buffer writes, purges
and replays meet. The rules below are the specification of the replay
logic, and every counterexample is a ``tdy_dll`` test.

Message model
-------------

The transmitter assigns NEXT_TRANSMIT_SEQ, keeps each TLP in its replay
buffer until it is acknowledged, and replays on a NAK or on replay timer
expiry. The receiver keeps NEXT_RCV_SEQ, NAK_SCHEDULED and a pending ACK.
Both channels keep order. The TLP channel loses, corrupts (bad LCRC) and
nullifies TLPs, and the DLLP channel loses DLLPs. A DLLP with a bad CRC is
dropped as a Bad DLLP, which the transmitter cannot tell from a loss, so one
rule covers both.

We model one direction of the link. The DLLPs of the other direction share
the wire but no state with this one, and a retrain flushes both directions
alike.

.. list-table:: Sizes of the message model
   :header-rows: 1

   * - Quantity
     - Model
     - tdy_dll
   * - Sequence modulus
     - 8
     - 4096
   * - Half modulus (duplicate range)
     - 4
     - 2048
   * - Replay buffer
     - 3 TLPs
     - 255 TLPs, 16 KB
   * - TLPs in flight
     - 2
     - about 660 cycles of round trip
   * - DLLPs in flight
     - 2
     - unbounded
   * - REPLAY_NUM
     - 2 bits
     - 2 bits

Ghost message numbers, counted modulo 16, travel with every TLP and every
ACK or NAK. They say what really happened without the modulo-8 arithmetic
under test, so an aliased sequence number shows up as a mismatch.

The model checks the following.

- Exactly-once, in-order delivery. A TLP forwarded by the receiver carries
  the ghost number it expects next, and a duplicate carries the number of a
  TLP already delivered.
- The window rule for ACK and NAK. Every ACK or NAK that the honest
  receiver sends lies from ACKD_SEQ to NEXT_TRANSMIT_SEQ - 1, it names a TLP that was really sent or ACKD_SEQ
  itself, and its distance from ACKD_SEQ equals the ghost distance. So the
  rule never rejects honest traffic, and an honest receiver never produces a
  number outside the window. With ``FORGE`` set, a forged ACK or NAK just
  outside the window (ACKD_SEQ - 1 and NEXT_TRANSMIT_SEQ) arrives in every
  state and must leave the transmitter unchanged.
- No deadlock, with rumur's ``stuck`` detection. The only state without a
  move is the idle link, which has an explicit idle rule.
- Progress, as a rumur liveness property (from every reachable state some
  path reaches it). Two ghost switches stop the transaction layer and the
  faults for good. From every state where both have stopped, all held TLPs
  must be acknowledged, so the property leans neither on later traffic nor
  on a lucky corruption that draws a NAK.

Covers confirm that the run reaches a sequence wrap, REPLAY_NUM rollover
with retrain, a retrain with a full buffer, an ACK and a NAK equal to
ACKD_SEQ while TLPs are held, an ACK and a NAK during a replay, and an
out-of-sequence TLP.

Decisions taken in the message model:

- REPLAY_NUM is incremented by every replay, whether a NAK or the timer
  started it. An ACK or NAK that acknowledges at least one TLP resets it
  first, so a NAK that makes progress starts a replay with REPLAY_NUM at 1.
- REPLAY_NUM rolling over from 3 to 0 requests a retrain and logs
  COR_REPLAY_ROLLOVER. The link stays up through recovery, so the data
  link state (sequence numbers, replay buffer, NAK_SCHEDULED) is kept and
  only packets in flight are lost. The replay then runs as usual.
- An ACK or NAK at ACKD_SEQ acknowledges nothing, so it resets neither
  REPLAY_NUM nor the replay timer.
- The replay timer runs while TLPs are held and no replay runs. Its expiry
  is free in the model, so any timer value is covered, including one
  shorter than the round trip.
- A NAK that arrives during a replay purges and restarts the replay from
  the oldest held TLP. The variant in which such a NAK only purges is also
  correct (the replay timer recovers), but slower.
- The receiver sends ACK and NAK with NEXT_RCV_SEQ - 1 as it is when the
  DLLP leaves, so ACKs coalesce. A NAK owed goes ahead of an ACK owed and
  replaces it. A good TLP with the expected number clears NAK_SCHEDULED
  and turns a NAK not yet sent into an ACK.
- A TLP whose number is 1 to 2048 behind NEXT_RCV_SEQ is a duplicate. It is
  dropped, never forwarded, and acknowledged again. Any other unexpected
  number is out of sequence and draws a NAK if NAK_SCHEDULED is clear.
- A nullified TLP is dropped with no NAK and no error.
- A data link protocol error (ACK or NAK outside the window) is logged and
  the DLLP is otherwise ignored. It neither purges, nor replays, nor resets
  a timer.

Pipeline model
--------------

The model follows the transmit side of ``tdy_dll`` as specified here. Each
rumur rule is one clock cycle. Its inputs are chosen freely every cycle: a
new TLP of one or two beats offered by ``tdy_ord_tx``, an ACK or NAK with
any number from ACKD_SEQ to the last TLP sent whole (at most one a cycle),
and replay timer expiry.

.. list-table:: Transmit pipeline as modelled
   :header-rows: 1

   * - Stage
     - Work
   * - Accept
     - first beat: NEXT_TRANSMIT_SEQ assigned, start address written to the
       start table at that number, lines for the whole TLP reserved
       at the allocation pointer; later beats follow without a gap
   * - LCRC 1, LCRC 2
     - two pipeline stages, one beat each
   * - Output
     - beat to the MAC and written into the replay buffer at its reserved
       line, one beat per cycle
   * - Replay read
     - from the oldest pointer to the allocation pointer, one line per cycle
       from the single-port replay buffer into a read register, then to
       the MAC

.. list-table:: Sizes of the pipeline model
   :header-rows: 1

   * - Quantity
     - Model
     - tdy_dll
   * - Sequence modulus
     - 8
     - 4096
   * - TLPs held
     - 3
     - 511
   * - Start-address table
     - 4, indexed by sequence number
     - 512, indexed by sequence number
   * - Replay buffer lines
     - 4
     - 512
   * - Beats per TLP
     - 1 or 2
     - 1 to 129 (1 to 65 at 512 bits)

Buffer lines carry ghost tags (sequence number, beat, last) instead of
data. The model checks that

- every beat on the MAC belongs to a whole TLP, in order, never cut short
  and never interleaved with another TLP,
- a replay reads exactly the lines of the TLPs from the one it starts with
  up to NEXT_TRANSMIT_SEQ - 1, each line holding the beat expected there,
  and reads no line that was never written,
- a buffer write never overwrites a line of a held TLP,
- the replay buffer is never read and written in one cycle,
- reserved lines never exceed the buffer, and
- every replay finishes and every TLP is acknowledged eventually
  (liveness).

Covers confirm a sequence wrap, a replay starting in the cycle an ACK
purges its first TLP, a purge while a TLP is accepted, an ACK and a NAK
during a replay, and a NAK while a TLP is in the LCRC stages.

The model leaves out MAC backpressure (it stalls every stage together and
so changes no order), the DLLP arbitration on the transmit path, the LCRC
value itself, and REPLAY_NUM, which the message model covers.

Rules for tdy_dll
-----------------

Receive side:

#. A TLP with a good LCRC and the expected number is forwarded and
   schedules an ACK. It clears NAK_SCHEDULED, and a NAK not yet sent
   becomes an ACK.
#. A TLP with a good LCRC that lies 1 to 2048 behind NEXT_RCV_SEQ is a
   duplicate. It is dropped, never forwarded, and an ACK is scheduled.
#. A TLP with a bad LCRC, or a good TLP with any other number, is dropped
   and logged as a Bad TLP. It draws a NAK if NAK_SCHEDULED is clear, and
   NAK_SCHEDULED is set.
#. A nullified TLP (error marker and inverted LCRC) is dropped silently.
#. ACK and NAK carry NEXT_RCV_SEQ - 1 at the time they are sent. A NAK owed
   is sent ahead of, and instead of, an ACK owed.

Transmit side:

#. An ACK or NAK is valid when (seq - ACKD_SEQ) mod 4096 is at most
   (NEXT_TRANSMIT_SEQ - 1 - ACKD_SEQ) mod 4096. Otherwise it sets
   UNC_DL_PROTOCOL and is ignored entirely.
#. A valid ACK or NAK purges up to its number. If it acknowledges at least
   one TLP, REPLAY_NUM is cleared and the replay timer restarts (or stops
   when nothing is held). At ACKD_SEQ it changes nothing.
#. A valid NAK then requests a replay if TLPs are still held. The replay
   timer requests one when it expires. Each replay increments REPLAY_NUM,
   and its rollover pulses ``o_retrain_req``, sets COR_REPLAY_ROLLOVER and
   keeps all data link state.
#. The sequence number and the replay buffer lines of the whole TLP are
   taken when its first beat is accepted. Free space is measured from the
   allocation pointer, which counts beats still in the LCRC stages, never
   from the write pointer. The oldest-line lookup may lag a purge by a
   cycle, which only under-counts free space.
#. From the cycle after a replay is requested, no new first beat is
   accepted until the replay ends. A TLP already accepted completes.
#. A replay starts only when no TLP is part way through acceptance and
   both LCRC stages are empty, so its first read follows the last write.
#. A replay reads from the oldest pointer to the allocation pointer, both
   taken when the replay starts. The oldest pointer is the registered
   lookup of the start address of ACKD_SEQ + 1, bypassed with the
   allocation pointer when nothing is held. Because it lags an Ack by a
   cycle, a replay may begin with a TLP that was just purged, which rule 8
   makes harmless. If nothing is held when the replay starts, the request
   is dropped. It is never decided on a count from before the purge of the
   same cycle.
#. An ACK during a replay moves ACKD_SEQ and nothing else. The replay runs
   to its end and may resend TLPs that the ACK purged, which the receiver
   drops as duplicates. Freed lines are reused only after the replay.
#. A NAK during a replay purges and restarts the replay from the new
   oldest TLP once the TLP being read is complete, never inside a TLP. If
   the purge left nothing held, the replay ends there.
#. The replay timer is stopped during a replay and restarts when the
   replay ends with TLPs held.

Counterexamples
---------------

Each counterexample is a variant of a model in which one rule above is
broken. ``model/run.sh`` runs every variant and requires it to fail with
the message shown.

#. Window from ACKD_SEQ + 1 (``OLD_RULE``). Two TLPs are sent and the first is corrupted.
   The receiver sends NAK at ACKD_SEQ, and the window from ACKD_SEQ + 1
   logs a data link protocol error on an honest NAK. Fixed by transmit
   rule 1. Tests ``r1_at_ackd``, ``r1_outside`` and ``nak_outside``.
#. Silent duplicate (``DUPLICATE_SILENT``). A TLP is delivered and its ACK
   is lost. The replay timer resends it, the receiver drops the duplicate
   without an ACK, and the transmitter replays, rolls REPLAY_NUM over and
   retrains forever. Fixed by receive rule 2. Test ``duplicate``.
#. No replay timer (``NO_REPLAY_TIMER``). One TLP is sent and lost and the
   transaction layer goes quiet. Nothing follows to be found out of
   sequence, so no NAK ever comes and the link deadlocks. Fixed by
   transmit rule 3. Tests ``replay_timeout`` and ``replay_rollover``.
#. Replay without drain (``NO_DRAIN``). TLP 0 and TLP 1 (one beat each) are
   accepted back to back and the replay timer expires in the cycle TLP 1
   is accepted. The replay starts while TLP 1 is in the LCRC stages, and
   its first read meets TLP 1's write on the single-port buffer. Fixed by
   transmit rule 6. Test ``ce_drain`` sweeps the replay timer from 1 to
   14 cycles over back-to-back short and long TLPs.
#. Space from the write pointer (``SPACE_AT_WRITE``). A two-beat TLP is
   followed by another two-beat TLP, and a one-beat TLP is accepted while
   the second is still in the LCRC stages. Counted from the write pointer,
   the buffer looks free, and the new TLP overwrites the first line of the
   oldest held TLP. Fixed by transmit rule 4. Test ``ce_space`` fills the
   16 KB buffer with long TLPs, replays it whole and refills it while
   Acks free it a TLP at a time.
#. Stale count (``STALE_COUNT``). One TLP is held, and its ACK arrives in
   the cycle the replay timer expires. A replay decided on the count
   before the purge starts with nothing held and reads from the oldest
   pointer, now the allocation pointer, so it sends a line that holds no
   TLP of this pass (in the RTL, an old TLP or garbage). The same happens
   to a NAK that acknowledges every held TLP. Fixed by transmit rule 7. Test ``ce_stale`` sends the Ack or Nak from 4 cycles
   before to 4 cycles after timer expiry.
#. Replay end at request (``END_AT_REQUEST``). TLP 1 is accepted in the
   cycle the replay timer expires for TLP 0. The end address latched at
   the request leaves TLP 1 out of the replay, or, after a purge, makes
   the replay run past the written lines. Fixed by transmit rule 7. Test
   ``ce_end`` sweeps the second TLP over 13 cycles around expiry.
#. Restart inside a TLP (``RESTART_MID_TLP``). A replay of a two-beat TLP
   is under way when a NAK at ACKD_SEQ arrives. Restarting at once cuts
   the TLP short on the wire. Fixed by transmit rule 9. Test
   ``ce_restart`` sends the second Nak at every cycle of a replay.
#. New TLPs during a replay (``NEW_DURING_REPLAY``). An ACK during a
   replay frees lines, and a new TLP accepted into them is written while
   the replay reads, so the replay no longer covers every held TLP and
   the new TLP overtakes older ones. Fixed by transmit rules 5 and 8. Test
   ``ce_new_during_replay``.

Results
-------

Run twice with ``model/run.sh`` on an 8-core machine shared with other
jobs (load average about 30). The verifiers are multi-threaded, so the
state counts of failing variants differ a little from run to run. Times are wall clock for the verifier alone. On
an idle machine the message model took 19 s. The whole script takes about
five minutes.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Time
     - Result
   * - ``dll_msg.m``
     - 2,777,984
     - 48 to 65 s
     - no error, liveness holds
   * - ``dll_msg.m`` with ``FORGE``
     - 2,777,984
     - 87 to 94 s
     - no error
   * - ``dll_msg.m`` with ``NAK_IGNORED_IN_REPLAY``
     - 2,518,848
     - 36 to 40 s
     - no error, liveness holds
   * - ``dll_msg.m`` with ``DUPLICATE_SILENT``
     - 1,036,928
     - 15 to 19 s
     - liveness violated, as expected
   * - ``dll_msg.m``, other two variants
     - under 1,000
     - 0 s
     - fail as expected
   * - ``dll_pipe.m``
     - 65,506
     - 15 to 18 s
     - no error, liveness holds
   * - ``dll_pipe.m``, six variants
     - under 1,000
     - 0 to 1 s
     - each fails as listed above

What the models leave out
-------------------------

- Sizes. The sequence modulus is 8, and the window (3 TLPs) is below half
  of it, as 255 held TLPs are below 2048 in ``tdy_dll``. A window of 4
  still passes (6,696,768 states, 145 s, run by hand), and a window of 5
  makes the receiver take a new TLP for a duplicate, so the held count
  must never exceed half the modulus.
- Flow control, UpdateFC and the DLLP priority on the transmit path.
- The other link direction and its own replay.
- Link down. A link-down flush resets the data link layer and is tested
  in the testbench, not here.
- Timer values. Expiry is free, which covers every value but proves
  nothing about goodput.
- MAC backpressure in the pipeline model.

Running
-------

``model/run.sh [build folder]`` generates each verifier with rumur,
compiles it with ``cc -O2 -mcx16``, runs it with a limit of five minutes,
and prints one line per model and variant and a final line with the
numbers passed and failed. It exits non-zero on any failure. The build
folder defaults to ``$TMPDIR/tdy_model_build``.
