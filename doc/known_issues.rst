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
   * - One class alone at 64-byte messages delivers @SINGLE@ of the raw x4 bandwidth (``make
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
@MORE_FIGURES@

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
@CHECKS@

Features not built yet
----------------------

The later work named in the requirements is not built: x8 width, standby with a retained retry
buffer, the low-latency mode that releases bytes before the CRC with poison marking, and
independent message-port clocks.
