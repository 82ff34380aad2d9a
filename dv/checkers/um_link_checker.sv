// Assertions across the units of one link and on its ports, bound into um_link
module um_link_checker
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic replay_rst_n,
    input logic sequencer_rst_n,
    input logic manager_rst_n,
    input logic lanes_rst_n,

    // Replay controller
    input logic limit_reached,
    input logic limit_on_selective,
    input logic goback_first_start,
    input logic escalate,

    // Link manager
    input logic retrain,
    input logic session_end,

    // Sequencer and lanes
    input logic beat_valid,
    input logic beat_ready,
    input logic beat_first,
    input logic beat_last,
    input logic buffer_flush,
    input logic discard,
    input logic slot_sending,

    // Message inputs and APB
    input logic [NUM_CLASSES-1:0] s_tvalid,
    input logic [NUM_CLASSES-1:0] s_tready,
    input logic [NUM_CLASSES-1:0][BEAT_WIDTH-1:0] s_tdata,
    input logic [NUM_CLASSES-1:0][KEEP_WIDTH-1:0] s_tkeep,
    input logic [NUM_CLASSES-1:0] s_tlast,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready
);

  // The specification's bound on the wait, from the first limit of a wait to the pulse
  localparam int unsigned WAIT_BOUND = 128;
  localparam int unsigned AGE_WIDTH = 8;
  localparam logic [AGE_WIDTH-1:0] AGE_MAX = '1;

  // The replay that brought the count to the limit, on its way to the lanes
  typedef enum logic [1:0] {
    LIMIT_IDLE    = 2'd0,
    LIMIT_WAITING = 2'd1,
    LIMIT_DECIDED = 2'd2,
    LIMIT_STARTED = 2'd3
  } limit_state_e;

  limit_state_e                 limit_state;
  logic                         pulse_waiting;
  logic         [AGE_WIDTH-1:0] wait_age;
  logic                         joined;
  logic                         old_pulse;
  logic                         escalated;
  logic                         beat_take;
  logic                         escalate_in_time;

  assign beat_take = beat_valid & beat_ready;
  assign old_pulse = escalate && joined;
  assign escalate_in_time = escalate && (!pulse_waiting || wait_age < AGE_WIDTH'(WAIT_BOUND));

  // Checks start once all four units have had a reset of two cycles
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] unit_checking;
  logic       checking;

  um_reset_seen u_replay_reset_seen (
      .clk(clk),
      .rst_n(replay_rst_n),
      .reset_seen(reset_seen[0]),
      .checking(unit_checking[0])
  );

  um_reset_seen u_sequencer_reset_seen (
      .clk(clk),
      .rst_n(sequencer_rst_n),
      .reset_seen(reset_seen[1]),
      .checking(unit_checking[1])
  );

  um_reset_seen u_manager_reset_seen (
      .clk(clk),
      .rst_n(manager_rst_n),
      .reset_seen(reset_seen[2]),
      .checking(unit_checking[2])
  );

  um_reset_seen u_lanes_reset_seen (
      .clk(clk),
      .rst_n(lanes_rst_n),
      .reset_seen(reset_seen[3]),
      .checking(unit_checking[3])
  );

  assign checking = &unit_checking;

  // Wait for the pulse. A second limit joins the wait and keeps its age. A limit in the cycle in
  // which the open wait was released starts a wait of its own, and the pulse in the next cycle
  // belongs to the old one.
  always_ff @(posedge clk) begin
    if (!checking || session_end) begin
      pulse_waiting <= 1'b0;
      joined        <= 1'b0;
      wait_age      <= '0;
    end else begin
      joined <= limit_reached && pulse_waiting;
      if (limit_reached) begin
        pulse_waiting <= 1'b1;
        wait_age      <= pulse_waiting && wait_age != AGE_MAX ? wait_age + 1'b1 : AGE_WIDTH'(1);
      end else if (old_pulse) begin
        wait_age <= AGE_WIDTH'(2);
      end else if (escalate || retrain) begin
        pulse_waiting <= 1'b0;
        wait_age      <= '0;
      end else if (pulse_waiting && wait_age != AGE_MAX) begin
        wait_age <= wait_age + 1'b1;
      end
    end
  end

  // A selective replay of A reaches the limit at its own start, and a go-back at its cause, before
  // the start of its first flit. After a decision, the next first beat taken by the lanes is that
  // flit's, because no flit is decided while another waits for its first beat.
  limit_state_e limit_next;
  logic         escalated_next;

  always_comb begin
    limit_next = limit_state;
    escalated_next = escalated;
    case (limit_state)
      LIMIT_WAITING: begin
        if (goback_first_start) begin
          limit_next = LIMIT_DECIDED;
        end else if (retrain) begin
          limit_next = LIMIT_IDLE;
        end
      end
      LIMIT_DECIDED: begin
        if (beat_take && beat_first) begin
          limit_next = LIMIT_STARTED;
        end else if (buffer_flush || discard) begin
          limit_next = LIMIT_IDLE;
        end
      end
      LIMIT_STARTED: begin
        if ((beat_take && beat_last) || buffer_flush) begin
          limit_next = LIMIT_IDLE;
        end
      end
      default: ;
    endcase

    // A pulse at the end of the wait owes nothing to a flit that has not started
    if (escalate && !old_pulse) begin
      escalated_next = (limit_state == LIMIT_STARTED)
          || (escalate_in_time && limit_state != LIMIT_IDLE);
      if (!escalated_next) begin
        limit_next = LIMIT_IDLE;
      end
    end

    // A retrain for another cause before the pulse drops the wait, and the flit with it
    if (retrain && !escalated && !escalate) begin
      limit_next = LIMIT_IDLE;
    end

    if (limit_reached) begin
      limit_next = limit_on_selective ? LIMIT_DECIDED : LIMIT_WAITING;
      escalated_next = 1'b0;
    end
    if (limit_next == LIMIT_IDLE) begin
      escalated_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!checking || session_end) begin
      limit_state <= LIMIT_IDLE;
      escalated   <= 1'b0;
    end else begin
      limit_state <= limit_next;
      escalated   <= escalated_next;
    end
  end

  // The replay that reached the limit leaves whole once its escalation has been raised. The pulse
  // is held until the sequencer has fetched that flit's last beat, and the retrain reaches the
  // sequencer three cycles after the pulse, by which time beat 0 must have left.
  escalated_goback_started :
  assert property (@(posedge clk) disable iff (!checking || session_end)
      escalated && limit_state == LIMIT_WAITING |-> !retrain);

  escalated_replay_not_dropped :
  assert property (@(posedge clk) disable iff (!checking || session_end)
      escalated && limit_state == LIMIT_DECIDED |-> !buffer_flush && !discard);

  escalated_replay_not_cut :
  assert property (@(posedge clk) disable iff (!checking || session_end)
      escalated && limit_state == LIMIT_STARTED |-> !buffer_flush);

  escalated_replay_in_its_slot :
  assert property (@(posedge clk) disable iff (!checking || session_end)
      escalated && limit_state == LIMIT_STARTED && beat_take |-> slot_sending);

  // Port handshakes
  // A master that shares rst_n can drop its transfer in the cycle at whose closing edge rst_n is
  // low, and it is in reset in the cycle after. No transfer is held across either edge. These
  // rules are judged here because the units see rst_n two cycles late.
  logic port_reset_seen;
  /* verilator lint_off UNUSEDSIGNAL */
  logic port_checking;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rst_n_q;

  um_reset_seen u_port_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(port_reset_seen),
      .checking(port_checking)
  );

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    logic [BEAT_WIDTH+KEEP_WIDTH:0] offered;
    logic [BEAT_WIDTH+KEEP_WIDTH:0] offered_q;

    assign offered = {s_tdata[c], s_tkeep[c], s_tlast[c]};

    always_ff @(posedge clk) begin
      offered_q <= offered;
    end

    source_stable :
    assert property (@(posedge clk) disable iff (!port_reset_seen)
        rst_n && s_tvalid[c] && !s_tready[c] |=> !rst_n || s_tvalid[c] && offered == offered_q)
    else $error("class %0d source changed a beat that was not taken", c);
  end

  enable_after_setup :
  assume property (@(posedge clk) disable iff (!port_reset_seen)
      rst_n && apb_psel && !apb_penable |=> !rst_n || apb_psel && apb_penable);

  ready_in_access_only :
  assert property (@(posedge clk) disable iff (!port_reset_seen)
      apb_pready && rst_n && rst_n_q |-> apb_psel && apb_penable);

endmodule

bind um_link um_link_checker u_link_checker (
    .clk,
    .rst_n,
    .replay_rst_n(unit_rst_n[RESET_REPLAY]),
    .sequencer_rst_n(unit_rst_n[RESET_SEQUENCER]),
    .manager_rst_n(unit_rst_n[RESET_LINK_MANAGER]),
    .lanes_rst_n(unit_rst_n[RESET_TX_LANES]),
    .limit_reached(u_replay.u_controller.escalation_now),
    .limit_on_selective(u_replay.u_controller.selective_of_oldest),
    .goback_first_start(u_replay.u_controller.start_goback),
    .escalate(alarm.escalate),
    .retrain(link.retrain),
    .session_end(link.session_end),
    .beat_valid(tx_beat.valid),
    .beat_ready(tx_beat.ready),
    .beat_first(tx_beat.first),
    .beat_last(tx_beat.last),
    .buffer_flush(u_sequencer.u_merge.flush),
    .discard(u_sequencer.u_select.discard),
    .slot_sending(u_tx_lanes.slot_sending),
    .s_tvalid({s_axis3_tvalid, s_axis2_tvalid, s_axis1_tvalid, s_axis0_tvalid}),
    .s_tready({s_axis3_tready, s_axis2_tready, s_axis1_tready, s_axis0_tready}),
    .s_tdata({s_axis3_tdata, s_axis2_tdata, s_axis1_tdata, s_axis0_tdata}),
    .s_tkeep({s_axis3_tkeep, s_axis2_tkeep, s_axis1_tkeep, s_axis0_tkeep}),
    .s_tlast({s_axis3_tlast, s_axis2_tlast, s_axis1_tlast, s_axis0_tlast}),
    .apb_psel,
    .apb_penable,
    .apb_pready
);
