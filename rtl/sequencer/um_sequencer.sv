// Transmit sequencer and CRC generator.
// At each flit boundary we pick a replay, a new payload flit from the packer, an idle
// flit or, outside FLITS mode, a control flit, fetch it one beat per cycle through the
// CRC pipeline into a small output buffer, and merge the link control into beat 0 as
// the distributor takes it. New payload flits are written to the retry buffer on the
// way in, with their CRC three cycles after the last beat, and a replay goes out under
// that stored CRC. A retrain flushes the output buffer and the flit being fetched. We act
// on the link manager's mode and retrain one cycle late, as the lanes do. A packer beat
// whose parity fails at the CRC input spoils its flit's CRC and raises TRANSMIT_STATE.
module um_sequencer
  import um_pkg::*;
(
    input logic clk,
    input logic rst_n,
    um_flit_if.sink flit_in,
    um_retry_if.sequencer retry,
    um_tx_lc_if.sequencer tx_lc,
    um_credit_if.sequencer credit,
    um_tx_beat_if.source beat_out,
    um_link_status_if.consumer link,
    input um_config_t config_regs,
    output um_events_t events,
    output fatal_cause_t fatal
);

  logic                                  entry_valid;
  logic                                  entry_first;
  logic        [         BEAT_WIDTH-1:0] entry_data;
  logic                                  parity_error;
  logic                                  parity_fault;
  logic                                  beat_valid;
  logic                                  beat_first;
  logic                                  beat_last;
  flit_type_e                            beat_type;
  logic                                  beat_replay;
  logic        [         BEAT_WIDTH-1:0] beat_data;
  logic                                  crc_store;
  logic                                  discard;
  logic        [                   63:0] crc;
  logic                                  beat_taken;
  logic                                  first_taken;
  logic                                  flit_sent;
  logic                                  buffer_empty;
  logic                                  flush;
  logic                                  fetching;
  logic        [   $bits(tx_mode_e)-1:0] mode_vote;
  tx_mode_e                              mode_seen;
  logic        [$bits(link_width_e)-1:0] width_vote;
  link_width_e                           width_seen;
  logic                                  retrain_seen;
  logic                                  session_end_seen;
  logic                                  crc_store_valid;

  // Link commands, one cycle late. The output buffer registers its offer from the mode that
  // the lanes' slot start will use, so both must see the same cycle's mode, and the decision
  // paces a slot by the width the lanes start it with. Both are loaded in reset as well, as
  // in the lanes, so a packer flit offered in the first cycle after reset is still taken.
  // They are voted because one wrong cycle just before a slot start overfills the output
  // buffer. Their copies are loaded in every cycle, so the vote has no reset.
  um_vote_reg #(
      .WIDTH($bits(tx_mode_e))
  ) u_mode_seen (
      .clk,
      .rst_n(1'b1),
      .load (1'b1),
      .d    (link.tx_mode),
      .q    (mode_vote)
  );

  um_vote_reg #(
      .WIDTH($bits(link_width_e))
  ) u_width_seen (
      .clk,
      .rst_n(1'b1),
      .load (1'b1),
      .d    (link.tx_lanes.width),
      .q    (width_vote)
  );

  assign mode_seen  = tx_mode_e'(mode_vote);
  assign width_seen = link_width_e'(width_vote);

  // A wrong cycle of retrain costs one slot, so it keeps one copy. The session end only
  // restarts the count of sent flit numbers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retrain_seen     <= 1'b0;
      session_end_seen <= 1'b0;
    end else begin
      retrain_seen     <= link.retrain;
      session_end_seen <= link.session_end;
    end
  end

  um_flit_select u_select (
      .clk,
      .rst_n,
      .flit_in,
      .retry,
      .tx_mode (mode_seen),
      .tx_width(width_seen),
      .flush,
      .beat_taken,
      .first_taken,
      .buffer_empty,
      .entry_valid,
      .entry_first,
      .entry_data,
      .parity_error,
      .beat_valid,
      .beat_first,
      .beat_last,
      .beat_type,
      .beat_replay,
      .beat_data,
      .crc_store,
      .discard,
      .fetching
  );

  um_crc64_pipe u_crc (
      .clk,
      .rst_n,
      .in_valid (entry_valid),
      .in_first (entry_first),
      .in_data  (entry_data),
      .in_poison(parity_error),
      .crc
  );

  um_lc_merge u_merge (
      .clk,
      .rst_n,
      .in_valid(beat_valid),
      .in_first(beat_first),
      .in_last (beat_last),
      .in_type (beat_type),
      .in_replay(beat_replay),
      .in_data  (beat_data),
      .in_crc  (crc),
      .discard,
      .retrain (retrain_seen),
      .session_end(session_end_seen),
      .fetching,
      .next_mode(link.tx_mode),
      .tx_lc,
      .credit,
      .beat_out,
      .beat_taken,
      .first_taken,
      .flit_sent,
      .flush,
      .empty   (buffer_empty)
  );

  // Stored CRC, registered to keep the CRC tree off the retry buffer's inputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_store_valid <= 1'b0;
    end else begin
      crc_store_valid <= crc_store;
    end
  end

  // The reset term keeps the strobe off in the first cycle of a reset
  assign retry.write_crc_valid = rst_n & crc_store_valid;

  always_ff @(posedge clk) begin
    if (crc_store) begin
      retry.write_crc <= crc;
    end
  end

  // No configuration field applies to the sequencer. Beat 7 is found by counting and
  // a replayed flit carries its number in its header, so the last flags and the
  // offered number are only checked by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{config_regs, flit_in.last, retry.replay_seq, retry.replay_beat_last};
  /* verilator lint_on UNUSEDSIGNAL */

  // Kept until the session ends, like the other fatal causes
  always_ff @(posedge clk) begin
    if (!rst_n || link.session_end) begin
      parity_fault <= 1'b0;
    end else if (parity_error) begin
      parity_fault <= 1'b1;
    end
  end

  always_comb begin
    fatal = '0;
    fatal.transmit_state = parity_fault;
  end

  // Only the flit counter is ours
  always_comb begin
    events = '0;
    events.flit_sent = flit_sent;
  end

endmodule
