// Flat-port wrapper of um_link_manager for the unit test
module um_link_manager_tb
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Aligner
    input logic [NUM_LANES-1:0] lane_locked,
    input logic [2*NUM_LANES-1:0] lane_number,
    input logic reversed,
    input logic [NUM_LANES-1:0] lane_good,
    input logic [NUM_LANES-1:0] block_error,
    input logic param_valid,
    input logic [$bits(param_block_t)-1:0] param,

    // Receive checker
    input logic good_control,
    input logic good_traffic,
    input logic bad_flit,
    input logic [SEQ_WIDTH-1:0] expected_seq,
    input logic corrected_valid,
    input logic [2*NUM_LANES-1:0] lane_corrected,

    // Alarms
    input logic escalate,
    input logic [$bits(fatal_cause_t)-1:0] fatal,

    input logic hold_empty,
    input logic [$bits(um_config_t)-1:0] config_regs,
    input logic link_restart,
    input logic retrain_request,

    // Link
    output logic [2:0] state,
    output logic [1:0] tx_mode,
    output logic [$bits(lane_map_t)-1:0] tx_lanes,
    output logic [$bits(lane_map_t)-1:0] rx_lanes,
    output logic [NUM_LANES-1:0] tx_lane_enable,
    output logic [$bits(param_block_t)-1:0] local_param,
    output logic rx_enable,
    output logic accept_messages,
    output logic link_up,
    output logic [SEQ_WIDTH-1:0] far_expected_seq,
    output logic retrain,
    output logic session_end,

    output logic [$bits(um_status_t)-1:0] status,
    output logic [$bits(um_events_t)-1:0] events
);

  um_lane_status_if lane_status ();
  um_rx_status_if rx_status ();
  um_alarm_if alarm ();
  um_link_status_if link ();

  assign lane_status.lane_locked = lane_locked;
  assign lane_status.lane_number = lane_number;
  assign lane_status.reversed = reversed;
  assign lane_status.lane_good = lane_good;
  assign lane_status.block_error = block_error;
  assign lane_status.param_valid = param_valid;
  assign lane_status.param = param;

  assign rx_status.good_control = good_control;
  assign rx_status.good_traffic = good_traffic;
  assign rx_status.bad_flit = bad_flit;
  assign rx_status.expected_seq = expected_seq;
  assign rx_status.corrected_valid = corrected_valid;
  assign rx_status.lane_corrected = lane_corrected;

  assign alarm.escalate = escalate;
  assign alarm.fatal = fatal;

  assign state = link.state;
  assign tx_mode = link.tx_mode;
  assign tx_lanes = link.tx_lanes;
  assign rx_lanes = link.rx_lanes;
  assign tx_lane_enable = link.tx_lane_enable;
  assign local_param = link.local_param;
  assign rx_enable = link.rx_enable;
  assign accept_messages = link.accept_messages;
  assign link_up = link.link_up;
  assign far_expected_seq = link.far_expected_seq;
  assign retrain = link.retrain;
  assign session_end = link.session_end;

  um_status_t status_struct;
  um_events_t events_struct;
  assign status = status_struct;
  assign events = events_struct;

  um_link_manager u_link_manager (
      .clk,
      .rst_n,
      .lane_status,
      .rx_status,
      .alarm,
      .link,
      .hold_empty,
      .config_regs,
      .link_restart,
      .retrain_request,
      .status(status_struct),
      .events(events_struct)
  );

endmodule
