// Transmit window and replay decisions: A and N, the go-back in progress, the replay timer, the
// replay count of flit A and the offer to the sequencer.
// Received link control, the timer, the sequencer's starts and the link manager's commands are
// all applied in the cycle they arrive. The offer is registered from the state at the start of
// the cycle and is withdrawn for one cycle whenever that cycle's events could have made it wrong,
// so the sequencer never starts a flit that was freed before the offer was shown. An escalation
// is held until the sequencer has taken the last beat of the replay that reached the limit. A and
// N are triplicated, and a flit that escalates to retrain again and again without A moving ends
// the link with a fatal error.
module um_replay_controller
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS = SEQ_WIDTH,
    parameter int unsigned RETRY_FLITS = RETRY_DEPTH,
    // Escalations in a row with no flit freed between them before the link is failed
    parameter int unsigned RETRAIN_LIMIT = 4
) (
    input logic clk,
    input logic rst_n,

    // Received link control
    input logic                    rx_valid,
    input lc_kind_e                rx_kind,
    input logic     [SEQ_BITS-1:0] rx_seq,

    // Link manager
    input logic                link_is_up,
    input logic                link_up,
    input logic [SEQ_BITS-1:0] far_expected_seq,
    input logic                retrain,
    input logic                session_end,

    // Configuration
    input logic [15:0] replay_timeout,
    input logic [ 3:0] escalation_limit,

    // Sequencer
    input  logic                write_first,
    input  logic                write_last,
    input  logic                replay_start,
    input  logic                replay_last_taken,
    output logic [SEQ_BITS-1:0] next_seq,
    output logic                replay_pending,
    output logic [SEQ_BITS-1:0] replay_seq,
    output logic                goback_active,

    // Selective queue
    input  logic                queue_first_valid,
    input  logic [SEQ_BITS-1:0] queue_first_seq,
    input  logic                lookup_queued,
    input  logic                lookup_recent,
    output logic                queue_set,
    output logic                queue_clear,
    output logic                queue_clear_all,
    output logic                mark_set,
    output logic                mark_clear_all,
    output logic                slot_reuse,

    // Window
    output logic [SEQ_BITS-1:0] oldest_seq,
    output logic [SEQ_BITS-1:0] outstanding,

    // Events, one cycle after their cause
    output logic       escalate,
    output logic       event_selective,
    output logic       event_goback,
    output logic       event_timeout,
    output logic       event_escalation,
    output logic       event_ignored,
    output logic       event_protocol_error,
    output logic [6:0] event_discarded,

    // Fatal, kept until the session ends
    output logic replay_stuck
);

  localparam logic [SEQ_BITS-1:0] HALF_RANGE = SEQ_BITS'(1) << (SEQ_BITS - 1);
  localparam logic [3:0] COUNT_MAX = '1;
  localparam int unsigned STALL_BITS = $clog2(RETRAIN_LIMIT + 1);
  localparam logic [STALL_BITS-1:0] STALL_LIMIT = STALL_BITS'(RETRAIN_LIMIT);
  localparam int unsigned STORED_BITS = 7;
  localparam logic [STORED_BITS-1:0] STORED_MAX = STORED_BITS'(RETRY_FLITS);
  localparam int unsigned HOLD_AGE_BITS = 7;
  localparam logic [HOLD_AGE_BITS-1:0] HOLD_AGE_LIMIT = '1;

  // Escalation hold: waiting for the counted go-back's first start, or for the last beat of the
  // counted replay
  typedef enum logic [1:0] {
    HOLD_IDLE  = 2'd0,
    HOLD_START = 2'd1,
    HOLD_SEND  = 2'd2
  } hold_phase_e;

  typedef struct packed {
    hold_phase_e              phase;
    logic [HOLD_AGE_BITS-1:0] age;
  } hold_t;

  localparam hold_t HOLD_CLEAR = '{phase: HOLD_IDLE, age: '0};

  // Window and go-back
  logic [SEQ_BITS-1:0] oldest;
  logic [SEQ_BITS-1:0] next;
  logic [SEQ_BITS-1:0] goback_next;
  logic [SEQ_BITS-1:0] goback_from;
  logic [        15:0] timer;
  logic [         3:0] replay_count;
  logic                write_open;
  logic                write_abandoned;

  // Offer register
  logic                offer_valid;
  logic [SEQ_BITS-1:0] offer_seq;
  logic                offer_goback;

  // Decoded link control
  logic                lc_usable;
  logic [SEQ_BITS-1:0] oldest_before;
  logic [SEQ_BITS-1:0] distance;
  logic                in_window;
  logic                is_ack;
  logic                is_nak;
  logic                is_goback;
  logic                ack_frees;
  logic                ack_repeat;
  logic                ack_error;
  logic                nak_covered;
  logic                nak_queues;
  logic                goback_repeat;
  logic                goback_by_nak;
  logic                ignored;

  // Timer
  logic                timer_running;
  logic [        15:0] timeout_cycles;
  logic                timer_expired;

  // Link-up
  logic                link_up_usable;
  logic                far_in_window;
  logic [SEQ_BITS-1:0] link_up_from;

  // Go-back start from any cause
  logic                goback_start;
  logic [SEQ_BITS-1:0] goback_start_seq;
  logic                goback_counted;

  // Replay start
  logic                start_goback;
  logic                start_selective;

  // Next state
  logic [SEQ_BITS-1:0] oldest_next;
  logic [SEQ_BITS-1:0] next_next;
  logic                goback_active_next;
  logic [SEQ_BITS-1:0] goback_next_next;
  logic [SEQ_BITS-1:0] goback_from_next;
  logic [SEQ_BITS-1:0] goback_advanced;
  logic                selective_of_oldest;
  logic                count_step;
  logic                count_cleared;
  logic [         3:0] count_stepped;
  logic [         3:0] count_next;
  logic [         3:0] escalation_threshold;
  logic                escalation_ready;
  logic                escalation_now;
  logic                offer_d_valid;
  logic [SEQ_BITS-1:0] offer_d_seq;
  logic                offer_d_goback;
  logic                offer_withdraw;

  // Modulo range test, the same as (value - low) < (high - low). The received number is compared
  // with both ends directly and the wrap is found from the two ends alone, which keeps the
  // subtraction off the path from the received link control.
  function automatic logic in_range(input logic [SEQ_BITS-1:0] low, input logic [SEQ_BITS-1:0] high,
                                    input logic [SEQ_BITS-1:0] value);
    if (low > high) begin
      return (value >= low) || (value < high);
    end
    return (value >= low) && (value < high);
  endfunction

  assign oldest_seq = oldest;
  assign next_seq = next;
  assign outstanding = next - oldest;
  assign replay_pending = offer_valid;
  assign replay_seq = offer_seq;

  // Link control. A command from the link manager in the same cycle takes precedence and the
  // link control is dropped, which is safe because ACKs are cumulative and the command either
  // clears or restarts the replays.
  assign lc_usable = rx_valid & ~link_up & ~retrain & ~session_end;
  assign oldest_before = oldest - 1'b1;
  assign distance = rx_seq - oldest;
  assign in_window = in_range(oldest, next, rx_seq);
  assign is_ack = lc_usable & (rx_kind == LC_ACK);
  assign is_nak = lc_usable & (rx_kind == LC_NAK);
  assign is_goback = lc_usable & (rx_kind == LC_GOBACK);

  assign ack_frees = is_ack & in_window;
  assign ack_repeat = is_ack & (rx_seq == oldest_before);
  assign ack_error = is_ack & ~in_window & ~ack_repeat & ((rx_seq - next) < HALF_RANGE);

  assign nak_covered = goback_active & in_range(goback_next, next, rx_seq);
  assign nak_queues = is_nak & in_window & ~lookup_queued & ~lookup_recent & ~nak_covered
      & ~timer_expired;

  assign goback_repeat = goback_active & (rx_seq == goback_from);
  assign goback_by_nak = is_goback & in_window & ~goback_repeat;

  assign ignored = (is_ack & ~in_window & ~ack_repeat & ~ack_error) | (is_nak & ~nak_queues)
      | (is_goback & ~goback_by_nak);

  // Replay timer
  assign timer_running = link_is_up & (outstanding != '0);
  assign timeout_cycles = (replay_timeout == '0) ? 16'd1 : replay_timeout;
  assign timer_expired = timer_running & (timer >= timeout_cycles - 1'b1) & ~ack_frees
      & ~goback_by_nak & ~link_up & ~retrain & ~session_end;

  // Link-up frees before the far end's E. A number outside A..N frees nothing, and the
  // go-back then starts from A.
  assign link_up_usable = link_up & ~session_end & ~retrain;
  assign far_in_window = (far_expected_seq - oldest) <= outstanding;
  assign link_up_from = far_in_window ? far_expected_seq : oldest;

  always_comb begin
    goback_counted = 1'b0;
    if (link_up_usable) begin
      goback_start_seq = link_up_from;
      goback_start = link_up_from != next;
    end else if (goback_by_nak) begin
      goback_start_seq = rx_seq;
      goback_start = 1'b1;
      goback_counted = 1'b1;
    end else begin
      goback_start_seq = oldest;
      goback_start = timer_expired;
      goback_counted = timer_expired;
    end
  end

  assign start_goback = replay_start & offer_goback;
  assign start_selective = replay_start & ~offer_goback;

  // Window
  always_comb begin
    oldest_next = oldest;
    next_next   = next;
    if (session_end) begin
      oldest_next = '0;
      next_next   = '0;
    end else begin
      if (link_up_usable) begin
        oldest_next = link_up_from;
      end else if (ack_frees) begin
        oldest_next = rx_seq + 1'b1;
      end else if (goback_by_nak) begin
        oldest_next = rx_seq;
      end
      if (write_last && !write_abandoned) begin
        next_next = next + 1'b1;
      end
    end
  end

  // Go-back. A start moves the next number on, and an ACK that frees past it moves it to the new
  // A. The go-back ends when its next number reaches N.
  always_comb begin
    goback_advanced = start_goback ? offer_seq + 1'b1 : goback_next;
    if (ack_frees && !in_range(oldest, goback_advanced, rx_seq)) begin
      goback_advanced = rx_seq + 1'b1;
    end
    goback_active_next = goback_active;
    goback_next_next   = goback_advanced;
    goback_from_next   = goback_from;
    if (session_end || retrain) begin
      goback_active_next = 1'b0;
    end else if (goback_start) begin
      goback_active_next = 1'b1;
      goback_next_next   = goback_start_seq;
      goback_from_next   = goback_start_seq;
    end else if (link_up_usable) begin
      goback_active_next = 1'b0;
    end else if (goback_active && goback_advanced == next) begin
      goback_active_next = 1'b0;
    end
  end

  // Replay count of flit A
  // A counted go-back is itself a start, so it never meets a selective replay of A and the count
  // steps by one at most. The stepped count and its escalation are found from registers, and the
  // link control only selects them.
  assign selective_of_oldest = start_selective & (offer_seq == oldest) & ~goback_start;
  assign escalation_threshold = (escalation_limit == '0) ? 4'd1 : escalation_limit;
  assign count_step = goback_counted | selective_of_oldest;
  assign count_cleared = ack_frees | retrain | session_end;
  assign count_stepped = (replay_count == COUNT_MAX) ? COUNT_MAX : replay_count + 1'b1;
  assign escalation_ready = (replay_count < escalation_threshold)
      & (count_stepped >= escalation_threshold);
  assign escalation_now = escalation_ready & count_step & ~count_cleared;

  always_comb begin
    if (count_cleared) begin
      count_next = '0;
    end else if (count_step) begin
      count_next = count_stepped;
    end else begin
      count_next = replay_count;
    end
  end

  // Escalation hold
  hold_t hold;
  hold_t hold_next;
  logic  hold_busy;
  logic  escalation_release;

  // The retrain flush drops a flit whose beat 0 has not left, so the escalation waits until the
  // sequencer has taken the last beat of the replay that reached the limit, or of the first flit
  // of a counted go-back. A selective replay of A is counted at its start, and a go-back's first
  // start comes later. The age bounds the wait for a replay that is never sent, and an escalation
  // that reaches the limit again while one waits joins it. A retrain or session end drops it.
  assign escalation_release = (((hold.phase == HOLD_SEND) & replay_last_taken)
      | ((hold.phase != HOLD_IDLE) & (hold.age == HOLD_AGE_LIMIT))) & ~retrain & ~session_end;
  assign hold_busy = (hold.phase != HOLD_IDLE) & ~escalation_release & ~retrain & ~session_end;

  always_comb begin
    hold_next = HOLD_CLEAR;
    if (escalation_now) begin
      hold_next.phase = selective_of_oldest ? HOLD_SEND : HOLD_START;
      hold_next.age   = hold_busy ? hold.age + 1'b1 : HOLD_AGE_BITS'(1);
    end else if (hold_busy) begin
      hold_next.phase = ((hold.phase == HOLD_START) & start_goback) ? HOLD_SEND : hold.phase;
      hold_next.age   = hold.age + 1'b1;
    end
  end

  // Offer: the go-back first, then the oldest queued selective replay
  always_comb begin
    if (goback_active) begin
      offer_d_valid  = 1'b1;
      offer_d_seq    = goback_next;
      offer_d_goback = 1'b1;
    end else begin
      offer_d_valid  = queue_first_valid;
      offer_d_seq    = queue_first_seq;
      offer_d_goback = 1'b0;
    end
    offer_withdraw = replay_start | goback_start | link_up_usable | retrain | session_end
        | (ack_frees & ~in_range(oldest, offer_d_seq, rx_seq));
  end

  // Flits held in the retry buffer
  // N - A is the count while the window is whole. After two upsets of A or N it is not, so we
  // also count the flits written and freed by the window's own moves. The count lags by a cycle
  // to keep it off the link-control path, and it saturates at the depth.
  logic [   SEQ_BITS-1:0] freed_now;
  logic [   SEQ_BITS-1:0] freed;
  logic                   stored_write;
  logic [STORED_BITS-1:0] stored_count;
  logic [STORED_BITS-1:0] stored_kept;
  logic [STORED_BITS-1:0] stored_now;
  logic                   window_whole;

  always_comb begin
    freed_now = '0;
    if (link_up_usable) begin
      freed_now = link_up_from - oldest;
    end else if (ack_frees) begin
      freed_now = rx_seq - oldest_before;
    end else if (goback_by_nak) begin
      freed_now = distance;
    end
  end

  always_comb begin
    if (freed >= SEQ_BITS'(stored_count)) begin
      stored_kept = '0;
    end else begin
      stored_kept = stored_count - STORED_BITS'(freed);
    end
    stored_now = stored_kept;
    if (stored_write && stored_kept != STORED_MAX) begin
      stored_now = stored_kept + 1'b1;
    end
  end

  assign window_whole = outstanding <= SEQ_BITS'(RETRY_FLITS);

  always_ff @(posedge clk) begin
    if (!rst_n || session_end) begin
      freed        <= '0;
      stored_write <= 1'b0;
      stored_count <= '0;
    end else begin
      freed        <= freed_now;
      stored_write <= write_last && !write_abandoned;
      stored_count <= stored_now;
    end
  end

  // Escalations since A last moved. A session end starts over.
  // A moves on a link-up to a new number, on any ACK that frees (A + distance + 1 never wraps
  // back to A), and on a go-back NAK past A. Testing these causes instead of the next A, and
  // choosing between counts made from registers, keeps the adder and compare off the path.
  logic                  progress;
  logic [STALL_BITS-1:0] stalled_retrains;
  logic [STALL_BITS-1:0] stalled_raised;
  logic [STALL_BITS-1:0] stalled_next;
  logic                  stalled_at_limit;

  assign progress = link_up_usable ? (link_up_from != oldest)
      : (ack_frees | (goback_by_nak & (rx_seq != oldest)));
  assign stalled_raised = (stalled_retrains == STALL_LIMIT) ? STALL_LIMIT : stalled_retrains + 1'b1;

  always_comb begin
    if (progress) begin
      stalled_next = escalation_release ? STALL_BITS'(1) : '0;
      stalled_at_limit = escalation_release & (STALL_LIMIT == STALL_BITS'(1));
    end else if (escalation_release) begin
      stalled_next = stalled_raised;
      stalled_at_limit = stalled_raised == STALL_LIMIT;
    end else begin
      stalled_next = stalled_retrains;
      stalled_at_limit = stalled_retrains == STALL_LIMIT;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || session_end) begin
      stalled_retrains <= '0;
      replay_stuck     <= 1'b0;
    end else begin
      stalled_retrains <= stalled_next;
      if (stalled_at_limit) begin
        replay_stuck <= 1'b1;
      end
    end
  end

  // Queue and mark updates
  assign queue_set = nak_queues;
  assign queue_clear = start_selective;
  assign queue_clear_all = goback_start | link_up_usable | retrain | session_end;
  assign mark_set = replay_start;
  assign mark_clear_all = retrain | session_end;
  assign slot_reuse = write_first;

  // A and N in three copies each, so that a single upset is voted out in the next cycle. They
  // load every cycle from a value computed from the vote, which also scrubs the copies.
  um_vote_reg #(
      .WIDTH(SEQ_BITS),
      .RESET_VALUE('0)
  ) u_oldest (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (oldest_next),
      .q   (oldest)
  );

  um_vote_reg #(
      .WIDTH(SEQ_BITS),
      .RESET_VALUE('0)
  ) u_next (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (next_next),
      .q   (next)
  );

  // The held escalation too, because a lost one never comes again while the count stays at the
  // limit, and a false one retrains a link that is up
  um_vote_reg #(
      .WIDTH($bits(hold_t)),
      .RESET_VALUE(HOLD_CLEAR)
  ) u_hold (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (hold_next),
      .q   (hold)
  );

  // State
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      goback_active   <= 1'b0;
      goback_next     <= '0;
      goback_from     <= '0;
      timer           <= '0;
      replay_count    <= '0;
      write_open      <= 1'b0;
      write_abandoned <= 1'b0;
      offer_valid     <= 1'b0;
      offer_seq       <= '0;
      offer_goback    <= 1'b0;
    end else begin
      goback_active <= goback_active_next;
      goback_next   <= goback_next_next;
      goback_from   <= goback_from_next;
      replay_count  <= count_next;

      if (!timer_running || ack_frees || goback_start) begin
        timer <= '0;
      end else if (timer != '1) begin
        timer <= timer + 1'b1;
      end

      // A session end leaves the flit being written out of the new session
      if (write_first) begin
        write_open <= 1'b1;
      end else if (write_last) begin
        write_open <= 1'b0;
      end
      if (write_last) begin
        write_abandoned <= 1'b0;
      end else if (session_end && (write_open || write_first)) begin
        write_abandoned <= 1'b1;
      end

      offer_valid  <= offer_d_valid & ~offer_withdraw;
      offer_seq    <= offer_d_seq;
      offer_goback <= offer_d_goback;
    end
  end

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      escalate             <= 1'b0;
      event_selective      <= 1'b0;
      event_goback         <= 1'b0;
      event_timeout        <= 1'b0;
      event_escalation     <= 1'b0;
      event_ignored        <= 1'b0;
      event_protocol_error <= 1'b0;
      event_discarded      <= '0;
    end else begin
      escalate             <= escalation_release;
      event_selective      <= start_selective;
      event_goback         <= goback_start;
      event_timeout        <= timer_expired;
      event_escalation     <= escalation_release;
      event_ignored        <= ignored;
      event_protocol_error <= ack_error | (link_up_usable & ~far_in_window);
      if (!session_end) begin
        event_discarded <= '0;
      end else if (window_whole) begin
        event_discarded <= 7'(outstanding);
      end else begin
        event_discarded <= stored_now;
      end
    end
  end

endmodule
