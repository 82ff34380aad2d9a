// Flat-port wrapper around the FEC decoder for its unit testbench
module um_fec_decoder_tb
  import um_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         in_valid,
    input  logic [                  BEAT_WIDTH-1:0]      in_data,
    input  logic                                         in_first,
    input  logic                                         in_last,
    input  logic [                             1:0]      rx_width,
    input  logic [                   NUM_LANES-1:0][1:0] rx_lane,
    output logic                                         raw_valid,
    output logic [                  BEAT_WIDTH-1:0]      raw_data,
    output logic                                         raw_first,
    output logic                                         raw_last,
    output logic                                         result_valid,
    output logic [               FEC_CODEWORDS-1:0]      result_fixed,
    output logic [               FEC_CODEWORDS-1:0][7:0] result_position,
    output logic [               FEC_CODEWORDS-1:0][7:0] result_value,
    output logic                                         result_uncorrectable,
    output logic [                   NUM_LANES-1:0][1:0] result_lane_corrected,
    output logic [HEADER_BYTES+LINK_CTRL_BYTES-1:0][7:0] result_header,
    output logic [                 MAX_RECORDS-1:0][7:0] result_directory,
    output logic                                         beat_valid,
    input  logic                                         beat_ready,
    output logic [                  BEAT_WIDTH-1:0]      beat_data,
    output logic                                         beat_first,
    output logic                                         beat_last
);

  um_rx_beat_if rx_beat ();
  um_fec_rx_if fec_rx ();
  um_link_status_if link ();

  assign rx_beat.valid = in_valid;
  assign rx_beat.data = in_data;
  assign rx_beat.first = in_first;
  assign rx_beat.last = in_last;

  assign link.state = LINK_UP;
  assign link.tx_mode = TX_MODE_FLITS;
  assign link.tx_lanes = '0;
  assign link.rx_lanes.width = link_width_e'(rx_width);
  assign link.rx_lanes.lane = rx_lane;
  assign link.tx_lane_enable = '0;
  assign link.local_param = '0;
  assign link.rx_enable = 1'b1;
  assign link.accept_messages = 1'b0;
  assign link.link_up = 1'b0;
  assign link.far_expected_seq = '0;
  assign link.retrain = 1'b0;
  assign link.session_end = 1'b0;

  um_fec_decoder u_dut (
      .clk,
      .rst_n,
      .beat_in(rx_beat),
      .fec_out(fec_rx),
      .link
  );

  assign raw_valid = fec_rx.raw_valid;
  assign raw_data = fec_rx.raw_data;
  assign raw_first = fec_rx.raw_first;
  assign raw_last = fec_rx.raw_last;
  assign result_valid = fec_rx.result_valid;
  assign result_fixed = fec_rx.result_fixed;
  assign result_position = fec_rx.result_position;
  assign result_value = fec_rx.result_value;
  assign result_uncorrectable = fec_rx.result_uncorrectable;
  assign result_lane_corrected = fec_rx.result_lane_corrected;
  assign result_header = fec_rx.result_header;
  assign result_directory = fec_rx.result_directory;
  assign beat_valid = fec_rx.beat_valid;
  assign fec_rx.beat_ready = beat_ready;
  assign beat_data = fec_rx.beat_data;
  assign beat_first = fec_rx.beat_first;
  assign beat_last = fec_rx.beat_last;

endmodule
