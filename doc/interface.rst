Umangite-LL interface
=====================

This document specifies everything that can be seen at the ports of ``um_link`` and in its
registers. The lane format and the protocol rules are in :doc:`specification`.

Ports
-----

All ports are synchronous to ``clk`` except ``phy_signal_detect``. Lane arrays are packed, lane 0
in the least significant 64 bits.

=========================  =====  =======  ===================================================
Port                       Dir    Width    Meaning
=========================  =====  =======  ===================================================
``clk``                    in     1        80 MHz clock
``rst_n``                  in     1        synchronous active-low reset
``phy_tx_data``            out    4 x 64   transmit word per lane, one per cycle
``phy_tx_idle``            out    4        lane not in use. Its data is zero
``phy_rx_data``            in     4 x 64   receive word per lane
``phy_rx_valid``           in     4        word present. Low on a lane in use is a lane fault
``phy_signal_detect``      in     4        asynchronous, synchronized inside
``s_axisN_tvalid``         in     1        class N (0-3) message input
``s_axisN_tready``         out    1
``s_axisN_tdata``          in     256      byte 0 in bits 7:0
``s_axisN_tkeep``          in     32
``s_axisN_tlast``          in     1        last beat of a message
``m_axisN_tvalid``         out    1        class N (0-3) message output
``m_axisN_tready``         in     1
``m_axisN_tdata``          out    256
``m_axisN_tkeep``          out    32
``m_axisN_tlast``          out    1
``apb_paddr``              in     12       byte address, bits 1:0 ignored
``apb_psel``               in     1
``apb_penable``            in     1
``apb_pwrite``             in     1
``apb_pwdata``             in     32
``apb_pstrb``              in     4        byte strobes for writes
``apb_pprot``              in     3        ignored
``apb_pready``             out    1
``apb_prdata``             out    32
``apb_pslverr``            out    1
``irq``                    out    1        level interrupt, high while an enabled cause is set
=========================  =====  =======  ===================================================

Reset
~~~~~

The block acts on ``rst_n`` through flops, so its ports follow ``rst_n`` one cycle late and
``rst_n`` reaches no output through logic. Cycle 0 below is a cycle at whose closing edge ``rst_n``
is low, and ``rst_n`` is high again from cycle ``k + 1``. A pulse that is low at one rising edge
of ``clk`` (``k = 0``) resets the whole block.

===============  ===============  ==============================================================
Cycle            Block            Ports
===============  ===============  ==============================================================
0                running          as in any cycle
1                running          closed
2 to ``k + 2``   in reset         closed
``k + 3``        out of reset     open, the first ordinary cycle
===============  ===============  ==============================================================

While the ports are closed, ``s_axisN_tready``, ``m_axisN_tvalid`` and ``irq`` are low,
``phy_tx_idle`` is high on every lane and ``phy_tx_data`` is zero. The block ignores
``s_axisN_tvalid``, ``m_axisN_tready`` and ``apb_psel``, so it takes no beat and starts no APB
access. ``apb_pready`` is low too, with one exception: an APB access whose first access cycle is
cycle 0 completes with ``apb_pready`` high in cycle 1, before the registers are reset, so every
write that takes effect shows its ``apb_pready``. A transfer offered in a closed cycle
waits and is taken once from cycle ``k + 3`` on. For example, an APB access whose access phase
starts in cycle 1 of a one-cycle pulse is decoded in cycle 3 and completes in cycle 4.

Message inputs
~~~~~~~~~~~~~~

Each input follows the AXI4-Stream handshake: a beat is taken in a cycle where ``tvalid`` and
``tready`` are both high. ``tready`` never depends combinationally on ``tvalid``. A message is
2 to 128 dwords (8 to 512 bytes) and starts on a new beat. ``TKEEP`` must be all ones on every
beat but the last, and on the last beat it must be a run of whole dwords from byte 0
(``0x0000000F``, ``0x000000FF``, up to ``0xFFFFFFFF``).

* A message that ends in its first beat with fewer than 8 bytes kept (``TKEEP`` bits set),
  whatever its ``TKEEP``, is dropped and counted (``INGRESS_DROPS``, interrupt cause
  ``INGRESS``).
* A message longer than 512 bytes, or one with a ``TKEEP`` that breaks the rule above, is
  aborted. Its beats up to ``TLAST`` are taken and discarded, and the far end discards what it
  received of it (``INGRESS_ABORTS``, interrupt cause ``INGRESS``).
* ``tready`` is low while the link has no confirmed session, and whenever the class has no
  credit and no buffer space. Beats already taken are kept across a retrain.

Message outputs
~~~~~~~~~~~~~~~

Each output presents whole messages, in the order they were sent at the far end, only after the
whole message has arrived and its length was checked. ``TKEEP`` is all ones on every beat but the
last, and a run of whole dwords from byte 0 on the last. The bytes of the last beat whose
``TKEEP`` bit is low carry whatever the buffer held there, which may be bytes of an earlier flit,
and must be ignored. ``TLAST`` marks the last beat. Once
``tvalid`` is high it stays high with stable data until the beat is taken. Classes are
independent. A class that is not read holds up only itself once its buffer is full, and its
credit then stops the far transmitter for that class alone.

A message is presented only after the flit in which it ends has passed the unpacker's release
check (:doc:`specification`, Release check). A flit that fails it sets
``FATAL_CAUSE.RECEIVE_STATE``, no message that ends in it or in a later flit is presented, and
each of those flits that the hold buffer releases is counted in ``RECEIVE_DISCARDED``.

After a fatal error with a receive-side cause (every cause but ``REPLAY_STUCK`` and
``TRANSMIT_STATE``), an output presents only the messages that had arrived whole when the
unpacker stopped, a cycle or two after the cause, and nothing from later beats. After
``REPLAY_STUCK`` or ``TRANSMIT_STATE`` alone, the outputs go on presenting every message that
ends in a flit the receiver had accepted, up to the session end and after it.
After the restart, every output starts with a whole message of the new session, also when the
release of the old session stopped inside a flit. A reset (``rst_n``) can cut a message at an
output after some of its beats were taken. That message never shows ``TLAST``, and after the
reset every output starts with a whole message, so a sink that is not reset with the block must
drop the beats of a message that is open at the reset.

A row that the receive buffer or its output FIFO cannot correct (two upsets in one 64-bit group
of the row, in the RAM or in the FIFO, or two in the row's metadata) is never presented. Its
output stops in front of that row, so the message that holds it never shows ``TLAST``, although
its earlier beats may already have been taken.
``FATAL_CAUSE.RECEIVE_STATE`` is set, and it is set again after every restart, because that
output stays stopped until ``rst_n``. The other outputs go on as after any receive-side fatal
error.

The unpacker's data carries parity from its input to the receive buffer (:doc:`specification`,
Unpacker data parity). A word that fails it on the way into the receive buffer sets
``FATAL_CAUSE.RECEIVE_STATE``, and no message whose last word is written after it is presented
in that session. From the receive buffer to the output the rows carry check bits, and the
presented beat and ``tvalid`` come from a register kept in three copies (:doc:`specification`,
Output FIFOs). A single upset there is corrected or outvoted and does not show at the output.

PHY
~~~

The transmitter sends one word per cycle on each lane in use, with an alignment block every
1,025th cycle. The receive words must be aligned to the transmitter's words. ``phy_rx_valid``
must be high on every cycle of a lane in use. The PHY model may add any fixed latency and up to
16 cycles of skew between lanes. A lane whose far transmitter is idle carries no blocks and does
not lock, so the block does not rely on signal detect falling for it. With every lane working,
two instances come up within 25,000 cycles after the later of them leaves reset (the top-level
tests of ``make test`` check this bound).

Registers
---------

The APB slave inserts exactly one wait state in every access, read or write. In the first
cycle of the access phase ``apb_pready`` is low. The address is decoded in that cycle, so a read
samples its register there and a write takes effect at the end of it. In the second cycle
``apb_pready`` is high with ``apb_prdata`` and ``apb_pslverr`` valid, and the transfer completes.
While ``apb_pready`` is low, ``apb_prdata`` and ``apb_pslverr`` are zero, and ``apb_prdata`` is
zero in a write. A transfer may follow the previous one with no idle cycle between them. The
response comes from flops, so no output depends combinationally on an APB input. Those flops are
kept in three voted copies as well, so an upset of one copy neither moves ``apb_pready`` nor
changes ``apb_prdata`` or ``apb_pslverr``. Where the table
of requests that meet below speaks of the cycle of an access, it means its first access cycle.

The registers take the link's status and events through one register stage, so ``STATUS``,
``LANE_STATUS``, ``FATAL_CAUSE``, ``OCCUPANCY``, the counters and the interrupt causes follow the
units one cycle late. Every RW field (``CTRL.ENABLE``, ``CTRL.LANES``, ``IRQ_ENABLE`` and the timer
and limit registers) is kept in three copies with a majority vote, and so are the ``IRQ_STATUS``
bits, the pulses of ``CTRL.RESTART`` and ``CTRL.RETRAIN`` and the registered state and events
that set the causes and counters. An upset of one copy changes neither the value read nor the
value in use, and the copy is rewritten from the vote at the next clock edge. The counters keep
one copy, so an upset of a counter changes its value until software clears it.

An access to an address not listed below reads zero, has no effect and sets ``apb_pslverr``. A
write to a read-only register is ignored without an error. Writes honour ``apb_pstrb`` byte by
byte. Reserved bits read as zero.

Access types: RO read-only, RW read-write, W1C write one to clear, W1P write one for a one-cycle
pulse (reads zero), RC read-only counter, cleared by a write with any byte strobe set.

=======  =====================  ======  ==========  ===============================================
Offset   Register               Access  Reset       Fields
=======  =====================  ======  ==========  ===============================================
0x000    ID                     RO      0x554D4C4C  block identifier
0x004    VERSION                RO      0x00000009  major 31:16, minor 15:0
0x008    CTRL                   RW      0x000000F1  0 ENABLE (RW, 1), 1 RESTART (W1P),
                                                    2 RETRAIN (W1P), 7:4 LANES (RW, 0xF)
0x00C    STATUS                 RO      0x00000000  2:0 STATE, 4:3 TX_WIDTH, 6:5 RX_WIDTH,
                                                    7 SESSION, 8 CONFIRMED, 9 REVERSED,
                                                    23:16 TX_MAP, 31:24 RX_MAP
0x010    LANE_STATUS            RO      0x00000000  3:0 LOCKED (physical), 7:4 RX_GOOD (logical),
                                                    11:8 FAR_GOOD, 15:12 DEGRADED
0x014    IRQ_STATUS             W1C     0x00000000  one bit per interrupt cause
0x018    IRQ_ENABLE             RW      0x00000000  one bit per interrupt cause
0x01C    FATAL_CAUSE            RO      0x00000000  0 BAD_LENGTH, 1 MALFORMED, 2 NO_MESSAGE,
                                                    3 BEYOND_CREDIT, 4 CREDIT_OVERFLOW,
                                                    5 RECEIVE_STATE, 6 REPLAY_STUCK,
                                                    7 TRANSMIT_STATE
0x020    REPLAY_TIMER           RW      0x02000400  15:0 REPLAY, 31:16 NAK (cycles)
0x024    ROUND_TRIP             RW      0x130340A0  9:0 X4, 19:10 X2, 29:20 X1 (cycles)
0x028    LIMITS                 RW      0x00100448  3:0 ESCALATE, 7:4 LOCK_MISS, 11:8 CHECK_PASS,
                                                    23:16 PAUSE_TIMEOUT
0x02C    DEGRADE_WINDOW         RW      0x00010000  23:0 cycles
0x030    DEGRADE_THRESHOLD      RW      0x00000800  15:0 bytes
0x034    TRAIN_TIMEOUT          RW      0x00004000  19:0 cycles
0x038    OCCUPANCY              RO      0x00000000  6:0 retry flits outstanding, 13:8 hold flits
0x040    LANE_CORRECTED0-3      RC      0           corrected bytes per logical lane, at 0x040 +
                                                    4n, in flits that passed the CRC
0x050    LANE_BLOCK_ERRORS0-3   RC      0           alignment block misses per logical lane, at
                                                    0x050 + 4n
0x060    counters               RC      0           see the counter table
0x0B0    LANE_UNCORRECTABLE0-3  RC      0           rejected flits charged per logical lane, at
                                                    0x0B0 + 4n
0x0C0    RECEIVE_DISCARDED      RC      0           released flits cut off by a receive-side stop
=======  =====================  ======  ==========  ===============================================

The reset value of ``STATUS``, ``LANE_STATUS`` and ``OCCUPANCY`` is what they hold while the
block is in reset. Once the units leave reset these registers follow them, so with
``CTRL.ENABLE`` set ``STATUS.STATE`` reads lock from the first access after reset.

STATUS.TX_MAP and RX_MAP give the logical lane of each active slot, slot ``i`` in bits
``2i+1:2i`` of the field, and slots beyond the width read zero. The widths use the codes 0 none,
1 x1, 2 x2, 3 x4. They keep their value through a retrain, read none from lock until the next
check, and while a width reads none its map reads zero. FAR_GOOD is the far end's mask that the current lane choice was made
from. Changes to ``CTRL.LANES`` take effect at the next lock, and a value of zero is treated as
all four lanes (it reads back as zero). The block never sends on a lane outside ``CTRL.LANES`` as
it stood at the last lock. Timer and limit registers take effect at once. A timer or
limit of zero is treated as one, and reads back as zero. Such small values are accepted but
not useful: a training time-out of one cycle keeps the link from coming up, and a replay time-out
of one cycle makes it retrain over and over. A write with every ``apb_pstrb`` bit low has no effect,
and any write with at least one strobe clears a whole counter.

``LANE_UNCORRECTABLE0-3`` count, per logical lane, the flits rejected for an uncorrectable
codeword or a CRC failure in which the FEC decoder corrected at least one byte on that lane. The
rule and worked examples are in :doc:`specification`, section Bad flits per lane.

``RECEIVE_DISCARDED`` counts the payload flits that the hold buffer released to the unpacker and
that had not passed the release check when the unpacker stopped on a receive-side fatal cause,
a flit that had passed but was not yet fully decoded then, every flit released after that until
the session end, and a flit that lost its tail at a session end. The flits are counted once
each, whether or not some of their messages were delivered. It is 32 bits, saturates at all ones and is cleared like the other counters. The
rule and examples are in :doc:`specification`, section Flits lost to a receive-side stop.

Counters
~~~~~~~~

Every counter is 32 bits and saturates at all ones. Counter ``i`` is at ``0x060 + 4i``, and the
last one (19) is at ``0x0AC``, just below ``LANE_UNCORRECTABLE0``.

===  ==================  ======================================================================
i    Name                Counts
===  ==================  ======================================================================
0    FLITS_SENT          new payload flits sent (replays not included)
1    FLITS_RECEIVED      good payload flits accepted (duplicates not included)
2    UNCORRECTABLE       flits with an uncorrectable codeword
3    CRC_ERRORS          flits that failed the CRC with every codeword corrected or clean
4    DUPLICATES          good payload flits dropped as duplicates
5    HOLD_OVERFLOWS      payload flits dropped because the hold buffer was full
6    NAKS_SENT           selective NAKs sent
7    GOBACKS_SENT        go-back NAKs sent
8    REPLAYS_SELECTIVE   flits replayed for a selective NAK
9    REPLAYS_GOBACK      go-back replays started (NAK, time-out or link-up). A link-up with
                         nothing to replay starts none
10   REPLAY_TIMEOUTS     replay timer expiries
11   ESCALATIONS         retrains asked for by the replay count
12   IGNORED             ACKs and NAKs that the transmitter rules ignore and count
13   PROTOCOL_ERRORS     ACKs at or after N, a far expected number outside A .. N at link-up,
                         reserved flit types and a transmit window above 64
14   INGRESS_DROPS       messages dropped at ingress, and messages discarded at a session end
15   INGRESS_ABORTS      messages aborted at ingress
16   RETRY_DISCARDED     retry-buffer flits discarded at a session end, at most 64
17   RETRAINS            retrains started
18   DEGRADES            lanes marked bad
19   SESSION_ENDS        sessions ended
===  ==================  ======================================================================

Every flit slot judged in check or up is counted, so the filler received before the far end's
first control flit, or while the far end retrains or restarts and this side is still up or in
check, adds to ``CRC_ERRORS`` (a few slots at each link-up and several hundred on the far side of
a retrain or restart), and while this side is still up they add to ``NAKS_SENT`` and, because
the far end acknowledges nothing, the replay timer can expire with flits outstanding
(``REPLAY_TIMEOUTS``, :doc:`specification`, Receiver rules and Transmitter rules).

Interrupt causes
~~~~~~~~~~~~~~~~

A cause bit of ``IRQ_STATUS`` is set by its event and stays set until software writes one to it.
``irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set.

===  ===================  =========================================================
Bit  Cause                Set when
===  ===================  =========================================================
0    LINK_UP              the link enters up
1    LINK_DOWN            the link leaves up
2    RETRAIN              a retrain starts
3    DEGRADE              a lane is marked bad
4    FATAL                the link enters the failed state
5    FAR_RESET            the session ends in exchange because the far end was reset
6    INGRESS              a message is dropped or aborted at ingress
7    UNCORRECTABLE        a flit has an uncorrectable codeword
8    ESCALATION           the replay count asks for a retrain
9    PROTOCOL             a protocol error is counted
10   HOLD_OVERFLOW        a payload flit is dropped because the hold buffer is full
===  ===================  =========================================================

Requests that meet
------------------

=========================================================  ===============================================
Case                                                       Outcome
=========================================================  ===============================================
counter read in the cycle it increments                    the read returns the value before the increment,
                                                           and the increment is kept
counter write (clear) in the cycle it increments           the counter holds the increment (1, or the
                                                           number of bytes for LANE_CORRECTED and of
                                                           flits for RETRY_DISCARDED and
                                                           RECEIVE_DISCARDED)
W1C write to IRQ_STATUS in the cycle its cause sets        the cause stays set
CTRL.RESTART under traffic                                 the session ends as specified. Messages not yet
                                                           acknowledged by the far end and partial messages
                                                           are discarded and counted. Complete messages
                                                           already received are delivered
message offered between CTRL.RESTART and the session end   taken, then discarded at the session end and
                                                           counted in INGRESS_DROPS
CTRL.RESTART while a restart is in progress                no further effect
CTRL.RESTART in lock                                       the side stays in lock at least until its
                                                           session has ended, and the end counts in
                                                           SESSION_ENDS only if it had a session
CTRL.RETRAIN while not up                                  ignored
CTRL.ENABLE cleared under traffic                          the link is in disabled, with every lane idle,
                                                           within 4 cycles of the write. Setting it again
                                                           is treated as a restart
LANES or timer write while the link runs                   LANES at the next lock, the rest at once
fatal error in the cycle of CTRL.RESTART or while pending  the restart wins when its access cycle comes
                                                           before the first cycle in which a read of
                                                           FATAL_CAUSE returns the error's bit. The link
                                                           then does not enter failed, so the FATAL cause
                                                           stays clear. The error's bit shows in
                                                           FATAL_CAUSE until the restart clears it
CTRL.RESTART and CTRL.RETRAIN in one write                 the restart wins. The link goes to lock without
                                                           entering retrain, and neither RETRAINS nor the
                                                           RETRAIN cause records the request
CTRL.RESTART in a write that leaves CTRL.ENABLE clear      no effect. The link stays disabled, and its
                                                           session ends once, when ENABLE is set again
CTRL.LANES written while the side is in lock               the lock in progress keeps its lanes, and the
                                                           new value takes effect at the following lock
TRAIN_TIMEOUT lowered below the cycles spent in exchange   the side returns to lock at once
drops or aborts on several classes in one cycle            each message is counted in INGRESS_DROPS or
                                                           INGRESS_ABORTS
=========================================================  ===============================================
