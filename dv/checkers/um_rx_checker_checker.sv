// Assertions on the receive checker: CRC timing, beat hand-over, hold writes, window, link control
module um_rx_checker_checker
  import um_pkg::*;
  import um_rx_check_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            result_valid,
    input logic                            crc_last_stage,
    input logic                            beat_valid,
    input logic                            beat_ready,
    input logic                            beat_last,
    input logic                            stream_active,
    input logic                            stream_write,
    input disposition_t                    disposition,
    input verdict_report_t                 report,
    input logic                            write_valid,
    input logic                            write_first,
    input logic                            write_last,
    input logic            [SEQ_WIDTH-1:0] write_seq,
    input logic                            drop_beyond_gap,
    input logic                            session_restart,
    input logic                            session_end,
    input logic            [SEQ_WIDTH-1:0] release_seq,
    input window_t                         slot_valid,
    input logic                            release_active,
    input logic                            write_busy,
    input logic            [SEQ_WIDTH-1:0] expected_seq,
    input logic            [SEQ_WIDTH-1:0] highest_seq,
    input window_t                         held,
    input window_t                         marked,
    input window_t                         pending,
    input lc_kind_e                        tx_lc_kind,
    input logic            [SEQ_WIDTH-1:0] tx_lc_seq,
    input logic                            tx_lc_taken,
    input logic                            rx_lc_valid,
    input logic                            good_traffic
);

  localparam logic [SEQ_WIDTH-1:0] WINDOW_SEQ = SEQ_WIDTH'(WINDOW);

  logic [SEQ_WIDTH-1:0] behind_expected;
  logic [SEQ_WIDTH-1:0] ahead_of_expected;

  assign behind_expected   = expected_seq - release_seq;
  assign ahead_of_expected = highest_seq - expected_seq;

  // Checks start after a reset of two cycles
  /* verilator lint_off UNUSEDSIGNAL */
  logic reset_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  logic checking;

  um_reset_seen u_reset_seen (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen),
      .checking(checking)
  );

  // The raw CRC is ready in the cycle of the decoder's result
  a_crc_with_result :
  assert property (@(posedge clk) disable iff (!checking) result_valid |-> $past(crc_last_stage));

  // Corrected beats: a flit's beats are there once its verdict is out, and the next verdict
  // finds the stream idle
  a_beats_present :
  assert property (@(posedge clk) disable iff (!checking)
      stream_active || disposition.valid |-> beat_valid);
  a_ready_only_streaming :
  assert property (@(posedge clk) disable iff (!checking)
      beat_ready == (stream_active || disposition.valid));
  a_stream_free :
  assert property (@(posedge clk) disable iff (!checking) disposition.valid |-> !stream_active);

  // Nothing but a good payload flit is written to the hold buffer
  a_write_good_only :
  assert property (@(posedge clk) disable iff (!checking)
      disposition.valid && disposition.write |-> report.received && !report.bad_flit);
  a_write_streaming :
  assert property (@(posedge clk) disable iff (!checking)
      write_valid |-> stream_write || disposition.write);
  a_write_contiguous :
  assert property (@(posedge clk) disable iff (!checking)
      write_valid && !write_last |=> write_valid && !write_first && $stable(
      write_seq
  ));
  a_write_in_window :
  assert property (@(posedge clk) disable iff (!checking)
      write_valid && write_first |-> (write_seq - release_seq) < WINDOW_SEQ);

  // Drop and restart never meet a flit being written
  a_drop_idle :
  assert property (@(posedge clk) disable iff (!checking)
      drop_beyond_gap |-> !write_valid && !stream_write);
  a_restart_idle :
  assert property (@(posedge clk) disable iff (!checking)
      session_restart |-> !write_valid && !stream_write && session_end);

  // R <= E <= H within one window
  a_expected_window :
  assert property (@(posedge clk) disable iff (!checking) behind_expected <= WINDOW_SEQ);
  a_highest_window :
  assert property (@(posedge clk) disable iff (!checking) ahead_of_expected <= WINDOW_SEQ);
  a_expected_not_held :
  assert property (@(posedge clk) disable iff (!checking) !held[slot_t'(expected_seq)]);
  a_queue_marked :
  assert property (@(posedge clk) disable iff (!checking) (pending & ~marked) == '0);

  // Link control out is always legal, and taken at most once per flit. The kept copy of the
  // offered choice is only good for a report that comes at least four cycles after the last.
  a_lc_kind :
  assert property (@(posedge clk) disable iff (!checking) tx_lc_kind != LC_NONE);
  a_taken_once :
  assert property (@(posedge clk) disable iff (!checking) tx_lc_taken |=> !tx_lc_taken [* 3]);

  // A new ACK offer names only flits that are released, stored or being written. A flit
  // acknowledged otherwise would be freed at the far end and never reach the unpacker. The first
  // offer after a session end still trails the old session, so the check waits one cycle more.
  lc_kind_e                 offer_kind_before;
  logic     [SEQ_WIDTH-1:0] offer_seq_before;
  logic                     session_end_seen;
  logic                     ack_new;
  logic     [SEQ_WIDTH-1:0] ack_ahead;
  window_t                  ack_slots;
  window_t                  releasing;
  window_t                  writing;
  window_t                  present;
  logic                     ack_received;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_kind_before <= LC_ACK;
      offer_seq_before  <= '1;
      session_end_seen  <= 1'b0;
    end else begin
      offer_kind_before <= tx_lc_kind;
      offer_seq_before  <= tx_lc_seq;
      session_end_seen  <= session_end;
    end
  end

  assign ack_new = tx_lc_kind == LC_ACK &&
      (offer_kind_before != LC_ACK || tx_lc_seq != offer_seq_before);
  assign ack_ahead = tx_lc_seq - release_seq;
  assign ack_slots = window_range(slot_t'(release_seq), length_t'(ack_ahead + 1'b1));
  assign releasing = release_active ? slot_bit(slot_t'(release_seq)) : '0;
  assign writing = write_busy ? slot_bit(slot_t'(write_seq)) : '0;
  assign present = slot_valid | releasing | writing;
  assign ack_received = ack_ahead[SEQ_WIDTH-1] ||
      (ack_ahead < WINDOW_SEQ && (ack_slots & ~present) == '0);

  a_ack_received :
  assert property (@(posedge clk) disable iff (!checking || session_end || session_end_seen)
      ack_new |-> ack_received);

  // A lane is charged only for a rejected flit, and such a flit credits no corrected bytes
  a_lane_charge_rejected :
  assert property (@(posedge clk) disable iff (!checking)
      report.lane_uncorrectable != '0 |-> report.uncorrectable || report.crc_error);
  a_lane_charge_not_credited :
  assert property (@(posedge clk) disable iff (!checking)
      report.lane_uncorrectable != '0 |-> report.lane_corrected == '0);

  // Link control in only from good idle and payload flits
  a_rx_lc_good :
  assert property (@(posedge clk) disable iff (!checking) rx_lc_valid |-> good_traffic);

endmodule

bind um_rx_checker um_rx_checker_checker u_checker (
    .clk,
    .rst_n,
    .result_valid(fec_in.result_valid),
    .crc_last_stage(u_crc.accumulator_last),
    .beat_valid(fec_in.beat_valid),
    .beat_ready(fec_in.beat_ready),
    .beat_last(fec_in.beat_last),
    .stream_active,
    .stream_write,
    .disposition,
    .report,
    .write_valid(hold.write_valid),
    .write_first(hold.write_first),
    .write_last(hold.write_last),
    .write_seq(hold.write_seq),
    .drop_beyond_gap(hold.drop_beyond_gap),
    .session_restart(hold.session_restart),
    .session_end(link.session_end),
    .release_seq(hold.release_seq),
    .slot_valid(hold.slot_valid),
    .release_active(hold.release_active),
    .write_busy(stream_now && stream_write_now),
    .expected_seq,
    .highest_seq(u_verdict.highest_seq),
    .held(u_verdict.held),
    .marked,
    .pending,
    .tx_lc_kind(tx_lc.kind),
    .tx_lc_seq(tx_lc.seq),
    .tx_lc_taken(tx_lc.taken),
    .rx_lc_valid(rx_lc.valid),
    .good_traffic(rx_status.good_traffic)
);
