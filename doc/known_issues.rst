Known issues
============

Each line below is a missed figure, a check that is weaker than the plan asks, a test that fails
and is kept as a known issue, or a feature not built yet. Work may land with them, but a release
has all its features and no known data corruption or hang.

Figures
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - One class alone at 64-byte messages delivers 68.2% of the raw x4 bandwidth (``make
       test``, ``pair_throughput``), against the specification's estimate of about 84%. This is
       not a target.
     - The credit loop is longer than the 136 cycles the estimate assumed. A row's credit leaves
       the transmitter when the beat enters the packer and comes back only when the row is read
       out of the far receive buffer and the next outgoing flit carries the grant, so the packer's
       ingress and flit buffer, both pipelines, the lanes twice and the grant granularity of 8
       rows are all in the loop. Traffic on all four classes is not affected.
   * - At 1e-4 with traffic both ways, a lost NAK or a lost replay ends in a hold-buffer overflow
       and a go-back, with a release latency of about 394 cycles. ``make perf`` measured 1 and 4
       go-backs against 305 and 294 selective replays.
     - The NAK retry timer (512 cycles by default) and the recently-replayed window are longer
       than the 256 cycles that the hold buffer covers at full x4 load. The behaviour follows the
       specification and the 95% target is met. A shorter re-NAK under a filling hold buffer
       has not been designed.
   * - ``make synth`` has not been run to its end on this version. Its last full run was on the
       design before the packer's port registers and the unpacker and hold-buffer area cuts:
       398,160 cells (162,572 synthesis buffers), 46,016 flops, 9.13 mm2 with 32 macros, worst
       setup slack +0.363 ns at the slow corner without wire delay, no failing endpoint, reset
       check passed (``make synth SYN_REUSE=1`` on that netlist).
     - The flow's Yosys step on this version was stopped after 66 minutes, unfinished, while the
       machine ran at a load of 15 to 60 on 8 cores. The changed units were synthesized alone
       with the flow's settings instead, which is no make target: the packer went from a worst
       register-to-register slack of +2.33 to +4.05 ns and from +0.32 to +7.30 ns on
       ``s_tkeep`` (6,981 to 8,207 flops, area +6.3%), and the unpacker from 126,284 to 66,095
       cells, 12,838 to 10,099 flops and 3.32 to 2.79 mm2 with its macros (now 17), worst slack
       +2.10 ns. Plain Yosys gives the hold buffer 5,317 to 5,225 flops and the aligner 5,644 to
       5,388.
   * - The worst unit-to-unit path of the last full netlist runs from the ``LIMITS`` register in
       the registers unit into the packer's ingress, +1.751 ns of slack in the whole netlist
       with 55 cells on the packer side. That side probably exceeds the packer's share under the
       40% port budget of a unit laid out alone.
     - The packer now registers its pause time-out limit, which should cut this path, but no
       full netlist of this version has been timed.
   * - ``make pnr`` has routed two units to the end, the link manager and the sequencer (no DRC
       violation, setup and hold slack positive at the slow and fast corners). The sequencer was
       laid out from the netlist of the design before this version's changes. Its RTL has
       changed since in parameter names and in the width of the statistics events it drives
       (four more lane bits, which it leaves at zero). On that netlist the hold buffer reached detailed
       routing with -0.020 ns of setup slack at the slow corner after global-route repair. The retry buffer's global route had
       not cleared its overflow after 21 of 30 extra iterations in two hours (its second
       attempt). The packer, unpacker, aligner, FEC decoder, receive checker, lane units and
       registers have not been laid out, and the whole instance did not get through floorplan.
     - The layouts ran three at a time beside the design work on one 8-core machine and were
       ended with the session. A run on an idle machine, one unit at a time and starting with
       the retry buffer, is the next step.
   * - ``make gate`` has not run to an answer. Verilator had not finished building the
       398,160-cell netlist after 65 CPU minutes on a loaded machine, and Icarus with the vendor
       cell models runs it at about two cycles a second against the 6,851 cycles the test needs.
     - A flat netlist written by Yosys is the next thing to try.
   * - The block is still large. The hold buffer keeps a 3,968-bit directory and count store per
       slot that reading beat 7 first would remove (about 3,600 flops). The unpacker's write
       queue (1,617 bits), the sequencer's output buffer (2,088 bits), the unpacker's beat FIFO
       (1,028 bits) and the aligner's two word registers (256 bits each) are the other arrays
       not named in the plan.
     - Each needs a change of timing and its proofs or tests, which did not fit in this version.
   * - Release 1.0 is not made, and ``VERSION`` reads 0.9.
     - Layout closure, the full synthesis of this version and the gate-level test are open.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Mutant M001 (a forced ``patch`` in the packer arbiter) is waived as equivalent by
       argument. ``make equiv`` runs a SymbiYosys miter of the arbiter as built against the
       mutated copy, and its only run ended undecided at its time limit (frame 8 reached, no
       counterexample). M005 was proved with eqy. Both rows are waived in the mutant table,
       which uses both of the waivers allowed.
     - The proof spent most of its hour building the model on a loaded machine. It needs a run
       on an idle machine with the longer limit now set.
   * - The mutant test for M003 (the packer's early pause when a message end fits only without
       its records) reaches that corner through exact cycle timing.
     - A change in the packer's pipeline timing could make the test miss the corner without
       failing. The corner is not reached by the random tests.
   * - The formal proofs compare data on a few bits only (bit 0 of each beat in the retry
       buffer, bits 0 and 255 and the sideband in the hold buffer). Full-width data is checked by
       the simulation twins.
     - Full-width solver runs stalled near depth 9.
   * - Tying the retry buffer's ``slot_busy`` guard to zero survives the replay proofs, because at
       the proof size (2 beats per flit) a slot fits in the read ring.
     - It is caught in simulation by ``test_retry_slot_busy`` (replayed data) and by
       ``test_replay[replay_freed_in_same_cycle]`` (bound checker). At the top level the
       sequencer never overlaps a write with a replay read, so the guard is redundant there.
   * - Removing ``read_hazard`` from the retry buffer's read start survives every test, including
       ``test_retry_read_hazard``, which drives the closest approach at full size (the replayed
       flit's last word lands one cycle before its replay starts).
     - The guard cannot act while the unit's interface rules hold, because a slot is rewritten only
       after its replay has read every word, and a just-written flit's last word reaches the RAM
       before its own replay can need it. SymbiYosys proved the checker's read-after-queued-write
       property without the guard at 2 and 8 beats per flit, on a copy. The guard is kept.
   * - In the same 8-beat proof the replay checker's ``ram_write_only_while_filling`` failed at
       step 52: a session end abandons a flit in slot 0, the new session's flit 0 starts in slot
       0, and the abandoned flit's last word lands afterwards.
     - The data stays correct because the write buffer keeps order, so this is a bookkeeping gap
       in the checker. It has not been seen in simulation and is not fixed.
   * - Read from the RTL but not tested: a go-back ends when its next number equals the
       registered ``N``, so an ACK that moves it there in the cycle of a new flit's last beat
       would leave that flit out of the go-back.
     - The flit would then be recovered by a later NAK, at the cost of a round trip. No test
       reaches the case.
   * - Not proved formally: the selective replay queue (order and "recently replayed"),
       escalation counting, the replay timer and hold-buffer progress. The go-back start bound is
       proved to depth 20 only.
     - These are covered by the unit simulations.
   * - The top-level burst sweep steps 5 bit offsets at x4 in the default short length. Every
       offset at x4, x2 and x1 is covered by the FEC decoder's unit test and the model tests.
     - CI time.
   * - The scoreboard's "freed only after its ACK" check allows 64 cycles after the ACK reaches
       the lanes, since the ACK's path inside the transmitter is not visible at the ports.
     - The specification gives pipeline latencies, but not the ACK's path to the retry buffer.
   * - Each unit test carries its own Python model rather than importing the reference model in
       ``dv/model``. The link manager's far-end model never returns from check to lock on the far
       end's lock blocks.
     - The models were written from the specification at the same time as the units.
   * - ``LANE_UNCORRECTABLE0-3`` charges the lane of a miscorrected byte, which need not be the
       lane that carried the errors.
     - An uncorrectable codeword cannot be located. The counts point at a noisy lane only over
       many flits, as the specification states.
   * - ``param_two_forged_blocks`` expects the link to come back at x4 after two agreeing forged
       blocks. That depends on a race of about 5 cycles against the lock limit (specification,
       Lane sets that differ), so another block phase could legitimately give x2 on both sides.
     - The test passes at its seed. It should accept any width on which both sides agree.
   * - The protocol model does not contain the rule that forgets the far state on entering
       check. The session run was repeated by hand with the rule added (183,989 states, no
       error), but the committed model is unchanged.
     - The committed model acts only on blocks received in check, so it never had the fault.
   * - The decoder's sink limit (a buffered beat must be taken by the cycle its position is
       rewritten two flits later) is stated only in the bound checker and the unit tests.
     - The specification does not describe the decoder's output timing.
   * - ``make perf`` takes about 70 minutes on a loaded 8-core machine (26 minutes of CPU). Its
       recorded report predates a fix to its counter differences, which changes only the line of
       design counters.
     - It runs outside CI.
   * - The unit tests of the sequencer use one Verilator build per test, so they take about
       100 seconds of CPU more than they need.
     - CI time only.

Features not built yet
----------------------

The later work named in the requirements is not built: x8 width, standby with a retained retry
buffer, the low-latency mode that releases bytes before the CRC with poison marking, and
independent message-port clocks.
