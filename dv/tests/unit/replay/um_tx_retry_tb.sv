// Sequencer and replay unit together at x4, for the retry data integrity test
module um_tx_retry_tb
  import um_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  flit_valid,
    output logic                  flit_ready,
    input  logic [BEAT_WIDTH-1:0] flit_data,
    input  logic                  flit_last,
    input  logic                  lc_valid,
    input  logic [           1:0] lc_kind,
    input  logic [ SEQ_WIDTH-1:0] lc_seq,
    input  logic [           1:0] tx_kind,
    input  logic [ SEQ_WIDTH-1:0] tx_seq,
    input  logic [          19:0] grant_counter,
    output logic                  beat_valid,
    input  logic                  beat_ready,
    output logic [BEAT_WIDTH-1:0] beat_data,
    output logic                  beat_first,
    output logic                  beat_last,
    output logic                  escalate,
    output logic                  protocol_error,
    output logic [           7:0] fatal
);

  um_flit_if flit_in ();
  um_retry_if retry ();
  um_tx_lc_if tx_lc ();
  um_credit_if credit ();
  um_tx_beat_if beat ();
  um_rx_lc_if rx_lc ();
  um_alarm_if alarm ();
  um_link_status_if link ();
  um_config_t config_regs;
  um_events_t sequencer_events;
  um_events_t replay_events;
  logic [6:0] outstanding;
  fatal_cause_t replay_fatal;
  fatal_cause_t sequencer_fatal;

  assign flit_in.valid = flit_valid;
  assign flit_in.data = flit_data;
  assign flit_in.parity = beat_parity(flit_data);
  assign flit_in.last = flit_last;
  assign flit_ready = flit_in.ready;

  assign tx_lc.kind = lc_kind_e'(tx_kind);
  assign tx_lc.seq = tx_seq;
  assign credit.grant_counter = grant_counter;
  assign credit.rows_available = '0;
  assign credit.row_consume = '0;

  assign beat_valid = beat.valid;
  assign beat_data = beat.data;
  assign beat_first = beat.first;
  assign beat_last = beat.last;
  assign beat.ready = beat_ready;

  assign alarm.fatal = '0;
  assign escalate = alarm.escalate;
  assign protocol_error = replay_events.protocol_error;
  assign fatal = 8'(replay_fatal);

  always_comb begin
    rx_lc.valid = lc_valid;
    rx_lc.link_ctrl = '0;
    rx_lc.link_ctrl.kind = lc_kind_e'(lc_kind);
    rx_lc.link_ctrl.seq = lc_seq;

    link.state = LINK_UP;
    link.tx_mode = TX_MODE_FLITS;
    link.tx_lanes = '0;
    link.tx_lanes.width = WIDTH_X4;
    link.rx_lanes = '0;
    link.tx_lane_enable = '1;
    link.local_param = '0;
    link.rx_enable = 1'b1;
    link.accept_messages = 1'b1;
    link.link_up = 1'b0;
    link.far_expected_seq = '0;
    link.retrain = 1'b0;
    link.session_end = 1'b0;

    config_regs = '0;
    config_regs.replay_timeout = '1;
    config_regs.round_trip_x4 = 10'd160;
    config_regs.round_trip_x2 = 10'd208;
    config_regs.round_trip_x1 = 10'd304;
    config_regs.escalation_limit = 4'd4;
  end

  um_sequencer u_sequencer (
      .clk,
      .rst_n,
      .flit_in,
      .retry,
      .tx_lc,
      .credit,
      .beat_out(beat),
      .link,
      .config_regs,
      .events  (sequencer_events),
      .fatal   (sequencer_fatal)
  );

  um_replay u_replay (
      .clk,
      .rst_n,
      .retry,
      .rx_lc,
      .alarm,
      .link,
      .config_regs,
      .events(replay_events),
      .outstanding,
      .fatal (replay_fatal)
  );

  // Only the handshake, the escalation and the protocol error are watched
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{tx_lc.taken, sequencer_events, sequencer_fatal, replay_events,
                            outstanding};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
