um_reset_seen.sv
um_replay_checker.sv
