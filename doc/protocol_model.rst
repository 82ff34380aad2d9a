Protocol models
===============

The ACK/NAK replay protocol and the link-up and session rules are checked
in Murphi with rumur before the replay and hold RTL is written. There are
two models in ``model/``. ``replay_link.m`` works at the level of flits and
parameter blocks. ``replay_pipeline.m`` works cycle by cycle on the two
places where a pipeline reads protocol state and writes it later. A third,
``lane_training.m``, was added later for lane training with receive masks
and ``CTRL.LANES`` of different widths (`Training model`_).
``model/run.sh`` (``make model``) generates, compiles and runs each one
within a time limit (`Results`_). It fails on a build error, a time-out or
any violated property.

Message-level model
-------------------

Side X transmits payload flits to side Y, and Y returns link control in
idle flits. Data in the other direction is left out, because the rules
are symmetric and a second data stream multiplies the states. Each
direction is a bounded in-order channel that can lose a flit, corrupt it
(the receiver sees a bad flit and runs the bad-flit rule) or delay it by
any amount within its depth. A corrupted parameter block is dropped. The
two-consecutive-blocks rule is abstracted: a block that arrives is taken
as agreed.

The receiver keeps E, H, the hold slots, one NAK mark per number, the
pending NAKs, the go-back-sent flag for the current E and the count k of
bad flits in a row. Release is immediate, so R equals E. The transmitter
keeps A, N, the retry entries, the selective queue, a "replayed less than
a round trip ago" mark per number, the go-back in progress and the replay
count. The round trip, the NAK retry timer, the replay timer and the aging
of replay marks are nondeterministic events. The link manager on each side
runs lock, exchange, check and up with the session flag, the far end's
last block and the heard flag of a new session. Lane loss while up,
escalation, a training timeout and one reset of either side are events.

A ghost scoreboard tags every accepted message. Every delivery must be
the next tag, or skip only tags that a session end or reset discarded and
counted.

.. list-table:: Sizes
   :header-rows: 1

   * - Constant
     - replay run
     - session run
   * - Sequence space (half range)
     - 8 (4)
     - 8 (4)
   * - Retry depth, hold depth
     - 3, 2
     - 3, 2
   * - Channel depth per direction
     - 1
     - 1
   * - Messages
     - 3, starting at 6 so the numbers wrap
     - 2, from reset
   * - Escalation threshold, bad-run saturation
     - 2, 2
     - 2, 2
   * - Channel faults
     - corruption
     - loss
   * - Retrain causes
     - escalation, training timeout
     - escalation, training timeout, lane loss while up
   * - Resets
     - none
     - one, of either side

The session run is the same file with its constants changed by
``run.sh``. Both runs were cut to fit a 300 second limit. Runs of the replay
configuration with two-flit channels, with loss as well as corruption, or
with lane loss did not finish within 300 seconds. They explored 7 to 13
million states with no safety violation, and rumur checks liveness only
after the search ends, so progress was not checked there. With one-flit
channels a flit can still be delayed while the far end sends, which is
where most collisions come from.

Cycle-level model
-----------------

The replay controller picks go-back, selective, new or idle at a flit
boundary from its registers as they stood at the start of the cycle,
while an ACK, selective NAK or go-back NAK decoded in the same cycle
updates them. The retry buffer has two slots indexed by sequence number
modulo the depth, and a replay read lasts two cycles. A new payload flit
stalls while its slot is being read. This is the only stall.

The receive checker computes a verdict in V1 from E, the hold slots and
the release path, and writes it in V2. V2's write is forwarded to V1. This
is the only bypass. Release of one flit takes two cycles, and E advances
when it ends. A verdict can follow the previous one by one cycle, which is
harder than the eight-cycle flit time of the design.

Training model
--------------

``lane_training.m`` runs the lane training of both sides in ticks of an
eighth of a block period, and every tick is deterministic. The start state
chooses the lanes that the channel delivers to each side, each side's
``CTRL.LANES``, whether the PHY drops signal detect as soon as the far
transmitter idles a lane or the lane first misses four blocks, Y's block
phase, and either a start from reset with Y up to seven ticks late or both
sides up at x4, with every lane allowed, when the masks appear. The new
``CTRL.LANES`` takes effect at each side's next lock. ``run.sh`` runs the
file three times:

* ``training``: every pair of the 15 channel masks that are not empty, with
  every lane allowed, both PHY behaviours and both starts. That gives
  57,600 start states.
* ``training_lanes``: every lane delivered, every pair of the 15
  ``CTRL.LANES`` values that are not empty, signal detect kept on idle
  lanes, and both sides leaving reset together. From up, X is restarted in
  the first tick, and in every run X is restarted once more at any tick in
  which both sides are up. That gives 3,600 start states.
* ``training_lanes_drop``: the same with signal detect dropped on idle
  lanes.

Each side runs lock, exchange, check, up and retrain by the specification's
rules. A lane locks on two blocks in a row and unlocks on signal detect or
on four missed blocks. Lock waits four block periods for allowed lanes that
are not good. The far end's mask comes from two consecutive blocks in
exchange, check or up, and its state and ready fields from any two
consecutive blocks, which are forgotten on entering check. Everything taken
from the far end is forgotten on entering lock, exchange and up. The width
and lane sets follow the lane choice, a transmit lane outside the side's
``CTRL.LANES`` keeps it in exchange, and a transmitter in check or up
idles every lane outside its set. A restart of X enters lock. Blocks,
flits and idle lanes reach the far side one tick after they are sent. A
control flit is good when the sender's lanes are the receiver's active
lanes, and two good ones in a row pass the check.

Because every tick is deterministic and a restart needs both sides up,
rumur's liveness property (a state with both sides up can be reached from
every reachable state) holds only if every run reaches that state, so a
livelock fails the run. The property is waived when no lane in one
direction is both delivered and allowed by both ends, since no link is
possible there. Two invariants check that both sides use matching lane
sets once up and that they stay up until the next restart.

The ``training`` run was also made by hand with ``ANY_LOSS_ENDS_EXCHANGE``
set, which makes the loss of any frozen lane end the exchange. With signal
detect dropped on idle lanes the liveness property fails after 1,125,198
states (counterexample 8). When idle lanes miss
four blocks instead it holds (527,946 states), which is why the top-level
pair, whose channel kept signal detect high, never showed the cycle.

Two more rules were found with the ``CTRL.LANES`` runs and can be put back
by hand. With ``SEND_OUTSIDE_LANES`` set, a side in check or up sends on
its transmit lanes even outside its own ``CTRL.LANES``, and
``training_lanes`` fails its liveness property after 1,674,509 states
(counterexample 9). With ``LOCK_KEEPS_FAR_FIELDS`` set, far fields read in
lock survive the move to exchange, and ``training_lanes`` fails after
1,394,180 states (counterexample 10). That cycle needs no difference in
``CTRL.LANES``. The channel masks of ``training`` with a restart of X
while both are up, signal detect kept and the sides leaving reset together
fail as well (1,799,554 states), and pass with the rule (2,116,297 states).
That run is not in ``run.sh``, because with both PHY behaviours and the
late starts it would run past five minutes.

Properties
----------

Both models check:

* No loss, duplication or reordering: every delivery is the next tag, and
  a skipped tag must have been discarded and counted at a session end or
  reset.
* A retry entry is freed only after the message it holds was delivered,
  which covers freeing by ACK, go-back NAK and the far end's E at link-up.
* N - A never exceeds the retry depth, and retry entries are exactly the
  window A to N - 1.
* A flit that a state does not expect stops the run (an ACK at or beyond
  N, a go-back NAK outside A to N, an idle announcing a number behind E,
  a payload flit from Y, link-up without the far end's E, a far end's E
  outside the retry window, a write to a hold or retry slot in use, a
  replay of a freed slot).
* Progress, with rumur's liveness property: from every reachable state a
  state can be reached where both sides are up, every message was
  accepted, the retry buffer is empty and every message was delivered or
  counted lost. For the cycle model, every sent flit is acknowledged and
  no read is in progress. This is reachability, not fairness, so a
  livelock under endless faults is not excluded. Deadlock detection is
  set to ``stuck``.

Results
-------

The runs below used two cores (``taskset -c 6,7 make model``) of a shared 8-core machine under
a load of about 15. The three training runs were timed the same way under a load of about 27.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
     - Result
   * - replay
     - 4,513,718
     - 32,568,303
     - 221 s
     - no error
   * - session
     - 183,989
     - 1,084,218
     - 5 s
     - no error
   * - pipeline
     - 747,040
     - 11,329,376
     - 57 s
     - no error
   * - training
     - 1,044,628
     - 1,044,628
     - 47 s
     - no error
   * - training_lanes
     - 1,553,429
     - 1,603,709
     - 104 s
     - no error
   * - training_lanes_drop
     - 1,348,333
     - 1,392,007
     - 69 s
     - no error

Every run has a limit of 1800 seconds. The liveness pass that rumur makes after the search runs
on one thread, so a run's time beside other work depends mostly on the share of a core it gets.
The longer runs were timed alone with ``nice -n 10`` beside layout runs, as ``run.sh`` builds
them and pinned to one core (``taskset -c 4`` or ``5``), at most two at a time. The replay run
was also built once with ``--threads 1`` and not pinned. Each found the same number of states as
its ``make model`` run and no error.

.. list-table::
   :header-rows: 1

   * - Run
     - Load at start and end
     - Time
     - Processor time
     - Peak memory
   * - replay
     - 10, 23
     - 337 s
     - 258 s
     - 277 MiB
   * - replay
     - 20, 26
     - 510 s
     - 253 s
     - 275 MiB
   * - replay
     - 26, 24
     - 510 s
     - 253 s
     - 276 MiB
   * - replay, one thread, not pinned
     - 28, 21
     - 770 s
     - 256 s
     - 276 MiB
   * - pipeline
     - 19, 23
     - 289 s
     - 71 s
     - 34 MiB
   * - ``port_flush_out``
     - 22, 24
     - 247 s
     - 82 s
     - 136 MiB
   * - ``port_flush_late_in``
     - 18, 20
     - 142 s
     - 76 s
     - 133 MiB
   * - ``port_flush_late_out``
     - 23, 22
     - 488 s
     - 211 s
     - 440 MiB
   * - ``port_flush_late_out``
     - 23, 23
     - 498 s
     - 210 s
     - 440 MiB
   * - ``port_flush_late_out``
     - 22, 20
     - 316 s
     - 210 s
     - 440 MiB

The limit is more than twice the longest of these. No model is cut down, because each run needs
under five minutes of processor time.

What the models leave out
-------------------------

* Data from Y to X, and the link control that X sends to Y.
* Credits, message framing, widths and lane degrade, FEC and the CRC.
* Timing: a round trip, the timers and the lock time are events, not
  counts. The lock guard time is assumed longer than the channel
  latency.
* The two-consecutive-blocks rule and a block that passes its CRC-8
  while corrupted.
* Release latency. The hold buffer releases at once in the message
  model.
* Replay marks age together: one "round trip passes" event clears every
  mark, so a state where one replay is older than a round trip and
  another is not is left out.
* The fatal state and software restart.
* The replay run has no loss, no lane loss and no reset. The session run
  has no corruption and two messages.
* The cycle model has no NAK marks, H or link training.
* The training model has no sessions, expected numbers, degrade, bad flits
  or blocks, forged blocks, lane reversal or skew. A restart is only a
  move to lock, because the session end and its wait are not modelled. It
  takes one block per tick, so the 18-cycle window is not modelled, and
  its counts are in ticks (the channel latency is one tick, about 128
  cycles, against 40 in the design). Lanes change only when the far
  transmitter idles them, never by a fault during training.
* The ``training`` run allows every lane and has no restart. The
  ``CTRL.LANES`` runs deliver every lane, leave reset with both sides
  together, and restart only X, once in the first tick from up and once
  more while both sides are up. ``CTRL.LANES`` changes only from the
  start from up to each side's next lock. Channel masks and ``CTRL.LANES``
  of different widths are not combined.

Rules the specification must state
----------------------------------

Receiver:

1. A bad flit NAKs H + k - 1 only while that number is within half the
   sequence space above E. k saturates.
2. The go-back-sent flag and a pending go-back NAK are cleared when E
   advances.
3. Pending link control is sent in this order: go-back NAK, the lowest
   pending selective NAK, then the ACK.
4. At a retrain the receiver drops every held flit (all are beyond a gap
   once E has advanced over the contiguous ones), sets H to E and clears
   the NAK marks, the pending NAKs, the go-back-sent flag and k.
5. The NAK retry timer NAKs E again whenever E differs from H.
6. Flits that arrive in lock or exchange are dropped. In check a good idle
   or payload flit takes the side up and is then processed as in up.

Transmitter:

7. A selective NAK outside A to N - 1, one for a flit already queued or
   replayed less than a round trip ago, or one covered by the go-back in
   progress is ignored and counted. It is never an error, because the
   bad-flit rule can name a number at or past N.
8. An ACK of A - 1 is a repeat. An ACK at or beyond N is a protocol
   error.
9. An ACK that frees past the next number of a go-back moves that number
   to A, and ends the go-back when it reaches N.
10. A go-back NAK frees the flits before it and drops every queued
    selective replay. A go-back that starts counts once as a replay of A,
    and so does a selective replay of A and a replay-timer go-back. The
    link-up go-back does not count. The count is cleared by an ACK that
    frees flits and at every retrain, and a go-back NAK that moves A does
    not clear it. The replay timer restarts when a
    go-back starts, so it does not expire during one.
11. A retrain clears the go-back, the selective queue, the replay marks
    and the replay count, and keeps the retry entries, A and N.
12. A new payload flit waits while its retry slot is still being read by
    a replay, and a freed slot is not rewritten before its read ends.

Link manager:

13. The far end's block fields are forgotten on entering lock, and its
    state is also forgotten on entering check. Exchange completes only on
    a block that shows exchange (rule 14), so the state forgotten there is
    always exchange, and the rule changes no verdict of the models. It
    matters in the design, where the state field is agreed apart from the
    other fields and can still read lock on entering check (specification,
    Check and link-up).
14. Exchange completes only on a far block that shows exchange. The
    session flags are compared against that block. A side with a session
    that sees none ends its session. A side without a session waits until
    the far end shows none.
15. A side in check that receives a block showing lock retrains. A block
    showing exchange is ignored there.
16. A side that is up retrains on a block showing lock or exchange and
    ignores every other block field.
17. Lock lasts longer than the channel latency, so nothing sent before a
    side entered lock reaches either side after that side has locked.
18. A side that stays in exchange or check past the training timeout
    retrains. Without this, lost exchange blocks can leave one side in
    exchange and the other in check for ever (the checker reports this as
    a liveness failure).

Rule 17 alone removes counterexamples 2 and 3. With it in place, the
session run also passes when exchange completes on any far block past
lock (731,212 states), so rule 14 is a choice that keeps stale check
blocks out of the session decision rather than a necessity. The session
run also passes without the heard flag of rule 19 (281,383 states), so no
case was found that needs it once rules 14 and 17 hold. It is kept as
the plan states it. Without the wait in rule 14 (a side without a session
proceeding on the far end's session flag), the checker fails, see
counterexample 5.

19. At link-up without a session a side starts one at zero and accepts no
    message until a good idle or payload flit has arrived. At link-up
    with a session the far end's E must lie in A to N, the transmitter
    frees the flits before it and starts an uncounted go-back from it.
20. A side in exchange returns to lock when no frozen lane is good, not
    when only some of them are lost (training model, counterexample 8).
21. A side never sends on a lane outside its own ``CTRL.LANES``. A
    transmit lane outside them keeps it in exchange (training model,
    counterexample 9).
22. Everything taken from the far end is forgotten on entering exchange,
    so an exchange completes only on blocks received in it (training
    model, counterexample 10).

Counterexamples
---------------

Each of these was a rule as first written that the checker broke. Each
is a directed test, at the top level unless a unit test is named.

1. Out-of-window NAK. Payloads 6, 7 and 0 are sent with 7 corrupted and
   0 lost, followed by two corrupted idle flits. The receiver NAKs 2
   while N is 1, and at this sequence space that number reads as behind
   A. Fixed by rules 1 and 7.
2. Stale check block ends a live session. At the first link-up Y goes up
   and retrains before X is up. X goes up on Y's idle flit, Y joins on X's
   payload flits, and then X retrains and reads Y's older check block
   (no session). X ends its session and restarts at 0 while Y is at E = 2,
   so X's next messages would be dropped as duplicates. Fixed by rule 14.
3. Stale payload after a far-end reset. Y is reset while X's payload 0 is
   in flight behind an exchange block. Y reaches check and goes up into
   a new session on that payload, while X ends its old session and
   restarts at 0. X's idle then announces a number behind Y's E. Fixed by
   rule 17.
4. Go-back overtaken by an ACK (cycle model). A go-back NAK for 0 with one
   flit outstanding, then ACK 0 before the replay starts. The go-back's
   next number reaches N but the go-back stays active, and the next flit
   boundary replays a freed slot. Fixed by rule 9.
5. Reset side joins the old session. During a retrain Y is reset after
   sending its exchange block. Y, without a session, proceeds on X's
   session flag, and X goes up with Y's E = 0, which is outside its retry
   window. Fixed by the wait in rule 14.
6. Retry slot rewritten during a replay (cycle model). Flits 0 and 1 are
   outstanding, a selective NAK for 0 starts its two-cycle read, ACK 1
   frees both, and new flit 2 is written into slot 0 while 0 is still
   being read. Fixed by rule 12.
7. Lost exchange block (liveness). During a retrain after escalation,
   Y's exchange block is corrupted while Y moves on to check on X's
   exchange block. X then sees only Y's check blocks and waits in
   exchange for ever. Fixed by rule 18.
8. Idle lanes end the far end's exchange (training model, liveness). X
   receives only lane 1 and Y all four lanes, and the PHY drops signal
   detect on idle lanes. Both sides choose x1, with X sending on lane 0.
   X completes its exchange first and idles lanes 1 to 3, Y loses those
   frozen lanes while still in exchange and returns to lock, X leaves
   check on Y's lock blocks, and the two repeat this for ever. Fixed by
   rule 20. The top-level test is ``corners_idle_lanes_lose_detect``.
9. Lane locked only by the far end's check (training model, liveness). X
   allows lanes 1 to 3 and Y lane 2, and both were up at x4 before X's
   restart. X freezes lanes 1 to 3, which are all still locked, and Y,
   whose new ``CTRL.LANES`` took effect in its lock, lane 2. The link
   comes up at x1 with Y sending on lane 1, the lowest lane of X's mask.
   After the next restart X's lane 1 is still locked from Y's up blocks
   when X's lock ends, so X freezes lanes 1 and 2 and checks on lane 1,
   which Y has not driven since it left up. The lane unlocks, X returns to
   lock, and Y's check, on lane 1, relocks it just in time for X to freeze
   it again. Fixed by rule 21. The top-level test is
   ``bringup_far_lanes_narrower``.
10. Far fields read in lock (training model, liveness). X allows lanes 0
    and 2 and Y lanes 0, 1 and 3, so only lane 0 runs each way and neither
    lock ends before its four block periods. The link comes up at x1 on
    lane 0, and X is restarted. Each side then ends its lock with the far
    mask already read from the other's check blocks, goes through exchange
    to check at once while the other is back in lock, and returns to lock
    on the other's lock blocks, for ever. With every lane allowed and a
    channel that delivers only lanes 2 and 3 each way the cycle shows as
    well. Fixed by rule 22. In the design the session flags differ after a
    restart, which holds the restarted side in exchange until the far end
    has ended its session, so a restart does not lead into the cycle there,
    but the cycle itself needs no difference in the flags. The unit test is
    ``exchange_forgets_lock_blocks``.
