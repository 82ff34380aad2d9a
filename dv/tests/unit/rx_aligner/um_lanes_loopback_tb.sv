// Transmit lanes looped into the receive aligner through the testbench channel
module um_lanes_loopback_tb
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
    input logic [1:0] width,
    input logic [7:0] lane_map,
    input logic rx_enable,
    output logic [NUM_LANES*LANE_WIDTH-1:0] phy_tx_data,
    output logic [NUM_LANES-1:0] phy_tx_idle,
    input logic [NUM_LANES*LANE_WIDTH-1:0] phy_rx_data,
    input logic [NUM_LANES-1:0] phy_rx_valid,
    output logic out_valid,
    output logic [BEAT_WIDTH-1:0] out_data,
    output logic out_first,
    output logic out_last,
    output logic [NUM_LANES-1:0] lane_locked
);

  um_tx_beat_if tx_beat ();
  um_rx_beat_if rx_beat ();
  um_lane_status_if lane_status ();
  um_link_status_if link ();
  um_config_t config_regs;
  um_events_t events;
  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] tx_lanes;

  assign tx_beat.valid = beat_valid;
  assign tx_beat.data = beat_data;
  assign tx_beat.first = beat_first;
  assign tx_beat.last = beat_last;
  assign beat_ready = tx_beat.ready;

  always_comb begin
    link.state                  = LINK_UP;
    link.tx_mode                = tx_mode_e'(tx_mode);
    link.tx_lanes.width         = link_width_e'(width);
    link.tx_lanes.lane          = lane_map;
    link.rx_lanes.width         = link_width_e'(width);
    link.rx_lanes.lane          = lane_map;
    link.tx_lane_enable         = '1;
    link.local_param            = '0;
    link.rx_enable              = rx_enable;
    link.accept_messages        = 1'b0;
    link.link_up                = 1'b0;
    link.far_expected_seq       = '0;
    link.retrain                = 1'b0;
    link.session_end            = 1'b0;
    config_regs                 = '0;
    config_regs.lock_miss_limit = DEFAULT_LOCK_MISS_LIMIT;
  end

  um_tx_lanes u_tx_lanes (
      .clk,
      .rst_n,
      .beat_in(tx_beat),
      .link,
      .phy_tx_data(tx_lanes),
      .phy_tx_idle
  );

  assign phy_tx_data = tx_lanes;

  um_rx_aligner u_rx_aligner (
      .clk,
      .rst_n,
      .phy_rx_data,
      .phy_rx_valid,
      .signal_detect(phy_rx_valid),
      .beat_out(rx_beat),
      .lane_status,
      .link,
      .config_regs,
      .events
  );

  assign out_valid = rx_beat.valid;
  assign out_data = rx_beat.data;
  assign out_first = rx_beat.first;
  assign out_last = rx_beat.last;
  assign lane_locked = lane_status.lane_locked;

endmodule
