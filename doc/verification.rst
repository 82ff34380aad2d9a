Verification
============

Umangite-LL is verified in simulation with cocotb 2.1 on Verilator. Every unit has its own
testbench with a Python model of its neighbours, and the top level runs two links back to back
through a Python lane channel, or one link looped back on itself. Expected values come from the
specification, through the reference model in ``dv/model`` and the per-unit models, and from
``reedsolo`` and ``galois`` for the FEC. The ACK/NAK protocol itself is checked in Murphi before
simulation (:doc:`protocol_model`).

Every test starts the design from random initial state (``--x-initial unique`` and
``+verilator+rand+reset+2``) with assertions on, uses fixed seeds and ends with a check. A cocotb
time-out ends a hung test as a failure. The checkers of ``dv/checkers`` are bound into their unit in
the unit tests and in every top-level build, so each unit's assertions also run with two links
back to back. One of them, ``um_link_checker``, spans units and is bound into ``um_link``, so it
runs in the top-level builds only (`Escalation margin`_). ``make test`` runs all the tests in
parallel with pytest (`Test runs`_).

``um_link_checker`` also holds the masters at the block's ports to their handshake. A message
source must keep a beat that was not taken, unchanged, an APB setup phase must be followed by its
access phase, and ``apb_pready`` may be high only in an access phase. A master that shares
``rst_n`` with the block can drop its transfer in the cycle at whose closing edge ``rst_n`` is
low, and it is in reset in the cycle after, so no transfer is held across such an edge. These
rules are judged against ``rst_n`` itself, which also arms them, because the units see it two
cycles late. The unit testbenches of the packer and the registers drive their unit directly, and
their own drivers are not checked against these rules.

Verilator can clock the design at 0 ps before the testbench's first write lands, so a checker
gated by ``rst_n`` alone could judge random state. Each checker therefore instantiates
``um_reset_seen``, which arms the checker once its unit's reset has been low at two rising edges
in a row and keeps it armed from then on. Its two flags have a declared initial value of zero,
and a run that never arms a checker ends with an error.

A rising edge at 0 ps is not counted. Verilator keeps a copy of ``clk`` in every module instance,
each with its own random start, and its first settle gives a rising edge at 0 ps to those
instances whose copy started low while the testbench clock is high. The checker's own flags can
therefore be clocked at 0 ps while the reset tree is not. This is what failed simulator seed 19 of
``test_reset_start.py``. The unpacker of side A had its tree flops start low then high, so it was
reset at the first real edge only. Its checker also took the random low reset at 0 ps, armed at the
first real edge, and at the second edge judged the release port, where the hold buffer, not yet
reset, offered a beat that was not the first of a flit. The design behaved as the specification
(Clock and reset) allows before ``rst_n`` reaches the units, so the arming was at fault. A formal
trace has no such edge, and the exception is left out when ``UM_FORMAL`` is defined.

The rule comes from the reset tree (specification, Clock and reset). A top-level ``rst_n`` that is
low for two cycles reaches every unit as two low edges in a row, two cycles later. The tree's two
flops in front of a unit start at random values, and they can reset the unit at the first edge
and release it at the second while its neighbours still run from random state. That is a single
low edge, so the checker waits for ``rst_n`` itself. When both flops start low the unit sees two
low edges of its own, and the rule then relies on ``rst_n`` being low from the first edge, so
that the unit stays in reset until ``rst_n`` has reached it. The top-level testbenches therefore
hold ``rst_n`` low from the first rising edge for at least four cycles, and a unit testbench must
hold its unit's reset low at two rising edges after 0 ps before the checker arms. A later
one-cycle pulse of ``rst_n`` leaves the checkers armed, and they resume in the first cycle after
the units leave reset (``corners_one_cycle_reset``).

The top-level tests start the reset tree from random values like every other flop. At their
fixed seed (20261220) five units of side A are reset at the first edge and released at the
second, and ``test_top.py`` and ``test_corners.py`` pass. ``test_reset_start.py`` starts the pair
as every top-level test does, on simulator seeds 1 to 20, and runs 300 idle cycles with the
checkers on. On a copy with the earlier rule, which armed at the first low edge, 10 of those 20
runs failed on a checker in their first two cycles. With the second-edge rule that still counted
an edge at 0 ps, seed 19 failed and the other 19 passed, and with the current rule all 20 pass.
The replay, FEC decoder, receive checker, registers, sequencer, lane, link manager, hold buffer,
unpacker and aligner unit tests were run on simulator seeds 1 to 20 with the first-edge rule and
passed. The packer's were not swept. With the current rule the main test file of each of those
units and of the packer (``test_replay.py``, ``test_link_manager.py`` and so on, not the upset
tests) passed at its default seed, and the seed sweep has not been repeated.

Reference model
---------------

``dv/model`` is a transaction-level model of the lane format and the replay decisions, written
from the specification. It works on whole flits and on events, never on cycles.

============  ===================================================================================
File          Contents
============  ===================================================================================
crc.py        CRC-64/XZ from its table, built from the polynomial, and the block CRC-8
fec.py        GF(2^8) tables from ``0x11D``, the three interleaved codewords, encoding and
              single-byte correction
flit.py       building, parsing and judging a flit (header, link control, CRC, FEC), and the
              per-lane charge of a rejected flit for given byte errors
framing.py    the receiver's directory decoding rules and a random encoder that only produces
              legal flits
lanes.py      striping at x4, x2 and x1, the scrambler keystream, alignment blocks, block lock and
              a deframer for a transmitter's lane words
replay.py     the receiver rules (E, H, R, NAK marks, go-back once per E, NAK retry timer) and the
              transmitter rules (A, N, selective queue, go-back, replay timer, replay count,
              escalation and ``REPLAY_STUCK``, the ignored and protocol-error counts, retrain and
              link-up), event by event with the time passed in by the caller
============  ===================================================================================

``dv/tests/top/test_model.py`` checks the model against the independent references: the CRC
check value and a bitwise CRC, RS parity and single corrections against ``reedsolo`` and
``galois``, double errors decided as both references decide, 17-bit bursts at every offset of
every lane, directory round trips and decoding errors, and the replay rules on small cases. The
transmitter cases cover every row of the specification's transmitter table, among them an ACK past
``N`` across the sequence wrap and a NAK that arrives while a go-back is still sending. Only these
cases use ``replay.TransmitterModel``, because at the top level the lane monitor follows each
transmitter itself (below).

At the top level the lane monitor (``dv/tests/top/channel.py``) deframes each transmitter's lane
words with ``lanes.py``, checks every flit's encoding against ``reedsolo`` and every encoded and
every corrected codeword against ``galois`` (in batches at the end of each test), judges it as the receiver must after the channel's errors, and runs
``replay.ReceiverModel`` to check the link control that comes back. The scoreboard in
``env.py`` compares each class's delivered messages with the sent ones.

The deframer follows the lane rules of the specification (Alignment blocks and framing). A slot
starts on the lanes that were on in the cycle before its first word, because the transmitter's
lanes act on the lane set of that cycle, and it keeps those lanes and its width to its last word
whatever the other lanes do. A retrain at x2 or x1 switches on every allowed lane within the flit
in progress, and that flit is still collected whole from its own lanes. The only thing that may
cut a flit short is a lane of its slot being switched off, which goes idle at once. That happens
only as the side leaves check or up: every lane on disabling or ``rst_n``, or the lanes outside
the allowed set on entering lock, retrain or failed. The monitor counts each slot cut short
(``cut_short``, with its lanes, words and header in ``cut_flits``) unless it carried only filler.
It fails the test when a lane of the slot stops while still on, or when the first block after a
cut that left some lanes on, read from the raw words of any lane that is on, shows check or up, or
when no block follows such a cut before the end of the test. A side reaches check only on two far
blocks received after it entered lock, so a block sent within a block period of a legal cut shows
lock, exchange, retrain or failed. A slot that loses a lane in its first cycle is collected on
the lanes that still deliver words and reported as cut when it ends, without its number and type
when a lost lane carried a header byte.

The monitor's ``acked`` (``A`` as the ACKs that reached the transmitter leave it, a grace time
after their arrival) moves on idle flits as well as payload flits, so it stays current on an idle
link.

The monitor also follows each transmitter as the transmitter rules drive it. It takes in the
link control of every good flit from the far end 16 cycles after that flit's last word reaches
the transmitter's PHY inputs (the earliest that a replay was seen to follow at x4), so a go-back
is counted when its NAK arrives, whether or not any of its flits leave before ACKs free them. A
replayed flit inside the running go-back belongs to it, one with a selective NAK delivered since
it last left is a selective replay, and one of ``A`` with neither is a go-back of the replay
timer or of a link-up. The timer runs on through a go-back, so a go-back that takes longer than
the timer is followed by a timer go-back from ``A`` before it ends. The monitor takes such a
replay of ``A`` for one when it leaves at least the time-out less 16 cycles after the timer's
last restart (see below), with the reset value of 1,024 cycles where a test does not set
``replay_timeout``. A NAK of
``A`` that the transmitter ignored as recently replayed leaves the monitor a request, so a
selective replay of ``A`` that the next replay continues is taken as the start of a go-back
instead. Any other replay fails the test.

The monitor takes a side to have left up when a block shows it or when a control flit follows
its idle or payload flits, and to have come up at its next idle or payload flit. A go-back from
``A`` counts as the link-up's only until the first new flit after the link-up. If that new flit
comes first, the link-up was quiet (the go-back freed everything or sent flushed flits, which
show as new numbers), and a later go-back from ``A`` without a NAK must be the replay timer's.
Where a test sets ``replay_timeout``, such a go-back must leave at least the time-out less 16
cycles after the timer's last restart as the monitor bounds it from below (an ACK that freed
flits, 16 cycles after the flit that carried it reached the transmitter, a go-back's first flit,
or a flit time before the first flit after a link-up). When the side leaves up with flits
outstanding, the monitor also decides whether a timer go-back may have started just before and
been cleared before its first flit left. The timer may have expired if the next flit boundary
after the side's last flit comes at least the time-out less 16 cycles after that lower bound.
Its go-back would have shown unless the last flit began less than the time-out, 16 cycles and a
flit time after the timer's latest possible restart, which also counts the first flit left
outstanding after none were. ``quiet_link_ups`` and ``timer_before_retrain`` count the two
cases.

``dv/tests/top/test_monitor.py`` drives this
classification by hand, with go-backs moved by ACKs before their first flit, a second go-back NAK
during a go-back, NAKs that meet a timer go-back, and timer go-backs at x1 that start during a
go-back from the timer or from a NAK, too early, or after an ACK that restarted the timer. It
hands whole flits to the monitor at x4 for the link-up rules: a replay of ``A`` 300 cycles after a quiet link-up must fail and one
after the time-out must be a timer go-back, a link-up go-back needs no timer, a link-up may be
seen from control flits alone, and of retrains at, before and well after the timer's expiry and
with nothing outstanding, only the first may hide a go-back. It also drives the deframer and the
monitor with lane words built from the model: a flit at x2 and at x1 that goes on across a retrain, flits
cut by every lane going idle and by a lane outside the allowed set, filler cut short, a cut
that the next block shows to be illegal or that no block follows, and slots cut in their first
cycle at x2 and x4, also while the link stays up, filler cut there, and a lane that is on but
not locked, which starts no slot.

Note that the unit testbenches carry their own models (``*_model.py`` beside each test) rather
than importing ``dv/model``. They were also written from the specification, but they are not the
one shared model that the top level uses.

Unit tests
----------

Each unit test lives in ``dv/tests/unit/<unit>/`` with its SystemVerilog wrapper.

============  ============================  ==========================================================
Unit          Test file                     What is checked
============  ============================  ==========================================================
lib           test_lib.py                   RAM wrappers against a masked-write model, behavioural
                                            and PDK macro builds, synchronizer latency and reset,
                                            the reset tree with single-cycle pulses, the vote
                                            register with one copy flipped at random
              test_ram_ecc.py               ECC RAM wrappers at both read stages, behavioural and
                                            PDK macro builds: one and two upsets planted in the
                                            RAM arrays against a syndrome-table model, every
                                            single and double position in every group, and a
                                            partial group write that must stop on
                                            ``a_mask_uniform``
packer        test_packer.py                every flit decoded with the directory rules: random
                                            sizes, source pauses, credit starvation, bad ``TKEEP``
                                            and long messages, short messages, backpressure, session
                                            end and reset under traffic, first cycle after reset,
                                            throughput, and the parity of every beat
sequencer     test_sequencer.py             sequence numbers, link-control merge and CRC at x4, x2,
                                            x1, full retry window, replay offers, mode changes
                                            (``SEQUENCER_MODE_SEED`` picks another schedule) and
                                            the width growing during a slot, control mode, reset
                                            under traffic, one copy of the taken report flipped
                                            in 12 report cycles and 12 other cycles, one copy of
                                            the link-control register flipped as 24 beats 0
                                            leave, copies of the mode and width flipped at slot
                                            starts, mid-flit and during replays, and the cycles
                                            from a changed link-control offer to the beat 0
                                            that carries it (``link_ctrl_to_beat0``)
tx_lanes      test_tx_lanes.py              FEC parity against ``reedsolo`` and ``galois``, striping
                                            and lane subsets, alignment blocks, scrambler, random
                                            configurations, reset under traffic
rx_aligner    test_rx_aligner.py,           lock, lane order and reversal, deskew up to 16 cycles
              test_lanes_loopback.py        and beyond, block errors, lane drops, width changes,
                                            reset under traffic. The loopback test joins the
                                            transmit lanes to the aligner at x4, x2 and x1
              test_unused_lane.py           at x2 on lanes 0-1, lane 2 unlocking after missed
                                            blocks and locking again, 2 to 4 cycles ahead of the
                                            active lanes: every flit is delivered
              test_early_relock.py          the early pair of lanes at a skew of 12 to 16 dies
                                            (receive valid, signal detect, zero words, noise) and
                                            relocks with reception on at once: the blocks of
                                            every active lane line up while delivering
fec_decoder   test_fec_decoder.py           single errors, check and header bytes, double errors
                                            against ``reedsolo``, bursts up to 24 bits, per-lane
                                            counts for every lane map, backpressure, reset, the
                                            corrected lanes of the specification's bad-flit charge
                                            examples
              test_fec_decoder_overflow.py  a sink exactly at the rewrite limit passes, and one
                                            take late or stalled must stop on ``a_no_overflow``
                                            at the overrun edge
rx_checker    test_rx_checker.py            a cycle model of the receiver rules: CRC fix-up at
                                            every byte, NAKs and ACKs, bad-flit rule, NAK retry
                                            timer, the timer restarted by a go-back NAK of E
                                            (the next NAK of E 512 cycles after the go-back, not
                                            after the earlier NAK), go-back once per E, idle
                                            marks, control and reserved flits, retrain and
                                            session end, random closed
                                            loop, reset, the per-lane charge of rejected flits,
                                            a taken report one cycle after its beat 0, applied
                                            to the choice of the cycle before that beat, that
                                            meets a NAK queued again or a retrain in the beat's
                                            cycle, and the cycles from a taken report or a
                                            verdict to the changed offer (``choice_to_offer``)
replay        test_replay.py                transmitter model at full size and at the formal sizes
                                            (4-bit numbers, 4 slots): full buffer, replay freed in
                                            the same cycle, go-back overtaken by an ACK, ignored
                                            repeats, escalation, replay timer, link-up across the
                                            wrap, wrap during a go-back, retrain, session end,
                                            reset, a go-back whose end meets a new flit's last beat
                                            (the ACK swept from 3 cycles before to 3 after it), a
                                            go-back moved on by an ACK with a sequencer model that
                                            decides at flit boundaries (the ACK swept over a flit
                                            time, no new flit before the go-back's last flit), the
                                            escalation in the cycle after the last beat of the
                                            replay that reached the limit (selective NAKs of A
                                            240 cycles apart at ``LIMITS.ESCALATE`` 2, 3 and 4, and
                                            the third time-out's go-back at 3), 128 cycles after
                                            the count for a replay never started or never taken,
                                            none after a retrain in the wait, and one copy of the
                                            voted wait forced either way
              test_retry_slot_busy.py       a slot freed by an ACK or a go-back while its replay is
                                            read, new flits written at once, every replayed beat
                                            checked at full size (fails with ``slot_busy`` tied
                                            to zero on a copy)
              test_retry_read_hazard.py     replay of a flit just written, 320 rounds of write
                                            offset and stall pattern, every replayed beat checked
                                            (an expected failure for its missed corner alone, see
                                            :doc:`known_issues`).
                                            It shares its bench with the slot test
                                            (``retry_bench.py``)
              test_replay_crc.py            sequencer and replay unit together, 300 flits under
                                            random NAKs, go-backs and ACKs with the link control
                                            changing every cycle: every flit's CRC against the
                                            reference model's CRC-64, every replay's bytes against
                                            its first transmission
hold          test_hold_buffer.py           in-order release against random arrival orders, bypass
                                            timing, held flits leaving at one beat per cycle, full
                                            buffer, drop beyond a gap, session restart, wraps, reset
                                            under traffic, at full and small sizes. The record count
                                            and directory are written as the flit's own bytes
unpacker      test_unpacker.py              the framing model: random traffic with pauses, aborts
                                            and pads, full directory, long stalls, credit grants,
                                            every fatal cause, session end, a flit cut short
                                            with and without another unit's fatal cause (counted
                                            once in ``receive_discarded``), another unit's
                                            receive-side cause in the cycle after a flit passes,
                                            with the walker still on that flit (it counts) or
                                            done with it (it does not), the
                                            transmit-side causes with flits waiting and then a
                                            receive-side one, reset, throughput. A transmitter that
                                            stays on its class at segment boundaries gives windows
                                            that end one message and open the next of that class:
                                            one beat per cycle with no stall at 64, 128 and
                                            512 bytes, a pause continued by its class, an end or
                                            abort followed by the next message, random traffic,
                                            and the row beyond credit opened in such a window
link_manager  test_link_manager.py          a far end written from the specification: bring-up,
                                            reversed lanes, differing masks, far reset, sessions,
                                            check time-out, every retrain trigger, degrade, fatal and
                                            restart, restart in lock, disable, random disturbances,
                                            a far end that locks late and spends one period in
                                            exchange, lane loss in exchange, far blocks read in lock
                                            (not used in exchange), a far mask that would send
                                            outside ``CTRL.LANES``. The cases with receive masks of
                                            different widths run apart
                                            (``test_link_manager_narrow_masks``)
registers     test_registers.py             the register model through ``cocotbext-apb``: reset
                                            values, strobes, unmapped addresses, every counter and
                                            interrupt cause, saturation, the requests that meet,
                                            the wait state of every access, back-to-back
                                            transfers, a write in the first cycle after reset,
                                            accesses while the ports are closed, random traffic,
                                            ``LANE_UNCORRECTABLE0-3``, ``RECEIVE_DISCARDED``,
                                            one copy of each voted
                                            register and of the response flipped during a read
                                            or write
              test_register_meets.py        a read, a write without strobes and a clear in the
                                            increment cycle of every counter at its largest step,
                                            also one below all ones and at all ones, a W1C in the
                                            cycle each of the 11 causes sets, and every
                                            ``apb_pprot`` value
              test_register_header.py       every offset, field, mask, reset value, code and
                                            index of ``sw/um_link_regs.h`` against the register
                                            model, the field positions found by driving the
                                            model one bit at a time. The header is read as
                                            text and any line or expression that the reader
                                            does not understand fails. The FATAL_CAUSE bit
                                            names, the VERSION fields and the width codes are
                                            not in the model and are typed from the register
                                            table
============  ============================  ==========================================================

Top-level tests
---------------

``dv/tests/top/test_top.py`` drives the message ports with ``cocotbext-axi`` and the registers
with ``cocotbext-apb``. The pair testbench (``dv/tb/um_pair_tb.sv``) joins two links through the
lane channel, which adds 40 cycles of latency, up to 16 cycles of skew, lane reversal, random and
burst bit errors and dead lanes. ``UM_TOP_LENGTH=long`` runs the long versions, and
``UM_TOP_SEED`` replaces the seed of the traffic and the channel in every case (each case adds
its own offset to it). ``UM_FLIT_TRACE`` names a file that gets one line for every idle and
payload flit of both directions, with its number, how the monitor classed it, the ACK or NAK it
carries and whether the far end takes it as good, and a line for every go-back start.

==========================  =====================================================================
Test                        What is checked
==========================  =====================================================================
loop_bringup_traffic        one link looped back locks, checks, goes up and delivers its own
                            messages in order
pair_bringup                sides released 0, 1,000 and 3,000 cycles apart come up with skew and
                            reversed lanes, and pass traffic both ways
pair_traffic_x4             random 8-512 byte messages on all classes with pauses and
                            backpressure, and no replay on a clean channel
pair_reset_under_traffic    reset of one side under traffic. An APB read and a one-beat message
                            offered in the first cycle after reset wait with ready low until the
                            block leaves reset, and are then taken and delivered once
pair_throughput             error-free x4 throughput per message size, and one class alone
pair_uncorrectable_flit     one selective replay, released within 160 cycles of the failed flit's
                            last lane word, taken at the hold buffer's released beat
pair_corrupted_replay       the replayed flit is lost too: at most one go-back, no retrain
pair_bursts_17              17-bit bursts on every lane are corrected with no replay
pair_ber_1e4                bit error rate 1e-4 both ways on all classes: throughput per
                            direction against its own error-free figure, at least 40 replays,
                            the selective share over both directions, and once the link is
                            quiet each side's ``REPLAYS_SELECTIVE``, ``REPLAYS_GOBACK``,
                            ``NAKS_SENT`` and ``GOBACKS_SENT`` against the monitor's counts
pair_lane_death_mid_replay  lane 3 dies one flit after a lost flit, before its NAK reaches the
                            transmitter: retrain to x2, nothing lost
pair_lane_death_mid_goback  flit 30 and its replay are lost under load, and lane 3 dies once
                            eight flits of the go-back that follows have left A, so the rest of
                            the go-back is cut off on the lanes: retrain to x2, nothing lost
pair_far_reset              a far-end reset ends the session, and both sides come back
pair_seq_wrap_replay        flits 1022, 1023 and 0 after the wrap are lost once each and
                            replayed in order
pair_seq_wrap_goback        flit 1020 and its replay are lost under load, so the hold buffer
                            overflows and a go-back from 1020 replays 1023, 0 and on. No
                            go-back NAK twice for one ``E``, no retrain
pair_goback_order           the same at flit 500, where B's ACK frees past the running go-back's
                            next number. Every flit of the go-back must leave before any new
                            flit, and B must send one go-back NAK
pair_goback_freed_first     B's link control is rewritten on the lanes into a go-back NAK for A's
                            oldest flit ``x``, an ACK of ``x + 1`` in the next flit, so the
                            go-back goes on from ``x + 2`` before any of its flits leaves, a
                            selective NAK of ``x + 2``, which the go-back covers, and the ACK
                            again for 12 flits. A must ignore the NAK, and A and the monitor
                            must count one go-back and no selective replay
pair_release_pointer_x4     the cycles in which B judges each flit and ``R`` passes it, counted
                            from the flit's last lane word at B's PHY inputs, against the
                            receiver rules (7 and 16 cycles, and 8 or 9 after the flit before
                            for a flit released from the hold buffer) for single messages, full
                            load with two flits lost and spaced messages with three lost, on
                            skewed lanes. Every flit that passes ``R`` is checked, and each case
                            of the rule must occur. ``pair_release_pointer_x2`` and
                            ``pair_release_pointer_x1`` do the same at x2 and x1
==========================  =====================================================================

``dv/tests/top/test_corners.py`` holds directed tests for the cases of the design review and the
protocol model's counterexamples: a short reset of one side under traffic, a lane that locks
late, reversed wiring with a dead lane, a lane that delivers noise, an error right after the
first link-up, a NAK lost in a flit that fails the CRC (also at flit 500 with every class busy
both ways, where either the hold buffer overflows into a go-back or the NAK retry timer NAKs
again, with at most one go-back NAK for each ``E`` and the release latency reported), ACKs lost
the same way (four in a row
with no replay, then every one for 3,000 cycles, repaired by replay time-outs whose replayed
flits the far end counts as duplicates), a one-cycle ``rst_n`` pulse under
traffic (every port closed in the two cycles after the pulse, state back at its reset values, no
message lost or duplicated), each counterexample of
:doc:`protocol_model` as closely as the channel allows, a far-end reset at x2, receive masks of
different widths with signal detect dropped on idle lanes, a restart with an access in the
first cycle after it, a reset of A under traffic with a message on every class and an APB write
offered in the first cycle after it, APB writes around a ``rst_n`` pulse (one decoded in the pulse cycle
completes before the reset, one held from the next cycle completes once after it), a one-beat
message held on every class of A while the link trains, across ``rst_n`` low for one cycle and
for six (no bound assertion may fire, and each beat is taken once, after the reset, and delivered
once), sources that share ``rst_n`` of A and drop a waiting beat on every class as a pulse of one
or three cycles begins, while the link trains and in a session whose classes have run out of
credit (no bound assertion may fire, and every message offered after the reset is delivered once
and in order), an APB master of B that drops a setup phase or an answered access as a one-cycle
pulse begins, a beat lost in the hold buffer RAM, a bit flipped in a retry slot before the replay of its lost flit, and a
bit flipped in the hold buffer's output queue. The two hold buffer cases compare
``RECEIVE_DISCARDED`` with the flits lost by the receiver model and the scoreboard (1 for the
cut flit in the first, the flits from the flipped one to the receiver model's ``E`` in the
second).
``dv/tests/top/test_events.py`` drives the events that the other tests never reach: ingress aborts,
a forged flit with a reserved record (fatal error and restart), clearing ``CTRL.ENABLE``, x1,
degrade by error count, replay escalation, a full retry buffer, zero written to every timer and
limit, and a burst across a flit boundary with the release latency of both replayed flits at the
released beat. In the escalation case every copy of flit 30 is lost at ``LIMITS.ESCALATE`` 3. B
acknowledges 29 before it NAKs 30, which the test checks against the lane monitor's view of A, so
every replay of 30 counts, and exactly the original and three replays must leave A's lanes whole
before A's first retrain block. The replay that brings the count to the limit is the last of them.

``dv/tests/top/test_meets.py`` holds register writes that meet a change of link state and inputs
that meet on one counter (:doc:`interface`, Requests that meet): a second ``CTRL.RESTART`` while
the first is pending, messages offered between ``CTRL.RESTART`` and the session end,
``CTRL.RETRAIN`` in lock, exchange, retrain and disabled, ``CTRL.LANES`` changed while up (x4
until the next lock, then x2 on lanes 0-1, and zero back to x4) and in lock (still x4),
``TRAIN_TIMEOUT`` lowered below
the time already spent in exchange, short and ragged messages taken on all four classes in one
cycle, ``CTRL.RESTART`` in one write with ``CTRL.RETRAIN`` or with ``ENABLE`` clear,
``CTRL.RESTART`` in lock and in retrain, a fatal error (a forged reserved record) meeting
``CTRL.RESTART``, every input offered in the first cycle after a one-cycle ``rst_n`` pulse, and a
one-cycle pulse while a message is partly taken at an output.
The fatal case first measures the cycles from the forged flit to ``irq`` and then places the
restart write 7, 5 and 3 cycles before that cycle. The restart wins in the first two, and the
link fails first in the last. A restart in lock enters lock again, so the link manager flushes
the other units with a ``retrain`` pulse as on any entry to lock, and its checker allows that
pulse without a change of state when a restart caused it.

``dv/tests/top/test_register_map.py`` checks the register map at A's ports against the tables of
:doc:`interface`, with APB transfers driven by hand so that every access cycle is seen. A watcher
checks in every cycle that ``apb_prdata`` and ``apb_pslverr`` are zero while ``apb_pready`` is low,
and that neither an APB output nor ``irq`` moves between the clock edges, although the testbench
drives the APB inputs, ``rst_n`` and the lanes at the falling edge. Each access must have exactly
one wait state.

* ``map_reset_and_access`` holds B in reset, so A stays in lock with no lane locked and nothing
  but software changes a register. We read every register and counter after reset, write all
  ones to each, write each RW register one byte strobe at a time, and access the unlisted
  addresses (the gap at ``0x03C``, the space above ``0x0C0`` and copies of ``ID`` and ``CTRL``
  with one upper address bit set). Then come transfers back to back and 300 random transfers with
  random strobes, ``apb_pprot``, address bits 1:0 and idle gaps, each against the table.
* ``map_irq_and_counters`` brings the link up with ``IRQ_ENABLE`` clear and then enables and clears
  ``LINK_UP``. ``irq`` must stay low while no enabled cause is set, and must rise and fall in the
  cycle after the first access cycle of the write that enables or clears the cause. ``STATUS`` is read back to back through the bring-up and through a ``CTRL.RETRAIN``,
  and must show no width in lock and exchange and a width in check and up. ``FLITS_SENT`` at A and
  ``FLITS_RECEIVED`` at B must equal the new payload flits that the lane monitor saw, also across
  a counter clear and one uncorrectable flit, whose replay, NAK and ``UNCORRECTABLE`` counts must
  equal the monitor's. CTRL writes that carry ``RESTART`` and ``RETRAIN`` without the strobe of
  byte 0 must do nothing.
* ``map_restart_and_reset`` moves every RW register off its reset value and sets ``INGRESS`` with a
  4-byte message. ``CTRL.RESTART`` must keep every register, cause and counter. A read held from
  cycle 1 of a six-cycle ``rst_n`` pulse must complete in cycle 9 with the reset value, with
  ``irq`` high in cycle 0 and low from cycle 1, and every register must then read its reset value.
  A read whose first access cycle is cycle 0 of a one-cycle pulse must complete in cycle 1 with the
  value from before the reset, and a read of an unlisted address held across a pulse must complete
  in cycle 4 with ``apb_pslverr``.
* ``map_meets_at_drop`` drops 4-byte messages at A's class 0 ingress. Two drops give the cycle in
  which ``INGRESS`` sets, from ``irq``, which is 3 cycles after the handshake in both. A W1C of
  ``INGRESS``, a read of ``INGRESS_DROPS`` and a write to it then each have their first access cycle
  one cycle before, in and one cycle after that cycle, and must end as the table of requests that
  meet gives (the cause stays set, the read returns the count before the drop, the clear keeps the
  drop) in the first two and as an ordinary access in the last. A drop whose cause sets in another
  cycle fails the test's set-up.
* ``map_block_errors_reversed`` wires the A->B lanes in reverse and breaks the next two alignment
  blocks of A's transmit lane 1, which B receives on its physical lane 2. B's
  ``LANE_BLOCK_ERRORS1`` must rise by exactly two and the other lanes' counts not at all, and the
  link must stay up at x4 with every lane locked and no degrade.

``dv/tests/top/test_failures.py`` raises fatal causes at the top level and follows the link back
from them. In the first case B's class 2 output is held not ready, and two bits of one 64-bit
group are flipped in B's receive message buffer RAM, in the first row of a message that no read
has fetched yet. Once the output is ready again, B must deliver exactly the messages in front of
that row (counted from the message lengths, one row per 8 dwords) and fail with
``RECEIVE_STATE`` alone. Each of two ``CTRL.RESTART`` writes must take B out of the failed state
and back into it with the same cause, and after ``rst_n`` of B the link comes up and new traffic
on every class both ways arrives intact. The test reaches the RAM, its read pointer and its
committed end through ``u_link_b.u_msg_unpacker.u_buffer``, with the row layout of the unpacker's
unit test. The other two cases raise a transmit-side cause at A while B sends on every class and
A's class 1 output is held not ready. In one, ``LIMITS.ESCALATE`` is 2 and every copy of one
A->B flit is lost, so A fails with ``REPLAY_STUCK``. In the other, two copies of A's ``N`` are
moved 100 on in one cycle through ``u_link_a.u_replay.u_controller.u_next``, as the replay unit's
``test_window_upset`` does, and A fails with ``TRANSMIT_STATE`` and one protocol error. This case
builds without the replay checker, because its ``window_bounded`` assertion is the injected fault.
In both, nothing corrupted or repeated may be delivered, every message that ended in a flit the far
receiver had acknowledged must be delivered, A's ``RETRY_DISCARDED`` must cover the flits
outstanding on the lanes (and stay at 64 or less when the window was kept), and the link must come
back after ``CTRL.RESTART``. Both cases also run at ``UM_TOP_SEED`` 1001 and 1002 in
``test_seeds.py``. In the ``TRANSMIT_STATE`` case A counts 0 flits in ``RETRY_DISCARDED`` at all three
seeds, because no flit was held when the window broke.

``dv/tests/top/test_upsets.py`` flips single-copy registers of B's receive side at the top level
and follows the link through ``CTRL.RESTART`` on both sides into a new session whose traffic must
arrive intact. In the first two cases B accepts A's flits in order, and in the cycle in which B
judges flit ``E`` the test sets B's held mark of ``E + 1``, which is still on its way. B is
released from reset three cycles or zero cycles after A, which puts B's next slot start three
cycles or one cycle after the upset, and the test fails its set-up if it lands elsewhere. A must
then free no flit that B's hold buffer never released, and B must fail with ``RECEIVE_STATE``
alone. The receive checker's bound checker asserts that every flit up to a new ACK offer is
released, stored or being written (``a_ack_received``), and on a copy of the design without the
kept offer it stops both cases two cycles after the upset. Seven
cases lose A->B flit ``S`` on the channel and, while ``S + 1`` leaves B's hold buffer after the
replay, clear or set the ``first`` or ``last`` mark of its beat 0 or beat 7 at the head of the
output queue, flip record 0 or a CRC bit of its beat 7 in the tail register as beat 0 lands, or
flip a bit of the CRC field that B's release check keeps from beat 7 before its verdict. Each must
raise ``RECEIVE_STATE`` alone, deliver every message that ends before ``S + 1`` and none after,
and count in ``RECEIVE_DISCARDED`` the flits from ``S + 1`` to the receiver model's ``E``, as
``corners_hold_output_upset_restart`` does for a data bit. The hold buffer's checker is held off
from a mark upset to the restart through its ``u_reset_seen``, because it asserts the framing that
the upset breaks. ``upsets_stop_after_pass`` sends 8-byte messages on every class and sets a held
mark half a window above ``E`` one cycle after B's unpacker takes a beat 7, so the unpacker stops
in the cycle after that flit passes. Every message that ends in a released flit must then be
delivered or lie in a flit that ``RECEIVE_DISCARDED`` counts.
``upsets_stop_after_pass_walker_behind`` does the same with 16-byte messages on class 0 alone,
which keep the walker three beats behind, so the flit that has just passed still has beats in the
walker at the stop and must be counted. In ``upsets_stale_slot_at_restart`` A has sent fewer than 32 flits, both
sides restart, and in the cycle after B's session end the valid bit of B's slot 0, which still
holds flit 0, is set. B must fail with ``RECEIVE_STATE`` and deliver nothing of that flit, whose
number and CRC the release check accepts, and come up again after ``CTRL.RESTART`` of B. The
checkers of B's receive checker and hold buffer are held off from that upset to the restart.
``upsets_crc_fixup`` flips a bit of B's CRC fix-up register as a good flit is judged in order, and
B must count one CRC error, A must replay the flit, and both streams must arrive whole without a
fatal cause. Every restart of both sides in this file also checks that no beat leaves a hold
buffer between its session end and its unpacker's restart.

``dv/tests/top/test_upset_sweeps.py`` runs two of these upsets many times in one simulation, with
a new session for each. ``sweeps_held_mark_x4``, ``sweeps_held_mark_x2`` and
``sweeps_held_mark_x1`` set the held mark of ``E + 1`` as ``upsets_held_mark_slot_after_ack``
does, at each phase of B's next slot start after the upset, from 1 to the slot length (8, 16 or
32 cycles). The x4 case takes every phase. The short run takes phases 1 to 8, 12 and 16 at x2
and 1 to 5, 8, 16, 24 and 32 at x1, because every phase costs a session, and
``UM_TOP_LENGTH=long`` takes them all. The narrow widths are set with ``CTRL.LANES``. Each side's
slots are fixed by its block counter, which runs from its ``rst_n``, and the block period is one
cycle longer than a whole number of slots, so one alignment of the two sides gives two phases.
The test learns in which cycles of the block period B judges A's flits and B's sequencer takes a
first beat, predicts the phase of every judged flit from them and checks each prediction against
the slot start it then sees. Another phase of the same alignment is reached through
``CTRL.RESTART`` of both sides, and another alignment through ``rst_n`` of B alone, released in
the cycle that gives the most phases still to run. Every upset must raise ``RECEIVE_STATE``, stop
B's hold buffer at ``E + 1`` and leave A freeing no flit that B has not released, every restart
must keep the hold buffers quiet between session end and unpacker restart, and a last session
must carry traffic both ways intact.

``sweeps_stop_after_pass`` stops B's unpacker as ``upsets_stop_after_pass`` does, 22 times in one
simulation with ``CTRL.RESTART`` of both sides between the stops. The stop comes in the cycle
after a flit passes its release check for 8- to 64-byte messages on class 0 (every 8 bytes) and
on all classes (8, 16, 32 and 64 bytes), and 0, 2 and 4 cycles after it for 8-byte messages and
0 and 2 to 7 cycles after it for 16-byte messages on class 0. ``UM_TOP_LENGTH=long`` takes every
4 bytes. The test records the cycles in which each released flit's beat 0 and beat 7 are taken
and the unpacker's first stopped cycle. ``RECEIVE_DISCARDED`` must grow by the released flits
whose verdict, two cycles after beat 7, did not come before the first stopped cycle
(:doc:`specification`, Flits lost to a receive-side stop). One flit more is accepted when the
flit that passed last did so within five cycles of the stop, because the unpacker also counts a
passed flit that the walker still holds. Every message that ends before the first counted flit
must be delivered, and A must free no flit that B has not released.

``dv/tests/top/test_seeds.py`` keeps top-level cases that failed at a seed other than their own,
each at its ``UM_TOP_SEED``: ``pair_ber_1e4`` at 1005 from the sweep below and at 1 from a run of
seeds 1 to 4, both marked as expected to fail for the selective share alone, so that every other
check of those runs must pass, and ``failures_transmit_state_waiting_flits`` at 1001, found when the fatal-cause cases
were run at the sweep's first seeds, which passes since the unpacker keeps decoding after the
transmit-side causes, together with the other three runs of the fatal-cause cases at 1001 and
1002. The sweep ran outside CI with ``-n 2`` over seeds 1001 to 1011 (57 minutes) on
``pair_ber_1e4``, ``pair_bursts_17``, ``events_boundary_burst``, ``events_degrade``,
``corners_noise_lane_degrade``, ``events_replay_escalation``, ``pair_lane_death_mid_replay``,
``pair_far_reset`` and ``corners_far_reset_x2``. Of the 99 runs, 98 passed, and
``pair_ber_1e4`` at seed 1005 missed the selective share (:doc:`known_issues`). No run showed
corrupted, lost or repeated data or a hang.

The release latency is taken from the failed flit's last word at the receiver's PHY inputs to
the replayed flit's first beat on the hold buffer's release interface inside ``um_link``.
``dv/tb/um_hold_probe.sv`` reads that interface and the hold buffer's write side by hierarchical
reference, and the test checks the released beat's header and payload bytes against the
model's copy of the flit it expects, so the design is not trusted to say which flit it is.

Four more files hold directed tests. ``test_bursts.py`` puts one bit burst on one lane of a
payload flit: 17-bit bursts 25 bits apart on every active lane at x2 and x1, and at x4, x2 and x1
24-bit bursts at every bit phase and 18 to 23-bit bursts from the last bit of a byte, which lose
their flit, and byte-aligned 24-bit bursts, which are corrected. The model must agree with the
specification on each, every lost flit must be replayed selectively, no corrected one replayed,
and the receiver's counters must match the model. ``test_lane_errors.py`` places errors on known lanes at x4
and x2 (bursts that leave one codeword uncorrectable, double errors that are flagged or
miscorrected, CRC-only failures, clean lanes) and compares ``LANE_UNCORRECTABLE0-3``,
``UNCORRECTABLE``, ``CRC_ERRORS`` and ``LANE_CORRECTED0-3`` with the model.
``test_param_block.py`` forges parameter blocks with a good CRC-8 from the specification's bit
layout: one forged block must not change the width or the lanes. Two agreeing blocks make the
sides check at different widths, and the link must come back at a width both sides agree on (x4,
or x2 on lanes 0 and 1 when the relock misses the lock limit). A second case delays lane 3 by
four cycles, comes back at x2 and, after ``CTRL.RETRAIN``, at x4. ``test_bringup.py`` holds one side in lock while the other is
in exchange and checks that the near side goes from check to up without returning to exchange.
A second case lets the ends allow different lanes (A every lane, B lanes 1-2). B's
``CTRL.LANES`` is written while up at x4, A is restarted once and then at 17 offsets 8 cycles
apart around its block position, and every restart must come up within 30,000 cycles at x1 on
lane 1 or 2.

Four files drive the receiver with input that the block's own transmitter does not produce.
``test_same_class_segments.py`` hands B's transmit lanes to a Python far end once the link is up
at x4, with 20 cycles of channel latency each way. The far end goes on with B's blocks, sequence
numbers and link control, follows the transmitter rules for A's ACKs, NAKs and credits, and
builds its flits with the reference model. It sends 64, 128 or 512-byte messages on all four
classes and stays at every segment boundary on the class it is on while that class has a message
and credit for it (each class offers 2 KB at a time). A must count no hold buffer overflow and
send no go-back NAK, keep ``IRQ_STATUS.HOLD_OVERFLOW`` clear and deliver at least 90% of the raw
x4 bandwidth over 4,000 cycles, and every message must arrive intact. ``test_nak_retry_timer.py``
loses A->B flit 95 and rewrites B's link control on the channel so that A keeps flit 64 as its
oldest, sends nothing after flit 127 and never replays. Flit 127 overflows B's hold buffer, and
the next NAK of 95 must leave B's lanes one ``REPLAY_TIMER.NAK`` after the go-back NAK, within
the slot shift of an alignment block and three flit times. ``test_unused_lane_unlock.py`` trains
at x2 with A allowing lanes 0-2, so B's lane 2 is locked but not active. It runs 2, 3 or 4 cycles
ahead of the active lanes and unlocks under traffic in which every payload flit carries one
correctable byte. B must judge every payload flit that arrived (``FLITS_RECEIVED``,
``DUPLICATES`` and ``HOLD_OVERFLOWS``), count every corrected byte in its lane's
``LANE_CORRECTED`` and send no NAK. ``test_early_lanes_relock.py`` retrains A with one pair of
B->A lanes 12 to 16 cycles early, kills that pair while A is in check (receive valid and signal
detect low, noise or zero words) and brings it back 1,200 to 2,000 cycles after A returns to
lock, for both pairs and both wirings with two skews each. No bound assertion may fire, the link
must come back at x4, and traffic after it must arrive intact.

``test_escalation_replay.py`` checks that the replay which brings A's replay count to
``LIMITS.ESCALATE`` still leaves, at limits 2, 3 and 4 at x4 and at limit 3 at x2 and x1. For x2
and x1, B's ``CTRL.LANES`` is set to 0x3 or 0x1 with a restart before the link first comes up, and
A keeps all four lanes allowed, so A's retrain switches on its unused lanes within the last
replay. B's link control is rewritten on the lanes into ACKs of A's oldest flit less one, so A
frees nothing. In ``escalation_selective_replay`` ``REPLAY_TIMER.REPLAY`` is 0xFFFF and one B->A
flit carries a selective NAK of the oldest flit instead every 240, 360 or 480 cycles at x4, x2 and
x1, more than one default round trip after the replay before, as many times as the limit, and
each NAK must be answered by one replay within 120, 150 or 180 cycles.
In ``escalation_timer_goback`` no NAK is sent and the replay timer is 300 cycles, so the timer goes
back from the oldest flit until the limit. Every replay, the last one included, must leave A's
lanes whole (every beat, check symbols and CRC good, header and payload as first sent) before
A's first block that shows retrain, and ``REPLAYS_SELECTIVE``, ``REPLAYS_GOBACK`` and
``REPLAY_TIMEOUTS``, read during the retrain, must equal the replays seen on the lanes. The
copies are taken from the lane monitor's whole flits and from the slots it reports cut short, and
a copy cut short fails.

``timer_goback_outlasting_the_timer`` runs at x1 with limit 3 and ``REPLAY_TIMER.REPLAY`` at its
reset value of 1,024 cycles. B's ACKs reach A until they acknowledge the fourth flit of A's
traffic, and from then on they are rewritten into ACKs of that flit. When A's timer runs out,
37 flits are outstanding at the test's seed, and a go-back from the oldest needs 37 flit times, so
the timer goes back from the oldest again after 32 of them, and once more, which escalates. At
least one timer go-back must start while another runs, every timer go-back must start from the
oldest flit, the replay counters read in the retrain must match the lanes (3 go-backs and 3
time-outs at the test's seed), and A must count one escalation.

``test_restart_lane_masks.py`` runs the two ends with different ``CTRL.LANES``. The link comes up
at x4, B's ``CTRL.LANES`` is set to 0x6 and A is restarted. A's lanes 0 and 3 are still locked
when its lock moves on, so the link comes up at x1 with B sending on lane 0. After traffic A is
restarted again, with the first access cycle of the ``CTRL`` write placed 64 cycles before to 64
cycles after a block on A's lanes, in steps of 8 (17 pytest cases, ``UM_RESTART_PHASE``). After
each restart both sides must be up with a confirmed session within the 25,000 cycles of
:doc:`interface` (PHY), counted from the write, at x1 on lane maps that agree, with A sending on
lane 1 or 2. The traffic after each restart must arrive intact.

``test_lane_loss_credits.py`` follows the credit flow on the lanes. A ledger takes each
receiver's grants from the cumulative counters in its idle and payload flits, and the rows that
its far transmitter uses from the messages in the far end's new payload flits, each message
taking a row at its first dword and at every eighth dword after it. No transmitter may use a row
before its far receiver has sent the grant for it, no receiver may have more than 128 rows of a
class granted and unused, and once the link is quiet every class must have 128 rows granted and
unused, less the rows of a partly used unit. With every sink of both sides held, each class is
then offered more 64-byte messages than its grant allows, and the lanes must carry exactly the
messages that the 16-row start rule allows, counting the one unit that the four rows of the far
output FIFO can free. In ``lane_loss_every_class`` A->B lane 1 loses receive valid and signal
detect at x4 with every class of both sides busy. The link must come back at x2 (A->B on lanes
2-3, B->A on lanes 0-1) with nothing lost or repeated, and the registers must agree with the
lanes: one retrain each, ``FLITS_SENT`` and the far ``FLITS_RECEIVED`` equal to the new flits on
the lanes, the replay and NAK counts, ``LIMITS.LOCK_MISS`` block errors on each receive lane that
the far end idles and none elsewhere, no corrected byte and an empty ``OCCUPANCY``.
``lane_loss_return_widen`` brings the lane back while the link runs at x2, and ``CTRL.RETRAIN``
on A under traffic must bring the link back at x4 with two retrains each.
``credits_one_class_held`` holds B's class 1 sink at x4 while A keeps every class busy. Class 1
must stop on the lanes with fewer than 16 rows of grant left, and each other class must deliver
at least the bytes it delivered in an equal window with all four busy.
``degrade_mark_kept_across_retrain`` has B mark lane 1 by corrected bytes. After the errors stop,
``CTRL.RETRAIN`` must bring the link back at x2 with the mark kept, and ``CTRL.RESTART`` on B,
with the traffic delivered, must clear it and bring the link back at x4. ``retrain_mid_goback``
loses A->B flit 60 and its selective replay under load at x4 and writes ``CTRL.RETRAIN`` to B once
eight flits of the go-back that follows have left A. Nothing may be lost or repeated, and the
ledger and the statistics are checked as in ``lane_loss_every_class``.
``flits_sent_across_retrains`` writes ``CTRL.RETRAIN`` twelve times under traffic on every class,
alternately to A and B, each write 200 to 4,000 cycles after the previous link-up (fixed seed).
It reads the counters on a quiet link before the first write and after the last link-up, and each
side's ``FLITS_SENT`` must grow by the new flit numbers on its lanes, as must the far
``FLITS_RECEIVED``, with every stream delivered once and in order and the link back at x4.
Every test of the file sets the lane monitors' ``replay_timeout`` to the reset value of
``REPLAY_TIMER.REPLAY`` (1,024 cycles), so each timer go-back is checked against the timer.
``REPLAYS_GOBACK`` may exceed the go-backs that the lanes show by at most the monitor's count of
quiet link-ups and of retrains at which a timer go-back may have been cleared before its first
flit left (see the lane monitor above). A go-back at link-up that starts at a flit flushed before
it ever left is counted as a go-back, but the lanes show its flits as new ones, and a timer
go-back cleared by a retrain shows nothing.

``test_fatal_cases.py`` raises receive-side fatal causes where no other test does.
``fatal_while_disabled`` holds B's class 1 output not ready while both sides send on every class,
clears ``CTRL.ENABLE`` on B once every flit is acknowledged, and then sets a held mark of B half
a window above ``E``. B must stay disabled, ``FATAL_CAUSE`` must read ``RECEIVE_STATE``, no
interrupt cause may be set and ``irq`` must stay low with only the ``FATAL`` cause enabled, and
``RECEIVE_DISCARDED`` must read 0. The class 1 messages, whole in the receive buffer before the
stop, must be delivered once the output is ready, and setting ``ENABLE`` again must bring the link
back with ``FATAL_CAUSE`` clear, one session end each, nothing discarded and new traffic intact.
``fatal_release_check_open_gap`` loses A->B flit ``S`` once and ``S + 4`` on every copy and flips
a bit of the CRC field that B's release check keeps from ``S + 1`` as it is released after the
replay of ``S``, with the helper of ``test_upsets.py``. B must fail with ``RECEIVE_STATE`` and its
``FATAL`` cause, deliver every message that ends before ``S + 1`` and none after, and count the 3
released flits in ``RECEIVE_DISCARDED`` but not those held behind ``S + 4`` (7 at the test's
seed). After ``CTRL.RESTART`` on both sides, A's ``RETRY_DISCARDED`` must equal the flits from
the last ACK that reached A, the held ones among them. B takes no ACK once it has failed, so its
``RETRY_DISCARDED`` must lie between its flits whose ACK never reached its PHY inputs and those
whose ACK had not reached them a grace time before the flip. The messages lost must be exactly
those that end in ``S + 1`` or later, and the new session's traffic must arrive intact.

Escalation margin
~~~~~~~~~~~~~~~~~

The replay that brings the count to ``LIMITS.ESCALATE`` is still sent because of a margin that no
single unit owns. The replay controller holds the escalation until the sequencer fetches the
flit's last beat from the retry buffer, and the sequencer's retrain flush keeps a flit whose
beat 0 the lanes have already taken. The flit is therefore safe when beat 0 leaves no later than
the last cycle in which the lanes can still start a slot. The path at x4, in cycles from the
release (``T``), as traced in ``escalation_selective_replay`` and ``escalation_timer_goback``, is:

=====  ==============================================  =============================================
Cycle  Signal                                          Event
=====  ==============================================  =============================================
T-4    ``u_merge.first_taken``                         beat 0 of the replay taken by the lanes
T      ``escalation_release``, ``replay_last_taken``   beat 7 fetched from the retry buffer
T+1    ``alarm.escalate``                              pulse leaves the replay controller
T+2    ``escalate_q``                                  link manager's input vote, next state retrain
T+3    ``link.retrain``, ``link.tx_mode``              retrain pulse and mode FILLER, last cycle in
                                                       which a slot can start
T+3    ``u_merge.beat_taken``                          beat 7 taken by the lanes
T+4    ``retrain_seen``                                the sequencer sees the retrain, and
                                                       ``flush_now`` rises as ``sending`` has fallen
T+5    ``u_merge.flush``                               output buffer and fetch dropped
T+5    ``phy_tx_data``                                 last word of the replay on the lanes
=====  ==============================================  =============================================

Beat 0 thus leaves 7 cycles before the last slot start. Traced the same way outside the suite,
with lanes dead from reset, both cases at x2 and the go-back case at x1 gave the same 7 cycles.
Only the later beats are taken more slowly there (beat 7 at ``T+10`` at x2 and ``T+24`` at x1),
and the flush waits for them. By reading the RTL the margin does not depend on the width, because
the decision leads its slot start by 4 cycles and the fetch of 8 beats takes at least 8 cycles.
A slot that follows an alignment block starts a cycle later, which leaves 6.

``um_link_checker`` follows that flit from the cycle in which the count reaches the limit
(the controller's ``escalation_now``). A selective replay of ``A`` is the flit decided in that
cycle, and a counted go-back's is its first flit. The next first beat that the lanes take after
the decision is that flit's, because no flit is decided while another waits for its first beat.
Once the pulse has left, its four assertions require the flit to leave whole:
``escalated_goback_started`` fails when the retrain ends a counted go-back before its first flit
is decided, ``escalated_replay_not_dropped`` when the output buffer is flushed or the flit is
discarded before its beat 0 has left, ``escalated_replay_not_cut`` when the flush comes before its
last beat, and ``escalated_replay_in_its_slot`` when one of its beats is taken outside the lanes'
running flit slot. A retrain for another cause before the pulse drops the wait and is not judged,
and neither is a flit that has not started when the pulse comes at the end of the
specification's 128-cycle wait. The checker arms once the replay unit, the sequencer, the link
manager and the transmit lanes have each had their reset of two cycles.

On a copy whose replay controller raises the escalation in the cycle after the count reaches the
limit, as it did before the wait was added, both cases of ``test_escalation_replay`` at limit 3
fail. The replay checker's ``escalation_behind_last_beat`` stops them first, in the cycle of the
pulse. With Verilator's error limit raised, ``escalated_replay_not_dropped`` follows three cycles
later in ``escalation_selective_replay``, where the sequencer discards the chosen flit as the mode
leaves FLITS, and ``escalated_goback_started`` two cycles later in ``escalation_timer_goback``,
where the retrain ends the go-back before its first flit. The port checks of both cases fail
too. This planted fault is not a mutant row, because the table takes only rows drawn by
``dv/mutants/draw.py``, and its test would be a top-level case of about a minute on top of a
build of its own.

Pause time-out
~~~~~~~~~~~~~~

``test_pause.py`` checks the packer's pause rule (specification, Transmitter framing rules) on one
link looped back, at ``LIMITS.PAUSE_TIMEOUT`` 0, 1, 2, 16, 100 and 255. Below, ``T`` is the
time-out, with 0 taken as 1. The test drives class 0's input itself, so the cycles without a beat
between two handshakes (the gap) are exact, and a monitor policy splits every new payload flit
into its segments with ``framing.flit_segments`` from the model. Each value runs three parts:

* Classes 1 to 3 always offer 64-byte messages while class 0 sends two 512-byte messages with gaps
  of 0, ``T - 1``, ``T``, ``T + 1``, ``T + 2`` and ``T + 64`` cycles before its beats. A pause of
  class 0 must fall between two beats, after a gap of at least ``T``, and every gap of ``T + 64`` or
  more must give one.
* Class 0 alone sends a 64-byte message eight times, once at every phase against the flit slots,
  and each must end in a flit closed with a pad. It then sends eight 512-byte messages with a gap
  of ``T - 1`` before the third beat and ``T + 200`` before the fifth, and each must pause with a pad
  after dword 32 and nowhere else. A flit closed early must reach the lanes more than ``T`` cycles
  after the last beat before the close. The slot it takes and the slot before it bound the close
  latency (last beat to the flit's first lane word, less ``T``), and one latency must fit every
  trial at every value, within 40 cycles.
* Two 64-byte messages ``T - 1`` cycles apart must share a flit with no pad between them.

Last, the time-out is lowered from 200 to 20 once class 0 alone has been dry for 100 cycles, and
the flit must reach the lanes within 40 cycles of the write. Raised from 20 to 200 at the start of
a dry spell, it must close as at a fixed 200.

The specification does not say how long a beat takes from its handshake to the packer's dry
count, or how deep the packer's input is, so the test allows for it where it must. A gap shorter
than ``T`` must never give a pause, with no tolerance, because a beat cannot reach the packer
before its handshake, so the source is dry for at most the gap. A gap of ``T`` itself may or may
not give one. A pause is required only after ``T + 64``, and the margin covers the packer's wait
for its class's turn behind three 64-byte segments and for a free half of its flit buffer. The
close latency only has to be the same at every value. Before the packer's pause path change
the test (part of ``make test``) found pauses after gaps of ``T + 1`` and more and never after
``T``, and a close latency of ``T`` plus exactly 11 cycles at every value, for an end and for a
pause, with 0 acting as 1. It has not been run since that change, which left the outputs of the
trace run below identical.

Output traces
~~~~~~~~~~~~~

``test_trace.py`` runs one link looped back with uneven traffic on all four classes, source
pauses and output backpressure. ``PAUSE_TIMEOUT`` is written under traffic (3, 40, 0, 255 and 16)
and four copies of three payload flits are lost on the channel (flit 60 and its first replay).
The test checks the scoreboard and that pauses, early closes and selective replays happened.
With ``UM_TRACE=<file>`` it also writes every cycle's outputs of ``um_link`` to the file, sampled
before the rising edge: the four lane words, ``phy_tx_idle``, the four ``s_axisN_tready``, each message
output's ``tdata``, ``tkeep`` and ``tlast`` while its ``tvalid`` is high, ``irq`` and the APB
response. A change that must leave the ports alone, such as a retimed path, is checked by
comparing the traces of two builds::

   python3 dv/tests/top/trace_diff.py rtl ../other/rtl
   python3 dv/tests/top/trace_diff.py rtl --out build/trace_before.txt
   python3 dv/tests/top/trace_diff.py build/trace_before.txt ../other/rtl

Each argument is an RTL folder or a trace written before. A folder is copied under
``build/trace`` with the checkers of its own tree (``dv/checkers`` beside it), built and run
there, so nothing is written into the tree being checked. The script prints the first cycles
that differ with the fields that differ, and exits with 0 when the traces are the same, 1 when
they differ and 2 when a run failed. ``--seed`` changes the simulator seed, that is the random
initial state. Before the packer's pause path change the runs at simulator seeds 20261220 and 7
wrote the same trace of 12,546 cycles, so the random initial state does not reach the outputs
in this run. The packer with its pause path changed wrote a trace identical to the one before,
over the same 12,546 cycles.

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each corner case that the requirements name, and their rule for resets, is run at the top level by
the tests below.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Case
     - Tests
     - How the case is reached
   * - Sequence-number wrap during a replay
     - ``pair_seq_wrap_replay``, ``pair_seq_wrap_goback``, ``corners_cex1_out_of_window_nak``
     - selective replays of 1022, 1023 and 0 after ``N`` has wrapped, a go-back from 1020 that
       runs through the wrap, and bad-flit NAKs past ``N`` across the wrap
   * - An ACK or NAK lost inside a flit that fails the CRC
     - ``corners_lost_nak``, ``corners_lost_ack``, ``corners_lost_nak_under_load``
     - the link-control byte of the B->A flit is changed and its check symbols recomputed, so
       every codeword is clean and only the CRC fails
   * - A corrupted replayed flit
     - ``pair_corrupted_replay``, ``pair_seq_wrap_goback``, ``pair_lane_death_mid_goback``
     - a flit and its selective replay are both lost, and a go-back follows
   * - A lane dying mid-replay, the link degrading to x2
     - ``pair_lane_death_mid_replay``, ``pair_lane_death_mid_goback``
     - lane 3 dies while a replay is owed, and while a go-back is on the lanes
   * - A far-end reset under traffic
     - ``pair_far_reset``, ``corners_far_reset_x2``, ``corners_short_reset_under_traffic``,
       ``corners_one_cycle_reset``
     - ``rst_n`` of one side, for 8, 4 and 1 cycles, at x4 and x2
   * - Each reset alone, in mid-traffic, with an access in the first cycle after it
     - ``pair_reset_under_traffic``, ``corners_first_cycle_every_port``,
       ``corners_restart_first_cycle``, ``corners_apb_write_at_reset``,
       ``meets_one_cycle_reset_first_cycle``, ``corners_beat_held_one_cycle_reset``,
       ``corners_beat_held_long_reset``, ``corners_source_reset_one_cycle``,
       ``corners_source_reset_three_cycles``, ``corners_source_reset_no_credit_one_cycle``,
       ``corners_source_reset_no_credit_three_cycles``, ``corners_apb_master_reset``
     - ``rst_n`` is the block's only reset. B is reset with an APB read and a class 0 message in
       the first cycle after it, and A with a message on every class and an APB write, for eight
       cycles and for one. A holds a one-beat message on every class across ``rst_n`` of one
       and six cycles while its link trains. A's sources, reset with A, drop a waiting beat on
       every class as ``rst_n`` falls, and B's APB master drops its transfer.
       ``CTRL.RESTART`` is tried with a class 3 message and a read of ``CTRL``

Upset tests
~~~~~~~~~~~

These unit tests write one internal register (or one RAM word) for a single cycle through
Verilator's public signals and check what the specification's section on single upsets promises.
Where an injected fault breaks the handshake rules that the bound checkers assert, the build
leaves the checkers out. Each test was run against a copy of the design without its fix and
failed there. For the voted registers that copy replaced the vote with the exclusive OR of the
three copies, which acts as one plain flop, and every single-copy case but
``test_hold_upset[write_active_copy]``, ``test_hold_upset[read_landing_copy]`` and three framing
cases of ``test_packer_upset`` (listed in :doc:`known_issues`) failed on it. The two write count cases that move all three copies
reach the framing check behind the vote, so they pass on that copy. ``response_upsets`` failed
at its first case on a copy whose response vote gives copy 0 alone, and so did the mode and
width cases of ``test_command_upset`` and ``test_sequencer[command_copies_flipped]`` on a copy
whose vote of those copies gives copy 0 alone. ``upset_judge_tag``, ``upset_egress_head`` and
``upset_egress_count`` of ``test_state_upset`` fail on a copy whose vote registers give the
flipped copy alone. The judge tag is flipped as a commit of the flit being judged is written
while the tag is odd, so that without the vote the tag goes one flit back and the commit is
dropped. A tag one flit ahead only commits early, which no verdict of that test can show.
``test_mode_upset`` checks the cost of an upset of registers that keep one copy, so it has no
such faulty copy. The ``retrain_flipped`` cases of ``test_command_upset`` do the same for the
sequencer's ``retrain`` flop. The top-level
upset cases are in ``dv/tests/top/test_upsets.py`` and ``dv/tests/top/test_upset_sweeps.py``
(`Top-level tests`_).

============================  ===================================================================
Test                          What is checked
============================  ===================================================================
test_tx_upset.py              the sequencer's read pointer moved by +1, -1 and +8, its owed
                              count upset, and its registered offer and first flag flipped in
                              five cycles of a flit, at x4 and x1, with and without a retrain,
                              and a retrain in mid-flit: slots realign and traffic continues
test_command_upset.py         every bit of every copy of the sequencer's mode and width
                              flipped at every cycle of a slot at x4, x2 and x1: no slot is
                              lost. The same copies at the edges of a retrain, and the retrain
                              pulse lost: traffic is clean after training. The single
                              ``retrain`` flop flipped at every cycle of a slot: at most one
                              slot is lost and the output buffer never overfills
test_tx_parity.py             packer and sequencer together at x4 under traffic on four classes.
                              One bit of a closed flit in the flit buffer (payload bits in all
                              eight beats, both halves of dword 6, three records, the record
                              count and the data end) or of ``hold_data`` (eight beats, the
                              sequence number and record count included), or of a skid slot of
                              each class (the flit is found by its CRC): that flit alone leaves
                              with a wrong CRC, its stored CRC does not match its stored bytes, and
                              ``TRANSMIT_STATE`` is raised and kept. Bits of ``hold_data`` in the
                              link-control and CRC fields, and 4,000 cycles without an upset:
                              every flit and stored CRC is good and no cause is raised. One bit
                              of nine fields of the plan register in a cycle it is executed:
                              every packer flit from the first failing one on leaves with a
                              wrong CRC, none before it, ``TRANSMIT_STATE`` is raised and kept,
                              and the flits with a good stored CRC decode into whole messages.
                              On a copy without the plan check all nine deliver a corrupted or
                              misframed message under a good CRC
test_lanes_upset.py           a missing beat at x4 and x2, a stray beat, and idle lanes with zero
                              data from the first cycle of reset
test_window_upset.py          each copy of ``N`` and ``A`` upset in turn: the vote hides it and the
                              copy is scrubbed a cycle later. Two copies upset past 64: the buffer
                              reads full, one protocol error is counted and ``TRANSMIT_STATE`` is
                              raised until the session ends. After a broken window the session end
                              counts only the flits written and not freed (0, 3 after an ACK of 2
                              of 5, and 4 and 3 after an upset of ``A``)
test_retry_integrity.py       a data bit, a stored CRC bit and a header bit of a retry slot
                              flipped before its NAK: each replay is corrected and passes the
                              CRC. A second bit of the same group: each replay fails the CRC.
                              The intact slot's replays pass it under new link control
test_retry_ecc.py             one bit flipped in a header, in each of the eight groups of a
                              word, in the stored CRC and in the check bits of four retry slots:
                              every replay matches the flit as written and is acknowledged, with
                              no escalation. Two bits of one group: every replay carries both
                              bits as read, and the fourth escalation raises ``REPLAY_STUCK``
test_replay_stuck.py          four escalations with ``A`` standing still raise ``REPLAY_STUCK`` at
                              the fourth and not before, a freed flit or a link-up that frees one
                              restarts the count, and a session end clears it
test_fec_decoder_upset.py     the write count moved in all three copies inside and between
                              flits, and the read half flipped in all three copies while idle
                              and mid-read: only the affected flit is lost. One copy of the read
                              half, read beat, a ready flag, the write half, a half tag or the
                              write count flipped, also while both halves are ready: every flit
                              is delivered as the reference decodes it
test_hold_upset.py            one copy of the output queue count or a pointer, the release
                              state, the flag that drops the slots after a lost beat, the
                              write state, the number being written, the read landing flag,
                              or a read tag's first or last mark or tail mark flipped under
                              random order and backpressure: every flit leaves
                              whole and in order. One copy of a read tag's number flipped for a
                              beat lost in the RAM: ``R`` returns to that flit
test_hold_ecc.py              one bit flipped in each data group and in two check bytes of
                              held flits: every flit leaves with the data written. Two bits of
                              one group in beat 0, 3 or 7 of a held flit: the release stops
                              before that beat (before beat 0 for beat 7, which is read first),
                              ``R`` returns to the flit and no slot is held,
                              and a session restart releases new flits. Beats 0 and 7 again
                              with the checkers bound, and beat 0 with the receive checker, where
                              ``RECEIVE_STATE`` rises. Fails on copies without the correction
                              or without the stop
test_rx_control_upset.py      one copy of the offered ACK number or kind flipped in a cycle the
                              sequencer takes it, of the kept choice in the cycle of a report
                              (ACK and NAK), of the choice one cycle behind as a NAK's beat 0
                              leaves, of the NAK history before a queued NAK, and of a
                              stream flag or number in mid-flit or while idle: the offers, NAK
                              events and hold writes match the model
test_rx_lc_upset.py           one copy of the received link control flipped in mid-traffic, in
                              V0 (kind, number, each credit counter, flit type, the valid,
                              judge and link-up flags) and in the report (kind, number, each
                              credit counter, valid dropped and raised): every link control,
                              offer and hold write matches the model. One copy of ``E`` moved
                              16 on while a flit is judged and between flits: the same. All 15
                              cases fail on a copy without the vote
test_lane_lock_upset.py       a lane lock forced to its spare state relocks and the link runs at
                              x4 again
test_mode_upset.py            every bit of the lanes' registered mode and lane set inverted for
                              one cycle at and around a slot start, at x4, x2 and x1 through the
                              aligner, and the width at every slot phase: lanes stay locked, no
                              wrong flit passes the model's FEC and CRC check, at most one flit
                              is lost and nothing outside a slot start. Bits of the aligner's
                              previous setup before and after a slot start: at most one slot is
                              not delivered and no bad slot appears
test_rx_state_upset.py        a held slot cleared, a false held mark and ``R`` upset each raise
                              ``RECEIVE_STATE``, and a run without an upset raises no fault.
                              The held mark of ``E + 1`` set as flit ``E`` is judged, at x4, x2
                              and x1 (``held_mark_at_judge``): ``RECEIVE_STATE`` in the next
                              cycle, offers as the model's, and no cycle offers the ACK of the
                              missing flit. Fails on a copy without the kept offer
test_credit_upset.py          one copy of each credit counter and row pointer of the unpacker
                              flipped under traffic: streams whole, no fatal error, and the
                              grants and available rows match the model's count
test_packer_upset.py          one copy of each class's row consume flipped under traffic: every
                              class consumes exactly one row per beat sent. One copy of each
                              voted framing register of the arbiter and the flit buffer flipped
                              24 times under traffic, and the forced class flipped while it
                              forces class 0 after the other classes stopped: every beat's
                              parity holds and every stream decodes whole. The same for one copy
                              of each voted ingress register (beat valid, in-message, draining,
                              beat count) flipped 24 times in cycles where one flop would
                              misframe a message. One bit of a checked framing field flipped
                              once (a skid entry's last, aborted, dword count bits 0 and 3 and
                              slot, the entry count, the port register's ``TKEEP``, ``TLAST``,
                              slot and session-end flag, and the plan's close flag on the last
                              flit of the run): every beat is spoiled from at most two cycles
                              after the upset, and the flits before it decode into each class's
                              first messages, intact. On the design without the ingress checks
                              the ten ingress cases deliver a corrupted, aborted, misframed or
                              overlong message, and without the offer of a spoiled buffer the
                              close case loses the last flit's messages with no spoiled beat
test_state_upset.py           one copy of each other vote register of the unpacker (FIFO
                              pointers, parser and walker state, the read in flight, session and
                              fatal flags) flipped under traffic, in a cycle where it is in use:
                              streams whole, no fatal error, and grants as the model counts them
test_link_upset.py            one copy of each link manager vote register inverted while up, and
                              a high bit of a degrade count flipped: the link stays up with the
                              same lane sets, session flags, outputs and no event, with the
                              outputs compared from the cycle of the upset on. One copy of the far
                              exchange flag raised in exchange after a retrain, and of the far
                              number inverted in the cycle before link-up: the session survives
                              and the link-up carries the far end's number. One copy of the
                              hold-empty flag or the drain count moved during a restart: the
                              session ends only when both allow it. One copy of the good-traffic
                              flag raised before the first good flit: the session stays
                              unconfirmed
test_registers.py             one copy of each configuration register, of the registered events
                              and state, of the previous state, of ``IRQ_STATUS`` and of the
                              ``CTRL`` pulses inverted (``configuration_upsets`` and the
                              ``*_copy`` cases): reads, ``irq``, pulses and counters match the
                              model. One copy of the response's ready, error or a data bit
                              inverted in the wait state or the ready cycle of reads and writes
                              (``response_upsets``): one wait state, the model's data, one
                              decode
test_ram_upset.py             one bit flipped in each of 20 committed rows of the receive message
                              buffer RAM (data, check bits, metadata and its check bits): streams
                              whole, no fatal error. Two bits flipped in one data group or in one
                              row's metadata: ``RECEIVE_STATE`` rises, the class delivers exactly
                              the rows before the flipped one, and a session end does not release
                              it. On a copy without the correction the first case fails, and on
                              one that offers poisoned rows the other two fail
test_data_parity.py           one data, field or metadata bit and one parity bit flipped under
                              traffic in each of the unpacker's beat FIFO, window, staging rows
                              and write queue: ``RECEIVE_STATE`` alone rises and every beat
                              delivered before and after matches the model's stream. One data,
                              check, metadata or metadata check bit flipped in the read stage
                              ahead of the decode or in the head row of an output FIFO ring:
                              streams whole, no fatal error. One bit flipped in the read stage
                              on top of a single RAM error in the same group: the row is
                              poisoned and the class delivers exactly the rows before it, also
                              with one more check bit flipped in each group of the poisoned row
                              in the ring. The write-side cases fail on a copy without the write
                              check, and the two poisoned-row cases on a copy that lands rows
                              without the poison pattern. The four read stage flips fail when
                              two bits of one group are flipped instead of one, so the flips
                              land
test_output_upset.py          with both of the unpacker's bound checkers on, one bit flipped at a
                              time under traffic in every field of every ring slot of the output
                              FIFOs, in each copy of the stage's data and metadata and in each
                              copy of the head, count and stage valid, at least three times
                              each: streams whole, no fatal error, no offer changed or withdrawn.
                              Two bits flipped in one code word (data, check bits, metadata or
                              its check bits) of a waiting ring row, at each slot:
                              ``RECEIVE_STATE`` rises, the class delivers exactly the rows before
                              it and stays stopped after a session end. The single-upset case
                              fails on a copy whose stage takes the head row uncorrected and on
                              one whose votes pass copy 0 alone, and the double cases on a copy
                              that moves uncorrectable rows
test_release_check.py         one bit flipped at the unpacker's input in each beat, the header,
                              link control, CRC field, record count or directory of a flit that
                              ends messages: ``RECEIVE_STATE`` rises, nothing of that flit or a
                              later one leaves, and after a session end every class is granted
                              16 units and delivers whole messages. The flipped flit and the four
                              behind it count once each in ``receive_discarded``, the first in the
                              cycle after the first stopped cycle. The same for good flits
                              released one, minus one or four numbers away from their header's,
                              with an idle header, or with ``first`` or ``last`` missing or
                              extra. A clean random run passes every flit, a run of over 1,024
                              flits passes across the number wrap, and a flipped FEC byte passes
                              unchecked. On copies without the number, type or mark check the
                              matching cases fail
test_plan_upset.py            one bit of the parser's captured code or count, classified code or
                              start class, or plan FIFO head flipped before it is used, or in
                              the middle of the flit's walk: only ``RECEIVE_STATE`` rises,
                              nothing of that flit or a later one leaves, and the next session
                              delivers whole messages. On copies without the check of a stage
                              its cases fail
============================  ===================================================================

Long measurement
~~~~~~~~~~~~~~~~

``make perf`` runs the 1e-4 case both ways at x4 on all four classes until each direction has
had at least 200 uncorrectable flits, and fails if it never gets there or misses a target. It
measures the error-free throughput the same way in the same run and writes
``build/perf/report.txt`` with the throughput against the error-free figure, the selective and
go-back replays and NAKs, the hold buffer's largest and mean occupancy, and the median, 99th
percentile and largest release latency per direction. It runs outside CI.

Test runs
---------

``make test`` runs every test under ``dv/tests`` with pytest-xdist. It starts one worker per
core, but no more than one per 2.4 GB of memory and never fewer than two (``JOBS``, 8 on the
8-core, 24 GB machine). Workers steal queued tests from each other (``--dist worksteal``), so a
long top-level case does not hold back the tests queued behind it, and the run ends with a list
of the 15 slowest tests.

A test that fails for a reason the known issues list keeps a strict expected-failure mark
(``pytest.mark.xfail(strict=True, raises=...)``) that names an exception class of that failure
alone, so any other failure of the run, an assertion that stops the simulator or a time-out still
fails, and a case that starts to pass fails too. The pytest entry takes the class from the cocotb
results only when it is the run's one failure (``run_listed`` in ``dv/cocotb_run.py``). Every
such test notes its listed failure, runs to its end with every other check, and raises the listed
failure only after everything else has passed.

A testbench that several cases share is built once, under a lock, and built again only when a
stamp of its sources, their modification times and its options changes. The top-level
testbenches take several GB each to compile, so they also take turns with each other. A build
runs up to four compile jobs, cocotb's default, or ``UM_BUILD_JOBS`` when that is set. When
ccache is installed, ``dv/cocotb_run.py`` hands it to Verilator's makefile (``OBJCACHE``) with
the cache in ``build/ccache``, so the Verilator runtime files that every build compiles, and
any object compiled before from the same source and options, come from the cache.

``make test UM_COVERAGE=1`` runs the same suite on the coverage builds (`Coverage`_). It deletes
the counts of earlier runs first and, once every test has passed, writes a digest of its inputs
to ``build/coverage/suite.digest``. The digest covers every file under ``rtl/`` and ``dv/``
except compiled Python, the Makefile, the Verilator version and every ``UM_`` environment
variable except ``UM_COVERAGE``. A failing test fails the target and leaves no digest.
``make ci`` runs the suite only this way, once. Its verdicts are the test step's, and its counts
are the coverage step's. The coverage builds run the same tests with the same assertions. With
the scripts of this version on the design of commit 9cec4ed they gave the same verdicts as the
plain builds (427 passed, 3 expected failures).

Cover points
------------

``dv/cover/um_cover_points.sv`` is bound into ``um_link`` and reads only the interfaces and
nets of ``um_link`` itself, never the inside of a unit. It contains one ``cover property`` per
row below. The received flit type and link-control kind are taken from the decoder's result and
delayed two cycles to line up with the receive checker's verdict.

=====================================  ==============================================================
Cover point                            Hit when
=====================================  ==============================================================
rx_payload_good, rx_payload_bad        a payload flit is judged good (``rx_status.good_traffic``)
                                       or bad (``rx_status.bad_flit``)
rx_idle_good, rx_idle_bad              the same for an idle flit
rx_control_good, rx_control_bad        the same for a control flit (``rx_status.good_control``)
tx_lc_none, tx_lc_ack, tx_lc_nak,      beat 0 of a flit taken on ``tx_beat`` carries that kind
tx_lc_goback
rx_lc_none                             a good control flit carries kind none
rx_lc_ack, rx_lc_nak, rx_lc_goback     ``rx_lc`` delivers that kind from a good flit
replay_selective                       a flit is replayed for a selective NAK
replay_goback_nak                      a go-back replay starts the cycle after a go-back NAK arrives
replay_timeout                         the replay timer expires
replay_escalation                      the replay count asks for a retrain (``alarm.escalate``)
replay_across_wrap                     a replay starts while ``N`` has wrapped past the replayed
                                       number
retry_full                             64 flits are outstanding
hold_1, hold_16, hold_32               the hold buffer holds 1, 16 or 32 flits
hold_overflow                          a payload flit is dropped because the hold buffer is full
record_position, record_reserved,      a flit released to the unpacker has a record with that code
record_pause, record_abort,
record_pad, record_start
message_three_flits                    a released payload flit has no records, so its open message
                                       started in an earlier flit and ends in a later one
state_disabled ... state_failed        ``link.state`` enters each of the seven link states
width_x4, width_x2, width_x1           the link is up at that width
lane_reversal                          the link is up with the receive lanes reversed
degrade                                a lane is marked bad
session_ended                          ``link.session_end`` is asserted
fatal_error                            any fatal cause is raised (``alarm.fatal``)
tx_seq_wrap, rx_seq_wrap               ``N`` or ``E`` passes from 1023 to 0 without a session end
credit_grant_wrap                      a grant counter of any class wraps from 31
credit_receive_wrap                    a received credit counter of any class wraps
=====================================  ==============================================================

Coverage
--------

``make coverage`` reports the counts that ``make test UM_COVERAGE=1`` left. With
``UM_COVERAGE=1``, ``dv/cocotb_run.py`` adds ``--coverage-line`` and ``--coverage-user`` to each
build, builds under ``build/coverage/sim`` and has each run write its counts to
``build/coverage/<name>.dat``. The top-level builds also take the cover points. Coverage builds
split Verilator's generated functions at 1,000 statements (``--output-split-cfuncs``), because
the two-instance testbench otherwise gets one coverage set-up function of about 14,000 calls.
The file holding it took 968 s of CPU to compile, and with the split the largest file of that
build took 98 s.

The target first compares the digest of the last coverage test run with its current inputs
(`Test runs`_). If they match, it uses that run's counts as they are. If not, it runs
``make test UM_COVERAGE=1`` itself and carries on past a failing test, so that a report is still
printed. ``dv/cover/report.py`` then builds ``um_link`` with its cover points alone and runs it
for no cycle, which lists every coverage point of the shipped design with a count of zero. The
target removes the previous list first, so this baseline is made on every run. The report then
merges the runs with ``verilator_coverage``, adds up each point over its instances and tests,
and keeps only the baseline's points in ``rtl/``. Points of a unit that no test built therefore
count as missed. When the coverage test run had a failing test, the target fails after the
report.

Note that the digest does not cover the PDK's macro models, the Python packages or the C++
compiler. After a change to one of those, ``make test UM_COVERAGE=1`` must be run again by hand
before ``make coverage``, or the target reports the old counts.

Line coverage counts Verilator's line points (each process or function block and each case
item), and branch coverage its branch points (each arm of an ``if`` and of a ``?:``, including an
implicit ``else``). The target is 90% of each over the whole of ``rtl/``, after exclusions, and
every cover point hit at least once. The report prints a table per unit folder, writes every
missed point to ``build/coverage/missed.txt`` and annotated sources to
``build/coverage/annotated``, and fails if a target is missed or an exclusion no longer matches
anything.

Exclusions are listed with their reasons in ``dv/cover/exclusions.txt``:

* Verilator 5.052 never counts an ``if`` or case arm that leaves its function with a
  ``return``, even when it runs. We checked this on a small function whose arms return. Such
  arms (the width decoders in the lane units and ``mask_width`` in the link manager) are
  excluded. They are exercised by the unit tests of every width.
* The constant functions that build the GF(2^8) log table, the syndrome weight and member
  tables and the CRC fix-up's value masks run only at elaboration, so they have no run-time
  count.

No package function is counted by Verilator at all (its points are inlined into the callers), so
none needed an exclusion.

Measured figures
~~~~~~~~~~~~~~~~

The table below is from the coverage step of a ``.ci/run`` on commit 4dc2bd1, which merged 282
unit runs and 84 top-level runs of the test step (430 passed and 3 expected failures). The row
"top" is ``rtl/um_link.sv``.

============  ===============  ===============
Unit          Lines            Branches
============  ===============  ===============
fec_decoder   37/37 (100%)     48/48 (100%)
hold          35/35 (100%)     44/44 (100%)
lib           14/14 (100%)     16/16 (100%)
link_manager  77/78 (98.7%)    71/73 (97.3%)
packer        115/118 (97.5%)  164/170 (96.5%)
registers     33/33 (100%)     14/14 (100%)
replay        74/75 (98.7%)    141/146 (96.6%)
rx_aligner    80/80 (100%)     71/74 (95.9%)
rx_checker    66/66 (100%)     91/94 (96.8%)
sequencer     65/65 (100%)     108/108 (100%)
top           1/1 (100%)       4/4 (100%)
tx_lanes      53/53 (100%)     38/38 (100%)
unpacker      151/151 (100%)   178/178 (100%)
total         801/806 (99.4%)  988/1007 (98.1%)
============  ===============  ===============

All 49 cover points were hit. Of the 24 missed points, 9 are in the packer arbiter, 6 in the
replay unit and 3 each in the link manager, the aligner and the receive checker. Most are the
arbiter's rarer fit cases (a trapped last dword, a pad record that closes the flit), the guards
that turn a configured zero into one, and the saturation of timers and counts that no test runs
long enough to reach. A second run on the same commit gave the same figures and missed the same
points.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.csv`` to a copy of ``rtl/`` and runs the
test named in the row, which must fail. The 30 rows were drawn with ``shuf`` across the units by
``dv/mutants/draw.py``, 16 of them in control logic, each with one operator from a fixed list (an
inverted condition, a changed comparison, ``&&`` to ``||``, ``+`` to ``-``, a swapped constant, an
off-by-one, a dropped reset value or a stuck enable). A mutant checks that the unit test notices a
one-line fault in the logic it claims to cover, where coverage only shows that the line ran. A
survivor needs a new test, or a proof that it is equivalent, and at most two may be waived with a
reason. A row whose line is gone from the design leaves the table and a new row is drawn in
the same unit, as M033 replaced M014 when the FEC decoder's framing changed and M034 replaced
M016 when the unpacker's credit counters moved into vote registers.

``dv/mutants/run.py`` runs the rows side by side in a pool. By default the pool holds one row
per core, but no more than the memory allows at 1 GB a row, counting the smaller of 16 GB and
two thirds of the machine's memory (8 rows on the 8-core, 24 GB machine). ``MUTANT_JOBS`` sets
the number instead (``make mutants MUTANT_JOBS=2``). Each row gets its own copy of ``rtl/`` and
its own builds under ``build/mutants/<id>``, and runs its test with pytest alone, without
workers, stopping at the first failure, with two compile jobs per build and never on the
coverage builds. The row's processes run in a session of their own, so a row past its limit of
900 s of wall time is stopped as a whole and reported as timed out. Rows start longest first,
by the times of the last run kept in ``build/mutants/times.txt``. Rows without a time start
after those, waived rows and whole test files first. The report gives each row's verdict, wall
time and the peak resident memory of its processes, sampled once a second, and ends with the
total time and the peak of all rows together.

A row counts as killed only when its test fails. A row that survives without a waiver, does not
build, times out, finds its line gone, builds nothing through ``dv/cocotb_run.py`` or ends any
other way fails the target, and so does a table with more than two waived rows. In two
runs of ``.ci/run`` on commit 4dc2bd1 with nothing else running, 28 rows were killed and 2 waived
(M001 and M005), 8 rows at a time. The target took 134 s and 131 s, each row 8 to 99 s with a
peak of 0.2 to 0.7 GB, and all rows together peaked at 3.2 GB and 3.7 GB.

Two rows are waived as equivalent. M005 was proved equal at the sequencer's ports with eqy,
before the sequencer's retrain flush was added, and its argument was read again on this version.
M001 forces the packer arbiter's directory patch, and ``make equiv`` (outside CI) applies it to
a copy and runs a SymbiYosys miter of the mutated arbiter against the one as built, each with
its own flit buffer on a shared ingress. Its only run, on the arbiter before its pause path
was changed, ended undecided, so M001 rests on the argument in its waiver
(:doc:`known_issues`).

Formal proofs
-------------

``make formal`` proves the replay controller, the retry buffer and the hold buffer with
SymbiYosys at 4-bit sequence numbers, 4-flit buffers and 2 beats per flit. Each property is a
one-expression clocked assertion for the proof and has a concurrent SVA twin that runs in
Verilator, bound into the replay and hold unit tests at the proof sizes (``formal/twins.py``).
The replay properties (a slot freed only by an ACK, a go-back NAK or link-up, never more than the
depth outstanding, no slot overwritten while valid or read, go-back order, no new flit while a
go-back's next flit is not shown, offers inside the window), the go-back start bound and the
replayed data are proved unbounded by k-induction, and so are the hold-buffer properties (release
in strict order, nothing released twice or lost, never more than the depth held, no write to a
busy slot, the bypass only for ``R``). The go-back start bound says that a go-back whose next
flit is neither started nor freed by an ACK starts within 3 cycles while the sequencer takes
every offer at a flit boundary. With a bound of 2 a bounded run fails at step 8.

Lemmas
~~~~~~

The induction step of a k-induction starts from any run of k cycles in which every assertion
held, whether the unit can reach it or not, so it fails on states that no trace from reset
reaches. The first such run we met started with 15 flits outstanding in the 4-slot buffer, and
``goback_next_inside_window`` failed two cycles later. We rule such states out with lemmas, which
are invariants that the same run proves as assertions. With them the replay control properties
are inductive at depth 3, the go-back start bound at depth 5 and the replayed data at depth 3, and
each depth is the smallest that passes. Before the lemmas the control proof ran on ``abc pdr``,
which has to find such invariants itself, and its run time ranged from 146 s to past its 3,600 s
limit with the machine's load.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Lemmas in
     - What they hold
   * - ``um_replay_props``
     - The window never passes the depth and has room for a flit being written. The ghosts of
       the writer, the replay stream, the go-back and the offer agree with the controller and
       the retry buffer, and the controller's count of held flits lags the window by a cycle.
   * - ``um_replay_lemmas``, bound into ``um_replay``
     - The bound checker's fill and abandon counts of each slot match the flit being written and
       the waiting last word, and a started stream never reads.
   * - ``um_retry_buffer_lemmas``, bound into ``um_retry_buffer``
     - Each reserved ring entry is filled, landing or issued, a read in flight is the youngest,
       the write buffer stays empty, and a waiting last word meets its CRC in the next cycle.
   * - ``um_retry_data_lemmas``
     - The followed flit's words are unchanged in the beat register, the waiting last word, the
       RAM, the read stage and the ring, and a started stream keeps its own copy.

The lemmas are written for one RAM word per flit, the proof size, and stop the elaboration at any
other size. Each one has a twin that runs with the others. The hold buffer's lemmas sit in its
proof top, ``um_hold_buffer_formal``, and have no twins.

Tasks
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 40 20 8 8 8

   * - Task
     - Properties
     - Engine
     - Largest time (s)
     - Limit (s)
     - Peak memory (MB)
   * - ``replay.control``
     - the 9 control properties of ``um_replay_props``, the 32 assertions of the bound replay checker and 27 lemmas
     - smtbmc yices, k-induction to depth 3
     - 14
     - 50
     - 110
   * - ``replay.progress``
     - the go-back start bound and 27 lemmas
     - smtbmc yices, k-induction to depth 5
     - 18
     - 60
     - 120
   * - ``replay.data``
     - replayed data as written, every bit, and 29 lemmas, retry buffer alone
     - smtbmc bitwuzla, k-induction to depth 3
     - 82
     - 250
     - 255
   * - ``replay.data_unit``
     - replayed data as written, every bit, and 44 lemmas, whole unit
     - smtbmc bitwuzla, k-induction to depth 3
     - 108
     - 330
     - 344
   * - ``replay.cover``
     - 5 covers of the checks
     - smtbmc yices, cover to depth 20
     - 31
     - 100
     - 149
   * - ``hold.prove``
     - the 12 hold-buffer properties and 53 lemmas
     - smtbmc yices, k-induction to depth 3
     - 31
     - 100
     - 129
   * - ``hold.bmc``
     - the same 65 assertions on bit 0 of the data and sideband
     - abc bmc3, bounded to depth 20
     - 44
     - 140
     - 223
   * - ``hold.cover``
     - 9 covers of the checks
     - smtbmc yices, cover to depth 14
     - 24
     - 80
     - 144

Each task ran five times, two tasks at a time in a shuffled order, and twice more inside ``make
formal``, on the shared 8-core machine beside OpenROAD layouts at a load of 35 to 45, so the times
are pessimistic. The table gives the largest of the seven times. No engine here takes a seed, so
the runs differed only in the load and in which tasks ran side by side. Each limit is about three
times the largest time. Peak memory is that of the task's processes together. ``make formal``
runs two tasks at a time and then the twins, which took 134 s alone with a peak of 315 MB, and it
stops at 840 s in all. Two runs of it took 278 s and 234 s. In two runs of ``.ci/run`` on commit
4dc2bd1 with nothing else running it took 232 s and 192 s, with ``replay.data`` at 91 s and
``hold.bmc`` at 52 s and 36 s, so the first run of ``hold.bmc`` and both of ``replay.data`` took
longer than the table's largest times. With every task at its limit the
proofs would take 560 s, which leaves 280 s of the 840 s for the twins. Each solver process had
less than a core in these runs, so the target should fit 15 minutes on a 2-core machine too, but
it has not been run on one.

The retry data proofs compare every bit of each beat, the stored CRC included, so they also show
that each flit's CRC lands in its own slot. Both take the RAM as free of upsets. The proof of the
retry buffer alone (``data``) cuts the decode out of ``um_ram_1p_ecc``, takes its output as the
stored word and lets a replay start whenever one is offered. The proof of the whole unit
(``data_unit``) keeps the decode and assumes a zero syndrome in every group. Both cover the read
stage and the ring but not the correction, which ``test_retry_ecc`` and ``test_ram_ecc`` cover in
simulation. The hold data proof follows bits 0 and 255 of each beat and two bits each of the
record count and directory. A release from the store takes those from the stored header and beat
7, so the proof follows them through the store, the tail register and the output queue. The
proof tops deliver the CRC one cycle after the last beat, which at 2 beats per flit is the latest
the retry buffer accepts, where the sequencer takes three cycles at full size. The limits of the
proofs are listed in :doc:`known_issues`.

The hold buffer's lost beat reaches its slots, ``R`` and the release state one cycle after the
landing (specification, Hold buffer). ``python3 formal/hold_miter.py`` (outside ``make formal``
and CI) proves that change equal at the ports to the version before it. The miter feeds both
versions the same inputs and the same store read data and flags, so an uncorrectable beat may
land in any cycle, and compares the 11 output ports and the store's read and write ports in every
cycle after reset. It passed by k-induction at depth 4 at the proof sizes (4-bit numbers, 4 slots,
2 beats, 93 s with its covers), by abc pdr at the same sizes (535 s and 546 s), and by
k-induction at the full sizes (1,022 s and 1,023 s), all beside layouts. Its five covers reach a
lost beat in the cases that differ inside (after ``R`` moved on, in a session restart, with a
release starting, with beats queued), and three faults planted in copies of the new version
each failed it. The vote copies are not modelled, and the store starts with equal contents.

Gate level
----------

``make gate`` runs ``loop_bringup_traffic`` on the netlist that ``make synth`` wrote. Yosys
flattens the netlist to the cells' Liberty functions, drops the synthesis buffers and keeps the
SRAM macros, which Verilator then simulates with the PDK's behavioural models. The simulation is
zero-delay and two-state from a random initial state (one seed), and the test and its
scoreboard are the RTL test's own. X propagation out of reset is covered instead by the Icarus
reset check that ``make synth`` runs on the same netlist. The target fails on a missing netlist
or PDK file, a cell without a Liberty function, a standard cell left after flattening, any
Verilator warning on the testbench and a failing test. Two faults planted in copies of the
flat netlist (an inverted CRC flop input and an inverted gate on an output data bit) made it fail.

Not verified yet
----------------

* A reserved flit type with a good CRC is checked only in the receive checker's unit test.
* The items listed in :doc:`known_issues`.
