// Test plan cover points on the link's internal interfaces
module um_cover_points
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Transmit side
    input logic                       tx_beat_valid,
    input logic                       tx_beat_ready,
    input logic                       tx_beat_first,
    // Only the kinds, credit counters and flit types of these are read
    /* verilator lint_off UNUSEDSIGNAL */
    input link_ctrl_t                 tx_link_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [SEQ_WIDTH-1:0] next_seq,
    input logic                       replay_start,
    input logic       [SEQ_WIDTH-1:0] replay_seq,
    input logic       [          6:0] retry_outstanding,

    // Receive side
    input logic                                               result_valid,
    input logic       [HEADER_BYTES+LINK_CTRL_BYTES-1:0][7:0] result_header,
    input logic                                               good_control,
    input logic                                               good_traffic,
    input logic                                               bad_flit,
    input logic       [                   SEQ_WIDTH-1:0]      expected_seq,
    input logic                                               rx_lc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input link_ctrl_t                                         rx_link_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [                             5:0]      hold_occupancy,
    input logic                                               release_valid,
    input logic                                               release_ready,
    input logic                                               release_first,
    input logic       [          RECORD_COUNT_WIDTH-1:0]      release_record_count,
    input directory_t                                         release_directory,

    // Credits, lanes and link control
    input credit_counters_t grant_counter,
    input logic             lanes_reversed,
    input link_state_e      state,
    input link_width_e      tx_width,
    input logic             session_end,
    input logic             escalate,
    input fatal_cause_t     fatal,
    // Only the replay, hold-overflow and degrade events are read
    /* verilator lint_off UNUSEDSIGNAL */
    input um_events_t       events
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NUM_STATES = int'(LINK_FAILED) + 1;

  logic                              tx_first_taken;
  /* verilator lint_off UNUSEDSIGNAL */
  flit_header_t                      result_flit_header;
  link_ctrl_t                        result_link_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  flit_type_e                        verdict_type            [2];
  lc_kind_e                          verdict_kind            [2];
  logic                              history_valid;
  link_state_e                       previous_state;
  logic             [ SEQ_WIDTH-1:0] previous_next_seq;
  logic             [ SEQ_WIDTH-1:0] previous_expected;
  logic                              previous_session_end;
  credit_counters_t                  previous_grant;
  credit_counters_t                  last_received_credit;
  logic                              received_credit_valid;
  logic                              grant_restart_pending;
  logic                              goback_received;
  logic             [NUM_STATES-1:0] state_entered;
  logic                              grant_wrapped;
  logic                              received_credit_wrapped;
  logic                              directory_taken;
  logic                              has_position;
  logic                              has_reserved;
  logic                              has_pause;
  logic                              has_abort;
  logic                              has_pad;
  logic                              has_start;

  // Sent link control
  assign tx_first_taken = tx_beat_valid && tx_beat_ready && tx_beat_first;

  // The receive verdict comes two cycles after the decoder's result, so the received type
  // and link-control kind are delayed to line up with it.
  assign result_flit_header = flit_header_t'({result_header[1], result_header[0]});
  assign result_link_ctrl = link_ctrl_t'({
    result_header[5], result_header[4], result_header[3], result_header[2]
  });

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_type[0] <= FLIT_PAYLOAD;
      verdict_type[1] <= FLIT_PAYLOAD;
      verdict_kind[0] <= LC_NONE;
      verdict_kind[1] <= LC_NONE;
    end else begin
      if (result_valid) begin
        verdict_type[0] <= result_flit_header.flit_type;
        verdict_kind[0] <= result_link_ctrl.kind;
      end
      verdict_type[1] <= verdict_type[0];
      verdict_kind[1] <= verdict_kind[0];
    end
  end

  // Previous-cycle values
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_valid <= 1'b0;
      previous_state <= LINK_DISABLED;
      previous_next_seq <= '0;
      previous_expected <= '0;
      previous_session_end <= 1'b0;
      previous_grant <= '0;
      goback_received <= 1'b0;
    end else begin
      history_valid <= 1'b1;
      previous_state <= state;
      previous_next_seq <= next_seq;
      previous_expected <= expected_seq;
      previous_session_end <= session_end;
      previous_grant <= grant_counter;
      goback_received <= rx_lc_valid && rx_link_ctrl.kind == LC_GOBACK;
    end
  end

  // The grant counters restart some cycles after a session end, once the unpacker is idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_restart_pending <= 1'b0;
    end else if (session_end) begin
      grant_restart_pending <= 1'b1;
    end else if (grant_counter == '0) begin
      grant_restart_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || session_end) begin
      received_credit_valid <= 1'b0;
      last_received_credit  <= '0;
    end else if (rx_lc_valid) begin
      received_credit_valid <= 1'b1;
      last_received_credit  <= rx_link_ctrl.credit;
    end
  end

  // State entries
  always_comb begin
    state_entered = '0;
    if (history_valid && state != previous_state) begin
      state_entered[state] = 1'b1;
    end
  end

  // Counter wraps: a value below the previous one that no session end explains
  always_comb begin
    grant_wrapped = 1'b0;
    received_credit_wrapped = 1'b0;
    for (int unsigned class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (grant_counter[class_index] < previous_grant[class_index]) begin
        grant_wrapped = 1'b1;
      end
      if (rx_link_ctrl.credit[class_index] < last_received_credit[class_index]) begin
        received_credit_wrapped = 1'b1;
      end
    end
    grant_wrapped = grant_wrapped && history_valid && !grant_restart_pending;
    received_credit_wrapped = received_credit_wrapped && rx_lc_valid && received_credit_valid;
  end

  // Record codes in a released flit's directory
  assign directory_taken = release_valid && release_ready && release_first;

  always_comb begin
    has_position = 1'b0;
    has_reserved = 1'b0;
    has_pause = 1'b0;
    has_abort = 1'b0;
    has_pad = 1'b0;
    has_start = 1'b0;
    for (int unsigned index = 0; index < MAX_RECORDS; index++) begin
      if (RECORD_COUNT_WIDTH'(index) < release_record_count) begin
        case (release_directory[index].code)
          RECORD_RESERVED: has_reserved = 1'b1;
          RECORD_PAUSE: has_pause = 1'b1;
          RECORD_ABORT: has_abort = 1'b1;
          RECORD_PAD: has_pad = 1'b1;
          RECORD_START: has_start = 1'b1;
          default: has_position = 1'b1;
        endcase
      end
    end
  end

  // Received flits by type and verdict
  rx_payload_good :
  cover property (@(posedge clk) disable iff (!rst_n)
    good_traffic && verdict_type[1] == FLIT_PAYLOAD);
  rx_payload_bad :
  cover property (@(posedge clk) disable iff (!rst_n) bad_flit && verdict_type[1] == FLIT_PAYLOAD);
  rx_idle_good :
  cover property (@(posedge clk) disable iff (!rst_n) good_traffic && verdict_type[1] == FLIT_IDLE);
  rx_idle_bad :
  cover property (@(posedge clk) disable iff (!rst_n) bad_flit && verdict_type[1] == FLIT_IDLE);
  rx_control_good :
  cover property (@(posedge clk) disable iff (!rst_n)
    good_control && verdict_type[1] == FLIT_CONTROL);
  rx_control_bad :
  cover property (@(posedge clk) disable iff (!rst_n) bad_flit && verdict_type[1] == FLIT_CONTROL);

  // Link control sent, read from beat 0 of each flit
  tx_lc_none :
  cover property (@(posedge clk) disable iff (!rst_n)
    tx_first_taken && tx_link_ctrl.kind == LC_NONE);
  tx_lc_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
    tx_first_taken && tx_link_ctrl.kind == LC_ACK);
  tx_lc_nak :
  cover property (@(posedge clk) disable iff (!rst_n)
    tx_first_taken && tx_link_ctrl.kind == LC_NAK);
  tx_lc_goback :
  cover property (@(posedge clk) disable iff (!rst_n)
    tx_first_taken && tx_link_ctrl.kind == LC_GOBACK);

  // Link control received in good flits (kind none only in control flits)
  rx_lc_none :
  cover property (@(posedge clk) disable iff (!rst_n) good_control && verdict_kind[1] == LC_NONE);
  rx_lc_ack :
  cover property (@(posedge clk) disable iff (!rst_n) rx_lc_valid && rx_link_ctrl.kind == LC_ACK);
  rx_lc_nak :
  cover property (@(posedge clk) disable iff (!rst_n) rx_lc_valid && rx_link_ctrl.kind == LC_NAK);
  rx_lc_goback :
  cover property (@(posedge clk) disable iff (!rst_n)
    rx_lc_valid && rx_link_ctrl.kind == LC_GOBACK);

  // Replay
  replay_selective :
  cover property (@(posedge clk) disable iff (!rst_n) events.replay_selective);
  replay_goback_nak :
  cover property (@(posedge clk) disable iff (!rst_n) goback_received && events.replay_goback);
  replay_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) events.replay_timeout);
  replay_escalation :
  cover property (@(posedge clk) disable iff (!rst_n) escalate);
  replay_across_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) replay_start && next_seq < replay_seq);
  retry_full :
  cover property (@(posedge clk) disable iff (!rst_n) retry_outstanding == 7'(RETRY_DEPTH));

  // Hold buffer
  hold_1 :
  cover property (@(posedge clk) disable iff (!rst_n) hold_occupancy == 6'd1);
  hold_16 :
  cover property (@(posedge clk) disable iff (!rst_n) hold_occupancy == 6'd16);
  hold_32 :
  cover property (@(posedge clk) disable iff (!rst_n) hold_occupancy == 6'(HOLD_DEPTH));
  hold_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) events.hold_overflow);

  // Received directories and messages
  record_position :
  cover property (@(posedge clk) disable iff (!rst_n) directory_taken && has_position);
  record_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) directory_taken && has_reserved);
  record_pause :
  cover property (@(posedge clk) disable iff (!rst_n) directory_taken && has_pause);
  record_abort :
  cover property (@(posedge clk) disable iff (!rst_n) directory_taken && has_abort);
  record_pad :
  cover property (@(posedge clk) disable iff (!rst_n) directory_taken && has_pad);
  record_start :
  cover property (@(posedge clk) disable iff (!rst_n) directory_taken && has_start);

  // A flit without records continues the open message from the previous flit into the next
  message_three_flits :
  cover property (@(posedge clk) disable iff (!rst_n)
    directory_taken && release_record_count == '0);

  // Link states entered
  state_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) state_entered[LINK_DISABLED]);
  state_lock :
  cover property (@(posedge clk) disable iff (!rst_n) state_entered[LINK_LOCK]);
  state_exchange :
  cover property (@(posedge clk) disable iff (!rst_n) state_entered[LINK_EXCHANGE]);
  state_check :
  cover property (@(posedge clk) disable iff (!rst_n) state_entered[LINK_CHECK]);
  state_up :
  cover property (@(posedge clk) disable iff (!rst_n) state_entered[LINK_UP]);
  state_retrain :
  cover property (@(posedge clk) disable iff (!rst_n) state_entered[LINK_RETRAIN]);
  state_failed :
  cover property (@(posedge clk) disable iff (!rst_n) state_entered[LINK_FAILED]);

  // Widths and lanes while up
  width_x4 :
  cover property (@(posedge clk) disable iff (!rst_n) state == LINK_UP && tx_width == WIDTH_X4);
  width_x2 :
  cover property (@(posedge clk) disable iff (!rst_n) state == LINK_UP && tx_width == WIDTH_X2);
  width_x1 :
  cover property (@(posedge clk) disable iff (!rst_n) state == LINK_UP && tx_width == WIDTH_X1);
  lane_reversal :
  cover property (@(posedge clk) disable iff (!rst_n) state == LINK_UP && lanes_reversed);
  degrade :
  cover property (@(posedge clk) disable iff (!rst_n) events.degrade);
  session_ended :
  cover property (@(posedge clk) disable iff (!rst_n) session_end);
  fatal_error :
  cover property (@(posedge clk) disable iff (!rst_n) |fatal);

  // Sequence numbers and credit counters wrapping
  tx_seq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    history_valid && !previous_session_end && next_seq < previous_next_seq);
  rx_seq_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    history_valid && !previous_session_end && expected_seq < previous_expected);
  credit_grant_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) grant_wrapped);
  credit_receive_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) received_credit_wrapped);

endmodule

bind um_link um_cover_points u_cover_points (
    .clk,
    .rst_n,
    .tx_beat_valid(tx_beat.valid),
    .tx_beat_ready(tx_beat.ready),
    .tx_beat_first(tx_beat.first),
    .tx_link_ctrl(tx_beat.data[um_pkg::LINK_CTRL_BYTE*8+:um_pkg::LINK_CTRL_BYTES*8]),
    .next_seq(retry.next_seq),
    .replay_start(retry.replay_start),
    .replay_seq(retry.replay_seq),
    .retry_outstanding,
    .result_valid(fec_rx.result_valid),
    .result_header(fec_rx.result_header),
    .good_control(rx_status.good_control),
    .good_traffic(rx_status.good_traffic),
    .bad_flit(rx_status.bad_flit),
    .expected_seq(rx_status.expected_seq),
    .rx_lc_valid(rx_lc.valid),
    .rx_link_ctrl(rx_lc.link_ctrl),
    .hold_occupancy,
    .release_valid(released.valid),
    .release_ready(released.ready),
    .release_first(released.first),
    .release_record_count(released.record_count),
    .release_directory(released.directory),
    .grant_counter(credit.grant_counter),
    .lanes_reversed(lane_status.reversed),
    .state(link.state),
    .tx_width(link.tx_lanes.width),
    .session_end(link.session_end),
    .escalate(alarm.escalate),
    .fatal(alarm.fatal),
    .events
);
