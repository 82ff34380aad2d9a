um_reset_seen.sv
um_replay_checker.sv
um_replay_lemmas.sv
um_retry_buffer_lemmas.sv
