// Flat-port wrapper around um_tx_lanes for the unit test
module um_tx_lanes_tb
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic beat_valid,
    output logic beat_ready,
    input logic [BEAT_WIDTH-1:0] beat_data,
    input logic beat_first,
    input logic beat_last,
    input logic [1:0] tx_mode,
    input logic [1:0] tx_width,
    input logic [7:0] tx_lane_map,
    input logic [NUM_LANES-1:0] tx_lane_enable,
    input logic [29:0] local_param,
    output logic [NUM_LANES*LANE_WIDTH-1:0] phy_tx_data,
    output logic [NUM_LANES-1:0] phy_tx_idle
);

  um_tx_beat_if beat ();
  um_link_status_if link ();

  assign beat.valid = beat_valid;
  assign beat.data  = beat_data;
  assign beat.first = beat_first;
  assign beat.last  = beat_last;
  assign beat_ready = beat.ready;

  always_comb begin
    link.state            = LINK_UP;
    link.tx_mode          = tx_mode_e'(tx_mode);
    link.tx_lanes.width   = link_width_e'(tx_width);
    link.tx_lanes.lane    = tx_lane_map;
    link.rx_lanes         = '0;
    link.tx_lane_enable   = tx_lane_enable;
    link.local_param      = local_param;
    link.rx_enable        = 1'b0;
    link.accept_messages  = 1'b0;
    link.link_up          = 1'b0;
    link.far_expected_seq = '0;
    link.retrain          = 1'b0;
    link.session_end      = 1'b0;
  end

  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] lanes;
  assign phy_tx_data = lanes;

  um_tx_lanes u_tx_lanes (
      .clk,
      .rst_n,
      .beat_in(beat),
      .link,
      .phy_tx_data(lanes),
      .phy_tx_idle
  );

endmodule
