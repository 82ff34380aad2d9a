// Test wrapper for the retry buffer and replay controller, flat ports for cocotb
module um_replay_tb
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS = SEQ_WIDTH,
    parameter int unsigned RETRY_FLITS = RETRY_DEPTH,
    parameter int unsigned FLIT_BEATS = BEATS_PER_FLIT,
    parameter int unsigned CRC_DELAY = 3
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  write_valid,
    input  logic                  write_first,
    input  logic                  write_last,
    input  logic [BEAT_WIDTH-1:0] write_data,
    output logic [ SEQ_WIDTH-1:0] next_seq,
    output logic                  full,
    output logic                  replay_pending,
    output logic [ SEQ_WIDTH-1:0] replay_seq,
    input  logic                  replay_start,
    output logic                  replay_beat_valid,
    input  logic                  replay_beat_ready,
    output logic [BEAT_WIDTH-1:0] replay_beat_data,
    output logic                  replay_beat_last,
    input  logic                  lc_valid,
    input  logic [           1:0] lc_kind,
    input  logic [ SEQ_WIDTH-1:0] lc_seq,
    input  logic [           2:0] link_state,
    input  logic [           1:0] tx_width,
    input  logic                  link_up,
    input  logic [ SEQ_WIDTH-1:0] far_expected_seq,
    input  logic                  retrain,
    input  logic                  session_end,
    input  logic [          15:0] replay_timeout,
    input  logic [           9:0] round_trip_x4,
    input  logic [           9:0] round_trip_x2,
    input  logic [           9:0] round_trip_x1,
    input  logic [           3:0] escalation_limit,
    output logic                  escalate,
    output logic [           6:0] outstanding,
    output logic                  event_selective,
    output logic                  event_goback,
    output logic                  event_timeout,
    output logic                  event_escalation,
    output logic                  event_ignored,
    output logic                  event_protocol_error,
    output logic [           6:0] event_discarded,
    output logic                  event_other,
    output logic                  fatal_replay_stuck,
    output logic                  fatal_transmit_state,
    output logic                  fatal_other
);

  um_retry_if retry ();
  um_rx_lc_if rx_lc ();
  um_alarm_if alarm ();
  um_link_status_if link ();
  um_config_t config_regs;
  um_events_t events;
  um_events_t other_events;
  fatal_cause_t fatal;
  fatal_cause_t other_fatal;
  logic [CRC_DELAY-1:0] crc_due;
  logic [CRC_DELAY-1:0][63:0] crc_delayed;

  assign retry.write_valid  = write_valid;
  assign retry.write_first  = write_first;
  assign retry.write_last   = write_last;
  assign retry.write_data   = write_data;
  assign retry.replay_start = replay_start;

  // The sequencer's CRC stands in as the inverted low bits of the last beat
  always_ff @(posedge clk) begin
    crc_due[0] <= rst_n & write_valid & write_last;
    crc_delayed[0] <= ~write_data[63:0];
    for (int stage = 1; stage < CRC_DELAY; stage++) begin
      crc_due[stage] <= rst_n & crc_due[stage-1];
      crc_delayed[stage] <= crc_delayed[stage-1];
    end
  end

  assign retry.write_crc_valid = crc_due[CRC_DELAY-1];
  assign retry.write_crc = crc_delayed[CRC_DELAY-1];
  assign retry.replay_beat_ready = replay_beat_ready;
  assign next_seq = retry.next_seq;
  assign full = retry.full;
  assign replay_pending = retry.replay_pending;
  assign replay_seq = retry.replay_seq;
  assign replay_beat_valid = retry.replay_beat_valid;
  assign replay_beat_data = retry.replay_beat_data;
  assign replay_beat_last = retry.replay_beat_last;

  always_comb begin
    rx_lc.valid = lc_valid;
    rx_lc.link_ctrl = '0;
    rx_lc.link_ctrl.kind = lc_kind_e'(lc_kind);
    rx_lc.link_ctrl.seq = lc_seq;
    rx_lc.link_ctrl.credit = '1;

    link.state = link_state_e'(link_state);
    link.tx_mode = TX_MODE_FLITS;
    link.tx_lanes = '0;
    link.tx_lanes.width = link_width_e'(tx_width);
    link.rx_lanes = '0;
    link.tx_lane_enable = '0;
    link.local_param = '0;
    link.rx_enable = 1'b1;
    link.accept_messages = 1'b1;
    link.link_up = link_up;
    link.far_expected_seq = far_expected_seq;
    link.retrain = retrain;
    link.session_end = session_end;

    config_regs = '1;
    config_regs.replay_timeout = replay_timeout;
    config_regs.round_trip_x4 = round_trip_x4;
    config_regs.round_trip_x2 = round_trip_x2;
    config_regs.round_trip_x1 = round_trip_x1;
    config_regs.escalation_limit = escalation_limit;
  end

  assign alarm.fatal = '0;
  assign escalate = alarm.escalate;

  always_comb begin
    other_events = events;
    other_events.replay_selective = 1'b0;
    other_events.replay_goback = 1'b0;
    other_events.replay_timeout = 1'b0;
    other_events.replay_escalation = 1'b0;
    other_events.ack_nak_ignored = 1'b0;
    other_events.protocol_error = 1'b0;
    other_events.retry_discarded = '0;
  end

  assign event_selective = events.replay_selective;
  assign event_goback = events.replay_goback;
  assign event_timeout = events.replay_timeout;
  assign event_escalation = events.replay_escalation;
  assign event_ignored = events.ack_nak_ignored;
  assign event_protocol_error = events.protocol_error;
  assign event_discarded = events.retry_discarded;
  assign event_other = |other_events;

  always_comb begin
    other_fatal = fatal;
    other_fatal.replay_stuck = 1'b0;
    other_fatal.transmit_state = 1'b0;
  end

  assign fatal_replay_stuck = fatal.replay_stuck;
  assign fatal_transmit_state = fatal.transmit_state;
  assign fatal_other = |other_fatal;

  um_replay #(
      .SEQ_BITS(SEQ_BITS),
      .RETRY_FLITS(RETRY_FLITS),
      .FLIT_BEATS(FLIT_BEATS)
  ) u_dut (
      .clk,
      .rst_n,
      .retry,
      .rx_lc,
      .alarm,
      .link,
      .config_regs,
      .events,
      .outstanding,
      .fatal
  );

endmodule
