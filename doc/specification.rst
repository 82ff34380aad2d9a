Umangite-LL specification
=========================

Umangite-LL is a flit-mode link layer for a four-lane chip-to-chip link. Messages of four
classes arrive on four AXI4-Stream ports, are packed into 256-byte flits, protected by a 64-bit
CRC and three interleaved Reed-Solomon codewords, and striped over one, two or four 64-bit lanes
that run at 80 MHz (5.12 Gb/s each). The receiver corrects one byte per codeword, checks the CRC,
asks for a selective replay of each lost flit, holds the good flits behind the gap and hands the
messages out in order. Credits keep the far receive buffers from overflowing, and a link manager
trains the lanes, exchanges parameters, retrains and drops to a narrower width when a lane goes
bad.

This document fixes every bit on the lanes and every rule that the two ends of a link must agree
on. The ports and registers are specified in the interface document (:doc:`interface`), and the
checked protocol models in :doc:`protocol_model`.

Clock and reset
---------------

The block has one clock (``clk``, 80 MHz) and one synchronous active-low reset (``rst_n``). The
PHY delivers receive words on ``clk``. Every control register is reset, and nothing depends on
initial values.

We register ``rst_n`` once at the top and then once more for each unit, so that the reset net of
every unit starts at a flop and has a whole clock period to spread across the die. The units
therefore enter and leave reset two cycles after ``rst_n`` does. The ports are closed by one more
flop, fed from ``rst_n`` and its first registered copy, so that ``rst_n``, which arrives with the
full port input delay, reaches no output through logic.

Say ``rst_n`` is low at the rising edge that ends cycle 0 and high again from cycle ``k + 1``
(``k = 0`` for a one-cycle pulse). The units run normally in cycles 0 and 1, see their reset in
cycles 2 to ``k + 2`` and take their reset values at the end of each of those cycles. The ports
are closed from cycle 1 to cycle ``k + 2``, that is one cycle before the units enter reset and in
every cycle in which they are in it, so no port accepts a transfer while the logic behind it is in
reset. Cycle ``k + 3``, the third cycle after ``rst_n`` rises, is the first ordinary cycle. A
transfer taken in cycle 0 is taken by running logic and is lost to the reset like any other
transfer before it. A transfer offered in the first cycle after ``rst_n`` rises waits with ready low
and is handled from cycle ``k + 3`` on as in any other cycle, so it is taken exactly once. What each
port shows in these cycles is given in the interface document (:doc:`interface`, Reset).

A reset clears the session. The far end learns of it through the session rules below and ends
its own session, which takes several block periods (its lanes must first lose lock). Every
message that the far end had not had acknowledged when its session ended is lost and counted
there, including messages it accepted after the reset. Everything the reset side held is lost
too, including messages it had acknowledged but not yet delivered. Software can also restart the link with ``CTRL.RESTART``, which ends the
session in the same way without resetting the registers or counters.

Flit format
-----------

A flit is 256 bytes. Byte 0 is sent first, and multi-byte fields are little-endian (the least
significant byte at the lowest address).

============  ============  ===========================================================
Bytes         Field         Content
============  ============  ===========================================================
0-1           Header        sequence number, flit type, record count
2-5           Link control  ACK or NAK kind and number, four credit counters
6-241         Payload       59 dwords of message data and the record directory
242-249       CRC           CRC-64 over bytes 0-241
250-255       FEC           two check symbols for each of three codewords
============  ============  ===========================================================

Header
~~~~~~

The header is the 16-bit value ``byte0 | byte1 << 8``.

========  ============  =====================================================================
Bits      Field         Meaning
========  ============  =====================================================================
9:0       seq           Payload: its sequence number. Idle: the number the next payload flit
                        will get. Control: zero
11:10     type          0 payload, 1 idle, 2 control, 3 reserved
15:12     records       number of directory records (payload flits only, otherwise zero)
========  ============  =====================================================================

Only payload flits consume a sequence number and enter the retry buffer. Idle flits fill the
lanes while the link is up. Control flits are sent only in the check state to prove the framing
at the negotiated width. Their payload, records and link control are zero and are ignored by
the receiver.

Link control
~~~~~~~~~~~~

Link control is the 32-bit value of bytes 2-5.

========  ============  =====================================================================
Bits      Field         Meaning
========  ============  =====================================================================
1:0       kind          0 none, 1 ACK, 2 selective NAK, 3 go-back NAK
11:2      seq           the number acknowledged or NAKed
16:12     credit0       cumulative credit counter of class 0
21:17     credit1       class 1
26:22     credit2       class 2
31:27     credit3       class 3
========  ============  =====================================================================

Every idle and payload flit carries valid link control with kind ACK, NAK or go-back. Kind 0
is used only in control flits.

Payload and record directory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Payload dword ``d`` (0 to 58) occupies flit bytes ``6 + 4d`` to ``9 + 4d``, and message byte
``4i + j`` of a segment's ``i``-th dword sits in byte ``j`` of that dword. The record directory
grows downward from flit byte 241: record ``r`` (0 to 14) is flit byte ``241 - r``. With ``n``
records the directory occupies the last ``ceil(n/4)`` dwords, and the data area is dwords 0 to
``58 - ceil(n/4)``. Directory bytes that hold no record and data dwords that carry no message
data are zero.

A record is one byte, the class in bits 7:6 and a code in bits 5:0.

==========  ==========  ===========================================================================
Code        Name        Meaning
==========  ==========  ===========================================================================
0-58        position    The current segment ends at this data dword. The segment that follows in
                        this flit belongs to the record's class. When the position is the last
                        data dword, the class field is ignored and no segment follows
59          reserved    malformed
60          pause       The next position record pauses its message instead of ending it
61          abort       The message closed by the next position record is discarded
62          pad         The data dwords after the previous position record are padding
63          start       The flit's first segment belongs to this class
==========  ==========  ===========================================================================

A flit carries at most 15 records. The CRC field is stored little-endian in bytes 242-249.

Message framing
---------------

Messages are 8 to 512 bytes long in 4-byte units, so a message has 2 to 128 dwords. Messages of
one class never interleave with each other. A message of one class can be paused at a segment
boundary while other classes send, so a stalled source cannot block the other classes.

A segment is a run of consecutive data dwords that belong to one class. The receiver keeps, per
class, an open message (its dword count) or none, and across payload flits the class of the
segment left open at the end of the previous payload flit, if any. Only payload flits that are
released in order take part. A payload flit is decoded as follows.

1. If the first record is a start record, the open segment (if any) is closed without ending its
   message, which stays paused, and the current class becomes the start record's class.
   Otherwise the current class is the class of the open segment. A flit with no open segment and
   no start record is malformed.
2. The records that follow are taken in order. A pause or abort record must be followed by a
   position record. A position record ``p`` must satisfy ``q <= p <= last``, where ``q`` is the
   first dword not yet used and ``last`` is the last data dword. Dwords ``q`` to ``p`` are
   appended to the current class's message. After a pause record the message stays open. After
   an abort record the message is discarded. Otherwise the message ends and is committed when
   its length is 2 to 128 dwords. Then ``q = p + 1``, and if ``p < last`` the current class
   becomes the record's class (continuing its open message, or starting a new one).
3. A pad record, if present, is the last record and follows a position record with ``p < last``.
   The dwords ``q`` to ``last`` are padding, and no segment is open at the end of the flit.
4. Otherwise, when ``q <= last``, dwords ``q`` to ``last`` are appended to the current class's
   message, and that segment stays open into the next payload flit.

A flit with no records is one segment that continues the open segment over all 59 dwords.

Errors in decoding are fatal (see `Errors`_): a reserved code, a start record that is not
first, a position out of order or beyond the data area, a pause or abort that is not followed by
a position record, a pad that is not last or does not follow a position record, a flit with no
open segment and no start record, a message that grows past 128 dwords, or one that ends with
fewer than 2.

Example: class 1 sends an 8-byte message and class 0 a long one. The flit holds the records
``start(1)``, ``position 1, class 0``. Dwords 0-1 are the class 1 message, and class 0's
segment starts at dword 2 and fills the data area (dwords 2-57). Class 0's segment is open at
the end of the flit. If class 0 then stalls, the next payload flit begins with ``start(2)``,
which pauses class 0 without further data and lets class 2 send.

Transmitter framing rules
~~~~~~~~~~~~~~~~~~~~~~~~~

The transmitter may use any encoding that the decoding rules accept. It follows these rules:

* It starts a message only when its class has at least 16 rows of credit (one row is 32 bytes,
  and a message of ``L`` bytes uses ``ceil(L/32)`` rows), and it consumes one row per accepted
  input beat.
* It chooses among classes round robin at segment boundaries, among classes that have data and
  either credit to start or a message already open.
* It pauses a message only when the source has been dry for ``LIMITS.PAUSE_TIMEOUT`` cycles and
  another class is ready, or when it closes a flit early because nothing has been ready for that
  long (a pause or an end, then a pad). It never pads without a position record in front.
* When a continuation has exactly 59 dwords left in a flit with no records, it cannot end in
  that flit, so it pauses at dword 57 and resumes the message with a start record of its own
  class in the next payload flit.
* It never inserts a bubble or a needless pad while data and credits are available.
* It drops a message shorter than 8 bytes before anything is sent. It aborts a message whose
  source sends more than 512 bytes, a middle beat whose ``TKEEP`` is not all ones, or a last
  beat whose ``TKEEP`` is not a whole number of dwords from byte 0. After an abort the rest of
  the source message up to ``TLAST`` is discarded. Drops and aborts are counted.

The number of records limits short messages. An 8-byte message needs one record and two dwords,
so a flit carries at most 14 of them and delivers 112 of 256 bytes. At 64 bytes and more, a flit
holds at most four boundaries, carries 58 data dwords and reaches 232/256 x 1024/1025 = 90.5% of
the raw lane bandwidth. One class alone at 64-byte messages keeps only about 114 rows in flight
because of the 16-row start rule, so it reaches about 84% of the raw x4 bandwidth. The 90%
target applies to traffic on all four classes.

CRC
---

The CRC is CRC-64/XZ: the ECMA-182 polynomial ``0x42F0E1EBA9EA3693``, input and output
reflected, initial value and final XOR all ones. Its check value for the ASCII string
``123456789`` is ``0x995DC9BBDF1939FA``. It is computed over flit bytes 0-241 in order and
stored little-endian in bytes 242-249.

A replayed flit is not run through the CRC again. The retry slot keeps the CRC of the flit's
first transmission, computed with the link-control bytes (2-5) at zero, and a replay sends that
stored value corrected for its own link control. The CRC is affine, so the correction is a
constant linear map of the 32 link-control bits, and it is the same correction that a first
transmission gets. Only the link-control bytes and the FEC bytes change between transmissions.
The header, payload and directory of a replay are the stored bytes as the retry RAM's check bits
return them (see `Check bits in the RAMs`_). A single upset in a 64-bit group of the slot is
corrected on the read. Any other change, such as two flipped bits in one group or a flip in the
flops between the RAM and the lanes, leaves the stored CRC wrong for the replay, and the far end
rejects it.

For example, flit 5 goes out first with an ACK of 17 and is NAKed. Its replay carries a NAK of
40 instead. The transmitter sends ``stored CRC ^ L(link control of the replay)``, where ``L`` is
the map above. With the slot intact, or with one bit of a group flipped and corrected, this
equals the CRC of the replayed bytes. With one bit flipped after the read it does not, because a
CRC-64 detects every single-bit error.

FEC
---

Flit byte ``k`` belongs to codeword ``k mod 3``, in ascending order with the first byte as the
highest-degree coefficient, so codeword 0 has 86 bytes and codewords 1 and 2 have 85. Each is a
systematic Reed-Solomon code over GF(2^8) with field polynomial ``0x11D`` (primitive element
alpha = 2) and generator ``(x + alpha^0)(x + alpha^1) = x^2 + 3x + 2``. The last two bytes of
each codeword are its check symbols: bytes 252 and 255 for codeword 0, 250 and 253 for codeword
1, and 251 and 254 for codeword 2. These are the parity bytes that the ``reedsolo`` package
computes with ``nsym=2, fcr=0, prim=0x11d, generator=2``.

The receiver corrects one byte error per codeword. A codeword whose syndromes point to no valid
position in the shortened codeword is uncorrectable. Two errors in one codeword can also be
miscorrected, and the CRC then catches the flit.

Decoder output timing
~~~~~~~~~~~~~~~~~~~~~

The FEC decoder has no ready signal toward the lanes, so it takes a beat in every cycle the lanes
deliver one. It buffers two flits, one in each half of a double buffer, and beat ``b`` of a flit
is written to position ``b`` of its half. A flit's decode result follows its last beat after the
latency given in `Latencies`_. From that cycle on, the flit's corrected beats are offered in
order, and each is held until it is taken.

The receiver behind the decoder must take a buffered beat no later than the cycle in which the
beat at the same position two flits later arrives, because that beat is written over it. A take
in that same cycle is in time. For example, with flits back to back at x4 (one beat per cycle),
beat 5 of a flit must be taken within 16 cycles of its arrival, and at x1 (one beat every four
cycles) within 64.

Lanes
-----

Striping
~~~~~~~~

The link runs at width ``W`` of 4, 2 or 1 lanes. Active lane slot ``i`` (0 to ``W - 1``) is a
logical lane chosen by the link manager (see `Lane choice`_), and the slots take the chosen lanes
in ascending order (at x2 on lanes 2-3, slot 0 is lane 2). Flit byte ``k`` goes to active
slot ``k mod W``, and each lane packs its bytes into 64-bit words in order, the first byte in
bits 7:0. A flit therefore takes 8 lane words at x4, 16 at x2 and 32 at x1. Any three
consecutive bytes on one lane fall into three different codewords at every width, so a burst of
up to 17 bits on one lane is always corrected. A 24-bit burst is corrected only when it is
byte-aligned.

The transmitter numbers its lanes 0-3 by physical lane. The receiver learns the transmitter's
lane number from each lane's alignment blocks. A lane mask, a lane map and every per-lane
statistic at the receiver are indexed by that logical number.

Alignment blocks and framing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every 1,025th cycle every transmitting lane sends an alignment block at once. The block counter
runs freely from reset. The 1,024 words between two blocks carry whole flits (128 at x4, 64 at
x2, 32 at x1), and a flit slot starts at a word index that is a multiple of the flit's length in
words, so the first flit starts in the word after a block and block lock also gives flit
framing. There is no other gap in a lane's word stream. A lane that is switched off (disabled
state, or not in the active set) goes idle at once, even within a flit.

The lanes register the transmit mode and the lane set that the link manager gives them, and a
slot start acts on the values of the cycle before. The sequencer registers the mode and the
retrain pulse in the same way and offers a first beat only in a mode that sends flits, so the
sequencer and the lanes always agree on the mode of a slot start. A flit can therefore still
start in the first cycle of lock, retrain or disabled. It is sent whole on the lanes that stay
on, and the retrain flush waits for it. A slot boundary that falls in the first cycle of check is
sent as filler, which can delay the first control flit by one slot. The width and the lane set
change only on entering check or lock, together with the mode, and a slot keeps the width it
started with, so a slot never straddles a width change. The sequencer registers the width as
well and paces its next flit decision by the width the slot on the lanes started with. For
example, when x1 becomes x4 while an x1 control flit still has four beats to send, the next
decision waits for those beats at the x1 pace, so the output buffer never holds more than one
flit. The block counter
and the switching off of lanes are not delayed, so the block cadence is unchanged.

The block is one unscrambled 64-bit word:

========  ==============  =====================================================================
Bits      Field           Meaning
========  ==============  =====================================================================
23:0      marker          ``0xC53A9E``
25:24     lane            the transmitter's lane number
28:26     state           the sender's link state (see `Link states`_)
29        ready           the sender's own check has passed
33:30     lane_good       the sender's advertised receive lane mask, by logical lane
43:34     expected_seq    the sender's receive E, the next in-order sequence number it expects
44        session         the sender has a session
55:45     reserved        zero
63:56     crc8            CRC-8 over bits 55:0
========  ==============  =====================================================================

The CRC-8 has polynomial ``x^8 + x^2 + x + 1`` (``0x07``) and initial value zero. It processes
bit 55 first, down to bit 0, with no reflection and no final XOR.

Scrambler
~~~~~~~~~

Every word between blocks is scrambled with an additive keystream, including filler, control,
idle and payload words. Each lane has its own keystream ``k[0], k[1], ...``, started anew after
every block. Its first 25 bits are the seed and the rest follow the recurrence
``k[n+25] = k[n+12] ^ k[n+5] ^ k[n+1] ^ k[n]`` (characteristic polynomial
``x^25 + x^12 + x^5 + x + 1``, primitive). The seed of the lane with number ``L`` is
``0x15A3C6B ^ (L << 22)``, with ``k[i]`` equal to seed bit ``i``. Bit ``j`` of the ``w``-th word
after the block (``w`` from 0) is XORed with ``k[64w + j]``. The receiver descrambles with the
seed of the lane number it read in the lane's blocks.

Filler words, sent where no flit is being sent, are zero before scrambling.

Block lock, lane order and deskew
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The PHY delivers each lane's words aligned to the transmitter's 64-bit words, with
``phy_rx_valid`` high for every word. A lane searches for a valid block (marker and CRC-8
correct) at every word while unlocked, and locks when a second valid block with the same lane
number arrives exactly 1,025 words after the first. Once locked, it checks the block only at its
expected position. A block with a wrong marker, a wrong CRC-8 or a different lane number there
is a miss and is counted as a block error of that lane. While unlocked, a valid block at any
other position restarts the search from that block. ``LIMITS.LOCK_MISS`` consecutive misses unlock the lane, as does
signal detect low or ``phy_rx_valid`` low on any cycle. A locked lane takes the parameter block
only from blocks with a correct marker and CRC-8.

Locked physical lane ``p`` that reads lane number ``n`` is straight when ``n = p`` and reversed
when ``n = 3 - p``. The receiver takes the reversed order when more locked lanes are reversed
than straight, and the straight order otherwise. A locked lane that does not fit the chosen
order is not usable. Logical lane ``n`` is good when a usable physical lane carries it, that
lane is locked and its signal detect is high.

Each lane is descrambled before deskew, with the lane number it read and from its own block.
The receiver then deskews the active lanes to the latest of them, up to 16 cycles between the
earliest and the latest lane, and rebuilds 256-bit beats at the current width. A lane that
trails another usable lane by more than 16 words is unusable. Flits are delivered only while
every active lane is good and the lane set has been stable for three cycles. Once a flit has
started it is delivered whole, so a lane lost within a flit gives a bad flit rather than a short
one.

Reliability protocol
--------------------

Sequence numbers are 10 bits. All arithmetic on them is modulo 1,024, and ``a`` is at or after
``b`` when ``(a - b) mod 1024 < 512``. The transmitter keeps ``A``, the oldest unacknowledged
number, and ``N``, the next to assign, with ``N - A`` at most 64. The receiver keeps ``E``, the
next expected in-order number, ``H``, one past the highest number it has received or been
announced, and ``R``, the oldest flit not yet released from the hold buffer, with
``R <= E <= H``.

An ACK carries ``E - 1``. It means that every flit up to it has been received and will be
released, so those flits survive a retrain.

Round trip
~~~~~~~~~~

Several rules use one round trip ``T``, taken from ``ROUND_TRIP`` for the current width (160,
208 and 304 cycles by default at x4, x2 and x1). A number NAKed less than ``T`` ago is "recently
NAKed", and a flit replayed less than ``T`` ago is "recently replayed".

Receiver rules
~~~~~~~~~~~~~~

The receiver judges each flit slot a few cycles after its last word, in the check and up states
only, and counts bad flits there. Flit slots that carry filler, for example before the far end
starts its control flits, are judged and counted as CRC errors. A far end that falls silent is
seen as bad flits until its lanes lose lock, which takes ``LIMITS.LOCK_MISS`` block periods when
signal detect stays high. A flit is bad when a codeword
is uncorrectable or the CRC fails. A bad flit is never written anywhere and its link control is
not used. In the check state only good control flits count toward the check. Idle and payload
flits are handled as below in the check and up states, and the first good one in the check state
also takes the link up.

=======================================================  =======================================================================
Event                                                    Receiver action
=======================================================  =======================================================================
good payload flit ``s = E``                              accept, advance ``E`` over every contiguous held flit, ``H = max(H, E)``
good payload flit ``s`` after ``E``, ``s - R < 32``,     hold it. If ``s`` is at or after ``H``, NAK each of ``H .. s-1`` that is
slot free                                                not NAKed yet, and set ``H = s + 1``
good payload flit ``s`` after ``E``, ``s - R >= 32``     hold-buffer overflow. Drop the flit and send a go-back NAK for ``E``,
                                                         once per value of ``E``
good payload flit ``s`` before ``E``, or its slot full   duplicate. Drop the data, use its link control
good idle flit announcing ``n``                          if ``n - R > 32``, go-back NAK for ``E`` once per value of ``E``.
                                                         Otherwise, if ``n`` is after ``H``, NAK each of ``H .. n-1`` not NAKed
                                                         yet and set ``H = n``. Clear the NAK mark and any queued NAK of every
                                                         number at or after ``n``
bad flit, the ``k``-th in a row                          if ``E`` is marked NAKed and was NAKed at least ``T`` ago, NAK ``E``
                                                         again. Otherwise NAK ``H + k - 1`` if it is not marked and
                                                         ``H + k - 1 - R < 32``
NAK retry timer expires with ``E`` missing               NAK ``E`` again
control flit while up                                    ignored
reserved flit type with a good CRC                       counted as a protocol error, otherwise handled as a bad flit
=======================================================  =======================================================================

The details below were settled with the protocol model (:doc:`protocol_model`) and the
design.

* ``k`` counts bad flits since the last good idle or payload flit and stops at 32. A bad flit
  leaves ``H`` unchanged. In the check state bad flits are only counted.
* The bad-flit rule NAKs ``H + k - 1`` only while it is less than 32 after ``R``, and so always
  within half the sequence space above ``E``.
* "NAKed at least ``T`` ago" is measured from the last time the number was marked. ``T`` comes
  from the receive width (the x1 value when there is none).
* A payload flit with ``s - R >= 32`` is an overflow even when ``s = E``. An idle announcing
  ``n`` with ``n - R > 32`` causes a go-back NAK and clears no marks. An idle announcing a number
  before ``R`` changes nothing.
* When a held flit arrives, its queued NAK is dropped and its mark stays until ``E`` passes it.
* The go-back-sent flag and a pending go-back NAK are cleared when ``E`` advances.
* ``E`` is missing when ``E != H`` or ``E`` is marked NAKed. The NAK retry timer
  (``REPLAY_TIMER.NAK``, 512 cycles by default) runs only while up and ``E`` is missing, and
  restarts whenever ``E`` is NAKed (selective or go-back), advances or stops being missing.
* The link control of every good idle and payload flit, duplicates and overflow drops included,
  goes to the replay controller and the credit manager. A flit judged while the link manager
  disables reception, or in the cycle of a retrain or session end, is dropped without a verdict.

The rules that name ``R`` use its value in the cycle in which the flit is judged, which is 7
cycles after the flit's last word is at the receive PHY inputs (on the active lane that delivers
it last). ``R`` moves past a flit once the hold buffer has sent the flit's last beat towards the
unpacker. Let ``t`` be the cycle of a flit's last lane word and ``p`` the cycle in which ``R``
passed the flit before it. We call a flit whole when ``p >= t + 16``, that is, when it was all in
the hold buffer before ``R`` reached it. While the unpacker takes every beat offered to it, ``R``
passes the flit in cycle ``max(t + 16, p + 8)`` or in the cycle after.

* A flit with ``p <= t + 8`` that follows a flit that was not whole passes at ``t + 16``.
* A whole flit passes at ``p + 8`` behind a whole flit and at ``p + 9`` behind one that was not,
  because it first reads its last beat for the directory (`Check bits in the three buffers`_,
  hold buffer).
* Otherwise the cycle after is taken when the flit, released as it is written, waits for a read
  of the flit before to land, or when its release starts in the cycle in which its last beat is
  written.

For example, at x4 with every class busy, a flit that arrives in order with nothing held is judged
7 cycles and passes ``R`` 16 cycles after its last lane word. After a replay closes a gap at
``E``, ``R`` passes ``E`` 16 cycles after the replay's last lane word, ``E + 1`` 9 cycles later and
each flit held behind it 8 cycles after the one before. The outcome of the overflow and idle-flit
compares is therefore fixed at the ports, except where that one cycle decides it. These figures
were measured from the ports at x4, x2 and x1 by the top-level tests ``pair_release_pointer_x4``,
``_x2`` and ``_x1`` of ``make test``, which check them for every flit that passes ``R``.

A number is NAKed by marking it and queuing it. Marks and queued NAKs below ``E`` are dropped
as ``E`` advances. The link control of each outgoing idle or payload flit is chosen in this
order:

1. a pending go-back NAK for the current ``E``,
2. the lowest queued selective NAK (in sequence order from ``E``), unless the two previous flits
   both carried a NAK of either kind,
3. otherwise an ACK of ``E - 1``.

So queued NAKs may take consecutive flits, and an ACK goes out at least every third flit. The
choice is registered in the receive checker and again in the sequencer, which places into beat 0
the choice offered in the cycle before. A flit sent in the two cycles after ``E`` moves may
therefore carry the previous ACK, which is harmless. Once the receive state check has failed
(`Single upsets`_), the offer is kept as it stood, from the cycle in which ``RECEIVE_STATE`` is
raised until the session ends.

The sequencer reports a taken choice from a flop, in the cycle after the beat 0 that carried it.
The receive checker keeps a copy of the choice it offered, one cycle behind, which is the choice
the sequencer holds, and applies the report to that copy as it stood in the cycle the beat left.
A taken selective NAK leaves the queue, a taken go-back NAK is no longer pending, and the NAK
history moves. The result is the same as if the take had been seen in the cycle the beat left. A
NAK of the same number queued in that cycle stays queued, a go-back NAK raised in that cycle stays
pending, and a retrain or session end in that cycle leaves the history clear. The NAK retry
timer, the go-back-sent flag and the marks do not depend on the take. Only two things trail the
beat by more than one cycle:

* The ``nak_sent`` and ``goback_sent`` events of a taken NAK come two cycles after its beat 0.
* The choice placed by the sequencer can repeat the one just taken until three cycles after its
  beat. For example, a selective NAK of 12 that leaves with beat 0 in cycle 100 was offered in
  cycle 99. It is reported in cycle 101 and leaves the queue at the end of cycle 101. Cycle 103 is
  the first that offers the next choice, and the sequencer places it from cycle 104. The next
  beat 0 leaves in cycle 108 at the earliest, because a flit has eight beats.

Reports must therefore be at least four cycles apart, which the eight beats of a flit ensure and
the receive checker's bound checker asserts.

Transmitter rules
~~~~~~~~~~~~~~~~~

For a received ACK or NAK number ``x``, let ``d = (x - A) mod 1024`` and ``o = N - A``.

================================================  ===============================================================
Event                                             Transmitter action
================================================  ===============================================================
ACK ``x`` with ``d < o``                          free every flit up to ``x`` (``A = x + 1``), restart the replay
                                                  timer, clear the replay count
ACK ``x = A - 1``                                 nothing
ACK ``x`` at or after ``N``                       protocol error, counted, otherwise ignored
selective NAK ``x`` with ``d < o``                queue ``x`` for one replay unless it is queued or recently
                                                  replayed. Nothing is freed
go-back NAK ``x`` with ``d < o``                  free every flit before ``x``, replay ``x .. N-1`` in order, drop
                                                  queued selective replays that it covers. A repeat for the
                                                  go-back in progress (same ``x``) is ignored
any other ACK or NAK                              ignored and counted
replay timer expires with flits outstanding       go-back replay from ``A``, drop every queued selective replay,
                                                  counted as a replay time-out
replays of flit ``A`` reach ``LIMITS.ESCALATE``   ask the link manager to retrain. Ignored repeats do not count
fourth escalation in a row with no flit freed     fatal error ``REPLAY_STUCK``
================================================  ===============================================================

The replay timer (``REPLAY_TIMER.REPLAY``, 1,024 cycles by default) runs while the link is up
and flits are outstanding, and restarts on an ACK that frees flits and on every go-back start. At
every flit boundary the transmitter sends, in this order: the next flit of a go-back replay, a
queued selective replay, a new payload flit (if ``N - A < 64``), or an idle flit. Replayed flits
get fresh link control and FEC, and the stored CRC of their first transmission corrected for the
new link control (see `CRC`_). A retry slot is freed only by an ACK, a go-back NAK, or the
far end's expected number at link-up, and it is never rewritten while a replay of it is being
read. A new payload flit waits while its slot is still being read.

These details were settled with the protocol model and the design:

* Ignored and counted (``IGNORED``): a selective NAK outside ``A .. N-1``, one for a flit that is
  queued, recently replayed or covered by the go-back in progress, a repeat of the go-back in
  progress (same starting number), and any other ACK or NAK outside the window. An ACK of
  ``A - 1`` is not counted. An ACK at or after ``N`` in the half-range sense is a protocol error.
* A go-back replays up to the current ``N``, so a flit whose write was under way at the NAK is
  included. An ACK that frees past the go-back's next number moves that number to ``A``, and the
  go-back ends when it reaches ``N``. Queued selective replays of freed flits are dropped.
* No new payload flit starts from the cycle after a go-back starts until it ends. The retry
  buffer shows a replay to the sequencer only once it has read the flit's first word, a few
  cycles after a go-back starts or an ACK moves it on, and a flit boundary that falls in that
  gap gets an idle flit. For example, with 548 next when a go-back from 500 starts, an ACK of
  531 that arrives while 515 is sent moves the go-back to 532. Then 532 to 547 go out before new
  flit 548, behind an idle flit if the next boundary comes before 532 is shown. A queued
  selective replay is sent from the first boundary at which it is shown, so a new flit can still
  go ahead of it in that gap.
* The replay count of ``A`` goes up once for every go-back started by a NAK or the timer, and for
  every selective replay of ``A``. The go-back at link-up does not count. The count is cleared
  by an ACK that frees flits, a retrain and a session end, and stops at 15. A go-back NAK that
  moves ``A`` does not clear the count. The escalation pulse comes once for each time the count
  reaches ``LIMITS.ESCALATE``, and the replay that brings it there is still sent. The pulse
  reaches the link manager in the cycle after the sequencer takes the last beat of that
  selective replay, or of the first flit of that go-back, so the flit has started on the lanes
  when the retrain begins, and is sent whole. The pulse comes never later than 128 cycles after
  the cycle in which the count reached the limit. A retrain or session end while the pulse waits
  drops it, and a count that reaches the limit again in that time, after an ACK, joins it.
* Every replay start marks its flit with the time, for the "recently replayed" rule. The offered
  selective replay is the lowest queued number from ``A``.
* A retrain clears the go-back, the selective queue, the replay marks and the count, and keeps
  the retry entries, ``A`` and ``N``.
* Because a retrain keeps the retry buffer, a flit that the far end can never accept (a slot
  with an upset that the check bits cannot correct, see `Single upsets`_) would escalate again
  after every retrain. The transmitter therefore counts escalations since ``A`` last moved, for
  any reason (ACK, go-back NAK or the far end's expected number at link-up). The fourth such escalation still asks for the retrain,
  and it also raises ``REPLAY_STUCK``. A session end clears the count. The limit of four is a
  constant of the design, not a register field. With the default limits and timers the link
  fails about four retrain periods after the first escalation.
* At link-up the far end's expected number must lie in ``A .. N``. Otherwise it is a protocol
  error, nothing is freed, and the go-back starts from ``A``.
* Link control that arrives in the cycle of a link-up, retrain or session end is dropped and not
  counted.

Credits
-------

Each class has 128 rows (4 KB) in the far receive buffer. The credit counters in link control
are cumulative counts of granted credit units modulo 32, one unit being 8 rows. At the start of
a session the receiver's counters are zero. It grants the space that is neither held nor
granted, in units of 8 rows, so with an empty buffer it grants 16 units at once (counter 16).
A row is counted when its first dword arrives, aborted messages included, and freed when it is
read out of the buffer into the class's output FIFO. The transmitter adds
``(counter - last counter seen) mod 32`` units to its available rows on every good idle or
payload flit. At most 16 units are ever outstanding, so the difference is unambiguous however
many flits were lost, and replayed flits need no special handling. Both counters restart from
zero at the start of each session and keep running across a retrain. Since a wrong count is
never corrected, the counters are held against single upsets (see `Single upsets`_).

Because grants come in whole units, a class whose traffic stops can hold up to 7 rows that the
receiver has freed but not yet granted, so its transmitter sees between 121 and 128 rows
available on a quiet link. A class whose output is not read holds its rows in the buffer and its
4-row output FIFO, and sends no further row once its grant is used.

A transmitter that sees a counter step of more than 16 units, or one that would take its
available rows above 128, raises a fatal error (``CREDIT_OVERFLOW``). A receiver that receives a
row of a class that has no granted row left raises a fatal error (``BEYOND_CREDIT``).

The packer consumes exactly ``ceil(d/8)`` rows for a message of ``d`` dwords sent, including an
aborted one, and none for a message dropped at ingress.

One class alone waits for its credit to come back over the whole loop: the packer's flit buffer,
both pipelines, the lanes twice, the receive buffer and the next outgoing flit. The 84% figure
above assumes a loop of about 136 cycles, and the measured figure is given in the README
(Measured results).

Link management
---------------

Link states
~~~~~~~~~~~

===========  =====  =====================================================================================
State        Code   What the link does
===========  =====  =====================================================================================
disabled     0      ``CTRL.ENABLE`` is clear. Every lane asserts ``phy_tx_idle``
lock         1      Allowed lanes send blocks and filler. The receive lanes lock
exchange     2      Blocks carry the frozen lane mask. The far end's parameters are read
check        3      Control flits at the chosen width until enough pass the CRC
up           4      Idle and payload flits. Messages flow once the session is confirmed
retrain      5      Blocks and filler on the allowed lanes for two block periods, then lock
failed       6      A fatal error. Blocks and filler until software restarts the link
===========  =====  =====================================================================================

The link manager registers its inputs from the lane, receive and hold buffer units and the
alarms, and takes the configuration and the restart and retrain commands from the registers
unit's flops. Each of its outputs to the other units is a flop or a small decode of flops. The
transmit mode and ``rx_enable`` are loaded from the next state, so they change in the same cycle
as the state. The lanes see the mode and the lane set one cycle later
(see `Alignment blocks and framing`_), and the hold buffer's empty flag reaches the session
rules one cycle late, so a session ends one cycle after the hold buffer has emptied at the
earliest. Nothing else moved by a cycle.

Lock
~~~~

In lock every allowed lane (``CTRL.LANES``) sends blocks and filler. The state moves to exchange
when at least one usable lane is good and either every allowed lane is good or four block
periods (4,100 cycles) have passed since entering lock or since the first usable lane became
good, whichever is later. On that move the advertised mask is frozen as the good logical lanes,
ANDed with ``CTRL.LANES`` and without the lanes marked bad for degrade.

Exchange
~~~~~~~~

Every transmitting lane carries the same parameter block in a block period, and the receiver
takes one of them per period. The first good block of a period (correct marker, CRC-8 and lane
number at the lane's block position) opens a window of 18 cycles, which covers the 16-cycle skew
limit. At the end of the window the receiver takes the block of the lowest-numbered logical lane
that is good at that moment and delivered a good block in the window. Blocks on the other lanes
are neither compared nor used. A period in which no good lane delivered a good block yields no
block, and the next block taken counts as consecutive to the last one. For example, while lane 0
is good, a block altered on lane 2 alone is never used, even when it passes its CRC-8, and a
block altered the same way on all four lanes is taken from lane 0.

A field of the far end's parameter block is used only when two consecutive blocks agree on it.
The lane mask, session flag and expected number are taken together, from two consecutive blocks
that agree on all three and whose state field is exchange, check or up (outside up, a block in
any other state breaks the chain). The state and ready fields are taken from any two consecutive
blocks that agree on them. Everything taken from the far end is forgotten on entering lock,
exchange and up, so an exchange completes only on blocks received in it, and the state and ready
fields are also forgotten on entering check (see `Check and link-up`_). Once the lane mask,
session and expected number are known, the session rule is applied:

* If this side has a session and the far end has none, the far end was reset. This side ends its
  session (see `Sessions`_) and goes on.
* If this side has no session and the far end has one, this side stays in exchange until the far
  end advertises none. The far end loses lock on the restarted blocks, retrains, sees no session
  here and ends its own.
* Otherwise the side goes on.

Going on means that the width and lane sets are chosen and the side moves to check. The
training time-out (``TRAIN_TIMEOUT``, 16,384 cycles by default) runs from entering exchange
through check and returns the side to lock. A side in exchange also returns to lock when a
frozen lane is marked for degrade or when no frozen lane is good any more. The loss of only some
frozen lanes does not end the exchange, because a far end that completes its exchange first
idles every lane outside its transmit set as it enters check, and the PHY can drop signal detect
on those lanes at once. A frozen lane that is really lost and needed is caught in check, where
the loss of an active receive lane returns to lock.

The design also accepts check and up blocks here, so that a side that enters exchange just
after the far end left it is not held until its time-out. The protocol model was checked both
with this rule and with exchange completing only on a block that shows exchange (see
:doc:`protocol_model`). Both pass once lock lasts longer than the channel latency. Here a side
spends at least a block period less the 16-cycle skew limit in exchange, because the two blocks
that complete it were sent at least a block period apart and both received in it, so nothing
sent before the side entered lock reaches it in check or up.

Lane choice
~~~~~~~~~~~

Each direction takes its lanes from the mask of the receiver at its far end. The width of a mask
is 4 when all four lanes are good, 2 when lanes 0-1 or lanes 2-3 are both good, 1 when any lane
is good, and 0 otherwise. The link width ``W`` is the smaller of the two masks' widths, so the
link is symmetric. Within a mask the lanes at width ``W`` are all four at x4, lanes 0-1 if both
are good and otherwise lanes 2-3 at x2, and the lowest good lane at x1. The transmit lanes come
from the far end's mask and the receive lanes from this side's own frozen mask. Both sides use
the same two masks, so they agree. A width of 0 keeps the side in exchange.

A side never sends on a lane outside its own ``CTRL.LANES``, so a transmit lane outside them also
keeps it in exchange. The far receiver locks only on lanes that this side sends on, and its mask
can name such a lane only while the lane is still locked from before this side's ``CTRL.LANES``
last took effect. The side waits for a mask without it (see `Progress of training`_).

Example: the wiring is reversed and the path from A's transmit lane 0 dies. B's receiver sees
logical lane 0 unlocked and advertises lanes 1-3. A advertises all four. The width is 2. A
transmits on its lanes 2-3 (from B's mask) and receives on B's lanes 0-1 (from its own mask),
and B does the reverse.

Unused lanes assert ``phy_tx_idle`` from check on.

Check and link-up
~~~~~~~~~~~~~~~~~

In check the transmitter sends control flits at the chosen width, and the receiver counts good
control flits in a row (a bad flit restarts the count). After ``LIMITS.CHECK_PASS`` of them the
side's own check has passed and its blocks carry ``ready``. A side goes up when its own check has
passed and the far end's blocks report ready or the up state, or when it receives a good idle or
payload flit, which only an up side sends.

A side in check returns to lock when the far end's blocks show lock, retrain, disabled or
failed. A block that shows exchange does not end the check. The far end's state and ready fields
are forgotten on entering check, so only two consecutive blocks received in check can end it or
report ready. A state agreed before check can be out of date. For example, B locks late and A
waits in exchange, receiving B's lock blocks, which agree. B then spends one block period in
exchange, and A completes its exchange on B's one exchange block and the check block after it.
Neither of the last two pairs agrees on the state, so without this rule A would still read B's
state as lock and leave check at once.

At link-up the transmitter frees every flit before the far end's advertised expected number
(taken from its blocks in exchange or check) and starts a go-back replay from it. While up, the
far end's advertised number and session flag are ignored.

Progress of training
~~~~~~~~~~~~~~~~~~~~

When the channel delivers a fixed set of lanes in each direction, ``CTRL.LANES`` stays as it is
and no block is altered, training ends with both sides up, whatever the two receive masks and the
two ends' ``CTRL.LANES`` are, as long as each direction delivers a lane that both ends'
``CTRL.LANES`` allow. A transmitter sends only on lanes that its ``CTRL.LANES`` allows: on all of
them in lock, exchange, retrain and failed, and in check and up on the lanes that the far mask
gives at width ``W``, which lie within the far receiver's frozen mask and are exactly its active
receive lanes. A receiver therefore locks only on lanes that the far end sends on in lock,
exchange, retrain and failed, except for lanes still locked from before the far end's
``CTRL.LANES`` last took effect. Those get no further block, unlock within ``LIMITS.LOCK_MISS``
block periods and never lock again, so they can spoil only the tries that freeze them. From then
on a side in exchange never loses every frozen lane, a side in check never loses an active
receive lane, and neither returns to lock before its time-out.

An exchange completes only on two consecutive blocks received in it. The later one left the far
end at least a block period, less the channel latency, after this side entered exchange, and the
far end was then in exchange, check or up. A far end in exchange completes its own exchange on
this side's exchange and check blocks. A far end in check stays there, because this side sends
no lock block from exchange on, and two lock blocks that reached the far end before it sent that
block would already have ended its check. So both sides check together, at the same width and on
the lanes that the other sends on, both checks pass and both sides go up.

If the loss of any frozen lane ended the exchange, receive masks of different widths could make
the two sides cycle for ever. For example, B receives lanes 0-2 and A receives all four, so the
width is 2. A completes its exchange first and checks on lanes 0-1, with lanes 2-3 idle. B is
still in exchange, loses its frozen lanes 2-3 at once and returns to lock, A leaves check on B's
lock blocks, and the same happens at the next attempt.

If a side could send outside its ``CTRL.LANES`` in check and up, lock could freeze a lane that
the far end drives in no other state, and the two sides could cycle for ever. For example, A
allows every lane and B lanes 1-2, over a channel that delivers all four. The link comes up at
x1 with B sending on lane 0, which A's mask still named from before B's ``CTRL.LANES`` took
effect, and A is then restarted. Lane 0 is still locked from B's last blocks when A's lock ends,
so A freezes lanes 0-2 and checks on lane 0, which B, still in exchange, does not drive. A loses
lane 0 and returns to lock, and B's check, on lane 0, relocks it just in time for A to freeze it
again.

If an exchange could complete on blocks read in lock, two sides whose locks both wait out the
four block periods could take turns in check for ever. For example, the channel delivers only
lanes 2-3 each way, and A is in check while B is in lock. B reads A's check blocks, and A returns
to lock on B's lock blocks. B's lock then ends with A's mask already known, B goes straight
through exchange to check while A is in lock, and the roles change at every turn.

The protocol model checks training for every pair of receive masks, and for every pair of
``CTRL.LANES`` with a restart (:doc:`protocol_model`).

Lock can still freeze a narrower mask than the channel gives, when the far end idles lanes in
check or up while this side waits out its four block periods. The link then comes up at that
width, which both sides agree on, until the next retrain.

Lane sets that differ
~~~~~~~~~~~~~~~~~~~~~

The two sides normally choose the same lanes, because they use the same two masks. They can
differ when one side has taken a wrong mask, for example from two agreeing blocks that were
altered on every lane and still pass their CRC-8. Each side then checks with its own lane sets,
its control flits reach the far receiver at the wrong width or on the wrong lanes and fail the
FEC or the CRC, and neither check passes. The lane sets are not chosen again in check, and a far
end in check does not end a check. The lanes end it instead.

At least one side has active receive lanes that the other side does not transmit on (the wider
side, when the widths differ). Those lanes carry no blocks, because a side in check idles every
lane outside its transmit set. They unlock after ``LIMITS.LOCK_MISS`` missed blocks (at once, if
the PHY drops signal detect on an idle lane), and the loss of an active lane returns this first
side to lock. Two of its lock blocks, received in check, return the other side to lock as well.
The other side moves on to exchange in the next cycle, because its own lanes are still good, and
from then on sends blocks on every allowed lane. The lost lanes relock on them, and the first
side moves to exchange with every allowed lane good. Both sides then choose their lanes again
from the true masks. The training time-out ends a check that nothing else ends first.

The first side's relock races the four block periods after which lock moves on without every
allowed lane. Up to two block periods pass before the other side has two lock blocks, and up to
two more before the lost lanes have received two blocks, so the lanes can miss the 4,100 cycles.
The first side then freezes a narrower mask and the link comes up at the narrower width, which
both sides agree on, until the next retrain.

Example: A and B leave reset together, A enters exchange first, and two altered blocks on all
lanes then tell A that B receives only lanes 0-1. A checks at x2 on lanes 0-1 and B at x4. Lanes
2-3 carry no blocks from A, so B unlocks them after four missed blocks and returns to lock. About
two block periods later A has seen two of B's lock blocks and goes through lock to exchange, and
B's lanes 2-3 relock on A's blocks just inside B's four block periods in lock. Both sides check
at x4 and come up.

Retrain
~~~~~~~

A side that is up retrains on replay escalation, on loss of lock, signal detect or receive valid
on an active lane, on a degrade decision, when the far end's blocks (two agreeing, received
while up) show lock, exchange, retrain, disabled or failed, or on ``CTRL.RETRAIN``. The retrain
state lasts two block periods (2,050 cycles) and then the side enters lock. Every entry to
retrain, and every fall back from exchange or check to lock, drops the held flits beyond the
gap and clears the NAK state. A side in check that loses an active lane returns to
lock. A retrain keeps the retry buffer, the sequence numbers, the credit counters and the
released and contiguous held flits, drops held flits beyond the first gap, clears the NAK marks
and sets ``H = E``. It resumes with the go-back replay at link-up, so no message is lost or
duplicated.

Degrade
~~~~~~~

The receiver counts, per logical lane, the bytes corrected in flits that passed the CRC plus
eight for each block error (a block error is counted only while the lane is locked, so a lane
that stops receiving blocks adds ``LIMITS.LOCK_MISS`` of them before it unlocks), over a window of ``DEGRADE_WINDOW`` cycles (65,536 by default).
When a lane's count exceeds ``DEGRADE_THRESHOLD`` (2,048 by default) within one window, the lane
is marked bad and the link retrains without it. The counts restart at the end of every window,
and at most one lane is marked per cycle. Marks are cleared by a link restart or by disabling
the link. At a random bit error rate of 1e-4 a lane carries about 0.05 corrected
bytes per flit at x4, or about 420 per default window, so the default does not trip. Corrections
in flits that fail the CRC are not counted, because a lane that delivers noise makes the
decoder miscorrect bytes on the healthy lanes too.

Sessions
~~~~~~~~

A session begins at the first link-up after either side's reset or restart. Each side advertises
in its blocks whether it has a session. The flags are compared only in exchange, against the
session this side had when training began.

In a new session a side sends only idle flits and accepts no message at its ports until it has
received a good idle or payload flit from the far end, which confirms the session. Until then an
error that sends both sides back to exchange finds one side with a session and the other
without, and the side with the session ends it, but it has accepted nothing, so nothing is lost.

A side ends its session when it finds that the far end was reset, on ``CTRL.RESTART``, and on a
fatal error followed by a restart. A restart, or setting ``CTRL.ENABLE`` again, holds the side in
lock until the session has ended. The side waits until its hold buffer has released its
contiguous flits and reception has been off for 31 cycles (so that no flit is still in the
receive pipeline), then in one step discards and counts the retry buffer, discards the packer's flit buffers
and any partial message (draining its source to ``TLAST``), drops the partial messages at the
unpacker, and restarts ``A``, ``N``, ``E``, ``H``, ``R`` and the credit counters at zero. The
unpacker first decodes the beats it has already taken. A flit whose release stopped before its
last beat (see `Single upsets`_) is dropped there, with the messages open in it, so the new
session starts on a flit boundary, and it counts in ``RECEIVE_DISCARDED`` (`Flits lost to a
receive-side stop`_). The side's blocks show no session from that cycle on.
Complete messages already in the receive buffer are still delivered. A session that has been confirmed stays confirmed across a retrain, so the
ports keep accepting messages while the link retrains.

Errors
------

==================================================  ========================================================
Error                                               What the block does
==================================================  ========================================================
uncorrectable codeword or CRC failure               the flit is bad (receiver rules), counted per link and lane
duplicate payload flit                              data dropped, link control used, counted
hold buffer overflow                                flit dropped, one go-back NAK per ``E``, counted
ACK or NAK outside the window                       ignored, counted
ACK at or after ``N``                               protocol error, counted, interrupt cause
far expected number outside ``A .. N`` at link-up   protocol error, counted, interrupt cause
reserved flit type with a good CRC                  protocol error, handled as a bad flit
replay escalation                                   retrain, counted, interrupt cause
message shorter than 8 bytes at ingress             dropped before sending, counted, interrupt cause
ingress length or ``TKEEP`` violation               message aborted, counted, interrupt cause
bad length or malformed directory from the far end  fatal: failed state, interrupt, no bad message delivered
continuation with no open message                   fatal
row beyond the granted credit                       fatal
credit counter step above 16 units                  fatal
receive state and hold buffer disagree              fatal
fourth escalation without a flit freed              fatal
transmit window ``N - A`` above 64                  fatal, also counted once as a protocol error
parity error on a packer beat at the CRC input      fatal, the flit and its retry slot get a wrong CRC
uncorrectable row in the receive buffer or FIFO     fatal, the row and its class's output held until ``rst_n``
unpacker data or word write fails its parity        fatal, see `Unpacker data parity`_
uncorrectable beat read from the hold buffer RAM    release stopped, fatal through the receive state check
released flit fails the release check               fatal, nothing of the flit or later flits delivered, counted
parser directory or plan fails its parity           fatal, nothing of the flit or later flits delivered, counted
block error                                         counted per lane, adds to the degrade count
far-end reset                                       session ended, retry buffer counted, interrupt cause
==================================================  ========================================================

On a fatal error the link enters the failed state, ``FATAL_CAUSE`` records the cause and the
interrupt cause is set. A flit whose directory breaks the decoding rules is rejected whole
before any of its data, so no message that ends in it is delivered, and every message still
open is discarded. Messages committed in earlier flits are still delivered. The unpacker stops
in the same way on every receive-side cause of the block, not only its own. From the cycle after
the cause it discards every open message and every beat it takes, until the session ends. A
message that ended in a beat decoded before that cycle is whole and is delivered once its flit
has passed the release check (see `Release check`_). The causes are
``BAD_LENGTH`` for a message that ends with fewer than 2 dwords or grows past 128 (an aborted
message past 128 dwords included), ``NO_MESSAGE`` for a flit with no open segment and no start
record, ``MALFORMED`` for every other decoding error, the two credit causes above, and
``RECEIVE_STATE`` when the receiver's ``E``, ``H`` and held numbers and the hold buffer's ``R``
and stored slots no longer agree, ``REPLAY_STUCK`` for the escalation limit of the transmitter
rules, ``TRANSMIT_STATE`` when ``N - A`` exceeds 64 or a packer beat fails its parity check at
the CRC input (`Single upsets`_), and ``RECEIVE_STATE`` also when the receive message buffer
reads a row that it cannot correct or an output FIFO row cannot be corrected, a beat is lost in the hold buffer RAM, a released flit
fails the release check, a parser directory or plan fails its parity (`Single upsets`_) or the
unpacker's data fails its parity (`Unpacker data parity`_). Like the other causes, the last two are
kept until the session ends. A fatal error while a restart is pending or while disabled does not
fail the link, but its cause still shows in ``FATAL_CAUSE``. The unpacker still stops on the
receive-side ones until the next session end. Software restarts the link with ``CTRL.RESTART``,
which also clears ``FATAL_CAUSE``.

The receive-side causes are those after which the unpacker's input or its own state can no
longer be trusted:

===============================  =================================================================
Cause                            Why the unpacker stops
===============================  =================================================================
``BAD_LENGTH``                   the far end's framing is broken, so the rest of the flit and the
                                 open messages cannot be split correctly
``MALFORMED``                    the directory cannot be decoded, so later segments have no plan
``NO_MESSAGE``                   the segment belongs to no message, so the far end's framing and
                                 ours disagree
``BEYOND_CREDIT``                the far end sent rows it had no credit for, so the receive buffer
                                 cannot hold them
``CREDIT_OVERFLOW``              the credit counters disagree with the far end's, so further rows
                                 may overrun the buffer
``RECEIVE_STATE``                the receive state, the hold buffer, a released flit, a buffer row
                                 or the unpacker's data is corrupt, so later beats may be missing,
                                 repeated or wrong
===============================  =================================================================

``TRANSMIT_STATE`` and ``REPLAY_STUCK`` concern only the transmitter (its window, its retry
buffer and its CRC input). The receive path is sound after them, and the flits that the hold
buffer still releases may already be acknowledged, so the unpacker keeps decoding and
delivering them until the session ends. The failed state stops reception, so only the flits
that were already accepted are released. For example, with a class output held not ready when
``REPLAY_STUCK`` is raised, the messages of the acknowledged flits waiting behind it are
delivered once the output is read again, also after ``CTRL.RESTART``.

At the session end every flit below ``E`` has been released and decoded (see `Sessions`_). A
message that ended in one of them is delivered. A message still open there ends in a flit at or
above ``E``, which was never acknowledged, and a flit held behind a gap is dropped
unacknowledged as well. The far end counts those flits in ``RETRY_DISCARDED``. Every message is
therefore delivered exactly once or is in a flit that a session end counts. A flit that the
receiver accepted but whose ACK never reached the far end is delivered and also counted, so the
count can exceed the loss.

Flits lost to a receive-side stop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After a receive-side cause the unpacker drops what it takes until the session end. Those flits
were accepted by the receiver and may already be acknowledged, so the far end does not count
them in ``RETRY_DISCARDED``. The receiver counts them itself in ``RECEIVE_DISCARDED``.

The unpacker keeps the number of payload flits whose beat 0 it has taken from the release port
and whose release check has not passed yet. While decoding runs, that is at most two flits, the
one being judged and the next one, whose first beats can be taken in the two cycles before the
verdict. In the first cycle in which the unpacker is stopped, the number is counted and set to
zero, and while the unpacker stays stopped it remains zero, every verdict is ignored, and each
flit counts one in the cycle its beat 0 is taken. A session restart without a stop counts the
number as well, which can then only be a flit whose release stopped before its last beat. The
unpacker puts the count on its events output through a flop, and the registers take the events
through one more, so ``RECEIVE_DISCARDED`` adds it two cycles after the cycle in which it is
counted. No path runs from the release port to the events output.

A flit that has passed can still have beats or a piece in the walker, which runs up to four
beats and a window behind the release port. The stop drops them as well, so the first stopped
cycle also counts one when the release check's judge tag is one ahead of the oldest flit tag in
the walker. That tag is the output register's while it holds a piece and the walk tag otherwise.
The walker is never two flits away from the judge tag, so the 2-bit tags compare without
ambiguity. We do not let the walker finish the flit after the stop, because that would add a
term to its window logic.

A released flit therefore counts once, exactly when one of these holds:

* it fails the release check,
* its beat 0 was taken before the stop and it had not passed when the unpacker stopped, also
  when it passes later and the messages that ended in its beats decoded before the stop are
  delivered,
* it passed before the stop, and the walker still held it in the first stopped cycle,
* its beat 0 is taken while the unpacker is stopped, up to the session restart,
* its release stopped before its last beat, with or without a stop.

A flit that passed the release check before the first stopped cycle and that the walker had
finished does not count, and neither does a flit that never left the hold buffer. Messages are
not counted. A message open at the stop is lost with the flit that would have ended it, which
counts if it was released. The transmit-side causes do not stop the unpacker, so they count
nothing. Messages of passed flits that wait behind a row the receive buffer cannot correct are
not counted either, because that class is held until ``rst_n``, which clears the counter. The
count, the flag that marks the first stopped cycle and the events flop keep one copy, like the
register counters, and an upset of them changes only the statistic.

For example, flits 40 to 44 are released back to back, and flit 41 fails the check. Its beat 7 is
taken in cycle 100, the verdict fails in cycle 102 and the unpacker is stopped from cycle 103.
Flit 42's beat 0 was taken in cycle 101, so cycle 103 counts 2 (flits 41 and 42), which
``RECEIVE_DISCARDED`` adds in cycle 105. Flits 43 and 44 count one each when their beats 0 are
taken in cycles 109 and 117. ``RECEIVE_DISCARDED`` grows by 4, and every message that ended in
flit 40 or earlier is delivered. When a beat of flit 5 is
lost in the hold buffer RAM after its beats 0 to 2 have left, flit 5 counts one at the stop, and
the flits held behind it are dropped in the hold buffer without a count.

With 16-byte messages on class 0 alone the walker runs three beats behind the release port. If
a receive-side cause stops the unpacker in the cycle after flit 15 passes, the walker is on beat
5 of flit 15 and beat 0 of flit 16 has been taken. The first stopped cycle counts 2 (flits 15 and
16), and the messages that end in beats 5 to 7 of flit 15 are lost with them. A flit counted
because the walker still held it may have only a piece left that ends no message, so the count
can exceed the loss by one flit. After a failed verdict the walker term never counts, because the
walker has finished every passed flit before the next verdict.

Bad flits per lane
~~~~~~~~~~~~~~~~~~

Besides the link-wide ``UNCORRECTABLE`` and ``CRC_ERRORS`` counters, the receiver counts bad
flits per logical lane (``LANE_UNCORRECTABLE0-3``). An uncorrectable codeword cannot be located,
so the charge comes from what the decoder did locate in the same flit. A flit that is rejected by
the receiver because it has an uncorrectable codeword or fails the CRC after correction adds one
to the count of every active lane on which the FEC decoder corrected at least one byte in that
flit. A rejected flit with no corrected byte is charged to no lane and is counted only by the
link-wide counters.

A lane is charged at most once per flit, however many of its bytes were corrected, and one flit
charges at most three lanes because each codeword has at most one corrected byte. The lanes are
logical lane numbers after reversal, as for ``LANE_CORRECTED``: flit byte ``k`` was received on
active slot ``k mod W``, and the slot's logical lane is the one in ``STATUS.RX_MAP``.

Bad flits are counted under the same condition as ``UNCORRECTABLE`` and ``CRC_ERRORS``, which is
every flit slot judged in the check or up state. Flits dropped without a verdict (see `Receiver
rules`_) are not counted. The type field of a bad flit cannot be trusted, so payload, idle and
control flits and filler slots all count alike. A reserved flit type with a good CRC is a
protocol error rather than a rejected flit in this sense, and is charged to no lane. A per-lane
count goes up in the same cycle as the link-wide counter of its flit.

For example, at x4 lane bytes ``j`` to ``j + 3`` of lane 2 are flit bytes ``4j + 2``,
``4j + 6``, ``4j + 10`` and ``4j + 14``. A 4-byte burst there puts two errors into one codeword
(``4j + 2`` and ``4j + 14`` are 12 apart) and one error into each of the other two, and those
two are located and corrected on lane 2. With ``j = 5`` and error values of ``0x01`` the burst
hits flit bytes 22, 26, 30 and 34. Codeword 1 (bytes 22 and 34) is uncorrectable, bytes 26 and
30 are corrected, and the flit adds one to ``UNCORRECTABLE`` and to ``LANE_UNCORRECTABLE2`` and
to no other lane. Had the syndromes of codeword 1 pointed at a valid position instead, that byte
would have been miscorrected, the CRC would have rejected the flit (``CRC_ERRORS``), and the
lane of the miscorrected byte would have been charged as well as lane 2.

Two errors in one codeword and nothing else are charged to no lane when the codeword is found
uncorrectable. Errors of ``0x01`` in flit bytes 0 and 3 (codeword 0, lanes 0 and 3 at x4) do
this, and the flit adds one to ``UNCORRECTABLE`` only. When the single-error locator does find
a position, the decoder miscorrects that byte and the CRC rejects the flit, which is then
charged to the lane of that position. Errors of ``0x03`` in byte 0 and ``0x05`` in byte 3 point
the locator at flit byte 6, so the flit adds one to ``CRC_ERRORS`` and to
``LANE_UNCORRECTABLE2``, although lanes 0 and 3 carried the errors.

Note that a miscorrection charges the lane of the byte that the decoder changed, which need not
be a lane that carried an error. A single flit's charge therefore does not identify the faulty
lane. Over many flits the counts point at a noisy lane, but a lane that delivers noise also
charges healthy lanes through miscorrections, which is why the degrade count leaves bad flits
out.

Single upsets
-------------

The buyer's chip runs where single upsets in flops and SRAM are routine, so the framing state of
both pipelines is rebuilt from the data at every flit, and state that cannot be rebuilt is
cross-checked and reported. The rules below say what one upset in a register costs. Most were
shown by forcing the register for one cycle in the unit tests named in the verification plan,
and a rule that was only read from the RTL says so.

On the transmit side the lanes start a flit slot only with a beat marked first. A beat without
the mark at a slot start, or outside a slot, is dropped. If the next beat of a slot is missing, or
is itself a first beat, the rest of the slot is sent as filler, so the far end judges the flit bad
and it is replayed. The sequencer sets its count of beats owed to the lanes to seven whenever a
first beat leaves, clears it whenever no flit is in flight and never lets it go below zero. Its
output buffer empties itself if its pointers claim more than eight beats. Its offer and first
flag are loaded from the pointers in every cycle, so an upset of either is gone a cycle later and
costs at most the slot it falls in. The pace of the slot on the lanes is taken again at every
first beat. By reading the RTL (no test injects it), an upset of the pace mistimes the next
decision only. A decision that comes too early overfills the output buffer, which then empties
itself. The far end rejects the broken slots, and the payload flits among them are replayed. On
every retrain pulse, once the flit on the lanes has finished, the sequencer drops the output
buffer and the flit being fetched. A packer flit is still written to the retry buffer whole and
goes out with the go-back at link-up, so the rules on sequence numbers and the retry buffer
across a retrain still hold.

The sequencer's copies of the link manager's mode and width are voted (``u_mode_seen`` and
``u_width_seen``, see the vote below). Their copies are loaded in every cycle, in reset as well, so
the vote keeps the timing of the single flop it replaced and has no reset value. With one flop, a
wrong mode at a decision or between a decision and its slot start chooses a control flit or
discards the flit already chosen, which costs one slot. In the cycle before a slot start it also
overfills the output buffer at x4, x2 and x1, and a width read as x4 at the start of an x1 slot
does the same. The copy of ``retrain`` keeps one flop, because one wrong cycle of it costs at most
one slot (run with idle flits at every cycle of a slot, at each width). A false retrain flushes the
output buffer once the flit on the lanes is done, or cuts that flit short, and the far end rejects
the broken slot. By reading the RTL, a new flit that is flushed is already in the retry buffer, so
it is replayed when the far end NAKs its number. A flushed replay is not reported to the replay
controller, so only a later NAK or the replay timer sends it again. Neither case was run. A lost
retrain pulse costs nothing in the unit test, because the mode leaves FLITS in the same cycle and
the chosen flit is discarded.

The transmitter keeps ``A`` and ``N`` in three copies each. Every cycle each copy is loaded from
the majority of the three, so an upset of one copy never shows and is gone a cycle later. Only
upsets of two copies of one bit in the same cycle can break the window. The transmitter treats
``N - A`` above 64 as a full retry buffer, counts the broken window once as a protocol error and
raises the fatal error ``TRANSMIT_STATE``, because an ``N`` that has moved cannot be repaired
without a session end. Software restarts the link with ``CTRL.RESTART``.
An escalation that waits for its replay (see `Transmitter rules`_) is kept in a vote register
as well, with its age. One copy forced idle while an escalation waits, or forced to a wait at its
bound while none does, changes nothing in the unit test. By reading the RTL, with one flop such
an upset would drop the escalation, which does not come again while the count stays at the
limit, or retrain a link that is up.

At the session end ``RETRY_DISCARDED`` counts the flits that the retry buffer holds. While the
window is whole that is ``N - A``. A broken window says nothing about them, so the transmitter
also keeps a count of the flits written and not yet freed, which follows the window's own moves
(written last beats, ACKs, go-back NAKs and link-up) but not an upset. The count is taken a cycle
late to keep it off the link-control path, and it saturates at 64. After two copies of ``N``
move, ``A`` is still right, so every free is counted exactly. After two copies of ``A`` move,
the first ACK, go-back NAK or link-up sets ``A`` from the far end's number and makes the window
whole again. For example, when ``N`` moves 100 on with three flits outstanding and one of them
is acknowledged before the restart, ``RETRY_DISCARDED`` counts 2. Only upsets of both ``A`` and
``N`` can make the count wrong, and it never exceeds 64.

A retry slot keeps the CRC of the flit's first transmission (see `CRC`_), and the CRC field is the
only part of the slot that a replay does not take as stored. The retry RAM keeps check bits
(see `Check bits in the RAMs`_), so a single upset per 64-bit group of a slot is corrected on
every replay read and the replay is accepted. A flipped bit in the buffers between the RAM and
the lanes fails the CRC at the far end, which NAKs the flit again, so it costs one replay. Two
upsets in one group of a slot are replayed as read and fail every replay of that flit, and after
four escalations without a flit freed the transmitter raises ``REPLAY_STUCK`` (see `Transmitter
rules`_). The session then ends at the restart and the flits not yet acknowledged are lost and
counted, but no corrupted flit is delivered. The sequencer hands the CRC to the retry buffer
three cycles after the flit's last beat. The retry buffer keeps the slot's last word in a
register of its own until then and writes it whole, with the CRC in place and its check bits
computed over it, and a replay's read of that word waits for the write.

On the receive side the FEC decoder takes flit framing from the aligner's first and last marks.
Its beat count restarts at every last beat, and a flit whose count disagrees with the marks is
reported uncorrectable, so the receiver drops it and the replay recovers it. The count is voted
(see below), so this check matters for misframed input and for upsets of two copies. Such an
upset between two flits costs the next flit. The decoder's read side returns to beat 0 while no
half of its flit buffer is ready, and to the ready half when its own is empty. A lane lock in its
spare state code goes back to search.

The small receive-side registers that cannot be rebuilt from the data, and whose upset would
corrupt a flit or stop the link, are voted. Each is kept in three copies (``um_vote_reg``), the
output is the majority of the copies, and every copy is loaded in every cycle with the new value
or with the vote. One upset in a copy therefore never shows at the output and is gone a cycle
later. Only flags, counts, pointers, sequence numbers and the received link control are voted,
never data, directories or slot arrays. The vote adds an AND-OR of two levels after each of these flops.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Unit
     - Voted registers
     - Effect of an upset without the vote
   * - FEC decoder
     - write half, write beat count, the half tags of the syndrome and locator stages, and the
       read state of the flit buffer (read half, read beat and the two ready flags)
     - A flit is written over the one being read, or two flits swap beats, under good verdicts.
       At x4 both halves are ready about a quarter of the time. A count out of step costs one
       flit and a replay.
   * - Receive checker
     - kind and sequence number of the link control offered to the sequencer, their copy one
       cycle behind and the choice kept from it for the sequencer's taken report, the NAK
       history, and the stream flags and number (``stream_active``, ``stream_write``,
       ``stream_seq``)
     - An ACK names flits that never arrived. The far end frees them and ignores later NAKs,
       and the link retrains until software restarts it. A flipped kept choice drops a queued
       NAK or go-back, leaves a sent one queued to go out again, or counts a NAK that was never
       sent, and a flipped history sends an ACK in place of a queued NAK. A flipped stream flag
       takes or writes the beats of one flit as another's, and a flipped stream number files
       them in another slot.
   * - Receive checker, received link control
     - the result flags in V0 (valid, judge, link up), the flit type and the four link-control
       bytes in V0, and the link control with its valid bit that goes to the replay controller
       and the credit manager (``u_v0_flags``, ``u_v0_control``, ``u_received_lc``)
     - These hold the link control after the CRC check, so a flipped bit is acted on as if the
       far end had sent it. An ACK number moved up, or a NAK read as an ACK, frees flits that
       the far end never received. A dropped NAK waits for a timer. A flipped credit counter
       grants rows that were never freed or raises a false ``CREDIT_OVERFLOW``. A flipped type
       or V0 flag drops the flit's verdict and link control, or judges the last flit again.
   * - Hold buffer
     - output queue count and pointers, the release state (active, stored whole, tail loaded,
       beat), the write state (active, beat count, number), the two flags of a fetch in
       flight, the tags of those fetches (first and last marks, the marks for a beat sent, sent
       from the tail, loaded into the tail, given the write port's directory and read from the
       RAM, and the number, both when issued and when landing), the lost-beat flag, and the
       flag and number that carry a lost beat into the next cycle (``dropping``,
       ``lose_seq``)
     - The output queue misframes every later release until ``rst_n``. The others misframe one
       release or release rows never written. A flipped tail mark sends a stale tail or a RAM
       beat in place of beat 7, or leaves the tail of a flit unloaded, and a flipped number
       sends ``R`` to the wrong flit after a lost beat. A flipped lost-beat flag stops the
       release or lets it go on after a lost beat. A flipped ``dropping`` misframes the release
       in progress and drops every held slot. By reading the RTL (no test flips it), a flipped
       ``lose_seq`` sends ``R`` to the wrong flit after a lost beat, as a flipped tag number
       does.

The received link control is voted in both stages rather than checked with parity. Dropping a
report on a parity error would be made good by the next flit only for the cumulative fields (the
ACK number and the credit counters). A selective or go-back NAK is an event, and it shares the
report's valid bit with the credits at the replay controller and the credit manager, so a
dropped credit field would drop the NAK of the same flit as well. The votes keep the receive
checker's latency, and the report still comes two cycles after the decoder's result. The
flit's sequence number and record count in V0 keep one copy, like the other fields that
file a flit (:doc:`known_issues`).

The steering of the decoder's read side stays, so an upset that hits two copies in one cycle is
still repaired as before. ``R`` is not voted, because the check below compares it with ``E``.
The hold buffer's tail register and its copy of the directory of the flit being written are
data and have one copy.
The sequencer's flop of the taken report is voted too, because a flip in the cycle of a report
would drop one queued NAK or pending go-back NAK, or let one be sent twice. Its copies of the mode
and width are voted as described above.

The link control that this side sends is voted up to the lanes. The choice offered by the
receive checker, the ``E`` it is computed from and the grant counters of the credit manager are
vote registers. The sequencer loads all 32 bits in every cycle into a vote register of its own
and places that into beat 0 in the cycle the lanes take it. The register is there for timing,
because the field multiplexer drives the output port and a path from the input ports through it
left no margin. Like the copies of the mode and width, its copies are loaded in reset as well and
have no reset value. The 32 bits that beat 0 carried are kept in one flop, and their CRC
contribution is computed from it when beat 7 leaves, so the link control drives the field
multiplexer and that flop but none of the CRC rows. An upset of that flop fails the flit's CRC
at the far end, so it costs a replay of a payload flit or the link control of an idle flit,
never a wrong value under a good CRC.

The receive checker compares its own state with the hold buffer's in every cycle, except in the
cycle of a retrain or session end and while a retrain's drop is pending. It requires
``E - R <= 32`` and ``H - E <= 32`` (modulo 1,024). Every slot of a number from ``R`` to
``E - 1`` must hold a flit, stored or being released, and every other slot must hold one exactly
when its number is held. The slot being written is left out. A failure is the fatal error
``RECEIVE_STATE``, because a flit may already be acknowledged that the hold buffer can never
release, and a retrain would not repair that.

``E`` itself is voted (``u_expected``), because the ACK offered to the sequencer is ``E - 1``.
With one copy, the check would see a flipped ``E`` in the cycle of the upset, but the choice
register would already take the ACK of the flipped ``E - 1``, and a flit leaving before the link
fails would carry it. For example, with ``E = 5`` and bit 4 flipped, the ACK of 20 would tell
the far end to free 16 flits that were never received. The check still covers ``H``, the held
numbers, the hold buffer's side and upsets of two copies of ``E``. A held mark set just above
``E`` in the cycle in which the flit at ``E`` is judged moves ``E`` over a number that never
arrived. The check sees the same mark in that cycle and raises ``RECEIVE_STATE`` in the next,
which is the first cycle whose choice of link control would use the moved ``E``. The choice
keeps its offer from then on (`Receiver rules`_), so the ACK of the missing flit is never
offered and the far end frees nothing that the hold buffer will not release. For example, with
``E = 16`` and the mark of 17 set as flit 16 is judged, ``E`` becomes 18 and ``RECEIVE_STATE`` is
raised one cycle later, so every flit sent before the link fails carries a choice made while
``E`` was still 16. The kept offer is fed back through the ACK leg of the choice, so the offer
registers get no load multiplexer behind the NAK search.

The credit counts cannot be rebuilt, because credits travel as steps of cumulative counters.
Every register that takes part in them is therefore held in three copies with a majority vote,
and each copy is reloaded from the vote (or the new value) in every cycle, so a single upset is
outvoted and gone one cycle later. Per class these are the receiver's grant counter and its
granted rows not yet received, the transmitter's available rows and the last counter it saw,
the unpacker's open flag, first row, row and fill position of the message being received, the
receive buffer's committed end and read pointer, and the packer's row consume. The vote adds
one AND-OR level after each of these flops. Two upsets of one register within a cycle are not
covered.

On the transmit side the data is protected from the CRC pipeline's input to the far end's CRC
check, across the retry buffer, on first transmissions and on replays. In front of the CRC
pipeline it carries parity. Every 16-bit group of flit bytes (bytes 0-1, 2-3 and so on) has an
even-parity bit, so a payload dword has two. We chose 16 bits because payload dword 0 starts at
byte 6. A dword therefore spans two 4-byte groups of a beat, and dword 6 (bytes 30 to 33) spans
beats 0 and 1, but every 16-bit group stays inside one beat and inside one dword.

The packer takes the parity of each message beat at its ingress and keeps it beside the data in
the skid slots and in the flit buffer, where the bits move with their dwords through the window
alignment. Each directory record keeps a parity bit, and a patched record's bit is updated by
the change of its class. The record count and the data end share one more bit, which the flit
buffer folds into the header group's parity, so an upset of the data end shows there although
the data end itself is not sent. The sequencer adds the parity of the sequence number it
inserts, keeps the parity beside its packer beat register (``hold_data``) and checks every packer
beat as it enters the CRC pipeline. The link-control and CRC fields are cleared on the way into
the CRC, so upsets there do no harm and are not checked.

A beat that fails the check adds a constant to the CRC pipeline's running value, so its flit
leaves with a wrong CRC and its retry slot keeps that same wrong CRC. The sequencer also raises
the fatal error ``TRANSMIT_STATE``, which is kept until the session ends. The outcome depends on
where the bit flipped.

* In the packer (a skid slot, the flit buffer's data or directory, the record count or the data
  end), the retry slot holds the same corrupted bytes. The first transmission and every replay
  fail the CRC at the far end, which counts the error and NAKs the flit.
* In ``hold_data``, the retry slot holds the good beat, because the slot is written from the
  packer beat before that register. The stored CRC is the spoiled one, so a replay of the good
  bytes is rejected as well. It would only be accepted if the CRC change of the flipped bit
  equalled the added constant, and no column of the CRC pipeline's beat matrix equals it.

Either way the far end never accepts the flit, and the link fails at once. Software restarts
it, and the flits not yet acknowledged are lost and counted. An upset of a parity bit cannot be
told from one of its data and fails the link in the same way. An upset of the CRC pipeline's
poison flag spoils one flit's CRC and ends in ``REPLAY_STUCK``, as an upset of the CRC
accumulator does. Two flipped bits in one 16-bit group are not seen.

The parity travels with the bytes, so it cannot see a good dword or record that the packer puts in
the wrong place. The packer's framing registers are therefore protected as well. The arbiter's
registers that say where the next dword and record go are voted: the buffer being filled, the write
position, the record count, the open flag, class and start of the segment, the offset into each
class's head beat, and the forced class with its flag. So are the flit buffer's plan valid bit and
its send state (the complete flags, the buffer being sent and its beat), since a flipped beat or
buffer sends good beats in the wrong order or from the wrong flit. Each quarter of the output beat
takes the buffer and beat from voted copies of its own, loaded with the send state. The arbiter's
last class, pause timer and time-out flag keep one copy, because an upset there only changes which
class goes next or when a segment pauses. The flag is loaded from the timer in every cycle, so a
flipped flag lasts one cycle. The same holds for the flit buffer's message-end counts, which only
feed the count of messages dropped at a session end.

The plan register of the flit buffer holds each plan for one cycle and is wider (77 bits are read),
so it carries parity instead of a vote. Ten bits are taken from the arbiter's plan as it is
captured: one over the window placement (buffer, offset, first dword count and write start), one
over the dword count written, one over the record base with the patch index and class, one over the
record count with the patch flag and message end, one over the close flag with the data end, one
over the close record count, and one per record. The flit buffer checks them while it executes the
plan. The plan has then already moved dwords or records with matching parity, maybe into the buffer
being sent, so a failing plan sets a flag that flips the parity of group 0 in every beat that the
flit buffer sends until the session ends. The sequencer then spoils every later packer flit and
raises ``TRANSMIT_STATE`` as above. An upset of the flag or of a plan parity bit fails the link in
the same way although the data was good.

The arbiter plans from the framing that each ingress takes from ``TKEEP`` and ``TLAST``, so an
upset there misplaces good data under good parity. A flipped last flag ends a message early and
delivers its tail as a message of its own, a flipped dword count changes a message's length, a
flipped aborted flag drops a good message or delivers an aborted one, and a flipped slot number
sends another beat's data. The port register therefore keeps three parity bits, one over each half
of ``TKEEP`` and one over ``TLAST``, the slot and the session-end flag, and they are checked while
it holds a beat. Each skid entry keeps one parity bit over its last and aborted flags, dword count
and slot, checked in every cycle while the entry is valid, and the valid flags must match the entry
count. We check these registers rather than vote them because a vote would sit on the paths from
the skid heads into the arbiter's plan, which are among the packer's longest. A failed check sets
the flag of a failing plan by the edge that captures the first plan made from the beat, so an upset
there, or of one of these parity bits, fails the link as an upset of the plan register does. The
check sets the flag in a session-end cycle too, because the beat checked then decides whether the
next session starts by draining. Once the flag is set, the flit buffer offers beats whether or not
a flit is complete, because the sequencer raises ``TRANSMIT_STATE`` only on a beat that it takes. A
plan whose close flag is cleared, for example, would otherwise leave the last flit of a burst
unsent with no fatal error. The ingress's beat valid flag, in-message and draining flags and beat
count last longer and are voted. The flag of a message left open at the port (``source_open_q``)
keeps one copy. By reading the RTL (no test flips it), an upset there only lets a first beat in
without its 16-row credit check, which the far end's ``BEYOND_CREDIT`` check catches if the rows
run out, or holds a later beat for that check.

The rest of the unpacker's control state is voted in the same way, because an upset there would
corrupt a delivered message, drop messages without a fatal cause, or pair every later flit with the
wrong directory. This covers the pointers and counts of the beat FIFO, the plan FIFO, the write
queue and the four output FIFOs (with their stage valid flags), the parser's stage flags and the class left open, the walker's
beat, segment and position counters and its output register, the read in flight from the receive
buffer, the flag that drops commits after a write fails its parity, and the unpacker's pending
session end, stop flag and fatal causes. Of its control registers only the read arbiter's last
grant keeps one copy, since an upset there just changes which class is read next.

Two values are not stored at all. A message fills its rows from the first dword of its first
row, so its length in dwords is 8 times the rows between its first row and the current row, plus
the fill position (first row 10, row 12 and fill 3 give 19 dwords). The dirty-row marks, which
say which rows of the current word must still be written, follow from the same voted fields. The
walker also finds the last beat of a payload flit by counting to 8 rather than by a mark kept
with each beat, and the parser takes each directory at beat 0 of the release check's own count.

The link manager keeps its state, the allowed and frozen lane masks, the chosen lane sets, the
session, confirmation and restart flags and the degrade marks (with the lanes waiting to be
marked) in vote registers of the same kind. These cannot be rebuilt within a session, and a
single upset of the state or of a degrade mark would otherwise retrain the link or narrow it
until software restarts it. Each lane's degrade count carries a parity bit instead, and a count
whose parity fails restarts from the current cycle's step and marks nothing, so an upset can
only delay a degrade by up to one window.

The registers of the link manager whose upset reaches other units are voted as well, although
most of them are loaded in every cycle. The table lists them with what one upset would cost
without the vote. The effects in other units were read from their RTL.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Voted register
     - Effect of an upset without the vote
   * - ``link_up`` and the far end's expected number sent with it
     - The replay controller starts a go-back at a wrong number. A number flipped upward frees
       flits that the far end never received. A stray pulse while up replays every flit not
       yet acknowledged.
   * - ``retrain`` and the retrain event
     - The transmit and receive pipelines are flushed while the link stays up, and a retrain is
       counted and its interrupt cause set.
   * - ``tx_mode`` and ``rx_enable``
     - The lanes and the sequencer send filler or nothing for a cycle, or the receive path is
       turned off for a cycle, while the link is up.
   * - Degrade event
     - A link that is up retrains, and a degrade is counted.
   * - Far state and its valid flag
     - A far state flipped to lock, exchange, retrain or failed retrains a link that is up.
   * - Far exchange flag, session flag and expected number, loaded together from two agreeing
       blocks
     - In exchange after a retrain, a raised exchange flag or a cleared session flag makes the
       far end look as if it had lost its session, so ours ends. A flipped number starts the
       go-back at link-up from the wrong place.
   * - Input copies of ``lane_good`` and the replay escalation
     - A link that is up retrains.
   * - Input copy of the fatal flag
     - The link fails and stays failed until software restarts it.
   * - Input copies of the good-traffic flag and the hold buffer's empty flag, and the drain
       count
     - A new session is confirmed before its first good flit, so messages are accepted that a
       far end without the session would lose. At a restart or far reset, the session ends
       while the hold buffer still holds flits or flits are still in the receive pipeline.

Every other register of the link manager keeps one copy and is rebuilt. The state timer and the
check count restart at the next state change, the far lane mask and ready bit come again with
the next two agreeing blocks, the degrade window count restarts with the next window and the
other input copies are loaded again in the next cycle. An upset there can end or repeat one
training step, or add up to 8 to one lane's degrade count, but the session and the lane sets
survive it. While the link is up only the degrade inputs of these registers are read. The
sequencer's own copies of the mode, width and ``retrain`` are described with the sequencer above.

The lanes' registered copy of the mode and lane set keeps one copy as well, because one wrong
cycle of it costs at most one flit, which the far end rejects. The copy is read only at a slot
start, so an upset in any other cycle has no effect. At a slot start a cleared flit mode sends
the slot as filler and the flit goes out one slot later. A wrong lane set stripes that one flit
onto the wrong lanes, and a wrong width takes it at the wrong pace. The far end then sees one to
four bad slots and the flit is replayed. Four is the worst case, for an x4 link whose width
reads x1 at a slot start that is also an x1 slot start. The block counter and the lanes that
are switched on do not read the copy, so blocks and lane lock are not disturbed, and the next
slot start reads the right copy again.

The aligner keeps no copy of the mode or lane set and reads the link manager's voted registers.
It does keep the previous cycle's setup (lane set, order and delays) to see when they have
settled. One wrong cycle of that copy holds delivery off for three cycles, so at most one slot
is not delivered at all. The receiver then NAKs its number when the next flit announces a later
one. For example, a bit of the previous setup flipped one or three cycles before a slot start
at x4 drops that slot, and one flipped in the cycle of the slot start or four cycles after it
drops nothing.

The configuration registers are kept in three copies with a majority vote that every copy takes
back in each cycle without a write, so a single upset is outvoted at once and gone after one
edge (:doc:`interface`, Registers). The registers unit votes in the same way the restart and
retrain pulses of ``CTRL``, the ``IRQ_STATUS`` bits, its registered copy of the events and of
the link state, and the previous state that the link-up, link-down and fatal causes compare with.
Without the vote, one upset there would restart or retrain the link, set a cause bit that stays
until software clears it, or count an event that did not happen. The rest of the registered
status is not voted, because it is rebuilt from the units in every cycle and a flipped bit shows
in one read at most.

The 33 statistics counters (1,056 flops) keep one copy, so an upset there leaves a wrong count
until software clears the counter. Voting them would add 2,112 flops and a vote in front of every
adder, and nothing in the block reads a count. The APB response flops (ready, error and the
32 data bits) are voted. With one copy, an upset of the ready flop in the wait state would end
the transfer at once with zero data, so a read would return zero and a write would be dropped,
and one in the ready cycle would hold the transfer and decode it a second time.

On the receive side the hold buffer RAM and the receive message buffer RAM keep check bits
(see `Check bits in the RAMs`_), so a single upset there is corrected and a double one stops
the release or the class. The flops that carry a flit from the receiver's CRC check to the
unpacker are covered by a second CRC check at the unpacker's input, and the parser's directory
and plans carry parity (see `Release check`_). After that check the unpacker's data and the
fields of its word writes carry parity up to the RAM (see `Unpacker data parity`_), and the
output FIFO rows carry check bits from the decode to an output stage that is voted (see `Output
FIFOs`_). These cases, and the control registers whose upset still needs ``rst_n`` or a
restart, are listed in the known issues.

Check bits in the RAMs
~~~~~~~~~~~~~~~~~~~~~~

The wrappers ``um_ram_1p_ecc`` and ``um_ram_2p_ecc`` keep eight check bits for every 64-bit group
of a RAM word, in a (72,64) Hsiao SECDED code. The check bits are written with the data into a
second RAM of the same depth, so the macro build tiles them like the data. One 256x32 two-port
macro holds the check bits of 256 data bits, and one 256x64 single-port macro those of 512 data
bits. A width whose check bits do not fill whole macros is padded with unused columns.

The code is defined by its parity-check columns. Check bit ``j`` has the column with only bit
``j`` set. Data bits 0 to 55 take the 56 columns of weight 3 in increasing numeric order (0x07,
0x0B, 0x0D, 0x0E, 0x13 and so on up to 0xE0), and data bit ``56 + k`` takes 0x1F rotated left by
``k`` bits (0x1F, 0x3E, ..., 0x8F). Every column has odd weight and every check bit covers 26 data
bits. Check bit ``j`` is the XOR of the data bits whose column has bit ``j`` set, so data 0x1
gives check bits 0x07 and data ``1 << 56`` gives 0x1F. The columns sit in ``um_secded_pkg``, a
constant table written by ``rtl/lib/gen_secded_table.py``.

On a read, ``um_secded_decode`` forms the syndrome, which is the stored check bits XOR those
recomputed from the stored data.

==========================================  ==========================================================
Syndrome                                    Result
==========================================  ==========================================================
zero                                        data as stored, no flag
equal to the column of data bit ``i``       bit ``i`` inverted, ``read_corrected``
one bit set                                 a check bit was upset, data as stored, ``read_corrected``
any other value                             data as stored, ``read_uncorrectable``
==========================================  ==========================================================

Every double error is uncorrectable, because two odd columns add up to an even syndrome. Three
or more errors in one group can be miscorrected without a flag.

The wrappers have the ports of ``um_ram_1p`` and ``um_ram_2p`` and two more. ``WIDTH`` must be a
multiple of 64.

======================  ===========  ================================================================
Port or parameter       Width        Meaning
======================  ===========  ================================================================
``read_corrected``      WIDTH / 64   per group, a single error was corrected in the word read
``read_uncorrectable``  WIDTH / 64   per group, the syndrome matched no column. The data is wrong
``READ_STAGE``          parameter    0: the decode follows the RAM's read data combinationally, and
                                     data and flags appear one cycle after the read enable, as in
                                     the plain wrappers. 1: a register follows the decode (one-port
                                     wrapper) or sits between the RAM and the decode (two-port
                                     wrapper), and they appear two cycles after it
======================  ===========  ================================================================

Read data and flags hold until the next read lands, like the plain wrappers' read data. The
stage of ``READ_STAGE = 1`` loads in every cycle and has no reset, which is enough because the
RAM's output holds between reads. The flags of a group that was never written since power-up are
random, so a user must act only on the flags of the groups it consumes, and only in the cycle its
read lands.

A write must have a mask that is all ones or all zeros within each 64-bit group. A partial group
would leave the group's check bits stale, and correcting that needs a read-modify-write, which
the wrappers do not do. The bound checker ``um_ram_ecc_checker`` asserts this
(``a_mask_uniform``).

A corrected word is not written back. The upset stays in the RAM until the word is next
written, and every later read of it corrects it again. In normal use the buffers rewrite every
slot as their rings wrap, so a word that is read again is soon rewritten. A second upset in the
same group before that makes the word uncorrectable.

Check bits in the three buffers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The retry buffer, the hold buffer and the receive message buffer all keep check bits, as
described below. The failing cases that led to them are rows E1 to E3 of :doc:`design_review`.

.. list-table::
   :header-rows: 1
   :widths: 16 22 12 10 40

   * - Unit
     - Wrapper
     - Data macros
     - Check macros
     - Write masks
   * - hold buffer
     - ``um_ram_2p_ecc``, 256 bits, ``READ_STAGE = 1``
     - 8 two-port
     - 1
     - all ones, every write is a whole 256-bit beat
   * - retry buffer
     - ``um_ram_1p_ecc``, 512 bits, ``READ_STAGE = 1``
     - 8 single-port
     - 1
     - all ones, every write is a whole 512-bit word of two beats
   * - receive message buffer
     - ``um_ram_2p_ecc``, 512 bits, ``READ_STAGE = 1``, and the metadata slice kept apart
       with a register of its own ahead of its decode
     - 16 + 1 two-port
     - 2
     - one mask bit per 256-bit row (four whole groups), and per row a 4-bit metadata field
       with its 8 check bits in the 32-bit slice

The block has 37 macros, 9 in the retry buffer, 9 in the hold buffer and 19 in the unpacker.
The unpacker's macros stand in two columns of 10 and 9 on its 2,700 um die, and the taller
column ends about 1,990 um above the die's lower edge. The retry buffer's stand in two columns
of 5 and 4 on a die of 2,200 x 1,500 um.

We estimate the decode at the slow corner (1.08 V, 125 C). The macros' Liberty files give a
clock-to-output of 5.04 to 5.46 ns for ``A_DOUT`` of the 256x64 single-port macro and 5.25 to
5.57 ns for ``B_DOUT`` of the 256x32 two-port macro over their tables. Each syndrome bit is an
XOR of 27 inputs, which is five levels of XOR2 at about 0.35 ns (``sg13g2_xor2_1`` with 0.1 ns
input slew and 23 fF). Two buffer levels spread each syndrome bit to its 64 comparators (about
0.6 ns), the 8-bit compare is two levels (about 0.9 ns) and the correcting XOR one more (0.35 ns),
so corrected data is ready about 3.7 ns after the macro's output, or about 9.3 ns into the 12.5 ns
period. The uncorrectable flag needs an OR of the 64 compares on top, about 1.1 ns more. This
leaves about 3 ns for the data and 2 ns for the flag, for wires and one level of muxing before a
flop, so the decode fits where the read data goes straight into a register and does not fit where
it continues into other logic.
These figures are an estimate from the Liberty tables, not a synthesis result.

Hold buffer
   The store is ``um_ram_2p_ecc`` with ``READ_STAGE = 1``, so a read lands two cycles after it
   is issued. We chose the stage because the hold buffer was already 0.020 ns short of the
   period after global route in ``make pnr`` on an earlier netlist, and because the
   uncorrectable flag is needed in the same cycle as the data to decide whether the beat enters
   the output queue.
   With the decode in the macro's read cycle the flag would arrive about 10.4 ns into the
   period and then gate the write enables of the whole queue. The stage costs one cycle on
   every beat read from the RAM. It costs nothing on the bypass, which takes the beat from the
   write port and is how the replayed flit that closes a gap normally leaves, so the hold
   buffer's stage adds nothing to the release latency after an uncorrectable flit.

   The output queue has four entries instead of three, so that a steady release of one beat
   per cycle keeps going with two reads in flight. A RAM read is issued only while the queue
   has room for it and for every read already in flight. A bypass waits until no read is in
   flight, which keeps the beats in order. The number and beat position of each read travel
   with it to the landing cycle. The queue keeps the record count and directory once, in a
   124-bit register beside its four entries of 258 bits. The first beat at the head reads it.
   Two first beats in the queue are a whole flit apart, so at 8 beats per flit the queue never
   holds two of them (the proofs' 2-beat flits use two registers, picked by the entry number
   divided by the flit length).

   The entry at the write pointer is loaded with the incoming beat in every cycle in which the
   queue is not full. The sideband register is loaded with the incoming record count and
   directory in every cycle in which the incoming beat is a first beat and no queued first beat
   that stays past the cycle holds that register. A push only moves the write pointer and the
   count. We load them this way because the push depends on the write port's number compare,
   and that compare would otherwise gate the enables of all 1,032 entry flops. A beat that is
   not pushed is overwritten by the next load, so the release port's data, marks and sideband
   may change while its valid is low. The unpacker takes them only with a beat that it accepts.

   The hold buffer keeps no sideband per slot. A flit whose beat 0 leaves by the bypass takes
   its record count and directory from the write port, as the receive checker sends them with
   that beat. A flit whose beat 0 is read from the RAM takes them from its own bytes, the count
   from header bits 15:12 of beat 0 as it lands and the directory from bytes 241 down to 227,
   which lie in beat 7. Beat 7 is therefore read first (the head read) into a 256-bit tail
   register, then beats 0 to 6 are read, and beat 7 is sent from the tail in a fetch slot of
   its own that reads no RAM. When the next slot is already stored, that same slot reads the
   next flit's beat 7, and the tail sends the old beat and loads the new one in the landing
   cycle. A run of stored flits therefore still leaves at one beat per cycle, and only the
   first flit of a run costs one cycle for its head read.

   A flit still being written has no beat 7 in the RAM yet. When its beat 0 could not take the
   bypass, beat 0 is read from the RAM as soon as it is written, as before, and takes its
   directory from a 120-bit register that the write port's first beat loads. In the one cycle
   where the flit's last beat is being written the read waits, and the flit then takes the head
   read, because the next flit's first beat could load that register before the read lands.
   The macros still see a read of beat 0 in that cycle, which gets no tag and never lands, so
   that the write port does not reach their read enable. Without the register such a flit
   waited for its whole write, and the one-class figure of ``pair_throughput`` (``make test``)
   fell from 67.8% to 64.3%, which we take to be the longer credit loop. With it the figure came
   back to 67.4% on that version, and the figures on all four classes did not change. The
   current figure is in the README (Measured results).

   For example, with flits 5 and 6 held behind a gap at 4, the replayed flit 4
   leaves by the bypass, then the reads are 5/7, 5/0 to 5/6, the tail slot of flit 5 together
   with 6/7, then 6/0 to 6/6 and the tail slot of flit 6. The record count and directory sent
   with a flit's first beat still equal the bytes that the release check compares them with,
   so the check covers the tail register as it covered the slot sideband (see `Release check`_).
   An upset in the tail before beat 0 leaves changes the directory and beat 7 alike, and the
   CRC of the release check then fails, because bytes 227 to 241 are covered by it.

   A corrected beat is used as it is and is not counted, because the hold buffer has no
   counter input to the registers. The flags are OR'd over the four groups, because every row
   is written whole, and they are used only in the cycle a read lands, because rows never
   written hold random check bits.

   When a landing beat is uncorrectable, the hold buffer does not push it into the output
   queue and stops the release. From the next cycle on it issues no read, starts no release
   and pushes no beat, it sets ``R`` back to the number of the flit that lost the beat (which
   may already have moved on if the beat was the last), and it drops every slot. The beats of
   that flit already in the queue still leave, so the unpacker sees the flit stop without its
   last beat, and neither the lost beat nor any later one reaches it. The receive checker's
   cross-check then finds the flit at ``R`` accepted (``R`` is below ``E``) but not held, and
   raises ``RECEIVE_STATE`` two cycles after the landing. The flit may already be
   acknowledged, so it cannot be replayed, and the link fails. The hold buffer needs no new
   signal at the top, because the existing cross-check sees the loss. The unpacker takes the
   block's combined fatal causes (``block_fatal``) from the top.

   The hold buffer stays stopped until the session restart of ``CTRL.RESTART``, and it reads
   as empty once the flit being written is complete, so the restart can go ahead. The
   unpacker is then inside a flit that will never end. It stops on ``RECEIVE_STATE`` as on
   every receive-side cause, which drops the open messages, and at the session end it drops the rest
   of that flit (see `Sessions`_). The flit never gets its release verdict, so no message
   that ended in its first beats is delivered either. Without that, it would take the first beats of the new
   session as the rest of the old flit.

   For example, with flit 4 held behind lost flit 3 and two bits of one group of flit 4's
   beat 0 flipped, the replayed flit 3 leaves by the bypass, the read of flit 4's beat 0
   lands uncorrectable, ``R`` stays at 4 and the slots are dropped. ``E`` is 5, so slot 4 is
   accepted but not held, and ``RECEIVE_STATE`` is raised. If the two bits were in beat 7
   instead, the head read of beat 7 would lose the beat before any beat of flit 4 leaves, with
   the same result. When a head read of the next flit shares the tail slot of a flit and loses
   its beat, the tail of that flit is not sent either and ``R`` is set back to it.

   Inside the hold buffer the uncorrectable flag reaches only the stop, the output queue's push
   and a voted one-bit register (``dropping``) in the landing cycle. The registers of ``R``, the
   release and the slots take the lost beat one cycle later. In that cycle ``dropping`` masks
   the release and the slots as cleared, and the hold port shows ``R`` from a register that
   keeps the number of every landing read, so the port sees the same cycles as above. We split
   it this way because the flag comes out of the decode late in the landing cycle, and the
   slots, ``R`` and the release state were too many endpoints for it to reach before the clock
   edge (the path into ``slot_valid`` failed setup after global route in ``make pnr`` at the
   slow corner).

Retry buffer
   The store is ``um_ram_1p_ecc`` with ``READ_STAGE = 1``, so a read lands two cycles after it
   is issued. We chose the stage for timing. The read data feeds the replay stream, which runs
   through the sequencer's flit select into its CRC pipeline, and before the stage that path
   from a retry macro's output was the worst path between two units (+4.622 ns without wire
   delay in ``make synth``). The corrected data is ready about 3.7 ns after the macro's output,
   which would leave under a nanosecond for the wires of a path that crosses two units. With the
   stage the path into the sequencer starts at a flop.

   The ring in front of the stream has four words instead of three and counts two reads in
   flight, the read issued in the last cycle and the one on the stage's output. A read in flight
   that belongs to a dropped prefetch is not written into the ring. The bypass takes the stage's
   output, so a word reaches the stream in the cycle it lands. The stream claims the port ahead
   of queued writes while two words or fewer are ahead of it, which leaves
   three cycles in which a forced write can take the port before the stream would run dry.

   A replay started in the first cycle of its offer would have its beat 0 a cycle late, because
   no prefetch has been read yet. The buffer therefore shows the controller's offer to the
   sequencer (``replay_pending``) only once the offered flit's first word was read in an earlier
   cycle, so beat 0 still follows every start in the next cycle and the stream has no bubble.
   The controller's own offer, its withdrawal and its order are unchanged. The offer shows one
   cycle after the controller makes it when the port is free, and later while queued writes,
   a waiting last word or the previous stream's reads take the port. A replay that misses a
   flit boundary by that cycle waits for the next one, so at x4 the release latency after an
   uncorrectable flit went from 137 to 145 cycles in ``pair_uncorrectable_flit`` (``make
   test``), against the limit of 160. While a go-back runs, the unit reports ``full`` to the
   sequencer in every cycle in which the go-back's next flit is not shown, so the gap never lets
   a new flit out (see `Transmitter rules`_).

   Every word is written whole, with check bits computed over all eight groups. The last word
   of a flit waits in its own register for the CRC (bits 400 to 463 span groups 6 and 7) and is
   written whole once the CRC is in place, so no group is ever written in part. A single error
   per group is corrected on the read and replayed as first sent. The flags are not used. A
   word with a double error is replayed as read, the stored CRC then fails at the far end on
   every replay, and the link fails with ``REPLAY_STUCK`` as before the check bits, with no
   new fatal cause. A triple error that the decode miscorrects ends the same way. A corrected
   word is not written back, so every replay of the slot corrects it again until the slot is
   rewritten.

   For example, with bit 300 of word 1 of flit 40's slot flipped, the replay read returns
   beats 2 and 3 as first written and the far end accepts the replay. With bits 130 and 141 of
   word 2 flipped (both in group 2), beat 4 of every replay carries both flipped bits, flit 40
   is never acknowledged, and the fourth escalation raises ``REPLAY_STUCK``.

Receive message buffer
   The data RAM is ``um_ram_2p_ecc`` with ``READ_STAGE = 1``, so the macros' words are registered
   as read, with their check bits, and the decode follows that register. The metadata slice has a
   register of its own in the same cycle. The decode, the check bits of the decoded rows and the
   poison of each row (see `Output FIFOs`_) then go straight into the output FIFO rows that the
   read lands in. No path runs from a macro's output through a decode. We moved the
   register ahead of the decode because the unpacker's layout on its 2,700 um die missed setup
   by 2.56 ns after global route in ``make pnr`` on the paths from the data macros through the
   decode into the register that followed it. The macro's read access (5.42 ns at the slow
   corner) and the wires across the die left too little of the period for the decode and the
   logic behind it.

   A read lands in the output FIFO two cycles after its grant, as before the move. Both steps of a
   read in flight are voted, and the room check of the read arbiter counts the rows of both, so the
   FIFO depth of four rows is unchanged. The unpacker's unit test ``throughput`` (``make test``)
   still takes 1.0 beat per cycle with no stall at every message size.

   The flags are taken per row, four groups each, because a single-row read returns a word
   whose other row may never have been written since power-up. A row is poisoned when one of
   its four groups is uncorrectable. The metadata (``last`` and ``dwords``, 4 bits per row) is
   written with a per-row mask inside a group, so it cannot share the data's groups. Each row's
   metadata instead gets its own 8 check bits from the same encoder with the other 60 data bits
   taken as zero (a shortened code). Row 0 keeps its metadata in bits 0 to 3 of the 32-bit slice
   and its check bits in bits 4 to 11, and row 1 uses bits 12 to 23. Bits 0 to 23 of the slice
   are registered as read, beside the data RAM's words, and decoded after that. A syndrome that
   points at one of the 60 zero bits cannot come from a single upset, so it also poisons the
   row. A corrected single error is used without any report.

   A poisoned row is written into its output FIFO with the poison pattern on its check bits and is
   never offered, so the class's output stops in front of it. The unpacker raises
   ``RECEIVE_STATE`` in the cycle after the row lands and in every cycle in which a row that
   cannot be corrected is at the head of a FIFO. As
   for any receive-side fatal error, decoding stops and the open messages are dropped. Rows of the
   same message that already left cannot be recalled, and the message never shows its last beat. A
   restart does not release the row, because the port has no way to end the partial message, and
   rows of the next session would be appended to it. So ``RECEIVE_STATE`` is raised again after
   every restart, the link fails again, and only ``rst_n`` clears the FIFO. The other classes
   deliver their committed messages as after any fatal error.

Release check
~~~~~~~~~~~~~

The unpacker checks every released payload flit a second time. The released beats carry the
flit as the FEC decoder corrected it, all 256 bytes, with the header and link control as
received and the CRC field in bytes 242 to 249 of beat 7. As the unpacker takes each beat from
the release port, ``um_release_check`` runs it through a CRC-64/XZ pipeline built like the
sequencer's, with the same generated tables, two register stages and bytes 242 to 255 of beat 7
taken as zero. When beat 7 is taken it keeps the CRC field, and two cycles later it compares the
CRC of bytes 0 to 241 with that field and gives the verdict.

The record count and directory that come with beat 0 are what the parser decodes, so they are
checked against the bytes they were taken from. The record count must equal bits 15:12 of the
header in beat 0, and the 15 directory entries must equal bytes 241 down to 227 in beat 7. All
15 entries are compared whatever the count, because the FEC decoder passes those bytes on as
they are.

The header must also carry the payload type and the number that the check expects. The hold
buffer releases payload flits only, each once and in sequence order, from 0 at the start of
every session. Replays do not change that order, and a retrain keeps the flits that were
released or are contiguous behind them and drops only held flits that were never released. The
check therefore counts the flits it takes, modulo 1,024, from 0 after ``rst_n`` and after every
session restart of the unpacker, and beat 0 must carry that count as its number. The hold buffer
restarts its own count at the session end, before the unpacker restarts, and it releases nothing
in between because it is empty then and the link must train again. A good flit that was filed in
the wrong slot of the hold buffer, for example after an upset of the number in the FEC decoder's
result header or on the hold buffer's write side, carries its true number and fails here.

The ``first`` and ``last`` marks are checked against the same beat count: ``first`` must come
with beat 0 and ``last`` with beat 7, and a missing or extra mark fails the flit. Neither mark is
used for decoding. The parser takes the directory at beat 0 of the check's count and the walker
counts beats itself, so a wrong mark cannot add or lose a plan. A flit passes when the CRC, the
record count, the directory, the header and the marks all agree.

The parser's own copies are protected by parity from where they are computed to where they are
used:

==================================  ===================================================  ==========
Stage                               Parity groups                                        Checked
==================================  ===================================================  ==========
captured count and directory        one per record, one over the count, formed from      stage 1
                                    the release port's sideband as it is captured
classified directory                one per record (position flag, ordinal, code, class  stage 2
                                    and closing kind) and one over the flit fields
                                    (malformed, start and its class, data end, pad,
                                    closed tail), formed from stage 1's results
plan FIFO entry                     one per segment (discard, closing kind, class, last  FIFO head,
                                    position) and one over malformed, no message and     every cycle
                                    data end
==================================  ===================================================  ==========

A stage that fails its check inverts the last parity bit of the plan it builds, so every failure
shows at the FIFO head. A plan that fails there is not offered to the walker. The parser reports
it at once, which raises ``RECEIVE_STATE``, stops the unpacker and fails the release check from
the next cycle. Once the unpacker has stopped the plan is offered again, and the walker discards
every beat and uses the plan only to find the flit's last beat. A plan reaches the head only
after the walker has finished the flit before it, so that flit's verdict comes at the latest in
the plan's first cycle at the head and is not affected. The flit's own beat 7 is taken at least
three cycles later, so its verdict fails. An upset of a
plan in the middle of its walk, after the flit has passed, only stops the walk, because the
pieces cut before it were cut with the good plan.

Messages leave the unpacker only through committed rows, so we hold back the commits. The walker
numbers the flits modulo 4 and every word write carries its flit's number. The row data is
written to the RAM as before, so the release port is never stalled. A beat takes three cycles
from the release port to the RAM write and the verdict comes two cycles after beat 7, so a
commit reaches the RAM either from the flit being judged or from the one before it, which has
already passed. The unit's checker asserts this. A commit of the flit being judged waits in one
slot per class, and a pass moves it to the committed end. A failed verdict clears the slots and
raises ``RECEIVE_STATE``, the unpacker stops as on every receive-side cause, and no commit of that flit
or a later one is taken until the session restarts. Messages that ended in earlier flits are
still delivered.

At the session restart the router sets each class's next row back to its committed end, so
the rows of messages that ended in a failed flit, or in a flit that lost its tail, are reused
and never read. The restart therefore also waits until the write queue is empty and no
verdict is pending. The grant that follows counts only the committed rows still waiting.

For example, flit 9 carries the end of a class 2 message in beat 3. The commit reaches the RAM
before beat 7 and waits in class 2's slot. Beat 7 is taken in cycle 100, the verdict
comes in cycle 102, and the rows are readable from cycle 103. Had one bit of beat 5 flipped in
the hold buffer's output queue, the verdict in cycle 102 would fail, ``FATAL_CAUSE`` would read
``RECEIVE_STATE``, and the class 2 message would never be offered.

The check covers the FEC decoder's flit buffer, corrections and result registers, the receive
checker's beat stream, the hold buffer's RAM, read stage, output queue, tail register and slot
choice, and the release port. It does not cover:

* the unpacker's flops after the check, which carry parity or check bits instead (see `Unpacker
  data parity`_, `Output FIFOs`_ and the parser's parity below),
* the FEC bytes 250 to 255, which the unpacker does not use.

The beat count, flit count, stage flags, judged number and failed flag of the check and the
waiting commits sit in vote registers. The CRC stages, the kept CRC field and directory, the
header and mark flags and the parser's parity bits and stage flag are single flops, and an upset
there fails a good flit with a false ``RECEIVE_STATE``. The flit number of a word write is
covered by the write's field parity.

Every commit waits for its flit's verdict, so a message is readable at the earliest in the
third cycle after its flit's beat 7 is taken, rather than as soon as its last word is written.
The throughput does not change, because the release port is never stalled for the check.

Unpacker data parity
~~~~~~~~~~~~~~~~~~~~

The release check ends where the flit is split into messages, so from there on the unpacker's
data carries parity. The walker forms an even-parity bit for every 16-bit group of a beat as
the beat leaves the release port, in the cycle in which the release check takes it, so the
parity belongs to bytes that the check sees. We use 16-bit groups as on the transmit side because the
walker's window starts two bytes into the beat (flit dword ``d`` at window position ``d + 2``).
Every window dword is then two whole groups, and the bits move with their groups through the
beat FIFO, the bytes carried to the next window, the window, the rotation onto a row and the
staging rows without being formed again. A row has 16 parity bits.

Each word write also carries one parity bit over the fields that travel with its data: class,
word address, row mask, the metadata of both rows, commit flag, commit pointer and flit number.
The router forms it from its voted state and the walker's voted output before the write queue.

The receive message buffer checks both on the write queue's head, in front of the encoders of
the RAM wrappers. Only the rows in the mask are checked, because a row left out is not written
and may hold staging that was never filled since reset. The carried bytes are reset for the same
reason, since a row can take window dword 0 of a flit's first beat past its message's end. A
word that fails is not written and its commit is dropped. Every later commit is dropped as well
until the session restarts, because the message that lost the word can end in a later write and
the flipped bit may be the class itself. ``RECEIVE_STATE`` is raised and the unpacker stops as
on every receive-side cause. Messages committed before the fault are still delivered, and the
restart takes every class back to its committed end (see `Release check`_), so the session goes
on as after a failed release check. For example, with one bit of a staged dword of class 1
flipped, the check fails when that row is written as part of its word, and neither that message
nor any other whose last word is written after it is offered.

On the read side the buffer's read stage holds the RAM's words as read, covered by their check
bits, so a single upset there is corrected by the decode that follows, and one upset on top of a
single error in the RAM poisons the row. From the decode on, the rows carry check bits instead of
parity (see `Output FIFOs`_).

=======================================  =========================================  ================
Flops                                    Protection                                 Checked
=======================================  =========================================  ================
beat FIFO, carried bytes, walker window  one parity bit per 16-bit group            at the RAM write
router staging rows                      two parity bits per dword                  at the RAM write
write queue                              data groups, one parity bit over the       at the RAM write
                                         fields
read stage ahead of the decode           check bits of the RAM words (SECDED)       at the decode
output FIFO rows                         SECDED per 64-bit group, (8,4) code over   at the move into
                                         the metadata                               the stage
output stage                             three copies and a vote                    in every cycle
=======================================  =========================================  ================

An upset of a parity bit cannot be told from one of its data, so it stops the unpacker as well
(a false stop) and loses the messages not yet committed. Two upsets in one group are not seen.

The parity adds 311 flops to the unpacker (beat FIFO 64, carried bytes 1, window 16, staging 128,
write queue 99, the fault flag's vote 3). These are the figures counted with Yosys after ``proc``
and ``memory_map``. The write check has five levels of XOR2 over each group and its parity bit and
two levels of OR over the 33 results of the queue head, and it gates the RAM's write enable and
the commit.

Output FIFOs
~~~~~~~~~~~~

Each class has its own output FIFO (``um_output_fifo``) of four rows: a ring of four slots and an
output stage in front of it. The ring and the stage together never hold more than four rows,
because the read arbiter's room check counts both. The stage holds the row that the class offers,
in three copies behind a vote, and ``m_axisN_tvalid``, ``tdata``, ``tkeep`` and ``tlast`` come
from the vote and the voted stage valid flag without any check in between. Row ``r`` of a class
always sits in slot ``r mod 4`` of the ring, because the read pointer counts every row pushed
since reset, so each slot takes its data from one half of the RAM word only.

A row in the ring carries the code of the RAMs, 8 check bits per 64-bit group (`Check bits in the
RAMs`_), and its 4 metadata bits carry an (8,4) extended Hamming code whose columns are 0x7, 0xB,
0xD and 0xE for ``dwords`` bits 0 to 2 and ``last``. Both are formed from the decoded data and
metadata in the landing cycle, so no flop after the decode goes without them. A row is 296 bits.

Rows move one at a time. The stage takes a new row when it is empty or its row is taken in the
same cycle. It takes the ring head, corrected by its decode, or, when the ring is empty, the first
row that lands in that cycle. A landing row is always written into its slot, so no slot's load
depends on ``tready``, and a row that goes straight on into the stage is skipped by the head. A row
is therefore offered in the cycle after it lands, and the unit test ``throughput`` (``make test``)
takes 1.0 beat per cycle with no stall at every message size.
The head, the count of rows in the ring and the stage valid flag sit in one vote register per
class.

For example, with the ring empty and the stage holding row 40 while the sink holds ``tready``
low, rows 41 and 42 land in slots 1 and 2, and the ring counts two. When row 40 is taken, the
stage takes row 41 from slot 1 through the decode, and the head moves to slot 2. Had bit 77 of
row 41 flipped while it waited, the decode would correct it on that move, and nothing would show at
the port.

A single upset in an output FIFO changes nothing at the port:

=======================================  ======================================================
Upset                                    Result
=======================================  ======================================================
data, check or metadata bit of a ring    corrected when the row moves into the stage. The bit
row                                      stays flipped in the ring until then
one copy of the stage                    outvoted, and the copy takes the vote back at the next
                                         edge
one copy of the head, count or stage     outvoted, and the copy takes the vote back at the next
valid                                    edge
=======================================  ======================================================

The table holds for an upset that lands between the edges. One that lands within a few
nanoseconds of the edge at which a row moves can reach the stage ahead of its correction, both
from the ring head and from the RAM's read stage when the ring is empty (:doc:`known_issues`,
Upsets).

A ring row that its decode cannot correct never moves into the stage, so the class offers the
rows ahead of it and then stops in front of it. That takes two upsets in one 64-bit group or in the
metadata of a row while it waits, or a row that lands poisoned from the RAM. A poisoned row has
the pattern 0x7F added to the check bits of all four of its groups. Its weight is odd and it is no
column of the code, so the group stays uncorrectable after one more upset in it. The unpacker
raises ``RECEIVE_STATE`` in every cycle in which such a row is at the head of its ring. As for a
poisoned row (see `Check bits in the three buffers`_), the rows of the message that already left
cannot be recalled, so the row stays until ``rst_n`` and ``RECEIVE_STATE`` is raised again after
every restart.

A restart leaves the output FIFOs as they are, because their rows are whole messages of the old
session, which are still delivered after it (:doc:`interface`, Requests that meet). A single upset
leaves nothing behind for the next session. A flipped ring bit leaves with its correction, and a
flipped copy is reloaded from the vote at the next edge. Only a stopped class keeps its rows
across a restart.

The ring rows are not scrubbed in place. A row waits in the ring only while the row ahead of it is
not taken, as it waited in the RAM before, which does not write a corrected word back either.
Writing the corrected head back would put a third input on all 1,184 ring flops of a class and an
encoder behind the head's decode, and it would still leave the rows behind the head unscrubbed.

The output FIFOs have 7,928 flops, 1,982 per class (ring 4 x 296, stage 3 x 260, head, count and
stage valid 3 x 6). The parity-checked FIFOs they replace had 4,492, 1,123 per class (four rows of
277 bits and 3 x 5 for the head and count). By the estimate of `Check bits in the RAMs`_ the paths
are:

================================================  ==============================================
Path                                              Estimate at the slow corner, without wires
================================================  ==============================================
stage to ``m_axisN_tdata``, ``tlast`` and         the vote (one AND-OR level, about 0.4 ns), and
``tvalid``                                        for ``tvalid`` the port gate
ring head to the stage                            the 4:1 select by the voted head (about
                                                  0.6 ns), the decode (corrected data about
                                                  3.7 ns), the select against the landing row
                                                  and the stage's load select (about 0.6 ns), so
                                                  about 4.9 ns
ring head to the head, count and stage valid      as above to the uncorrectable flag (about
                                                  1.1 ns after the data) and its OR over five
                                                  code words, so about 6.1 ns
read stage to a ring row                          the RAM decode (3.7 ns), the encoder of the new
                                                  check bits (five levels of XOR2, about 1.75 ns),
                                                  the poison XOR and the slot's load select
                                                  (about 0.7 ns), so about 6.2 ns
``m_axisN_tready`` to the stage's load select     the port gate, the pop and the buffer tree
                                                  that spreads the load to 780 flops (about
                                                  1.2 ns), after the 5.0 ns input delay
================================================  ==============================================

Latencies
---------

The measured pipeline latencies of the design, at x4, are below. The budgets are 6 cycles from a
flit's first beat chosen at the sequencer to its first lane word, 3 cycles from link control
decided to beat 0 on the lanes, and 10 cycles from a flit's last word at the lanes to its verdict
and first released beat.

==========================================================  ==========
Step                                                        Cycles
==========================================================  ==========
flit chosen at the sequencer to beat 0 offered              4
beat taken by the lane distributor to its first lane word   2
link control chosen to beat 0 on the lanes                  3
last lane word to the last beat at the FEC decoder          3 or less
last beat to the FEC decode result                          3
decode result to the verdict                                2
verdict to the first released beat (bypass)                 1
last released beat to the unpacker's release verdict        2
==========================================================  ==========

The sequencer's ``valid`` and ``first`` toward the lanes come from flops, loaded from the next
state of its output buffer, so that the handshake starts at a flop. This adds no cycle to the
table, because a beat written into the buffer is offered in the next cycle as before. The
sequencer reacts to a change of mode and to a retrain one cycle after the link manager makes it,
in the same cycle as the lanes. Its taken report to the receive checker comes from a flop as well,
one cycle after beat 0 (see `Receiver rules`_), so the lanes' ``ready`` no longer reaches the
receive checker's state in the cycle it is raised. The sequencer also registers the link control
one cycle before it places it into beat 0, which adds one cycle to the link-control step and
takes it to the budget of 3. The step is counted from the cycle at whose end the receiver state
moves, as in the example under `Receiver rules`_, and it is measured by ``make test`` in two
parts. The receive checker's unit test (``choice_to_offer``) measures 2 cycles from a taken
report or a verdict to the changed offer, and the sequencer's (``link_ctrl_to_beat0``) 1 cycle
from a changed offer to the beat 0 that carries it.

Performance
-----------

=====================================================================  =========================
Figure                                                                 Requirement
=====================================================================  =========================
Error-free x4, messages of 64 bytes or more on all classes             at least 90% of raw lane
                                                                       bandwidth delivered
Random bit error rate 1e-4 per lane                                    at least 90% of the
                                                                       error-free figure, 95% of
                                                                       replays selective
Replay release latency at x4, failed flit's last word to the replayed  160 cycles
flit's first released beat, no other replay outstanding
One class alone at 64 bytes                                            about 84% (stated, not a
                                                                       target)
=====================================================================  =========================

Measured figures are in the README (Measured results) with the make target that produced
them.
