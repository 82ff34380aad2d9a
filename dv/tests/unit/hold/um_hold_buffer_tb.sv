// Flat-port wrapper around the hold buffer for its unit testbench
module um_hold_buffer_tb
  import um_pkg::*;
#(
    parameter int unsigned SEQ_BITS   = SEQ_WIDTH,
    parameter int unsigned HOLD_FLITS = HOLD_DEPTH,
    parameter int unsigned FLIT_BEATS = BEATS_PER_FLIT
) (
    input logic clk,
    input logic rst_n,

    input logic                               write_valid,
    input logic [        BEAT_WIDTH-1:0]      write_data,
    input logic                               write_first,
    input logic                               write_last,
    input logic [         SEQ_WIDTH-1:0]      write_seq,
    input logic [RECORD_COUNT_WIDTH-1:0]      write_record_count,
    input logic [       MAX_RECORDS-1:0][7:0] write_directory,
    input logic                               drop_beyond_gap,
    input logic                               session_restart,

    output logic [ SEQ_WIDTH-1:0] release_seq,
    output logic [HOLD_DEPTH-1:0] slot_valid,
    output logic                  empty,

    output logic                               release_valid,
    input  logic                               release_ready,
    output logic [        BEAT_WIDTH-1:0]      release_data,
    output logic                               release_first,
    output logic                               release_last,
    output logic [RECORD_COUNT_WIDTH-1:0]      release_record_count,
    output logic [       MAX_RECORDS-1:0][7:0] release_directory,

    output logic [5:0] occupancy
);

  um_hold_if hold ();
  um_release_if released ();
  um_link_status_if link ();

  assign hold.write_valid = write_valid;
  assign hold.write_data = write_data;
  assign hold.write_first = write_first;
  assign hold.write_last = write_last;
  assign hold.write_seq = write_seq;
  assign hold.write_record_count = write_record_count;
  assign hold.write_directory = write_directory;
  assign hold.drop_beyond_gap = drop_beyond_gap;
  assign hold.session_restart = session_restart;
  assign release_seq = hold.release_seq;
  assign slot_valid = hold.slot_valid;
  assign empty = hold.empty;

  assign release_valid = released.valid;
  assign released.ready = release_ready;
  assign release_data = released.data;
  assign release_first = released.first;
  assign release_last = released.last;
  assign release_record_count = released.record_count;
  assign release_directory = released.directory;

  assign link.state = LINK_UP;
  assign link.tx_mode = TX_MODE_FLITS;
  assign link.tx_lanes = '0;
  assign link.rx_lanes = '0;
  assign link.tx_lane_enable = '0;
  assign link.local_param = '0;
  assign link.rx_enable = 1'b1;
  assign link.accept_messages = 1'b1;
  assign link.link_up = 1'b0;
  assign link.far_expected_seq = '0;
  assign link.retrain = 1'b0;
  assign link.session_end = 1'b0;

  um_hold_buffer #(
      .SEQ_BITS  (SEQ_BITS),
      .HOLD_FLITS(HOLD_FLITS),
      .FLIT_BEATS(FLIT_BEATS)
  ) u_dut (
      .clk,
      .rst_n,
      .hold,
      .release_out(released),
      .link,
      .occupancy
  );

endmodule
