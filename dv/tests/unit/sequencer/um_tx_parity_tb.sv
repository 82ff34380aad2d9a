// Packer and sequencer together at x4, for the parity upset tests
module um_tx_parity_tb
  import um_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic [           NUM_CLASSES-1:0] s_tvalid,
    output logic [           NUM_CLASSES-1:0] s_tready,
    input  logic [NUM_CLASSES*BEAT_WIDTH-1:0] s_tdata,
    input  logic [NUM_CLASSES*KEEP_WIDTH-1:0] s_tkeep,
    input  logic [           NUM_CLASSES-1:0] s_tlast,
    input  logic [             SEQ_WIDTH-1:0] next_seq,
    output logic                              write_valid,
    output logic                              write_first,
    output logic [            BEAT_WIDTH-1:0] write_data,
    output logic                              write_crc_valid,
    output logic [                      63:0] write_crc,
    output logic                              beat_valid,
    input  logic                              beat_ready,
    output logic [            BEAT_WIDTH-1:0] beat_data,
    output logic                              beat_first,
    output logic                              beat_last,
    output logic                              transmit_state
);

  localparam logic [ROW_COUNT_WIDTH-1:0] ROWS = ROW_COUNT_WIDTH'(ROWS_PER_CLASS);

  um_axis_bank_if ingress ();
  um_credit_if credit ();
  um_flit_if flit ();
  um_retry_if retry ();
  um_tx_lc_if tx_lc ();
  um_tx_beat_if beat ();
  um_link_status_if link ();
  um_config_t   config_regs;
  um_events_t   packer_events;
  um_events_t   sequencer_events;
  fatal_cause_t sequencer_fatal;

  // Ingress with credit that never runs out
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    assign ingress.tvalid[c] = s_tvalid[c];
    assign ingress.tdata[c] = s_tdata[c*BEAT_WIDTH+:BEAT_WIDTH];
    assign ingress.tkeep[c] = s_tkeep[c*KEEP_WIDTH+:KEEP_WIDTH];
    assign ingress.tlast[c] = s_tlast[c];
    assign credit.rows_available[c] = ROWS;
  end
  assign s_tready = ingress.tready;
  assign credit.grant_counter = '0;

  // Retry side: an open window and no replays
  assign retry.next_seq = next_seq;
  assign retry.full = 1'b0;
  assign retry.replay_pending = 1'b0;
  assign retry.replay_seq = '0;
  assign retry.replay_beat_valid = 1'b0;
  assign retry.replay_beat_data = '0;
  assign retry.replay_beat_last = 1'b0;
  assign write_valid = retry.write_valid;
  assign write_first = retry.write_first;
  assign write_data = retry.write_data;
  assign write_crc_valid = retry.write_crc_valid;
  assign write_crc = retry.write_crc;

  assign tx_lc.kind = LC_ACK;
  assign tx_lc.seq = next_seq - 1'b1;

  assign beat_valid = beat.valid;
  assign beat_data = beat.data;
  assign beat_first = beat.first;
  assign beat_last = beat.last;
  assign beat.ready = beat_ready;
  assign transmit_state = sequencer_fatal.transmit_state;

  always_comb begin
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
    config_regs.pause_timeout = 8'd16;
  end

  um_msg_packer u_packer (
      .clk,
      .rst_n,
      .ingress,
      .credit,
      .flit_out(flit),
      .link,
      .config_regs,
      .events  (packer_events)
  );

  um_sequencer u_sequencer (
      .clk,
      .rst_n,
      .flit_in(flit),
      .retry,
      .tx_lc,
      .credit,
      .beat_out(beat),
      .link,
      .config_regs,
      .events(sequencer_events),
      .fatal(sequencer_fatal)
  );

  // Only the data path is watched
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_outputs;
  assign unused_outputs = ^{credit.row_consume, retry.write_last, retry.replay_start,
                            retry.replay_beat_ready, tx_lc.taken, packer_events,
                            sequencer_events, sequencer_fatal};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
