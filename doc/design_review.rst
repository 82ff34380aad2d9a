Design review
=============

The plan was reviewed before design work started, by reviewers who had not written it and who
worked concrete cases through it. A second review of the plan followed. Each row below is a
fault that the reviewers could show with a failing case, what was changed, and the test or run
that covers it now. Rows 16 to 19 were found later, by the top-level tests and by probing the
built design, rows 20 to 27 by a reading of the RTL for tape-out that injected single upsets
into registers on copies of the design, rows 28 and 29 by the layouts, row 30 by the link
manager's unit tests against a far end that leaves check on two lock blocks, row 31 by the same
reading of the credit counters, and rows 32 to 36 by the synthesis report, the known issues and
a synthesis run of the registers unit, and rows 37 to 39 by the reading for upsets of the
receive-side control registers, and row 40 by a reading of the rest of the unpacker's registers,
and rows 41 to 43 by the same reading for tape-out, fixed after the layouts, and rows 44 to 46
by a reading of the link manager and lane units for paths through several units and for single
upsets, row 47 by the same reading of the sequencer, row 48 by the sequencer's unit test once
row 47 had moved its timing, row 49 by the known issues of the hold buffer's check bits, row 50
by the path that row 47 left open, row 51 by a reading of the single flops left in the link
manager and the registers unit, row 52 by the known issue of the transmit data in front of the
CRC, row 53 by the sequencer's mode test run with other seeds, row 54 by the known issues of the
receive-side registers that still had one copy, row 55 by the known issues of data after the
receiver's CRC check, row 56 by the reading of the APB response, row 57 by a reading of the
packer's and sequencer's control flops, row 58 by the known issue of the sequencer's single
copies of the link commands, rows 59 and 60 by the top-level cases of transmit-side fatal
causes, rows 61 to 63 by the known issues of the unpacker's data and input, row 64 by the known
issue of acknowledged flits lost after a release check failure, rows 65 and 66 by the known issue
of the block's size, row 67 by the known issue of the link control after the receiver's CRC
check, row 68 by a top-level case of a go-back under load, rows 69 to 75 by top-level cases
of legal input that the design or its checkers mishandled, rows 76 to 78 as their rows say, row
79 by the known issue of a passed flit lost behind the walker, row 80 by the known issue of a
held mark set above ``E``, row 81 by the known issue of a source reset with the block and row
82 by a reading of the packer's ingress for single upsets. They
are kept here in the same form. A row whose test is listed as a known issue in
:doc:`known_issues` is not yet shown to hold on the design.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A cut-through packer writes the record count in beat 0 before the flit's last message
       boundary is known, so the count no longer matches the records and the receiver splits
       messages in the wrong places.
     - high
     - The packer completes each flit in a double flit buffer before the sequencer takes it.
     - ``test_packer`` (every flit's directory decoded, random sizes), top ``pair_traffic_x4`` with the lane monitor's checks
   * - 2
     - A source that drops ``TVALID`` inside a message cannot be encoded, because a pad after
       its dwords has no position record in front.
     - high
     - Pause record before a position record, classes interleave at segment boundaries, and a
       pad only after a position record.
     - ``test_packer[source_pauses]``, ``test_unpacker[random_traffic]``, top ``pair_traffic_x4`` (random source pauses on all classes)
   * - 3
     - One 256-bit port each way on the receive message buffer caps four classes of 68-byte
       messages at 71% of the raw bandwidth.
     - high
     - 512-bit words in two-port macros, a word of staging per class, masked half-word writes
       and a small output FIFO per class.
     - ``test_unpacker[throughput]``, top ``pair_throughput`` at 64 to 512 bytes against 90%
   * - 4
     - One class alone at 64-byte messages can keep only about 114 rows in flight under the
       16-row start rule, so it gets about 84% of raw.
     - medium
     - The single-class claim is withdrawn. The specification states the figure.
     - top ``pair_throughput`` reports the one-class figure. It is below the stated 84% and listed in :doc:`known_issues`
   * - 5
     - Each error was NAKed twice, and a two-flit burst missed the 160-cycle release limit.
     - medium
     - Each missing number is NAKed once, the k-th bad flit in a row NAKs ``H + k - 1``, NAKs may
       take consecutive flits with an ACK at least every third flit, and a good idle clears the
       marks of numbers never sent.
     - ``test_rx_checker`` (``gap_naks_and_acks``, ``bad_flit_rule_and_renak``, ``idle_marks_and_control``), top ``events_boundary_burst`` (both replays within 160 cycles)
   * - 6
     - A corrupted replay set off a go-back NAK per following flit, each restarting the go-back,
       until the replay count forced a retrain.
     - high
     - One go-back NAK per value of ``E``, repeats ignored at the transmitter and not counted
       toward escalation, and a bad flit one round trip after a NAK re-NAKs the oldest missing
       flit.
     - top ``pair_corrupted_replay`` (at most one go-back, no retrain), ``test_replay[repeats_ignored_not_counted]``
   * - 7
     - At the first link-up one side could end the other's session because a block still said
       "no session" after the other side went up.
     - high
     - Session flags are compared only in exchange against the session held when training
       began, parameters are used after two agreeing blocks, a good idle or payload flit takes a
       side in check up, and the far end's number and flag are ignored while up.
     - top ``pair_bringup`` at 0, 1,000 and 3,000 cycles apart, ``test_link_manager`` (``far_reset``, ``exchange_ignores_training_blocks``), the session run of ``make model``, top ``param_single_forged_block`` and ``param_two_forged_blocks`` (blocks forged with a good CRC-8)
   * - 8
     - The 24-bit burst claim was wrong, since lane bytes ``j`` and ``j + 3`` share a codeword.
     - medium
     - 17 bits at any alignment, 24 bits only byte-aligned.
     - ``test_fec_decoder`` (17 bits at every offset, 18 to 24 bits), ``test_model``, top ``pair_bursts_17``
       and ``test_bursts`` (17-bit bursts at x2 and x1, unaligned 18 to 24-bit bursts replayed and
       byte-aligned 24-bit bursts corrected at x4, x2 and x1)
   * - 9
     - After a replay at full load the hold buffer keeps about one round trip of backlog.
     - medium
     - No design change. It cannot overflow the hold buffer. The latency target is measured with
       no other replay outstanding and the loaded latency is reported as a distribution.
     - top ``pair_ber_1e4`` and ``make perf``, which reports the occupancy (mean 17.04 and 16.15 of 32 flits at 1e-4 by direction on commit 7ae2511) and the latency distribution. The buffer does overflow when a recovery needs a second round trip, see row 18
   * - 10
     - A side that was reset relocks, goes up on the far end's next payload flit and so shows a
       session. The far end later retrains, finds sessions on both sides, keeps its old one and
       drops the reset side's new flits as duplicates, for ever.
     - high
     - A side without a session stays in exchange until the far end also advertises none.
     - top ``corners_short_reset_under_traffic`` and ``corners_cex5_reset_side_joins_old_session``, ``test_link_manager`` (``side_without_session_waits``), the session run of ``make model``
   * - 11
     - A flit filled exactly by an open segment leaves that class first in the next flit, so a
       stall of that source blocks every other class. A continuation with exactly 59 dwords left
       cannot end at all.
     - high
     - A start record may appear while a segment is open and pauses its message without data.
       The packer pauses at dword 57 when exactly 59 dwords remain.
     - ``test_packer`` (``source_pauses``, and ``continuation_of_59_dwords``, where the pause at
       dword 57 must appear), ``test_model`` directory round trips, ``test_unpacker[random_traffic]``
   * - 12
     - The lane-good mask could change during exchange, so the two sides chose different widths
       and hung in check.
     - high
     - The advertised mask is frozen on entry to exchange, only far-end blocks sent in exchange
       or later are used, and the check time-out returns to lock.
     - top ``corners_late_lane_lock``, ``test_link_manager`` (``check_timeout``),
       ``test_link_manager_narrow_masks`` (``widths_differ``)
   * - 13
     - With reversed lanes the AND of two masks indexed by local lane can select a dead lane or
       fall to x1 although x2 works both ways.
     - high
     - Masks are indexed by the lane number received in the block, and each direction takes its
       lanes from its own receiver's mask at the narrower of the two widths.
     - top ``corners_reversed_dead_lane``, ``test_link_manager_narrow_masks`` (``reversed_lanes``)
   * - 14
     - A lane that delivers noise makes the decoder miscorrect bytes on every lane, so the
       healthy lanes cross the degrade threshold too and the link goes down.
     - high
     - Corrections count only in flits that pass the CRC, and block errors add to the lane's
       count.
     - top ``corners_noise_lane_degrade``, ``test_link_manager_narrow_masks`` (``degrade``)
   * - 15
     - An error right after the first link-up sends both sides back to exchange with a session on
       one side only, and that side discards messages it had accepted.
     - high
     - A new session sends only idle flits and accepts no message until a good idle or payload
       flit confirms it.
     - top ``corners_error_after_first_up``, ``test_link_manager`` (``new_session_confirmation``)
   * - 16
     - Two errors in one codeword on lanes 0 and 3 (``0x03`` in byte 0, ``0x05`` in byte 3) are
       miscorrected at byte 6, so the per-lane count of rejected flits charges lane 2, which
       carried no error.
     - low
     - None. An uncorrectable codeword cannot be located, so the charge follows the bytes that
       the decoder located, and the specification states the limit.
     - ``test_fec_decoder`` (``lane_charge_examples``), ``test_rx_checker`` (``lane_charge_on_rejected_flits``), ``test_model``, top ``test_lane_errors`` at x4 and x2
   * - 17
     - The far end locks late and spends one block period in exchange. This side finishes its
       exchange while the last far state agreed by two blocks is still lock, leaves check three
       cycles after entering it and comes up about two block periods late.
     - low
     - The far state and ready bit are forgotten on entering check, and only blocks received
       in check can end it.
     - ``test_link_manager`` (``check_after_late_far_lock``), top ``bringup_late_far_lock``, the session run of the protocol model with the rule added (run by hand, the committed model acts only on blocks received in check)
   * - 18
     - At x4 under full load in both directions, a payload flit is lost and so is the flit that
       carries its NAK (or its replay is lost too). The NAK retry timer (512 cycles) and the
       recently-replayed window outlast the 256 cycles that the hold buffer covers, so the
       buffer overflows and a go-back follows, with a release latency of about 394 cycles.
     - medium
     - None yet. The share of selective replays stays above the target (``make perf`` on commit
       7ae2511: 299 of 301 and 304 of 311). Listed in :doc:`known_issues`.
     - ``make perf``, top ``pair_ber_1e4``, and top ``corners_lost_nak_under_load`` for the lost
       NAK (the lost replay is ``pair_goback_order``)
   * - 19
     - Two agreeing forged parameter blocks make the sides check at different widths. The wider
       side's extra lanes relock 1 to 2 cycles inside the lock limit of four block periods when
       both sides leave reset together. With lane 3 from A to B two cycles late the relock
       misses the limit and the link comes up at x2 until the next retrain.
     - low
     - None. The specification describes the recovery (Lane sets that differ), and
       ``param_two_forged_blocks`` accepts either width on which both sides agree.
     - top ``param_two_forged_blocks``, and ``param_two_forged_blocks_lane3_late`` with lane 3
       four cycles late, which requires x2 until ``CTRL.RETRAIN`` and x4 after it
   * - 20
     - The sequencer's output buffer read pointer is upset by one. Every later slot starts on a
       beat that is not a first beat, and after a retrain the owed count has wrapped, so no
       flit is ever sent again.
     - high
     - The lanes start a slot only on a first beat and send filler after a missing beat. The
       sequencer resynchronizes its owed count at each first beat, checks its buffer pointers
       and flushes on every retrain.
     - ``test_tx_upset``, ``test_lanes_upset``
   * - 21
     - An upset of ``N`` or ``A`` makes ``N - A`` larger than 64. The full flag compared for
       equality never rises, and new flits overwrite slots not yet acknowledged.
     - high
     - Full at or above the depth, and the broken window is counted once as a protocol error.
     - ``test_window_upset``
   * - 22
     - A bit of a retry slot flips in the RAM. The replay runs through the CRC pipeline again,
       so the far end receives the flipped bit under a good CRC and delivers it.
     - high
     - The slot keeps the CRC of the first transmission, which every replay sends, and the RAM
       keeps check bits that correct one bit per 64-bit group on the replay read (row E2). Two
       bits of a group fail the stored CRC on every replay and end in ``REPLAY_STUCK``.
     - ``test_retry_integrity``, ``test_retry_ecc``
   * - 23
     - ``phy_tx_idle`` comes from a flop with a synchronous reset, so it is low in the first
       cycle of reset and from power-on, against the rule for ports in reset.
     - medium
     - The lane outputs are gated with ``rst_n`` like the other ports.
     - ``test_lanes_upset`` (``idle_in_first_reset_cycle``)
   * - 24
     - The FEC decoder's write count is offset by one beat. Every later flit is decoded across
       two flits and judged bad until ``rst_n``.
     - high
     - The count restarts at the aligner's last mark, and a flit whose count disagrees with the
       marks is reported uncorrectable, so it is replayed.
     - ``test_fec_decoder_upset``
   * - 25
     - The decoder's read half flips, so verdicts pair with the beats of other flits.
     - high
     - The read side steers back from the ready flags. The window in which both halves are ready
       was closed later by the vote of row 39.
     - ``test_fec_decoder_upset[read_half_*]``
   * - 26
     - A lane lock lands in its spare state code, which acts as locked while ``locked`` stays
       low, so the link runs at x2 until signal detect drops.
     - medium
     - The spare code returns to search.
     - ``test_lane_lock_upset``
   * - 27
     - ``slot_valid`` of a held flit is cleared. The gap fills, ``E`` passes the flit and it is
       acknowledged and freed at the transmitter, while the hold buffer waits for it forever.
     - high
     - The receive checker compares its window and held flits with the hold buffer every cycle
       and raises the fatal cause ``RECEIVE_STATE``.
     - ``test_rx_state_upset``, top ``sweeps_held_mark_x4``, ``sweeps_held_mark_x2`` and
       ``sweeps_held_mark_x1`` for a held mark set above ``E`` (row 80)
   * - 28
     - The APB read data, ``pslverr`` and ``pready`` ran combinationally from ``apb_paddr`` to the
       output ports, which leaves 2.5 ns between the port budgets. The registers unit's layout
       failed on ``apb_prdata[1..4]`` by -0.33 to -0.56 ns during global-route repair.
     - high
     - One wait state on every access, with the response registered and gated only by
       ``rst_n``. The counter clear was moved after the adder.
     - ``test_registers`` (``back_to_back``, ``first_access_after_reset``), ``make synth`` (no
       path from an APB input to an output), ``make pnr`` of the registers unit
   * - 29
     - ``rst_n`` is an ordinary input with the 5.0 ns input delay and drove all eleven units
       directly. Placed as a whole instance, slow-corner setup failed by up to -3.598 ns at 1,496
       endpoints that start at ``rst_n``, 1,342 of them in the replay unit.
     - high
     - ``rst_n`` is registered once at the top and once per unit, so each unit's reset net starts
       at a flop. The ports are closed with ``rst_n`` and its registered copy, and the block leaves
       reset two cycles after ``rst_n`` rises.
     - ``corners_one_cycle_reset``, ``pair_reset_under_traffic``, ``test_lib``
       (``reset_tree_random``), and every top-level test, which starts the tree's flops from
       random values with the bound checkers on. The whole-instance placement has not been
       repeated
   * - 30
     - Receive masks of different widths, with a PHY that drops signal detect on idle lanes. B
       receives lanes 0-2 and A all four, so both choose x2. A completes its exchange first and
       idles its lanes 2-3 in check. B, still in exchange, loses those frozen lanes at once and
       returns to lock, A leaves check on B's lock blocks, and the sides repeat this without
       coming up.
     - high
     - Only a degrade mark on a frozen lane, or the loss of every frozen lane, ends an exchange.
       The loss of an active receive lane still ends a check.
     - ``test_link_manager_narrow_masks`` (with ``exchange_lane_loss``), top
       ``corners_idle_lanes_lose_detect``, ``make model`` run ``training``
   * - 31
     - A credit counter takes a single upset. Credits travel as steps of cumulative counters, so
       nothing ever corrects it. A grant counter one unit high, or ``rows_available`` 16 rows
       high, lets the transmitter send beyond the far buffer, which can end in ``BEYOND_CREDIT``
       at the far end. A flipped last counter seen gives a wrong step at the next grant and
       ``CREDIT_OVERFLOW``. A counter that drops loses its rows for the session. The unpacker's
       row pointers and the packer's consume flag move the count in the same way.
     - high
     - Every credit counter on both sides is held in a vote register (three copies, each reloaded
       from the majority every cycle), so one upset is outvoted and gone after a cycle. This
       covers the grant, owed and available counters, the last counter seen, the router's row
       position, the receive buffer's committed end and read pointer, and the packer's consume.
     - ``test_credit_upset``, ``test_packer_upset``. Both fail on a copy with plain registers
   * - 32
     - The port gates that close every output while ``rst_n`` is low took ``rst_n`` itself, so
       ``rst_n`` reached about 270 output bits (256 of them ``phy_tx_data``) through one gate,
       with 2.5 ns inside the block between the two port budgets.
     - medium
     - The gate is a flop of the reset tree. The ports close in the cycle after ``rst_n`` is
       first seen low, which is still a cycle before the units enter reset, and open in the cycle
       the units leave it.
     - ``test_lib`` (``reset_tree_random`` checks the gate against the units' resets),
       ``corners_one_cycle_reset``, ``pair_reset_under_traffic``, ``make synth`` (the previous
       run's worst path, from ``rst_n`` through the gate, is gone). No layout has been run on it
   * - 33
     - An APB write decoded in the cycle in which ``rst_n`` is first low, or in the next one,
       takes effect while its ``pready`` is held low, so the master never sees it complete. Beats
       are taken the same way on the message ports, because only the outputs were gated.
     - low
     - ``s_axisN_tvalid`` and ``m_axisN_tready`` are gated with the registered port gate, and
       the registers decode no new access while it is low. ``apb_pready`` is not gated, so an
       access decoded in the cycle ``rst_n`` falls completes in the next cycle, before the
       registers are reset.
     - ``corners_apb_write_at_reset``, ``test_registers`` (``closed_ports``)
   * - 34
     - The flit count event starts at the link manager's state and runs through the lane units'
       ready and the sequencer into the registers' counters, which crosses four units
       (+7.137 ns without wire delay, but four port budgets when the units are laid out alone).
       The session end event (from the hold buffer's empty flag through the link manager), the
       retry count (a subtraction in the replay unit) and the lane lock bits (from the aligner
       through the link manager) also reach the registers through logic.
     - medium
     - The registers unit registers every status and event input before it is used, so the
       counters, interrupt causes and status reads follow the units one cycle late.
     - ``test_registers`` (its model takes the inputs one cycle late), top ``test_top`` and the
       reset corners. ``make synth`` ran after the change, and its worst unit-to-unit path
       (+4.622 ns) runs from a retry buffer macro into the sequencer. No layout has been made
   * - 35
     - An upset of ``CTRL.ENABLE`` takes the link down with ``IRQ_LINK_DOWN``. Upsets of the
       other RW fields change timers and limits until software rewrites them.
     - medium
     - Every RW field, ``IRQ_ENABLE`` included, is kept in three copies with a majority vote
       that scrubs the upset copy at the next edge.
     - ``test_registers`` (``configuration_upsets``), ``test_lib`` (``vote_reg_upsets``)
   * - 36
     - The three copies of ``um_vote_reg`` sat in one unpacked array. Yosys read it as a memory
       and merged the copies into one register, and with separate signals the slang front end
       still drops the ``keep`` of their process, so the synthesized block had no vote, although
       every simulation passed.
     - high
     - Each copy is a signal of its own, and the reading step of ``make synth``
       (``syn/canonicalize.tcl``) turns the processes of the vote registers and the reset tree
       into flops and marks them keep.
     - A small design with two vote registers of 4 and 2 bits, read and synthesized the same way
       by hand, keeps 18 flops with that step and 6 without. ``make synth`` then ran on a version
       with vote registers (47,517 flops, against 44,345 before the vote registers, the stored CRC
       and the check bits), but its netlist was not checked vote by vote
   * - 37
     - The ACK number or kind in the receive checker's link-control choice flips in the cycle
       the sequencer takes it. The far end frees flits that never arrived and ignores the NAKs
       for them, and the link retrains until software restarts it, with no cause that names it.
     - high
     - Kind and number are voted registers (three copies, majority, reloaded every cycle).
     - ``test_rx_control_upset`` (``ack_number_copy``, ``ack_kind_copy``)
   * - 38
     - A bit of the hold buffer's output queue count or pointers flips. Every later release is
       misframed until ``rst_n``, because a session end does not reset them. A flip of the
       release beat, the release or write state, the read landing flag or the receive checker's
       stream flags misframes one flit, and one of the number being written or the stream's
       number releases or files a flit from rows never written.
     - high
     - These registers are voted. ``R`` is left to the receive state check.
     - ``test_hold_upset``, ``test_rx_control_upset`` (``stream_write_copy``,
       ``stream_seq_copy``, ``stream_active_copy``)
   * - 39
     - The FEC decoder's read half flips while both halves of its flit buffer are ready, so two
       flits swap beats under good verdicts. Flips of the read beat, a ready flag, the write half
       or the half tags of the syndrome and locator stages do the same or overwrite a flit being
       read.
     - high
     - The write half, the half tags and the flit buffer's read state are voted. The steering of
       row 25 stays for an upset in two copies.
     - ``test_fec_decoder_upset`` (``test_fec_decoder_vote`` cases)
   * - 40
     - A single upset in the unpacker outside its credit counters. An output FIFO head one off
       misorders its class's rows until ``rst_n``, and a count one off drops a row or sends a
       stale one. A beat or plan FIFO pointer, a parser stage flag or a beat's last mark pairs
       every later flit with the wrong directory. The walker's counters or output register cut a
       flit's messages in the wrong places, a false stop or session end drops messages with no
       fatal cause, and a dirty-row mark writes a stale row into a delivered message. A length
       upset raises a false ``BAD_LENGTH``.
     - high
     - These registers are held in vote registers (FIFO pointers and counts, parser flags and
       open class, walk state, walker output, the read in flight, session, stop and fatal
       flags). The length and dirty marks are derived from the voted row position, and the walker
       counts the 8 beats of a flit instead of keeping a last mark with each beat. The control
       fields inside plan and write queue entries keep one copy (:doc:`known_issues`).
     - ``test_state_upset`` (15 cases, each of which fails on a copy whose vote gives only the
       flipped copy; ``upset_judge_tag`` flips the tag as a commit of the judged flit is
       written), ``test_unpacker``, ``test_credit_upset``. The derived length and dirty
       marks were compared with the old registers in every cycle of ``test_unpacker`` on a copy.
       The last mark and length cases were read from the RTL and not injected. ``make synth`` ran
       on it with no failing endpoint without wire delay. No layout has been run on it
   * - 41
     - A bit flips in a retry slot's RAM word. The replay runs the stored bytes through the CRC
       pipeline again, so the far end accepts the corrupted flit and delivers it.
     - high
     - The slot keeps the CRC of the first transmission, computed with zero link control, and
       a replay sends it with the same link-control correction as a first transmission.
     - ``test_retry_integrity`` (a data, a CRC and a header bit flipped, each replay rejected,
       the intact slot accepted), ``test_replay_crc`` (300 flits, random NAKs and go-backs,
       every flit against the reference model's CRC)
   * - 42
     - With row 41 fixed, the upset slot is NAKed, replayed and rejected again and again. It
       escalates to retrain, the retrain keeps the retry buffer, and the link loops for ever.
     - high
     - The fourth escalation without a flit freed since the previous one raises the fatal
       cause ``REPLAY_STUCK``.
     - ``test_replay_stuck`` (the limit, a freed flit restarting the count, link-up frees)
   * - 43
     - An upset of ``N`` opens the window past 64. New flits wait until software restarts the
       link, and no fatal cause names it.
     - medium
     - ``A`` and ``N`` are kept in three copies with a majority vote that scrubs every cycle. A
       window past 64, which now needs two upsets, raises the fatal cause ``TRANSMIT_STATE``.
     - ``test_window_upset`` (each copy of ``A`` and ``N`` upset in turn, and two copies at once)
   * - 44
     - The link manager decoded the transmit mode from its state, the lane units turned mode and
       width into ``beat_in.ready``, and the sequencer acted on it in the same cycle, so one path
       was combinational in three units. The mode also ran through the sequencer into the
       packer's ``flit_in.ready`` and the replay start, ``rx_enable`` through the aligner, and
       ``session_end`` was gated by the hold buffer's empty flag on its way to four units.
     - medium
     - The link manager loads ``tx_mode`` and ``rx_enable`` from the next state and registers
       ``hold_empty``. The lane units register the mode and lane set and take a slot start only
       for a beat on offer, so a slot start lags the mode by one cycle.
     - ``test_tx_lanes`` (its model takes the mode and lane set one cycle late),
       ``test_lanes_loopback``, ``test_link_manager``, top ``test_bringup``,
       ``test_param_block`` and the degrade, retrain and lane corners. ``make synth`` ran after the
       change (worst unit-to-unit path +4.622 ns, from a retry buffer macro into the sequencer).
       No layout has been made
   * - 45
     - One upset of the link manager's state can send a link that is up to failed or disabled,
       and one of a degrade mark, the lane sets or the session flags narrows the link, breaks
       its lanes or ends the session, until software restarts the link or a retrain follows.
     - high
     - The state, the allowed and frozen masks, the lane sets, the session flags and the
       degrade marks are held in vote registers.
     - ``test_link_upset`` (``vote_upsets_while_up``)
   * - 46
     - A high bit flipped in a lane's degrade count puts it over the threshold, which marks a
       good lane until software restarts the link.
     - medium
     - Every count carries a parity bit. A count whose parity fails restarts and marks nothing.
     - ``test_link_upset`` (``degrade_count_upset``)
   * - 47
     - The sequencer offered ``valid`` and ``first`` through the output buffer's 8-to-1 read
       multiplexer and a mode decode, the lane units turned them into ``beat_in.ready``, and the
       sequencer moved its read pointer and raised ``tx_lc.taken`` from it, which the receive
       checker decodes in the same cycle. The path was combinational in three units and started
       at the buffer's pointers and the link manager's mode.
     - medium
     - The sequencer registers ``valid`` and the head's flags from the next state of its
       buffer, and registers the mode and the retrain pulse, so it acts on them in the same cycle
       as the lanes and no beat is offered later than before. ``tx_lc.taken`` was still taken by
       the receive checker in the same cycle (row 50).
     - ``test_sequencer`` (all 18 cases, the checker's ``offer_follows_buffer`` and
       ``first_follows_head``. ``mode_changes_short_filler`` is a strict expected failure listed
       in :doc:`known_issues`), ``test_tx_upset`` (``offer_upsets``, ``first_flag_upsets``),
       ``test_tx_lanes``, top ``pair_throughput`` and ``pair_uncorrectable_flit``. No path report
       has been made
   * - 48
     - A packer flit's stored CRC strobe to the retry buffer left a flop without the reset term,
       so a reset that began in the cycle after a flit's CRC was ready showed the strobe in the
       first cycle of the reset.
     - low
     - The strobe is gated with ``rst_n`` like the other handshakes.
     - ``test_sequencer`` (``reset_under_traffic``, and ``reset_at_stored_crc``, with the first
       reset cycle on the strobe and one and two cycles before it)
   * - 49
     - Two bits of one group flip in a held flit's beat 3 in the hold buffer RAM (row E1). The
       release stops after beat 2 and ``RECEIVE_STATE`` fails the link, but the unpacker stops
       only on its own causes and waits for the rest of the flit. After ``CTRL.RESTART`` it
       takes beats of the new session as beats 3 to 7 of the old flit and can deliver them
       inside a message.
     - high
     - The unpacker takes the block's combined fatal causes (``block_fatal``) and stops on any
       of them. Its session restart waits only for the beats already taken, then resets the
       walker and drops the plan of a flit that never got its last beat. Row 59 later limited
       the stop to the receive-side causes.
     - ``test_unpacker`` (``lost_tail_fatal_restart``, ``lost_tail_session_end``, both failing
       on a copy with the old unpacker). Top ``corners_hold_ram_loss_restart``, with the hold buffer's
       checker restarting its beat count at the session restart
   * - 50
     - After row 47, ``tx_lc.taken`` was still the AND of the sequencer's registered offer and first
       flag with the lane units' ``beat_in.ready``, and the receive checker used it in the same
       cycle to unqueue the NAK, clear the go-back and move the NAK history. A path ran from the
       sequencer's flops through the lane units and the sequencer into the receive checker's
       state. Registering ``taken`` alone would have applied it to the next cycle's choice,
       because the offered kind and number load in every cycle.
     - medium
     - The sequencer registers ``taken``. The receive checker keeps, for one cycle, what the
       offered choice would change (kind, slot, whether the slot may leave the queue, whether a
       go-back was pending, whether a clear came) and applies the report to that copy. A take
       has the same effect as before, and only the NAK events and the stale offer move by one
       cycle (see :doc:`specification`, Receiver rules). The go-back guard needs two verdicts in
       consecutive cycles, which one verdict per flit rules out, and no test reaches it.
     - ``test_rx_checker`` (all 15 cases, with the model applying the report one cycle after the
       beat, and ``taken_report_meets_renak`` and ``taken_report_after_retrain``, which fail on
       copies of the design without the NAK or the clear guard), ``test_rx_control_upset``,
       ``test_rx_state_upset``, ``test_sequencer`` (report one cycle after beat 0, the checker's
       ``taken_every_flit``), ``test_tx_upset``, top ``test_top`` (bring-up, uncorrectable flit,
       corrupted replay, 1e-4, lane death mid-replay, wrap during replay), ``test_events`` (all
       11), ``test_corners`` (``lost_nak`` and ``cex1`` to ``cex7``). ``make elab`` is clean. No
       path report has been made
   * - 51
     - One upset of a single flop in the link manager or the registers unit acts on other units.
       A fatal flag copy raised for one cycle while up fails the link until software restarts
       it. A far exchange flag raised in exchange after a retrain ends the session. A far number
       flipped in the cycle before link-up starts the go-back from the wrong place. The far state,
       ``lane_good``, escalation and degrade event copies retrain a link that is up, and
       ``link_up``, ``retrain``, ``tx_mode`` and ``rx_enable`` misdrive the other units for a
       cycle. At a restart a flipped hold-empty copy or drain count ends the session with flits
       still held or in flight, and after a link-up a flipped good-traffic copy confirms the
       session early. In the registers unit, a flipped state, previous state or event sets a
       cause or counts an event that did not happen, a flipped ``IRQ_STATUS`` bit raises
       ``irq``, and a flipped ``CTRL`` pulse restarts or retrains the link.
     - high
     - These registers are held in vote registers, loaded in every cycle as before, so no
       output moves by a cycle. The far lane mask, ready bit, state timer, check count, other
       input copies and the 33 counters keep one copy (:doc:`specification`, Single upsets).
     - ``test_link_upset`` (``link_up_copy``, ``retrain_copy``, ``mode_copy``,
       ``degrade_event_copy``, ``far_state_copy``, ``lane_good_copy``, ``escalate_copy``,
       ``fatal_copy``, ``far_valid_copy``, ``far_number_copy``, ``hold_empty_copy``,
       ``drain_count_copy``, ``good_traffic_copy``), ``test_registers`` (``events_copy``,
       ``state_copy``, ``previous_state_copy``, ``irq_status_copy``, ``pulse_copy``). All 18 fail
       on a copy of the design whose vote acts as one plain flop
   * - 52
     - One bit flips in the packer's flit buffer, or in the sequencer's packer beat register
       (``hold_data``), after the flit was closed. The CRC is computed over the flipped data, so
       the first transmission is accepted at the far end and its message delivered with the
       flipped bit.
     - high
     - Every 16-bit group of flit bytes carries even parity from the packer's ingress (records,
       record count and data end included) to the CRC input, where the sequencer checks each
       packer beat. A failing beat spoils the flit's CRC on the lanes and in its retry slot,
       and the sequencer raises ``TRANSMIT_STATE``.
     - ``test_tx_parity`` (skid slot bits, flit buffer data, directory and layout bits and
       ``hold_data`` bits in all eight beats, each failing on a copy of the design with the
       check removed, and
       cleared fields and clean traffic without an alarm), ``test_packer`` (parity of every
       beat against the model), ``test_sequencer`` (the checker's ``packer_parity_holds``)
   * - 53
     - The link goes from x1 to x4 four cycles after CONTROL ends, while an x1 control flit
       still has beats on the lanes. The sequencer paced its decisions by the new width, chose
       the next flit too early and overfilled its output buffer (the checker's
       ``buffer_no_overflow``). The link manager never changes the width during a slot, but the
       sequencer's own rules allow it. With seed 63 a second fault showed: a flit discarded
       when FLITS ends kept its beats in the count of cycles due, so after a short FILLER the
       first x4 control slot found no flit.
     - medium
     - The sequencer registers the width as the lanes do and paces each decision by the width
       that the slot on the lanes started with, taken at its first beat. A discard takes the
       flit's beats out of the cycles due.
     - ``test_sequencer`` (``mode_changes_width_grows`` and
       ``mode_changes_discard_before_control``, the schedules of seeds 66 and 63, which failed
       before the change, and ``mode_changes`` at seed 61). Seeds 61 to 80 of ``mode_changes``
       were also run by hand. Seed 79 fails, and it is in the suite as the strict expected
       failure ``mode_changes_short_filler`` (:doc:`known_issues`)
   * - 54
     - A receive-side register with one copy flips. The first or last mark of a hold buffer
       read in flight misframes one release, its slot select merges another slot's record count
       and directory into the flit's first beat, and its number sends ``R`` to the wrong flit
       after a lost beat. In the receive checker, the choice kept for the taken report flipped in
       the cycle of a report counts a NAK that was never sent or leaves a sent NAK queued, and a
       flipped NAK history sends an ACK in place of a queued NAK. A flipped write count in the
       FEC decoder costs one flit and a replay.
     - high
     - The hold buffer's read tags (at issue and at landing), the receive checker's kept choice
       and NAK history, and the FEC decoder's write count are voted. Every unit keeps its cycle
       timing. The slot sideband stays single (see :doc:`known_issues`). The sequencer's flop of
       the taken report was voted later (row 57).
     - ``test_hold_upset`` (``read_issued_first_copy``, ``read_issued_load_tail_copy``,
       ``read_issued_seq_copy``, ``read_tag_last_copy``, ``read_tag_from_tail_copy``,
       ``read_tag_seq_copy``, where the two tail mark cases replaced the slot select cases with
       row 65), ``test_rx_control_upset`` (``ack_report_nak_copy``,
       ``nak_report_slot_copy``, ``nak_history_copy``), ``test_fec_decoder_upset``
       (``write_beat_copy_back_to_back``, ``write_beat_copy_between_flits``). All 11 fail on a
       copy of the design whose vote acts as a plain flop, the two tail mark cases with a wrong
       directory and a wrong beat 7. ``make formal`` passes with the
       voted tags, with a lemma in the hold proof that their copies agree, without which the
       hold prove task timed out (its time and limit are in :doc:`verification`)
   * - 55
     - A bit of a held flit flips in the hold buffer's output queue after the flit passed the
       receiver's CRC check (or in the FEC decoder's flit buffer, the receive checker's beat
       stream or the hold buffer's slot sideband). The flit is released with it and the message
       is delivered corrupted, or the flit is walked with a wrong directory.
     - high
     - The unpacker runs a second CRC-64 over bytes 0 to 241 of every released flit and compares
       it and the sideband (record count, directory) with the flit's bytes. Commits wait per
       class until their flit passes, a failure raises ``RECEIVE_STATE`` and stops the unpacker,
       and the session restart takes the router's rows back to the committed ends
       (:doc:`specification`, Release check).
     - ``test_release_check`` (one bit of each beat, the header, link control, CRC field,
       record count and directory, each with a session end after it, a clean random run with
       every flit passing, and an unchecked FEC byte). Top ``corners_hold_output_upset_restart``.
       On a copy whose check never fails, the 15 upset cases fail and the top case delivers a
       corrupted class 2 message
   * - 56
     - One upset of the APB response's ready flop in the wait state raises ``apb_pready`` at
       once with zero data and no error, so a read returns zero and a write is dropped. One in
       the ready cycle holds the transfer, which is then decoded a second time. An upset of a
       data flop returns one wrong read value.
     - medium
     - The ready, error and data flops are one 34-bit vote register loaded in every cycle, so
       the wait state and the outputs keep their timing.
     - ``test_registers`` (``response_upsets``, which fails on a copy of the design whose
       response vote gives copy 0 alone)
   * - 57
     - One transmit-side control flop flips. In the packer arbiter, a flipped write position,
       record count, buffer select, segment flag or class, or head offset places good dwords
       or records in the wrong place, and in the flit buffer a flipped plan field, plan valid
       bit, beat index, buffer select or complete flag does the same or sends beats out of
       order. The parity moves with the bytes, so the flit leaves corrupted under a good CRC.
       The sequencer's flop of the taken report flipped in the cycle of a report drops one
       queued NAK or go-back, or lets one be sent twice.
     - high
     - The arbiter's framing state, the flit buffer's plan valid bit and send state, and the
       taken report are voted. The plan register carries seven parity bits, and a plan that
       fails them flips the parity of every later packer beat until the session ends, so the
       sequencer spoils those flits and raises ``TRANSMIT_STATE``. The arbiter's last class
       and pause timer and the flit buffer's message-end counts stay single, because they never
       change the bytes of a flit. Every unit keeps its cycle timing.
     - ``test_packer_upset`` (one case per voted packer register with 24 flips of one copy,
       and ``force_class_copy_flipped_while_forced``),
       ``test_tx_parity`` (nine ``plan_`` cases, one per plan field), ``test_sequencer``
       (``taken_report_copy_flipped``). See :doc:`known_issues` for the cases that also pass
       on a copy without the protection
   * - 58
     - The sequencer's flop of the link manager's mode or width flips for one cycle. A wrong
       mode at a decision or before its slot start costs one slot, and in the cycle before a
       slot start it overfills the output buffer at every width. A width read as x4 at the
       start of an x1 slot overfills it too. The buffer then empties itself and the broken
       slots are replayed.
     - medium
     - Both are vote registers loaded in every cycle and in reset, so the timing and the first
       cycle after reset are unchanged. The copy of ``retrain`` stays single, because a false
       or lost retrain costs at most one slot (:doc:`specification`, Single upsets).
     - ``test_command_upset`` (``commands_copy_flipped_x4``, ``_x2`` and ``_x1``, every bit
       of every copy at every cycle of a slot, and ``around_retrain``), ``test_sequencer``
       (``command_copies_flipped``, at slot starts, mid-flit and during replays against the
       model). All five fail on a copy whose vote gives copy 0 alone. ``retrain_flipped_x4``,
       ``_x2`` and ``_x1`` bound the cost of the single ``retrain`` copy
   * - 59
     - A fails with ``REPLAY_STUCK`` (or ``TRANSMIT_STATE``) while B->A flits that A has
       acknowledged wait in its hold buffer behind a class output held not ready. The unpacker
       stops on every fatal cause, so those flits are decoded and dropped, and their messages
       are lost without a count (B class 3 message 111 in the ``REPLAY_STUCK`` case, B class 0
       message 93 in the ``TRANSMIT_STATE`` case at ``UM_TOP_SEED=1001``).
     - high
     - The unpacker stops only on the receive-side causes (``BAD_LENGTH``, ``MALFORMED``,
       ``NO_MESSAGE``, ``BEYOND_CREDIT``, ``CREDIT_OVERFLOW``, ``RECEIVE_STATE``) and keeps
       decoding after the transmitter's two causes up to the session end, where only messages
       of flits never accepted are still open (:doc:`specification`, Errors).
     - ``test_unpacker`` (``transmit_cause_waiting_flits``, which fails on the previous
       unpacker), top ``failures_replay_stuck_waiting_flits`` and
       ``failures_transmit_state_waiting_flits`` at their own seeds, and in ``test_seeds`` at 1001
       and 1002
   * - 60
     - Two copies of ``N`` move 100 on with no flit outstanding. ``TRANSMIT_STATE`` is raised,
       and the session end counts 100 flits in ``RETRY_DISCARDED``, although the retry buffer
       holds none.
     - low
     - The replay controller keeps a count of the flits written and not freed, which follows
       only the window's own moves and saturates at 64. The session end counts ``N - A`` while
       the window is whole and that count otherwise (:doc:`specification`, Single upsets).
     - ``test_window_upset`` (``discard_after_next_upset_empty`` reads 100 on the previous
       controller, ``discard_after_next_upset_acked``, ``discard_after_oldest_upset``,
       ``discard_after_oldest_upset_acked``), the replay checker's ``stored_follows_window``
       and ``discarded_bounded`` in every run with the checker bound
   * - 61
     - One bit of a released flit's data flips after the release check has passed it, in the
       unpacker's beat FIFO, window, staging rows, write queue, read stage or output FIFO, or
       one bit of a word write's class, address, mask, row metadata, commit pointer or flit
       number flips in the write queue. The wrong dword, end or row is delivered at a message
       port, or a word is written over another class's committed rows, with no fatal cause
       (``class 0: message 20 differs`` in ``test_data_parity`` on a copy without the checks).
     - high
     - Even parity per 16-bit group from the walker's input to the RAM write, and one parity
       bit over each word write's fields. A failing write is not written, it and every later
       commit are dropped until the session restarts, and ``RECEIVE_STATE`` is raised. After
       the RAM's decode the output FIFO rows carry SECDED check bits, with the poison as a
       pattern on them, and the head row is corrected on its way into an output stage kept in
       three copies (:doc:`specification`, Output FIFOs). The poison flags were voted in a
       stage after the decode until that stage moved ahead of the decode for timing, where the
       RAM's check bits cover it.
     - ``test_data_parity`` (one data, field or metadata bit and one parity bit in each
       write-side stage, a bit of the read stage ahead of the decode alone and beside a RAM
       error, and a poisoned row with a check bit of each group flipped) and
       ``test_output_upset`` (every field of the output FIFOs). The 11 write-side cases fail on
       a copy whose write check is removed. The output FIFO cases fail on copies whose stage
       takes the head row uncorrected, whose votes pass one copy, or that move uncorrectable
       rows. The output FIFOs with check bits have not been through the plan review that this
       table records
   * - 62
     - The number in the FEC decoder's result header flips from 40 to 41 (bit 0) on a good
       flit. The hold buffer files it in slot 41, releases it after flit 40's replay as the
       41st, and its bytes pass the release check, so its messages are delivered twice and out
       of order. In another case a spurious ``first`` on beat 3 in the hold buffer's output
       queue makes the parser capture a second plan, and every later flit is walked with the
       plan of the flit before it. A missing ``first`` leaves a flit without a plan, and the
       walker waits for it with the release port stalled.
     - high
     - The release check counts released flits from 0 at every session restart and requires
       beat 0 to carry that number and the payload type, and it requires ``first`` and
       ``last`` exactly on beats 0 and 7 of its own beat count. A flit that fails either is
       failed like a CRC mismatch. The parser now captures at beat 0 of that count, so a
       mark is only checked and never used (:doc:`specification`, Release check).
     - ``test_release_check`` (``release_number_ahead``, ``release_number_behind``,
       ``release_number_slot_bit2``, ``release_idle_type``, ``release_first_missing``,
       ``release_first_spurious``, ``release_last_missing``, ``release_last_spurious``, and
       ``release_number_wrap`` for a clean run past 1,023), the unpacker checker's
       assertion that such a flit fails its verdict. On copies without the number, type or
       mark check their cases fail, also with that assertion removed, and on a copy that
       captures at ``first`` the missing mark stalls the release port with no fatal cause
   * - 63
     - A bit of the parser's captured directory, classified directory or a plan FIFO entry
       flips, for example the last position of segment 1 while the walker is on beat 3. The
       walker cuts the rest of the flit with it, a message ends 4 dwords early, and the flit
       passes the release check because its bytes are good.
     - high
     - Parity per record or segment and over the flit fields on each of the three stages,
       formed where the value is computed and checked in the cycle it is used. A stage that
       fails poisons its plan, and a plan that fails at the FIFO head is not offered to the
       walker until the unpacker has stopped. The parser's error raises ``RECEIVE_STATE`` and
       fails the release check from the next cycle (:doc:`specification`, Release check).
     - ``test_plan_upset`` (``plan_captured_code``, ``plan_captured_count``,
       ``plan_classified_code``, ``plan_classified_start_class``, ``plan_head_segment0``,
       ``plan_walked_segment1``), the unpacker checker's assertions that a failing plan raises
       ``RECEIVE_STATE`` and is never popped. On copies without the stage 1, stage 2 or head
       check their cases deliver a wrong message or end in another fatal cause
   * - 64
     - A->B flit S is lost and S + 1 to S + 3 wait in B's hold buffer. After the replay of S,
       B's ACK covers S + 3, and one bit of S + 1 flips in the hold buffer's output queue. The
       release check fails S + 1, the unpacker stops, and the messages of S + 1 to S + 3 are
       lost. A does not count them, because they were acknowledged, and B counts nothing either,
       so software sees ``RECEIVE_STATE`` but cannot tell how much was lost.
     - medium
     - The unpacker counts the released flits that had not passed the release check when it
       stopped, and every flit released while stopped, in the new counter
       ``RECEIVE_DISCARDED`` at 0x0C0 (:doc:`specification`, Flits lost to a receive-side stop).
       Flits dropped in the hold buffer without being released are still not counted
       (:doc:`known_issues`).
     - ``test_registers`` (``receive_discarded_counts``), ``test_release_check`` (every upset
       case counts the flipped flit and the four behind it, ``release_clean_random`` counts
       none), ``test_unpacker`` (``lost_tail_fatal_restart`` and ``lost_tail_session_end``
       count the cut flit once), top ``corners_hold_output_upset_restart`` against the receiver
       model, ``corners_hold_ram_loss_restart`` and ``sweeps_stop_after_pass``
   * - 65
     - The hold buffer keeps the record count and directory of every slot in flops beside its
       store, 32 slots of 124 bits (3,968 bits, two thirds of the unit's 5,922 flops). The plan
       names no such array, and the store already holds the same bytes, the count in beat 0
       and the directory in beat 7.
     - low
     - A stored flit whose beat 0 is read from the store has its beat 7 read first into a
       256-bit tail register. Beat 0 takes its count from its own header and its directory from
       the tail, and beat 7 is sent from the tail. The tail's fetch slot also reads beat 7 of
       the next stored flit, so held flits still leave at one beat per cycle. The bypass takes
       the sideband from the write port as before, so the release latency after an
       uncorrectable flit is unchanged, and a flit still being written takes its directory from
       a 120-bit copy of the write port's. A first version without that copy made such a flit
       wait for its whole write and lowered the one-class figure of ``pair_throughput`` from
       67.8% to 64.3%, and with it the figure is 67.4% (:doc:`specification`, Check bits in the
       three buffers).
     - ``test_hold_buffer`` (``stored_run_rate``, which fails on a copy whose tail slot reads
       no next flit, and every case with the sideband written as the flit's own bytes),
       ``test_hold_ecc``, ``test_hold_upset``, the hold proofs (prove, bmc, and cover with
       ``cover_first_from_write``, ``cover_first_from_tail`` and ``cover_tail_and_next_head``)
       and their twins, top ``pair_uncorrectable_flit`` (145 cycles, as before) and
       ``pair_throughput`` (all classes unchanged, 90.3% to 91.5%). A Yosys run of the unit
       alone, with row 66, went from 19,516 to 7,367 cells and from 5,922 to 1,905 flops
       (:doc:`known_issues`)
   * - 66
     - Each of the hold buffer's four output queue entries carries a record count and
       directory (4 x 124 bits), although only a first beat uses them and at 8 beats per flit
       the four entries never hold two first beats.
     - low
     - One 124-bit register, written with each first beat and read with the first beat at the
       head. The entry number divided by the flit length picks it, so the proofs' 2-beat flits
       get two (:doc:`specification`, Check bits in the three buffers).
     - The hold buffer checker's ``a_sideband_free`` in the unit tests that bind it (it fails
       ``test_hold_buffer`` at the small size on a copy with one register), the hold proofs
       with ``lemma_queue_holds_track`` on the shared register, and the runs of row 65
   * - 67
     - One bit of the received link control flips after the CRC check has passed, in the
       receive checker's V0 registers or in its report to the replay controller and credit
       manager. An ACK number read 512 away, or a NAK read as an ACK, frees flits that the far
       end never received. A flipped credit counter grants rows that were never freed or raises
       a false ``CREDIT_OVERFLOW``. A flipped V0 flag or flit type drops the flit's verdict and
       link control, or judges the last flit again. On the way out, a flipped ``E`` is offered as
       an ACK in the next cycle, before ``RECEIVE_STATE`` fails the link.
     - high
     - The V0 flags, V0's flit type and link control, the reported link control with its valid,
       and ``E`` are vote registers. Parity with a dropped report was not used, because a NAK is
       an event and shares the report's valid with the credits. The latency and cycle timing of
       every stage are unchanged. The rest of the transmit path was already voted
       (:doc:`specification`, Single upsets).
     - ``test_rx_lc_upset`` (15 cases with one copy flipped in mid-traffic, each failing on a
       copy whose vote is the exclusive OR of the copies)
   * - 68
     - A->B flit 500 and its selective replay are lost at x4 with every class busy both ways,
       so B's hold buffer overflows and A goes back from 500 with 548 next. While A sends 515,
       B's ACK of 531 moves the go-back to 532. The retry buffer shows 532 only once it has read
       its first word, and the sequencer takes new flit 548 at the boundary in between. B drops
       548 as an overflow and sends a second go-back NAK (for 532), which reaches A just before
       547 would have left, so A goes back from 532 again, and every later ACK that moves this
       go-back lets one more new flit out. The streams arrive whole. The same gap after every
       go-back start let a new flit out too.
     - medium
     - The retry side reports ``full`` while a go-back runs and its next flit is not shown, so
       the sequencer sends an idle flit in the gap (:doc:`specification`, Transmitter rules).
       The go-back's end was never off by one, since 547 was left out only because the second
       go-back started first. The idle flit announces ``N``, so B NAKs the go-back's flits still
       on their way, and A ignores those NAKs as covered by the go-back.
     - ``test_replay`` (``goback_moved_by_ack`` at full and proof size, which fails on the
       design before the fix), the replay control proof's ``goback_holds_new_flits`` and its
       twin, top ``pair_goback_order``
   * - 69
     - A far end that stays on one class at segment boundaries puts the end of one message and
       the start of the next of that class in one window. The walker took two cycles for such a
       window, so at 64-byte messages the unpacker popped 0.76 beats a cycle, ``R`` fell behind
       ``E`` and the hold buffer overflowed on a clean link (68.9% of raw x4).
     - high
     - The walker cuts the second piece whatever its class, and the router opens the next
       message of the same class in the cycle when that piece runs on past the window. Shorter
       messages can still take two cycles (:doc:`known_issues`).
     - top ``test_same_class_segments`` at 64, 128 and 512 bytes, ``test_unpacker``
       (``same_class_rate``, ``same_class_windows``, ``same_class_random``,
       ``same_class_beyond_credit``)
   * - 70
     - With x2 on lanes 0 and 1, a locked but unused lane 2 two to four cycles ahead gets a
       deskew delay. When it unlocks the delay drops to zero, the aligner's stable count
       restarts and the next flit slot is dropped without a verdict.
     - medium
     - A lane outside the active set gets no deskew delay.
     - top ``test_unused_lane_unlock`` (2, 3 and 4 cycles ahead), ``test_unused_lane``
   * - 71
     - A go-back NAK of ``E`` did not restart the NAK retry timer, so a selective NAK of ``E``
       followed 264 cycles after it instead of ``REPLAY_TIMER.NAK``.
     - low
     - The timer also restarts when a go-back NAK is raised. The reference model had the same
       omission.
     - top ``test_nak_retry_timer``, ``test_rx_checker`` (``goback_restarts_nak_timer``),
       ``test_model``
   * - 72
     - The escalation was raised in the cycle the limit-reaching replay started, and the retrain
       flush dropped that flit before its beat 0 left, against the rule that it is still sent.
     - medium
     - The escalation waits, voted, until the sequencer has taken that replay's last beat, or
       the first flit of that go-back, and at most 128 cycles.
     - top ``test_escalation_replay`` (selective and timer cases at limits 2, 3 and 4 at x4
       and at limit 3 at x2 and x1),
       ``test_replay`` (``escalation_after_selective_replay``,
       ``escalation_after_timer_goback``, ``escalation_wait_bounded``,
       ``escalation_hold_upset``)
   * - 73
     - A beat held by its source across ``rst_n`` fired the packer checker's ``source_stable``,
       because the port gate in ``um_link`` drops ``tvalid`` one cycle before the packer enters
       reset.
     - low
     - The checker judges a waiting beat one edge later and not across the packer's reset.
     - top ``corners_beat_held_one_cycle_reset``, ``corners_beat_held_long_reset``
   * - 74
     - With this side allowing every lane and the far end lanes 1 and 2, a restart left lane 0
       locked from the far end's check blocks, the only state in which it drove that lane. Lock
       froze it, check lost it, and the far end's next check relocked it in time for the next
       freeze, so training never ended at some restart phases.
     - high
     - A side never sends on a lane outside its ``CTRL.LANES`` and waits in exchange while its
       lane choice would, and the far fields read in lock are dropped on entering exchange.
       The training model covers ends whose ``CTRL.LANES`` differ (:doc:`protocol_model`).
     - top ``test_restart_lane_masks`` (17 restart phases), ``bringup_far_lanes_narrower``,
       ``test_link_manager`` (``exchange_forgets_lock_blocks``),
       ``test_link_manager_narrow_masks`` (``exchange_waits_for_allowed_lanes``), ``make model``
   * - 75
     - With a lane pair 12 to 16 cycles early that dies in check and relocks, the deskew history
       did not flag the block on which a lane locks, and the aligned view reached it while
       delivering, so ``blocks_line_up`` fired on legal input.
     - low
     - The block on which a lane locks is flagged too.
     - top ``test_early_lanes_relock`` (both pairs, both wirings), ``test_early_relock``
   * - 76
     - A unit laid out alone had its port delays taken from the ideal clock edge after the clock
       tree was built, so a tree of 2 to 3 ns made every input early and every output late. The
       unpacker's clock tree step repaired hold on its inputs with about 9 ns of delay cells and
       then failed setup by 2.45 ns, while the hold buffer's input paths passed on a clock edge
       that its neighbours' flops would not see. A unit's ``rst_n``, which comes from a flop of
       the reset tree, carried the full port budget.
     - medium
     - From clock tree synthesis on, the port delays start at the arrival at the register
       clock pin nearest the mean, per corner, and the sign-off check picks that pin again on
       the routed tree. A unit's ``rst_n`` gets 20% of the period.
     - ``make pnr`` of every unit, and ``make pnr UM_PNR_CHECK_ONLY=1`` on the layouts made
       before the change
   * - 77
     - A retrain flushed a flit that had its number but had not left. It first left in the
       go-back at link-up, whose flits were not counted as new, so no ``FLITS_SENT`` counted it
       while the far end's ``FLITS_RECEIVED`` did.
     - low
     - The transmitter counts a payload flit in ``FLITS_SENT`` when its beat 0 first leaves, also
       inside a go-back. The go-back at link-up that carries it still counts in
       ``REPLAYS_GOBACK``.
     - ``test_sequencer`` (``flushed_flit_first_in_goback``, ``session_end_restarts_count``),
       top ``lane_loss_every_class``, ``retrain_mid_goback`` and ``flits_sent_across_retrains``
       (twelve ``CTRL.RETRAIN`` writes at random cycles under traffic on every class)
   * - 78
     - The reference model's transmitter took only an ACK of ``N`` as a protocol error, left
       repeats out of ``IGNORED``, queued NAKs that a go-back covers, counted the link-up
       go-back, did not restart the replay timer on a NAK's go-back and had no
       ``REPLAY_STUCK``. No top-level test uses it, so nothing caught these.
     - low
     - The model follows the transmitter rules of the specification.
     - ``test_model`` (ten transmitter cases that failed on the old model)
   * - 79
     - 16-byte messages on class 0 alone keep B's walker three beats behind the release port. A
       held mark of B is set half a window above ``E`` one cycle after B's unpacker takes beat 7
       of flit 15, so ``RECEIVE_STATE`` stops the unpacker in the cycle after flit 15 passes its
       release check. The walker is on beat 5 of flit 15, and the stop drops the messages that
       end in beats 5 to 7. ``RECEIVE_DISCARDED`` counted only the flits that had not passed, so
       those messages were lost without a count.
     - medium
     - In the first stopped cycle the unpacker also counts a passed flit that the walker still
       holds, found by comparing the release check's judge tag with the oldest flit tag in the
       walker. This adds a flop, a select, a 2-bit compare and an adder input in front of the
       events flop, and nothing on the walker's paths. The stop still drops from the cycle after
       the cause, so the count can exceed the loss by one flit (:doc:`specification`, Flits lost
       to a receive-side stop).
     - top ``upsets_stop_after_pass_walker_behind`` (2 flits counted from flit 15),
       ``upsets_stop_after_pass`` (4 from flit 15) and ``sweeps_stop_after_pass`` (22 stops 0 to
       7 cycles after a pass), ``test_unpacker``
       (``stop_after_pass_walker_behind``, which fails on the design before the fix, and
       ``stop_after_pass_walker_done``), the unpacker checker's assertions that the walker is
       never two flits off the judge tag (it fires on a copy whose walker keeps its tag across a
       session restart) and on the count of the first stopped cycle (it fires on the design
       before the fix)
   * - 80
     - An upset sets the held mark of ``E + 1`` in the cycle in which flit ``E`` is judged, so
       ``E`` moves over a flit that has not arrived. ``RECEIVE_STATE`` is raised in the next
       cycle, but the choice of that cycle already offers the ACK of the missing flit, and a
       flit whose beat 0 leaves three cycles after the upset carries it. The far end frees the
       flit, and the messages that end in it are neither delivered nor counted.
     - high
     - The link-control choice keeps its offer from the cycle in which the receive state check
       fails until the session ends. The keep enters the choice's selects and its ACK leg, so
       the offer registers get no load multiplexer. The bound checker asserts that every flit
       up to a new ACK offer is released, stored or being written.
     - top ``upsets_held_mark_slot_after_ack`` and ``upsets_held_mark_slot_before_ack``,
       ``sweeps_held_mark_x4``, ``sweeps_held_mark_x2`` and ``sweeps_held_mark_x1`` (the upset at
       each slot phase), ``test_rx_state_upset`` (``held_mark_at_judge`` at x4, x2 and x1, which
       fails on the previous design)
   * - 81
     - A source that shares ``rst_n`` with the block drops ``tvalid`` in the cycle at whose
       closing edge ``rst_n`` is low, as the AXI4-Stream rules allow, while its beat waits for a
       session or for credit. The packer checker's ``source_stable`` fired at the end of the next
       cycle for every class with a beat waiting, because the packer enters its reset a cycle
       later still. An APB master reset the same way, dropping a setup phase or an access that
       ``apb_pready`` answers, tripped the registers checker's ``enable_after_setup`` and
       ``ready_in_access_only``.
     - low
     - These rules are judged at the block's ports by ``um_link_checker``, against ``rst_n``
       itself, and no transfer is held across an edge at which ``rst_n`` is low, neither in the
       cycle that this edge ends nor in the next. This replaces the fix of row 73. The design is
       unchanged.
     - top ``corners_source_reset_one_cycle`` and ``corners_source_reset_three_cycles`` (no
       session), ``corners_source_reset_no_credit_one_cycle`` and
       ``corners_source_reset_no_credit_three_cycles`` (every class out of credit) and
       ``corners_apb_master_reset``, which all fail on the earlier checkers, and
       ``corners_beat_held_one_cycle_reset``, ``corners_beat_held_long_reset``
   * - 82
     - The packer's port register kept TKEEP and TLAST of the beat just taken, and each skid entry
       its framing (last, aborted, dword count) and slot, in one flop each and without parity.
       The data parity is formed at the port and the records' parity from the arbiter's plan, so
       an upset there was never seen. A flipped last split a message in two, a flipped dword
       count changed its length and a flipped aborted flag dropped a good message, all with a
       good CRC. The message state (in message, draining, beat count) and the port register's
       valid bit kept one copy too. A plan whose close bit flipped on the last flit of a burst
       left that flit unsent, and no fatal cause followed because no spoiled beat was offered.
     - high
     - The port register and the skid entries carry parity over their framing fields and
       slots, checked in every cycle, and the entries' valid flags are checked against their
       count. A failed check sets the flit buffer's spoil flag, which flips group 0 of every
       later beat, so the sequencer raises ``TRANSMIT_STATE``. Once spoiled, the flit buffer
       offers its beats whether or not a flit is complete. The message state and the port
       register's valid bit are voted.
     - ``test_packer_upset`` (``skid_last_flipped``, ``skid_dwords_flipped``,
       ``skid_dwords_cleared_flipped``, ``skid_aborted_flipped``, ``skid_slot_flipped``,
       ``skid_count_flipped``, ``port_keep_flipped``, ``port_last_flipped``,
       ``port_slot_flipped``, ``port_session_end_flipped`` and ``plan_close_at_end_flipped``,
       which all fail on the earlier packer, and ``beat_valid_copy_flipped``,
       ``in_message_copy_flipped``, ``draining_copy_flipped`` and ``beat_count_copy_flipped``)

Independent message-port clocks
-------------------------------

The plan for independent message-port clocks (:doc:`port_clocks`) was reviewed in the same way
before any of it was built. A test named as planned is not written yet. Rows P8 to P16 come from
a second review, of the plan as revised for this release's output FIFOs, reset tree and figures.
Each of them changed the plan, as its fix says. Rows P17 to P28 come from a third review, of the
plan as revised while the crossings were built (the ingress port register, the egress rules for a
port reset after a flush, the random synchronizer delay and the crossing FIFO proof). Their
fixes are open unless the row gives one. Rows from P29 on are rules that the build of the flush
and the crossings took from counterexamples, each a failing case of the plan as first written,
and the single upsets that the plan's reading of every crossing flop found getting past a check.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P1
     - An output port is reset in mid-message and a core reset follows before the message's
       last beat reaches the port. The drop never ends, so the first message of the next
       session is dropped in its place, or the cut message is never counted. On the input side
       a port reset during the drain owed after a core reset discards the source's first new
       message.
     - high
     - An output port reset counts the cut message at once and a flush ends any drop in
       progress. The input drain starts when the flush is done, and a port reset ends it.
     - planned: ``m_axis_port_reset_then_core_reset``,
       ``s_axis_core_reset_then_port_reset_before_drain``
   * - P2
     - A port clock starts only after ``rst_n`` rises. The core takes a power-on acknowledge as
       real and reads through a power-on write pointer.
     - high
     - Two-bit Gray flush phases with a start flag, a minimum reset length on ``rst_n`` and on
       each port reset, and a port that holds its crossing logic while its reset is low.
     - ``make model`` runs ``port_flush_late_in`` and ``port_flush_late_out``, planned
       power-on run with a late port clock
   * - P3
     - After a core reset the core compares the port's drop count, which the core reset does not
       clear, with its own zeroed copy and counts drops that did not happen.
     - medium
     - The port zeroes its count in every flush cycle and the core ignores the count while a
       flush is pending.
     - ``make model`` ``port_flush_out``, planned core reset alone with ``EGRESS_DROPS`` nonzero
   * - P4
     - Four ports at 40 MHz with 512-byte messages. The crossing round trip delays the later
       beats, so a message takes 19 to 23 core cycles against the 17.7 the link needs.
     - medium
     - The throughput target is claimed from 60 MHz with 8-entry FIFOs.
     - planned: ratios run at 60, 80 and 160 MHz
   * - P5
     - ``m_axisN_tvalid`` comes straight from a flop, so a sink that holds ``tready`` high
       takes a beat in the first cycle of its port reset.
     - low
     - ``tvalid`` and ``tready`` are gated with their port reset, which gets a 20% input delay.
     - planned: each port reset alone with ``tready`` held high
   * - P6
     - The 60 MHz claim fails when one class carries most of the bytes (40% of the bytes at
       68-byte messages needs 0.508 beats per core cycle at 40 MHz).
     - low
     - The plan states the share each class may have at each port clock.
     - planned: ratios run with a 40/20/20/20 mix
   * - P7
     - A message already aborted at ingress and then cut by a port reset is counted twice.
     - low
     - Each message is counted at most once.
     - planned: resets-that-overlap run
   * - P8
     - An output port reset during a flush lets the tail of a message out as a whole message. The
       sink of ``m_axis1`` has taken row 40 of a 2-row message and holds ``tready`` low with row
       41 (TLAST) offered. ``rst_n`` falls, and the flush keeps row 41 because it is offered. Before
       the flush is done, ``m_axis1_rst_n`` is low for two cycles and the sink forgets row 40. The
       port side is not running, so the reset counts nothing and starts no drop, and its crossing
       logic holds. In the first cycle after the reset the held valid flag offers row 41, the
       flush keeps it because it is now offered, and the sink takes it as a one-row message.
     - high
     - A port reset ends the duty to hold an offered beat. In every cycle of a port reset in which
       the port side sees a flush pending, it clears the output register's valid flag and a
       closing beat owed, and counts nothing. The flags behind ``tready`` and ``tvalid`` are
       computed low in such cycles. Plan changed in Resets, Port resets and Core reset, and case 25
       added.
     - planned: ``m_axis_core_reset_then_port_reset_held_last`` in the resets-that-overlap run,
       and the checker's assertion that a port whose reset ends during a flush takes and offers
       nothing until the flush is done
   * - P9
     - An input port reset during a flush leaves the drain owed to the core reset, which then
       discards the source's first new message uncounted. ``s_axis2`` has taken beats 0 to 2 of an
       8-beat message when ``rst_n`` falls. During the flush ``s_axis2_rst_n`` is low for four
       cycles and the source starts a new message. The plan cleared nothing on an input port reset
       and ended only a drain already running, so the drain starts when the flush is done and
       discards the new message up to its TLAST. No counter sees it.
     - high
     - An input port reset clears the source's open flag, and with it a drain owed or running.
       Plan changed in Resets, Port resets and Core reset, and case 26 added.
     - planned: ``s_axis_core_reset_then_port_reset_during_flush`` in the resets-that-overlap run
   * - P10
     - At power-on, a valid flag held through the port reset, as the plan's hold rule reads, is
       high with the output register's power-on contents in the first cycle after the reset, and
       because the beat is then offered, the flush keeps it for the sink. Computing
       the flags during the reset instead leaves no margin. After three cycles of a late port
       clock the last reset cycle reads the second synchronizer stage, which the simulation and
       proof models of ``um_sync`` (first stage one cycle late) can leave at its power-on value.
     - medium
     - The flags are computed low in every reset cycle that sees a flush pending (as for P8), and
       a port reset at power-on lasts at least four cycles of its clock. Plan changed in Flush
       protocol, Ports and registers, the formal set-up and cases 17 and 18.
     - planned: power-on run with ``m_axis_power_on_valid_set`` (valid flag and data forced to
       ones at power-on), late and early port clocks, ``UM_SYNC_RANDOM_DELAY`` on
   * - P11
     - Under the plan's own synchronizer model (a changed input taken one destination cycle late,
       used in simulation and in the proofs), a port slower than ``clk`` can see ``G`` before the
       zeroed write pointer it vouches for. ``m_axis3`` at 40 MHz, core write pointer 3 in bank 0
       before the flush. The core zeroes the pointer, sets ``G`` one core cycle (12.5 ns) later,
       and the pointer's first stage takes its change one port cycle (25 ns) late. The port sees
       ``G = D = R`` with the old pointer and moves three rows of the old session. The proof's
       no-empty-read property fails.
     - medium
     - The port side runs from the second cycle in which it sees ``G = D = R`` and ``S`` clear,
       which covers one late cycle. Real synchronizers need no more than the plan had. Plan
       changed in The crossing FIFO (``port_run``), Flush protocol step 4, and case 27 added.
     - planned: ``m_axis_flush_slow_port_banks_full`` at 40 MHz with ``UM_SYNC_RANDOM_DELAY``, the
       crossing proof with the late first stage at a port clock slower than ``clk``
   * - P12
     - The share rule (79% of 68-byte traffic on one class from 80 MHz) counts only the packer's
       limit. The egress banks hold 8 rows, and a slot is reused only after the port's read step
       has crossed to the core, the RAM has been read and the row landed two cycles later, and
       the write step has crossed back. Stepping that loop edge by edge for one class gives 0.89
       rows per core cycle at 80 MHz in the worst phase and 0.74 on average with every change
       late, where 79% needs 1.0. The class's receive RAM fills and credit holds the far end back.
     - medium
     - The plan states the output side's rows per core cycle and claims the lower share of the
       two sides (51% at 60 MHz, 58% at 80, 63% at 100, 73% at 160 MHz). Banks of 8 rows would
       keep 79% at 2,368 flops per class. Plan changed in Throughput at x4.
     - planned: ``ratios_output_share`` (class 0 at the output table's share at 80 MHz)
   * - P13
     - The 4-bit TKEEP code must be formed on the port side from ``s_axisN_tkeep`` after its 2.5 ns
       input delay, through a count of kept bytes. A prototype of the write side synthesized with
       the flow's ABC script on the slow-corner library misses 6.25 ns by 0.63 ns without wires.
     - medium
     - The ingress FIFO carries TKEEP as it is (307-bit entries, 2,456 bits per FIFO, 896 flops
       more in all) and the packer checks it as today. The same prototype then meets 6.25 ns with
       1.6 ns to spare. Plan changed in The crossing FIFO, Port resets (abort beat), Flops, What
       changes and Verification.
     - ``make synth`` at 160 MHz port clocks, and the layout of ``um_port_crossings`` (P14)
   * - P14
     - No run times the crossings' port side with wires. ``make pnr`` lays out the eleven units
       one by one, and the crossings sit directly in ``um_link``. The port paths are also the
       tight ones. In this release's whole-instance placement the output stage's flops reached
       ``m_axisN_tvalid`` in 4.5 to 5.2 ns, against the 3.4 ns that a 160 MHz port leaves after
       its 40% output delay and the clock uncertainty. The plan's SDC also gave the port clocks
       no uncertainty.
     - medium
     - The eight crossings sit in ``um_port_crossings``, a unit of its own for synthesis and
       ``make pnr``, with the port side placed at its pins, and the port clocks take the
       uncertainty of ``clk``. Plan changed in Constraints and What changes.
     - planned: ``make pnr UM_PNR_UNITS=um_port_crossings`` at 160 MHz port clocks
   * - P15
     - ``PORT_STATUS`` read in cycle ``k + 3`` after a core reset reads zero, not the
       ``0x000000FF`` the plan states, because the registers' input stage is reset to zero in
       cycle ``k + 2``. Software that waits for the flushes sees them done.
     - low
     - The stage's eight flush bits reset to one, and the register's reset value is
       ``0x000000FF``. Plan changed in Ports and registers.
     - planned: ``port_status_after_short_reset`` in the core-reset-alone run
   * - P16
     - The plan counted the core reset's closing bound, and the checkers' window, from "the third
       ``clk`` edge at which ``rst_n`` is low", which does not exist for the one- and two-cycle
       core resets that the plan allows after power-on. A checker written to that wording has no
       start for them, so the one-cycle resets at 160 MHz go unchecked against the bound.
     - low
     - The bound is counted from the reset edge, the second ``clk`` edge after the first one at
       which ``rst_n`` is low, whatever the reset's length. Plan changed in Core reset, the
       Resets table, the power-on rule, Ports and registers and Verification.
     - planned: one-cycle resets at 160 MHz in the resets-that-overlap run, with the checker
       counting from the reset edge
   * - P17
     - A beat waiting in the ingress port register at a port reset is written behind the marker.
       In case 1 beat 1 is taken at the edge before the reset and sits in the port register,
       which would write it into the FIFO in the next cycle, but the crossing logic holds during
       the reset. In the first cycle after the reset the FIFO has room, so Port resets writes the
       marker there, and beat 1 follows it. The core side hands over beat 0 and the abort beat,
       and the packer counts the abort. Beat 1 then opens a new message, the source's next
       message is appended to it, and the far end delivers the two as one message. If the reset
       cleared the register instead, case 2 would lose its TLAST beat and join that message to
       the next one. The plan does not say that the register's beat is written ahead of the
       marker. With a ninth beat in the register, case 3's marker also waits for a second read,
       not for one.
     - high
     - The design was right and the plan was silent. The crossing logic holds during a port
       reset, so a beat taken at the edge before it stays in the port register and is written into
       the FIFO first, and the marker enters the register as that beat leaves it. With a ninth beat
       held the marker needs two reads before ``tready`` rises. Plan changed in Port resets, The
       ingress crossing and cases 1 to 3.
     - ``test_ingress_crossing`` ``case_01_open_beat_in_register``,
       ``case_02_last_beat_in_register``, ``case_03_open_beat_in_register_fifo_full`` and
       ``case_03_last_beat_in_register_fifo_full`` at 40, 80 and 160 MHz (the register's valid flag
       checked set at the reset, the order of the beats and the abort beat, the reads before the
       first take, and the next message whole), the earlier ``case_01`` to ``case_03``,
       ``test_ingress_crossing_rtl`` ``port_reset_at_each_beat_40`` and ``_160``
   * - P18
     - Neither a flush nor power-on clears the ingress port register, because ``port_zero``
       zeroes only the pointers, drop count and stop flag. ``s_axis1`` at 80 MHz has a source
       that offers a beat in every cycle when ``rst_n`` falls. In the cycle in which the port
       side first sees the flush, ``tready`` still carries the flag computed a cycle earlier, so
       beat 5 of a 12-beat message is taken into the port register, and data is stopped from
       then on. After the flush the register writes beat 5 into the emptied FIFO, and the drain
       discards beats 6 to 11. Beat 5 then heads the source's first message of the new session,
       and the far end delivers the two joined. Had beat 5 carried TLAST, no drain would follow
       and the tail beat would be delivered as a message of its own. At power-on the register's
       valid flag and contents hold any value, the port reset only holds the crossing, and the
       same write sends them after the first flush. Case 5 ("beats that go with the flush")
       holds for the FIFO only.
     - high
     - The design was right and the plan was silent. ``port_zero`` also clears the port
       register's valid flag and a marker owed and sets the drain flag from the source flag, so a
       beat taken in the first flush cycle goes with the flush and its message is drained. At
       power-on the first cycle after the port reset is a flush cycle, so the register's power-on
       contents never reach the FIFO. Plan changed in The crossing FIFO (``port_zero``), The ingress
       crossing, case 5, and case 29 added.
     - ``test_ingress_crossing`` ``case_29_core_reset_source_never_waits`` at 40, 80 and 160 MHz
       (eight core resets with a source that never waits, a take in a ``port_zero`` cycle seen, the
       next message whole), ``power_on_register_ones`` (register and port flags forced to
       ones, port clock running from power-on) and ``late_port_clock``
   * - P19
     - The nine-beat rule of Ports and registers does not follow from the ready rule as
       written (the free count the port side sees, less this cycle's write). With it the port
       register takes a beat only when the FIFO has room for that beat, so the crossing holds
       nine only while the source offers in every cycle. The packer waits for credit, and the
       source of ``s_axis0`` at 80 MHz offers beats 0 to 7 back to back and then pauses for one
       cycle. Beat 7 enters the register while the port sees two entries free, and the flag
       stays high. In the pause the register writes beat 7, the FIFO is full and the flag is
       computed as 1 - 1 = 0. From then on the register is empty, the free count is zero and
       ``tready`` stays low with eight beats held.
     - medium
     - The design was right and the plan's words were not. The ready rule also counts a register
       that will be empty at the next edge as room, so the crossing holds nine beats whatever the
       source's pauses. Plan changed in The ingress crossing and Ports and registers, and case 28
       added.
     - ``test_ingress_crossing`` ``case_28_ninth_beat_after_pause`` (pauses of 1 to 3 cycles before
       beats 6 to 9, at 40, 80 and 160 MHz) and ``test_ingress_crossing_rtl``
       ``ninth_beat_after_source_pause_80`` and ``_160``. On a copy with the rule as the plan
       worded it, all three hold eight beats and fail.
   * - P20
     - The long-message count was not stepped again with the port register. The text still has
       the FIFO and the 3-beat queue full and 5 beats left to write, where 12 are now held and 4
       remain. Under the written ready rule the register delays every beat after its first by
       one port cycle on its way into the FIFO. We stepped the loop edge by edge (two-flop
       synchronizers, 64 phases, 1.25 ns into the first stage, the packer side as 3 beats taking
       one per core cycle). Without the register this gives 19 to 21 cycles at 40 MHz, 16 to 17
       at 50 and 16 at 56 and 60 MHz, and 17.0 on average at 60 MHz with every change late,
       close to the plan's table. With the register it gives 20 to 22 at 40 MHz, 17 to 18 at 50,
       16 to 17 at 56 and still 16 at 60 MHz, but 17 to 19 and 18.0 on average at 60 MHz with
       every change late (17.8 to 18.6 for 0.1 to 5 ns of path), above the 17.7 that the link
       needs. The claim from 60 MHz then fails in the table's own worst-case column. A flag that
       also counts an empty register as room gives the figures without the register.
     - medium
     - Plan only. The register already counts as room when empty, and stepping the RTL's rules
       gives the same counts with and without it. Stepped again with 1.25 ns of path and 64
       phases, a 512-byte message takes 21 to 23 cycles at 40 MHz, 16 to 17 at 60 MHz with plain
       synchronizers and 18 to 20 (mean 19.0) at 60 MHz with every change late, so the claim from
       60 MHz does not hold for messages of 385 to 512 bytes. With every change late the mean is
       17.7 at 68 MHz, and every phase is within 17.7 from 74 MHz. With 5 ns of path the mean
       needs 74 MHz. The target is now claimed from 68 MHz, and from 60 MHz up to 384 bytes. No
       mend fits the fixed port list and the flop limit, because ``tready`` must come from a voted
       flag and a 16-entry FIFO exceeds 4,096 bits. The plan's earlier table was also below what
       the same script gives without the register. Plan changed in Throughput at x4, The crossing
       FIFO and Verification (ratios).
     - ``test_ingress_crossing_long_message`` (``long_message`` at 40, 50, 60, 68 and 80 MHz, 24
       messages each under ``UM_SYNC_RANDOM_DELAY``, every count within the table's range). Planned:
       the ratios run's throughput at 60 and 68 MHz
   * - P21
     - The latency line counts the first synchronizer stage twice. Today the packer's port
       register takes a beat at the edge of its handshake. Now the port register takes it there
       and writes it into the FIFO one port cycle later. The first core edge after that write,
       at most one core cycle later, loads the first stage, the next edge the second, and the one
       after that loads the packer's port register straight from the FIFO head. That is one port
       cycle and just over 2 to 3 core cycles, or 4 with a first stage one cycle late, not 3 to
       4. The egress line counts in the same way. A row reaches ``m_axisN_tvalid`` 2 to 3 port
       cycles after it lands (75 ns at 40 MHz plus the path into the first stage), and 100 ns
       only with a late first stage.
     - medium
     - Plan only. Both latency lines now count one port cycle and just over 2 to 3 core cycles
       (4 with a late first stage) for a beat, and just over 2 to 3 port cycles (4 with a late
       first stage) for a row. Plan changed in Latency.
     - ``test_ingress_crossing_delay`` and ``test_ingress_crossing_delay_plain`` (``latency`` at 40,
       80 and 160 MHz, with and without ``UM_SYNC_RANDOM_DELAY``). Planned: the egress latency in
       the egress crossing's unit test
   * - P22
     - Flush protocol step 3 can move ``G`` by two Gray steps in one cycle, against the rule that
       phases move one step at a time. In case 9 the port side has answered a flush (``D = R =
       01``, ``G = 00``), and the second core reset comes in the cycle in which the core side
       first sees that ``D``, before it sets ``G``. While ``S`` is set ``R`` equals the ``D``
       the core side sees, so it steps to ``11``. The port side answers with ``D = 11``, and one
       cycle after its zero the core side sets ``G = R``, from ``00`` to ``11``. A first stage
       on the port side can then take ``01`` or ``10``, values that ``G`` never held. Neither
       equals ``R``, so no run starts early, but the flush's Murphi model delivers phases whole
       and leaves this rule to the checkers. The checkers do not see it either. ``R``, ``G`` and
       ``D`` move only in flush cycles, and the one-bit rule is asserted outside flush cycles,
       so it never checks a phase.
     - medium
     - Built. ``G`` takes one Gray step per cycle from the cycle after the core side's first zero
       until it equals ``R``, so it never moves two steps at once, and the one-step rule for
       phases is asserted in every cycle, flush cycles included. Plan changed in Flush protocol
       (step 3 and its reasons) and Verification.
     - The flush checker's ``a_request_one_step``, ``a_grant_one_step`` and ``a_done_one_step``
       in every run that binds it, among them ``test_port_flush`` and ``test_port_flush_fifo``,
       and their twins in ``order_bmc`` and ``order_run_bmc``. On a copy in which ``G`` jumps to
       ``R`` only ``a_grant_one_step`` fails. ``core_reset_in_release`` resets the core side again
       right after its zero, while ``G`` steps and while the port side waits for its second view,
       at 40, 80 and 160 MHz. Planned: case 9 with the
       second reset in the cycle in which the core side first sees the answer
   * - P23
     - Proof of the crossing FIFO assumes that the core side moves only once the port side runs,
       and leaves it to the flush's model that the phases give that order. They do not. By
       Flush protocol steps 3 and 4 the core side runs from the cycle after it sets ``G = R``,
       and the port side only from the second cycle in which it sees ``G`` through its two
       stages. With ``m_axis3`` at 40 MHz the port side runs 75 to 100 ns after ``G`` is set,
       and in that time the core side can land rows of the new session in both banks. The egress
       proof never sees a write before its reader runs, so it does not cover the order the
       design has. We found no fault in that order by hand, because the port side's read
       pointer stays at zero until it runs.
     - medium
     - Plan only, and the proof is open. Flush protocol now says that the core side may run again
       before the port side, so that the egress core side may write rows while the port side
       waits for its second view of ``G``. Proof of the crossing FIFO and Verification no longer
       claim the FIFO's k-induction for that order.
     - ``test_port_flush_fifo`` (``test_port_flush_egress`` and ``test_port_flush_ingress``,
       ``port_40``, ``port_80`` and ``port_160``), in which the flush drives a FIFO of 4 entries
       under random core and port resets with ``UM_SYNC_RANDOM_DELAY`` and both checkers bound.
       An egress run fails unless its core side writes before the port side runs again, which it
       did for 69, 32 and 16 rows, and the FIFO's checker judges every read against the true
       occupancy. Simulation only. Planned: the egress proof with the core side free to write
       from its own run, before the port side runs
   * - P24
     - Two rules decide whether a marker becomes the abort beat. Port resets uses the last beat
       handed over (no TLAST), and The ingress crossing forms ``core_tvalid`` from the marker
       bit and the flag that the packer has a message open. They differ while the packer
       discards. In case 14 the packer has aborted a message on ``s_axis1`` for a middle beat's
       TKEEP and discards up to TLAST when the port reset cuts it. The last beat handed over had
       no TLAST, but if a discard does not count as an open message, the marker is dropped, the
       discard runs on through the source's next message, and that message is lost with no
       count. Case 13, a marker during a session-end drain, reads the same two ways.
     - low
     - The design was right and the plan's second rule was worded wrongly. ``core_tvalid`` uses the
       core side's own flag that the last beat handed over had no TLAST, which is the rule of Port
       resets, so a marker behind a discard is offered and ends it. Plan changed in The ingress
       crossing.
     - ``test_ingress_crossing`` ``case_13_marker_during_session_drain`` and
       ``case_14_port_reset_after_packer_abort`` (next message delivered whole),
       ``test_ingress_crossing_rtl`` ``marker_passes_while_session_is_down`` and
       ``port_reset_after_bad_keep_still_aborts``
   * - P25
     - A marker that a port reset makes owed during a flush is not covered by the rule that a
       marker owed when a flush starts is forgotten. In case 26 the source flag of ``s_axis2``
       is set when the flush starts, and its port reset during the flush finds it set, so a
       marker is owed. Once the flush is done the marker is written into the empty FIFO ahead
       of the new message, and the core side drops it, because the core reset cleared its
       record of the last beat. The marker drop that The ingress crossing calls never reached
       in the tests is therefore reached by case 26, and by every power-on whose source flag
       starts set. No data is lost, but the plan does not say that this marker is written.
     - low
     - The design was right and the plan was silent. Every flush cycle clears a marker owed, and
       a port reset once the port side has seen the flush owes none, because the flush cycle set
       the drain flag. No marker is written after a flush, and the drop stays a guard that only an
       upset reaches, now asserted. Plan changed in Port resets, The ingress crossing, Verification
       and case 26.
     - ``test_ingress_crossing`` ``case_26_port_reset_before_flush_seen`` (the marker owed, none
       written), ``case_26_port_reset_during_flush`` and ``power_on_register_ones``, and the
       checker's ``a_marker_never_dropped`` in every ingress run
   * - P26
     - The plan gives two accounts of the proofs. Verification says SymbiYosys proves
       ``um_async_fifo`` with ``um_port_flush``, with the clocks, the core reset and late port
       clocks free, that no data moves while a flush is pending and, as a bounded proof, that
       both sides run again, and that the safety properties hold again with one copy free for a
       cycle. Proof of the crossing FIFO says that ``make formal`` proves the FIFO alone with the
       flush reduced to an assumed order of its zero inputs, that the phases are left to the
       Murphi model, and that the upset proof is not built. It names no run-again property. A
       verifier cannot tell which proofs exist or which gaps belong in the known issues.
     - low
     - Plan only. Verification now says what is proved and leaves the runs to Proof of the
       crossing FIFO. ``um_async_fifo`` is proved alone by k-induction under an assumed order of
       its zero inputs, which is not claimed for the egress core side writing before the port
       side runs again (P23). ``um_port_flush`` has bounded proofs only, alone and with the FIFO,
       at the depths given there. No proof shows that both sides run again, and the upset proof
       is not built. The output table of The crossing FIFO, Resets, Ports and registers and cases
       17, 18 and 27 were made to agree with the flush as built.
     - ``make formal``'s task list read against Verification: ``async_fifo`` ``ingress``,
       ``egress``, ``ingress_cover`` and ``egress_cover``, and ``port_flush`` ``order_bmc``,
       ``order_run_bmc``, ``ingress_bmc`` and ``egress_bmc``
   * - P27
     - The marker's control parity bit can be read two ways. The marker is written "with zero
       data and zero parity", and the core side checks the control parity at the head, markers
       included. The marker's TKEEP (``0xFFFFFFFE``), TLAST and marker bit hold 33 ones, so with
       even parity its control bit is one, as the 16 data parity bits of zero data are zero. An
       entry written with all 17 parity bits at zero fails the head check, and every port reset
       that cuts a message then raises ``TRANSMIT_STATE``. The plan names neither the parity's
       sense nor the marker's control bit.
     - low
     - The design was right and the plan was silent. Both parities are even, and the marker's
       control parity bit is one with zero data parity. Plan changed in The crossing FIFO and The
       ingress crossing.
     - The checker's ``a_marker_parity`` and ``a_no_fault`` in every ingress run, among them
       ``test_ingress_crossing`` ``case_01``, and ``test_ingress_crossing_rtl``
       ``port_reset_at_each_beat_40`` and ``_160``, which also fail on ``core_fault``
   * - P28
     - The plan does not say whether the ingress port register's valid flag is voted. The Flops
       table counts the register as one 307-bit entry, and the upsets run does not list the flag.
       With one copy, an upset that sets it after the register has written beat 3 of a 5-beat
       message writes beat 3 again with its own good parities, and the far end delivers a 6-beat
       message. An upset that clears it loses the beat, and with it the message's TLAST if it
       was the last beat. Neither parity check can see a repeated or missing beat.
     - low
     - The design was right and the plan was silent. The valid flag sits with the port flags in
       the voted port state. Plan changed in The ingress crossing, Flops and Verification (upsets).
     - ``test_ingress_crossing_upsets`` ``port_register_valid_flipped`` (one copy set and cleared
       60 times at 40, 80 and 160 MHz, streams checked) and ``copies``
   * - P29
     - ``R`` stepped one cycle after the reset edge, as ``S`` was set. A port at 40 MHz may have a
       single edge while ``S`` is set at power-on, and its first stage may take ``S`` late there.
       The bounded proof of the flush found a port side that left a port reset of three edges
       after the reset edge with neither ``S`` nor the new ``R`` in view. It saw ``G = D = R`` in
       power-on values and ran on power-on pointers (``a_port_moves_in_run`` at step 10 of
       ``order_bmc``).
     - high
     - Built. ``R`` takes its step at the reset edge itself, and at every later core edge in
       reset, whenever it equals ``G``. From the third port edge after the reset edge the port
       side then sees ``S`` set or the stepped ``R``, whatever its synchronizers held at
       power-on. Plan changed in Flush protocol (step 1 and the power-on rule).
     - ``order_bmc`` in ``make formal`` (``a_port_moves_in_run``), which fails at step 10 on a
       copy in which ``R`` steps one cycle after the reset edge. ``test_port_flush`` passes on
       that copy, so only the proof covers this rule
   * - P30
     - A side that acts on its first view of the other side's phase can use a pointer that has
       not crossed yet. P11 gave the port side a second view of ``G = D = R``, and the core side
       needs one of ``D = R`` too. The port side launches ``D`` one cycle after its first zero,
       and a port faster than ``clk`` can show the core side that ``D`` one core cycle before its
       zeroed pointer. A core side that zeroed on its first view zeroed at the third core edge
       after the port side's zero (``a_core_zero_settled``), and a port side that ran on its
       first view moved at the third port edge after the core side's zero
       (``a_port_run_settled``).
     - medium
     - Built. Each side acts on its second view in a row. The core side zeroes from the second
       cycle in a row in which it sees ``D = R`` with ``S`` clear, and the port side runs from
       the second cycle in a row in which it sees ``G = D = R`` with ``S`` clear. The core side's
       zero then comes at the fourth core edge after the port side's last change or later, and
       the port side's first move at the fourth port edge after the core side's zero or later,
       which is the order that the FIFO's proof assumes. A single view in which the
       synchronizers took ``S``, ``R`` and ``G`` a cycle apart cannot start a run either. Plan
       changed in The crossing FIFO (``core_zero``, ``port_run``) and Flush protocol steps 3 and
       4.
     - The flush checker's ``a_core_zero_settled`` and ``a_port_run_settled`` in every run of
       ``test_port_flush``, and their twins in ``order_bmc`` and ``order_run_bmc``. On a copy
       that zeroes on the first view ``test_port_flush`` fails ``a_core_zero_settled``, and on
       one that runs on the first view it fails ``a_port_run_settled``
   * - P31
     - A port side that ignores ``S`` runs before the core side has zeroed. With ``R`` three Gray
       steps ahead of ``G``, from power-on values or after core resets that each come once the
       core side has seen the answer to the last, a step of ``R`` lands on ``G`` for one cycle.
       The port side steps ``D`` to that ``R``, sees ``G = D = R`` and writes against a read
       pointer that the core side has not zeroed. The flush's Murphi model found this after
       25,929 states (ingress, port clock running).
     - medium
     - Built. ``S`` stays in the protocol. The port side zeroes while it sees ``S``, ``D`` does not
       step while it sees ``S``, and ``S`` clears only in the first cycle after the reset in which
       ``R`` differs from both ``G`` and the ``D`` that the core side sees. Up to 160 MHz a copy
       without ``S`` passed the unit test, but nothing shows that it always would, and ``S`` keeps
       the rule from resting on the clock ratio. Plan changed in Flush protocol (steps 1 and 2 and
       their reasons).
     - ``make model`` (``port_flush_in``, ``port_flush_out``, ``port_flush_late_in`` and
       ``port_flush_late_out``), and ``test_port_flush`` ``request_through_grant`` (``R`` three
       steps ahead of ``G`` at power-on, resets of 6, 10 and 16 cycles, ports at 320, 160 and 80
       MHz) with ``a_port_moves_in_run``. On a copy that ignores ``S`` the unit test fails only
       at 320 MHz, above the port clock range
   * - P32
     - An output port reset while the closing beat after a flush is owed let the beat held
       through the flush out. A 4-beat message on ``m_axis1`` has had beat 0 taken when ``rst_n``
       falls, and beat 1 stays offered through the flush. ``m_axis1_rst_n`` then goes low before
       the sink takes beat 1, and the sink forgets beat 0. Beat 1, offered after the reset,
       starts a message that no closing beat ends, and the next session's first message is joined
       to it. A first beat of the next message held through the flush, and a closing beat already
       offered, go the same way.
     - high
     - Built. A port reset while the closing beat is owed or offered clears the output register's
       valid flag together with the closing beat and counts nothing, because the held beat
       belongs to a message that the core reset cut. Plan changed in Port resets and Core reset.
     - ``test_egress_crossing`` ``port_reset_closing_owed`` at 40, 80 and 160 MHz (a middle beat
       held with the closing beat owed, the closing beat offered, and a first beat of the next
       message held, each cut by a two-cycle port reset, with no beat of the old session offered
       after it, no drop counted and no closing beat)
   * - P33
     - A data bit of the ingress port register or FIFO flips. The crossing carries the parity
       formed at the port to ``core_parity``, but ``um_packer_ingress`` has no input for it yet
       and forms the parity again from ``core_tdata``. The flipped bit reaches the sequencer with
       parity that matches it, and the far end delivers it with a good CRC. On the crossing's
       unit testbench bit 77 of a middle beat, flipped in the port register at 80 MHz, reaches
       the head of the packer's queue with parity formed from the flipped data.
     - high
     - open
     - ``test_crossing_upsets`` ``ingress_data_bit_at_packer``, a strict expected failure until
       the packer's port register takes ``core_parity`` with the beat, as What changes in
       :doc:`port_clocks` plans for ``um_packer_ingress``. ``ingress_data_bit`` checks that the beat leaves the crossing
       with the parity formed at the port and no ``core_fault``
   * - P34
     - An upset of the ingress FIFO head's TLAST or marker bit that lands late in the core cycle in
       which the packer takes the beat reaches the packer's port register, the message open
       copies and the read pointer copies through the head select (2.38 ns into the packer's
       slots by the synthesis estimate) before the control parity reaches ``core_fault``, whose
       path is not estimated. TLAST set on beat 4 of an 8-beat message splits the message in two
       with good parity. The marker bit set on the first beat of a 4-beat message drops that
       beat, and the packer sends the other three as a message. Neither raises a fault.
     - medium
     - open
     - ``test_crossing_upsets`` ``ingress_tlast_in_take_window`` and
       ``ingress_marker_in_take_window``, strict expected failures that hold the check at its
       settled value for the cycle of the flip. ``ingress_tlast_in_take_cycle`` and
       ``ingress_marker_in_take_cycle`` flip the same bits between edges, where ``core_fault``
       must follow
   * - P35
     - An upset of the egress bank head that lands late in the port cycle of its move reaches the
       output register through the select and the correcting XOR (about 1.9 ns) before the
       syndrome and equality check (about 4.7 ns) holds the move, and all three copies take it.
       Bit 77 of the row behind the offered beat, flipped in the port cycle in which the sink
       takes that beat, is offered as a wrong row with no fatal cause.
     - medium
     - open
     - ``test_crossing_upsets`` ``egress_row_bit_in_move_window``, a strict expected failure that
       holds the check at its settled value for the cycle of the flip and runs without the egress
       crossing's checker. ``test_egress_crossing`` ``upset_bank_bit`` flips the bit between edges
   * - P36
     - An upset of the egress bank head's TLAST that lands late in the port cycle of a drop read
       reaches the drop flag through the select and the metadata correction before the equality
       check holds the read. A port reset cuts an 8-row message after three beats. TLAST set on
       the first row that the drop reads ends the drop early and offers the cut message's tail
       as a message. TLAST cleared on the message's last row lets the drop run on past it and
       drop the next message uncounted.
     - medium
     - open
     - ``test_crossing_upsets`` ``egress_last_in_drop_window`` and
       ``egress_last_row_in_drop_window``, strict expected failures that hold the check at its
       settled value for the cycle of the flip and run without the egress crossing's checker.
       ``egress_last_in_drop_cycle`` flips the first row's TLAST between edges, where the changed
       syndrome must hold the read for a cycle

Check bits in the RAMs
----------------------

The check bits in the three buffer RAMs (:doc:`specification`, Single upsets) answer the
failing cases below. The ECC wrappers are built and pass ``test_ram_ecc``, and the hold buffer
(E1), the retry buffer (E2) and the receive message buffer (E3) use them.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - E1
     - A bit of a held flit flips in the hold buffer RAM after the flit passed its CRC check.
       The flit is released with the flipped bit and its message is delivered with it.
     - high
     - Built: ``um_ram_2p_ecc`` with one more macro and ``READ_STAGE = 1`` before the output
       queue. A single error is corrected. An uncorrectable beat is not released, the release
       stops, and the receive checker's cross-check raises ``RECEIVE_STATE``. The unpacker
       drops the flit that lost its tail (row 49).
     - ``test_hold_ecc`` (one bit in each group and two check bytes corrected, two bits of a
       group in beats 0, 3 and 7 stop the release, the same with the checkers bound, and
       ``RECEIVE_STATE`` raised with the receive checker), ``test_ram_ecc`` for the wrapper
   * - E2
     - A bit of a retry slot flips in the RAM (row 22). The replay runs through the CRC pipeline
       again, so the far end accepts the flipped bit and delivers it.
     - high
     - Built: the first CRC kept in the slot and sent with every replay, the slot's last word
       written whole once its CRC is known, and ``um_ram_1p_ecc`` with ``READ_STAGE = 1`` and
       one more macro. A single error per group is corrected on the replay read. A double error
       is replayed as read, fails the stored CRC at the far end and ends in ``REPLAY_STUCK``,
       so no new fatal cause is needed. The offer is shown to the sequencer once its first word
       is read, so beat 0 still follows a start in the next cycle.
     - ``test_retry_ecc`` (one bit in a header, in each of the eight groups of a word, in the
       stored CRC and in the check bits, all replays accepted and acknowledged without an
       escalation, and two bits of one group replayed as read until ``REPLAY_STUCK``),
       ``test_retry_integrity`` (one bit corrected and two bits rejected by the CRC, for data,
       stored CRC and sequence number), ``corners_retry_ram_upset`` at the top level,
       ``test_ram_ecc`` for the wrapper
   * - E3
     - A bit of a committed row flips in the receive message buffer RAM, and the row leaves its
       message port with it.
     - high
     - Built: ``um_ram_2p_ecc`` with ``READ_STAGE = 1`` and two more macros, flags taken per
       row, the metadata under a shortened code in its own slice, and an uncorrectable row held
       back from its port with ``RECEIVE_STATE``. The class's output stays stopped until
       ``rst_n``, so the message never ends at the port.
     - ``test_ram_upset`` (``single_flips_corrected``, ``double_flip_data``,
       ``double_flip_meta``), ``test_ram_ecc`` for the wrapper. Top
       ``failures_message_buffer_double_upset`` (the class stops in front of the row, the link
       fails again after each restart, and every class is intact after ``rst_n``)
