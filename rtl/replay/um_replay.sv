// Retry buffer and replay controller of the transmitter.
// New payload flits are stored by sequence number in a single-port RAM until they are
// acknowledged. Received ACKs and NAKs, the replay timer and the link manager's commands drive
// the window, the go-back replay and the selective queue, and the offered replay is prefetched
// so that the sequencer can stream it at a flit boundary without a bubble. Each slot keeps the
// CRC of the flit's first transmission, which the sequencer sends again on a replay, and the RAM
// keeps check bits that correct a single upset per 64-bit group on the replay read.
module um_replay
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS = SEQ_WIDTH,
    parameter int unsigned RETRY_FLITS = RETRY_DEPTH,
    parameter int unsigned FLIT_BEATS = BEATS_PER_FLIT
) (
    input logic clk,
    input logic rst_n,
    um_retry_if.replay retry,
    um_rx_lc_if.replay rx_lc,
    um_alarm_if.replay alarm,
    um_link_status_if.consumer link,
    input um_config_t config_regs,
    output um_events_t events,
    output logic [6:0] outstanding,
    output fatal_cause_t fatal
);

  // The window is compared in half ranges and the slot comes from the low sequence bits
  if (RETRY_FLITS < 2 || (RETRY_FLITS & (RETRY_FLITS - 1)) != 0
      || RETRY_FLITS >= (1 << (SEQ_BITS - 1)) || RETRY_FLITS > 64) begin : g_bad_depth
    $error("um_replay: RETRY_FLITS must be a power of two below half the sequence space");
  end
  if (FLIT_BEATS < 2 || FLIT_BEATS % 2 != 0 || FLIT_BEATS > BEATS_PER_FLIT) begin : g_bad_beats
    $error("um_replay: FLIT_BEATS must be even, from 2 to BEATS_PER_FLIT");
  end
  if (SEQ_BITS > SEQ_WIDTH) begin : g_bad_seq
    $error("um_replay: SEQ_BITS must not exceed SEQ_WIDTH");
  end

  logic [   SEQ_BITS-1:0] next_seq;
  logic [   SEQ_BITS-1:0] oldest_seq;
  logic [   SEQ_BITS-1:0] window_count;
  logic                   replay_pending;
  logic [   SEQ_BITS-1:0] replay_seq;
  logic                   goback_active;
  logic                   slot_busy;
  logic                   offer_primed;
  logic                   offer_shown;
  logic [            9:0] round_trip;
  logic                   window_broken;
  logic                   window_broken_q;
  logic                   window_event;
  logic                   window_fault;
  logic                   replay_stuck;

  // Queue wiring
  logic                   queue_first_valid;
  logic [   SEQ_BITS-1:0] queue_first_seq;
  logic                   lookup_queued;
  logic                   lookup_recent;
  logic                   queue_set;
  logic                   queue_clear;
  logic                   queue_clear_all;
  logic                   mark_set;
  logic                   mark_clear_all;
  logic                   slot_reuse;
  logic [RETRY_FLITS-1:0] queued;
  logic [RETRY_FLITS-1:0] marked;

  // Events
  logic                   escalate;
  logic                   event_selective;
  logic                   event_goback;
  logic                   event_timeout;
  logic                   event_escalation;
  logic                   event_ignored;
  logic                   event_protocol_error;
  logic [            6:0] event_discarded;

  // Round trip of the current width, zero read as one
  always_comb begin
    case (link.tx_lanes.width)
      WIDTH_X4: round_trip = config_regs.round_trip_x4;
      WIDTH_X2: round_trip = config_regs.round_trip_x2;
      default:  round_trip = config_regs.round_trip_x1;
    endcase
    if (round_trip == '0) begin
      round_trip = 10'd1;
    end
  end

  um_replay_controller #(
      .SEQ_BITS(SEQ_BITS),
      .RETRY_FLITS(RETRY_FLITS)
  ) u_controller (
      .clk,
      .rst_n,
      .rx_valid(rx_lc.valid),
      .rx_kind(rx_lc.link_ctrl.kind),
      .rx_seq(rx_lc.link_ctrl.seq[SEQ_BITS-1:0]),
      .link_is_up(link.state == LINK_UP),
      .link_up(link.link_up),
      .far_expected_seq(link.far_expected_seq[SEQ_BITS-1:0]),
      .retrain(link.retrain),
      .session_end(link.session_end),
      .replay_timeout(config_regs.replay_timeout),
      .escalation_limit(config_regs.escalation_limit),
      .write_first(retry.write_valid & retry.write_first),
      .write_last(retry.write_valid & retry.write_last),
      .replay_start(retry.replay_start),
      .replay_last_taken(retry.replay_beat_valid & retry.replay_beat_ready & retry.replay_beat_last),
      .next_seq,
      .replay_pending,
      .replay_seq,
      .goback_active,
      .queue_first_valid,
      .queue_first_seq,
      .lookup_queued,
      .lookup_recent,
      .queue_set,
      .queue_clear,
      .queue_clear_all,
      .mark_set,
      .mark_clear_all,
      .slot_reuse,
      .oldest_seq,
      .outstanding(window_count),
      .escalate,
      .event_selective,
      .event_goback,
      .event_timeout,
      .event_escalation,
      .event_ignored,
      .event_protocol_error,
      .event_discarded,
      .replay_stuck
  );

  um_replay_queue #(
      .SEQ_BITS(SEQ_BITS),
      .RETRY_FLITS(RETRY_FLITS)
  ) u_queue (
      .clk,
      .rst_n,
      .oldest_seq,
      .outstanding(window_count),
      .round_trip,
      .lookup_seq(rx_lc.link_ctrl.seq[SEQ_BITS-1:0]),
      .lookup_queued,
      .lookup_recent,
      .queue_set,
      .queue_set_seq(rx_lc.link_ctrl.seq[SEQ_BITS-1:0]),
      .queue_clear,
      .queue_clear_seq(replay_seq),
      .queue_clear_all,
      .mark_set,
      .mark_set_seq(replay_seq),
      .mark_clear_all,
      .slot_reuse,
      .slot_reuse_seq(next_seq),
      .first_valid(queue_first_valid),
      .first_seq(queue_first_seq),
      .queued,
      .marked
  );

  um_retry_buffer #(
      .SEQ_BITS(SEQ_BITS),
      .RETRY_FLITS(RETRY_FLITS),
      .FLIT_BEATS(FLIT_BEATS)
  ) u_buffer (
      .clk,
      .rst_n,
      .write_valid(retry.write_valid),
      .write_first(retry.write_first),
      .write_data(retry.write_data),
      .next_seq,
      .write_crc_valid(retry.write_crc_valid),
      .write_crc(retry.write_crc),
      .replay_pending,
      .replay_seq,
      .replay_start(retry.replay_start),
      .replay_beat_valid(retry.replay_beat_valid),
      .replay_beat_ready(retry.replay_beat_ready),
      .replay_beat_data(retry.replay_beat_data),
      .replay_beat_last(retry.replay_beat_last),
      .offer_primed,
      .slot_busy
  );

  // Only the replay fields of the configuration apply here, and the queue and mark vectors are
  // read by the bound checker alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{config_regs, queued, marked};
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequencer side
  // Numbers narrower than the interface are zero-extended
  always_comb begin
    retry.next_seq = '0;
    retry.next_seq[SEQ_BITS-1:0] = next_seq;
    retry.replay_seq = '0;
    retry.replay_seq[SEQ_BITS-1:0] = replay_seq;
  end

  // N - A above the depth needs upsets of two copies of A or N. New flits wait while it lasts,
  // it is counted once as a protocol error, and it is fatal because only a session end repairs it.
  assign window_broken = window_count > SEQ_BITS'(RETRY_FLITS);

  // New flits also wait while a go-back runs and its next flit is not shown. After a start, or an
  // ACK that moves the go-back on, that flit is shown only once its first word is read, and a new
  // flit taken in the gap would go out ahead of the rest of the go-back. The sequencer sends an
  // idle flit instead, and a shown replay always goes ahead of a new flit.
  assign retry.full = (window_count >= SEQ_BITS'(RETRY_FLITS)) | slot_busy
      | (goback_active & ~offer_shown);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_broken_q <= 1'b0;
      window_event    <= 1'b0;
    end else begin
      window_broken_q <= window_broken;
      window_event    <= window_broken & ~window_broken_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || link.session_end) begin
      window_fault <= 1'b0;
    end else if (window_broken) begin
      window_fault <= 1'b1;
    end
  end

  always_comb begin
    fatal = '0;
    fatal.replay_stuck = replay_stuck;
    fatal.transmit_state = window_fault;
  end

  // The sequencer sees an offer once the retry buffer has read its first word
  assign offer_shown = replay_pending & offer_primed;
  assign retry.replay_pending = offer_shown;
  assign outstanding = 7'(window_count);
  assign alarm.escalate = escalate;

  // Only our own event fields are driven
  always_comb begin
    events = '0;
    events.replay_selective = event_selective;
    events.replay_goback = event_goback;
    events.replay_timeout = event_timeout;
    events.replay_escalation = event_escalation;
    events.ack_nak_ignored = event_ignored;
    events.protocol_error = event_protocol_error | window_event;
    events.retry_discarded = event_discarded;
  end

endmodule
