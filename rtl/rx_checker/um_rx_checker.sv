// Receive checker: CRC over the raw beats with a linear fix-up for the FEC corrections, the
// receiver rules, the choice of link control to send and the hand-over of good payload
// flits to the hold buffer. A flit's verdict is out two cycles after the decoder's result,
// and its corrected beats then go to the hold buffer (or are dropped) one per cycle. The
// receiver state is checked against the hold buffer's every cycle, and a disagreement is
// raised as a fatal error.
module um_rx_checker
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    um_fec_rx_if.rx_check fec_in,
    um_hold_if.rx_check hold,
    um_rx_lc_if.rx_check rx_lc,
    um_tx_lc_if.rx_check tx_lc,
    um_rx_status_if.rx_check rx_status,
    um_link_status_if.consumer link,
    // Only the NAK retry time-out and the round trips are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input um_config_t config_regs,
    /* verilator lint_on UNUSEDSIGNAL */
    output um_events_t events,
    output fatal_cause_t fatal
);

  import um_rx_check_pkg::*;

  typedef struct packed {
    logic active;
    logic write;
  } stream_state_t;

  logic            [         63:0] crc_computed;
  logic            [         63:0] crc_received;
  logic                            crc_match;

  window_t                         marked;
  window_t                         pending;
  window_t                         nak_mask;
  window_t                         drop_mask;
  window_t                         hold_unqueue_mask;
  window_t                         taken_unqueue_mask;
  logic                            expected_nak_aged;
  logic                            goback_pending;
  logic                            goback_taken;
  logic                            nak_sent;
  logic                            goback_sent;
  logic            [SEQ_WIDTH-1:0] expected_seq;
  logic            [SEQ_WIDTH-1:0] highest_seq;
  window_t                         held;
  logic            [          9:0] round_trip;
  verdict_report_t                 report;
  received_lc_t                    received_lc;
  disposition_t                    disposition;

  stream_state_t                   stream;
  stream_state_t                   stream_next;
  logic                            stream_active;
  logic                            stream_write;
  logic            [SEQ_WIDTH-1:0] stream_seq;
  logic                            stream_take;
  logic                            stream_now;
  logic                            stream_write_now;
  logic                            drop_waiting;
  logic                            state_fault;

  // Raw CRC and its fix-up
  um_rx_crc u_crc (
      .clk,
      .rst_n,
      .raw_valid(fec_in.raw_valid),
      .raw_first(fec_in.raw_first),
      .raw_last (fec_in.raw_last),
      .raw_data (fec_in.raw_data),
      .crc_computed,
      .crc_received
  );

  um_crc_fixup u_fixup (
      .clk,
      .result_valid   (fec_in.result_valid),
      .result_fixed   (fec_in.result_fixed),
      .result_position(fec_in.result_position),
      .result_value   (fec_in.result_value),
      .crc_computed,
      .crc_received,
      .crc_match
  );

  // Receiver rules
  um_rx_verdict u_verdict (
      .clk,
      .rst_n,
      .result_valid         (fec_in.result_valid),
      .result_uncorrectable (fec_in.result_uncorrectable),
      .result_lane_corrected(fec_in.result_lane_corrected),
      .result_header        (fec_in.result_header),
      .result_directory     (fec_in.result_directory),
      .crc_match,
      .state                (link.state),
      .rx_enable            (link.rx_enable),
      .retrain              (link.retrain),
      .session_end          (link.session_end),
      .nak_retry_timeout    (config_regs.nak_retry_timeout),
      .release_seq          (hold.release_seq),
      .marked,
      .expected_nak_aged,
      .goback_taken,
      .nak_mask,
      .drop_mask,
      .hold_unqueue_mask,
      .goback_pending,
      .expected_seq,
      .highest_seq,
      .held,
      .report,
      .received_lc,
      .disposition
  );

  // Round trip of the receive width
  always_comb begin
    case (link.rx_lanes.width)
      WIDTH_X4: round_trip = config_regs.round_trip_x4;
      WIDTH_X2: round_trip = config_regs.round_trip_x2;
      default:  round_trip = config_regs.round_trip_x1;
    endcase
  end

  um_nak_tracker u_nak_tracker (
      .clk,
      .rst_n,
      .nak_mask,
      .drop_mask,
      .unqueue_mask (hold_unqueue_mask | taken_unqueue_mask),
      .expected_slot(slot_t'(expected_seq)),
      .round_trip,
      .marked,
      .pending,
      .expected_nak_aged
  );

  // Link control to send. The offer is kept from a receive state fault until the session ends.
  // A held mark that an upset sets just above E, in the cycle in which the flit at E is judged,
  // moves E over a flit that never arrived, and the fault raised in the next cycle keeps that
  // flit's ACK from being offered.
  um_lc_select u_lc_select (
      .clk,
      .rst_n,
      .clear(link.retrain || link.session_end),
      .expected_seq,
      .pending,
      .nak_mask,
      .goback_pending,
      .keep(state_fault),
      .taken(tx_lc.taken),
      .kind(tx_lc.kind),
      .seq(tx_lc.seq),
      .unqueue_mask(taken_unqueue_mask),
      .goback_taken,
      .nak_sent,
      .goback_sent
  );

  // Corrected beats: written to the hold buffer for a good payload flit, dropped otherwise.
  // The first beat goes in the cycle of the verdict.
  assign stream_now = disposition.valid || stream_active;
  assign stream_write_now = disposition.valid ? disposition.write : stream_write;
  assign stream_take = stream_now && fec_in.beat_valid;

  // Stream state, voted because a flipped bit would take or write beats of the wrong flit
  always_comb begin
    stream_next = stream;
    if (stream_take && fec_in.beat_last) begin
      stream_next = '0;
    end else if (disposition.valid) begin
      stream_next.active = 1'b1;
      stream_next.write  = disposition.write;
    end
  end

  um_vote_reg #(
      .WIDTH($bits(stream_state_t))
  ) u_stream (
      .clk,
      .rst_n,
      .load(1'b1),
      .d   (stream_next),
      .q   (stream)
  );

  assign stream_active = stream.active;
  assign stream_write  = stream.write;

  // The stream's number addresses the hold buffer slot of beats 1 to 7, so it is voted too
  um_vote_reg #(
      .WIDTH(SEQ_WIDTH)
  ) u_stream_seq (
      .clk,
      .rst_n,
      .load(disposition.valid),
      .d   (disposition.seq),
      .q   (stream_seq)
  );

  assign fec_in.beat_ready = stream_now;
  assign hold.write_valid = stream_take && stream_write_now;
  assign hold.write_data = fec_in.beat_data;
  assign hold.write_first = fec_in.beat_first;
  assign hold.write_last = fec_in.beat_last;
  assign hold.write_seq = disposition.valid ? disposition.seq : stream_seq;
  assign hold.write_record_count = disposition.record_count;
  assign hold.write_directory = disposition.directory;

  // A retrain drops the held flits beyond the gap once the flit being written is complete
  always_ff @(posedge clk) begin
    if (!rst_n || link.session_end) begin
      drop_waiting <= 1'b0;
    end else if (link.retrain) begin
      drop_waiting <= 1'b1;
    end else if (!stream_write_now) begin
      drop_waiting <= 1'b0;
    end
  end

  assign hold.drop_beyond_gap = drop_waiting && !stream_write_now;
  assign hold.session_restart = link.session_end;

  // State cross-check, paused while a retrain drops the flits beyond the gap
  um_rx_state_check u_state_check (
      .clk,
      .rst_n,
      .session_end   (link.session_end),
      .skip          (link.retrain || drop_waiting || link.session_end),
      .expected_seq,
      .highest_seq,
      .held,
      .release_seq   (hold.release_seq),
      .slot_valid    (hold.slot_valid),
      .release_active(hold.release_active),
      .write_busy    (stream_now && stream_write_now),
      .write_slot    (slot_t'(hold.write_seq)),
      .fault         (state_fault)
  );

  always_comb begin
    fatal = '0;
    fatal.receive_state = state_fault;
  end

  // Link control and status
  assign rx_lc.valid = received_lc.valid;
  assign rx_lc.link_ctrl = received_lc.link_ctrl;

  assign rx_status.good_control = report.good_control;
  assign rx_status.good_traffic = report.good_traffic;
  assign rx_status.bad_flit = report.bad_flit;
  assign rx_status.expected_seq = expected_seq;
  assign rx_status.corrected_valid = report.corrected_valid;
  assign rx_status.lane_corrected = report.lane_corrected;

  always_comb begin
    events = '0;
    events.lane_corrected = report.lane_corrected;
    events.lane_uncorrectable = report.lane_uncorrectable;
    events.flit_received = report.received;
    events.flit_uncorrectable = report.uncorrectable;
    events.flit_crc_error = report.crc_error;
    events.flit_duplicate = report.duplicate;
    events.hold_overflow = report.hold_overflow;
    events.protocol_error = report.protocol_error;
    events.nak_sent = nak_sent;
    events.goback_sent = goback_sent;
  end

endmodule
