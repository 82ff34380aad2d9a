// Test wrapper for the sequencer, flat ports for cocotb
module um_sequencer_tb
  import um_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        flit_valid,
    output logic                                        flit_ready,
    input  logic [                      BEAT_WIDTH-1:0] flit_data,
    input  logic [               BEAT_PARITY_WIDTH-1:0] flit_parity,
    input  logic                                        flit_last,
    input  logic [                       SEQ_WIDTH-1:0] next_seq,
    input  logic                                        retry_full,
    output logic                                        write_valid,
    output logic [                      BEAT_WIDTH-1:0] write_data,
    output logic                                        write_first,
    output logic                                        write_last,
    output logic                                        write_crc_valid,
    output logic [                                63:0] write_crc,
    input  logic                                        replay_pending,
    input  logic [                       SEQ_WIDTH-1:0] replay_seq,
    output logic                                        replay_start,
    input  logic                                        replay_beat_valid,
    output logic                                        replay_beat_ready,
    input  logic [                      BEAT_WIDTH-1:0] replay_beat_data,
    input  logic                                        replay_beat_last,
    input  logic [                                 1:0] lc_kind,
    input  logic [                       SEQ_WIDTH-1:0] lc_seq,
    output logic                                        lc_taken,
    input  logic [NUM_CLASSES*CREDIT_COUNTER_WIDTH-1:0] grant_counter,
    output logic                                        beat_valid,
    input  logic                                        beat_ready,
    output logic [                      BEAT_WIDTH-1:0] beat_data,
    output logic                                        beat_first,
    output logic                                        beat_last,
    input  logic [                                 1:0] tx_mode,
    input  logic [                                 1:0] tx_width,
    input  logic                                        retrain,
    input  logic                                        session_end,
    output logic [              $bits(um_events_t)-1:0] events,
    output logic                                        transmit_state
);

  um_flit_if flit_in ();
  um_retry_if retry ();
  um_tx_lc_if tx_lc ();
  um_credit_if credit ();
  um_tx_beat_if beat_out ();
  um_link_status_if link ();
  um_config_t   config_regs;
  um_events_t   sequencer_events;
  fatal_cause_t sequencer_fatal;

  assign flit_in.valid = flit_valid;
  assign flit_in.data = flit_data;
  assign flit_in.parity = flit_parity;
  assign flit_in.last = flit_last;
  assign flit_ready = flit_in.ready;

  assign retry.next_seq = next_seq;
  assign retry.full = retry_full;
  assign retry.replay_pending = replay_pending;
  assign retry.replay_seq = replay_seq;
  assign retry.replay_beat_valid = replay_beat_valid;
  assign retry.replay_beat_data = replay_beat_data;
  assign retry.replay_beat_last = replay_beat_last;
  assign write_valid = retry.write_valid;
  assign write_data = retry.write_data;
  assign write_first = retry.write_first;
  assign write_last = retry.write_last;
  assign write_crc_valid = retry.write_crc_valid;
  assign write_crc = retry.write_crc;
  assign replay_start = retry.replay_start;
  assign replay_beat_ready = retry.replay_beat_ready;

  assign tx_lc.kind = lc_kind_e'(lc_kind);
  assign tx_lc.seq = lc_seq;
  assign lc_taken = tx_lc.taken;

  assign credit.grant_counter = grant_counter;
  assign credit.rows_available = '0;
  assign credit.row_consume = '0;

  assign beat_valid = beat_out.valid;
  assign beat_data = beat_out.data;
  assign beat_first = beat_out.first;
  assign beat_last = beat_out.last;
  assign beat_out.ready = beat_ready;

  always_comb begin
    link.state = LINK_UP;
    link.tx_mode = tx_mode_e'(tx_mode);
    link.tx_lanes = '0;
    link.tx_lanes.width = link_width_e'(tx_width);
    link.rx_lanes = '0;
    link.tx_lane_enable = '0;
    link.local_param = '0;
    link.rx_enable = 1'b0;
    link.accept_messages = 1'b0;
    link.link_up = 1'b0;
    link.far_expected_seq = '0;
    link.retrain = retrain;
    link.session_end = session_end;
    config_regs = '0;
  end

  assign events = sequencer_events;
  assign transmit_state = sequencer_fatal.transmit_state;

  um_sequencer u_dut (
      .clk,
      .rst_n,
      .flit_in,
      .retry,
      .tx_lc,
      .credit,
      .beat_out,
      .link,
      .config_regs,
      .events(sequencer_events),
      .fatal (sequencer_fatal)
  );

endmodule
