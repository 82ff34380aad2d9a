// Sequencer and transmit lanes together, idle traffic only, for the upset tests
module um_tx_path_tb
  import um_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [                     1:0] tx_mode,
    input  logic [                     1:0] tx_width,
    input  logic                            retrain,
    input  logic [           SEQ_WIDTH-1:0] next_seq,
    output logic                            beat_valid,
    output logic                            beat_ready,
    output logic                            beat_first,
    output logic                            beat_last,
    output logic [NUM_LANES*LANE_WIDTH-1:0] phy_tx_data,
    output logic [           NUM_LANES-1:0] phy_tx_idle
);

  um_flit_if flit_in ();
  um_retry_if retry ();
  um_tx_lc_if tx_lc ();
  um_credit_if credit ();
  um_tx_beat_if beat ();
  um_link_status_if link ();
  um_config_t config_regs;
  um_events_t events;
  fatal_cause_t fatal;
  logic [NUM_LANES-1:0][LANE_WIDTH-1:0] lanes;

  // No packer flits and no replays
  assign flit_in.valid = 1'b0;
  assign flit_in.data = '0;
  assign flit_in.parity = '0;
  assign flit_in.last = 1'b0;
  assign retry.next_seq = next_seq;
  assign retry.full = 1'b0;
  assign retry.replay_pending = 1'b0;
  assign retry.replay_seq = '0;
  assign retry.replay_beat_valid = 1'b0;
  assign retry.replay_beat_data = '0;
  assign retry.replay_beat_last = 1'b0;
  assign tx_lc.kind = LC_ACK;
  assign tx_lc.seq = next_seq - 1'b1;
  assign credit.grant_counter = '0;
  assign credit.rows_available = '0;
  assign credit.row_consume = '0;

  always_comb begin
    link.state = LINK_UP;
    link.tx_mode = tx_mode_e'(tx_mode);
    link.tx_lanes.width = link_width_e'(tx_width);
    link.tx_lanes.lane = 8'b11_10_01_00;
    link.rx_lanes = '0;
    link.tx_lane_enable = '1;
    link.local_param = '0;
    link.rx_enable = 1'b0;
    link.accept_messages = 1'b0;
    link.link_up = 1'b0;
    link.far_expected_seq = '0;
    link.retrain = retrain;
    link.session_end = 1'b0;
    config_regs = '0;
  end

  assign beat_valid  = beat.valid;
  assign beat_ready  = beat.ready;
  assign beat_first  = beat.first;
  assign beat_last   = beat.last;
  assign phy_tx_data = lanes;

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
      .events,
      .fatal
  );

  um_tx_lanes u_lanes (
      .clk,
      .rst_n,
      .beat_in(beat),
      .link,
      .phy_tx_data(lanes),
      .phy_tx_idle
  );

  // Only the beat handshake is watched
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{flit_in.ready, retry.write_valid, retry.write_data, retry.write_first,
                            retry.write_last, retry.write_crc_valid, retry.write_crc,
                            retry.replay_start, retry.replay_beat_ready,
                            tx_lc.taken, events, fatal};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
