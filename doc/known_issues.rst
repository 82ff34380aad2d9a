Known issues
============

Each line below is a missed figure, a check that is weaker than the plan asks, a test that fails
and is kept as a known issue, a weakness found by probing, or a feature not built yet. Work may
land with them, but a release passes ``make pnr``, has all its features and has no known data
corruption or hang, so release 1.0 is not made and this is version 0.9. Ten of the eleven units
pass ``make pnr``, and the unpacker's layout misses the clock (Figures and physical design). Most
of the single upsets below end in a fatal cause instead of wrong data, but a few are still not
shown to be harmless, as their rows say.

Upsets
------

A reading of the RTL for tape-out forced single registers on copies of the design. The faults it
showed in the lane framing, the FEC decoder's framing, the lane lock, the transmit window, the
receive state, the retry RAM and ``N`` are fixed (:doc:`design_review`, rows 20 to 27 and 41
to 43), and so are the credit counters (row 31), the receive-side control registers that
could corrupt a flit or stop the link (rows 37 to 39 and 54), and the rest of the unpacker's
control state (row 40), which are now voted, and so are the link manager's session state
(rows 45 and 46), its commands, far state and input copies that reach other units, and the
registers unit's state, events, causes, pulses (row 51) and APB response (row 56). The
unpacker now stops on every receive-side fatal cause and drops a flit that lost its tail in the
hold buffer RAM (row 49), it keeps delivering acknowledged flits after the transmit-side causes
(row 59), and it checks the CRC of every released flit again before any of its messages can
leave (row 55), with its number, type and marks (row 62), while the parser's directory and plans
carry parity (row 63). The transmit data in front of the CRC carries parity (row 52), the packer's
framing state and the sequencer's taken report are voted, with parity on the flit buffer's plan
(row 57), and so are the sequencer's copies of the mode and width (row 58). A broken transmit
window no longer inflates ``RETRY_DISCARDED`` (row 60). The unpacker's data and the fields of
its word writes carry parity from the release check to the RAM write (row 61), and the receiver counts
the released flits that a receive-side stop cuts off in ``RECEIVE_DISCARDED`` (row 64), also
a passed flit that the walker still holds (row 79). The
received link control after the CRC check is voted, and so is ``E``, which the offered ACK is
computed from (row 67). The offer is kept once the receive state check fails, so a held mark set
above ``E`` no longer lets the far end free a flit that never arrived (row 80). The unpacker's
output FIFOs correct a single upset in a row and offer their beats from a voted stage
(:doc:`specification`, Output FIFOs). These remain.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - An upset of the sequencer's retrain copy, which flushes its output buffer while the mode
       stays FLITS, can leave a new flit that had not left behind newer ones. If the far end then
       NAKs it, its first transmission is a selective replay after flits with higher numbers, and
       ``FLITS_SENT`` never counts it. A unit probe showed this at x1 (flit 21 flushed, 22 to 29
       sent, 21 replayed and not counted). Only the statistic is wrong.
     - The sequencer counts a payload flit whose number is at or after the lowest number not yet
       sent in the session, which is exact while numbers first leave in order. Outside an upset
       a flush comes only with a retrain, after which the go-back sends the numbers in order.
   * - The unpacker's data parity sees one upset per 16-bit group. Two upsets in one group of
       the beat FIFO, window, staging rows or write queue, or two in the fields of one word
       write, reach a message port unseen.
     - Parity detects odd counts only. A group of 16 bits keeps the extra flops at 311 (see
       :doc:`specification`, Unpacker data parity).
   * - An upset of one of the unpacker's parity bits in the write path is a false stop. It
       raises ``RECEIVE_STATE`` and drops every commit after it, so the messages not yet
       committed in that session are lost without a count, as after a failed release check.
       ``test_data_parity`` shows the stop for a parity bit in each stage.
     - Parity cannot tell which bit flipped, so it cannot correct.
   * - The output stage takes the corrected head row of its ring through the decode. An upset of
       that row that lands in the last 3.3 ns or so before the edge at which the row moves can
       reach the stage on the data path before the correction does, and all three copies then
       take the flipped bit, which the port delivers. By the Liberty estimate of the
       specification, a data bit passes the 4:1 select and the correcting XOR in about 1.0 ns,
       and its correction follows about 3.3 ns later. When the ring is empty the stage takes the
       landing row straight from the RAM decode, which is the path of every row while the sink
       takes a beat in every cycle, so an upset of a data or metadata bit in the RAM's read stage
       that lands about 1 to 4.3 ns before the landing edge goes into all three copies
       uncorrected and the port delivers it, ``tlast`` and ``tkeep`` included. An upset of the
       read stage in the landing cycle reaches the new check bits of a ring row in the same way,
       and is then corrected when the row moves.
     - By reading the RTL, not tested, since the simulation flips bits between edges. Like the
       write queue's window below, it exists only if an upset can land at any time within the
       cycle, and only for a row in the cycle in which it moves. A stage whose copies each took
       a separately corrected row would need three decodes per class.
   * - The head of the hold buffer's output queue and the head of the unpacker's write queue
       pass their data from one check to the next within a cycle, as the output stage's head row
       above does.
       The walker forms the parity of each 16-bit group from the released beat through four XOR
       levels, in the cycle in which the release check's first CRC stage takes the beat through
       up to six. The write queue's head drives the RAM's data, address and mask and the commit
       pointer directly and the check-bit encoders through about five XOR levels, while the
       write check that gates the write and the commit takes five XOR levels and two OR levels.
       An upset of one of these flops that lands after the shorter path has settled and before
       the longer one has passes the old check with the flipped bit already under new parity or
       check bits, or writes a good word to a wrong address or takes a wrong committed end, and
       the message port delivers wrong data.
     - By reading the RTL and by logic depth, not timed and not tested, because the simulation
       flips bits between edges. Like the output stage's window above, it exists only if an upset
       can land at any time within the cycle. A voted register does not have it, because one copy
       cannot change the vote's output.
   * - The release check's count of released flits relies on the hold buffer releasing nothing
       between its own restart at the session end and the unpacker's restart a few cycles
       later. The hold buffer is empty then and the link must train again, so nothing can come,
       but no assertion checks it. Were it broken, every later flit of that session would fail
       with ``RECEIVE_STATE``.
     - Argued from the session rules. The unit tests release good flits out of place, with an
       idle header and with wrong marks (``test_release_check``), and the ``upsets_queue`` cases
       of ``test_upsets`` flip the marks in the hold buffer's output queue, but no test flips the
       number in the FEC decoder's result header or the hold buffer's slot choice. The three
       cases of ``test_failures``, with session restarts and ``rst_n``, pass with the check
       built, so the count followed the hold buffer there. In the 16 restarts of
       ``test_upsets`` the unpacker restarted in the cycle after the session end, so no beat
       could leave in between, and the test checks that none did.
       ``upsets_stale_slot_at_restart`` sets the valid bit of slot 0 in the cycle after the
       session end, when the slot still holds flit 0 of the old session, so the hold buffer
       releases it as the new session's first flit. Its number and CRC pass the release check,
       and only the receive state check stops it. B fails with ``RECEIVE_STATE`` before the link
       comes up, and nothing of the stale flit is delivered.
   * - A flipped ``first`` or ``last`` mark in the hold buffer's output queue fails a good flit.
       The link then fails with ``RECEIVE_STATE`` and the acknowledged messages of that flit and
       those behind it are lost. ``RECEIVE_DISCARDED`` counts the flits, not their messages.
     - The marks carry no data, but a wrong mark means that the hold buffer's framing can no
       longer be trusted, so the flit is failed rather than decoded. The four ``upsets_queue``
       cases of ``test_upsets`` clear ``first`` on beat 0 and ``last`` on beat 7 and set
       ``last`` on beat 0 and ``first`` on beat 7 of a held flit at the head of the queue. Each
       raises ``RECEIVE_STATE`` alone, delivers no message of that flit or a later one, counts
       the flits from it to the receiver model's ``E`` (5 or 6) and recovers after
       ``CTRL.RESTART``. The hold buffer's checker is held off from the upset to the restart,
       because it asserts the framing that the upset breaks.
   * - A flit that fails the release check fails the link with ``RECEIVE_STATE``. Its messages,
       and those of the flits released behind it, were acknowledged and are lost when software
       restarts the session. ``RECEIVE_DISCARDED`` counts those flits, but not their messages.
     - The flit cannot be NAKed once acknowledged (see the note below the table). No corrupted
       message is delivered, which ``test_release_check`` and
       ``corners_hold_output_upset_restart`` show, and the count matches the receiver model in
       the latter.
   * - Acknowledged flits that never leave the hold buffer are lost without a count. After a
       beat is lost in the hold buffer RAM, the flits held behind the cut flit are dropped with
       every slot, and a flit whose beat 0 was the lost one is not released at all.
     - ``RECEIVE_DISCARDED`` is counted where flits are released. The hold buffer would need a
       count of the slots it drops below ``E``, which has not been designed.
       ``corners_hold_ram_loss_restart`` reads 1, the cut flit only.
   * - An upset in the release check's own data flops (the CRC stages, the kept CRC field or the
       kept directory, the header and mark flags) or in the parser's parity bits and stage flag
       fails a good flit. The link then fails with ``RECEIVE_STATE`` and needs
       ``CTRL.RESTART``, and the messages of that flit and the flits already released behind it
       are lost. The flits are counted in ``RECEIVE_DISCARDED``.
     - A false failure loses data but never delivers bad data. These flops are not voted.
       ``upsets_release_check_crc_field`` flips a bit of the kept CRC field of a held flit
       between its beat 7 and the verdict. B fails with ``RECEIVE_STATE`` alone, delivers no
       message of that flit or a later one and counts the 6 flits from it to the receiver
       model's ``E``. No test flips the CRC stages, the kept directory, the header and mark flags
       or the parser's parity bits. By reading the RTL, a plan upset at the FIFO head in the very
       cycle of a session restart, with the plan of a flit that lost its tail still there, is
       reported after the restart and fails the new session in the same way.
   * - A session end counts in ``RETRY_DISCARDED`` every flit that the far receiver had not
       acknowledged, also one that it had accepted and whose ACK was still on its way or was
       never sent because the far side failed first. That flit's messages are delivered and
       counted, so the count can exceed the loss.
     - Found by reading the session rules for the transmit-side causes. The count is an upper
       bound, and no message is lost without a count. The transmitter cannot tell such a flit
       from a lost one.
   * - After upsets of two copies of ``A`` and two copies of ``N`` together, the count of flits
       held in the retry buffer can be wrong, and ``RETRY_DISCARDED`` then reads a value between
       0 and 64 that is not the number discarded.
     - By reading the RTL, not tested. The count follows the window's own moves, which are
       right while one of ``A`` and ``N`` is. The count itself has one copy, but it is used
       only while the window is broken. ``make synth`` of commits 835f8a2 and 22553ec had it.
   * - ``UM_TOP_SEED`` set in the calling environment overrides the seed that
       ``test_seeds.py`` keeps for each case, so a run such as ``UM_TOP_SEED=1002 python3 -m
       pytest dv/tests/top/test_seeds.py`` runs every kept case at 1002 and names it by its kept
       seed.
     - Found when the transmit-side cases were run at 1002 and ``pair_ber_1e4-1005`` passed with
       a selective share of 100%. The cocotb runner merges the calling environment over the
       test's own settings. Not changed, because the top-level runner is shared by every top
       test.
   * - The ECC RAM wrappers do not write a corrected word back. An upset stays until the word
       is rewritten, and a second one in the same 64-bit group before that is uncorrectable.
       Three or more upsets in one group can be miscorrected without a flag. The rows of the
       unpacker's output FIFO rings are not scrubbed either. A corrected upset stays in a row
       until the row moves into the output stage, and a second one in the same group before that
       stops the class.
     - Scrubbing would take a write on the RAM port after each corrected read, which has not
       been designed. The buffers rewrite every slot as their rings wrap, so a word that is read
       again is soon rewritten. A row waits in an output FIFO ring only while the row ahead of it
       is not taken, and writing the head back would put a third input on all 1,184 ring flops
       of a class (specification, Output FIFOs).
   * - The read stage of the hold buffer and of the receive message buffer holds the RAM's words
       ahead of the decode. An upset there in the cycle in which a word with a double error in
       one group lands makes three errors in that group, which the decode can miscorrect without
       a flag. In the receive message buffer the row is then written into the output FIFO with
       good check bits and offered. In the hold buffer the unpacker's release check fails the flit
       by its CRC. A single upset in the stage is corrected, and one on top of a single error in
       the RAM poisons the row (``test_data_parity``).
     - By reading the RTL, not tested. It takes two upsets in one group of a stored word and a
       third in the one cycle in which the stage holds it. Before the move, the receive message
       buffer voted the poison flag after the decode, which cost a path from the macros through
       the decode that did not meet the period in the layout.
   * - The ECC wrappers' decode timing is an estimate from the Liberty tables (corrected data about
       9.3 ns and the uncorrectable flag about 10.4 ns into the period at the slow corner). All
       three buffers read through the wrappers with ``READ_STAGE = 1``. The two-port wrapper of
       the hold buffer and of the receive message buffer registers the macros' words ahead of the
       decode, and the one-port wrapper of the retry buffer registers the decoded data. In the
       receive message buffer the decode, the new check bits of the decoded rows and the poison
       run from that register into the output FIFO rows (about 6.2 ns without wires by the
       estimate), which has not been through ``make synth`` or laid out. Of the three units with a wrapper
       only the hold buffer has been routed to the end.
     - ``make lint`` checks the wrappers inside ``rtl/um_link.f`` and from their own file list.
       All three wrappers were in the synthesis run of 10.19 mm2 that came before commit
       835f8a2, where the paths from the macros' outputs through the decode end at +4.120 ns
       (hold buffer), +4.203 ns (receive message buffer) and +4.799 ns (retry buffer) without
       wire delay. ``make synth`` of commit 22553ec also had the receive message buffer's
       parity after the decode, with no failing endpoint without wire delay. Both runs came
       before the hold buffer's read stage moved ahead of the decode, after which the hold
       buffer's placement proxy gave +6.237 ns from a macro's output to its register, and its
       layout on commit cb115bf passed every check of ``make pnr`` with +0.544 ns of setup
       slack at the slow corner (Figures and physical design). The unpacker's layout on commit
       ad5ddca, with the decode still in the macros' read cycle, ended at -1.97 ns after clock
       tree synthesis and stalled at -2.564 ns with 700 failing endpoints in the repair after
       global route, the worst at the voted poison flags behind the decode. That run was stopped
       there and is not an attempt. The read stage then moved ahead of the decode.
   * - After a row that the receive message buffer or an output FIFO cannot correct, its class's
       output stays stopped until ``rst_n``. The message that holds the row is left at the port without its
       last beat. ``RECEIVE_STATE`` is raised again after every restart, so the link fails again
       and only ``rst_n`` brings it back. The unit test shows the cause after a session end, and
       the top-level case ``failures_message_buffer_double_upset`` shows the return to failed
       after each of two restarts and the recovery after ``rst_n``. ``test_output_upset`` shows
       the same stop for two upsets in one code word of a ring row at each slot. A single upset
       does not stop a class.
     - The message ports have no poison or abort mark that would end the partial message, and
       rows of a new session would be appended to it at the sink. We stop the class instead, so
       no wrong data leaves it, which ``test_ram_upset`` and ``test_output_upset`` show.
   * - The hold buffer's tail register, which holds beat 7 of a flit read from the store and
       gives its directory, and its copy of the directory of the flit being written have one
       copy each. An upset there fails the release check of that flit, so the link fails with
       ``RECEIVE_STATE`` and loses acknowledged messages as in the release check rows above.
     - Both are data. The release check compares the directory with beat 7, and its CRC covers
       the tail's directory bytes and CRC field. ``upsets_tail_directory`` flips record 0 in the
       tail in the cycle in which beat 0 takes its directory from it, so the directory and beat 7
       agree and only the CRC differs, and ``upsets_tail_crc_field`` flips a bit of the CRC
       field. Both raise ``RECEIVE_STATE`` alone, deliver no message of the flit or a later one
       and count the flits (5 each). No test flips the copy of the directory of the flit being
       written.
   * - ``test_hold_upset[write_active_copy]`` and ``[read_landing_copy]`` also pass on a copy of
       the design whose vote is replaced by a plain register, so they show no harm from their
       upsets either way. ``read_landing_copy`` failed on that copy when it was added. The other
       15 cases of ``test_hold_upset`` fail on it on this version, and the single-copy cases of
       ``test_rx_control_upset`` and ``test_fec_decoder_upset`` failed on it when they were added.
     - By reading the RTL, an upset of ``write_active`` in mid-write only holds back the release
       of that flit until its last beat is written. It is voted with the write count because
       the two share a load. ``read_landing_copy`` now raises the landing flag while the read
       tag still holds its reset value, which pushes no beat and loads no tail. No case drops a
       landing or raises one behind a tag that pushes.
   * - The three copies of every ``um_vote_reg`` survive synthesis only through the reading
       step of ``make synth``, which turns the processes of the vote registers and the reset
       tree into flops and marks those keep. The slang front end drops the ``keep`` attribute
       of a process, and without that step synthesis merges the copies into one flop.
     - The step was checked on a small design with two vote registers of 4 and 2 bits read the
       same way (18 flops with it and 6 without). The synthesis run with 36 macros kept 47,517
       flops, against 44,345 before the vote registers, the stored CRC and the check bits, but
       its netlist was not checked vote by vote.
   * - The received link control is voted from V0 to the replay controller and the credit
       manager (row 67 of :doc:`design_review`), but upsets of two copies of one of those
       registers in one cycle are still acted on. The CRC fix-up's two 64-bit registers have one
       copy. An upset there fails a good flit, which costs a replay and drops the flit's link
       control like any bad flit, and passes a bad one only if it matches the CRC difference
       exactly.
     - ``upsets_crc_fixup`` flips a bit of the computed register as a good flit is judged in order.
       B counts one CRC error, A replays the flit once, and both streams arrive whole. The received
       register and a bad flit passed by a matching flip were not tested. ``make synth`` of commit
       22553ec had the 160 flops that the votes add and no failing endpoint without wire delay.
       The votes of ``E`` and of V0's valid flag
       drive wide nets (``E`` feeds the V1 arithmetic, the state check and the offered choice, and
       the valid flag loads the disposition), so each adds a gate in front of a buffer tree on V1's
       paths.
   * - On the transmit side, the NAK queue, the NAK marks and the pending go-back flag that the
       offered link control is chosen from have one copy. An upset can send a NAK that was not
       needed (one replay, or a NAK that the far end ignores and counts) or drop a queued one,
       which then waits for the NAK retry timer or the far end's replay timer.
     - Found by reading the path from the receiver rules to the sequencer's link-control bytes.
       No flit is acknowledged that was not received, and nothing is lost, so these were left
       single. ``E``, from which the ACK is computed, is voted.
   * - ``H`` and the held marks have one copy. An upset of one fails the link with
       ``RECEIVE_STATE``, and software must restart it. The flits not yet released are lost and
       counted in ``RECEIVE_DISCARDED`` and ``RETRY_DISCARDED``.
     - Voting the 32 held marks would put a vote in front of the search that moves ``E``, and
       neither that nor its synthesis run has been done. No flit is acknowledged that was not
       received, because the receive state check sees a wrong mark in the cycle in which the search
       uses it and the offered link control is kept from the next cycle on. This relies on the check
       never being skipped in a cycle in which a flit is judged. By reading the RTL that holds,
       because a retrain or session end stops the judging and a retrain's drop ends long before the
       link manager enables reception again. ``upsets_held_mark_slot_after_ack`` and
       ``upsets_held_mark_slot_before_ack`` set the mark of ``E + 1`` as flit ``E`` is judged, with
       B's next slot start three and one cycles later. Both flits carry the ACK of ``E - 1``, and A
       frees nothing that B did not release. The unit case ``held_mark_at_judge`` checks the offer
       in every cycle at x4, x2 and x1, so every slot phase is covered, and the top-level sweeps
       ``sweeps_held_mark_x4``, ``_x2`` and ``_x1`` require the same of every phase that they
       reach (:doc:`verification`, Top-level tests).
   * - Two upsets in one 64-bit group of a retry slot, or three that the decode miscorrects, are
       replayed as read and rejected at the far end on every replay, so the link fails with
       ``REPLAY_STUCK`` about four retrain periods later and software must restart it. The flits
       not yet acknowledged are lost and counted at the restart.
     - No corrupted flit is delivered, but the slot cannot be repaired, because the flit's only
       good copy was sent and rejected. One upset per group is corrected on every replay read
       (``test_retry_ecc``).
   * - The parity in front of the CRC pipeline only detects. An upset in the packer's skid slots
       or flit buffer, or in ``hold_data``, fails the link with ``TRANSMIT_STATE``, and the
       flits not yet acknowledged are lost. An upset of a parity bit, of the sequencer's
       ``parity_fault`` flag or of the CRC pipeline's ``partial_poison`` flag does the same (the
       last through ``REPLAY_STUCK``) although the data was good. Two flipped bits in one
       16-bit group are not seen.
     - Correcting the beat would need check bits per group and a corrector in front of the
       CRC. A ``hold_data`` upset leaves a good copy in the retry slot, but its stored CRC is
       spoiled, because the true CRC cannot be computed from the corrupted beat.
   * - The flit buffer's window registers (``first_data_q``, ``second_data_q``) and a patched
       record's parity update are covered by the parity by reading the RTL, but have no upset
       case in ``test_tx_parity``.
     - Their parity is captured with them from the skid slots, and the patch changes the
       record's bit by the change of its class.
   * - A failing plan parity in the packer's flit buffer spoils every packer flit after it until
       the session ends, not only the flits that the plan touched. An upset of one of the
       ten plan parity bits or of the sticky flag fails the link with ``TRANSMIT_STATE``
       although the data was good. Two flipped bits in one parity group of the plan are not
       seen, and nor are upsets of two copies of one voted packer register in one cycle.
     - The plan may have written into either buffer, so we spoil everything that leaves after
       it. The link fails with ``TRANSMIT_STATE`` anyway.
   * - The framing parity of the packer's port register and skid entries only detects. An upset
       of a framing field, a slot or one of these parity bits spoils every later packer beat
       and fails the link with ``TRANSMIT_STATE``, also when the data was good, and the flits
       not yet acknowledged are lost. After the spoil flag is set the packer sends flits that
       are only partly written, which take sequence numbers before the far end rejects them;
       this was run in the packer's unit tests only, not at the top level. ``source_open_q``
       keeps one copy, and by reading the RTL its upset lets a first beat in without its 16-row
       credit check, which the far end's ``BEYOND_CREDIT`` catches, or holds a later beat until
       16 rows are free.
     - The fields live a few cycles, and a vote on the skid heads would sit on the paths into
       the arbiter's plan. Two flipped bits in one parity group, or two copies of one voted
       register in one cycle, are not seen.
   * - Three cases of ``test_packer_upset`` also pass on a copy of the design whose vote acts
       as a plain flop: ``segment_start_copy_flipped``, ``force_copy_flipped`` and
       ``force_class_copy_flipped``. The other 11 voted packer cases, the taken report case of
       ``test_sequencer`` and ``force_class_copy_flipped_while_forced`` fail on that copy.
     - By reading the RTL, the segment start only steers how the last dword of a segment is
       split off, and a flipped force flag either drops the forcing or waits for the forced
       class. A flipped forced class waits for a class that may have stopped sending, which the
       targeted case shows as a stall on that copy.
   * - The packer's vote registers and plan parity added 94 flops (70 in the arbiter, 14 for the
       flit buffer's plan valid bit and send state, 8 for the plan parity and its flag, 2 for
       the taken report), an AND-OR after each voted flop in front of the arbiter's plan logic
       and the flit buffer's beat select, and seven parity trees on the plan. The packer's second
       timing change replaced the seven trees by ten shorter ones and gave each quarter of the
       output beat voted copies of its own buffer and beat select. The flops have not been
       counted again since.
     - In ``make synth`` of commit 835f8a2 the block's worst path runs from a copy of the
       arbiter's voted write position into an ingress queue at +3.313 ns without wire delay.
       After placement on that commit the packer's worst paths ran from the arbiter's ``idle_q``
       into the ingress queues instead. They failed by up to -0.355 ns in the whole-instance
       placement, and the packer's own layout passed global route at +0.004 ns (``make pnr``,
       known issue below). The packer has been changed twice since for timing, and how that
       moved its paths is given in the whole-instance row below.
   * - The parity adds 525 flops (skid slots 192, flit buffer 315, sequencer 18), a
       16-input exclusive OR per group at the ingress, and a check from ``hold_data`` into the
       CRC pipeline's poison flag (16 parity trees of 16 bits, a compare and a 16-input OR).
     - ``make synth`` of commit 835f8a2 had the parity and no failing endpoint without wire
       delay. The packer's layout on that netlist passed global route, and the sequencer's on
       commit cb115bf passed every check of ``make pnr`` with the parity. The poison adds one
       exclusive OR level to the accumulator's next value.
   * - An upset of the sequencer's slot pace (``slot_shift``) has no test. By reading the RTL it
       mistimes one decision, and an early one overfills the output buffer, which empties itself.
     - The pace is taken again at every first beat. The other framing upsets of the sequencer
       are covered by ``test_tx_upset``.
   * - An upset of the stored CRC's register in the sequencer, of the retry buffer's waiting last
       word, or of its valid, CRC or age flags leaves one slot with a wrong CRC or a zero CRC.
       Its replays are rejected and the link ends in ``REPLAY_STUCK``.
     - The rejection is what keeps the data safe. The age limit of the waiting word (7 cycles)
       keeps a lost CRC from blocking the RAM port.
   * - The sequencer's copy of ``retrain`` keeps one flop. A false retrain costs one slot and
       may cut the flit on the lanes short, and a flushed new flit is replayed after the far end
       NAKs it. A flushed replay is not reported to the replay controller, so only a later NAK
       or the replay timer sends it again.
     - ``test_command_upset`` ran the false retrain at every cycle of a slot at x4, x2 and x1
       with idle flits only, and the lost pulse at four cycles of a slot. A flushed new or
       replayed flit was not run, at the unit or the top level.
   * - The votes of the sequencer's mode and width copies add 8 flops and an AND-OR of two
       levels in front of the boundary decision and the slot pace.
     - ``make synth`` of commit 835f8a2 has them, with no failing endpoint without wire delay
       and +7.457 ns on the sequencer's worst path. The sequencer's layout on commit 9dba897
       had them and reached -0.02 ns after global route on a port-to-port path, which the
       sequencer's timing changes of this version shorten. Its layout on commit cb115bf passed
       every check of ``make pnr`` with +0.700 ns of setup slack at the slow corner.
   * - The lane units' registered copy of the mode and lane set and the aligner's copy of its
       previous setup keep one copy. One wrong cycle of the lanes' copy at a slot start sends
       that flit as filler a slot late, or misstripes it so that the far end sees one to four
       bad slots and replays it. One wrong cycle of the aligner's copy just before a slot start
       drops that slot without a verdict, and the flit is NAKed once a later number arrives.
     - ``test_mode_upset`` shows for every bit of the lanes' copy at x4, x2 and x1 that no wrong
       flit passes the FEC and CRC, lane lock holds and at most one flit is lost. The cost is
       one replay, so the copies were not voted. By the receiver rules four bad slots in a row
       can also NAK up to three later numbers, which was read from the specification and not
       run at the top level. A wrong copy while the mode is not a flit mode, or at a mode
       change, was not tested, because the sequencer offers no beat then.
   * - Degrade marks are kept until software restarts the link, so one burst narrows the link for
       good, and with all four lanes marked the link stays in lock.
     - This follows the specification and has not been changed for upsets.
   * - The 33 statistics counters keep one copy. An upset of a counter leaves a wrong count
       until software clears it.
     - Voting them would add 2,112 flops for values that no decision in the block reads.

The release check at the unpacker's input (:doc:`specification`, Release check) checks the data
after the receiver's CRC check a second time. A flit that fails it cannot be NAKed, because it
has already been acknowledged, so the link fails. Moving the ACK behind the release check would
let the flit be replayed instead, but it changes the protocol and its model and has not been
designed. The unit tests flip one bit of a released flit at the unpacker's input
(``test_release_check``), one top-level test flips a bit in the hold buffer's output queue
(``corners_hold_output_upset_restart``), and ``test_upsets`` flips the queue's marks and the
tail register. No test flips the FEC decoder's flit buffer or result registers or the receive
checker's beat stream directly, and
``make synth`` of commit 835f8a2 had the check (the unpacker has 11,979 flops and 3.68 mm2 with
its 19 macros there), and no layout of the unpacker has been made with it.

Figures and physical design
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - One class alone at 64-byte messages delivers 69.9% of the raw x4 bandwidth (``make
       test``, ``pair_throughput``, commit 3748755), against the specification's estimate of
       about 84%. This is not a target.
     - The credit loop sets it. A class has 128 rows of credit, and at 0.70 rows per cycle the
       credit of a row came round in about 183 cycles: 27 as granted rows not yet used at the
       packer (19 on average, and a message waits while fewer than 16 are left), 79 from the
       packer's row consume to the row's first dword in the far unpacker, 10 in the far receive
       buffer until the row is read into its output FIFO, 5 until eight freed rows make a grant
       unit, and 62 until the grant reaches the packer. The estimate assumed about 136 cycles
       for the whole loop. These are the mean occupancies and delays of both instances' credit
       state over the test's window, taken by a probe outside the suite. The far unpacker took
       every released beat with no stall and never spent a second cycle on a window. A class's
       output FIFO, four rows deep with reads of two rows that land three cycles after their
       grant, passes at most 0.8 rows per cycle (measured at the unpacker alone), so one class
       could not pass 80% of raw at 64-byte messages with a shorter loop either. Traffic on all
       four classes is not affected.
   * - A far end that sends messages shorter than 64 bytes of one class back to back, or that
       pauses a message and goes on with it in the same window, can still make the receiver fall
       behind on a clean link, and the hold buffer then overflows and a go-back follows. No data
       is lost. With 64-byte and longer messages on any mix of classes the unpacker takes one
       beat a cycle (``test_same_class_segments`` at 64, 128 and 512 bytes, and the unpacker's
       ``same_class_rate``).
     - The walker cuts at most two pieces from a window in a cycle, and the router takes a
       second piece of the first piece's class in the same cycle only when it runs on past the
       window. A window of eight dwords can hold four or more segments of short messages. The
       throughput target of the requirements is for messages of 64 bytes or more, so this is not
       a missed target.
   * - At 1e-4 with traffic both ways, a lost NAK or a lost replay ends in a hold-buffer overflow
       and a go-back, and the flits behind it miss the release target of 160 cycles (one round
       trip plus three flit times). ``make perf`` on commit 7ae2511 measured 2 and 7 go-backs
       against 299 and 304 selective replays by direction, and 3 of 297 and 9 of 298 released
       flits above 160 cycles, the largest at 428 and 410 cycles.
     - The hold buffer covers 256 cycles at full x4 load. A re-NAK would have to leave within
       about 120 cycles of the first NAK to bring the replay back in time, but the first replay
       itself takes about 145 cycles, so no NAK retry timer avoids the go-back at this buffer
       size. The selective share target of 95% is met. The run on commit 760ee71, which still
       let a new flit out ahead of a go-back that an ACK had moved on (:doc:`design_review`, row
       68), gave the same selective and go-back counts except one more go-back A->B on the lane
       monitor, so that fault does not explain these go-backs.
   * - ``pair_ber_1e4`` misses the 95% selective share at ``UM_TOP_SEED=1005`` and at
       ``UM_TOP_SEED=1``. At 1005, 51 of 55 replays are selective over both directions (92.7%).
       Two go-backs follow a NAK lost in a bad flit, one follows a lost replay, as in the row
       above, and one is the second go-back of the Checks row on ACK-moved go-backs. At 1, 73 of
       79 are selective (92.4%), and two of the six go-backs are such second go-backs. Both cases
       are kept in ``test_seeds.py`` with strict expected-failure marks that accept only the
       shortfall of the share. The test raises it as ``SelectiveShareShortfall`` once every other
       check of the run has passed (the streams, the lane monitors, galois, the replay counters
       against the monitors, throughput, the bound assertions and the time-outs). Throughput is
       98.2% and 98.3% of the error-free figure by direction at seed 1005, and 97.3% and 97.7% at
       seed 1.
     - The short window of ``make test`` gives about 55 replays, so three go-backs fall below
       the target. A sweep outside CI ran the bit error rate, burst, degrade, retrain and far-end
       reset cases on seeds 1001 to 1011, and 1005 was its only failure. Seed 1 failed in a later
       run of seeds 1 to 4, by the old monitor count as well (94.8%). ``make perf``, run on
       commit 7ae2511, measured 99.3% and 97.7% by direction.
   * - The voted registers add an AND-OR of two levels after the flop on these paths: the
       link-control kind and number into the sequencer's link-control merge and CRC correction,
       the FEC decoder flit buffer's next read half and beat into the multiplexer and correction
       compare in front of its read register, the FEC decoder's write count into the syndrome
       weights and the flit buffer's write address,
       the hold buffer's release beat and write count into the RAM addresses, and its landing
       read's tail marks into the output queue. The hold buffer
       reached detailed routing at -0.020 ns on an earlier netlist. The link manager's mode,
       commands and input copies and the registers unit's events now pass the same vote on their
       way into the lane units, the sequencer, the state logic and the counters' adders.
     - ``make synth`` of commit 835f8a2 below had all of these votes and no failing endpoint
       without wire delay. On that netlist the link manager was routed with every check passing,
       and the hold buffer had +1.677 ns after clock tree synthesis before its global route
       failed on congestion. The registers unit on commit b8b2b65 and the sequencer, hold buffer
       and FEC decoder on commit cb115bf have since been routed with them and pass every check
       of ``make pnr``.
   * - The block's area is larger than before the upset protection. ``make synth`` on commit
       d7af092 gave 454,765 cells (192,223 of them synthesis buffers), 47,460 flops and 10.07
       mm2 with 37 macros, against 8.84 mm2 (374,770 cells, 44,345 flops, 33 macros) before the
       vote registers and check-bit macros. Its worst setup slack is +4.469 ns at the slow
       corner without wire delay and with the ideal-clock uncertainty, with no failing endpoint,
       and the reset check passed. The link manager's files changed after that commit (training
       with different lane masks), so its row of that report is not of this version.
     - The votes, parity and check bits are what the single-upset rules of the specification
       ask for. The flop arrays over 1,000 bits are listed in the synthesis report.
   * - The lane units load their registered copy of the mode and lane set in reset as well and
       have no reset value for it, and so does the sequencer for its copy of the mode.
     - A beat or packer flit offered in the first cycle after reset must still be taken. In the
       block the link manager is reset with both units, so the copies hold the link manager's
       reset values after the first edge of a reset. A copy of the lane units with a reset value
       for their copy (no flit mode, no width) fails ``test_tx_lanes`` (``reset_under_traffic``,
       first beat after reset not taken), so the copy still loads in reset.
   * - The unpacker misses the clock after two attempts at this version's files. Its layout on
       commit 57d2672 (continued from the clock tree of the run on f5711ac, whose unpacker files
       are the same) routed every net with 0 DRC violations, but fails setup at the slow corner
       by -1.078 ns at 48 endpoints and hold by -0.061 and -0.064 ns at 6 and 15 endpoints (slow
       and fast), 482,668 instances on 2700 x 2700 um. The worst setup path runs inside the
       output FIFO state of class 3, from one vote copy to another, and the hold failures are from
       the write queue into the data macros' inputs. The first attempt, on f5711ac, ended its
       global route with 12 overflows and stopped on GRT-0232 in the incremental route after the
       repair. The best figure is this run's.
     - After global route the same path had +0.407 ns, so routing added about 1.5 ns to it. The
       output FIFO state drives the head select of four rows and the pop of the class, which
       spreads across the die beside the macro columns. A shorter path needs the state split by
       its loads or the FIFO moved to the port crossings, which is planned for the message-port
       clocks (:doc:`port_clocks`). Not tried in this version.
   * - The packer's slack after global route, +0.526 ns in its layout on commit be8ebdb, misses
       the aim of at least +1.0 ns that its timing changes were made for. The layout passes
       every check of ``make pnr`` with +1.076 ns at the slow corner after routing. Ten units
       pass at this version's constraints: the lane units, registers and aligner on layouts made
       on commits c405984 and 8d40415 and judged again by the sign-off check at these constraints
       (``make pnr UM_PNR_CHECK_ONLY=1``), the others laid out at them (README, layout table).
     - Two attempts at the packer's pause path raised its slack after global route from
       +0.004 ns to between +0.23 and +0.53 ns in the layouts since. The aim was ours, not a figure of the requirements, and the
       routed layout meets every check of the clock, so no third attempt was made.
   * - The whole instance of commit 7e70346, whose design files are this version's but for the
       version constant (1.0 there, read only by the registers), placed by
       ``make pnr UM_PNR_UNITS=um_link`` through global placement only (die 5200 x 3800 um,
       385,934 cells, 49.8% utilization), fails setup at the slow corner by up to -1.168 ns at 24
       endpoints, all in the unpacker: the three copies of two bits of its control vote and of six
       bits of class 2's output FIFO state, behind an ``o21ai_1`` from that state which takes
       1.9 ns to drive its load. Hold fails at 619 endpoints at the slow corner and 37,651 at the
       fast corner, up to -0.657 ns at the retry buffer's macro data inputs, since the flow
       repairs hold only after the clock tree and the ideal clock carries 0.25 ns of hold
       uncertainty.
     - Placement alone resizes little, and the weak gate on a wide load is what the repair after
       the clock tree and global route of a unit layout sizes up. In the unpacker's own layout
       the class 3 state fails after routing (row above). No other unit fails setup. Clock tree, detailed
       placement and routing of the whole instance are not run.
   * - The handshake inputs ``s_axisN_tvalid`` and ``m_axisN_tready`` pass through an AND with
       the registered port gate, and the registers' access decode takes the gate as one more
       term.
     - The gate comes from a flop and costs one gate on each of these input paths. ``make
       synth`` of commit 835f8a2 had the gate and no failing endpoint without wire delay, and
       the whole-instance placement of that netlist has no failing path from these ports.
   * - The block is still large. The hold buffer's 1,032-bit output queue, the unpacker's
       staging (2,040 bits), write queue (1,722 bits), four output FIFO rings (1,184 bits each)
       and beat FIFO (1,088 bits), the sequencer's output buffer (2,080 bits) and the retry
       buffer's read ring and write buffer (2,048 and 1,024 bits, the ring four words deep for
       the RAM's read stage) are the arrays over 1,000 bits not named in the plan (``make
       synth`` of commit bf00b02, flop arrays). The output stages add 3,120 flops in three
       copies. The retry buffer's register for a last word waiting for its CRC adds 512 bits.
       The hold buffer's slot directory and record counts (3,968 bits) are gone, because a flit
       read from the store now has its beat 7 read first into a 256-bit tail register, a flit
       still being written takes its directory from a 120-bit copy of the write port's, and the
       output queue keeps one sideband of 124 bits instead of four (:doc:`specification`, Check
       bits in the three buffers). A Yosys run of the hold buffer alone went from 19,516 to
       7,367 cells and from 5,922 to 1,905 flops, with its 9 macros
       (in ``rtl/``: ``yosys -p "read_verilog -lib -DFUNCTIONAL
       $PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog/RM_IHPSG13_2P_256x32_c2_bm_bist.v;
       read_slang -D UM_SRAM_MACROS --ignore-assertions --allow-toplevel-iface-ports um_pkg.sv
       lib/um_secded_pkg.sv if/um_hold_if.sv if/um_release_if.sv if/um_link_status_if.sv
       lib/um_ram_2p.sv -F hold/um_hold_buffer.f --top um_hold_buffer; synth -top
       um_hold_buffer -flatten; stat"``). The unpacker's data parity grows its staging, write
       queue and beat FIFO by 128, 99 and 64 bits (counted with Yosys, not ``make synth``). ``make synth`` of commit 22553ec, which has this change, gives the hold buffer 10,752 cells and
       2,033 flops against 32,185 and 6,156 on commit 835f8a2.
     - Each of the others needs a change of timing and its proofs or tests, which did not fit
       in this version. We read the retry buffer and the sequencer for this and changed
       neither. The sequencer fetches a flit at one beat per cycle through its CRC pipeline at
       every width, so at x2 and x1 its output buffer holds up to a whole flit, and a smaller
       one needs a fetch paced to the lanes with a stall through the CRC pipeline and the replay
       stream. The retry buffer's ring gives a forced write three cycles of the single port
       before the replay stream would run dry with two reads in flight, so a shorter ring needs
       another port schedule. Its last-word register could keep only the non-CRC bits of
       groups 6 and 7 if those groups were written a second time with the macro's bit mask once
       the CRC is in, which costs one more port cycle per flit and a change to the retry
       proofs. None of these was tried.
       The beat FIFO cannot simply be made shorter. With 3 or 2 entries the unpacker's throughput
       test takes 0.889 or 0.800 beats per cycle (178 or 320 release stalls at every message
       size) against the 0.99 it requires.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - The check of ``REPLAYS_GOBACK`` against the lanes in ``test_lane_loss_credits`` cannot
       tell whether a quiet link-up or a retrain near the replay timer's expiry hid a go-back, so
       it allows one for each and would pass a transmitter that counted none there.
     - The lanes show neither a flit flushed by a retrain nor a go-back that sent no flit. The
       allowance is the one that the specification's rules leave open, as :doc:`verification`
       gives it for ``test_lane_loss_credits.py``.
   * - The ``test_trace.py`` run checks the sequencer's link-control register only for the
       credit counters. Against the trace from before that register, 46 of its 12,546 cycles
       differ: word 0 and word 7 of 22 flits, each carrying the grant counter of one cycle
       earlier, and two null bytes (``TKEEP`` low) of an output beat. No ACK or NAK field
       differs, because in that loopback run ``E`` never moves in the one cycle by which the
       link control is now older.
     - The ACK and NAK side of the change rests on the receive checker's and sequencer's unit
       tests (with the new ``choice_to_offer`` and ``link_ctrl_to_beat0``), the bound checker's
       report spacing and the two-instance tests, which all pass.
   * - A slot that loses a lane in its first cycle is reported as cut without its number and
       type when that lane carried a header byte (slot 0 at x2, slot 0 or 1 at x4). The checks
       that look for cut copies of one flit by its number (``OldestWatch`` in
       ``test_escalation_replay`` and flit 30 in ``events_replay_escalation``) do not see such
       a copy.
     - The lost lane sent none of the flit's words. The monitor could match the words that did
       arrive against the flits it has seen, which it does not do.
   * - The lane monitor does not see half of a slot sent on lanes 0 and 1 when lane 0 left
       the allowed set one cycle before the slot's first word. Lane 1 carries its half of the
       flit and the monitor counts no cut slot.
     - ``test_monitor_counts_a_flit_cut_before_its_first_word`` keeps this stimulus as a strict
       expected failure that accepts only ``FirstWordCutUnreported``. A slot starts on the lanes
       that were on in the cycle before it, so the transmitter is not expected to send such a
       slot, but the monitor does not flag words outside every slot and would not catch one.
   * - Where a test leaves the lane monitor's ``replay_timeout`` unset, a go-back from ``A``
       without a NAK is taken for the replay timer's at any time while no go-back runs, and
       while one runs it is judged against the reset value of 1,024 cycles. Two cases of
       ``test_corners`` (``corners_noise_lane_degrade`` and
       ``corners_cex6_slot_rewritten_during_replay``) raise ``REPLAY_TIMER.REPLAY`` to 8,000
       and 4,096 cycles and leave ``replay_timeout`` unset, so a timer that ran out early would
       pass there.
     - Only ``pair_ber_1e4``, the ``make perf`` case, ``test_escalation_replay`` and
       ``test_lane_loss_credits`` set it. Setting it everywhere needs every top-level test run
       again with it.
   * - ``um_link_checker`` takes the flit whose escalation margin it asserts from the replay
       controller's own count (``escalation_now``).
     - The count is checked against the unit model by the replay unit tests, so a wrong count
       fails there.
   * - The transmitter rules are kept three times in the testbench: in the reference model
       (``dv/model/replay.py``), in the top-level lane monitor and in the replay unit test's
       cycle model. Only the model's own cases in ``test_model`` use the reference model's
       transmitter.
     - Six slips of the reference model against the specification were found by reading and
       are mended, each with a case. A slip in one copy that the others do not share would be
       caught only where that copy is used.
   * - Two thirds of a ``.ci/run`` is the test step, and the step ends in a tail of long
       top-level tests. Two runs on commit 4dc2bd1, each on a clean clone with an empty ``HOME``
       and nothing else running on the 8-core machine, took 1,641 s and 1,471 s, of which the
       test step took 1,090 s and 980 s. In the first, 83% of the 433 items had finished 569 s
       into the step, and the last 73 items took another 521 s (557 s and 423 s in the second).
       The longest tests are top-level cases of 220 to 494 s (``test_pause``,
       ``param_single_forged_block``, ``bringup_late_far_lock``, ``pair_ber_1e4`` and its kept
       seed 1005), and one case can take very different times in two runs (``test_pause`` took
       352 s and 494 s). A third run, on commit 64ddb3a beside layouts for its first 18 minutes,
       passed in 2,300 s, past the half hour. CI's run of commit 422c788 passed in 1,628 s. The
       latest quiet run here, on commit 42ad4a5 with seven workers and nothing else running, passed in
       1,776 s, of which the test step took 1,439 s, and its longest tests were
       ``bringup_far_lanes_narrower`` (378 s) and ``flits_sent_across_retrains`` (252 s). Run
       alone on their built coverage testbenches, beside a layout, ``test_pause`` took 64 s,
       ``failures_transmit_state_waiting_flits`` 37 s, ``param_single_forged_block`` 32 s and
       ``bringup_late_far_lock`` 23 s, so most of their times in the suite above was spent
       waiting for the top-level testbench builds, which take turns under the compile lock.
       ``bringup_far_lanes_narrower`` took 401 s and ``flits_sent_across_retrains`` 321 s that
       way. The builds are therefore on the step's critical path. Starting the longest cases
       first was tried on a branch and not taken, because it makes every worker wait for the
       first build and was not timed on a whole run. A run on commit 12cfbb6, with 27 more items
       and five workers beside layouts and synthesis, took 3,451 s, 3,081 s of them in the test
       step, and one on commit d836954, with 22 items more again, five workers, an empty ccache
       and a layout on six threads beside it, took 4,355 s, 3,702 s of them in the test step.
       This version's suite has not been timed on a quiet machine.
     - The two runs on the quiet machine are inside the half hour that CI aims at, so no case
       was shortened. The step cannot end before its longest case, and a top-level case waits for
       its testbench, which compiles one at a time with the other top-level testbenches to keep
       the memory down. Both runs passed with 8 test workers and 8 mutant rows at a time. Their
       peak memory in the test step was not recorded. Before the coverage builds split their
       functions, one coverage run beside a whole-instance placement lost three compiles to the
       kernel's out-of-memory killer. The run on commit 64ddb3a, after the split and beside
       layouts, passed with every compile.
   * - An idle flit sent while a go-back's next flit is not shown yet announces ``N``, so the far
       receiver NAKs every flit of the go-back that is still on its way. The transmitter ignores
       those NAKs as covered by the go-back and counts them in ``IGNORED`` (10 in
       ``pair_goback_order``), and until ``E`` passes them they hold the far side's ACKs to every
       third flit.
     - This follows the receiver rules for an idle flit, and no replay comes of it. An idle flit
       that announced the go-back's next number instead would need a receiver rule of its own.
   * - In ``corners_lost_nak_under_load`` A->B flit 500 and the B->A flit that carries its NAK
       are lost at x4 with every class busy both ways. B's hold buffer overflows, B sends a
       go-back NAK for 500, and A goes back from 500 with 548 next. Once B's ACK of 531 has moved
       the go-back to 532, A sends an idle flit announcing 548 while B is still releasing flit
       515, so ``548 - R > 32`` and B sends a second go-back NAK, for its new ``E`` of 532. A starts
       a second go-back from 532. B's ACKs, one a flit as the rest of the first go-back arrives,
       then move that go-back on at every flit boundary before its next flit is shown, and A
       sends 16 idle flits in a row before 547. The streams stay intact, nothing retrains, and
       500 is released 401 cycles after its lost copy.
     - Both sides follow the receiver and transmitter rules. Whether ``N - R`` exceeds 32 when
       the idle flit is judged depends on when ``R`` moves during the release (specification,
       Receiver rules), and here it is one flit from the limit. The case costs about
       17 flit times and a go-back that sends no flit, so A counts two go-backs where the lanes
       show one. That may be the extra go-back NAK in the ``make perf`` run below. It also shows
       that a go-back can come of an idle flit like the one in the row above, and that ACKs once a flit can
       keep a go-back's offer from showing (see the go-back start bound under Checks). The test
       accepts a second go-back NAK for a later ``E``. The same case placed at flits 300 to 303,
       450, 451, 600 and 601 in a run outside the suite gave the second go-back NAK and 17 idle
       flits at 300, 450, 451, 600 and 601, and one go-back NAK with no idle flit at 301 to 303.
       With the replay lost instead of the NAK, as in ``pair_goback_order``, all eight places
       gave one go-back NAK.
   * - In the ``make perf`` run on commit 7ae2511 the lane monitor counted 304 selective replays
       B->A, while A's flits carried 300 selective NAKs (A's ``NAKS_SENT`` reads 301) and B's
       ``REPLAYS_SELECTIVE`` reads 296. A->B it saw 2 go-back replays where A's
       ``REPLAYS_GOBACK`` and B's ``GOBACKS_SENT`` read 3. The A->B difference was the
       monitor's. For B->A the runs below found a monitor fault that gives more selective
       replays than NAKs, but it also loses a go-back, while the monitor saw 7 like B. The old
       rule kept the number of such a go-back as a go-back start, so a replay of that number
       after the numbers wrap could have made up the go-back, but that was not seen, and the
       B->A difference was not reproduced at random. Its cause is not proven.
     - The monitor counted a go-back only when it saw the go-back's first flit leave, and took
       every other replay outside the go-back it tracked for a selective one. A go-back NAK that
       arrives while an ACK-moved go-back runs (next row) starts a second go-back by the
       transmitter rules, but its flits look like the rest of the first one. A go-back whose
       first flits an ACK frees before any leaves was taken for selective replays whenever its
       new first flit had been NAKed: ``pair_goback_freed_first`` builds that case, and with the
       old monitor it counts 13 selective replays and no go-back where A counts 0 and 1, which
       is the B->A signature. The monitor now counts a go-back when its NAK reaches the
       transmitter, as ``REPLAYS_GOBACK`` does, and fails every replay that no selective NAK,
       go-back NAK, replay timer or link-up explains. ``pair_ber_1e4``, the ``make perf`` case and
       ``pair_goback_freed_first`` compare ``REPLAYS_SELECTIVE``, ``REPLAYS_GOBACK``,
       ``NAKS_SENT`` and ``GOBACKS_SENT`` of both sides with the monitor once the link is quiet.
       We traced every flit of ``pair_ber_1e4`` at the short length at seeds 20261220, 1005 and 1
       to 4, and at the long length at 20261220, 1005 and 7. The old count fell one go-back short
       A->B at seed 1005 (short) and two at seed 1, and the new one gives two more at seed 7
       (long). With the new count the four counters agree with the monitor at every seed, and no
       replay went without its NAK or go-back. ``make perf`` was not run again, and its next run
       fails on the counter check if the B->A difference has another cause.
   * - When an ACK moves a running go-back past flits that the far receiver already holds, the
       flit boundary in the gap before the go-back's next flit is shown gets an idle flit that
       announces ``N``. The far receiver's ``R`` still trails the flits it is releasing, so
       ``n - R > 32`` and it sends a go-back NAK for its new ``E``. The transmitter starts a
       second go-back from that number and counts it. Every later ACK moves that go-back on, and
       each move leaves the next boundary in the gap again, so 16 idle flits in a row go out
       before the one flit still missing (seed 1005, A->B cycles 34,167 to 34,287, and the same
       twice at seed 1 and twice in the long run at seed 7). With these go-backs counted,
       ``pair_ber_1e4`` has 51 selective replays of 55 (92.7%) at seed 1005 and 73 of 79 (92.4%)
       at seed 1, against 94.4% and 94.8% by the old count.
     - This follows the receiver rule for an idle flit and the transmitter rules for a go-back
       NAK (its number is not the running go-back's start) and for an ACK that frees past the
       go-back's next number. No message is lost or repeated. A transmitter that took a go-back
       NAK for its running go-back's next number as a repeat, or that kept showing the next flit
       across an ACK move, would avoid both the second go-back and the idle run, and either needs
       a change of the specification and the replay controller.
   * - ``test_sequencer[mode_changes_short_filler]`` fails. It runs the ``mode_changes`` schedule
       with seed 79, which leaves FLITS for two cycles of FILLER and then enters CONTROL at x1.
       The idle flit chosen in FLITS is discarded, and no control flit can be fetched before the
       slot start one cycle into CONTROL (cycle 807), so no beat is on offer there. The test's
       model of the lanes sends that one slot as filler, as the lanes do, and the run goes on to
       the end of its 24,000 cycles with every other check. A slot start with no beat at any
       other cycle is a hole and fails the test. Once everything else has passed, the test raises
       ``ShortFillerHole``, the only failure that its strict expected-failure mark accepts.
     - Between leaving up and entering check the link manager passes through lock and exchange
       (and retrain), which take block periods, so the block does not do this. The test's mode
       schedule is looser than the link manager, and its lane model leaves no other slot to
       filler. Of seeds 61 to 80 of ``mode_changes``, only 79 fails.
   * - A frozen lane that dies while its side is in exchange, with other frozen lanes still
       good, no longer ends the exchange. If it is an active receive lane the check ends at once
       and training runs again, a few block periods later than before. If it is not, the link
       comes up with that lane still in the advertised mask (and in the far end's
       ``FAR_GOOD``) until the next retrain.
     - A far end that moves on to check idles the lanes outside its transmit set, so the loss of
       some frozen lanes cannot end an exchange (specification, Exchange). The training model
       has no lane fault during training, and the unit test drops lanes only while the far end
       waits in lock.
   * - The bound checkers arm at their unit's second low reset edge in a row, not counting a
       rising edge at 0 ps, so they check nothing in the first cycle of a run's first reset, nor
       in the second when a unit testbench starts its clock high at 0 ps. They also assume the
       two reset tree flops in front of each unit that the specification gives. With a third
       flop, a random start could give a unit two low edges and then release it beside
       neighbours in random state, and its checker could fire. The replay checker's assertions
       in the replay control proof are armed the same way, so they are proved only on traces
       whose first reset lasts two cycles, where a register without a reset value that is
       written in reset no longer starts from any value.
     - Two random tree flops give a unit two low edges only when both start low, and then
       ``rst_n``, which every top-level testbench holds low from the first edge, keeps the unit in
       reset. The properties of a unit in reset (closed ports) are checked in every later reset.
       The 0 ps rule relies on Verilator producing its spurious edges only in the first settle,
       which is what the generated code of version 5.052 does.
   * - Mutant M001 (a forced ``patch`` in the packer arbiter) is waived as equivalent by
       argument. ``make equiv`` runs a SymbiYosys miter of the arbiter as built against the
       mutated copy, and it has not decided. M005 was proved with eqy before the sequencer's
       retrain flush was added, and its argument still holds on this version, but the proof has
       not been repeated. Both rows are waived in the mutant table, which uses both of the
       waivers allowed.
     - The miter's only run (limit 4 hours), on the arbiter before its pause path change, had
       reached frame 30 of abc pdr after about 80 minutes of solving, with no counterexample,
       when the session ended. It has not been run on the changed arbiter. An undecided run
       proves nothing, so the waiver rests on the argument in the table.
   * - The miter of ``make equiv`` feeds zero parity to both flit buffers and does not compare
       their parity outputs. It has not been run since the parity was added.
     - The forced patch of mutant M001 rewrites a record with the class it already holds, which
       leaves the record's parity as it was, so the waiver's argument covers the parity too.
   * - The mutant test for M003 (the packer's early pause when a message end fits only without
       its records) reaches that corner through exact cycle timing.
     - A change in the packer's pipeline timing could make the test miss the corner without
       failing. The corner is not reached by the random tests.
   * - At 2 beats per flit, the proof size, every word of a slot is its last word and waits in
       the retry buffer's register for the CRC, so the proofs no longer reach the two-entry
       write buffer, and the CRC comes one cycle after the last beat instead of three.
     - The write buffer, the three-cycle CRC and their meeting with replay reads are covered by
       the full-size simulations (``test_replay``, ``test_retry_read_hazard``,
       ``test_retry_slot_busy``, ``test_replay_crc``) with the bound checker.
   * - ``REPLAY_STUCK``, the escalation count behind it and the vote of ``A`` and ``N`` are not
       proved formally.
     - They are covered by ``test_replay_stuck`` and ``test_window_upset``. The replay control
       proof runs on the voted registers.
   * - The hold buffer proofs compare data on a few bits only (bits 0 and 255 of each beat,
       bits 0 and 3 of the record count, and bit 0 of directory record 0 and bit 7 of record
       14). Full-width data is checked by the simulation twins. The retry data proofs compare
       every bit since their lemmas made them inductive at depth 3 (bitwuzla).
     - Full-width solver runs stalled near depth 9. The hold buffer's sideband now comes from
       the stored bytes, and its prove task following all 124 sideband bits through the store
       reached a 30-minute limit undecided, where the same task on the 4 bits above takes
       under a minute.
   * - The hold buffer proofs assume that every RAM read lands with a zero syndrome, as it does
       from a store without upsets. The lost-beat path is not proved.
     - It is run in simulation by ``test_hold_ecc``, and its checker assertions
       (``a_lost_stops``, ``a_lose_not_pushed``, ``a_lost_clears_slots``,
       ``a_lost_keeps_clear``) run only in the two cases of that test that keep the checkers
       bound, a loss at beat 0 and at beat 7.
   * - In a copy of the replay control proof at 8 beats per flit, abc pdr ran 37 minutes without
       a counterexample but left five properties undecided: ``ram_write_only_while_filling``,
       ``abandoned_count_bounded``, ``first_beat_after_start``, ``goback_next_inside_window`` and
       ``goback_start_in_order``.
     - The replay checker now counts per slot the flits abandoned by a session end, so their late
       words may land (the same run failed in about 10 minutes before). The order of those words
       against the next flit's words is left to the write buffer and the data checks.
   * - The replay lemmas are written for one RAM word per flit and stop the elaboration at
       other sizes.
     - The write buffer, stream reads and the three-cycle CRC at full size are covered by the
       full-size simulations. Before the lemmas the control proof ran on abc pdr and took from
       146 s to past its 3,600 s limit. It now takes under 15 s.
   * - The hold buffer's lemmas in ``um_hold_buffer_formal`` have no simulation twins.
     - They are proved with the properties they support, which have twins.
   * - Tying the retry buffer's ``slot_busy`` guard to zero survives the replay proofs, because at
       the proof size (2 beats per flit) a slot fits in the read ring.
     - It is caught in simulation by ``test_retry_slot_busy`` (replayed data) and by
       ``test_replay[replay_freed_in_same_cycle]`` (bound checker). At the top level the
       sequencer never overlaps a write with a replay read, so the guard is redundant there.
   * - Removing ``read_hazard`` from the retry buffer's read start survived every test, including
       ``test_retry_read_hazard``, which drives the closest approach at full size (on the buffer
       before its check bits, the replayed flit's last word landed one cycle before its replay
       started). That was not run again on the buffer with check bits, where the guard still
       held back no read in the sweep.
     - The guard cannot act while the unit's interface rules hold, because a slot is rewritten only
       after its replay has read every word, and a just-written flit's last word reaches the RAM
       before its own replay can need it. SymbiYosys proved the checker's read-after-queued-write
       property without the guard at 2 and 8 beats per flit, on a copy. The guard is kept.
   * - ``test_retry_read_hazard`` is kept as a strict expected failure whose mark accepts only
       the missed corner, which the test raises as ``CornerOutOfReach`` once every replayed beat
       has matched. Its sweep no longer reaches the corner it was written for, a new flit
       replayed three cycles after its last beat and one cycle after its last word landed. The
       closest it reaches is five cycles and two.
     - The retry buffer now shows an offer to the sequencer only once the offered flit's first
       word was read in an earlier cycle, and that read waits behind the last word's write. All
       640 replays of the sweep still match what was written, which the test still requires.
   * - The go-back start bound restarts its count when an ACK frees the go-back's next flit. On
       the count without that restart, which gave 5 cycles on the buffer before its check bits,
       the progress proof now fails at every bound tried up to 13, because ACKs that free the
       go-back's next flit every two or three cycles, with new flits written between them, hold
       the start back for as long as they come.
     - The retry buffer shows a changed offer only once it has read the new flit's first word,
       which takes a few cycles after the ACK. A freed flit needs no replay, and at the
       top level ACKs come at most once per received flit, so the offer shows between them.
       With the restart the bound of 3 cycles is proved unbounded by k-induction, and with a
       bound of 2 a bounded run fails at step 8.
   * - Not proved formally: the selective replay queue (order and "recently replayed"),
       escalation counting, the replay timer and hold-buffer progress.
     - These are covered by the unit simulations.
   * - The top-level burst sweep steps 5 bit offsets at x4 in the default short length. Every
       offset at x4, x2 and x1 is covered by the FEC decoder's unit test and the model tests.
     - CI time.
   * - The scoreboard's "freed only after its ACK" check allows 64 cycles after the ACK reaches
       the lanes, since the ACK's path inside the transmitter is not visible at the ports.
     - The specification gives pipeline latencies, but not the ACK's path to the retry buffer.
   * - Each unit test carries its own Python model rather than importing the reference model in
       ``dv/model``.
     - The models were written from the specification at the same time as the units.
   * - ``LANE_UNCORRECTABLE0-3`` charges the lane of a miscorrected byte, which need not be the
       lane that carried the errors.
     - An uncorrectable codeword cannot be located. The counts point at a noisy lane only over
       many flits, as the specification states.
   * - Two agreeing forged parameter blocks relock the wider side's extra lanes only 1 to 2
       cycles inside the lock limit, so lane skew of 2 cycles gives x2 until the next retrain.
     - This follows the specification (Lane sets that differ). ``param_two_forged_blocks``
       accepts either width, and ``param_two_forged_blocks_lane3_late`` requires x2.
   * - Beside layout runs, the replay run of ``make model`` took 337 to 770 s on one core and
       ``port_flush_late_out`` 316 to 498 s, and the pipeline run came within 11 s of five
       minutes. The liveness pass runs on one thread after the search, so every run's limit is
       1800 s.
     - No model is cut down, because each run needs under five minutes of processor time (the
       replay run about 255 s). The timed runs are in :doc:`protocol_model` (Results).
   * - ``make gate`` runs one test at one seed, zero-delay and two-state.
     - X propagation is covered by the Icarus reset check of ``make synth`` only.
   * - ``test_fec_decoder.py``, ``test_fec_decoder_overflow.py`` and ``test_fec_decoder_upset.py``
       build the same testbench with the same options three times, and ``test_link_manager`` and
       ``test_link_manager_narrow_masks`` build theirs twice.
     - CI time only. ``dv/cocotb_run.py`` can share one build between them (``shared=True``), as
       the sequencer, lane and aligner tests do.

Features not built yet
----------------------

The later work named in the requirements is not built into the block: x8 width, standby with a
retained retry buffer, the low-latency mode that releases bytes before the CRC with poison
marking, and independent message-port clocks. For independent message-port clocks the plan is
written (:doc:`port_clocks`) and was reviewed three times (:doc:`design_review`, rows P1 to P28, and rows P29 to P36 from its build),
and its crossings are built as units that ``um_link`` does not instantiate yet: the crossing FIFO
(``rtl/lib/um_async_fifo.sv``), the flush (``rtl/lib/um_port_flush.sv``), the ingress and egress
crossings and ``um_port_crossings``, which holds all eight (``rtl/ports/``). Each has its bound
checker and unit tests, and the flush and the FIFO have proofs in ``make formal``. The new block
ports, ``PORT_STATUS``, ``EGRESS_DROPS`` and cause 11, the packer's port register taking its parity
from the crossing, the receive message buffer landing rows in the egress banks, the block's
constraints and the top-level tests with port clocks are not built.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - A single upset of a data bit in the ingress port register or FIFO reaches the far end with
       a good CRC (``test_crossing_upsets``, ``ingress_data_bit_at_packer``, strict expected
       failure).
     - The crossing carries the parity formed at the port (``core_parity``), but the packer's port
       register still forms its own parity from ``core_tdata``. Taking ``core_parity`` is part of
       the integration.
   * - An upset that lands late in a cycle, after a check has settled but before a shorter path
       from the same flop, passes the check in four places: TLAST and the marker bit of the
       ingress FIFO head in the cycle the packer takes it, the head row of an egress bank in the
       port cycle of its move, and TLAST of the row that an egress drop reads. Each is a strict
       expected failure of ``test_crossing_upsets`` (``ingress_tlast_in_take_window``,
       ``ingress_marker_in_take_window``, ``egress_row_bit_in_move_window``,
       ``egress_last_in_drop_window`` and ``egress_last_row_in_drop_window``). The same window on
       the egress syndrome register was read and not tested.
     - A zero-delay simulation cannot put an upset between two edges, so these tests hold the
       check's output at its settled value for one cycle. The widths of the windows are not
       measured, and the path figures are synthesis estimates without wires (:doc:`port_clocks`,
       Upsets in the crossings).
   * - The ingress crossing's fault flag is one flop, so one upset raises a false
       ``TRANSMIT_STATE`` once integrated, and the egress crossing's port reset status is one
       chain, so one upset shows a false ``OUT_RESET`` for up to four core cycles. Both are
       tested in ``test_crossing_upsets``.
     - Neither loses data. Votes on them were not added in this round.
   * - The flush's cross-clock properties are proved bounded only: 21 steps from power-on, 26 from
       a settled run (one whole flush in the quickest order of edges), and 19 for the flush with
       the FIFO, which does not reach the end of a flush. The FIFO's k-induction assumes that the
       core side moves only once the port side runs again, while the egress core side may write
       before it. That order is covered by simulation only (``test_port_flush_fifo``).
     - An unbounded proof needs lemmas that tie each synchronizer copy to its phase. ``abc pdr``
       had not converged after 26 minutes.
   * - The throughput target is claimed from input ports of 68 MHz for messages of 385 to 512
       bytes and from 60 MHz for shorter ones, where the plan first claimed 60 MHz for all sizes.
     - The packer waits for all 16 beats of a 512-byte message, and the crossing's round trip,
       stepped edge by edge with every synchronizer change late, brings them in 17.7 core cycles
       on average only from 68 MHz (:doc:`port_clocks`, Throughput at x4). No top-level run
       measures it yet.
   * - ``um_port_crossings`` synthesizes to about 95,500 cells without synthesis buffers and
       25,676 flops, and has not passed ``make pnr``.
     - Its first layout was started for this version (README, Measured results).
   * - ``make coverage`` counts the lines and branches of ``um_link`` only, so the crossings'
       RTL has no coverage figure, and no row of the mutant table lies in it.
     - The crossings are not part of ``um_link`` yet. Their unit tests run in ``make test`` and
       their checkers are bound there.
   * - ``request_through_grant`` runs its port at 320 MHz, outside the 40 to 160 MHz range, because
       at 160 MHz and below a flush without ``S`` passed, masked by the second view of the phases.
     - That the second view always masks the missing ``S`` in range is not shown, so ``S`` stays.
