// APB4 register block with configuration, status, statistics counters and
// interrupt causes. Every access takes one wait state, in which the address is
// decoded, any write is applied and the response is registered for pready in
// the next cycle. Status and events from the other units enter through flops.
// The configuration, the write-one pulses, the events, the state, the
// interrupt causes and the response are kept in three voted copies, the
// counters in one.
module um_registers
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // New accesses are decoded only while the block's ports are open
    input logic ports_open,
    // Byte address bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [APB_ADDR_WIDTH-1:0] apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    // Protection attributes do not change any access
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic apb_pready,
    output logic [31:0] apb_prdata,
    output logic apb_pslverr,
    output logic irq,
    output um_config_t config_regs,
    output logic link_restart,
    output logic retrain_request,
    input um_status_t status,
    input um_events_t events
);

  localparam int unsigned WORD_WIDTH = APB_ADDR_WIDTH - 2;
  localparam int unsigned LANE_COUNTERS = 2 * NUM_LANES;
  localparam int unsigned LANE_UNCORRECTABLE = LANE_COUNTERS + NUM_COUNTERS;
  localparam int unsigned ALL_COUNTERS = LANE_UNCORRECTABLE + NUM_LANES + 1;
  localparam int unsigned AMOUNT_WIDTH = 7;
  localparam int unsigned CTRL_WIDTH = NUM_LANES + 1;
  localparam int unsigned LIMITS_WIDTH = 20;
  localparam int unsigned STATE_BITS = $bits(link_state_e);
  localparam logic [WORD_WIDTH-1:0] FIRST_COUNTER_WORD = REG_LANE_CORRECTED[APB_ADDR_WIDTH-1:2];
  localparam logic [WORD_WIDTH-1:0] LAST_COUNTER_WORD = FIRST_COUNTER_WORD
      + WORD_WIDTH'(ALL_COUNTERS - 1);

  // Counter indexes past the lane counters
  localparam int unsigned FLITS_SENT = 0;
  localparam int unsigned FLITS_RECEIVED = 1;
  localparam int unsigned UNCORRECTABLE = 2;
  localparam int unsigned CRC_ERRORS = 3;
  localparam int unsigned DUPLICATES = 4;
  localparam int unsigned HOLD_OVERFLOWS = 5;
  localparam int unsigned NAKS_SENT = 6;
  localparam int unsigned GOBACKS_SENT = 7;
  localparam int unsigned REPLAYS_SELECTIVE = 8;
  localparam int unsigned REPLAYS_GOBACK = 9;
  localparam int unsigned REPLAY_TIMEOUTS = 10;
  localparam int unsigned ESCALATIONS = 11;
  localparam int unsigned IGNORED = 12;
  localparam int unsigned PROTOCOL_ERRORS = 13;
  localparam int unsigned INGRESS_DROPS = 14;
  localparam int unsigned INGRESS_ABORTS = 15;
  localparam int unsigned RETRY_DISCARDED = 16;
  localparam int unsigned RETRAINS = 17;
  localparam int unsigned DEGRADES = 18;
  localparam int unsigned SESSION_ENDS = 19;

  // Ready, error and read data
  localparam int unsigned RESPONSE_WIDTH = 34;

  // Access decode
  logic                                               access;
  logic                                               write;
  logic        [    WORD_WIDTH-1:0]                   word;
  logic                                               mapped;
  logic        [              31:0]                   byte_mask;
  logic        [              31:0]                   read_data;

  // Registered response
  logic                                               respond;
  logic                                               respond_error;
  logic        [              31:0]                   respond_data;

  // Inputs from the other units
  // The state field of status_q is left unread, because every reader takes the voted state_q
  /* verilator lint_off UNUSEDSIGNAL */
  um_status_t                                         status_q;
  /* verilator lint_on UNUSEDSIGNAL */
  um_events_t                                         events_q;
  link_state_e                                        state_q;
  logic        [    STATE_BITS-1:0]                   state_votes;
  logic        [    STATE_BITS-1:0]                   previous_votes;
  logic        [               1:0]                   pulse_votes;

  // Configuration writes
  logic                                               ctrl_load;
  logic                                               replay_timer_load;
  logic                                               round_trip_load;
  logic                                               limits_load;
  logic                                               degrade_window_load;
  logic                                               degrade_threshold_load;
  logic                                               train_timeout_load;
  logic        [    CTRL_WIDTH-1:0]                   ctrl_next;
  logic        [              31:0]                   replay_timer_next;
  logic        [              29:0]                   round_trip_next;
  logic        [  LIMITS_WIDTH-1:0]                   limits_next;
  logic        [              23:0]                   degrade_window_next;
  logic        [              15:0]                   degrade_threshold_next;
  logic        [              19:0]                   train_timeout_next;

  // Registers
  logic        [    CTRL_WIDTH-1:0]                   ctrl;
  logic                                               ctrl_enable;
  logic        [     NUM_LANES-1:0]                   ctrl_lanes;
  logic        [              31:0]                   replay_timer;
  logic        [              29:0]                   round_trip;
  logic        [  LIMITS_WIDTH-1:0]                   limits_fields;
  logic        [              23:0]                   limits;
  logic        [              23:0]                   degrade_window;
  logic        [              15:0]                   degrade_threshold;
  logic        [              19:0]                   train_timeout;
  logic        [NUM_IRQ_CAUSES-1:0]                   irq_status;
  logic        [NUM_IRQ_CAUSES-1:0]                   irq_enable;
  logic        [NUM_IRQ_CAUSES-1:0]                   irq_set;
  logic        [NUM_IRQ_CAUSES-1:0]                   irq_clear;
  link_state_e                                        previous_state;

  // Counters
  logic        [  ALL_COUNTERS-1:0]                   counter_clear;
  logic        [  ALL_COUNTERS-1:0][AMOUNT_WIDTH-1:0] counter_amount;
  logic        [  ALL_COUNTERS-1:0][            31:0] counter_value;

  // Only the first access cycle decodes, so every side effect happens once per transfer
  always_comb begin
    access = rst_n && ports_open && apb_psel && apb_penable && !respond;
    write  = access && apb_pwrite;
    word   = apb_paddr[APB_ADDR_WIDTH-1:2];
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{apb_pstrb[lane]}};
    end
    mapped = word <= REG_OCCUPANCY[APB_ADDR_WIDTH-1:2]
        || (word >= FIRST_COUNTER_WORD && word <= LAST_COUNTER_WORD);
  end

  // Response from flops
  // The response is voted because one flipped copy of respond would raise pready in the first
  // access cycle without data, or hold it back and decode the transfer twice.
  um_vote_reg #(
      .WIDTH(RESPONSE_WIDTH)
  ) u_response_vote (
      .clk,
      .rst_n,
      .load(1'b1),
      .d({access, access && !mapped, (access && !apb_pwrite) ? read_data : 32'b0}),
      .q({respond, respond_error, respond_data})
  );

  // The response flops still hold their values in the first reset cycle, so rst_n gates them
  assign apb_pready  = rst_n && respond;
  assign apb_pslverr = rst_n && respond_error;
  assign apb_prdata  = rst_n ? respond_data : '0;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // Configuration writes
  always_comb begin
    ctrl_load = write && {word, 2'b00} == REG_CTRL && apb_pstrb[0];
    replay_timer_load = write && {word, 2'b00} == REG_REPLAY_TIMER;
    round_trip_load = write && {word, 2'b00} == REG_ROUND_TRIP;
    limits_load = write && {word, 2'b00} == REG_LIMITS;
    degrade_window_load = write && {word, 2'b00} == REG_DEGRADE_WINDOW;
    degrade_threshold_load = write && {word, 2'b00} == REG_DEGRADE_THRESHOLD;
    train_timeout_load = write && {word, 2'b00} == REG_TRAIN_TIMEOUT;

    ctrl_next = {apb_pwdata[7:4], apb_pwdata[0]};
    replay_timer_next = merge(replay_timer, apb_pwdata, byte_mask);
    round_trip_next = 30'(merge({2'b0, round_trip}, apb_pwdata, byte_mask));
    limits_next[19:12] = apb_pstrb[2] ? apb_pwdata[23:16] : limits_fields[19:12];
    limits_next[11:8] = apb_pstrb[1] ? apb_pwdata[11:8] : limits_fields[11:8];
    limits_next[7:0] = apb_pstrb[0] ? apb_pwdata[7:0] : limits_fields[7:0];
    degrade_window_next = 24'(merge({8'b0, degrade_window}, apb_pwdata, byte_mask));
    degrade_threshold_next = 16'(merge({16'b0, degrade_threshold}, apb_pwdata, byte_mask));
    train_timeout_next = 20'(merge({12'b0, train_timeout}, apb_pwdata, byte_mask));
  end

  // Configuration registers
  // Each is held in three copies with a vote, so a single upset is outvoted at
  // once and scrubbed at the next edge.
  um_vote_reg #(
      .WIDTH(CTRL_WIDTH),
      .RESET_VALUE({{NUM_LANES{1'b1}}, 1'b1})
  ) u_ctrl (
      .clk,
      .rst_n,
      .load(ctrl_load),
      .d(ctrl_next),
      .q(ctrl)
  );

  um_vote_reg #(
      .WIDTH(32),
      .RESET_VALUE({DEFAULT_NAK_RETRY_TIMEOUT, DEFAULT_REPLAY_TIMEOUT})
  ) u_replay_timer (
      .clk,
      .rst_n,
      .load(replay_timer_load),
      .d(replay_timer_next),
      .q(replay_timer)
  );

  um_vote_reg #(
      .WIDTH(30),
      .RESET_VALUE({DEFAULT_ROUND_TRIP_X1, DEFAULT_ROUND_TRIP_X2, DEFAULT_ROUND_TRIP_X4})
  ) u_round_trip (
      .clk,
      .rst_n,
      .load(round_trip_load),
      .d(round_trip_next),
      .q(round_trip)
  );

  um_vote_reg #(
      .WIDTH(LIMITS_WIDTH),
      .RESET_VALUE({
        DEFAULT_PAUSE_TIMEOUT,
        DEFAULT_CHECK_PASS_COUNT,
        DEFAULT_LOCK_MISS_LIMIT,
        DEFAULT_ESCALATION_LIMIT
      })
  ) u_limits (
      .clk,
      .rst_n,
      .load(limits_load),
      .d(limits_next),
      .q(limits_fields)
  );

  um_vote_reg #(
      .WIDTH(24),
      .RESET_VALUE(DEFAULT_DEGRADE_WINDOW)
  ) u_degrade_window (
      .clk,
      .rst_n,
      .load(degrade_window_load),
      .d(degrade_window_next),
      .q(degrade_window)
  );

  um_vote_reg #(
      .WIDTH(16),
      .RESET_VALUE(DEFAULT_DEGRADE_THRESHOLD)
  ) u_degrade_threshold (
      .clk,
      .rst_n,
      .load(degrade_threshold_load),
      .d(degrade_threshold_next),
      .q(degrade_threshold)
  );

  um_vote_reg #(
      .WIDTH(20),
      .RESET_VALUE(DEFAULT_TRAIN_TIMEOUT)
  ) u_train_timeout (
      .clk,
      .rst_n,
      .load(train_timeout_load),
      .d(train_timeout_next),
      .q(train_timeout)
  );

  assign ctrl_enable = ctrl[0];
  assign ctrl_lanes = ctrl[CTRL_WIDTH-1:1];

  // LIMITS bits 15:12 are not stored and read zero
  assign limits = {limits_fields[19:12], 4'b0, limits_fields[11:0]};

  // Write-one pulses
  // A flipped restart pulse would end the session, so both pulses are voted
  um_vote_reg #(
      .WIDTH(2)
  ) u_pulse_vote (
      .clk,
      .rst_n,
      .load(1'b1),
      .d({ctrl_load && apb_pwdata[1], ctrl_load && apb_pwdata[2]}),
      .q(pulse_votes)
  );

  assign {link_restart, retrain_request} = pulse_votes;

  // A timer or limit of zero acts as one
  function automatic logic [23:0] at_least_one(input logic [23:0] value);
    return (value == '0) ? 24'd1 : value;
  endfunction

  always_comb begin
    config_regs.link_enable       = ctrl_enable;
    config_regs.allowed_lanes     = ctrl_lanes;
    config_regs.replay_timeout    = 16'(at_least_one({8'b0, replay_timer[15:0]}));
    config_regs.nak_retry_timeout = 16'(at_least_one({8'b0, replay_timer[31:16]}));
    config_regs.round_trip_x4     = 10'(at_least_one({14'b0, round_trip[9:0]}));
    config_regs.round_trip_x2     = 10'(at_least_one({14'b0, round_trip[19:10]}));
    config_regs.round_trip_x1     = 10'(at_least_one({14'b0, round_trip[29:20]}));
    config_regs.escalation_limit  = 4'(at_least_one({20'b0, limits[3:0]}));
    config_regs.lock_miss_limit   = 4'(at_least_one({20'b0, limits[7:4]}));
    config_regs.check_pass_count  = 4'(at_least_one({20'b0, limits[11:8]}));
    config_regs.pause_timeout     = 8'(at_least_one({16'b0, limits[23:16]}));
    config_regs.degrade_window    = at_least_one(degrade_window);
    config_regs.degrade_threshold = 16'(at_least_one({8'b0, degrade_threshold}));
    config_regs.train_timeout     = 20'(at_least_one({4'b0, train_timeout}));
  end

  // Input registers
  // Events and status come from logic in several units, and some of them are
  // combinational there (the flit count starts at the link manager's state), so
  // they are registered before they meet the counters and the read mux.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= status;
    end
  end

  // The events and the state set counters and interrupt causes that nothing rebuilds, so a
  // single upset of them must not show. The rest of the status is read only.
  um_vote_reg #(
      .WIDTH($bits(um_events_t))
  ) u_events_vote (
      .clk,
      .rst_n,
      .load(1'b1),
      .d(events),
      .q(events_q)
  );

  um_vote_reg #(
      .WIDTH(STATE_BITS),
      .RESET_VALUE(LINK_DISABLED)
  ) u_state_vote (
      .clk,
      .rst_n,
      .load(1'b1),
      .d(status.state),
      .q(state_votes)
  );

  assign state_q = link_state_e'(state_votes);

  // Interrupt causes. A far reset is the one session end that happens in
  // exchange; a restart ends the session in lock.
  um_vote_reg #(
      .WIDTH(STATE_BITS),
      .RESET_VALUE(LINK_DISABLED)
  ) u_previous_vote (
      .clk,
      .rst_n,
      .load(1'b1),
      .d(state_q),
      .q(previous_votes)
  );

  assign previous_state = link_state_e'(previous_votes);

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_LINK_UP] = state_q == LINK_UP && previous_state != LINK_UP;
    irq_set[IRQ_LINK_DOWN] = previous_state == LINK_UP && state_q != LINK_UP;
    irq_set[IRQ_RETRAIN] = events_q.retrain;
    irq_set[IRQ_DEGRADE] = events_q.degrade;
    irq_set[IRQ_FATAL] = state_q == LINK_FAILED && previous_state != LINK_FAILED;
    irq_set[IRQ_FAR_RESET] = events_q.session_end && state_q == LINK_EXCHANGE;
    irq_set[IRQ_INGRESS] = events_q.ingress_drop || events_q.ingress_abort;
    irq_set[IRQ_UNCORRECTABLE] = events_q.flit_uncorrectable;
    irq_set[IRQ_ESCALATION] = events_q.replay_escalation;
    irq_set[IRQ_PROTOCOL] = events_q.protocol_error;
    irq_set[IRQ_HOLD_OVERFLOW] = events_q.hold_overflow;
    irq_clear = (write && {word, 2'b00} == REG_IRQ_STATUS)
        ? NUM_IRQ_CAUSES'(apb_pwdata & byte_mask) : '0;
  end

  um_irq #(
      .CAUSES(NUM_IRQ_CAUSES)
  ) u_irq (
      .clk,
      .rst_n,
      .set(irq_set),
      .clear(irq_clear),
      .enable_write(write && {word, 2'b00} == REG_IRQ_ENABLE),
      .enable_mask(NUM_IRQ_CAUSES'(byte_mask)),
      .enable_data(NUM_IRQ_CAUSES'(apb_pwdata)),
      .status(irq_status),
      .enable(irq_enable),
      .irq
  );

  // Counters: lane corrected, lane block errors, the table, lane uncorrectable, receive discarded
  always_comb begin
    counter_amount = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      counter_amount[lane] = AMOUNT_WIDTH'(events_q.lane_corrected[lane]);
      counter_amount[NUM_LANES+lane] = AMOUNT_WIDTH'(events_q.lane_block_error[lane]);
      counter_amount[LANE_UNCORRECTABLE+lane] = AMOUNT_WIDTH'(events_q.lane_uncorrectable[lane]);
    end
    counter_amount[LANE_COUNTERS+FLITS_SENT] = AMOUNT_WIDTH'(events_q.flit_sent);
    counter_amount[LANE_COUNTERS+FLITS_RECEIVED] = AMOUNT_WIDTH'(events_q.flit_received);
    counter_amount[LANE_COUNTERS+UNCORRECTABLE] = AMOUNT_WIDTH'(events_q.flit_uncorrectable);
    counter_amount[LANE_COUNTERS+CRC_ERRORS] = AMOUNT_WIDTH'(events_q.flit_crc_error);
    counter_amount[LANE_COUNTERS+DUPLICATES] = AMOUNT_WIDTH'(events_q.flit_duplicate);
    counter_amount[LANE_COUNTERS+HOLD_OVERFLOWS] = AMOUNT_WIDTH'(events_q.hold_overflow);
    counter_amount[LANE_COUNTERS+NAKS_SENT] = AMOUNT_WIDTH'(events_q.nak_sent);
    counter_amount[LANE_COUNTERS+GOBACKS_SENT] = AMOUNT_WIDTH'(events_q.goback_sent);
    counter_amount[LANE_COUNTERS+REPLAYS_SELECTIVE] = AMOUNT_WIDTH'(events_q.replay_selective);
    counter_amount[LANE_COUNTERS+REPLAYS_GOBACK] = AMOUNT_WIDTH'(events_q.replay_goback);
    counter_amount[LANE_COUNTERS+REPLAY_TIMEOUTS] = AMOUNT_WIDTH'(events_q.replay_timeout);
    counter_amount[LANE_COUNTERS+ESCALATIONS] = AMOUNT_WIDTH'(events_q.replay_escalation);
    counter_amount[LANE_COUNTERS+IGNORED] = AMOUNT_WIDTH'(events_q.ack_nak_ignored);
    counter_amount[LANE_COUNTERS+PROTOCOL_ERRORS] = AMOUNT_WIDTH'(events_q.protocol_error);
    counter_amount[LANE_COUNTERS+INGRESS_DROPS] = AMOUNT_WIDTH'(events_q.ingress_drop);
    counter_amount[LANE_COUNTERS+INGRESS_ABORTS] = AMOUNT_WIDTH'(events_q.ingress_abort);
    counter_amount[LANE_COUNTERS+RETRY_DISCARDED] = events_q.retry_discarded;
    counter_amount[LANE_COUNTERS+RETRAINS] = AMOUNT_WIDTH'(events_q.retrain);
    counter_amount[LANE_COUNTERS+DEGRADES] = AMOUNT_WIDTH'(events_q.degrade);
    counter_amount[LANE_COUNTERS+SESSION_ENDS] = AMOUNT_WIDTH'(events_q.session_end);
    counter_amount[ALL_COUNTERS-1] = AMOUNT_WIDTH'(events_q.receive_discarded);
    // Any write with a byte strobe clears the whole counter
    for (int index = 0; index < ALL_COUNTERS; index++) begin
      counter_clear[index] = write && (|apb_pstrb)
          && word == FIRST_COUNTER_WORD + WORD_WIDTH'(index);
    end
  end

  for (genvar index = 0; index < ALL_COUNTERS; index++) begin : g_counter
    um_counter #(
        .WIDTH(32),
        .AMOUNT_WIDTH(AMOUNT_WIDTH)
    ) u_counter (
        .clk,
        .rst_n,
        .clear (counter_clear[index]),
        .amount(counter_amount[index]),
        .value (counter_value[index])
    );
  end

  // Read data
  always_comb begin
    read_data = '0;
    case ({
      word, 2'b00
    })
      REG_ID: read_data = BLOCK_ID;
      REG_VERSION: read_data = BLOCK_VERSION;
      REG_CTRL: read_data = {24'b0, ctrl_lanes, 3'b0, ctrl_enable};
      REG_STATUS: begin
        read_data[2:0] = state_q;
        read_data[4:3] = status_q.tx_lanes.width;
        read_data[6:5] = status_q.rx_lanes.width;
        read_data[7] = status_q.session;
        read_data[8] = status_q.session_confirmed;
        read_data[9] = status_q.lanes_reversed;
        read_data[23:16] = status_q.tx_lanes.lane;
        read_data[31:24] = status_q.rx_lanes.lane;
      end
      REG_LANE_STATUS:
      read_data = {
        16'b0,
        status_q.lane_degraded,
        status_q.far_lane_good,
        status_q.rx_lane_good,
        status_q.lane_locked
      };
      REG_IRQ_STATUS: read_data = 32'(irq_status);
      REG_IRQ_ENABLE: read_data = 32'(irq_enable);
      REG_FATAL_CAUSE: read_data = 32'(status_q.fatal_cause);
      REG_REPLAY_TIMER: read_data = replay_timer;
      REG_ROUND_TRIP: read_data = 32'(round_trip);
      REG_LIMITS: read_data = 32'(limits);
      REG_DEGRADE_WINDOW: read_data = 32'(degrade_window);
      REG_DEGRADE_THRESHOLD: read_data = 32'(degrade_threshold);
      REG_TRAIN_TIMEOUT: read_data = 32'(train_timeout);
      REG_OCCUPANCY: read_data = {18'b0, status_q.hold_occupancy, 1'b0, status_q.retry_outstanding};
      default: begin
        if (word >= FIRST_COUNTER_WORD && word <= LAST_COUNTER_WORD) begin
          read_data = counter_value[word-FIRST_COUNTER_WORD];
        end
      end
    endcase
  end

endmodule
