// Simulation twins of the replay proofs, bound into the unit for the Verilator check
bind um_replay um_replay_props #(
    .SEQ_BITS  (SEQ_BITS),
    .FLIT_BEATS(FLIT_BEATS)
) u_formal_props (
    .clk,
    .rst_n,
    .write_valid(retry.write_valid),
    .write_first(retry.write_first),
    .write_last(retry.write_last),
    .write_data(retry.write_data),
    .write_crc_valid(retry.write_crc_valid),
    .write_crc(retry.write_crc),
    .next_seq(next_seq),
    .full(retry.full),
    .replay_pending(retry.replay_pending),
    .replay_seq(replay_seq),
    .replay_start(retry.replay_start),
    .replay_beat_valid(retry.replay_beat_valid),
    .replay_beat_ready(retry.replay_beat_ready),
    .replay_beat_data(retry.replay_beat_data),
    .replay_beat_last(retry.replay_beat_last),
    .outstanding(outstanding),
    .lc_valid(rx_lc.valid),
    .lc_kind(rx_lc.link_ctrl.kind),
    .lc_seq(rx_lc.link_ctrl.seq[SEQ_BITS-1:0]),
    .link_up(link.link_up),
    .far_expected_seq(link.far_expected_seq[SEQ_BITS-1:0]),
    .retrain(link.retrain),
    .session_end(link.session_end),
    .timer_expired(u_controller.timer_expired),
    .track_choice(SEQ_BITS'(5))
);
