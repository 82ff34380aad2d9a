// Flat-port wrapper around um_rx_aligner for the unit test
module um_rx_aligner_tb
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_LANES*LANE_WIDTH-1:0] phy_rx_data,
    input logic [NUM_LANES-1:0] phy_rx_valid,
    input logic [NUM_LANES-1:0] signal_detect,
    input logic [1:0] rx_width,
    input logic [7:0] rx_lane_map,
    input logic rx_enable,
    input logic [3:0] lock_miss_limit,
    output logic beat_valid,
    output logic [BEAT_WIDTH-1:0] beat_data,
    output logic beat_first,
    output logic beat_last,
    output logic [NUM_LANES-1:0] lane_locked,
    output logic [7:0] lane_number,
    output logic reversed,
    output logic [NUM_LANES-1:0] lane_good,
    output logic [NUM_LANES-1:0] block_error,
    output logic [NUM_LANES-1:0] event_block_error,
    output logic param_valid,
    output logic [29:0] param
);

  um_rx_beat_if beat ();
  um_lane_status_if lane_status ();
  um_link_status_if link ();
  um_config_t config_regs;
  um_events_t events;

  always_comb begin
    link.state                  = LINK_UP;
    link.tx_mode                = TX_MODE_OFF;
    link.tx_lanes               = '0;
    link.rx_lanes.width         = link_width_e'(rx_width);
    link.rx_lanes.lane          = rx_lane_map;
    link.tx_lane_enable         = '0;
    link.local_param            = '0;
    link.rx_enable              = rx_enable;
    link.accept_messages        = 1'b0;
    link.link_up                = 1'b0;
    link.far_expected_seq       = '0;
    link.retrain                = 1'b0;
    link.session_end            = 1'b0;
    config_regs                 = '0;
    config_regs.lock_miss_limit = lock_miss_limit;
  end

  um_rx_aligner u_rx_aligner (
      .clk,
      .rst_n,
      .phy_rx_data,
      .phy_rx_valid,
      .signal_detect,
      .beat_out(beat),
      .lane_status,
      .link,
      .config_regs,
      .events
  );

  assign beat_valid = beat.valid;
  assign beat_data = beat.data;
  assign beat_first = beat.first;
  assign beat_last = beat.last;
  assign lane_locked = lane_status.lane_locked;
  assign lane_number = lane_status.lane_number;
  assign reversed = lane_status.reversed;
  assign lane_good = lane_status.lane_good;
  assign block_error = lane_status.block_error;
  assign event_block_error = events.lane_block_error;
  assign param_valid = lane_status.param_valid;
  assign param = lane_status.param;

endmodule
