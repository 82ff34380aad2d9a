// Flat-port wrapper around the receive checker for its unit testbench
module um_rx_checker_tb
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decoder side
    input  logic                                         raw_valid,
    input  logic [                  BEAT_WIDTH-1:0]      raw_data,
    input  logic                                         raw_first,
    input  logic                                         raw_last,
    input  logic                                         result_valid,
    input  logic [               FEC_CODEWORDS-1:0]      result_fixed,
    input  logic [               FEC_CODEWORDS-1:0][7:0] result_position,
    input  logic [               FEC_CODEWORDS-1:0][7:0] result_value,
    input  logic                                         result_uncorrectable,
    input  logic [                   NUM_LANES-1:0][1:0] result_lane_corrected,
    input  logic [HEADER_BYTES+LINK_CTRL_BYTES-1:0][7:0] result_header,
    input  logic [                 MAX_RECORDS-1:0][7:0] result_directory,
    input  logic                                         beat_valid,
    output logic                                         beat_ready,
    input  logic [                  BEAT_WIDTH-1:0]      beat_data,
    input  logic                                         beat_first,
    input  logic                                         beat_last,

    // Hold buffer side
    output logic                               write_valid,
    output logic [        BEAT_WIDTH-1:0]      write_data,
    output logic                               write_first,
    output logic                               write_last,
    output logic [         SEQ_WIDTH-1:0]      write_seq,
    output logic [RECORD_COUNT_WIDTH-1:0]      write_record_count,
    output logic [       MAX_RECORDS-1:0][7:0] write_directory,
    input  logic [         SEQ_WIDTH-1:0]      release_seq,
    input  logic [        HOLD_DEPTH-1:0]      slot_valid,
    input  logic                               release_active,
    input  logic                               hold_empty,
    output logic                               drop_beyond_gap,
    output logic                               session_restart,

    // Link control and status
    output logic                      rx_lc_valid,
    output logic [         31:0]      rx_lc_link_ctrl,
    output logic [          1:0]      tx_lc_kind,
    output logic [SEQ_WIDTH-1:0]      tx_lc_seq,
    input  logic                      tx_lc_taken,
    output logic                      good_control,
    output logic                      good_traffic,
    output logic                      bad_flit,
    output logic [SEQ_WIDTH-1:0]      expected_seq,
    output logic                      corrected_valid,
    output logic [NUM_LANES-1:0][1:0] lane_corrected,

    // Link
    input logic [ 2:0] link_state,
    input logic [ 1:0] rx_width,
    input logic        rx_enable,
    input logic        retrain,
    input logic        session_end,
    input logic [15:0] nak_retry_timeout,
    input logic [ 9:0] round_trip_x4,
    input logic [ 9:0] round_trip_x2,
    input logic [ 9:0] round_trip_x1,

    output logic [  $bits(um_events_t)-1:0] events,
    output logic [$bits(fatal_cause_t)-1:0] fatal
);

  um_fec_rx_if fec_rx ();
  um_hold_if hold ();
  um_rx_lc_if rx_lc ();
  um_tx_lc_if tx_lc ();
  um_rx_status_if rx_status ();
  um_link_status_if link ();
  um_config_t   config_regs;
  um_events_t   checker_events;
  fatal_cause_t checker_fatal;

  assign fec_rx.raw_valid = raw_valid;
  assign fec_rx.raw_data = raw_data;
  assign fec_rx.raw_first = raw_first;
  assign fec_rx.raw_last = raw_last;
  assign fec_rx.result_valid = result_valid;
  assign fec_rx.result_fixed = result_fixed;
  assign fec_rx.result_position = result_position;
  assign fec_rx.result_value = result_value;
  assign fec_rx.result_uncorrectable = result_uncorrectable;
  assign fec_rx.result_lane_corrected = result_lane_corrected;
  assign fec_rx.result_header = result_header;
  assign fec_rx.result_directory = result_directory;
  assign fec_rx.beat_valid = beat_valid;
  assign beat_ready = fec_rx.beat_ready;
  assign fec_rx.beat_data = beat_data;
  assign fec_rx.beat_first = beat_first;
  assign fec_rx.beat_last = beat_last;

  assign write_valid = hold.write_valid;
  assign write_data = hold.write_data;
  assign write_first = hold.write_first;
  assign write_last = hold.write_last;
  assign write_seq = hold.write_seq;
  assign write_record_count = hold.write_record_count;
  assign write_directory = hold.write_directory;
  assign hold.release_seq = release_seq;
  assign hold.slot_valid = slot_valid;
  assign hold.release_active = release_active;
  assign hold.empty = hold_empty;
  assign drop_beyond_gap = hold.drop_beyond_gap;
  assign session_restart = hold.session_restart;

  assign rx_lc_valid = rx_lc.valid;
  assign rx_lc_link_ctrl = rx_lc.link_ctrl;
  assign tx_lc_kind = tx_lc.kind;
  assign tx_lc_seq = tx_lc.seq;
  assign tx_lc.taken = tx_lc_taken;
  assign good_control = rx_status.good_control;
  assign good_traffic = rx_status.good_traffic;
  assign bad_flit = rx_status.bad_flit;
  assign expected_seq = rx_status.expected_seq;
  assign corrected_valid = rx_status.corrected_valid;
  assign lane_corrected = rx_status.lane_corrected;

  assign link.state = link_state_e'(link_state);
  assign link.tx_mode = TX_MODE_FLITS;
  assign link.tx_lanes = '0;
  assign link.rx_lanes.width = link_width_e'(rx_width);
  assign link.rx_lanes.lane = '0;
  assign link.tx_lane_enable = '0;
  assign link.local_param = '0;
  assign link.rx_enable = rx_enable;
  assign link.accept_messages = 1'b0;
  assign link.link_up = 1'b0;
  assign link.far_expected_seq = '0;
  assign link.retrain = retrain;
  assign link.session_end = session_end;

  always_comb begin
    config_regs = '0;
    config_regs.nak_retry_timeout = nak_retry_timeout;
    config_regs.round_trip_x4 = round_trip_x4;
    config_regs.round_trip_x2 = round_trip_x2;
    config_regs.round_trip_x1 = round_trip_x1;
  end

  um_rx_checker u_dut (
      .clk,
      .rst_n,
      .fec_in(fec_rx),
      .hold,
      .rx_lc,
      .tx_lc,
      .rx_status,
      .link,
      .config_regs,
      .events(checker_events),
      .fatal (checker_fatal)
  );

  assign events = checker_events;
  assign fatal  = checker_fatal;

endmodule
