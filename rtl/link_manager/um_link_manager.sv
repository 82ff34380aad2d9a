// Link training, parameter exchange, link-up, retrain, degrade and the
// failed state. The state machine below takes registered copies of the lane,
// receive, alarm and hold buffer inputs. Far parameters come through
// um_param_filter, the session rules sit in um_session and the lane sets in
// um_lane_choice. The state, lane sets, session flags, the commands to other
// units and the inputs that can move the state or end the session are held in
// vote registers, and every link output is a flop or a small decode of flops.
module um_link_manager
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    um_lane_status_if.manager lane_status,
    um_rx_status_if.manager rx_status,
    um_alarm_if.manager alarm,
    um_link_status_if.manager link,
    input logic hold_empty,
    // Only the training, check and degrade fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input um_config_t config_regs,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic link_restart,
    input logic retrain_request,
    output um_status_t status,
    output um_events_t events
);

  localparam int unsigned TIMER_WIDTH = 20;
  localparam logic [TIMER_WIDTH-1:0] SETTLE_CYCLES = TIMER_WIDTH'(4 * BLOCK_PERIOD);
  localparam logic [TIMER_WIDTH-1:0] RETRAIN_CYCLES = TIMER_WIDTH'(2 * BLOCK_PERIOD);
  localparam int unsigned PASS_WIDTH = 4;
  localparam int unsigned STATE_BITS = $bits(link_state_e);

  typedef struct packed {
    lane_map_t            tx_lanes;
    lane_map_t            rx_lanes;
    logic [NUM_LANES-1:0] tx_active;
    logic [NUM_LANES-1:0] rx_active;
  } lane_set_t;

  // Registered inputs
  logic         [  NUM_LANES-1:0]      lane_good_q;
  logic         [  NUM_LANES-1:0]      block_error_q;
  logic                                param_valid_q;
  param_block_t                        param_q;
  logic                                good_control_q;
  logic                                good_traffic_q;
  logic                                bad_flit_q;
  logic         [  SEQ_WIDTH-1:0]      expected_seq_q;
  logic                                corrected_valid_q;
  logic         [  NUM_LANES-1:0][1:0] lane_corrected_q;
  logic                                escalate_q;
  logic                                fatal_q;
  logic                                hold_empty_q;
  logic         [  NUM_LANES+1:0]      input_votes;
  logic         [            1:0]      session_input_votes;

  // State
  link_state_e                         state;
  link_state_e                         next_state;
  logic         [ STATE_BITS-1:0]      state_bits;
  lane_set_t                           lane_set;
  tx_mode_e                            tx_mode;
  tx_mode_e                            tx_mode_next;
  logic         [            2:0]      mode_votes;
  logic         [TIMER_WIDTH-1:0]      state_timer;
  logic         [  NUM_LANES-1:0]      allowed_lanes;
  logic         [  NUM_LANES-1:0]      frozen_mask;
  logic         [ PASS_WIDTH-1:0]      pass_count;
  logic                                own_passed;
  lane_map_t                           tx_lanes;
  lane_map_t                           rx_lanes;
  logic         [  NUM_LANES-1:0]      tx_active;
  logic         [  NUM_LANES-1:0]      rx_active;
  logic         [  NUM_LANES-1:0]      far_mask;
  logic                                link_up_pulse;
  logic         [  SEQ_WIDTH-1:0]      link_up_seq;
  logic                                retrain_pulse;
  logic                                retrain_event;
  logic                                retrain_entry;
  logic         [  SEQ_WIDTH-1:0]      link_up_seq_next;
  logic         [    SEQ_WIDTH:0]      link_up_votes;
  logic         [            1:0]      retrain_votes;

  // Decisions
  logic         [  NUM_LANES-1:0]      config_lanes;
  logic         [  NUM_LANES-1:0]      usable;
  logic         [  NUM_LANES-1:0]      candidate;
  logic                                lock_go;
  logic                                lost_frozen;
  logic                                tx_outside_allowed;
  logic                                lost_active;
  logic                                train_expired;
  logic                                far_ready_or_up;
  logic                                far_gone;
  logic                                far_restarted;
  logic                                retrain_trigger;
  logic                                restart_now;
  logic                                fatal_now;
  logic                                going_up;
  logic                                enter_lock;
  logic                                state_change;
  logic                                lock_to_exchange;
  logic                                exchange_to_check;
  logic         [ PASS_WIDTH-1:0]      pass_needed;

  // Submodule results
  logic                                far_valid;
  logic         [  NUM_LANES-1:0]      far_lane_good;
  logic                                far_session;
  logic         [  SEQ_WIDTH-1:0]      far_expected_seq;
  logic                                far_state_valid;
  link_state_e                         far_state;
  logic                                far_ready_valid;
  logic                                far_ready;
  link_width_e                         choice_width;
  lane_map_t                           choice_tx_lanes;
  lane_map_t                           choice_rx_lanes;
  logic         [  NUM_LANES-1:0]      choice_tx_active;
  logic         [  NUM_LANES-1:0]      choice_rx_active;
  logic         [  NUM_LANES-1:0]      degraded;
  logic                                degrade_event;
  logic                                session;
  logic                                confirmed;
  logic                                restart_pending;
  logic                                exchange_go;
  logic                                session_end;
  logic                                session_end_event;
  logic                                rx_enable;

  // Input stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_error_q     <= '0;
      param_valid_q     <= 1'b0;
      param_q           <= '0;
      good_control_q    <= 1'b0;
      bad_flit_q        <= 1'b0;
      expected_seq_q    <= '0;
      corrected_valid_q <= 1'b0;
      lane_corrected_q  <= '0;
    end else begin
      block_error_q     <= lane_status.block_error;
      param_valid_q     <= lane_status.param_valid;
      param_q           <= lane_status.param;
      good_control_q    <= rx_status.good_control;
      bad_flit_q        <= rx_status.bad_flit;
      expected_seq_q    <= rx_status.expected_seq;
      corrected_valid_q <= rx_status.corrected_valid;
      lane_corrected_q  <= rx_status.lane_corrected;
    end
  end

  // A single upset of these copies would retrain a link that is up or fail it, so they are voted.
  // The cause bits clear on session_end, so a copy taken in that cycle is stale.
  um_vote_reg #(
      .WIDTH(NUM_LANES + 2)
  ) u_input_vote (
      .clk,
      .rst_n,
      .load(1'b1),
      .d({lane_status.lane_good, alarm.escalate, (|alarm.fatal) && !session_end}),
      .q(input_votes)
  );

  assign {lane_good_q, escalate_q, fatal_q} = input_votes;

  // A flipped traffic flag confirms a new session early, and a flipped empty flag ends a session
  // while the hold buffer still holds flits
  um_vote_reg #(
      .WIDTH(2)
  ) u_session_input_vote (
      .clk,
      .rst_n,
      .load(1'b1),
      .d({rx_status.good_traffic, hold_empty}),
      .q(session_input_votes)
  );

  assign {good_traffic_q, hold_empty_q} = session_input_votes;

  // Lane masks
  always_comb begin
    config_lanes = (config_regs.allowed_lanes == '0) ? '1 : config_regs.allowed_lanes;
    usable = lane_good_q & ~degraded;
    candidate = usable & allowed_lanes;
    // Exchange ends on the loss of every frozen lane, not of some. A far end that has moved
    // on to check idles the lanes outside its transmit set at once.
    lost_frozen = !(|(frozen_mask & lane_good_q)) || |(frozen_mask & degraded);
    lost_active = |(rx_active & ~usable);
    // We never send outside CTRL.LANES. A far mask can still name such a lane when the far
    // receiver locked it before our CTRL.LANES last changed, and then we wait here until it
    // advertises a mask without it.
    tx_outside_allowed = |(choice_tx_active & ~allowed_lanes);
  end

  // Transition conditions
  always_comb begin
    pass_needed = (config_regs.check_pass_count == '0) ? PASS_WIDTH'(1)
        : config_regs.check_pass_count;
    lock_go = candidate != '0 && !restart_pending
        && (candidate == (allowed_lanes & ~degraded) || state_timer >= SETTLE_CYCLES);
    train_expired = state_timer >= config_regs.train_timeout;
    far_ready_or_up = (far_ready_valid && far_ready) || (far_state_valid && far_state == LINK_UP);
    far_gone = far_state_valid && far_state inside {LINK_DISABLED, LINK_LOCK, LINK_EXCHANGE,
        LINK_RETRAIN, LINK_FAILED};
    // A far end that fell back while we check will not finish its check with us
    far_restarted = far_state_valid && far_state inside {LINK_DISABLED, LINK_LOCK,
        LINK_RETRAIN, LINK_FAILED};
    retrain_trigger = escalate_q || lost_active || degrade_event || far_gone || retrain_request;
    restart_now = link_restart && state != LINK_DISABLED && !restart_pending;
    fatal_now = fatal_q && !restart_pending && !(state inside {LINK_DISABLED, LINK_FAILED});
  end

  // Next state, overrides last
  always_comb begin
    next_state = state;
    case (state)
      LINK_DISABLED: begin
        if (config_regs.link_enable) begin
          next_state = LINK_LOCK;
        end
      end
      LINK_LOCK: begin
        if (lock_go) begin
          next_state = LINK_EXCHANGE;
        end
      end
      LINK_EXCHANGE: begin
        if (lost_frozen || train_expired) begin
          next_state = LINK_LOCK;
        end else if (exchange_go && choice_width != WIDTH_NONE && !tx_outside_allowed) begin
          next_state = LINK_CHECK;
        end
      end
      LINK_CHECK: begin
        if (lost_active || train_expired || far_restarted) begin
          next_state = LINK_LOCK;
        end else if (good_traffic_q || (own_passed && far_ready_or_up)) begin
          next_state = LINK_UP;
        end
      end
      LINK_UP: begin
        if (retrain_trigger) begin
          next_state = LINK_RETRAIN;
        end
      end
      LINK_RETRAIN: begin
        if (state_timer >= RETRAIN_CYCLES - TIMER_WIDTH'(1)) begin
          next_state = LINK_LOCK;
        end
      end
      LINK_FAILED: next_state = LINK_FAILED;
      default: next_state = LINK_DISABLED;
    endcase

    if (fatal_now) begin
      next_state = LINK_FAILED;
    end
    if (restart_now) begin
      next_state = LINK_LOCK;
    end
    if (!config_regs.link_enable) begin
      next_state = LINK_DISABLED;
    end
  end

  always_comb begin
    going_up = state == LINK_CHECK && next_state == LINK_UP;
    enter_lock = next_state == LINK_LOCK && (state != LINK_LOCK || restart_now);
    state_change = next_state != state || restart_now;
    lock_to_exchange = state == LINK_LOCK && next_state == LINK_EXCHANGE;
    exchange_to_check = state == LINK_EXCHANGE && next_state == LINK_CHECK;
  end

  // State
  um_vote_reg #(
      .WIDTH(STATE_BITS),
      .RESET_VALUE(LINK_DISABLED)
  ) u_state_vote (
      .clk,
      .rst_n,
      .load(1'b1),
      .d(next_state),
      .q(state_bits)
  );

  assign state = link_state_e'(state_bits);

  // The transmit mode and rx_enable are loaded from the next state, so they change with the
  // state and leave the unit from a vote of flops. The sequencer and lanes register the mode again.
  always_comb begin
    case (next_state)
      LINK_DISABLED: tx_mode_next = TX_MODE_OFF;
      LINK_CHECK:    tx_mode_next = TX_MODE_CONTROL;
      LINK_UP:       tx_mode_next = TX_MODE_FLITS;
      default:       tx_mode_next = TX_MODE_FILLER;
    endcase
  end

  um_vote_reg #(
      .WIDTH(3),
      .RESET_VALUE({TX_MODE_OFF, 1'b0})
  ) u_mode_vote (
      .clk,
      .rst_n,
      .load(1'b1),
      .d({tx_mode_next, next_state inside {LINK_CHECK, LINK_UP}}),
      .q(mode_votes)
  );

  assign tx_mode   = tx_mode_e'(mode_votes[2:1]);
  assign rx_enable = mode_votes[0];

  // State timer. The training time runs on from exchange into check.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_timer <= '0;
    end else begin
      if ((state_change && !(state == LINK_EXCHANGE && next_state == LINK_CHECK))
          || (state == LINK_LOCK && candidate == '0)) begin
        state_timer <= '0;
      end else if (state_timer != '1) begin
        state_timer <= state_timer + TIMER_WIDTH'(1);
      end
    end
  end

  // Masks and lane sets. Each is cleared on entering lock and loaded once in training.
  um_vote_reg #(
      .WIDTH(NUM_LANES),
      .RESET_VALUE('1)
  ) u_allowed_vote (
      .clk,
      .rst_n,
      .load(enter_lock),
      .d(config_lanes),
      .q(allowed_lanes)
  );

  um_vote_reg #(
      .WIDTH(NUM_LANES)
  ) u_frozen_vote (
      .clk,
      .rst_n,
      .load(enter_lock || lock_to_exchange),
      .d(lock_to_exchange ? candidate : '0),
      .q(frozen_mask)
  );

  um_vote_reg #(
      .WIDTH($bits(lane_set_t))
  ) u_lane_set_vote (
      .clk,
      .rst_n,
      .load(enter_lock || exchange_to_check),
      .d(exchange_to_check ? {choice_tx_lanes, choice_rx_lanes, choice_tx_active, choice_rx_active}
          : '0),
      .q(lane_set)
  );

  assign tx_lanes  = lane_set.tx_lanes;
  assign rx_lanes  = lane_set.rx_lanes;
  assign tx_active = lane_set.tx_active;
  assign rx_active = lane_set.rx_active;

  // Status only, so one copy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      far_mask <= '0;
    end else if (exchange_to_check) begin
      far_mask <= far_lane_good;
    end
  end

  // Own check
  always_ff @(posedge clk) begin
    if (!rst_n || !(next_state inside {LINK_CHECK, LINK_UP})
        || (state_change && next_state == LINK_CHECK)) begin
      pass_count <= '0;
      own_passed <= 1'b0;
    end else if (state == LINK_CHECK) begin
      if (bad_flit_q) begin
        pass_count <= '0;
      end else if (good_control_q && pass_count != '1) begin
        pass_count <= pass_count + PASS_WIDTH'(1);
      end
      if (pass_count >= pass_needed) begin
        own_passed <= 1'b1;
      end
    end
  end

  // Commands
  // The replay controller starts its go-back from link_up_seq at link_up, and an upset of either
  // pulse would flush or restart other units, so both are voted with the number.
  always_comb begin
    retrain_entry = next_state == LINK_RETRAIN && state != LINK_RETRAIN;
    link_up_seq_next = link_up_seq;
    if (going_up) begin
      link_up_seq_next = far_expected_seq;
    end
  end

  um_vote_reg #(
      .WIDTH(SEQ_WIDTH + 1)
  ) u_link_up_vote (
      .clk,
      .rst_n,
      .load(1'b1),
      .d({going_up, link_up_seq_next}),
      .q(link_up_votes)
  );

  assign {link_up_pulse, link_up_seq} = link_up_votes;

  um_vote_reg #(
      .WIDTH(2)
  ) u_retrain_vote (
      .clk,
      .rst_n,
      .load(1'b1),
      .d({retrain_entry, retrain_entry || (enter_lock && state != LINK_RETRAIN)}),
      .q(retrain_votes)
  );

  assign {retrain_event, retrain_pulse} = retrain_votes;

  // Blocks read in lock are dropped on entering exchange. Two sides whose locks both wait out the
  // four block periods could otherwise take turns in check, each completing its exchange at once
  // on the other's check blocks while the other is back in lock.
  um_param_filter u_param_filter (
      .clk,
      .rst_n,
      .param_valid(param_valid_q),
      .param(param_q),
      .require_usable(state != LINK_UP),
      .clear(enter_lock || lock_to_exchange || going_up),
      .clear_state(exchange_to_check),
      .exchange_valid(far_valid),
      .far_lane_good,
      .far_session,
      .far_expected_seq,
      .far_state_valid,
      .far_state,
      .far_ready_valid,
      .far_ready
  );

  um_lane_choice u_lane_choice (
      .own_mask (frozen_mask),
      .far_mask (far_lane_good),
      .width    (choice_width),
      .tx_lanes (choice_tx_lanes),
      .rx_lanes (choice_rx_lanes),
      .tx_active(choice_tx_active),
      .rx_active(choice_rx_active)
  );

  um_degrade_monitor u_degrade_monitor (
      .clk,
      .rst_n,
      .clear(link_restart || state == LINK_DISABLED),
      .window(config_regs.degrade_window),
      .threshold(config_regs.degrade_threshold),
      .corrected_valid(corrected_valid_q),
      .lane_corrected(lane_corrected_q),
      .block_error(block_error_q),
      .degraded,
      .degrade_event
  );

  um_session u_session (
      .clk,
      .rst_n,
      .state,
      .rx_enable,
      .restart(restart_now || (next_state == LINK_DISABLED && state != LINK_DISABLED)),
      .going_up,
      .good_traffic(good_traffic_q),
      .hold_empty(hold_empty_q),
      .far_valid,
      .far_session,
      .session,
      .confirmed,
      .restart_pending,
      .exchange_go,
      .session_end,
      .session_end_event
  );

  // Link outputs
  always_comb begin
    link.state = state;
    link.tx_mode = tx_mode;
    link.tx_lanes = tx_lanes;
    link.rx_lanes = rx_lanes;
    case (state)
      LINK_DISABLED:       link.tx_lane_enable = '0;
      LINK_CHECK, LINK_UP: link.tx_lane_enable = tx_active;
      default:             link.tx_lane_enable = allowed_lanes;
    endcase

    link.local_param = '0;
    link.local_param.state = state;
    link.local_param.ready = own_passed;
    link.local_param.lane_good = (state inside {LINK_DISABLED, LINK_LOCK}) ? candidate
        : frozen_mask;
    link.local_param.expected_seq = expected_seq_q;
    link.local_param.session = session;

    link.rx_enable = rx_enable;
    link.accept_messages = confirmed;
    link.link_up = link_up_pulse;
    link.far_expected_seq = link_up_seq;
    link.retrain = retrain_pulse;
    link.session_end = session_end;
  end

  // Status and events
  always_comb begin
    status = '0;
    status.state = state;
    status.tx_lanes = tx_lanes;
    status.rx_lanes = rx_lanes;
    status.lane_locked = lane_status.lane_locked;
    status.lanes_reversed = lane_status.reversed;
    status.rx_lane_good = lane_good_q;
    status.far_lane_good = far_mask;
    status.lane_degraded = degraded;
    status.session = session;
    status.session_confirmed = confirmed;

    events = '0;
    events.retrain = retrain_event;
    events.degrade = degrade_event;
    events.session_end = session_end_event;
  end

endmodule
