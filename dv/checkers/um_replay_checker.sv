// Bound assertions of the retry buffer and replay controller
module um_replay_checker
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS = SEQ_WIDTH,
    parameter int unsigned RETRY_FLITS = RETRY_DEPTH,
    parameter int unsigned FLIT_BEATS = BEATS_PER_FLIT,
    localparam int unsigned SLOT_BITS = (RETRY_FLITS > 1) ? $clog2(RETRY_FLITS) : 1,
    localparam int unsigned SLOT_WORDS = FLIT_BEATS / 2,
    localparam int unsigned WORD_BITS = (SLOT_WORDS > 1) ? $clog2(SLOT_WORDS) : 1,
    localparam int unsigned WORD_COUNT_BITS = $clog2(SLOT_WORDS + 1),
    localparam int unsigned ADDRESS_BITS = (RETRY_FLITS * SLOT_WORDS > 1) ? $clog2(
        RETRY_FLITS * SLOT_WORDS
    ) : 1,
    localparam int unsigned BEAT_BITS = $clog2(FLIT_BEATS)
) (
    input logic clk,
    input logic rst_n,

    // Sequencer side
    input logic write_valid,
    input logic write_first,
    input logic write_last,
    input logic write_crc_valid,
    input logic full,
    input logic replay_pending,
    input logic replay_start,
    input logic replay_beat_valid,
    input logic replay_beat_ready,
    input logic replay_beat_last,

    // Link control and commands
    input logic                    rx_valid,
    input lc_kind_e                rx_kind,
    input logic     [SEQ_BITS-1:0] rx_seq,
    input logic                    link_up,
    input logic     [SEQ_BITS-1:0] far_expected_seq,
    input logic                    retrain,
    input logic                    session_end,

    // Controller
    input logic [SEQ_BITS-1:0] oldest,
    input logic [SEQ_BITS-1:0] next,
    input logic [SEQ_BITS-1:0] window_count,
    input logic [SEQ_BITS-1:0] replay_seq,
    input logic                offer_goback,
    input logic                goback_active,
    input logic [SEQ_BITS-1:0] goback_next,
    input logic [         3:0] replay_count,
    input logic                escalation_bound,
    input logic                write_abandoned,
    input logic [         6:0] stored_count,

    // Buffer
    input logic                       ram_enable,
    input logic                       ram_write_enable,
    input logic [   ADDRESS_BITS-1:0] ram_address,
    input logic                       stream_active,
    // Only the slot bits of the stream's number are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [       SEQ_BITS-1:0] stream_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [      BEAT_BITS-1:0] stream_beat,
    input logic [WORD_COUNT_BITS-1:0] stream_issued,
    input logic [WORD_COUNT_BITS-1:0] prefetch_issued,
    input logic [                2:0] ring_reserved,
    input logic [                1:0] write_count,
    input logic                       write_push,
    input logic                       tail_push,
    input logic                       tail_valid,
    input logic                       tail_crc_in,
    input logic                       tail_write,
    input logic                       tail_first,
    input logic                       tail_selected,
    input logic                       read_hazard,
    input logic                       read_go,

    // Queue
    input logic [RETRY_FLITS-1:0] queued,

    // Outputs
    input logic       escalate,
    input um_events_t events
);

  localparam logic [SEQ_BITS-1:0] DEPTH = SEQ_BITS'(RETRY_FLITS);
  localparam logic [WORD_COUNT_BITS-1:0] ALL_WORDS = WORD_COUNT_BITS'(SLOT_WORDS);
  localparam logic [BEAT_BITS:0] LAST_WRITE_BEAT = (BEAT_BITS + 1)'(FLIT_BEATS - 1);
  localparam logic [BEAT_BITS-1:0] LAST_BEAT = BEAT_BITS'(FLIT_BEATS - 1);
  localparam int unsigned ABANDONED_BITS = 2;

  logic       [      SLOT_BITS-1:0]                     ram_slot;
  logic       [      WORD_BITS-1:0]                     ram_word;
  logic                                                 ram_write;
  logic       [      SLOT_BITS-1:0]                     ram_slot_offset;
  logic                                                 ram_slot_in_window;
  logic       [    RETRY_FLITS-1:0]                     filling;
  logic       [    RETRY_FLITS-1:0]                     filling_next;
  logic       [    RETRY_FLITS-1:0][ABANDONED_BITS-1:0] abandoned;
  logic       [    RETRY_FLITS-1:0][ABANDONED_BITS-1:0] abandoned_next;
  logic                                                 abandoned_bounded;
  logic                                                 stream_reading;
  logic       [WORD_COUNT_BITS-1:0]                     stream_word;
  logic       [       SEQ_BITS-1:0]                     oldest_before;
  logic       [       SEQ_BITS-1:0]                     window_before;
  logic                                                 free_allowed;
  logic                                                 ack_in_window;
  logic                                                 goback_in_window;
  logic                                                 link_up_in_window;
  logic       [        BEAT_BITS:0]                     write_beats;
  um_events_t                                           other_events;

  always_comb begin
    if (SLOT_WORDS > 1) begin
      ram_slot = SLOT_BITS'(ram_address >> WORD_BITS);
      ram_word = WORD_BITS'(ram_address);
    end else begin
      ram_slot = SLOT_BITS'(ram_address);
      ram_word = '0;
    end
    ram_write = ram_enable & ram_write_enable;
    ram_slot_offset = ram_slot - SLOT_BITS'(oldest);
    ram_slot_in_window = SEQ_BITS'(ram_slot_offset) < window_count;
    stream_reading = stream_active & (stream_issued != ALL_WORDS);
    stream_word = '0;
    for (int bit_index = 1; bit_index < BEAT_BITS; bit_index++) begin
      stream_word[bit_index-1] = stream_beat[bit_index];
    end
    ack_in_window = rx_valid & (rx_kind == LC_ACK) & ((rx_seq - oldest) < window_count);
    goback_in_window = rx_valid & (rx_kind == LC_GOBACK) & ((rx_seq - oldest) < window_count);
    link_up_in_window = link_up & ((far_expected_seq - oldest) <= window_count);
    other_events = events;
    other_events.replay_selective = 1'b0;
    other_events.replay_goback = 1'b0;
    other_events.replay_timeout = 1'b0;
    other_events.replay_escalation = 1'b0;
    other_events.ack_nak_ignored = 1'b0;
    other_events.protocol_error = 1'b0;
    other_events.retry_discarded = '0;
  end

  // Slots between their first beat and their last RAM word. A session end turns every such
  // fill into an abandoned one, whose late words still land in order ahead of the next flit in
  // that slot. A slot can hold two abandoned flits when a new flit starts in the cycle of a
  // second session end, so they are counted, and a last word ends the oldest of them first.
  always_comb begin
    filling_next   = filling;
    abandoned_next = abandoned;
    if (ram_write && ram_word == WORD_BITS'(SLOT_WORDS - 1)) begin
      if (abandoned[ram_slot] != '0) begin
        abandoned_next[ram_slot] = abandoned[ram_slot] - 1'b1;
      end else begin
        filling_next[ram_slot] = 1'b0;
      end
    end
    if (write_valid && write_first) begin
      filling_next[SLOT_BITS'(next)] = 1'b1;
    end
    abandoned_bounded = 1'b1;
    for (int slot = 0; slot < RETRY_FLITS; slot++) begin
      if (abandoned[slot] == '1) begin
        abandoned_bounded = 1'b0;
      end
    end
  end

  // Fill bookkeeping, and what A may move for
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filling <= '0;
      abandoned <= '0;
      oldest_before <= '0;
      window_before <= '0;
      free_allowed <= 1'b0;
      write_beats <= '0;
    end else begin
      filling <= session_end ? '0 : filling_next;
      for (int slot = 0; slot < RETRY_FLITS; slot++) begin
        abandoned[slot] <= abandoned_next[slot] + ABANDONED_BITS'(session_end && filling_next[slot]);
      end
      oldest_before <= oldest;
      window_before <= window_count;
      free_allowed  <= ack_in_window | goback_in_window | link_up_in_window | session_end;
      if (write_valid) begin
        write_beats <= write_last ? '0 : write_beats + 1'b1;
      end
    end
  end

  // Checks start after a reset of two cycles
  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic checking;

  um_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen),
      .checking(checking)
  );

  // Window
  window_bounded :
  assert property (@(posedge clk) !checking || window_count <= DEPTH);

  stored_follows_window :
  assert property (@(posedge clk) !checking || window_count > DEPTH
      || SEQ_BITS'(stored_count) == window_count);

  discarded_bounded :
  assert property (@(posedge clk) !checking || events.retry_discarded <= 7'(RETRY_FLITS));

  full_at_depth :
  assert property (@(posedge clk) !checking || window_count != DEPTH || full);

  freed_only_by_ack_goback_or_link_up :
  assert property (@(posedge clk) !checking || oldest == oldest_before || free_allowed);

  freed_inside_old_window :
  assert property (@(posedge clk)
      !checking || !free_allowed || oldest == '0 || (oldest - oldest_before) <= window_before);

  // Writes: a slot is written only while it is being filled, never while valid or read
  write_starts_outside_window :
  assert property (@(posedge clk) !checking || !(write_valid && write_first) || window_count < DEPTH);

  write_not_into_read_slot :
  assert property (@(posedge clk)
      !checking || !(write_valid && write_first)
      || !(stream_reading && SLOT_BITS'(stream_seq) == SLOT_BITS'(next)));

  // A late word of a flit abandoned by a session end may still land in its slot
  ram_write_only_while_filling :
  assert property (@(posedge clk)
      !checking || !ram_write || filling[ram_slot] || abandoned[ram_slot] != '0);

  abandoned_count_bounded :
  assert property (@(posedge clk) !checking || abandoned_bounded);

  // Only the streamed flit's own last word, waiting for its CRC, may land under the stream, and
  // only before the stream has read it
  ram_write_not_under_stream :
  assert property (@(posedge clk)
      !checking || !ram_write || !(stream_reading && ram_slot == SLOT_BITS'(stream_seq))
      || (ram_word == WORD_BITS'(SLOT_WORDS - 1) && (filling[ram_slot] || abandoned[ram_slot] != '0)
          && stream_issued <= WORD_COUNT_BITS'(ram_word)));

  ram_write_not_into_window :
  assert property (@(posedge clk)
      !checking || !ram_write || !ram_slot_in_window
      || (ram_slot == SLOT_BITS'(next - 1'b1) && filling[ram_slot]));

  // Stored CRC: one per flit, before the next flit's last beat, and in the last word's write
  crc_for_waiting_word :
  assert property (@(posedge clk) !checking || !write_crc_valid || (tail_valid && !tail_crc_in));

  last_word_written_with_crc :
  assert property (@(posedge clk) !checking || !tail_write || tail_crc_in || write_crc_valid);

  last_word_not_lost :
  assert property (@(posedge clk) !checking || !(tail_push && tail_valid && !tail_write));

  // The write data picks the word without this cycle's write beat or read choice
  write_data_choice :
  assert property (@(posedge clk) !checking || !ram_write || tail_selected == tail_first);

  ram_read_after_queued_write :
  assert property (@(posedge clk) !checking || !read_go || !read_hazard);

  write_buffer_no_overflow :
  assert property (@(posedge clk) !checking || !(write_count == 2'd2 && write_push && !ram_write));

  write_framing :
  assert property (@(posedge clk)
      !checking || !write_valid
      || ((write_first == (write_beats == '0)) && (write_last == (write_beats == LAST_WRITE_BEAT))));

  write_flags_qualified :
  assert property (@(posedge clk) !checking || write_valid || !(write_first || write_last));

  // Offer and stream
  offer_inside_window :
  assert property (@(posedge clk)
      !checking || !replay_pending || (replay_seq - oldest) < window_count);

  goback_offer_is_next :
  assert property (@(posedge clk)
      !checking || !(replay_pending && offer_goback) || (goback_active && replay_seq == goback_next));

  goback_next_inside_window :
  assert property (@(posedge clk)
      !checking || !goback_active || (goback_next - oldest) < window_count);

  start_only_when_offered :
  assert property (@(posedge clk) !checking || !replay_start || replay_pending);

  start_at_flit_boundary :
  assert property (@(posedge clk)
      !checking || !replay_start || !stream_active
      || (replay_beat_valid && replay_beat_ready && replay_beat_last));

  replay_beats_contiguous :
  assert property (@(posedge clk) !checking || !stream_active || replay_beat_valid);

  replay_beats_only_in_stream :
  assert property (@(posedge clk) !checking || stream_active || !replay_beat_valid);

  replay_last_on_final_beat :
  assert property (@(posedge clk)
      !checking || !replay_beat_valid || (replay_beat_last == (stream_beat == LAST_BEAT)));

  ring_accounting :
  assert property (@(posedge clk)
      !checking || stream_active || 4'(prefetch_issued) == 4'(ring_reserved));

  ring_accounting_stream :
  assert property (@(posedge clk)
      !checking || !stream_active
      || 4'(stream_issued - stream_word) + 4'(prefetch_issued) == 4'(ring_reserved));

  prefetch_after_stream_reads :
  assert property (@(posedge clk) !checking || !stream_reading || prefetch_issued == '0);

  // Events and escalation
  escalate_is_counted :
  assert property (@(posedge clk) !checking || escalate == events.replay_escalation);

  events_own_fields_only :
  assert property (@(posedge clk) !checking || other_events == '0);

  // Properties over more than one cycle. The formal front end takes one expression per
  // assertion, so these stay in simulation only.
`ifndef UM_FORMAL
  replay_first_beat_next_cycle :
  assert property (@(posedge clk) disable iff (!checking) replay_start |=> replay_beat_valid);

  queue_empty_after_goback :
  assert property (@(posedge clk) disable iff (!checking) $rose(goback_active) |-> queued == '0);

  discard_only_at_session_end :
  assert property (@(posedge clk) disable iff (!checking) events.retry_discarded != '0 |-> $past(
      session_end
  ));

  abandoned_write_ends :
  assert property (@(posedge clk) disable iff (!checking) write_abandoned |-> !$past(write_last));

  count_cleared_by_ack :
  assert property (@(posedge clk) disable iff (!checking)
      ack_in_window && !link_up && !retrain && !session_end |=> replay_count == '0);

  // An escalation leaves only behind the last beat of a replay, or at the end of its wait
  escalation_behind_last_beat :
  assert property (@(posedge clk) disable iff (!checking) escalate |-> $past(
      (replay_beat_valid && replay_beat_ready && replay_beat_last) || escalation_bound
  ));
`endif

endmodule

bind um_replay um_replay_checker #(
    .SEQ_BITS(SEQ_BITS),
    .RETRY_FLITS(RETRY_FLITS),
    .FLIT_BEATS(FLIT_BEATS)
) u_replay_checker (
    .clk,
    .rst_n,
    .write_valid(retry.write_valid),
    .write_first(retry.write_first),
    .write_last(retry.write_last),
    .write_crc_valid(retry.write_crc_valid),
    .full(retry.full),
    .replay_pending(retry.replay_pending),
    .replay_start(retry.replay_start),
    .replay_beat_valid(retry.replay_beat_valid),
    .replay_beat_ready(retry.replay_beat_ready),
    .replay_beat_last(retry.replay_beat_last),
    .rx_valid(rx_lc.valid),
    .rx_kind(rx_lc.link_ctrl.kind),
    .rx_seq(rx_lc.link_ctrl.seq[SEQ_BITS-1:0]),
    .link_up(link.link_up),
    .far_expected_seq(link.far_expected_seq[SEQ_BITS-1:0]),
    .retrain(link.retrain),
    .session_end(link.session_end),
    .oldest(u_controller.oldest),
    .next(u_controller.next),
    .window_count(window_count),
    .replay_seq(replay_seq),
    .offer_goback(u_controller.offer_goback),
    .goback_active(u_controller.goback_active),
    .goback_next(u_controller.goback_next),
    .replay_count(u_controller.replay_count),
    .escalation_bound(u_controller.hold.age == '1),
    .write_abandoned(u_controller.write_abandoned),
    .stored_count(u_controller.stored_now),
    .ram_enable(u_buffer.ram_enable),
    .ram_write_enable(u_buffer.ram_write_enable),
    .ram_address(u_buffer.ram_address),
    .stream_active(u_buffer.stream_active),
    .stream_seq(u_buffer.stream_seq),
    .stream_beat(u_buffer.stream_beat),
    .stream_issued(u_buffer.stream_issued),
    .prefetch_issued(u_buffer.prefetch_issued),
    .ring_reserved(u_buffer.ring_reserved),
    .write_count(u_buffer.write_count),
    .write_push(u_buffer.write_push),
    .tail_push(u_buffer.tail_push),
    .tail_valid(u_buffer.tail_valid),
    .tail_crc_in(u_buffer.tail_crc_in),
    .tail_write(u_buffer.tail_write),
    .tail_first(u_buffer.tail_first),
    .tail_selected(u_buffer.tail_selected),
    .read_hazard(u_buffer.read_hazard),
    .read_go(u_buffer.read_go),
    .queued(queued),
    .escalate(alarm.escalate),
    .events
);
