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
       test``), against the specification's estimate of about 84%. This is not a target.
     - The credit loop is longer than the 136 cycles the estimate assumed. A row's credit leaves
       the transmitter when the beat enters the packer and comes back only when the row is read
       out of the far receive buffer and the next outgoing flit carries the grant, so the packer's
       flit buffer, both pipelines, the lanes twice and the grant granularity of 8 rows are all in
       the loop. Traffic on all four classes is not affected.
   * - The bit error rate run is short by default (2,500 measured cycles, about ten bad flits), so
       its share of selective replays is not a statistic. ``UM_TOP_LENGTH=long`` runs longer.
     - CI time. The long run has not been made part of any target.
   * - The replay release latency is measured from the failed flit's last word to the replayed
       flit's last word at the receiving lanes, plus the receive pipeline of the specification's
       latency table. The released beat itself is not observed.
     - The hold buffer's output is internal to ``um_link``.
   * - ``make synth`` measured a worst setup slack of -0.010 ns at the slow corner, without wire
       delay, on one endpoint: ``s_axis0_tkeep`` through the packer's length check into its drop
       counter, with 40% of the period given to the logic outside the port. The drop and abort
       decisions are now registered before the counters. The synthesis run after that change did
       not finish in this session, so closure at 80 MHz is not shown.
     - One attempt so far. The next worst paths have 0.8 ns of slack, and the worst
       register-to-register path 1.9 ns, before wire delay.
   * - ``make pnr`` has routed only the link manager (no DRC violation, setup and hold slack
       positive at the slow and fast corners). The units with SRAM macros and the other units
       have not been laid out. The whole design is about 400,000 cells, so it is laid out unit by
       unit from one configuration and one constraint file.
     - The layouts of the units with macros were still running.
   * - The design is about 400,000 cells after synthesis, much of it buffers (164,000) and flops
       (46,000) in the packer's and unpacker's staging, the FEC decoder's double flit buffer and
       the deskew FIFOs.
     - Area has not been worked on.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - The equivalence of mutant M001 (a forced ``patch`` in the packer arbiter) was shown by a
       SymbiYosys miter of the two arbiters inside the packer, proved with ``abc pdr`` in 44
       minutes, not by eqy or mcy. Its proof files are not part of the project.
     - eqy's partitions cannot see the reachable-state argument the proof needs. M005 was proved
       with eqy. Both rows are waived in the mutant table with their reasons, which uses both of
       the waivers allowed.
   * - The mutant test for M003 (the packer's early pause when a message end fits only without
       its records) reaches that corner through exact cycle timing.
     - A change in the packer's pipeline timing could make the test miss the corner without
       failing. The corner is not reached by the random tests.
   * - The formal proofs compare data on a few bits only (bit 0 of each beat in the retry
       buffer, bits 0 and 255 and the sideband in the hold buffer). Full-width data is checked by
       the simulation twins.
     - Full-width solver runs stalled near depth 9.
   * - Tying the retry buffer's ``slot_busy`` guard to zero survives every replay proof, because
       at the proof size (2 beats per flit) the read ring holds a whole slot and the hazard cannot
       arise.
     - Only a full-size directed unit test can reach it, and none does yet.
   * - Not proved formally: the selective replay queue (order and "recently replayed"),
       escalation counting, the replay timer and hold-buffer progress. The go-back start bound is
       proved to depth 20 only.
     - These are covered by the unit simulations.
   * - A parameter block corrupted so that it still passes its CRC-8 is not tested.
     - The two-agreeing-blocks rule is meant to absorb it, but no test forges such a block.
   * - The bit error rate run does not report the hold-buffer occupancy or the replay latency
       distribution under sustained errors.
     - Not written yet. The release latency is measured for one and for two failed flits only.
   * - The top-level burst sweep steps 5 bit offsets at x4 in the default short length. Every
       offset at x4, x2 and x1 is covered by the FEC decoder's unit test and the model tests.
     - CI time.
   * - ``galois`` checks one flit in 16 at the top level (``reedsolo`` checks every flit).
     - Simulation speed.
   * - The scoreboard's "freed only after its ACK" check allows 64 cycles after the ACK reaches
       the lanes, since the ACK's path inside the transmitter is not visible at the ports.
     - The specification gives pipeline latencies, but not the ACK's path to the retry buffer.
   * - Each unit test carries its own Python model rather than importing the reference model in
       ``dv/model``.
     - The models were written from the specification at the same time as the units.
   * - The FEC decoder's overflow assertion has not been shown to fire on a deliberate overflow.
     - No negative test.
   * - The unit tests of the sequencer use one Verilator build per test, so they take about
       100 seconds of CPU more than they need.
     - CI time only.

Features not built yet
----------------------

The later work named in the requirements is not built: x8 width, standby with a retained retry
buffer, the low-latency mode that releases bytes before the CRC with poison marking, and
independent message-port clocks.
