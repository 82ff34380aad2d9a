// Assertions on the link manager's outputs and state
module um_link_manager_checker
  import um_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input link_state_e                  state,
    input tx_mode_e                     tx_mode,
    input logic         [NUM_LANES-1:0] tx_lane_enable,
    input logic         [NUM_LANES-1:0] allowed_lanes,
    input lane_map_t                    tx_lanes,
    input lane_map_t                    rx_lanes,
    input logic                         rx_enable,
    input logic                         accept_messages,
    input logic                         session,
    input logic                         link_up,
    input logic                         retrain,
    input logic                         session_end,
    input logic                         hold_empty,
    input logic                         far_valid,
    // The advertised expected number has no invariant of its own here
    /* verilator lint_off UNUSEDSIGNAL */
    input param_block_t                 local_param,
    /* verilator lint_on UNUSEDSIGNAL */
    input um_events_t                   events,
    input logic                         link_restart
);

  um_events_t own_fields;

  function automatic logic [NUM_LANES-1:0] map_lanes(input lane_map_t map);
    logic [NUM_LANES-1:0] lanes;
    lanes = '0;
    for (int slot = 0; slot < NUM_LANES; slot++) begin
      if (slot < (1 << map.width) / 2) begin
        lanes[map.lane[slot]] = 1'b1;
      end
    end
    return lanes;
  endfunction

  function automatic int unsigned lane_count(input link_width_e width);
    return (width == WIDTH_NONE) ? 0 : (1 << (int'(width) - 1));
  endfunction

  always_comb begin
    own_fields = '0;
    own_fields.retrain = 1'b1;
    own_fields.degrade = 1'b1;
    own_fields.session_end = 1'b1;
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

  default clocking @(posedge clk);
  endclocking
  default disable iff (!checking);

  // State encoding
  state_legal :
  assert property (state inside {LINK_DISABLED, LINK_LOCK,
      LINK_EXCHANGE, LINK_CHECK, LINK_UP, LINK_RETRAIN, LINK_FAILED});

  // Lanes
  lanes_while_enabled :
  assert property (state != LINK_DISABLED |-> tx_lane_enable != '0);
  lanes_off_when_disabled :
  assert property (state == LINK_DISABLED |-> tx_lane_enable == '0);
  width_symmetric :
  assert property (      state inside {LINK_CHECK, LINK_UP} |-> tx_lanes.width == rx_lanes.width
      && tx_lanes.width != WIDTH_NONE);

  transmit_lanes_match_map :
  assert property (state inside {LINK_CHECK, LINK_UP} |-> tx_lane_enable == map_lanes(
      tx_lanes
  ) && $countones(
      map_lanes(tx_lanes)
  ) == lane_count(
      tx_lanes.width
  ));
  transmit_within_allowed :
  assert property (state inside {LINK_CHECK, LINK_UP} |-> (tx_lane_enable & ~allowed_lanes) == '0);
  receive_lanes_in_mask :
  assert property (state inside {LINK_CHECK, LINK_UP} |-> (map_lanes(
      rx_lanes
  ) & ~local_param.lane_good) == '0 && $countones(
      map_lanes(rx_lanes)
  ) == lane_count(
      rx_lanes.width
  ));
  advertised_mask_frozen :
  assert property (state inside {LINK_CHECK, LINK_UP, LINK_RETRAIN} && $past(
      state
  ) inside {LINK_EXCHANGE, LINK_CHECK, LINK_UP} |-> $stable(
      local_param.lane_good
  ));

  // Transmit mode per state
  mode_off :
  assert property ((state == LINK_DISABLED) == (tx_mode == TX_MODE_OFF));
  mode_control :
  assert property ((state == LINK_CHECK) == (tx_mode == TX_MODE_CONTROL));
  mode_flits :
  assert property ((state == LINK_UP) == (tx_mode == TX_MODE_FLITS));
  receive_enable :
  assert property (rx_enable == (state inside {LINK_CHECK, LINK_UP}));

  // Entries that flush the other units
  link_state_e state_before;
  logic        restart_before;
  logic        retrain_entered;
  logic        lock_entered;
  logic        fell_back;

  always_ff @(posedge clk) begin
    state_before   <= state;
    restart_before <= link_restart;
  end

  assign retrain_entered = state == LINK_RETRAIN && state_before != LINK_RETRAIN;
  assign lock_entered = state == LINK_LOCK && (state_before != LINK_LOCK || restart_before);
  assign fell_back = state == LINK_LOCK && state_before inside {LINK_EXCHANGE, LINK_CHECK, LINK_UP};

  // Far fields read in lock are not used
  exchange_starts_unknown :
  assert property (state == LINK_EXCHANGE && state_before == LINK_LOCK |-> !far_valid);

  // Pulses
  link_up_entry :
  assert property (link_up |-> state == LINK_UP && $past(state) == LINK_CHECK);
  link_up_single :
  assert property (link_up |=> !link_up);
  // A restart in lock enters lock again and flushes like any other entry, so a restart in the
  // first cycle of a lock gives a second pulse right after the first
  retrain_single :
  assert property (retrain && !link_restart |=> !retrain);
  retrain_entry :
  assert property (retrain |-> retrain_entered || lock_entered);
  retrain_on_fall_back :
  assert property (retrain_entered || fell_back |-> retrain);
  session_end_empty :
  assert property (session_end |-> hold_empty);
  session_end_single :
  assert property (session_end |=> !session_end);
  session_end_idle :
  assert property (session_end |-> state inside {LINK_LOCK, LINK_EXCHANGE});
  events_only_own :
  assert property ((events & ~own_fields) == '0);
  event_retrain_entry :
  assert property (events.retrain |-> state == LINK_RETRAIN && $past(state) == LINK_UP);

  // Session
  accept_needs_session :
  assert property (accept_messages |-> session);
  advertised_session :
  assert property (local_param.session == session);
  advertised_state :
  assert property (local_param.state == state && local_param.reserved == '0);
  ready_only_late :
  assert property (local_param.ready |-> state inside {LINK_CHECK, LINK_UP});

  // Retrain lasts two block periods unless a restart cuts it
  logic [11:0] retrain_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || state != LINK_RETRAIN) begin
      retrain_cycles <= '0;
    end else if (retrain_cycles != '1) begin
      retrain_cycles <= retrain_cycles + 12'd1;
    end
  end

  retrain_length :
  assert property (state == LINK_RETRAIN ##1 state == LINK_LOCK |-> $past(
      retrain_cycles
  ) == 12'(2 * BLOCK_PERIOD - 1) || $past(
      link_restart
  ));

endmodule

bind um_link_manager um_link_manager_checker u_link_manager_checker (
    .clk,
    .rst_n,
    .state,
    .tx_mode(link.tx_mode),
    .tx_lane_enable(link.tx_lane_enable),
    .allowed_lanes,
    .tx_lanes,
    .rx_lanes,
    .rx_enable,
    .accept_messages(link.accept_messages),
    .session,
    .link_up(link.link_up),
    .retrain(link.retrain),
    .session_end(link.session_end),
    .hold_empty,
    .far_valid,
    .local_param(link.local_param),
    .events,
    .link_restart
);
