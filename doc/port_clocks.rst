Independent message-port clocks
===============================

In this release every message port runs on ``clk``. With this feature each of the eight AXI4-Stream
ports gets its own clock and its own synchronous reset, so that a port can sit in the clock domain of
the switching logic it serves. An asynchronous FIFO per port sits between the port and the core.
Everything else stays on ``clk``, and nothing changes on the lanes, so the far end cannot tell whether
its neighbour uses the feature.

This is the plan for the feature, to be reviewed before any RTL is built. Its figures are derived here
from the specification and the RTL of this release unless a command is named.

Clocks
------

We give every port its own clock rather than one per direction. Each port needs its own FIFO and flush
anyway, so a shared clock would save only a few synchronizer flops. Classes are independent by design
(a class that is not read holds up only itself), and a clock and a reset per port keep that true when
the client of one class is slowed down, stopped or reset. An integrator who wants one clock per
direction ties four clock inputs together.

============================  ==================  ==================================================
Clock                         Frequency           Used by
============================  ==================  ==================================================
``clk``                       80 MHz              PHY lanes, APB, ``irq`` and every unit
``s_axisN_clk`` (N = 0-3)     40 to 160 MHz       ``s_axisN_*`` and the write side of its FIFO
``m_axisN_clk`` (N = 0-3)     40 to 160 MHz       ``m_axisN_*`` and the read side of its FIFO
============================  ==================  ==================================================

Every port clock is treated as asynchronous to ``clk`` and to the other port clocks, also when it is
tied to one of them. There is no synchronous bypass, which would save a few cycles of latency that no
target depends on and would double the configurations to verify.

Throughput at x4
~~~~~~~~~~~~~~~~

The error-free target asks for 90% of the raw x4 bandwidth as message bytes with all four classes
loaded, 28.8 bytes per core cycle. A port moves one 256-bit beat per cycle of its own clock, and a
message of ``L`` bytes takes ``ceil(L/32)`` beats, so the load on a port is highest just above a
multiple of 32 bytes. With the traffic spread evenly over the classes, each port carries:

=============  =================  ============================================
Message bytes  Beats per message  Beats per core cycle that each port carries
=============  =================  ============================================
64             2                  0.225
68             3                  0.318
100            4                  0.288
132            5                  0.273
512            16                 0.225
=============  =================  ============================================

A port at ``f`` MHz carries up to ``r = f/80`` beats per core cycle. A class that has a share ``s``
of the message bytes needs ``28.8 s ceil(L/32) / L`` beats per core cycle, which is ``1.27 s`` at 68
bytes. Uneven traffic therefore needs faster ports. A mix of 40/20/20/20 at 68 bytes puts 0.508 beats
per core cycle on class 0, more than the 0.5 that a port carries at 40 MHz. At an input port of
60 MHz a class can have up to 59% of the bytes at 68 bytes, and from 80 MHz up to 79%, because the
packer takes at most one beat per core cycle from a class. An output port carries less, because its
crossing has a round trip of its own (see below).

Long messages add a condition of their own, set by the round trip of the crossing. The packer works on
one message of a class at a time and fills flits at about 29 bytes per core cycle, so it wants the 16
beats of a 512-byte message within 17.7 core cycles. When it turns to the class, its 3-beat queue, the
FIFO (8 beats) and the port register (1 beat) hold 12 beats, and 4 are still at the port. The port
takes each of them only after one of the packer's reads has crossed to it through two synchronizer
stages, the beat then waits a port cycle in the port register, and its write crosses back through two
more stages before the packer can take it. Until the last beat arrives the flit buffer waits, and the
packer does not pause the message unless the source has been dry for ``LIMITS.PAUSE_TIMEOUT`` (16
cycles), so every cycle of waiting is idle time on the link.

We counted the core cycles from the packer's first to its sixteenth beat of such a message with a
short script that steps both clocks edge by edge. It models the two-flop synchronizers with 1.25 ns
of path into the first stage, the FIFO, the port register with its ready rule, and the packer's port
register and 3-beat queue with its ready rule, as in the RTL, and sweeps the port clock's phase in 64
steps. The script is a one-off check and is not kept. The right-hand column holds every pointer change
one extra cycle, the worst case of the random extra cycle that ``um_sync`` adds in simulation.

==========  ========================  =============================  ==========================
Port clock  Two-stage synchronizers   Every change one cycle late    Unit test, random delay
==========  ========================  =============================  ==========================
40 MHz      21 to 23 (mean 21.7)      24 to 26 (mean 24.7)           21 to 24 (mean 22.2)
50 MHz      18 to 19 (mean 18.6)      20 to 22 (mean 21.3)           18 to 21 (mean 19.8)
56 MHz      17 to 18 (mean 17.4)      19 to 21 (mean 19.8)
60 MHz      16 to 17 (mean 16.6)      18 to 20 (mean 19.0)           16 to 19 (mean 17.5)
64 MHz      16 to 17 (mean 16.2)      18 to 19 (mean 18.4)
68 MHz      16                        17 to 18 (mean 17.7)           16 to 18 (mean 16.8)
74 MHz      16                        16 to 17 (mean 16.9)
80 MHz      16                        16 to 17 (mean 16.2)           16
==========  ========================  =============================  ==========================

The last column comes from ``long_message`` in the crossing's unit test, which builds the same start
24 times under ``UM_SYNC_RANDOM_DELAY`` and checks every count against the range of the other two
columns. The register costs no cycle here. Without it the same script gives the same counts, because
the beat it holds is written at once when the first read crosses. A longer path into the first stage
adds up to about half a cycle (with 5 ns, the most that `Constraints`_ allow, every change late gives
a mean of 19.6 at 60 MHz and 17.5 at 74 MHz). Messages of 12 beats or fewer are held whole when the
packer turns to the class, so only messages of 385 to 512 bytes wait for the port.

The output side has no such condition for a single message, because the receive RAM holds whole
messages ahead of it, but it limits the rows per core cycle that one class gets. A bank slot is
written again only after the port has moved its row, that step has crossed to the core side, the
core side has read the RAM for the next row and landed it two cycles later, and that step has crossed
back to the port. The two banks hold 8 rows, so a class gets at most 8 rows per round trip. We
stepped the egress crossing in the same way with a second script that is not kept either. It models
the read request's room check for the rows in flight, the two-cycle landing and the synchronizers,
for one class whose rows are all committed, over 64 phases and with 0.1 and 0.4 core cycles of
path into the first stage. The table gives rows per core cycle, the worst phase with plain
synchronizers and the mean with every change late, and the share of a class at 68 bytes that the
lower of the two carries (divided by 1.27).

==========  ======================  ===========================  ===================
Port clock  Plain, worst phase      Every change late, mean      Share at 68 bytes
==========  ======================  ===========================  ===================
60 MHz      0.75                    0.65                         51%
80 MHz      0.89                    0.74                         58%
100 MHz     1.00                    0.80                         63%
160 MHz     1.14                    0.93                         73%
==========  ======================  ===========================  ===================

Banks of 8 rows each would carry 1.0 rows per core cycle at 80 MHz even with every change late and
give back the 79%, at 2,368 more flops per class. We keep banks of 4 rows.

With synchronizers that take each change in time, which a real first stage does except for a change
at its edge, a 512-byte message takes 16 to 17 cycles at 60 MHz, within the 17.7 that the link
needs. With every change one cycle late it takes 18 to 20 (19.0 on average), so the claim from 60
MHz no longer holds for long messages. The lowest port clock at which the message takes 17.7 cycles
or fewer on average with every change late is 68 MHz, and from 74 MHz it does so in every phase. We
therefore claim the target from 68 MHz at an input port, and from 60 MHz for messages of up to 384
bytes, always for traffic in which no class has more than the share of the table above at its output
port (which also keeps it within the input ports' shares above). At 40 MHz a 512-byte message takes
21 to 23 cycles, which puts such traffic below 90%. A deeper FIFO would keep 40 MHz (with 12 entries
the FIFO, the register and the queue hold the whole message), but 16 entries of 307 bits, the next
size that suits Gray pointers, come to 4,912 bits, over the 4,096-bit limit for flop arrays, and a
FIFO in two-port macros needs ten macros per port. A slower port still works, with nothing lost, but
it is not measured against the target. An input port faster than 80 MHz gains nothing, because the
packer takes at most one beat per core cycle from a class, as today, while an output port gains up
to 160 MHz from its shorter round trip. The upper limit of 160 MHz comes from timing alone. The
port-side logic must close at 6.25 ns at the slow corner, and ``make synth`` and the layout of the
crossings (`Constraints`_) time it there.

Where the crossings sit
-----------------------

.. code-block:: text

   s_axisN --> [ingress FIFO] --> packer port register, checks, 3-beat queue --> arbiter
   (port clock)              (clk)

   receive message buffer RAM --> read stage, decode, new check bits --> [egress FIFO, 2 banks]
   (clk)
       --> correction --> output register, 3 copies and a vote --> m_axisN
                                                             (port clock)

The ingress FIFO sits in front of the packer's port register, and the packer sees its read side as an
AXI4-Stream source. The packer's checks, its credit gate (16 rows to start a message, one row per kept
beat), its drop and abort rules and its drain at a session end do not change. Credit is consumed
when the packer takes a beat out of the FIFO, so the FIFO lies outside the credit loop. The port side
forms the data parity of each beat, so the parity that the sequencer checks at its CRC input covers
the FIFO as well.

The egress FIFO replaces the output FIFO of each class (``um_output_fifo``, :doc:`specification`,
Output FIFOs). The read side of the receive message buffer stays as it is. It fetches up to two
committed rows of a class per cycle, registers the RAM words as read and lands the rows two cycles
later, decoded and with new check bits. A row is still freed, with its credit returned, when it is
read out of the RAM. A word read brings one or two rows, so the egress FIFO has a bank for even and a
bank for odd rows, each with its own pointers, and no pointer ever moves more than one step in a
cycle. The port side takes the rows in order, and so from the banks in turn, corrects each on its way
into an output register that is kept in three copies like today's output stage, and drives every
``m_axisN_*`` output from the vote of those copies. ``tkeep`` is decoded from the voted dword count as
today, and ``tvalid`` comes from a voted flag gated with ``m_axisN_rst_n`` (see `Resets`_). Replacing
the output FIFO instead of adding a FIFO behind it saves its ring of four rows (1,184 flops) per port.

The crossing FIFO
-----------------

Each crossing is built from two library modules. ``um_async_fifo`` is the usual FIFO with Gray-coded
pointers. Its storage is written on the writer's clock and read through a multiplexer on the
reader's. Each side keeps its pointer in three copies, every copy crosses through its own
``um_sync``, and the three are voted after the synchronizers as in ``um_vote_reg``. A copy that an
upset flips is outvoted and takes the vote back at the next edge, so one upset of a pointer or
synchronizer flop cannot move, lose or duplicate an entry. The vote of three Gray values that lie at
most two steps apart is one of them, so the vote also gives a value that the pointer held. Both
sides see the other's pointer late, so the writer can find the FIFO full while it has room and the
reader can find it empty while it holds data, but never the opposite. Overflow and underflow are
impossible by construction, and nothing counts them. The FIFO's proof shows this for the order of
zeros that it assumes (`Proof of the crossing FIFO`_). The FIFO has no reset. Each side zeroes its
own pointer copies through its zero input (``write_zero``, ``read_zero``), moving no entry in that
cycle, and its crossing flops may hold any value at power-on. The write side also gives its free
entries (``write_free``), counted against the read pointer as it sees it.

``um_port_flush`` holds the phases of the `Flush protocol`_ for one port and tells each side when to
zero its state and when it may move data. It is a module of its own so that the egress crossing's two
banks, its drop count and its stop flag share one flush.

==================  =====  ==========================================================================
Output              Side   Asserted
==================  =====  ==========================================================================
``core_pending``    core   while ``S`` is set or ``R != G`` (the flush bit of ``PORT_STATUS``)
``core_zero``       core   from the second cycle in a row in which the core side sees ``D = R``, while
                           ``S`` is clear, ``R != G`` and its reset is high. It zeroes its pointers
                           and counts and drops the contents (step 3)
``core_run``        core   while ``S`` is clear, ``G = R`` and its reset is high. Only then does the
                           core side move data or use a crossed value
``port_pending``    port   whenever the port side does not see ``G = D = R`` with ``S`` clear
``port_zero``       port   in every cycle in which the port side sees ``S`` or ``R != D`` and its port
                           reset is high. It stops data and zeroes its pointers, drop count and stop
                           flag (step 2), and on the ingress side the port register's valid flag and
                           a marker owed
``port_run``        port   from the second cycle in a row in which the port side sees ``G = D = R``
                           with ``S`` clear (step 4). It is not gated with the port reset, because
                           each crossing gates its handshakes with the port reset itself
==================  =====  ==========================================================================

========================  =====  ======================================================  ====  ==========
FIFO                      Depth  Entry                                                   Bits  Array bits
========================  =====  ======================================================  ====  ==========
ingress                   8      TDATA 256, TKEEP 32, TLAST 1, reset marker 1, data      307   2,456
                                 parity 16, parity over TKEEP, TLAST and marker 1
egress, each of 2 banks   4      row data 256 with 32 check bits, dword count 3 and      296   1,184
                                 last 1 with 4 check bits
========================  =====  ======================================================  ====  ==========

A write, two stages into the other domain, the read and two stages back take about 8 cycles at equal
clocks, so a depth of 8 keeps one beat per cycle going and also meets the long-message condition from
68 MHz. TUSER does not exist at the inputs, and the output's TUSER bit is made on the port side, so
neither FIFO carries it. The largest writable array is 2,456 bits, below 4,096, so every FIFO is
built of flops. The smallest two-port macro of the PDK (``RM_IHPSG13_2P_64x32``) would need ten per
ingress port and leave 56 of its 64 words unused.

The ingress FIFO carries TKEEP as the port gave it, and the packer's port register takes it from the
FIFO and checks it as today. A 4-bit code of TKEEP (the run of whole dwords, or another value with
at least or with fewer than 8 bytes kept) would keep every drop and abort decision and save 28 flops
per entry, but the port side would have to form it from ``s_axisN_tkeep`` in the cycle of the write,
after the input delay. The count of kept bytes behind the code does not fit there at 160 MHz. A
prototype of the write side (TKEEP code, parities, entry select and the voted write pointer),
synthesized with Yosys and the flow's ABC script on the slow-corner library and timed in OpenSTA
with the port budget and 0.35 ns of clock uncertainty, without wires, missed 6.25 ns by 0.63 ns from
``s_axisN_tkeep`` through the count into the entries. With TKEEP stored as it is, the same prototype
met it with 1.6 ns to spare. The prototype was a one-off check and is not kept.

The port side forms the parity of each 16-bit group of TDATA (``beat_parity()``) as it writes the
entry, and the packer's port register takes these 16 bits from the FIFO with the beat instead of
forming them from the port. The sequencer checks them at its CRC input as today, so an upset of a
stored beat anywhere from the port side on raises ``TRANSMIT_STATE``. One more parity bit covers
TKEEP, TLAST and the marker. Both parities are even, like the packer's, so a parity bit is one when
the bits it covers hold an odd number of ones. The core side checks the control parity at the head
of the FIFO, and a failure raises ``TRANSMIT_STATE`` in the same way, because a flipped TKEEP or
TLAST would frame the message wrongly.

The ingress crossing
~~~~~~~~~~~~~~~~~~~~

We keep the control bits under the one parity bit, so an entry has 307 bits. A 7-bit SEC code over
them (313 bits) would correct a flipped TKEEP or TLAST, but the 256 data bits beside them only have
parity, so an upset of a stored beat ends in ``TRANSMIT_STATE`` either way. The parity is a single
XOR tree that sits beside the data path and never in front of it. The core side checks it in every
cycle in which an entry is at the head of the FIFO, markers included, and registers the result as
``core_fault``.

A beat taken at the port goes into a port register first, with its data parity and control parity
formed from ``s_axisN_tdata``, ``s_axisN_tkeep`` and ``s_axisN_tlast`` in the cycle of the handshake.
The register is written into the FIFO in the next cycle, or later while the FIFO is full. The port's
inputs therefore drive one register that can sit at the pins, and the 2,456 storage flops can be
placed further in. A beat reaches the packer one port cycle later than with the FIFO alone.

The register holds a ninth beat. An empty register always counts as room, and a full one only
if the FIFO has room for its beat, so the ready flag for the next cycle is high when the register
will be empty then (it is empty now, or its beat is written in this cycle and no beat is taken), or
when the free count that the port side sees is larger than this cycle's write. Room only grows while
the read pointer crosses, so the bound is safe. ``tready`` is therefore low only once the FIFO and
the register hold nine beats that the packer could not take, however the source paces its beats.
Take a packer that waits for credit and a source that offers beats 0 to 7 back to back and then
pauses for a cycle. In the pause the register writes beat 7, which fills the FIFO, and is empty
after it, so the flag stays high and beat 8 waits in the register. Counting the register only
through the free count would leave ``tready`` low with eight beats held. In the unit testbench, with
``UM_SYNC_RANDOM_DELAY``, a source that never waits and a packer that always takes, the port carried
1.0 beats per port cycle at 40 MHz, 0.98 at 80 MHz and one beat per core cycle at 160 MHz.

The register's valid flag sits with the port flags (ready, room, source open, marker owed and drain)
in one register of three copies with a vote, which takes the vote back at every edge. A valid flag
that one upset could set would write the register's beat a second time, and one that it could clear
would lose the beat, and neither parity check sees a repeated or a missing beat. The 307 bits of
the entry in the register have a single copy, because its parities cover them.

In every flush cycle (``port_zero``) the port side clears the register's valid flag and a marker
owed, together with its pointers, and sets the drain flag from the source flag. The ready flag of a
flush cycle is computed low, but the one in force during the first flush cycle was computed a cycle
earlier, so the port can still take a beat in that cycle. The beat enters the register and is cleared
with it, so it goes with the flush like the beats in the FIFO, and if it had no TLAST the drain
after the flush discards the rest of its message. At power-on the register and the port flags hold
any value and the port reset holds them, and by the power-on rule (`Flush protocol`_) the first
cycle after the reset is a flush cycle, so nothing of them reaches the FIFO.

The marker is written as the abort beat it may become (TLAST, TKEEP ``0xFFFFFFFE``, zero data and
zero data parity), so the core side only chooses between offering it and dropping it. TKEEP, TLAST
and the marker bit hold 33 ones, so the marker's control parity bit is one, and the head check
passes it like a beat. The marker goes through the port register like a beat (`Port resets`_). A
port reset during the drain after a flush owes no marker, because the flush has already lost that
message, and neither does one during a flush once the port side has seen it, because the first flush
cycle set the drain flag. A marker that a port reset owes before the port side sees the flush is
cleared by the first flush cycle after the reset, or, if the reset ends before the port side sees
the flush, written into the FIFO and dropped with it. A marker is therefore only written behind a
beat of the message it closes, and it reaches the head only after that beat has been handed over, so
the core side offers every marker as the abort beat. The drop is a guard that only an upset can
reach, and the crossing's checker asserts that it is never taken otherwise. ``tready`` follows the
session level up to one core cycle and four port cycles late, because the crossing registers
``session`` in three copies before they cross, as it must for a value that comes from a vote.

The core side has no output register. The FIFO's head, selected by the voted read pointer, drives
``core_tdata``, ``core_tkeep``, ``core_tlast`` and ``core_parity`` straight into the packer's port
register. ``core_tvalid`` is formed from the head's marker bit and a flag of the core side that the
last beat handed over had no TLAST, kept in three copies with a vote and cleared by ``core_zero``.
This is the rule of `Port resets`_, and it does not look at the packer's state. A marker behind a
message that the packer is discarding, because it aborted the message for its TKEEP or length or
because a session ended, is still offered as the abort beat and ends the discard (cases 13 and 14).
These nets stay inside the block, so we time them from flop to flop through the packer's port
register at 12.5 ns and not against the 40% port budget. A layout of ``um_port_crossings`` as a unit
must give its ``core_*`` pins an internal budget for the same reason.

We estimated both sides with Yosys through the flow's synthesis script and OpenSTA at the slow
corner, on a wrapper of the crossing and the packer's port register. The run takes the port budget
and 0.35 ns of clock uncertainty, keeps every copy of a voted value apart, repairs fanout before
placement and has no wires. The estimate is a one-off check and is not kept.

========================================================  ==========  =========  =======
Worst path                                                Budget      Arrival    Slack
========================================================  ==========  =========  =======
``s_axisN_tkeep`` through the control parity into the     6.25 ns     3.80 ns    1.90 ns
port register (2.5 ns input delay)
``s_axisN_tdata`` through the data parity into the        6.25 ns     3.42 ns    2.28 ns
port register
``s_axisN_rst_n`` (1.25 ns input delay) to ``tready``     40% output  1.45 ns    1.95 ns
port flush state to the voted ready flag                  6.25 ns     2.61 ns    3.10 ns
read pointer through the head select into the packer's    12.5 ns     3.44 ns    8.49 ns
slot parity
``rows_available`` (5.0 ns input delay) through the       12.5 ns     6.52 ns    5.43 ns
packer's ready into the read pointer
FIFO storage into the packer's slots                      12.5 ns     2.38 ns    9.92 ns
                                                          max delay
crossing flop into a first synchronizer stage             5.0 ns      0.26 ns    4.53 ns
                                                          max delay
========================================================  ==========  =========  =======

Every path between the two clocks ends at a first synchronizer stage or starts at the FIFO
storage.

Egress rows and their check bits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A row keeps the code it has in today's output FIFO from the decode on the core side to the output
register on the port side. The core side lands each row with 8 check bits per 64-bit group and the
(8,4) code over its 4 metadata bits, both formed from the decoded row in the landing cycle, and with
the poison pattern on the check bits of all four groups when the RAM could not correct it
(:doc:`specification`, Output FIFOs). It writes the row into its bank as it is, so every flop from the
decode to the output register is covered by check bits.

The port side reads each bank's head through a syndrome register of 36 bits, the four group syndromes
and the metadata syndrome of that row. It is loaded in every port cycle, in a flush and a port reset
too, and has no reset. A row moves into the output register when its bank shows it (``read_empty``
low), the output register is free or its beat is taken, the syndrome computed from the entry in this
cycle equals the registered one, and the registered syndrome is correctable. The row is corrected by
the registered syndrome as it enters the three copies, together with a clear TUSER bit. Equal
syndromes give the same correction, so this is today's decode split into a syndrome stage and a
locate stage. A syndrome that changed since the last edge, through an upset of the entry or of the
register, holds the move for one port cycle, after which the register agrees again. As in today's
stage, the output register loads whenever it is free, and the check decides only whether the row
counts as moved.

We split the decode because the port side must close at 6.25 ns. Today's path from the ring head
through the decode into the stage's valid flag is estimated at about 6.1 ns at the slow corner
without wires (:doc:`specification`, Output FIFOs), and the bank select would add about 0.3 ns. By
the same estimates the longest port-side path is now the equality check: the 4:1 select by the voted
read pointer (0.6 ns), the syndrome (five levels of XOR2 and the XOR with the stored check bits,
about 2.1 ns), the five compares and their OR (about 1.4 ns) and the next read pointer and valid flag
(about 0.6 ns), so about 4.7 ns. The correction from the register to the output register takes about
2.8 ns, and the register's own load about 2.7 ns. The register adds no cycle. A row becomes visible
when its write pointer step reaches the second synchronizer stage, which is at least one port period
after it was written (`Constraints`_), so its syndrome is in the register by then and the row moves
at the next edge, as it would with the decode in one cycle.

A synthesis-only estimate of the egress crossing as built agrees with these figures (``make
egress-timing``, outside CI). Yosys maps the crossing with the flow's speed script onto the
slow-corner library, and OpenSTA times it without wires, with 0.35 ns of clock uncertainty and the
port budget. The port side is timed at 6.25 ns and the core side at 12.5 ns.

=============================================================  =======  ==========
Path                                                           Arrival  Slack
=============================================================  =======  ==========
read pointer copy, bank select, syndrome and equality check    4.69 ns  0.95 ns
into the read pointers and port state
port state or syndrome register into the output register       3.54 ns  2.15 ns
(select and correction)
bank head into a syndrome register                             3.00 ns  2.66 ns
output register to ``m_axisN_tkeep`` (40% output budget)       1.62 ns  1.78 ns
``m_axisN_rst_n`` to ``m_axisN_tvalid`` (20% input budget)     1.95 ns  1.45 ns
``m_axisN_tready`` into the output register (40% input         3.86 ns  1.83 ns
budget)
core side, register to register                                2.47 ns  9.48 ns
=============================================================  =======  ==========

Wires are left out, so the output paths in particular are far shorter than in a layout, and the
layout of ``um_port_crossings`` stays the sign-off for them.

A single upset on the egress path changes nothing at the port:

==============================================  ==================================================
Upset                                           Result
==============================================  ==================================================
data, check or metadata bit of a bank entry     corrected as the row enters the output register.
                                                In the port cycle before the move it holds the
                                                move for one cycle
syndrome register                               the move waits one port cycle for the register to
                                                agree again
one copy of the output register (data,          outvoted, and the copy takes the vote back at the
metadata or TUSER)                              next edge
one copy of a pointer, ``R``, ``G``, ``S``,     outvoted after the synchronizers, and the copy
``D``, the drop count, the stop flag or a       takes the vote back at the next edge
port flag, or a synchronizer flop of one copy
==============================================  ==================================================

The table holds for an upset that lands between the edges. As in today's output stage
(:doc:`known_issues`, Upsets), an upset of the head row that lands in the last 2.8 ns or so before
the edge at which it moves can reach the output register through the select and the correcting XOR
(about 1.9 ns) before the equality check has held the move, and all three copies take it. Every row
now passes a bank, so today's second window, from the RAM's read stage straight into the stage when
the ring is empty, is gone.

A head row whose registered syndrome cannot be corrected never moves, so the port offers the rows
ahead of it and then stops with ``tvalid`` low. That takes two upsets in one 64-bit group or in the
metadata of a row while it waits, or a row that landed poisoned. Once such a row is the next to move,
its bank shows it, the port side runs and the current syndrome equals the registered one, the port
side sets its stop flag. The flag sits in the port state's vote register and is cleared only by
``port_zero``, and the equality keeps an upset of the syndrome register or a slot not yet written
from setting it. The flag is set while the beat ahead of the row may still be offered, so
``RECEIVE_STATE`` can come before the sink takes that beat. Each copy of the
flag crosses through its own ``um_sync``, and the core side votes them and raises ``RECEIVE_STATE`` in
every cycle in which the flag is set and ``core_run`` is high. This takes the place of today's report
of an uncorrectable ring head. It comes a few core cycles after the row reaches the head, which
delivers nothing wrong, because the port has stopped. A poisoned row still raises ``RECEIVE_STATE`` on
the core side when it lands, as today. The class stays stopped until ``rst_n`` and raises
``RECEIVE_STATE`` again after every restart, because a restart leaves the crossing alone. The drop after
a port reset reads rows through the same check, so it also stops in front of such a row, whose TLAST
cannot be trusted. ``rst_n`` then flushes the row with the rest of the bank and clears the flag. If
the sink had the message open, the port closes it with the TUSER beat (`Core reset`_), where today
the message never shows TLAST.

Upsets in the crossings
~~~~~~~~~~~~~~~~~~~~~~~

We read every flop of ``um_sync``, ``um_async_fifo``, ``um_port_flush``, both crossings and
``um_egress_port`` for what one upset of it does. Most are kept in three copies that take the vote
back at every edge, so an upset is outvoted and gone after one edge of its own clock. The few
single flops are covered by parity or check bits, or only report status. The table gives the flop,
its copies, the effect of one upset that lands between edges and the cases that flip it. In the
case names ``N`` stands for a port clock of 40, 80 or 160 MHz.

============================  ======  ============================================  ================================================
Flop or field                 Copies  One upset                                     Flipped by
============================  ======  ============================================  ================================================
FIFO pointer copies           3       outvoted on its own side and, through its     ``upsets_ingress`` and ``upsets_egress`` of the
                                      own synchronizer, on the other                FIFO, ``copies_upsets_at_N`` (ingress),
                                                                                    ``traffic_upsets_N`` (egress)
pointer synchronizer stages   3       outvoted after the second stage for one or    the FIFO's upset cases,
                                      two reader cycles                             ``ingress_pointer_synchronizers_traffic_at_N``,
                                                                                    ``egress_other_copies``
flush core copies             3       ``S``, ``R``, ``G`` and the core side's two   ``upsets_in_run`` and ``upsets_in_flush`` of the
                                      flags are outvoted, so no flush starts or     flush (``S``, ``R`` and ``G`` only),
                                      ends                                          ``copies_upsets_at_N``, ``egress_other_copies``
flush port copies             3       ``D`` and the port side's two flags are       as above
                                      outvoted, as is every phase synchronizer
                                      stage
ingress port register entry   1       a data bit leaves the crossing with its old   ``control_parity_upsets_at_N`` (control parity
                                      parity in ``core_parity``, but the packer     bit), ``ingress_data_bit``,
                                      forms parity anew over the flipped data (see  ``ingress_data_bit_at_packer`` (expected
                                      below). A control bit raises ``core_fault``   failure), ``ingress_marker_on_first_beat``
                                      at the FIFO's head. A marker bit set on a
                                      first beat drops that beat there, with
                                      ``core_fault`` in the same cycle
ingress FIFO entry            1       as the port register entry. TLAST of a        ``ingress_stored_tlast``,
                                      middle beat reaches the packer set, with      ``ingress_tlast_in_take_cycle``,
                                      ``core_fault`` by the next core cycle         ``ingress_marker_in_take_cycle``. TKEEP bits are
                                                                                    read, not flipped
ingress port flags            3       outvoted, the port register's valid flag too  ``copies_upsets_at_N``,
                                                                                    ``port_register_valid_flipped_upsets_at_N``
ingress session, reset, open  3       the session, port reset and message open      ``copies_upsets_at_N``
                                      flags and their synchronizers are outvoted.
                                      The port reset level only feeds ``IN_RESET``
ingress ``fault_q``           1       ``core_fault`` for one core cycle with        ``ingress_fault_flag``
                                      nothing wrong, so the link fails
egress bank entry             1       corrected as the row moves. In the port       ``upset_bank_bit``, ``upset_in_flush``,
                                      cycle of a move or a drop read the changed    ``egress_last_in_drop_cycle``,
                                      syndrome holds it one cycle                   ``traffic_upsets_N``
egress syndrome register      1       holds the move or drop read one port cycle    ``upset_syndrome_and_pointers``,
                                      and never sets the stop flag                  ``upset_two_bits_stop``
egress port state             3       outvoted. The copies of the stop flag and     ``upset_output_copies``, ``upset_in_flush``,
                                      drop count cross on their own and are voted   ``traffic_upsets_N``
                                      on the core side
egress output register        3       outvoted, also during a port reset            ``upset_output_copies``,
                                                                                    ``upset_in_long_port_reset``
egress drop count and stop    3       synchronizer stages and the core copy of the  ``traffic_upsets_N`` (drop count stages),
                                      drop count are outvoted                       ``egress_other_copies``
egress port reset status      1       the flop or one of its two synchronizer       ``egress_port_reset_status``
                                      stages makes ``core_port_reset`` show a port
                                      reset for up to four core cycles, which only
                                      ``OUT_RESET`` reads
============================  ======  ============================================  ================================================

The random delay of ``um_sync`` adds flops only under ``UM_SYNC_RANDOM_DELAY`` in simulation, so
they are not in the table.

One row fails today. The plan has the packer's port register take the data parity from the
crossing (`What changes`_), but ``um_packer_ingress`` has no input for it yet and still forms the
parity from ``core_tdata``. A data bit that flips in the ingress port register or FIFO
therefore reaches the sequencer with parity that matches it, and the far end accepts it with a
good CRC. ``ingress_data_bit_at_packer`` shows this on the crossing's unit testbench and is kept
as an expected failure until the packer takes the parity.

Several rows end in a fatal cause rather than in nothing, and two of them need care. A spurious
``core_fault`` from ``fault_q`` fails the link although nothing was wrong. A control bit of an
ingress entry misframes the message that the packer takes, or drops a first beat, and
``core_fault`` only reports it. The packer forms parity of its own over the bits it took and plans
from them, so the fault must reach the packer's flag of a failing plan by the edge that captures
the first plan made from the beat, as the packer's own port register checks do
(:doc:`specification`, Single upsets). The crossing's unit testbench shows the fault, and no run
yet shows the flag. The egress port reset status has one copy where the ingress has three, so one
upset can show a port reset in ``PORT_STATUS`` that did not happen.

The table holds for an upset that lands between the edges. An upset late in a cycle can reach a
register through a short path before a check on a longer path from the same flop has seen it.
The storage of both FIFOs is written on one clock and read on the other, so such an upset lands
between a writer's edge and the reader's edge, and the register that takes it may be voted. We
found four such windows. A zero-delay simulation cannot land an upset between two paths of one
cycle, so five cases flip the bit in the cycle and hold the check at its settled value for that
cycle through a forceable net. Each fails and is kept as a strict expected failure. Without the
held check the same flips are caught (``upset_bank_bit``, ``egress_last_in_drop_cycle``,
``ingress_tlast_in_take_cycle`` and ``ingress_marker_in_take_cycle``). The egress cases run without
the egress crossing's checker, because its row-order assertion would stop the run at the escaped
row before the scoreboard names it.

================  ============================================  ======================  ================================  ==================================
Window            Short path                                    Check that misses       Outcome                           Case
================  ============================================  ======================  ================================  ==================================
egress move       bank head in the port cycle of its move,      syndrome and equality   a wrong row offered, with no      ``egress_row_bit_in_move_window``
                  through the select and correcting XOR into    check, about 4.7 ns     fatal cause
                  the output register, about 1.9 ns
egress drop read  bank head's TLAST in the cycle of a drop      syndrome and equality   the drop ends early and offers    ``egress_last_in_drop_window``,
                  read, through the select and metadata         check                   the cut message's tail as a       ``egress_last_row_in_drop_window``
                  correction into the drop flag                                         message, or goes on past TLAST
                                                                                        and drops the next message
                                                                                        uncounted
ingress take      FIFO head's TKEEP, TLAST or marker in the     control parity into     a message split or joined, or a   ``ingress_tlast_in_take_window``,
                  core cycle of the packer's take, through the  ``fault_q``, not        first beat dropped, with good     ``ingress_marker_in_take_window``
                  head select into the packer's port register   estimated               parity and no fault
                  (2.38 ns into its slots), the message open
                  copies and the read pointer copies
egress syndrome   syndrome register in the port cycle of a      equality check from     none while the equality is the    read, not tested
                  move, through the correction into the output  the same register       shorter path. Otherwise a row
                  register (about 2.8 ns) and the correctable   (about 2.0 ns)          moves uncorrected or the class
                  flag into the stop flag                                               stops with ``RECEIVE_STATE``
================  ============================================  ======================  ================================  ==================================

The path figures are the synthesis estimates above, without wires, and no run measures the
difference between two paths, so the width of each window is not known. Pointers, phases, flags
and drop counts have no such window. A copy that an upset flips in the writer's domain stays wrong
until the next edge of its own clock, which a reader at 160 MHz samples up to four times from a
writer at 40 MHz, and its synchronizer carries it two reader cycles more. It is still one copy of
three. Two good copies are at most one Gray step apart, and the bitwise majority of two such
values and any third value is one of the two, so the vote always gives a value that was held.

An upset flipped by a test must land at a falling edge of its own clock, before the bench samples
the handshakes for the coming edge. A flip later in the cycle can complete a handshake that the
bench has already judged idle, and the scoreboard then reports a lost beat that the port never
lost. We met this with a pointer synchronizer flipped mid-cycle at 40 MHz.

Flops
~~~~~

==============================================================================  ============
Item, per class                                                                 Flops
==============================================================================  ============
ingress storage (8 x 307)                                                       2,456
ingress port register (307)                                                     307
ingress pointers, synchronizers, flush phases, port flags and the port          about 165
register's valid flag, in three copies
egress storage, two banks (8 x 296)                                             2,368
egress output register, three copies of TDATA, dword count, TLAST and TUSER     783
egress syndrome registers, one per bank                                         72
egress pointers, synchronizers, flush phases, drop count, stop flag and port     about 240
state, in three copies
output FIFO that the egress crossing replaces (ring 1,184, stage 780, head,     -1,982
count and valid 18)
whole block, four classes with ``PORT_STATUS``, ``EGRESS_DROPS`` and cause 11     about 17,700
==============================================================================  ============

That is about 35% more flops than the 50,920 of the latest ``make synth`` of the whole design
(README, Measured results). Merging the ingress FIFO with the packer's 3-beat queue would save about
800 flops per port, but it changes the packer and is left for later.

Latency
~~~~~~~

Each direction adds two synchronizer stages, the step that uses the pointer and up to one cycle of
phase. Today the packer's port register takes a beat at the edge of its handshake. Now the port
register takes it there and writes it into the FIFO one port cycle later. The first core edge after
that write, at most one core cycle later, loads the first synchronizer stage, the next edge loads the
second, and the edge after that loads the packer's port register from the FIFO's head. A beat
therefore reaches the packer's port register one port cycle and just over 2 to 3 core cycles later
than today, plus the path into the first stage, and up to 4 core cycles with a first stage that takes
the write a cycle late. The egress crossing counts in the same way in port cycles. Today a landed row
can be offered from its landing edge. Now the row is offered from the second port edge after the
one that loads its write into the first stage, so ``m_axisN_tvalid`` rises just over 2 to 3
port cycles after the row lands (50 to 75 ns at 40 MHz, plus the path), and up to 4 (100 ns) with a
late first stage. No target covers the latency from port to port.

``latency`` in the ingress crossing's unit test measures single beats through an idle crossing, from
the handshake at the port to the edge at which the packer's port register takes the beat, with and
without ``UM_SYNC_RANDOM_DELAY``. The simulation has no path into the first stage.

==========  ========================  ==================  ========================
Port clock  Bound, plain (late)       Measured, plain     Measured, random delay
==========  ========================  ==================  ========================
40 MHz      50 to 62.5 (75) ns        50.5 to 53.8 ns     50.2 to 74.3 ns
80 MHz      37.5 to 50 (62.5) ns      37.5 to 49.9 ns     38.0 to 62.4 ns
160 MHz     31.3 to 43.8 (56.3) ns    32.8 to 42.9 ns     32.8 to 55.4 ns
==========  ========================  ==================  ========================

The egress latency is not measured yet.

The credit loop does not change, because credit is consumed after the ingress FIFO and returned before
the egress FIFO, and the ACK and NAK round trip does not pass through the message ports. The release
latency target (one round trip plus three flit times at x4) ends at the replayed flit's first beat
leaving the hold buffer, ahead of the unpacker, so it does not change either.

Resets
------

Each port has a synchronous active-low reset (``s_axisN_rst_n``, ``m_axisN_rst_n``), synchronous to its
own clock as ``rst_n`` is to ``clk``. A port reset is the AXI4-Stream reset of its port, so it must also
reset the source or sink on the other side. The block takes the first beat after a port reset as the
first beat of a message and expects the sink to have forgotten a message it had partly received.

We keep one rule. Only a core reset flushes a FIFO, and a port reset never moves a pointer that the
other side reads. While a port reset is low, the port side moves no data and its flush logic holds
(it zeroes nothing and leaves ``D`` alone), but its view of the core side goes on, so the port acts
in band once the reset ends. The reset clears the flag that the source or sink has a message open,
and while a flush is pending or the closing beat after one is owed, it also clears the output
register's valid flag (`Port resets`_). A port reset loses exactly the message it cut, and the
reference model can predict the loss from the port's own handshakes. A message is counted at most
once, in ``INGRESS_ABORTS``, ``EGRESS_DROPS`` or at the far end after a core reset, never in two of
them.

======================  ===============================================  ============================  ==========================
Reset alone             At the ports                                     Lost                          Counted
======================  ===============================================  ============================  ==========================
``s_axisN_rst_n``       ``tready`` low during the reset. The first       the one message the reset     ``INGRESS_ABORTS``, cause
                        cycle after it is ordinary when the source had   cut, if any                   ``INGRESS``, unless the
                        no message open, the FIFO has room and a                                       packer had already aborted
                        session is confirmed                                                           or discarded the message
``m_axisN_rst_n``       ``tvalid`` low during the reset. The first       the one message the reset     ``EGRESS_DROPS``, cause
                        cycle after it is ordinary when the reset cut    cut, if any                   ``EGRESS_DROP``, at the
                        no message                                                                     reset, unless a core reset
                                                                                                       had already cut it
``rst_n``               every port closed from the fifth edge of its     everything the block held,    at the far end, as today.
                        clock after the reset edge until its flush is    as today                      ``EGRESS_DROPS`` and cause
                        done. A cut input message is drained to TLAST,                                 11 are cleared
                        and a cut output message is closed with TUSER
======================  ===============================================  ============================  ==========================

``s_axisN_tready`` and ``m_axisN_tvalid`` come from voted flags of the port side gated with their
port reset input, so neither is high in the first cycle of a port reset. The handshake inputs
``s_axisN_tvalid`` and ``m_axisN_tready`` are gated with the same input, as the block's port gate
does for ``rst_n`` in this release, so the port side never takes a transfer that the other side does
not see. The flags are computed in every cycle, during a port reset too, so the first cycle after a
reset can be ordinary. In a cycle of the reset in which the port side sees a flush pending they are
computed low, so a port whose reset ends during a flush neither takes nor offers a beat until the
flush is done.

The message ports leave the block's port gate (``ports_open`` of the reset tree, :doc:`specification`,
Clock and reset), because it is a flop on ``clk`` and cannot gate a port clock's handshake without a
crossing of its own. A core reset closes them through their crossings instead (`Core reset`_). The APB
port and ``irq`` keep the gate and the interface's Reset table.

Port resets
~~~~~~~~~~~

While ``s_axisN_rst_n`` is low, ``s_axisN_tready`` is low and the FIFO keeps its pointers and
contents. The port register keeps its beat too, because the crossing logic holds. The port side keeps
a flag that its source has a message open (the last beat taken had no TLAST). If it was set when the
reset came, a reset marker is owed, and the port side takes no beat until the marker has entered the
port register. The reset clears the flag, because the source has forgotten the message, and with it
a drain owed after a core reset (`Core reset`_).

The marker goes through the port register like a beat. A beat taken in the cycle before the reset is
still in the register when the reset ends, and it is written into the FIFO first, so the marker
follows every beat taken. The marker enters the register in the first cycle after the reset in which
the register will be free at the next edge, which is at once when the register is empty or the FIFO
has room for its beat. Take case 1, where beat 1 was taken at the edge before the reset. In the first
cycle after the reset beat 1 is written into the FIFO and the marker enters the register, and the
marker is written a cycle later. With a full FIFO and a ninth beat in the register (case 3), the
packer must take one beat before the register's beat moves and the marker enters the register, and
a second before the marker moves and ``tready`` can rise. Clearing the register at a port reset
instead would lose a TLAST beat taken just before it (case 2) and join the message to the next one.

The core side hands every beat ahead of the marker to the packer. If the last beat handed over had
no TLAST, the core side hands over an abort beat in place of the marker, with TLAST set, TKEEP
``0xFFFFFFFE`` and zero data. Otherwise the marker is dropped, which only an upset can bring about
(`The ingress crossing`_). The packer treats the abort beat by its existing rules. If the message is
open, the beat is a last beat whose TKEEP is not a run of whole dwords, so the packer aborts the
message and counts it. If the packer is already discarding the message, because it aborted it for a
TKEEP or length violation or because a session ended, the beat only ends the discard and nothing
more is counted. A marker owed is forgotten in every flush cycle, because the flush closes every
message, and that includes a marker owed to a port reset that started before the port side saw the
flush.

While ``m_axisN_rst_n`` is low, ``m_axisN_tvalid`` is low. The port side keeps a flag that its sink
has a message open (the sink took a beat without TLAST and has not been reset since). A port reset
clears it, and if it was set, the port side was running (``port_run``) and no closing beat was owed
or offered, the reset counts one dropped message at once and starts a drop. The drop discards the
beat in the output register and then every row read from the banks through the check of
`Egress rows and their check bits`_, until it has discarded one with TLAST. If the sink had no
message open, nothing is dropped and the first cycle after the reset offers the beat that the output
register holds, the first of the next message. The rows of a dropped message were freed as they left
the RAM, so credit is not affected. The count is a 3-bit Gray counter kept in three copies, each
crossing to the core through its own ``um_sync`` and voted there. It cannot alias, because each
counted message takes a port at least two of its own cycles (a reset and a taken beat), so the
counter moves at most once per core cycle even at 160 MHz.

A port reset while a flush is pending counts nothing and starts no drop, because the port side is
not running. In every cycle of the reset in which the port side sees the flush pending, it clears
the output register's valid flag and a closing beat owed. The core reset has already lost whatever
the register holds, and a beat held for the sink belongs to a message that the sink has now
forgotten. Offered after the reset, it would give a sink that had taken the head of a message its
tail as a whole message (case 25).

The same holds after the flush for as long as the closing beat is owed, that is until the sink
takes the beat held through the flush. A port reset in that time clears the valid flag together
with the closing beat and counts nothing, because the held beat belongs to a message that the core
reset cut. Take a 4-beat message on ``m_axis1`` of which the sink has taken beat 0 when ``rst_n``
falls, with beat 1 held through the flush. If ``m_axis1_rst_n`` goes low before the sink takes
beat 1 and beat 1 were offered after the reset, it would start a message that no closing beat
ends, and the next session's first message would be joined to it. A held first beat of the next
message goes the same way, as does a closing beat already offered.

A drop that a port reset starts discards the beat in the output register in the first cycle of
the reset and reads rows from the banks only after the reset has ended, one per port cycle.

Take an 8-beat message on ``m_axis1`` of which the sink has taken beats 0 to 2. A one-cycle port reset
counts the message and starts the drop, which discards beats 3 and 4 from the FIFO. If ``rst_n`` now
falls while beats 5 to 7 are still in the receive RAM, the flush ends the drop, because the core reset
loses the rest of the message. The sink gets no closing beat, because its flag was cleared by its own
reset, and the first message of the next session is offered whole. ``EGRESS_DROPS`` counted the
message a few core cycles after the port reset and is cleared by ``rst_n`` like every counter.

Core reset
~~~~~~~~~~

``rst_n`` resets every core unit as today and flushes every port FIFO. The port logic itself is not
reset. The crossings' core sides take their reset from the reset tree like every unit, because
``rst_n`` arrives with the full port input delay and drives only the tree's first flop. They
therefore enter reset two cycles after ``rst_n`` and take their reset values at the second ``clk``
edge after the first one at which ``rst_n`` is low, whatever the length of the reset
(:doc:`specification`, Clock and reset). We call it the reset edge. It is the third edge at which
``rst_n`` is low when the reset lasts three cycles or more. ``S`` is set from the reset edge, and
the edges of a port's clock are counted from it. The flush request reaches the port's logic by the
fourth of them (5 ns of path, a first synchronizer stage that may resolve late, and the second
stage), so the port takes or offers no new beat at the fifth edge or later. No synchronous logic can
close a port sooner, because the core reset is asynchronous to the port clock. A message port can
therefore still take or offer a beat up to two core cycles and four port cycles after the first
``clk`` edge at which ``rst_n`` is low (75 ns with a port at 80 MHz), where the APB port closes
after one core cycle. A beat taken then is lost with the flush like any transfer before the reset.
The specification will state this bound, and the checkers test exactly it.

An ingress port keeps ``tready`` low from then until the flush is done and a session is confirmed.
Beats it took before it closed are dropped with the FIFO. If its source was in the middle of a message,
the port side then takes and discards the source's beats up to TLAST, as the packer does at a session
end, so the next message starts clean. This drain starts as soon as the flush is done and does not
wait for a session. A port reset ends it, and one during the flush cancels it before it starts,
because the source has then forgotten the message (`Port resets`_). The source's first new message
is therefore never discarded.

An egress port keeps a beat that it already offers until the sink takes it, as AXI4-Stream requires,
or until its own port reset, and offers nothing else until the flush is done. The flush clears the
output register's valid flag unless its beat is being offered, and the data copies keep voting. If
the sink is then in the middle of a message, the port loads one closing beat into the three copies,
with TLAST and TUSER set, a dword count of zero (so TKEEP is all ones) and zero data, and the sink
must discard a message whose last beat has TUSER set. This is why ``m_axisN_tuser`` is added.
Without it a sink that was not reset would join the head of the cut message to the next one. A port
reset while the closing beat is owed or offered cancels it and counts nothing, because the message
was already lost to the core reset. The flush also ends a drop in progress, as in the example above.

The port zeroes its drop count and its stop flag with its pointers in every flush cycle, and the core
side holds its own copy of the count at zero and ignores the count and the flag while a flush is
pending. Without this a port that had dropped two messages (count ``011``) would be seen against a
core copy that ``rst_n`` had cleared, and two drops would be counted that never happened after the
reset.

Flush protocol
~~~~~~~~~~~~~~

A flush uses a request phase ``R``, a grant phase ``G`` and a start flag ``S`` in the core domain and a
done phase ``D`` in the port domain. The phases are 2-bit Gray values (``00``, ``01``, ``11``, ``10``)
and move at most one step per cycle of their own clock, so each crossing sees a value that was held.
``S`` is set by every core cycle in which the crossing's core side is in reset, which follows ``rst_n``
two cycles late (`Core reset`_). A flush is pending while ``S`` is set or ``R != G``. ``R``, ``G``,
``S`` and ``D`` are each kept in three copies in ``um_port_flush``, every copy crosses through its own
``um_sync``, and the copies are voted after it, so one upset of a phase, of ``S`` or of a synchronizer
flop neither starts nor ends a flush. ``R`` and ``G`` keep their values through a core reset, which
only sets ``S``, and ``D`` keeps its value through a port reset.

1. At the reset edge, and at every later core edge in reset, ``S`` is set and ``R`` takes one Gray step
   if it equals ``G``. Once the reset has ended, and while ``S`` is set, ``R`` takes one step in every
   cycle in which it equals ``G`` or the ``D`` that the core side sees, and ``S`` clears in the first
   cycle in which ``R`` differs from both. A reset while a flush is pending therefore starts a new
   flush only if the core side had already seen the port side's answer to the old one.
2. While the port side sees ``S``, or sees ``R != D``, it stops moving data and zeroes its pointers,
   drop count and stop flag in every cycle (``port_zero``). From the cycle after its first zero, and
   while it does not see ``S``, ``D`` takes one Gray step per cycle until it equals ``R``.
3. The core side zeroes its pointers and its copy of the drop count and drops the contents
   (``core_zero``) from the second cycle in a row in which it sees ``D = R`` with ``S`` clear, for as
   long as ``R != G``. From the cycle after its first zero ``G`` takes one Gray step per cycle until it
   equals ``R``, and the core side moves data again from that cycle on (``core_run``, which also needs
   its reset high).
4. The port side moves data again from the second cycle in a row in which it sees ``G = D = R`` with
   ``S`` clear (``port_run``). ``port_pending`` is high whenever it does not see that.

Take a one-cycle reset with both clocks at 80 MHz and ``R = G = D = 01``. At the reset edge ``S`` is
set and ``R`` steps to ``11``, and ``S`` clears at the next edge. The port side sees ``S`` or the new
``R`` two or three port edges after the reset edge, zeroes, and one cycle later steps ``D`` to ``11``.
The core side sees that ``D`` two or three core edges later, zeroes from its second view and steps
``G`` to ``11`` one cycle after that, when it runs again. The port side sees ``G`` two or three port
edges later and runs from its second view.

The waits and holds in these steps have these reasons:

* Every signal that crosses is a flop output, but a first synchronizer stage can take its input one
  cycle late. The core side launches ``G`` one cycle after it zeroed its pointers, and a port slower
  than ``clk`` can still see that ``G`` one port cycle before the zeroed pointers. The second view in
  step 4 covers it. In the same way the port side launches ``D`` one cycle after its first zero, and
  a port faster than ``clk`` can show the core side that ``D`` one core cycle before its zeroed
  pointer, which the second view in step 3 covers. With both views the core side zeroes at the
  fourth core edge after the port side's pointer last changed or later, and the port side moves at
  the fourth port edge after the core side's zero or later, which is the order that the crossing
  FIFO's proof assumes (`Proof of the crossing FIFO`_).
* The port side acts at once on ``S`` or a new ``R``. It stops in the cycle after its view changes,
  which keeps the closing bound of `Core reset`_: it moves no data at the fifth port edge after the
  reset edge or later while the flush is pending. A view in which ``S``, ``R`` and ``G`` disagree for a
  cycle, because their synchronizers took them one cycle apart, cannot start a run, because a run
  needs two views in a row.
* ``S`` holds ``D`` while ``R`` may still be stepping. A step of ``R`` can land on ``G`` for one cycle
  (``R`` three steps ahead of ``G``, from power-on values or after core resets that each come once
  the core side has seen the answer to the last), and a port side that ignored ``S`` would step ``D``
  to that ``R``, see ``G = D = R`` and run before the core side had zeroed. Up to 160 MHz the port
  side sees that ``R`` for only two or three of its cycles, in which the step of ``D`` and the two
  views of step 4 must all fit, and a copy without ``S`` passed the unit test there. At 320 MHz it
  runs. We have not shown that three cycles are always too few, and we keep ``S`` so that the rule
  does not rest on the clock ratio.
* ``G`` steps one Gray step per cycle instead of jumping to ``R``. A jump of two steps changes both bits
  at once, which a first stage can take half old and half new. Neither the simulation's random delay
  nor the proofs' synchronizer produce such a mix, so with single steps every value that the port side
  can see is one that the models also show. It costs up to two core cycles per flush.
* ``R`` steps off the ``D`` it sees only after the reset, because during a power-on reset that view can
  still be a power-on value of the synchronizer. After the reset the view is settled, and ``S`` does
  not clear until ``R`` differs from it.

A reset that comes while a flush is pending, before the core side has seen the answer, joins that
flush, and the core side may then zero and run again while a slow port side still sees its ``S`` and
zeroes. The port side has not moved since its last zero, so these zeros change nothing, and the
checker and the proof accept a port zero during a core run only in that case.

While its port reset is low the port side's flush logic holds. It zeroes nothing, ``D`` does not move
and the flag of its first zero is cleared, so that ``D`` moves at least one cycle after the zero that
follows the reset. ``port_pending`` and ``port_run`` are still computed from what the port side sees,
and ``port_run`` is not gated with the port reset, because the crossings gate their handshakes with
the port reset themselves. Outside flush cycles every Gray pointer, phase and drop count changes by
at most one bit per cycle of its own clock. A flush may zero a pointer or the drop count at once,
which is safe because nothing uses a crossed pointer, count or flag while a flush is pending.

The core side may run again before the port side does. For an ingress FIFO this changes nothing,
because the core side finds the FIFO empty until the port side writes. For an egress FIFO the core
side may write rows while the port side still waits for its second view of ``G``, which the port side
reads only after the zeroed pointer and the writes after it have crossed. The crossing FIFO's proof
and its unit test assume the stricter order, in which the core side moves only once the port side
runs, and the bounded proofs of the flush with the FIFO below do not reach the end of a flush. The
case is covered in simulation only, by ``test_port_flush_fifo``, which drives an egress and an
ingress FIFO from the flush under random core and port resets at 40, 80 and 160 MHz with the checkers
of both bound. In the egress runs the core side wrote 69, 32 and 16 rows in all while the port side
had not yet run again, and the FIFO's checker judges every read against the true occupancy.

At power-on every crossing flop holds any value, and a port clock may start before or after ``rst_n``
rises. Two rules put the crossing in order:

* ``rst_n`` is low for at least three core cycles, so that the first cycle after the crossing's reset
  compares ``R`` with a ``D`` that the port held and not with the power-on value of a synchronizer.
  ``R`` then differs from the port's ``D``, and the core side waits for the port side however late its
  clock starts. Later core resets may be one cycle long.
* A port reset is low at the first four edges of its clock that follow the reset edge. For a port
  clock that starts after the units leave reset these are its first four edges. The flush itself needs
  three, because from the third port edge after the reset edge the port side sees ``S`` set or the
  stepped ``R`` whatever its synchronizers held at power-on. The fourth is for the crossings, whose
  flags behind ``tready`` and ``tvalid`` are computed in the reset's last cycle from that view (`Resets`_).

The reset edge is counted because ``R`` steps there. ``S`` alone can be missed. A port at 40 MHz may
have a single edge while ``S`` is set at power-on, and its first stage may take ``S`` late there. In a
first version ``R`` stepped one cycle after ``S`` was set, and the bounded proof found a port side that
left its reset three edges after the reset edge with neither ``S`` nor the new ``R`` in view, saw
``G = D = R`` in power-on values and ran on power-on pointers. The flags must be computed low during
the reset, not held. A valid flag held from power-on would be high in the first cycle after the reset,
with the register's power-on contents, and a beat offered in that cycle counts as being offered, so
the flush would keep it for the sink.

If a port clock stops, the flush of that port waits and the other ports are not affected.

The rules above were settled by proof, model and simulation runs, each against a copy of the module
with one rule changed. The unit test is ``test_port_flush``, and its checker is bound to every run.

=========================================  ==========================================================
Rule changed in the copy                   Result
=========================================  ==========================================================
``R`` steps one cycle after the reset      bounded proof of the flush fails at step 10: the port side
edge, as ``S`` is set                      runs on power-on pointers after a port reset of three
                                           edges. The unit test passes
the port side ignores ``S``                Murphi model fails after 25,929 states (ingress, port clock
                                           running): ``R`` steps onto ``G``, ``D`` follows and the
                                           port side writes against a read pointer the core side has
                                           not zeroed. The unit test fails only with the port at
                                           320 MHz (``request_through_grant``,
                                           ``a_port_moves_in_run``)
the core side zeroes on its first view     unit test fails: the core side zeroes at the third core
of ``D = R``                               edge after the port side's zero (``a_core_zero_settled``)
the port side runs on its first view of    unit test fails: the port side moves at the third port
``G = D = R``                              edge after the core side's zero (``a_port_run_settled``)
``D`` steps in the cycle of its first      unit test passes. The core side's second view already
zero                                       puts its zero at the fourth core edge after the port
                                           side's zero. Kept as a margin of one port cycle per flush
``G`` jumps to ``R``                       only the one-step assertion fails (``a_grant_one_step``).
                                           Kept out for the reason above
``R`` also steps off ``D`` during the      Murphi model passes (ingress, port clock running,
reset                                      1,378,690 states) and so does the unit test. Kept out for
                                           the reason above
=========================================  ==========================================================

An earlier build of the module had two more rules that this one leaves out. Its port side acted only
on a view of ``S``, ``R`` and ``G`` that had not changed for three of its cycles, and its ``D`` stepped
only after two zeroing cycles. The second views above cover what these covered, as the copy with
``D`` stepping at the first zero shows, and the port side stops sooner without the first.

The protocol is checked in Murphi by ``make model`` (``model/port_flush.m``), in each direction with
the port clock running during the power-on reset and again with it free to start at any time after.
The model follows the rules as built: ``R`` steps off ``G`` at every reset edge and off ``D`` after the
reset, the core side zeroes on its second edge that sees ``D = R`` and steps ``G`` one step per edge
after that, and the port side runs on its second edge that sees ``G = D = R``. It has one FIFO of
depth 2, up to three core resets at any time (two in ``port_flush_late_out``, which ran 551 s with
three), any power-on values in the crossing flops, and synchronizers that deliver the other side's
register values in order but may skip any of them. A pointer or drop count that jumps is seen as noise
until its next value. It has one copy of each value, so the three copies and their votes rest on the
RTL, its upset tests and the checker. The egress runs also let a port reset cut one message while the
port runs. The model checks that no side writes a full entry or reads an empty one, that a running
side never uses a pointer or drop count that is noise, that the core side never counts a drop the port
side did not make and loses none while both run, and that both sides can always run again. It leaves
out data values, the marker, the drop and the closing beat, the second egress bank, and what a port
reset does besides holding the crossing at clock start and counting a cut message. A value that
changes is delivered whole, so ``S``, ``R`` and ``G`` are seen together, and a first stage that takes a
value late is not modelled. The second views, the one-step rule for phases and the cycle between a
pointer and its phase rest on the bounded proof of the flush, the unit test with its checker and the
crossing audit, not on the model. All four runs pass in ``make model``, with the figures below (states, and seconds of search
reported by rumur, of two runs on a loaded 8-core machine):

==========================  ==============  ===========  ================
Run                         Port clock      States       Time
==========================  ==============  ===========  ================
``port_flush_in``           running         1,014,500    91 s and 40 s
``port_flush_out``          running         2,820,578    193 s and 123 s
``port_flush_late_in``      starts late     2,714,125    158 s and 135 s
``port_flush_late_out``     starts late     3,087,036    174 s and 114 s
==========================  ==============  ===========  ================

Earlier drafts failed in earlier versions of the model. In the first, a port reset also started a flush,
and a port reset during the acknowledge made the core side take a stale acknowledge and drop beats
written after the flush. In the second, a core reset during the release made the core side take the
acknowledge of the previous flush, and the port side then zeroed its pointer while the core side read
it. The phases fix both, because an acknowledge carries the phase of the request it answers. The third,
with 1-bit phases, fails once the port clock may start after ``rst_n`` rises. The port's power-on ``D``
can equal the toggled ``R``, so the core side uses the port's power-on pointer, and a port whose
synchronizers still hold power-on values can run on them. A port side that stepped ``D`` towards a
power-on view left old values of ``D`` that the core side later took for acknowledges, hence the hold
during the port reset.

Ports and registers
-------------------

=====================  =====  =======  =================================================================
Port                   Dir    Width    Meaning
=====================  =====  =======  =================================================================
``s_axisN_clk``        in     1        clock of ``s_axisN_*``, 40 to 160 MHz
``s_axisN_rst_n``      in     1        synchronous active-low reset of ``s_axisN_*``
``m_axisN_clk``        in     1        clock of ``m_axisN_*``, 40 to 160 MHz
``m_axisN_rst_n``      in     1        synchronous active-low reset of ``m_axisN_*``
``m_axisN_tuser``      out    1        set on the last beat of a message that the sink must discard
=====================  =====  =======  =================================================================

Every other ``s_axisN_*`` and ``m_axisN_*`` signal becomes synchronous to its port clock, and these
rules of the interface change:

* At power-on ``rst_n`` is low for at least three ``clk`` cycles. Each port reset is low at the
  first four edges of its port clock that follow the reset edge, which at power-on is the third
  ``clk`` edge at which ``rst_n`` is low (`Flush protocol`_). For a port clock that starts after the
  units leave reset these are its first four edges. A port clock may start before or after ``rst_n``
  rises.
* The message ports no longer follow the Reset table of the interface. A core reset closes a message
  port from the fifth edge of its clock after the reset edge, the second ``clk`` edge after the first
  one at which ``rst_n`` is low (`Core reset`_), and its own port reset closes it at once.
* A message that ``rst_n`` cuts at an output after some of its beats were taken ends with the closing
  beat, where today it never shows TLAST and the sink must drop it on its own. This includes a message
  whose class had stopped in front of a row that could not be corrected.
* ``tready`` follows a session end or confirmation up to one core cycle and four port cycles late.
* ``tready`` no longer depends on credit. It is low when the FIFO and the port register in front of
  it are full, which happens once they hold nine beats that the packer could not take, whatever the
  pauses of the source.
* A message still in the FIFO when a session ends never reached the packer, so it is sent in the next
  session. A message offered between a ``CTRL.RESTART`` write and the session end is therefore either
  discarded and counted in ``INGRESS_DROPS`` or sent in the new session, never both, which changes
  that row of the interface's requests that meet.

=======  =============  ======  =====================================================================
Offset   Register       Access  Fields
=======  =============  ======  =====================================================================
0x03C    PORT_STATUS    RO      3:0 IN_FLUSH, 7:4 OUT_FLUSH (flush of that port pending), 11:8
                                IN_RESET, 15:12 OUT_RESET (port reset low, through a synchronizer)
0x0C4    EGRESS_DROPS   RC      messages dropped at an output because its port was reset while the
                                message was partly delivered (32 bits, saturating)
=======  =============  ======  =====================================================================

``EGRESS_DROPS`` follows ``RECEIVE_DISCARDED`` at 0x0C0. Interrupt cause 11, ``EGRESS_DROP``, is set
when ``EGRESS_DROPS`` counts. ``PORT_STATUS`` reads ``0x000000FF`` in the first ordinary cycle after
a core reset (cycle ``k + 3`` of the interface's Reset table) when no port is in reset, because no
flush can be done by then, and each flush bit clears when its flush is done. The registers take
their status through an input stage that is reset to zero, which would read as no flush pending in
that cycle, so the stage's eight flush bits are reset to one and the register's reset value is
``0x000000FF``. A port reset shorter than about three core cycles may not show in ``IN_RESET`` or
``OUT_RESET``.

What changes
------------

========================================  ==================================================================
Place                                     Change
========================================  ==================================================================
``rtl/lib/um_async_fifo.sv`` (new)        Gray pointers in three copies per side, each through its own
                                          ``um_sync`` and voted after it, flop storage, zero inputs in place
                                          of a reset, the writer's free count, one write and one read clock.
                                          It has no flush of its own
``rtl/lib/um_port_flush.sv`` (new)        ``R``, ``G``, ``S`` and ``D`` in three copies, each through its own
                                          ``um_sync`` and voted after it, and the outputs of the table in
                                          `The crossing FIFO`_
``rtl/ports/um_ingress_crossing.sv``      one ``um_port_flush`` and one ``um_async_fifo`` of 8 x 307 bits,
(new)                                     a port register with the data parity formed on the port side,
                                          reset marker, source drain after a flush, session level, and on
                                          the core side the check of the control parity and the abort beat
``rtl/ports/um_egress_crossing.sv``       one ``um_port_flush`` shared by two ``um_async_fifo`` banks of
(new)                                     4 x 296 bits, the drop count and the stop flag, the syndrome
                                          registers and the correction, the output register in three
                                          copies, the drop after a port reset and the closing beat
``um_rx_message_buffer``                  ``um_output_fifo`` removed. It lands rows with their check bits in
                                          the banks of the four egress crossings through a new interface,
                                          requests a class only while its crossing's core side runs and
                                          its banks' free counts leave room for the rows in flight, and
                                          reports a row that cannot be corrected from a poisoned landing
                                          and from a crossing's stop flag
``um_output_fifo`` and its checker        removed. The checker's assertions (rows in order, a beat held
                                          until taken, valid only from a move, no uncorrectable row moved,
                                          the stop held) move to the egress crossing's checker
``um_msg_unpacker``                       its egress port becomes the bank interface, and the gating of
                                          ``tvalid`` and ``tready`` with its reset moves into the crossings
``um_packer_ingress``                     the port register takes the data parity with the beat instead of
                                          forming it
``rtl/ports/um_port_crossings.sv``        the eight crossings in one module, so that ``make pnr`` lays
(new)                                     them out as a unit (`Constraints`_)
``um_link``                               new clock, reset and TUSER ports and ``um_port_crossings``. The
                                          message ports leave ``ports_open``, and the reset tree gets one
                                          more unit reset, for the crossings' core sides
``um_registers``                          ``PORT_STATUS``, ``EGRESS_DROPS`` and interrupt cause 11
``sw/um_link_regs.h``                     the two registers, their fields and cause 11
``um_sync``                               a random extra cycle per bit in simulation under
                                          ``UM_SYNC_RANDOM_DELAY``. The crossings tie its ``rst_n`` high
``syn/constraint.sdc``, ``syn/sta.tcl``   port clocks with their uncertainty, clock groups, crossing delays,
                                          the input delay of the port resets and the crossing audit
``syn/config.mk``                         ``um_port_crossings`` among the units that synthesis keeps and
                                          ``make pnr`` lays out
``dv``, ``formal``                        port clocks and resets in the testbenches, checkers, model rules,
                                          a crossing testbench with upset cases, and its proofs
``doc``                                   the interface's ports, Reset, registers and requests that meet,
                                          and the specification's Clock and reset and Output FIFOs
========================================  ==================================================================

The sequencer and everything behind it keep their RTL, and so does the packer apart from its port
register.

Constraints
-----------

.. code-block:: tcl

   set port_period 6.25
   foreach port {s_axis0 s_axis1 s_axis2 s_axis3 m_axis0 m_axis1 m_axis2 m_axis3} {
     create_clock -name ${port}_clk -period $port_period [get_ports ${port}_clk]
     set_clock_uncertainty -setup [expr {$clock_jitter + $expected_skew}] [get_clocks ${port}_clk]
     set_clock_uncertainty -hold $expected_skew [get_clocks ${port}_clk]
   }
   set_clock_groups -asynchronous -allow_paths -group clk \
     -group s_axis0_clk -group s_axis1_clk -group s_axis2_clk -group s_axis3_clk \
     -group m_axis0_clk -group m_axis1_clk -group m_axis2_clk -group m_axis3_clk
   set_max_delay -ignore_clock_latency 5.0 -from $crossing_flops -to $sync_first_stages
   set_max_delay -ignore_clock_latency $reader_period -from $fifo_storage -to $fifo_readers
   set_false_path -hold -from $crossing_flops -to $sync_first_stages
   set_false_path -hold -from $fifo_storage -to $fifo_readers
   foreach port {s_axis0 s_axis1 s_axis2 s_axis3 m_axis0 m_axis1 m_axis2 m_axis3} {
     set_input_delay -max [expr {0.20 * $port_period}] -clock ${port}_clk [get_ports ${port}_rst_n]
   }

The collections come from the instance names of the crossing modules. Hold is not checked across the
groups, because their edges have no fixed relation. The port budget of today's SDC (40% of the period
for the neighbour's logic, 5% as its fastest path) applies to each message port against its own
clock, with one exception. A port reset input gets 20% of the period instead of 40%, because it
reaches ``tvalid`` or ``tready`` through one AND gate and an AXI4-Stream reset comes from a reset flop
on the neighbour's side. That leaves 40% of the period for the gate and its wires, 2.5 ns at 160 MHz,
the same time that ``rst_n`` had to reach ``s_axisN_tready`` at 80 MHz before the block's own port
gate became a flop. ``make synth`` and the layout of ``um_port_crossings`` time this path at 160 MHz,
and a failure there is fixed in the RTL or the floorplan, not by a lower port clock. Each port clock
takes the uncertainty of ``clk`` until its tree is built, because nothing better is known of it.

``make pnr`` lays the design out unit by unit (README), so logic placed directly in ``um_link`` would
be timed with wires by no run. The crossings therefore sit in ``um_port_crossings``, which is laid out
as a unit of its own with the message ports on its pins, and the port paths at 160 MHz are signed off
there. They are tight. In the whole-instance placement of this release (README, Measured results) the
output stage's flops reached ``m_axisN_tvalid`` in 4.5 to 5.2 ns, while a 160 MHz port leaves 3.4 ns
after its 40% output delay and the clock uncertainty. The port side of each crossing, and above all
its output register, must therefore be placed at its port's pins, in the unit and later in the whole
instance.

Every signal into a first synchronizer stage gets a maximum delay of 5.0 ns, below the 6.25 ns period
of the fastest clock. The bits of one Gray pointer must reach the other domain within one source period
of each other, or the destination could combine bits of two steps into a value the pointer never held.
OpenSTA has no ``set_bus_skew``, so we bound the delay of each bit, which bounds the skew. The same
bound makes the phase rule work, because a phase is launched at least one source cycle after the
pointers it vouches for. The bound applies to each copy of a value on its own, and the vote after the
second stages gives a held value whichever copies are a step ahead. A path from FIFO storage to the
reader gets one period of the reader's clock, because the reader uses an entry at least one of its
periods after the pointer step reaches the second stage. On the egress port side the readers are the
syndrome registers, the output register and, through the equality check, the read pointers and the
port state, and the longest of these paths is the 4.7 ns estimated above.

The OpenSTA of this flow drops a ``set_max_delay`` between the clocks of a plain ``-asynchronous``
group. On a two-flop netlist run through ``sta`` the path reported as unconstrained, and with
``-allow_paths`` the maximum delay was checked. Every other path between two clocks is then timed
against an arbitrary pair of edges, which the crossing audit below catches.

CDC checks
----------

No CDC tool is available here, and the project writes none. Verilator 5.052 has no clock-domain
analysis, and slang and Verible only elaborate, lint and format. What we can use is SymbiYosys with
several clocks (its multiclock mode through Yosys's ``clk2fflogic``, not yet tried in this project),
OpenSTA's paths between clocks, rumur, and simulation. The crossings are checked four ways:

1. Structure, reviewed against the RTL. Every signal that crosses is a flop output into the first
   stage of a ``um_sync`` (one copy of a Gray pointer, the drop count, a phase, ``S``, the stop flag or
   a port flag), every vote sits after the second stages, and FIFO storage is read only through the
   reader's own pointer.
2. A crossing audit in ``syn/sta.tcl``. For each ordered pair of clocks, ``report_checks`` lists the
   endpoints of the paths between them. The run fails on an endpoint that is not a first stage inside
   a crossing or a flop fed from FIFO storage, and on a path to a first stage with a cell other than a
   buffer after the launching flop.
3. The formal proofs and the Murphi model.
4. Simulation with random clock ratios, jitter and a random synchronizer delay.

None of this computes a metastability MTBF or looks at clock glitches. Reconvergence is limited by
design to the bits of one Gray value and to the order of a pointer and its phase, which the model and
the proofs cover.

Verification
------------

The proofs are set out in `Proof of the crossing FIFO`_. SymbiYosys proves ``um_async_fifo`` alone,
with 4 entries of 2 data bits, by k-induction. Both clocks are free, and the first stage of every
synchronizer may take a changed input one cycle late. The proof assumes an order of the two zero
inputs in which the core side moves only once the port side runs again. Under that order no full
entry is written and no empty one read, judged against the true occupancy, ``write_free`` never
promises more room than there is, and a followed entry is read once, in order and with its data,
unless a flush drops it. The egress crossing as built does not keep that order, because its core
side may write rows before the port side runs again (`Flush protocol`_). The k-induction is
therefore not claimed for that case, which only simulation covers (``test_port_flush_fifo``).

``um_port_flush`` has bounded proofs only, on its own and driving the FIFO in each direction. Their
depths cover power-on, the start of the first flush and one flush from a settled run in its quickest
order of edges, and nothing beyond. No proof shows that both sides run again after a reset, which is
left to the Murphi model and the unit tests. The proofs with one copy or synchronizer flop free to
take any value for a cycle are not built. Each property has a concurrent SVA twin in Verilator.

The crossing gets its own unit testbench, and the top-level testbench gets eight port clocks and resets
per instance. cocotb's ``Clock`` has a fixed period, so the port clocks are driven by a coroutine that
draws every half period. Under a simulation define ``um_sync`` holds a changed input one extra cycle at
random (`Random synchronizer delay`_), so no test relies on the exact synchronizer latency.

==============================  ===============================================  =====================================
Run                             Port clocks                                      Checks
==============================  ===============================================  =====================================
ratios                          all ports at 40, 60, 68, 80 (with a phase        streams intact. Throughput at 64 to
                                offset), 80 plus 100 ppm, 100 and 160 MHz        512 bytes against 90% at 68, 80
                                                                                 and 160 MHz and at 64 to 384 bytes
                                                                                 at 60 MHz, at 68 bytes with a
                                                                                 40/20/20/20 mix at 60 MHz, and at
                                                                                 68 bytes with class 0 at the
                                                                                 output table's share at 80 MHz
                                                                                 (``ratios_output_share``)
random ratios                   each port from 40 to 160 MHz, drawn per seed,    streams intact
                                with 2% jitter per half period
slow ports                      20 and 40 MHz                                    streams intact, throughput
                                                                                 reported with no target
each port reset alone           all eight, idle and at every beat position of    losses and counts of the reset
                                a message including the TLAST cycle, with a      table, no beat taken in the first
                                beat or a ready offered in the first cycle       cycle of the reset
                                after the reset, and a sink holding ``tready``
                                high through its reset
core reset alone                ports in mid-message both ways, a sink holding   drain, closing TUSER beat,
                                ``tready`` low, ``EGRESS_DROPS`` nonzero         ``PORT_STATUS`` (``0x000000FF`` in
                                before it, an APB access in the first cycle      cycle ``k + 3``), ``EGRESS_DROPS``
                                after the reset, a one-cycle reset with          zero and cause 11 clear after it
                                ``PORT_STATUS`` read in cycle ``k + 3``
                                (``port_status_after_short_reset``)
resets that overlap             a port reset during a flush, two core resets     every model counterexample as a
                                one cycle apart, one-cycle resets at 160 MHz,    directed test. No TUSER beat after
                                ``m_axis_port_reset_then_core_reset``,           a port reset, the next message
                                ``s_axis_core_reset_then_port_reset_before_      whole, each message counted at
                                drain``, a port reset while the closing beat     most once. Nothing offered or
                                is offered, a port reset of a message already    taken between a port reset during
                                aborted, ``m_axis_core_reset_then_port_reset_    a flush and the end of the flush,
                                held_last`` and ``s_axis_core_reset_then_port_   and the checkers' closing bound
                                reset_during_flush`` (cases 25 and 26), and      counted from the reset edge
                                ``m_axis_flush_slow_port_banks_full`` at 40
                                MHz with ``UM_SYNC_RANDOM_DELAY`` (case 27)
stopped clocks                  an input and an output in mid-message, a core    other classes flow, the port
                                reset while a clock is stopped, a port clock     resumes when its clock returns
                                that first starts after ``rst_n`` rises
power-on                        from unknown values, ``rst_n`` held three core   every control output known
                                cycles, each port reset held by the power-on     (gate-level check), no beat taken
                                rule (low at the first four edges of its clock   or offered before the first flush
                                after the reset edge), port clocks at 160 and    is done
                                40 MHz starting with ``clk``, and starting
                                after ``rst_n`` rises, with the output
                                register's valid flag and data forced to ones
                                at power-on
                                (``m_axis_power_on_valid_set``)
upsets                          40, 80 and 160 MHz, on the crossing testbench    one upset: streams intact and
                                and in the top-level upset runs. One copy of     nothing seen at the port. Two
                                each pointer, phase, ``S``, drop count, stop     upsets in a group: the port stops
                                flag, port flag and ingress port register's      in front of the row,
                                valid flag flipped in mid-traffic, at every      ``RECEIVE_STATE`` after every
                                flush step and during a port reset. A            restart, and after ``rst_n`` the
                                data, check and metadata bit of a bank entry,    closing TUSER beat and every
                                while it waits and in the port cycle before      class intact
                                its move, a syndrome register bit, a copy of
                                the output register and of TUSER. Two bits of
                                one group, and a poisoned row
==============================  ===============================================  =====================================

The checkers assert that no port completes a handshake while its reset is low, that from the fifth
port clock edge after the reset edge (`Core reset`_) until the flush is done no input handshake
happens and no output beat is offered but the one already held, that a port whose reset ends during
a flush takes and offers nothing until the flush is done, that ``tvalid`` and data hold until taken
across every reset but the port's own, that the three copies of every crossing value agree at every
edge when no upset is planted, that each phase moves at most one Gray step per cycle of its own
clock, flush cycles included, and that each Gray pointer and drop count changes by at most one bit
per cycle of its own clock outside flush cycles. The egress crossing's checker also takes over the
assertions of today's output FIFO checker: rows leave the banks in order, the output register holds
its beat until taken, its valid flag rises only from a move, a row whose registered syndrome cannot
be corrected never moves, and a stopped port stays stopped until the flush.

The reference model and scoreboard need time stamps in picoseconds, because a cycle no longer means the
same on every port. They also need the rules of this page. An input port reset aborts exactly the
message it cut, and an output port reset drops exactly the message it cut and counts it at the reset,
unless a core reset had already cut it. A core reset also loses the beats an input took before it
closed, and clears ``EGRESS_DROPS``. The sink model discards a message whose last beat has TUSER set,
and only a message cut by a core reset, whose sink was not reset since, may end that way. A message
accepted around a session end is delivered in the next session or counted as a drop, never both.
Throughput is measured in time, as delivered message bytes over 20.48 Gb/s times the window. Coverage
points are added for every flush step, the marker meeting an open message, the output drop, the
closing beat, a move held by a changed syndrome, the stop, and a full and an empty FIFO at every
ratio. A marker meeting a closed message is asserted never to happen without an upset.

Random synchronizer delay
~~~~~~~~~~~~~~~~~~~~~~~~~

Under ``UM_SYNC_RANDOM_DELAY`` the first stage of ``um_sync`` may keep its old value for one more
cycle after its input changed, as a first stage that resolves late would. Independent bits are held
each at random. A Gray value (``GRAY_CODED`` set, as in ``um_async_fifo``) is held back only when it
moved exactly one step since the first stage last took it. Only one bit then differs, so the whole
value is one cycle late. Nothing is held two cycles in a row. After a move of two or more steps,
which a source faster than the destination can make between two destination edges, the value is
taken on time. Holding back one bit of such a move would make up a value that the source never held.
A 3-bit pointer that moves from ``001`` to ``110`` in three steps and has its lowest bit held shows
``111``, one step ahead of the pointer, and a reader would take an entry that is not written. In
silicon the maximum delay into the first stages (`Constraints`_) keeps the bits of one value within
one source period, so a late first stage sees one of two neighbouring values. The proofs use the
same model, with the hold left to the solver in every cycle.

Proof of the crossing FIFO
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal`` proves ``um_async_fifo`` alone at depth 4 and 2 data bits, with both clocks free,
the delay model above, and the port side writing (``async_fifo`` task ``ingress``) or reading
(``egress``). The flush is reduced to the order of the two zero inputs, and the proof assumes that
order:

* At power-on neither side moves until the first flush is done.
* A core reset stops the core side at once. The port side may go on until its first zero.
* The core side's zero that ends a flush comes at least three core edges after the port side's
  pointer last changed. The port side runs again three of its own edges after that zero, and the
  core side moves only once the port side runs. Three edges cover the two stages and one late cycle
  of the first.
* The core side may also zero at any other time outside a run and outside the port side's drain
  before its first zero, because power-on values of the phases can assert ``core_zero``. Such a
  zero ends no flush.

Under these assumptions, k-induction at depth 1 with 35 lemmas proves in both directions that no
full entry is written and no empty one read against the true occupancy, that ``write_free`` never
promises more room than there is, and that a followed entry is read once, in order and with its
data, unless a flush drops it. The last property also covers the storage write. The slot at the
write pointer takes ``write_data`` in every cycle with room, whatever ``write_enable`` is, so that
``write_enable``, which on the ingress side comes late from the port's handshake, drives only the
pointer step. A copy of the FIFO that also wrote the slot while full fails. The bounded task finds a
followed entry overwritten at step 23, and the property's twin fires in the smoke test.

Whether ``um_port_flush`` gives this order is checked separately below, and only by bounded proofs.
It is meant to give it with one exception, which is that the core side may move before the port side
runs again (`Flush protocol`_). The core side's final zero ahead of the port side's first zero is
not proved, because the flush never makes that order. The FIFO's checker accepts zeros in either
order and judges the occupancy once both sides have zeroed with no move between them. The proof with
one pointer copy or synchronizer flop free for a cycle is not built yet. Two runs on the loaded
8-core machine took:

=====================  ===========================================  =============
Task                   Result                                       Time
=====================  ===========================================  =============
``ingress``            4 properties and 78 lemma instances proved   6 s and 6 s
``egress``             4 properties and 78 lemma instances proved   8 s and 7 s
``ingress_cover``      6 covers reached within 44 steps             20 s and 23 s
``egress_cover``       6 covers reached within 44 steps             20 s and 20 s
=====================  ===========================================  =============

The bounded tasks (``ingress_bmc`` and ``egress_bmc``, 40 steps from power-on) are not part of
``make formal`` and are run by hand on copies with a planted fault. On the FIFO as it is they found
no failure, in 84 s and 74 s.

The flush is checked in ``formal/port_flush.sby`` with the same synchronizer model and both clocks
free. ``rst_n`` is free after its three power-on cycles, and the port reset after the first three
port edges that follow the reset edge, which are the ones the flush itself needs
(`Flush protocol`_). The port side moves whenever ``port_run`` and its reset allow it. The order
tasks take ``um_port_flush`` alone and follow the states of the FIFO's proof (power-on, run, drain,
port zeroed, core zeroed) from the events, and they assert that the port side moves only in a run or
in the drain before its first zero, that it moves no data from the fifth port edge after the reset
edge while it drains, that the core side moves only after its final zero, that neither side zeroes
in a run, that the core side's zero comes at the fourth core edge after the port side's last change
or later and the port side's first move at the fourth port edge after the core side's zero or later,
that the port reset holds ``D`` and zeroes nothing, and that every phase moves at most one Gray step
per edge. Each property has its twin of the same name in the flush's checker. ``order_bmc`` starts
from power-on and ``order_run_bmc`` from a flush that is done and settled on both sides, with the
phase value free, which is the state both sides settle in a few cycles after every flush. The
ingress and egress tasks run the flush with ``um_async_fifo`` at depth 4 and 2 data bits and assert
the FIFO's four properties against the true occupancy.

Every task is bounded, and the depths are far below what we want. Each step of the search takes
about 1.4 times longer than the one before from step 14 on, because every step may move either clock
and every synchronizer copy may take a changed input late. A step is one move of either clock or
both, so a clock cycle takes two steps. The reach task from a settled run (``order_run_reach``,
which fails where the port side first runs again after a flush) fails first at step 25, in 331 s.
``order_run_bmc`` at depth 26 therefore covers one whole flush from a run, but only in its quickest
order of edges, and every slower order, a second flush and a reset in the release lie beyond it.
``order_bmc`` covers power-on and the start of the first flush, and it passed at depth 25 in 400 s
when run by hand. A copy of the module in which ``R`` steps one cycle after the reset edge fails
``a_port_moves_in_run`` in ``order_bmc`` at step 10. The depths and times of two runs each were:

=====================  ==========================================  =====  ==============
Task                   Properties                                  Depth  Time
=====================  ==========================================  =====  ==============
``order_bmc``          14, from power-on                           21     90 s and 104 s
``order_run_bmc``      14, from a settled run                      26     309 s and 141 s
``ingress_bmc``        5 of the order and the FIFO's 4, port side  19     24 s and 29 s
                       writing
``egress_bmc``         as ``ingress_bmc``, port side reading       19     23 s and 22 s
=====================  ==========================================  =====  ==============

All four pass at these depths, and the whole formal step of ``make formal`` took 307 s with them.
The twins of the order properties pass in the flush's unit test.

The unbounded proof was tried with ``abc pdr`` on the order task (``order``). It had not converged
after 26 minutes and is not part of ``make formal``. An unbounded proof needs lemmas that tie each
synchronizer copy to the phase it carries, as the FIFO's proof does for its pointers, and these are
not written yet. The whole flush, resets one cycle apart, a reset in the release and the port
resets are therefore covered by the Murphi model and the unit test, not by a proof.

Cases to check
--------------

These are the cases we worked through while writing the plan, each with the outcome that follows
from the rules above.

1. A 4-beat message on ``s_axis2`` at 40 MHz. Beats 0 and 1 are taken, and the port reset falls in the
   cycle in which beat 2 (or the TLAST beat) is offered, so it is not taken. Beat 1, taken at the
   edge before the reset, waits in the port register through the reset and is written into the FIFO
   ahead of the marker. The packer gets beats 0 and 1 and the abort beat, the far end drops the
   message and ``INGRESS_ABORTS`` counts one. The source's next message is delivered.
2. The port reset falls in the cycle after the TLAST beat was taken. The source had no message open,
   so no marker is written, the TLAST beat is written from the port register after the reset, and
   the message is delivered.
3. The ingress FIFO is full and the packer waits for credit when the port is reset. The marker waits
   for room, so ``tready`` stays low after the reset until the packer takes a beat, or two beats when
   the port register held a ninth.
4. An 8-beat message on ``m_axis1`` with 3 beats taken when the port is reset, or with its TLAST beat
   offered and not taken. The message is counted once, at the reset, the rest is dropped wherever it
   is, and the next message is offered whole. If ``rst_n`` falls before the rest has arrived, the flush
   ends the drop, the sink gets no closing beat and the next session's first message is offered whole
   (``m_axis_port_reset_then_core_reset``).
5. ``rst_n`` falls while ``s_axis1`` at 40 MHz is in the middle of a 16-beat message. The port takes
   at most four more beats, which go with the flush, the last of them possibly in the first flush
   cycle, where the port register takes it and is cleared. After the flush the port discards the rest
   of the message up to TLAST.
6. ``rst_n`` falls while the sink of ``m_axis3`` holds ``tready`` low with a beat offered. The flush
   completes without the sink, because the beat is in the output register. When the sink takes it, and
   if it had no TLAST, the port offers the closing beat with TUSER set.
7. ``rst_n`` is low for one core cycle with the port at 40 MHz. ``R`` has stepped away from ``G`` and
   ``D``, so the port sees the request even if it misses ``S``.
8. Two core resets one cycle apart. The second sets ``S`` again, but ``R`` already differs from ``G``
   and from ``D``, so it stays and there is one flush.
9. A core reset in the release of a previous flush, with the port side still showing that flush's
   ``D``. The core side waits for ``D`` of the new phase (the second failed draft).
10. ``s_axis0_clk`` stops in the middle of a message. The packer pauses the message after
    ``LIMITS.PAUSE_TIMEOUT`` and the other classes go on. A core reset then leaves ``IN_FLUSH`` of port
    0 set while the other ports return, and port 0 returns when its clock starts.
11. ``m_axis2_clk`` stops. Its FIFO and its class's rows fill, credit stops class 2 at the far end, and
    the other classes keep their throughput.
12. A session ends while messages wait in the ingress FIFO. The packer drains only the message it had
    open, and the others are sent in the next session.
13. A marker arrives while the packer drains a source at a session end. The abort beat ends the drain,
    and no abort is counted, because the session end already discarded the message.
14. The packer has aborted a message on ``s_axis1`` for a middle beat whose TKEEP is not all ones and
    counted it, and the port is reset before the source's TLAST. The abort beat ends the packer's
    discard and nothing more is counted. Likewise a reset of ``m_axis1`` while the closing beat is
    offered cancels the beat and counts nothing.
15. ``rst_n`` falls while the source of ``s_axis3`` is in the middle of a message, and
    ``s_axis3_rst_n`` pulses after the flush, before the source has sent TLAST. The drain ends with the
    port reset, and the source's first new message is taken once a session is confirmed
    (``s_axis_core_reset_then_port_reset_before_drain``).
16. ``m_axis2`` has dropped two messages (count ``011``) when ``rst_n`` is low for one cycle. The port
    zeroes the count in the flush and the core side ignores it until ``G = R``, so ``EGRESS_DROPS`` reads
    zero and cause 11 stays clear after the reset.
17. At power-on ``m_axis0_clk`` starts 1 us after ``rst_n`` rises. The core side stepped ``R`` away from
    the ``D`` it saw, so it waits. The port reset holds the port's crossing logic for its first four
    cycles, which are the first four after the reset edge. In the last of them the port side sees
    ``R != D`` and computes the valid flag low, so the output register's power-on contents are never
    offered. It then zeroes its pointers and answers. The port starts with an empty FIFO and no
    closing beat.
18. At power-on ``m_axis2_clk`` runs at 160 MHz from the same instant as ``clk``. Four of its cycles
    take 25 ns, while the reset edge, the third ``clk`` edge, comes up to 37.5 ns in. A port reset
    held for the clock's first four cycles only would let the port side act on power-on values of
    ``S``, ``R``, ``G`` and ``D``, and if those show no flush, offer the output register's power-on
    contents. The power-on rule holds the port reset low at the first four port edges after the reset
    edge instead. From the third of them the port side sees ``S`` set or the stepped ``R``, so the
    flags computed in the reset's last cycle are low and the first cycle after the reset is a flush
    cycle.
19. The sink of ``m_axis1`` holds ``tready`` low with row 40, the first beat of a 3-row message, in the
    output register, and rows 41 and 42 wait at the heads of banks 1 and 0. Bit 77 of row 41 flips.
    Bank 1's syndrome register takes the syndrome of the flip at the next port edge, and when row 40
    is taken, row 41 moves with bit 77 corrected and nothing shows at the port. Had the bit flipped in
    the port cycle before row 40 was taken, the syndrome computed in that cycle would differ from the
    registered one, and row 41 would move one port cycle later, corrected in the same way.
20. As in case 19, and a second bit of the same 64-bit group of row 41 flips. The port offers row 40
    and, once it is taken, keeps ``tvalid`` low in front of row 41. Its stop flag reaches the core a
    few core cycles later, ``RECEIVE_STATE`` is raised and the link fails, and it is raised again after
    every restart while the other classes deliver their committed messages. At ``rst_n`` the flush
    drops rows 41 and 42 and clears the flag, and because the sink took row 40 without TLAST, the port
    sends the closing beat with TUSER.
21. A port reset of ``m_axis1`` while the port is stopped as in case 20. The reset counts the message
    in ``EGRESS_DROPS`` and starts the drop, which finds the output register empty and stops in front
    of row 41, whose TLAST cannot be trusted. ``RECEIVE_STATE`` stays, ``rst_n`` ends the drop with the
    flush, and no closing beat follows, because the sink was reset.
22. One copy of ``m_axis3``'s output register flips bit 5 of TDATA while the sink holds ``tready`` low,
    and in a later cycle one copy of its valid flag falls. The vote keeps the beat and ``tvalid`` as
    they were, and each copy takes the vote back at the next edge. One copy of TUSER set on an
    ordinary beat is outvoted in the same way, so the sink never sees a TUSER beat it would discard.
23. ``rst_n`` falls while the banks of ``m_axis2`` hold rows 10 to 13 and the output register offers
    row 9 to a sink that holds ``tready`` low. During the flush a bit of row 12 flips, one copy of bank
    0's read pointer flips and one copy of the stop flag sets. Row 12 goes with the flush and is never
    decoded for a move. The pointer and flag copies are zeroed in every flush cycle with the others,
    and the core side ignores the flag until ``core_run``. Row 9 stays offered until the sink takes it,
    and the port then sends the closing beat if row 9 had no TLAST.
24. ``m_axis0_rst_n`` is low for ten port cycles while the output register holds the first beat of the
    next message and the sink had no message open. One copy of that beat flips in the fifth cycle of
    the reset, and one bit of the next row flips in its bank. The copies load from the vote in every
    cycle, also in a port reset, so the beat is offered unchanged in the first cycle after the reset,
    and the next row is corrected when it moves. A second flip in that row's group stops the port
    only after the reset, because the port side holds during it.
25. The sink of ``m_axis1`` has taken row 40 of a 2-row message, and row 41, with TLAST, is offered
    while the sink holds ``tready`` low. ``rst_n`` falls, and the flush keeps row 41 because it is
    offered. Before the flush is done ``m_axis1_rst_n`` is low for two port cycles. The port side does
    not run, so the reset counts nothing and starts no drop, and in its cycles it clears the valid
    flag. Nothing is offered until the flush is done, and row 41 is never taken as a message of its
    own (``m_axis_core_reset_then_port_reset_held_last``).
26. ``s_axis2`` at 40 MHz has taken beats 0 to 2 of an 8-beat message when ``rst_n`` falls. During the
    flush ``s_axis2_rst_n`` is low for four port cycles, and the source then offers a new 4-beat
    message. The port reset cleared the source's flag, so no drain follows the flush, and the new
    message is taken once a session is confirmed and delivered
    (``s_axis_core_reset_then_port_reset_during_flush``). No marker is written either. If the port
    side had seen the flush before the reset, the first flush cycle had set the drain flag, so the
    reset owes none, and if the reset started earlier, the first flush cycle after it forgets the
    marker it owes.
27. ``m_axis3`` at 40 MHz has rows in bank 0, with the core side's write pointer three steps ahead
    of zero, when ``rst_n`` falls. The core side zeroes the pointer and sets ``G`` one core cycle
    later, and under ``UM_SYNC_RANDOM_DELAY`` the port side sees ``G`` one port cycle before the
    zeroed pointer. It runs only from the second cycle in a row in which it sees ``G = D = R``, so
    it never moves the old rows (``m_axis_flush_slow_port_banks_full``).
28. ``s_axis0`` at 80 MHz has a packer that waits for credit and a source that offers beats 0 to 7
    back to back and pauses for one cycle before beat 8. The port register writes beat 7 in the pause
    and is then empty, which counts as room, so the port takes beat 8 into the register and holds nine
    beats, as it does for a source that never pauses (``case_28_ninth_beat_after_pause``).
29. ``s_axis1`` at 80 MHz has a source that offers a beat in every cycle when ``rst_n`` falls. In the
    first cycle in which the port side sees the flush, ``tready`` still carries the flag of the cycle
    before, so beat 5 of a 12-beat message is taken into the port register. The flush cycle clears the
    register's valid flag and sets the drain flag, so beat 5 goes with the flush and the drain
    discards beats 6 to 11. Had beat 5 carried TLAST, it would go with the flush in the same way and no
    drain would follow (``case_29_core_reset_source_never_waits``).

Order of the later work
-----------------------

We propose to build the remaining later work in this order, one feature at a time, each with the same
review of its plan before design.

**Independent message-port clocks** come first. They separate the ports from the core, so the other
three features can change the core without touching the integration, and they add the TUSER bit that
the low-latency mode needs.

**Low-latency release before the CRC, with poison marking**, comes second. Today a flit is released
only after its CRC verdict, and a message is delivered only when it is whole and checked. The new mode
passes the bytes of an in-order flit on before its verdict and marks a message with TUSER when a flit
it used fails. The unpacker must then commit messages before the verdict, take back its credit and row
accounting for a poisoned message and deliver it again from the replayed flit, and the rule that no
bad message is delivered becomes one that no bad message is delivered unmarked. The receive checker,
the hold buffer, the unpacker and the reference model change, and the transmit side does not.

**Standby with a retained retry buffer and fast exit** comes third. It adds a link state in which the
lanes idle and the datapath clocks are gated through a clock-gate wrapper, while the retry buffer
macros keep their contents and the sequence numbers, credits and session are kept. The fast exit
relocks the lanes with the lane map and parameters from before standby, skips the exchange when they
still agree and resumes with the go-back replay at link-up. The link manager, the registers, the retry
buffer's power and clock control and the protocol model change, and the exit time becomes a new figure
to specify.

**x8 width** comes last, because it changes every datapath unit. Eight lanes carry 512 bits per cycle,
so the internal beat doubles or the clock rises, and either changes the CRC and syndrome pipelines, the
striping, deskew and gearboxes, the flit timing (4 cycles per flit), the retry and hold buffer ports,
the budgets and the round trip in flits. Lane byte ``j`` of lane ``L`` becomes flit byte ``8j + L``,
so three consecutive bytes of a lane still fall into three codewords, but the burst figures and the
per-lane statistics must be worked out again. Each port then carries twice the beats of the throughput
table (0.64 per core cycle at 68 bytes), so the lowest port clock for the target roughly doubles from
68 MHz, and the packer's limit of one beat per core cycle per class must grow with the beat.
